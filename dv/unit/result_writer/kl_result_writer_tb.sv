module kl_result_writer_tb;
  import kl_result_writer_tb_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;

  logic clk;

  kl_result_writer_if vif (.clk(clk));

  kl_result_writer u_writer (
      .i_clk           (clk),
      .i_rst_n         (vif.rst_n),
      .i_result_valid  (vif.result_valid),
      .o_result_ready  (vif.result_ready),
      .i_result        (vif.result),
      .o_result_done   (vif.result_done),
      .o_result_status (vif.result_status),
      .o_slot_valid    (vif.slot_valid),
      .i_slot_ready    (vif.slot_ready),
      .o_slot_req      (vif.slot_req),
      .i_slot_rsp_valid(vif.slot_rsp_valid),
      .i_slot_rsp      (vif.slot_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    kl_writer_env env;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    vif.rst_n = 1'b0;
    env = new(vif);
    env.run_all();
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("FAIL timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
