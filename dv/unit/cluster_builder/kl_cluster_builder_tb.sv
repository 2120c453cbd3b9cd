module kl_cluster_builder_tb;
  import kl_pkg::*;
  import kl_cluster_builder_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kl_cluster_builder_if vif (.clk(clk));

  kl_cluster_builder u_dut (
      .i_clk                (clk),
      .i_rst_n              (vif.rst_n),
      .i_clear              (vif.clear),
      .o_load_ready         (vif.load_ready),
      .i_position_valid     (vif.position_valid),
      .i_position_beat      (vif.position_beat),
      .i_position_mask      (vif.position_mask),
      .i_position_present   (vif.position_present),
      .i_position_result    (vif.position_result),
      .i_child_valid        (vif.child_valid),
      .i_child_beat         (vif.child_beat),
      .i_child_mask         (vif.child_mask),
      .i_child_present      (vif.child_present),
      .i_child_node         (vif.child_node),
      .i_start_valid        (vif.start_valid),
      .o_start_ready        (vif.start_ready),
      .i_start_header_valid (vif.start_header_valid),
      .i_start_header_result(vif.start_header_result),
      .o_result_valid       (vif.result_valid),
      .o_result_entries     (vif.result_entries),
      .o_result_format      (vif.result_format),
      .o_result_run_lines   (vif.result_run_lines),
      .o_result_capacity    (vif.result_capacity),
      .o_result_error       (vif.result_error),
      .o_result_leaf        (vif.result_leaf),
      .o_result_leaf_lines  (vif.result_leaf_lines),
      .i_emit_valid         (vif.emit_valid),
      .o_emit_ready         (vif.emit_ready),
      .i_emit_discard       (vif.emit_discard),
      .i_emit_line          (vif.emit_line),
      .i_emit_quarter       (vif.emit_quarter),
      .i_emit_run_line      (vif.emit_run_line),
      .i_copy_valid         (vif.copy_valid),
      .o_copy_ready         (vif.copy_ready),
      .i_copy_last          (vif.copy_last),
      .i_copy_fence         (vif.copy_fence),
      .i_copy_format        (vif.copy_format),
      .i_copy_source_quarter(vif.copy_source_quarter),
      .i_copy_target_quarter(vif.copy_target_quarter),
      .i_copy_address       (vif.copy_address),
      .i_copy_remove        (vif.copy_remove),
      .i_copy_child         (vif.copy_child),
      .i_copy_line          (vif.copy_line),
      .i_copy_run_line      (vif.copy_run_line),
      .i_copy_data          (vif.copy_data),
      .i_copy_rerror        (vif.copy_rerror),
      .o_copied_valid       (vif.copied_valid),
      .i_copied_ready       (vif.copied_ready),
      .o_copied_fence       (vif.copied_fence),
      .o_copied_number      (vif.copied_number),
      .o_copied_data        (vif.copied_data),
      .o_copied_wmask       (vif.copied_wmask),
      .o_copied_last        (vif.copied_last),
      .o_copied_rebuild     (vif.copied_rebuild),
      .o_line_valid         (vif.line_valid),
      .i_line_ready         (vif.line_ready),
      .o_line_fence         (vif.line_fence),
      .o_line_leaf          (vif.line_leaf),
      .o_line_number        (vif.line_number),
      .o_line_data          (vif.line_data),
      .o_line_wmask         (vif.line_wmask),
      .o_line_last          (vif.line_last),
      .o_line_rebuild       (vif.line_rebuild),
      .o_ecc_corrected      (vif.ecc_corrected),
      .o_ecc_uncorrectable  (vif.ecc_uncorrectable)
  );

  // bit flips in the simulation arrays of the builder's memories
  class kl_cb_top_backdoor extends kl_cb_backdoor;
    virtual function void flip(memory_e memory, int unsigned line, int unsigned index);
      case (memory)
        MEMORY_RESULT: u_dut.u_expand.u_result_ram.mem_r[line][index] ^= 1'b1;
        MEMORY_CHILD: u_dut.u_expand.u_child_ram.mem_r[line][index] ^= 1'b1;
        MEMORY_PACKED: u_dut.u_layout.u_packed_ram.mem_r[line][index] ^= 1'b1;
        MEMORY_FENCE: u_dut.u_layout.u_fence_ram.mem_r[line][index] ^= 1'b1;
        default: u_dut.u_layout.u_leaf_ram.mem_r[line][index] ^= 1'b1;
      endcase
    endfunction
  endclass

  initial begin
    kl_cb_top_backdoor backdoor;
    kl_cb_test test;
    int unsigned seed;
    int unsigned clusters;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clusters=%d", clusters)) clusters = 400;
    $display("cluster builder, seed %0d, %0d random clusters", seed, clusters);
    void'($urandom(seed));
    backdoor = new;
    test = new(vif, backdoor);
    test.run(clusters);
    $finish(0);
  end

endmodule
