module kl_node_alloc_m55_miter
  import kl_pkg::*;
#(
    parameter int unsigned RESERVE_W = 3,
    parameter int unsigned UNIT_W    = 4
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input epoch_t                      i_epoch,
    input logic                        i_drain_valid,
    input epoch_t                      i_drain_epoch,
    input logic                        i_reserve_valid,
    input logic   [9:0][RESERVE_W-1:0] i_reserve_count,
    input logic                        i_reserve_check,
    input logic                        i_return_valid,
    input logic   [9:0][RESERVE_W-1:0] i_return_count,
    input logic   [9:0]                i_alloc,
    input logic                        i_free_valid,
    input logic   [3:0]                i_free_class,
    input logic   [3:0]                i_free_unit,
    input logic                        i_free_deferred,
    input logic   [7:0]                i_select
);

  // Both copies are wired to the same inputs, and their outputs are left open: epoch_seen_r reaches
  // the rest of the allocator only through close, so equal close signals give equal behaviour,
  // and the proof keeps only the cone of close.
  kl_node_alloc #(
      .WALK_STAGES      (1),
      .STAGE_RUN_LINES  ('{4}),
      .STAGE_LEAF_LINES ('{1}),
      .STAGE_FENCE_LINES('{2}),
      .ROOT_RUN_LINES   (4),
      .ROOT_FENCE_LINES (2),
      .RECORD_UNITS     (2),
      .DEFERRED_DEPTH   (2),
      .UNIT_W           (UNIT_W),
      .RESERVE_W        (RESERVE_W)
  ) u_gold (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_epoch           (i_epoch),
      .i_drain_valid     (i_drain_valid),
      .i_drain_epoch     (i_drain_epoch),
      .o_advance_request (),
      .o_ready           (),
      .i_reserve_valid   (i_reserve_valid),
      .o_reserve_ready   (),
      .i_reserve_count   (i_reserve_count),
      .i_reserve_check   (i_reserve_check),
      .o_reserve_granted (),
      .o_reserve_wait    (),
      .o_reserve_capacity(),
      .i_return_valid    (i_return_valid),
      .i_return_count    (i_return_count),
      .o_unit_valid      (),
      .o_unit            (),
      .i_alloc           (i_alloc),
      .i_free_valid      (i_free_valid),
      .o_free_ready      (),
      .i_free_class      (i_free_class),
      .i_free_unit       (i_free_unit),
      .i_free_deferred   (i_free_deferred),
      .i_select          (i_select),
      .o_free_count      (),
      .o_deferred_count  (),
      .o_corrected       (),
      .o_fatal           ()
  );

  kl_node_alloc_gate #(
      .WALK_STAGES      (1),
      .STAGE_RUN_LINES  ('{4}),
      .STAGE_LEAF_LINES ('{1}),
      .STAGE_FENCE_LINES('{2}),
      .ROOT_RUN_LINES   (4),
      .ROOT_FENCE_LINES (2),
      .RECORD_UNITS     (2),
      .DEFERRED_DEPTH   (2),
      .UNIT_W           (UNIT_W),
      .RESERVE_W        (RESERVE_W)
  ) u_gate (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_epoch           (i_epoch),
      .i_drain_valid     (i_drain_valid),
      .i_drain_epoch     (i_drain_epoch),
      .o_advance_request (),
      .o_ready           (),
      .i_reserve_valid   (i_reserve_valid),
      .o_reserve_ready   (),
      .i_reserve_count   (i_reserve_count),
      .i_reserve_check   (i_reserve_check),
      .o_reserve_granted (),
      .o_reserve_wait    (),
      .o_reserve_capacity(),
      .i_return_valid    (i_return_valid),
      .i_return_count    (i_return_count),
      .o_unit_valid      (),
      .o_unit            (),
      .i_alloc           (i_alloc),
      .i_free_valid      (i_free_valid),
      .o_free_ready      (),
      .i_free_class      (i_free_class),
      .i_free_unit       (i_free_unit),
      .i_free_deferred   (i_free_deferred),
      .i_select          (i_select),
      .o_free_count      (),
      .o_deferred_count  (),
      .o_corrected       (),
      .o_fatal           ()
  );

  // Both copies power up in an arbitrary state and are reset in the first cycle. The epoch
  // tracker is reset with the allocator, so its epoch is zero in the cycle after a reset.
  logic first_r = 1'b1;
  logic after_reset_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    after_reset_r <= !i_rst_n;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (after_reset_r) assume (i_epoch == '0);
  end

  always_comb begin
    if (!first_r) begin
      assert (u_gold.close == u_gate.close);
      assert (u_gold.epoch_r == u_gate.epoch_r);
      assert ((u_gold.epoch_seen_r == u_gate.epoch_seen_r) ||
              (after_reset_r && (u_gold.epoch_r == '0)));
    end
  end

endmodule
