module kl_change_engine_tb;
  import kl_pkg::*;
  import kl_update_pkg::*;
  import kl_change_engine_tb_pkg::*;

  localparam int unsigned FENCE_LINES[NUM_WALK_STAGES] = '{default: TB_FENCE_LINES};
  localparam int unsigned RUN_LINES[NUM_WALK_STAGES] = '{default: TB_RUN_LINES};
  localparam int unsigned LEAF_LINES[NUM_WALK_STAGES] = '{default: TB_LEAF_LINES};

  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  kl_change_engine_if vif (.clk(clk));

  assign vif.reserve_context = u_dut.reserve_index;

  initial begin
    string file;
    if ($value$plusargs("dump=%s", file)) begin
      $dumpfile(file);
      $dumpvars(0, kl_change_engine_tb);
    end
  end

  kl_change_engine #(
      .STAGE_FENCE_LINES(FENCE_LINES),
      .STAGE_RUN_LINES  (RUN_LINES),
      .STAGE_LEAF_LINES (LEAF_LINES)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (vif.rst_n),
      .o_context_busy      (vif.context_busy),
      .i_change_valid      (vif.change_valid),
      .o_change_ready      (vif.change_ready),
      .i_change_context    (vif.change_context),
      .i_change            (vif.change),
      .o_done_valid        (vif.done_valid),
      .i_done_ready        (vif.done_ready),
      .o_done_context      (vif.done_context),
      .o_done_status       (vif.done_status),
      .o_edit_valid        (vif.edit_valid),
      .i_edit_ready        (vif.edit_ready),
      .o_edit              (vif.edit),
      .i_edit_done         (vif.edit_done),
      .i_edit_context      (vif.edit_context),
      .i_edit_status       (vif.edit_status),
      .o_chain_valid       (vif.chain_valid),
      .i_chain_ready       (vif.chain_ready),
      .o_chain             (vif.chain),
      .o_record_valid      (vif.record_valid),
      .i_record_ready      (vif.record_ready),
      .o_record_op         (vif.record_op),
      .o_record_number     (vif.record_number),
      .o_record_new        (vif.record_new),
      .o_record_slot       (vif.record_slot),
      .o_record_beat       (vif.record_beat),
      .o_record_last       (vif.record_last),
      .o_record_data       (vif.record_data),
      .o_record_strobe     (vif.record_strobe),
      .i_record_rsp_valid  (vif.record_rsp_valid),
      .i_record_rsp_status (vif.record_rsp_status),
      .i_record_rsp_slot   (vif.record_rsp_slot),
      .i_record_rsp_beat   (vif.record_rsp_beat),
      .i_record_rsp_data   (vif.record_rsp_data),
      .i_record_rsp_last   (vif.record_rsp_last),
      .o_node_valid        (vif.node_valid),
      .i_node_ready        (vif.node_ready),
      .o_node_req          (vif.node_req),
      .o_ancestor_valid    (vif.ancestor_valid),
      .i_ancestor_ready    (vif.ancestor_ready),
      .o_ancestor_req      (vif.ancestor_req),
      .i_ancestor_rsp_valid(vif.ancestor_rsp_valid),
      .i_ancestor_rsp      (vif.ancestor_rsp),
      .o_reserve_valid     (vif.reserve_valid),
      .i_reserve_ready     (vif.reserve_ready),
      .o_reserve_count     (vif.reserve_count),
      .o_reserve_check     (vif.reserve_check),
      .i_reserve_granted   (vif.reserve_granted),
      .i_reserve_wait      (vif.reserve_wait),
      .i_reserve_capacity  (vif.reserve_capacity),
      .o_return_valid      (vif.return_valid),
      .o_return_count      (vif.return_count),
      .i_unit_valid        (vif.unit_valid),
      .i_unit              (vif.unit),
      .o_alloc             (vif.alloc),
      .o_free_valid        (vif.free_valid),
      .i_free_ready        (vif.free_ready),
      .o_free_class        (vif.free_class),
      .o_free_unit         (vif.free_unit),
      .o_free_deferred     (vif.free_deferred),
      .o_ecc               (vif.ecc),
      .o_unit_leaks        (vif.unit_leaks)
  );

  initial begin
    kl_ce_config knobs;
    kl_ce_env env;
    int unsigned seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    knobs = new();
    knobs.seed = seed;
    knobs.changes = 400;
    knobs.host_error_per_mille = 0;
    knobs.publisher_capacity_per_mille = 0;
    knobs.ready_percent = 70;
    knobs.max_host_latency = 60;
    knobs.slash16_count = 3;
    knobs.vrfs = 2;
    knobs.root_percent = 10;
    knobs.staged_percent = 0;
    knobs.ancestor_error_percent = 0;
    knobs.walk_units = 0;
    knobs.ipv6_percent = 0;
    knobs.delete_refuse_percent = 0;
    knobs.delete_retry_percent = 0;
    if (test == "errors") begin
      knobs.host_error_per_mille = 20;
      knobs.publisher_capacity_per_mille = 50;
      knobs.staged_percent = 10;
      knobs.ancestor_error_percent = 5;
    end else if (test == "reset") begin
      knobs.changes = 250;
    end else if (test == "ipv6") begin
      knobs.ipv6_percent = 60;
      knobs.changes = 400;
    end else if (test == "tight") begin
      knobs.walk_units = 150;
      knobs.changes = 400;
    end else if (test == "delete_park") begin
      knobs.delete_refuse_percent = 60;
      knobs.delete_retry_percent = 30;
      knobs.ipv6_percent = 30;
      knobs.changes = 500;
    end else if (test == "full") begin
      // few units per walk class, so that adds are refused and deletes wait for units
      knobs.walk_units = 64;
      knobs.slash16_count = 2;
      knobs.vrfs = 1;
      knobs.changes = 600;
    end else if (test == "burst") begin
      knobs.changes = 2000;
      knobs.max_host_latency = 400;
      knobs.slash16_count = 32;
      knobs.vrfs = 4;
      knobs.ready_percent = 90;
    end else if (test == "dense") begin
      knobs.slash16_count = 1;
      knobs.vrfs = 1;
      knobs.root_percent = 2;
      knobs.changes = 600;
    end
    $display("change engine test %s, seed %0d", test, seed);

    // the builder's layout ram sees its random power-up state at the first edge of reset
    $assertoff(0);
    vif.rst_n = 1'b0;
    vif.change_valid = 1'b0;
    vif.done_ready = 1'b0;
    vif.edit_ready = 1'b0;
    vif.edit_done = 1'b0;
    vif.chain_ready = 1'b0;
    vif.record_ready = '0;
    vif.record_rsp_valid = '0;
    vif.node_ready = 1'b0;
    vif.ancestor_ready = 1'b0;
    vif.ancestor_rsp_valid = 1'b0;
    vif.reserve_ready = 1'b0;
    vif.reserve_granted = 1'b0;
    vif.reserve_wait = 1'b0;
    vif.reserve_capacity = 1'b0;
    vif.unit_valid = '0;
    vif.free_ready = 1'b0;
    repeat (5) @(negedge clk);
    $asserton(0);
    vif.rst_n = 1'b1;

    env = new(vif, knobs);
    if (test == "leaf_copy") env.leaf_copy_script();
    if (test == "reset") begin
      // a reset in mid-traffic drops every table, so fresh models take over after it
      kl_ce_env first;
      first = env;
      knobs.cut_after = 20000 + $urandom_range(0, 20000);
      first.run_cut();
      first.quiet_reset(8);
      knobs.changes = 250;
      env = new(vif, knobs);
      foreach (first.errors[i]) env.errors.push_back(first.errors[i]);
    end
    env.run();
    if (env.errors.size() == 0) $display("PASS");
    else $display("FAIL: %0d errors", env.errors.size());
    $finish;
  end
endmodule
