module kl_cmd_dispatch_tb;
  import kl_pkg::*;
  import kl_cmd_dispatch_tb_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 8_000_000;

  logic clk;
  logic [NUM_EPOCHS-1:0] live;
  epoch_t oldest;

  kl_cmd_dispatch_if vif (.clk(clk));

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

  kl_cmd_dispatch u_dispatch (
      .i_clk           (clk),
      .i_rst_n         (vif.rst_n),
      .i_cmd_valid     (vif.cmd_valid),
      .o_cmd_ready     (vif.cmd_ready),
      .i_cmd           (vif.cmd),
      .i_cmd_ecc_error (vif.cmd_ecc_error),
      .o_cpl_valid     (vif.cpl_valid),
      .i_cpl_ready     (vif.cpl_ready),
      .o_cpl           (vif.cpl),
      .i_context_busy  (vif.context_busy),
      .o_change_valid  (vif.change_valid),
      .i_change_ready  (vif.change_ready),
      .o_change_context(vif.change_context),
      .o_change        (vif.change),
      .i_done_valid    (vif.done_valid),
      .o_done_ready    (vif.done_ready),
      .i_done_context  (vif.done_context),
      .i_done_status   (vif.done_status),
      .o_control_valid (vif.control_valid),
      .i_control_ready (vif.control_ready),
      .o_control       (vif.control),
      .i_control_done  (vif.control_done),
      .i_control_vrf   (vif.control_vrf),
      .i_control_status(vif.control_status),
      .i_publisher_idle(vif.publisher_idle),
      .o_result_valid  (vif.result_valid),
      .i_result_ready  (vif.result_ready),
      .o_result        (vif.result),
      .i_result_done   (vif.result_done),
      .i_result_status (vif.result_status),
      .o_host_valid      (),
      .i_host_ready      (1'b0),
      .o_host            (),
      .i_host_done_valid (1'b0),
      .o_host_done_ready (),
      .i_host_done_status(STATUS_OK),
      .i_flip          (vif.flip),
      .i_epoch         (vif.epoch),
      .i_drain_valid   (vif.drain_valid),
      .i_drain_epoch   (vif.drain_epoch),
      .i_units_deferred(vif.units_deferred),
      .i_publisher_draining(vif.publisher_draining),
      .o_aside_waiting (vif.aside_waiting),
      .i_fatal         (vif.fatal),
      .o_context_held  ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    kl_env env;
    kl_cmd_dispatch_tests tests;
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
