module kl_node_alloc_tb;
  import kl_pkg::*;
  import kl_node_alloc_tb_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;

  logic clk;
  logic [NUM_EPOCHS-1:0] live;
  epoch_t oldest;
  logic [7:0] in_flight[NUM_EPOCHS];
  logic [NUM_CLASSES-1:0][(1<<UNIT_W)-1:0] allocated;
  logic [NUM_CLASSES-1:0][UNIT_W:0] reserved;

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
      .NUM_CLASSES(NUM_CLASSES),
      .CAPACITY   (CAPACITY),
      .UNIT_W     (UNIT_W),
      .RESERVE_W  (RESERVE_W),
      .RESERVE    (RESERVE)
  ) u_node_alloc (
      .i_clk             (clk),
      .i_rst_n           (vif.rst_n),
      .i_epoch           (vif.epoch),
      .i_drain_valid     (vif.drain_valid),
      .i_drain_epoch     (vif.drain_epoch),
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

  // the properties of the formal proof, as concurrent assertions
  kl_node_alloc_props #(
      .NUM_CLASSES(NUM_CLASSES),
      .CAPACITY   (CAPACITY),
      .UNIT_W     (UNIT_W),
      .RESERVE_W  (RESERVE_W)
  ) u_props (
      .i_clk            (clk),
      .i_rst_n          (vif.rst_n),
      .i_epoch          (vif.epoch),
      .i_admit          (vif.admit),
      .i_release        (vif.release_valid),
      .i_release_epoch  (vif.release_epoch),
      .i_reserve_valid  (vif.reserve_valid),
      .i_reserve_ready  (vif.reserve_ready),
      .i_reserve_count  (vif.reserve_count),
      .i_reserve_granted(vif.reserve_granted),
      .i_return_valid   (vif.return_valid),
      .i_return_count   (vif.return_count),
      .i_unit           (vif.unit),
      .i_alloc          (vif.alloc),
      .i_free_valid     (vif.free_valid),
      .i_free_ready     (vif.free_ready),
      .i_free_class     (vif.free_class),
      .i_free_unit      (vif.free_unit),
      .i_free_deferred  (vif.free_deferred),
      .i_select         (vif.select),
      .i_free_count     (vif.free_count),
      .i_deferred_count (vif.deferred_count),
      .o_in_flight      (in_flight),
      .o_allocated      (allocated),
      .o_reserved       (reserved)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // bit flips in every line of one list ram
  always @(negedge clk) begin
    if (vif.inject_flips != 0) begin
      for (int unsigned i = 0; i < CAPACITY[INJECT_CLASS]; i++) begin
        u_node_alloc.g_class[INJECT_CLASS].u_free_list.u_ram.mem_r[i][0] ^= 1'b1;
        if (vif.inject_flips > 1) begin
          u_node_alloc.g_class[INJECT_CLASS].u_free_list.u_ram.mem_r[i][1] ^= 1'b1;
        end
      end
      vif.inject_flips = 0;
    end
  end

  initial begin
    kl_env env;
    kl_node_alloc_tests tests;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    vif.rst_n = 1'b0;
    vif.inject_flips = 0;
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
