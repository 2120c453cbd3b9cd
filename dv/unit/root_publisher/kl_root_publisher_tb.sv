`timescale 1ns / 1ps

module kl_root_publisher_tb;
  import kl_pkg::*;
  import kl_root_publisher_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  kl_root_publisher_if vif (.clk(clk));

  kl_root_publisher #(
      .ROOT_FENCE_LINES(TB_FENCE_LINES),
      .ROOT_RUN_LINES  (TB_RUN_LINES),
      .CHAIN_DEPTH     (TB_CHAIN_DEPTH),
      .CHAINS          (TB_CHAINS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (vif.rst_n),
      .i_edit_valid       (vif.edit_valid),
      .o_edit_ready       (vif.edit_ready),
      .i_edit             (vif.edit),
      .o_edit_done        (vif.edit_done),
      .o_edit_context     (vif.edit_context),
      .o_edit_status      (vif.edit_status),
      .i_chain_valid      (vif.chain_valid),
      .o_chain_ready      (vif.chain_ready),
      .i_chain            (vif.chain),
      .i_control_valid    (vif.control_valid),
      .o_control_ready    (vif.control_ready),
      .i_control          (vif.control),
      .o_control_done     (vif.control_done),
      .o_control_vrf      (vif.control_vrf),
      .o_control_status   (vif.control_status),
      .o_idle             (vif.idle),
      .o_record_valid     (vif.record_valid),
      .i_record_ready     (vif.record_ready),
      .o_record_op        (vif.record_op),
      .o_record_number    (vif.record_number),
      .o_record_new       (vif.record_new),
      .o_record_slot      (vif.record_slot),
      .o_record_beat      (vif.record_beat),
      .o_record_last      (vif.record_last),
      .o_record_data      (vif.record_data),
      .o_record_strobe    (vif.record_strobe),
      .i_record_rsp_valid (vif.record_rsp_valid),
      .i_record_rsp_status(vif.record_rsp_status),
      .i_record_rsp_slot  (vif.record_rsp_slot),
      .i_record_rsp_beat  (vif.record_rsp_beat),
      .i_record_rsp_data  (vif.record_rsp_data),
      .i_record_rsp_last  (vif.record_rsp_last),
      .o_node_valid       (vif.node_valid),
      .i_node_ready       (vif.node_ready),
      .o_node_req         (vif.node_req),
      .o_drain_valid      (vif.drain_valid),
      .i_drain_ready      (vif.drain_ready),
      .o_drain_req        (vif.drain_req),
      .i_drain_rsp_valid  (vif.drain_rsp_valid),
      .i_drain_rsp        (vif.drain_rsp),
      .o_flip_req_valid   (vif.flip_req_valid),
      .i_flip_req_ready   (vif.flip_req_ready),
      .o_flip_req_vrf     (vif.flip_req_vrf),
      .i_flip_valid       (vif.flip_valid),
      .i_flip_vrf         (vif.flip_vrf),
      .i_context_held     (vif.context_held),
      .i_epoch            (vif.epoch),
      .i_drain_epoch_valid(vif.drain_epoch_valid),
      .i_drain_epoch      (vif.drain_epoch),
      .o_reserve_valid    (vif.reserve_valid),
      .i_reserve_ready    (vif.reserve_ready),
      .o_reserve_check    (vif.reserve_check),
      .o_reserve_count    (vif.reserve_count),
      .i_reserve_granted  (vif.reserve_granted),
      .i_reserve_wait     (vif.reserve_wait),
      .i_reserve_capacity (vif.reserve_capacity),
      .o_return_valid     (vif.return_valid),
      .o_return_count     (vif.return_count),
      .i_unit_valid       (vif.unit_valid),
      .i_unit             (vif.unit),
      .o_alloc            (vif.alloc),
      .o_free_valid       (vif.free_valid),
      .i_free_ready       (vif.free_ready),
      .o_free_class       (vif.free_class),
      .o_free_unit        (vif.free_unit),
      .o_free_deferred    (vif.free_deferred),
      .o_ecc              (vif.ecc)
  );

  // the drain's walk goes on after the publisher reports idle
  assign vif.drain_open = u_dut.u_drain.state_r != '0;

  initial begin
    kl_rp_test   test;
    int unsigned seed;
    int unsigned operations;
    int unsigned exact_refuse;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("operations=%d", operations)) operations = 200;
    if (!$value$plusargs("exact_refuse=%d", exact_refuse)) exact_refuse = 0;
    $display("root publisher, seed %0d, %0d random edits", seed, operations);
    void'($urandom(seed));
    test = new(vif);
    test.exact_refuse_percent = exact_refuse;
    test.run(operations);
    $finish(0);
  end

  // cycle watchdog
  // A refused edit leaves the model's table as it was, so a step that repeats until the table
  // changes would otherwise run forever.
  initial begin
    int unsigned cycle_limit;
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = 3_000_000;
    repeat (cycle_limit) @(posedge clk);
    $display("FAIL: no end within %0d cycles", cycle_limit);
    $finish(0);
  end

endmodule
