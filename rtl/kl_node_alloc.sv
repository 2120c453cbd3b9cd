module kl_node_alloc
  import kl_pkg::*;
#(
    parameter  int unsigned WALK_STAGES                      = NUM_WALK_STAGES,
    parameter  int unsigned STAGE_RUN_LINES    [WALK_STAGES] = '{default: 1024},
    parameter  int unsigned STAGE_LEAF_LINES   [WALK_STAGES] = '{default: 128},
    parameter  int unsigned STAGE_FENCE_LINES  [WALK_STAGES] = '{default: 256},
    parameter  int unsigned ROOT_RUN_LINES                   = 1024,
    parameter  int unsigned ROOT_FENCE_LINES                 = 256,
    parameter  int unsigned RECORD_UNITS                     = 1024,
    parameter  int unsigned STAGE_RESERVE      [WALK_STAGES] = '{default: 0},
    parameter  int unsigned STAGE_LEAF_RESERVE [WALK_STAGES] = '{default: 0},
    parameter  int unsigned STAGE_FENCE_RESERVE[WALK_STAGES] = '{default: 0},
    parameter  int unsigned ROOT_RESERVE                     = 0,
    parameter  int unsigned ROOT_FENCE_RESERVE               = 0,
    parameter  int unsigned DEFERRED_DEPTH                   = 1024,
    parameter  int unsigned UNIT_W                           = 20,
    parameter  int unsigned RESERVE_W                        = 6,
    localparam int unsigned STAGE_CLASSES                    = 5,
    localparam int unsigned ROOT_CLASS_BASE                  = STAGE_CLASSES * WALK_STAGES,
    localparam int unsigned NUM_CLASSES                      = ROOT_CLASS_BASE + 5,
    localparam int unsigned CLASS_W                          = $clog2(NUM_CLASSES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // epochs
    input  epoch_t i_epoch,
    input  logic   i_drain_valid,
    input  epoch_t i_drain_epoch,
    output logic   o_advance_request,
    output logic   o_deferred_any,

    // reservations
    output logic                                  o_ready,
    input  logic                                  i_reserve_valid,
    output logic                                  o_reserve_ready,
    input  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] i_reserve_count,
    input  logic                                  i_reserve_check,
    output logic                                  o_reserve_granted,
    output logic                                  o_reserve_wait,
    output logic                                  o_reserve_capacity,
    input  logic                                  i_return_valid,
    input  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] i_return_count,

    // allocation
    output logic [NUM_CLASSES-1:0]             o_unit_valid,
    output logic [NUM_CLASSES-1:0][UNIT_W-1:0] o_unit,
    input  logic [NUM_CLASSES-1:0]             i_alloc,

    // frees
    input  logic               i_free_valid,
    output logic               o_free_ready,
    input  logic [CLASS_W-1:0] i_free_class,
    input  logic [ UNIT_W-1:0] i_free_unit,
    input  logic               i_free_deferred,

    // status
    input  logic [ 7:0] i_select,
    output logic [31:0] o_free_count,
    output logic [31:0] o_deferred_count,
    output logic        o_corrected,
    output logic        o_fatal
);

  // class numbering of kl_update_pkg: per stage quarter, half, line, leaf-backed line and fence,
  // then the root quarter, half, line and fence, then record numbers
  localparam int unsigned STAGE_KINDS = 4;
  localparam int unsigned ROOT_KINDS = 3;
  localparam int unsigned CLASS_FENCE = 4;
  localparam int unsigned ROOT_FENCE_CLASS = ROOT_CLASS_BASE + ROOT_KINDS;
  localparam int unsigned RECORD_CLASS = ROOT_FENCE_CLASS + 1;
  localparam int unsigned ROOT_POOL_UNIT_W = $clog2(ROOT_RUN_LINES) + 2;

  function automatic int unsigned count_width(int unsigned capacity);
    return $clog2(capacity + 1);
  endfunction

  logic active_r;
  logic active;
  logic ready;
  epoch_t epoch_r;
  logic epoch_seen_r;
  logic close;
  logic free_accept;
  logic reserve_take;
  logic fits;
  logic covers;
  logic grant;
  logic granted_r;
  logic wait_r;
  logic capacity_r;
  logic [31:0] free_count_r;
  logic [31:0] deferred_count_r;
  logic [31:0] free_count_nxt;
  logic [31:0] deferred_count_nxt;
  logic deferred_any_r;
  logic deferred_any_nxt;
  logic corrected_r;
  logic fatal_r;

  // per memory: the stage pools, the stage fence lists, the root pool, root fence list and records
  logic [WALK_STAGES-1:0] stage_fits;
  logic [WALK_STAGES-1:0] stage_covers;
  logic [WALK_STAGES-1:0] stage_advance;
  logic [WALK_STAGES-1:0] stage_ready;
  logic [WALK_STAGES-1:0] stage_free_ready;
  logic [WALK_STAGES-1:0] stage_corrected;
  logic [WALK_STAGES-1:0] stage_uncorrectable;
  logic [WALK_STAGES-1:0] fence_fits;
  logic [WALK_STAGES-1:0] fence_covers;
  logic [WALK_STAGES-1:0] fence_hungry;
  logic [WALK_STAGES-1:0] fence_corrected;
  logic [WALK_STAGES-1:0] fence_uncorrectable;
  logic root_fits;
  logic root_covers;
  logic root_advance;
  logic root_ready;
  logic root_free_ready;
  logic root_corrected;
  logic root_uncorrectable;
  logic [1:0] list_fits;
  logic [1:0] list_covers;
  logic [1:0] list_hungry;
  logic [1:0] list_corrected;
  logic [1:0] list_uncorrectable;

  logic [NUM_CLASSES-1:0] unit_valid;
  logic [31:0] class_free[NUM_CLASSES];
  logic [31:0] class_deferred[NUM_CLASSES];

  // An epoch closes when the tracker's current epoch moves on. It is seen one cycle late, so every
  // deferred free tagged with the closing epoch is already counted in the open count.
  assign close = epoch_seen_r && (i_epoch != epoch_r);

  assign free_accept = i_free_valid && o_free_ready;
  assign reserve_take = i_reserve_valid && o_reserve_ready;
  assign fits = (&stage_fits) && (&fence_fits) && root_fits && (&list_fits);
  assign covers = (&stage_covers) && (&fence_covers) && root_covers && (&list_covers);
  // The reserve enters only the capacity decision, against free and deferred units. A grant needs
  // only the units that granted budgets do not hold, so adds in flight are not limited to the
  // units above the reserve.
  assign grant = reserve_take && fits && covers;

  // walk stages
  for (genvar s = 0; s < WALK_STAGES; s++) begin : g_stage
    localparam int unsigned BASE = STAGE_CLASSES * s;
    localparam int unsigned POOL_UNIT_W = $clog2(STAGE_RUN_LINES[s]) + 2;
    localparam int unsigned FENCE_POINTER_W = (STAGE_FENCE_LINES[s] > 1) ? $clog2(
        STAGE_FENCE_LINES[s]
    ) : 1;
    localparam int unsigned FENCE_COUNT_W = count_width(STAGE_FENCE_LINES[s]);

    logic [STAGE_KINDS-1:0][RESERVE_W-1:0] request;
    logic [STAGE_KINDS-1:0][RESERVE_W-1:0] return_count;
    logic [STAGE_KINDS-1:0] pool_unit_valid;
    logic [STAGE_KINDS-1:0][POOL_UNIT_W-1:0] pool_unit;
    logic [STAGE_KINDS-1:0][31:0] pool_free_count;
    logic [STAGE_KINDS-1:0][31:0] pool_deferred_count;
    logic pool_free;
    logic [1:0] pool_free_kind;
    logic [FENCE_POINTER_W-1:0] fence_unit;
    logic [FENCE_COUNT_W-1:0] fence_free;
    logic [FENCE_COUNT_W-1:0] fence_deferred;

    // run-line pool
    always_comb begin
      pool_free = 1'b0;
      pool_free_kind = '0;
      for (int unsigned k = 0; k < STAGE_KINDS; k++) begin
        request[k] = i_reserve_count[BASE+k];
        return_count[k] = i_return_count[BASE+k];
        if (i_free_class == CLASS_W'(BASE + k)) begin
          pool_free = free_accept;
          pool_free_kind = 2'(k);
        end
      end
    end

    kl_pool #(
        .LINES         (STAGE_RUN_LINES[s]),
        .LEAF_LINES    (STAGE_LEAF_LINES[s]),
        .KINDS         (STAGE_KINDS),
        .RESERVE_W     (RESERVE_W),
        .RESERVE       (STAGE_RESERVE[s]),
        .LEAF_RESERVE  (STAGE_LEAF_RESERVE[s]),
        .DEFERRED_DEPTH(DEFERRED_DEPTH)
    ) u_pool (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_close         (close),
        .i_close_epoch   (epoch_r),
        .i_drain         (i_drain_valid),
        .i_drain_epoch   (i_drain_epoch),
        .o_advance       (stage_advance[s]),
        .o_ready         (stage_ready[s]),
        .i_request       (request),
        .i_check         (i_reserve_check),
        .o_fits          (stage_fits[s]),
        .o_covers        (stage_covers[s]),
        .i_grant         (grant),
        .i_return        (i_return_valid),
        .i_return_count  (return_count),
        .o_unit_valid    (pool_unit_valid),
        .o_unit          (pool_unit),
        .i_alloc         (i_alloc[BASE+:STAGE_KINDS]),
        .i_free          (pool_free),
        .o_free_ready    (stage_free_ready[s]),
        .i_free_kind     (pool_free_kind),
        .i_free_unit     (i_free_unit[POOL_UNIT_W-1:0]),
        .i_free_deferred (i_free_deferred),
        .o_free_count    (pool_free_count),
        .o_deferred_count(pool_deferred_count),
        .o_corrected     (stage_corrected[s]),
        .o_uncorrectable (stage_uncorrectable[s])
    );

    for (genvar k = 0; k < STAGE_KINDS; k++) begin : g_kind
      assign unit_valid[BASE+k] = pool_unit_valid[k];
      assign o_unit[BASE+k] = UNIT_W'(pool_unit[k]);
      assign class_free[BASE+k] = pool_free_count[k];
      assign class_deferred[BASE+k] = pool_deferred_count[k];
    end

    // fence lines
    kl_free_list #(
        .CAPACITY (STAGE_FENCE_LINES[s]),
        .COUNT_W  (FENCE_COUNT_W),
        .RESERVE_W(RESERVE_W),
        .RESERVE  (STAGE_FENCE_RESERVE[s])
    ) u_fence (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_close        (close),
        .i_close_epoch  (epoch_r),
        .i_drain        (i_drain_valid),
        .i_drain_epoch  (i_drain_epoch),
        .i_request      (i_reserve_count[BASE+CLASS_FENCE]),
        .i_check        (i_reserve_check),
        .o_fits         (fence_fits[s]),
        .o_covers       (fence_covers[s]),
        .i_grant        (grant),
        .i_return       (i_return_valid),
        .i_return_count (i_return_count[BASE+CLASS_FENCE]),
        .o_unit_valid   (unit_valid[BASE+CLASS_FENCE]),
        .o_unit         (fence_unit),
        .i_alloc        (i_alloc[BASE+CLASS_FENCE]),
        .i_free         (free_accept && (i_free_class == CLASS_W'(BASE + CLASS_FENCE))),
        .i_free_deferred(i_free_deferred),
        .i_free_unit    (i_free_unit[FENCE_POINTER_W-1:0]),
        .o_hungry       (fence_hungry[s]),
        .o_free         (fence_free),
        .o_deferred     (fence_deferred),
        .o_corrected    (fence_corrected[s]),
        .o_uncorrectable(fence_uncorrectable[s])
    );

    assign o_unit[BASE+CLASS_FENCE] = UNIT_W'(fence_unit);
    assign class_free[BASE+CLASS_FENCE] = 32'(fence_free);
    assign class_deferred[BASE+CLASS_FENCE] = 32'(fence_deferred);
  end

  // root run-line pool
  logic [ROOT_KINDS-1:0][RESERVE_W-1:0] root_request;
  logic [ROOT_KINDS-1:0][RESERVE_W-1:0] root_return_count;
  logic [ROOT_KINDS-1:0] root_unit_valid;
  logic [ROOT_KINDS-1:0][ROOT_POOL_UNIT_W-1:0] root_unit;
  logic [ROOT_KINDS-1:0][31:0] root_free_count;
  logic [ROOT_KINDS-1:0][31:0] root_deferred_count;
  logic root_free;
  logic [1:0] root_free_kind;

  always_comb begin
    root_free = 1'b0;
    root_free_kind = '0;
    for (int unsigned k = 0; k < ROOT_KINDS; k++) begin
      root_request[k] = i_reserve_count[ROOT_CLASS_BASE+k];
      root_return_count[k] = i_return_count[ROOT_CLASS_BASE+k];
      if (i_free_class == CLASS_W'(ROOT_CLASS_BASE + k)) begin
        root_free = free_accept;
        root_free_kind = 2'(k);
      end
    end
  end

  kl_pool #(
      .LINES         (ROOT_RUN_LINES),
      .LEAF_LINES    (0),
      .KINDS         (ROOT_KINDS),
      .RESERVE_W     (RESERVE_W),
      .RESERVE       (ROOT_RESERVE),
      .LEAF_RESERVE  (0),
      .DEFERRED_DEPTH(DEFERRED_DEPTH)
  ) u_root_pool (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_close         (close),
      .i_close_epoch   (epoch_r),
      .i_drain         (i_drain_valid),
      .i_drain_epoch   (i_drain_epoch),
      .o_advance       (root_advance),
      .o_ready         (root_ready),
      .i_request       (root_request),
      .i_check         (i_reserve_check),
      .o_fits          (root_fits),
      .o_covers        (root_covers),
      .i_grant         (grant),
      .i_return        (i_return_valid),
      .i_return_count  (root_return_count),
      .o_unit_valid    (root_unit_valid),
      .o_unit          (root_unit),
      .i_alloc         (i_alloc[ROOT_CLASS_BASE+:ROOT_KINDS]),
      .i_free          (root_free),
      .o_free_ready    (root_free_ready),
      .i_free_kind     (root_free_kind),
      .i_free_unit     (i_free_unit[ROOT_POOL_UNIT_W-1:0]),
      .i_free_deferred (i_free_deferred),
      .o_free_count    (root_free_count),
      .o_deferred_count(root_deferred_count),
      .o_corrected     (root_corrected),
      .o_uncorrectable (root_uncorrectable)
  );

  for (genvar k = 0; k < ROOT_KINDS; k++) begin : g_root_kind
    assign unit_valid[ROOT_CLASS_BASE+k] = root_unit_valid[k];
    assign o_unit[ROOT_CLASS_BASE+k] = UNIT_W'(root_unit[k]);
    assign class_free[ROOT_CLASS_BASE+k] = root_free_count[k];
    assign class_deferred[ROOT_CLASS_BASE+k] = root_deferred_count[k];
  end

  // root fence lines and record numbers
  for (genvar l = 0; l < 2; l++) begin : g_list
    localparam int unsigned CLASS = (l == 0) ? ROOT_FENCE_CLASS : RECORD_CLASS;
    localparam int unsigned CAPACITY = (l == 0) ? ROOT_FENCE_LINES : RECORD_UNITS;
    localparam int unsigned RESERVE = (l == 0) ? ROOT_FENCE_RESERVE : 0;
    localparam int unsigned POINTER_W = (CAPACITY > 1) ? $clog2(CAPACITY) : 1;
    localparam int unsigned COUNT_W = count_width(CAPACITY);

    logic [POINTER_W-1:0] unit;
    logic [  COUNT_W-1:0] free;
    logic [  COUNT_W-1:0] deferred;

    kl_free_list #(
        .CAPACITY (CAPACITY),
        .COUNT_W  (COUNT_W),
        .RESERVE_W(RESERVE_W),
        .RESERVE  (RESERVE)
    ) u_free_list (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_close        (close),
        .i_close_epoch  (epoch_r),
        .i_drain        (i_drain_valid),
        .i_drain_epoch  (i_drain_epoch),
        .i_request      (i_reserve_count[CLASS]),
        .i_check        (i_reserve_check),
        .o_fits         (list_fits[l]),
        .o_covers       (list_covers[l]),
        .i_grant        (grant),
        .i_return       (i_return_valid),
        .i_return_count (i_return_count[CLASS]),
        .o_unit_valid   (unit_valid[CLASS]),
        .o_unit         (unit),
        .i_alloc        (i_alloc[CLASS]),
        .i_free         (free_accept && (i_free_class == CLASS_W'(CLASS))),
        .i_free_deferred(i_free_deferred),
        .i_free_unit    (i_free_unit[POINTER_W-1:0]),
        .o_hungry       (list_hungry[l]),
        .o_free         (free),
        .o_deferred     (deferred),
        .o_corrected    (list_corrected[l]),
        .o_uncorrectable(list_uncorrectable[l])
    );

    assign o_unit[CLASS] = UNIT_W'(unit);
    assign class_free[CLASS] = 32'(free);
    assign class_deferred[CLASS] = 32'(deferred);
  end

  // Gate with the reset so that no transfer is offered in the first cycle of a reset, before the
  // registers have cleared, and hold reservations and allocations until every pool has cleared
  // its bitmaps.
  assign ready = (&stage_ready) && root_ready;
  assign active = active_r && i_rst_n && ready;
  assign o_ready = ready;
  assign o_unit_valid = active ? unit_valid : '0;

  // A list whose units are all in its ram while its buffer is empty takes the ram port for one
  // read, so a stream of frees cannot starve its allocations.
  assign o_free_ready = active && (&stage_free_ready) && root_free_ready && !(|fence_hungry) &&
      !(|list_hungry);
  assign o_reserve_ready = active;

  assign o_advance_request = (|stage_advance) || root_advance;

  // counts for the register file, and any deferred unit for the dispatcher
  always_comb begin
    free_count_nxt = '0;
    deferred_count_nxt = '0;
    deferred_any_nxt = 1'b0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (class_deferred[c] != '0) deferred_any_nxt = 1'b1;
      if (i_select == 8'(c)) begin
        free_count_nxt = class_free[c];
        deferred_count_nxt = class_deferred[c];
      end
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      epoch_r <= '0;
      epoch_seen_r <= 1'b0;
      granted_r <= 1'b0;
      wait_r <= 1'b0;
      capacity_r <= 1'b0;
      free_count_r <= '0;
      deferred_count_r <= '0;
      deferred_any_r <= 1'b0;
      corrected_r <= 1'b0;
      fatal_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
      epoch_r <= i_epoch;
      epoch_seen_r <= 1'b1;
      granted_r <= grant;
      wait_r <= reserve_take && !fits && covers;
      capacity_r <= reserve_take && !covers;
      free_count_r <= free_count_nxt;
      deferred_count_r <= deferred_count_nxt;
      deferred_any_r <= deferred_any_nxt;
      corrected_r <= (|stage_corrected) || (|fence_corrected) || root_corrected ||
          (|list_corrected);
      fatal_r <= fatal_r || (|stage_uncorrectable) || (|fence_uncorrectable) ||
          root_uncorrectable || (|list_uncorrectable);
    end
  end

  assign o_reserve_granted = granted_r;
  assign o_reserve_wait = wait_r;
  assign o_reserve_capacity = capacity_r;
  assign o_free_count = free_count_r;
  assign o_deferred_count = deferred_count_r;
  assign o_deferred_any = deferred_any_r;
  assign o_corrected = corrected_r;
  assign o_fatal = fatal_r;

  // configuration checks
  for (genvar s = 0; s < WALK_STAGES; s++) begin : g_check
    if ((STAGE_RUN_LINES[s] < 2) || (($clog2(STAGE_RUN_LINES[s]) + 2) > UNIT_W)) begin : g_bad_run
      $error("a stage's run lines must be at least 2 and their pieces must fit UNIT_W");
    end
    if (STAGE_LEAF_LINES[s] > STAGE_RUN_LINES[s]) begin : g_bad_leaf
      $error("a stage's leaf-backed lines must be among its run lines");
    end
    if ((STAGE_FENCE_LINES[s] == 0) || (STAGE_FENCE_LINES[s] > (1 << UNIT_W))) begin : g_bad_fence
      $error("a stage's fence lines must be between 1 and 2**UNIT_W");
    end
    if ((STAGE_RESERVE[s] >= STAGE_RUN_LINES[s]) ||
        (STAGE_FENCE_RESERVE[s] >= STAGE_FENCE_LINES[s])) begin : g_bad_reserve
      $error("a stage's reserve must be smaller than its memory");
    end
    if ((STAGE_LEAF_RESERVE[s] != 0) && (STAGE_LEAF_RESERVE[s] >= STAGE_LEAF_LINES[s]))
    begin : g_bad_leaf_reserve
      $error("a stage's leaf-backed reserve must be smaller than its leaf-backed lines");
    end
  end

  if ((ROOT_RUN_LINES < 2) || (ROOT_POOL_UNIT_W > UNIT_W)) begin : g_bad_root_run
    $error("the root run lines must be at least 2 and their pieces must fit UNIT_W");
  end
  if ((ROOT_FENCE_LINES == 0) || (ROOT_FENCE_LINES > (1 << UNIT_W)) ||
      (RECORD_UNITS == 0) || (RECORD_UNITS > (1 << UNIT_W))) begin : g_bad_list
    $error("the root fence lines and record numbers must be between 1 and 2**UNIT_W");
  end
  if ((ROOT_RESERVE >= ROOT_RUN_LINES) || (ROOT_FENCE_RESERVE >= ROOT_FENCE_LINES))
  begin : g_bad_root_reserve
    $error("a root reserve must be smaller than its memory");
  end
  if (NUM_CLASSES > 256) begin : g_bad_classes
    $error("the select input reaches 256 classes");
  end

  // assertions
`ifndef SYNTHESIS
  a_answer_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {granted_r, wait_r, capacity_r}
  ));

  a_fits_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserve_take && !i_reserve_check && fits |-> covers);

  a_answer_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserve_take |=> (granted_r || wait_r || capacity_r));

  a_no_return_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |-> !i_return_valid);

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc & ~o_unit_valid) == '0);

  a_nothing_before_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !ready |-> (!o_reserve_ready && !o_free_ready && (o_unit_valid == '0)));

  a_free_class_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> (32'(i_free_class) < NUM_CLASSES));

  a_free_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> !$isunknown(
      {i_free_class, i_free_unit, i_free_deferred}
  ));

  a_epoch_steps_by_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close |-> ((i_epoch - epoch_r) == epoch_t'(1)));

  a_fatal_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fatal_r |=> fatal_r);
`endif

endmodule
