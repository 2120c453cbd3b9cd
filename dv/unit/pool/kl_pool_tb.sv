module kl_pool_tb;
  import kl_pkg::*;
  import kl_pool_tb_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 3_000_000;

  logic clk;

  kl_pool_if vif (.clk(clk));

  kl_pool #(
      .LINES         (LINES),
      .LEAF_LINES    (LEAF_LINES),
      .KINDS         (KINDS),
      .RESERVE_W     (RESERVE_W),
      .RESERVE       (RESERVE),
      .LEAF_RESERVE  (LEAF_RESERVE),
      .DEFERRED_DEPTH(DEFERRED_DEPTH)
  ) u_pool (
      .i_clk           (clk),
      .i_rst_n         (vif.rst_n),
      .i_close         (vif.close),
      .i_close_epoch   (vif.close_epoch),
      .i_drain         (vif.drain),
      .i_drain_epoch   (vif.drain_epoch),
      .o_advance       (vif.advance),
      .o_ready         (vif.ready),
      .i_request       (vif.request),
      .i_check         (vif.check),
      .o_fits          (vif.fits),
      .o_covers        (vif.covers),
      .i_grant         (vif.grant),
      .i_return        (vif.return_valid),
      .i_return_count  (vif.return_count),
      .o_unit_valid    (vif.unit_valid),
      .o_unit          (vif.unit),
      .i_alloc         (vif.alloc),
      .i_free          (vif.free),
      .o_free_ready    (vif.free_ready),
      .i_free_kind     (vif.free_kind),
      .i_free_unit     (vif.free_unit),
      .i_free_deferred (vif.free_deferred),
      .o_free_count    (vif.free_count),
      .o_deferred_count(vif.deferred_count),
      .o_corrected     (vif.corrected),
      .o_uncorrectable (vif.uncorrectable)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    kl_pool_tests tests;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    vif.rst_n = 1'b0;
    tests = new(vif, seed);
    tests.run_all();
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("FAIL timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
