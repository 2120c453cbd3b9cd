module kl_node_alloc_formal
  import kl_pkg::*;
#(
    parameter  int unsigned WALK_STAGES     = 1,
    parameter  int unsigned RUN_LINES       = 3,
    parameter  int unsigned LEAF_LINES      = 2,
    parameter  int unsigned ROOT_RUN_LINES  = 2,
    parameter  int unsigned LIST_UNITS      = 2,
    parameter  int unsigned DEFERRED_DEPTH  = 4,
    parameter  int unsigned UNIT_W          = 6,
    parameter  int unsigned RESERVE_W       = 3,
    parameter  int unsigned FLIGHT_MAX      = 2,
    parameter  int unsigned FLIGHT_W        = 2,
    localparam int unsigned STAGE_CLASSES   = 5,
    localparam int unsigned ROOT_CLASS_BASE = STAGE_CLASSES * WALK_STAGES,
    localparam int unsigned NUM_CLASSES     = ROOT_CLASS_BASE + 5,
    localparam int unsigned CLASS_W         = $clog2(NUM_CLASSES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookups and flips
    input logic   i_admit,
    input logic   i_release,
    input epoch_t i_release_epoch,
    input logic   i_flip,

    // change side
    input logic                                  i_reserve_valid,
    input logic [NUM_CLASSES-1:0][RESERVE_W-1:0] i_reserve_count,
    input logic                                  i_reserve_check,
    input logic                                  i_return_valid,
    input logic [NUM_CLASSES-1:0][RESERVE_W-1:0] i_return_count,
    input logic [NUM_CLASSES-1:0]                i_alloc,
    input logic                                  i_free_valid,
    input logic [    CLASS_W-1:0]                i_free_class,
    input logic [     UNIT_W-1:0]                i_free_unit,
    input logic                                  i_free_deferred,
    input logic [            7:0]                i_select
);

  localparam int unsigned STAGE_RUN_LINES[WALK_STAGES] = '{default: RUN_LINES};
  localparam int unsigned STAGE_LEAF_LINES[WALK_STAGES] = '{default: LEAF_LINES};
  localparam int unsigned STAGE_FENCE_LINES[WALK_STAGES] = '{default: LIST_UNITS};
  localparam int unsigned STAGE_RESERVE[WALK_STAGES] = '{default: 1};
  localparam int unsigned STAGE_LEAF_RESERVE[WALK_STAGES] = '{default: 1};
  localparam int unsigned STAGE_FENCE_RESERVE[WALK_STAGES] = '{default: 1};
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_UNITS + 1);

  epoch_t epoch;
  logic [NUM_EPOCHS-1:0] live;
  epoch_t oldest;
  logic drain_valid;
  epoch_t drain_epoch;
  logic advance_request;
  logic ready;
  logic reserve_ready;
  logic reserve_granted;
  logic reserve_wait;
  logic reserve_capacity;
  logic [NUM_CLASSES-1:0] unit_valid;
  logic [NUM_CLASSES-1:0][UNIT_W-1:0] unit;
  logic free_ready;
  logic [31:0] free_count;
  logic [31:0] deferred_count;
  logic corrected;
  logic fatal;
  logic [FLIGHT_W-1:0] in_flight[NUM_EPOCHS];
  logic free_known;
  logic [31:0] reserved[NUM_CLASSES];

  kl_epoch_tracker u_epoch_tracker (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_epoch        (epoch),
      .i_admit        (i_admit),
      .i_release      (i_release),
      .i_release_epoch(i_release_epoch),
      .i_flip         (i_flip || reserve_wait || advance_request),
      .o_live         (live),
      .o_oldest       (oldest),
      .o_drain_valid  (drain_valid),
      .o_drain_epoch  (drain_epoch)
  );

  kl_node_alloc #(
      .WALK_STAGES        (WALK_STAGES),
      .STAGE_RUN_LINES    (STAGE_RUN_LINES),
      .STAGE_LEAF_LINES   (STAGE_LEAF_LINES),
      .STAGE_FENCE_LINES  (STAGE_FENCE_LINES),
      .ROOT_RUN_LINES     (ROOT_RUN_LINES),
      .ROOT_FENCE_LINES   (LIST_UNITS),
      .RECORD_UNITS       (LIST_UNITS),
      .STAGE_RESERVE      (STAGE_RESERVE),
      .STAGE_LEAF_RESERVE (STAGE_LEAF_RESERVE),
      .STAGE_FENCE_RESERVE(STAGE_FENCE_RESERVE),
      .ROOT_RESERVE       (1),
      .ROOT_FENCE_RESERVE (1),
      .DEFERRED_DEPTH     (DEFERRED_DEPTH),
      .UNIT_W             (UNIT_W),
      .RESERVE_W          (RESERVE_W)
  ) u_node_alloc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_epoch           (epoch),
      .i_drain_valid     (drain_valid),
      .i_drain_epoch     (drain_epoch),
      .o_advance_request (advance_request),
      .o_ready           (ready),
      .i_reserve_valid   (i_reserve_valid),
      .o_reserve_ready   (reserve_ready),
      .i_reserve_count   (i_reserve_count),
      .i_reserve_check   (i_reserve_check),
      .o_reserve_granted (reserve_granted),
      .o_reserve_wait    (reserve_wait),
      .o_reserve_capacity(reserve_capacity),
      .i_return_valid    (i_return_valid),
      .i_return_count    (i_return_count),
      .o_unit_valid      (unit_valid),
      .o_unit            (unit),
      .i_alloc           (i_alloc),
      .i_free_valid      (i_free_valid),
      .o_free_ready      (free_ready),
      .i_free_class      (i_free_class),
      .i_free_unit       (i_free_unit),
      .i_free_deferred   (i_free_deferred),
      .i_select          (i_select),
      .o_free_count      (free_count),
      .o_deferred_count  (deferred_count),
      .o_corrected       (corrected),
      .o_fatal           (fatal)
  );

  kl_node_alloc_props #(
      .WALK_STAGES      (WALK_STAGES),
      .STAGE_RUN_LINES  (STAGE_RUN_LINES),
      .STAGE_LEAF_LINES (STAGE_LEAF_LINES),
      .STAGE_FENCE_LINES(STAGE_FENCE_LINES),
      .ROOT_RUN_LINES   (ROOT_RUN_LINES),
      .ROOT_FENCE_LINES (LIST_UNITS),
      .RECORD_UNITS     (LIST_UNITS),
      .UNIT_W           (UNIT_W),
      .RESERVE_W        (RESERVE_W),
      .FLIGHT_W         (FLIGHT_W)
  ) u_props (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_epoch          (epoch),
      .i_admit          (i_admit),
      .i_release        (i_release),
      .i_release_epoch  (i_release_epoch),
      .i_reserve_valid  (i_reserve_valid),
      .i_reserve_ready  (reserve_ready),
      .i_reserve_count  (i_reserve_count),
      .i_reserve_granted(reserve_granted),
      .i_return_valid   (i_return_valid),
      .i_return_count   (i_return_count),
      .i_unit           (unit),
      .i_alloc          (i_alloc),
      .i_free_valid     (i_free_valid),
      .i_free_ready     (free_ready),
      .i_free_class     (i_free_class),
      .i_free_unit      (i_free_unit),
      .i_free_deferred  (i_free_deferred),
      .i_select         (i_select),
      .i_free_count     (free_count),
      .i_deferred_count (deferred_count),
      .o_in_flight      (in_flight),
      .o_free_known     (free_known),
      .o_reserved       (reserved)
  );

  // environment
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);

    // lookups in flight stay few, and only a lookup in flight is released
    if (i_admit) assume (in_flight[epoch] < FLIGHT_W'(FLIGHT_MAX));
    if (i_release) assume (in_flight[i_release_epoch] != '0);

    // allocation and return only against reservations held, and only a piece or unit that is out
    // is freed, with its own class
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (i_alloc[c]) assume (unit_valid[c]);
      assume ((32'(i_alloc[c]) + (i_return_valid ? 32'(i_return_count[c]) : 0)) <= reserved[c]);
    end
    if (i_free_valid) assume (free_known);
  end

`ifdef KL_LEMMAS
  // Invariants that make the properties inductive. They look inside the design, which only this
  // top does, and restate the design's own assertions together with the links to the shadow.
  localparam int unsigned TRACKER_COUNT_W = $clog2(CB_DEPTH + 1);

  epoch_t tracker_current;
  epoch_t tracker_drain;
  epoch_t alloc_epoch;
  epoch_t current_rel;
  epoch_t alloc_rel;

  assign tracker_current = u_epoch_tracker.current_r;
  assign tracker_drain = u_epoch_tracker.drain_epoch_r;
  assign alloc_epoch = u_node_alloc.epoch_r;
  assign current_rel = tracker_current - tracker_drain;
  assign alloc_rel = alloc_epoch - tracker_drain;

  always_comb begin
    if (!first_r) begin
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        assert (u_epoch_tracker.count_r[e] == TRACKER_COUNT_W'(in_flight[e]));
        assert (in_flight[e] <= FLIGHT_W'(FLIGHT_MAX));
        assert ((in_flight[e] == '0) || (epoch_t'(epoch_t'(e) - tracker_drain) <= current_rel));
      end
      if (!u_node_alloc.epoch_seen_r) begin
        assert ((alloc_epoch == '0) && (tracker_current == '0) && (tracker_drain == '0));
      end else begin
        assert ((tracker_current == alloc_epoch) || (tracker_current == epoch_t'(alloc_epoch + 1'b1)));
      end
      assert (alloc_rel <= current_rel);
      assert (u_props.request_pending_r ==
              (u_node_alloc.granted_r || u_node_alloc.wait_r || u_node_alloc.capacity_r));
    end
  end

  // budgets held: no shadow count wraps, and each pool kind holds its class's reservations
  function automatic logic [31:0] pending_grant(int unsigned c);
    return (u_props.request_pending_r && u_node_alloc.granted_r) ? 32'(u_props.request_r[c]) : 0;
  endfunction

  always_comb begin
    if (!first_r) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        assert (u_props.reserved_r[c] <= 4 * RUN_LINES);
      end
      for (int unsigned k = 0; k < 3; k++) begin
        assert (32'(u_node_alloc.u_root_pool.held_r[k]) ==
                (u_props.reserved_r[ROOT_CLASS_BASE+k] + pending_grant(ROOT_CLASS_BASE + k)));
      end
    end
  end

  // pools, conservation in quarters
  for (genvar s = 0; s < WALK_STAGES; s++) begin : g_stage_lemma
    always_comb begin
      if (!first_r) begin
        for (int unsigned k = 0; k < 4; k++) begin
          assert (32'(u_node_alloc.g_stage[s].u_pool.held_r[k]) ==
                  (u_props.reserved_r[STAGE_CLASSES*s+k] + pending_grant(STAGE_CLASSES * s + k)));
        end
      end
    end

    kl_pool_lemma #(
        .LINES(RUN_LINES),
        .KINDS(4)
    ) u_pool_lemma (
        .i_check            (!first_r && i_rst_n),
        .i_quarters         (u_node_alloc.g_stage[s].u_pool.quarters_r),
        .i_deferred_quarters(u_node_alloc.g_stage[s].u_pool.deferred_quarters_r),
        .i_buffer_valid     (u_node_alloc.g_stage[s].u_pool.buffer_valid_r),
        .i_queue_count      (u_node_alloc.g_stage[s].u_pool.queue_count_r),
        .i_queue_kind       (u_node_alloc.g_stage[s].u_pool.queue_kind_r),
        .i_stage            (u_node_alloc.g_stage[s].u_pool.u_search.stage_r),
        .i_fill             (u_node_alloc.g_stage[s].u_pool.u_search.fill_r),
        .i_release          (u_node_alloc.g_stage[s].u_pool.u_search.release_r),
        .i_kind             (u_node_alloc.g_stage[s].u_pool.u_search.kind_r),
        .i_done             (u_node_alloc.g_stage[s].u_pool.u_search.done_r),
        .i_done_fill        (u_node_alloc.g_stage[s].u_pool.u_search.done_fill_r),
        .i_done_release     (u_node_alloc.g_stage[s].u_pool.u_search.done_release_r),
        .i_done_kind        (u_node_alloc.g_stage[s].u_pool.u_search.done_kind_r),
        .i_taken            (u_props.pool_taken_r[s])
    );
  end

  kl_pool_lemma #(
      .LINES(ROOT_RUN_LINES),
      .KINDS(3)
  ) u_root_pool_lemma (
      .i_check            (!first_r && i_rst_n),
      .i_quarters         (u_node_alloc.u_root_pool.quarters_r),
      .i_deferred_quarters(u_node_alloc.u_root_pool.deferred_quarters_r),
      .i_buffer_valid     (u_node_alloc.u_root_pool.buffer_valid_r),
      .i_queue_count      (u_node_alloc.u_root_pool.queue_count_r),
      .i_queue_kind       (u_node_alloc.u_root_pool.queue_kind_r),
      .i_stage            (u_node_alloc.u_root_pool.u_search.stage_r),
      .i_fill             (u_node_alloc.u_root_pool.u_search.fill_r),
      .i_release          (u_node_alloc.u_root_pool.u_search.release_r),
      .i_kind             (u_node_alloc.u_root_pool.u_search.kind_r),
      .i_done             (u_node_alloc.u_root_pool.u_search.done_r),
      .i_done_fill        (u_node_alloc.u_root_pool.u_search.done_fill_r),
      .i_done_release     (u_node_alloc.u_root_pool.u_search.done_release_r),
      .i_done_kind        (u_node_alloc.u_root_pool.u_search.done_kind_r),
      .i_taken            (u_props.pool_taken_r[WALK_STAGES])
  );

  // lists: every unit in one place and reuse only after the grace period
  `define KL_LIST_LEMMA(NAME, PATH, LIST, CLASS) \
    kl_free_list_lemma #( \
        .CAPACITY(LIST_UNITS), \
        .COUNT_W (LIST_COUNT_W), \
        .UNITS   (LIST_UNITS) \
    ) NAME ( \
        .i_check                 (!first_r), \
        .i_tracker_drain         (tracker_drain), \
        .i_alloc_rel             (alloc_rel), \
        .i_tail                  (PATH.tail_r), \
        .i_head                  (PATH.head_r), \
        .i_fetchable             (PATH.fetchable_r), \
        .i_deferred              (PATH.deferred_r), \
        .i_open                  (PATH.open_r), \
        .i_closed                (PATH.closed_r), \
        .i_watermark             (PATH.watermark_r), \
        .i_free                  (PATH.free_r), \
        .i_available             (PATH.available_r), \
        .i_reserved              (PATH.reserved_r), \
        .i_allocated             (PATH.allocated_r), \
        .i_buffer_count          (PATH.buffer_count_r), \
        .i_fetch                 (PATH.fetch_r), \
        .i_buffer_unit           (PATH.buffer_unit_r), \
        .i_word                  (PATH.u_ram.mem_r), \
        .i_ram_read              (PATH.u_ram.read_r), \
        .i_ram_address           (PATH.u_ram.g_array.address_r), \
        .i_ram_line              (PATH.u_ram.line_r), \
        .i_shadow_allocated_count(u_props.allocated_count_r[LIST]), \
        .i_shadow_reserved       (u_props.reserved_r[CLASS] + \
                                  ((u_props.request_pending_r && u_node_alloc.granted_r) ? \
                                   32'(u_props.request_r[CLASS]) : 0)), \
        .i_shadow_allocated      (u_props.allocated_r[LIST]), \
        .i_shadow_blocking       (u_props.blocking_r[LIST]) \
    );

  for (genvar s = 0; s < WALK_STAGES; s++) begin : g_fence_lemma
    `KL_LIST_LEMMA(u_lemma, u_node_alloc.g_stage[s].u_fence, s, STAGE_CLASSES * s + 4)
  end
  `KL_LIST_LEMMA(u_root_fence_lemma, u_node_alloc.g_list[0].u_free_list, WALK_STAGES,
                 ROOT_CLASS_BASE + 3)
  `KL_LIST_LEMMA(u_record_lemma, u_node_alloc.g_list[1].u_free_list, WALK_STAGES + 1,
                 ROOT_CLASS_BASE + 4)
  `undef KL_LIST_LEMMA
`endif

  // reachability: waits and refusals, a quarter carved from a line whose other pieces are out, a
  // line made whole again by a free, and a leaf-backed line lent to a plain kind
  logic checked_r;
  logic carved;
  logic merged;
  logic lent;

  always_ff @(posedge i_clk) begin
    checked_r <= i_reserve_valid && reserve_ready && i_reserve_check;
  end

  assign carved = u_node_alloc.g_stage[0].u_pool.done &&
      u_node_alloc.g_stage[0].u_pool.done_fill &&
      (u_node_alloc.g_stage[0].u_pool.done_old_mask != 4'b1111) &&
      (u_node_alloc.g_stage[0].u_pool.done_new_mask != 4'b0000);
  assign merged = u_node_alloc.g_stage[0].u_pool.done &&
      !u_node_alloc.g_stage[0].u_pool.done_fill &&
      (u_node_alloc.g_stage[0].u_pool.done_old_mask != 4'b0000) &&
      (u_node_alloc.g_stage[0].u_pool.done_new_mask == 4'b1111);
  assign lent = i_alloc[2] && (32'(unit[2] >> 2) < LEAF_LINES);

  always_comb begin
    if (i_rst_n) begin
      cover (reserve_wait);
      cover (reserve_capacity);
      cover (reserve_capacity && checked_r);
      cover (carved);
      cover (merged);
      cover (lent);
    end
  end

endmodule
