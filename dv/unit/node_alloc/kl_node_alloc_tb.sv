module kl_node_alloc_tb;
  import kl_pkg::*;
  import kl_node_alloc_tb_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;

  logic clk;
  logic [NUM_EPOCHS-1:0] live;
  epoch_t oldest;

  kl_node_alloc_if vif (.clk(clk));

  kl_epoch_tracker u_epoch_tracker (
      .i_clk          (clk),
      .i_rst_n        (vif.rst_n),
      .o_epoch        (vif.epoch),
      .i_admit        (vif.admit),
      .i_release      (vif.release_valid),
      .i_release_epoch(vif.release_epoch),
      .i_flip         (vif.flip),
      .o_live         (live),
      .o_oldest       (oldest),
      .o_drain_valid  (vif.drain_valid),
      .o_drain_epoch  (vif.drain_epoch)
  );

  kl_node_alloc #(
      .WALK_STAGES        (WALK_STAGES),
      .STAGE_RUN_LINES    (STAGE_RUN_LINES),
      .STAGE_LEAF_LINES   (STAGE_LEAF_LINES),
      .STAGE_FENCE_LINES  (STAGE_FENCE_LINES),
      .ROOT_RUN_LINES     (ROOT_RUN_LINES),
      .ROOT_FENCE_LINES   (ROOT_FENCE_LINES),
      .RECORD_UNITS       (RECORD_UNITS),
      .STAGE_RESERVE      (STAGE_RESERVE),
      .STAGE_LEAF_RESERVE (STAGE_LEAF_RESERVE),
      .STAGE_FENCE_RESERVE(STAGE_FENCE_RESERVE),
      .ROOT_RESERVE       (ROOT_RESERVE),
      .ROOT_FENCE_RESERVE (ROOT_FENCE_RESERVE),
      .DEFERRED_DEPTH     (DEFERRED_DEPTH),
      .UNIT_W             (UNIT_W),
      .RESERVE_W          (RESERVE_W)
  ) u_node_alloc (
      .i_clk             (clk),
      .i_rst_n           (vif.rst_n),
      .i_epoch           (vif.epoch),
      .i_drain_valid     (vif.drain_valid),
      .i_drain_epoch     (vif.drain_epoch),
      .o_advance_request (vif.advance_request),
      .o_ready           (vif.ready),
      .i_reserve_valid   (vif.reserve_valid),
      .o_reserve_ready   (vif.reserve_ready),
      .i_reserve_count   (vif.reserve_count),
      .i_reserve_check   (vif.reserve_check),
      .o_reserve_granted (vif.reserve_granted),
      .o_reserve_wait    (vif.reserve_wait),
      .o_reserve_capacity(vif.reserve_capacity),
      .i_return_valid    (vif.return_valid),
      .i_return_count    (vif.return_count),
      .o_unit_valid      (vif.unit_valid),
      .o_unit            (vif.unit),
      .i_alloc           (vif.alloc),
      .i_free_valid      (vif.free_valid),
      .o_free_ready      (vif.free_ready),
      .i_free_class      (vif.free_class),
      .i_free_unit       (vif.free_unit),
      .i_free_deferred   (vif.free_deferred),
      .i_select          (vif.select),
      .o_free_count      (vif.free_count),
      .o_deferred_count  (vif.deferred_count),
      .o_corrected       (vif.corrected),
      .o_fatal           (vif.fatal)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // nothing corrupts a ram here, so no word is ever corrected or fatal
  always @(negedge clk) begin
    if (vif.rst_n) begin
      if (vif.corrected) $display("FAIL %0t: corrected word without a fault", $time);
      if (vif.fatal) $display("FAIL %0t: fatal status without a fault", $time);
      kl_tally::check(!vif.corrected && !vif.fatal, "no ecc status without a fault");
    end
  end

  initial begin
    kl_env env;
    kl_node_alloc_tests tests;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    vif.rst_n = 1'b0;
    env = new(vif);
    env.idle_inputs();
    tests = new(env, seed);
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
