module kl_root_builder_tb;
  import kl_pkg::*;
  import kl_root_builder_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kl_root_builder_if vif (.clk(clk));

  kl_root_builder u_dut (
      .i_clk              (clk),
      .i_rst_n            (vif.rst_n),
      .i_load_valid       (vif.load_valid),
      .o_load_ready       (vif.load_ready),
      .i_load_entry       (vif.load_entry),
      .i_load_last        (vif.load_last),
      .i_edit_valid       (vif.edit_valid),
      .o_edit_ready       (vif.edit_ready),
      .i_edit_prefix      (vif.edit_prefix),
      .i_edit_length      (vif.edit_length),
      .i_edit_scope       (vif.edit_scope),
      .i_edit_leaf_valid  (vif.edit_leaf_valid),
      .i_edit_leaf_result (vif.edit_leaf_result),
      .i_edit_leaf_length (vif.edit_leaf_length),
      .i_edit_child_mode  (vif.edit_child_mode),
      .i_edit_child       (vif.edit_child),
      .i_edit_mark        (1'b0),
      .i_edit_settle      (1'b0),
      .o_edit_done        (vif.edit_done),
      .o_edit_capacity    (vif.edit_capacity),
      .o_edit_error       (vif.edit_error),
      .o_edit_runs        (vif.edit_runs),
      .o_runs             (vif.runs),
      .o_format           (vif.format),
      .o_run_lines        (vif.run_lines),
      .i_emit_valid       (vif.emit_valid),
      .o_emit_ready       (vif.emit_ready),
      .i_emit_quarter     (vif.emit_quarter),
      .i_emit_fence_line  (vif.emit_fence_line),
      .i_emit_run_line    (vif.emit_run_line),
      .o_line_valid       (vif.line_valid),
      .i_line_ready       (vif.line_ready),
      .o_line_fence       (vif.line_fence),
      .o_line_number      (vif.line_number),
      .o_line_data        (vif.line_data),
      .o_line_wmask       (vif.line_wmask),
      .o_line_poison      (vif.line_poison),
      .o_line_last        (vif.line_last),
      .o_ecc_corrected    (vif.ecc_corrected),
      .o_ecc_uncorrectable(vif.ecc_uncorrectable)
  );

  // error injection through the simulation array of each list bank
  always @(posedge clk) begin
    if (vif.inject_valid) begin
      for (int unsigned f = 0; f < vif.inject_flips; f++) begin
        u_dut.g_bank[0].u_list_ram.mem_r[vif.inject_line][vif.inject_bit[f]] ^= 1'b1;
        u_dut.g_bank[1].u_list_ram.mem_r[vif.inject_line][vif.inject_bit[f]] ^= 1'b1;
      end
    end
  end

  initial begin
    kl_rb_test   test;
    int unsigned seed;
    int unsigned operations;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("operations=%d", operations)) operations = 300;
    $display("root builder, seed %0d, %0d random operations per list kind", seed, operations);
    void'($urandom(seed));
    test = new(vif);
    test.run(operations);
    $finish(0);
  end

endmodule
