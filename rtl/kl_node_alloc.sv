module kl_node_alloc
  import kl_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES              = 2,
    parameter  int unsigned CAPACITY   [NUM_CLASSES] = '{default: 4},
    parameter  int unsigned UNIT_W                   = 2,
    parameter  int unsigned RESERVE_W                = 6,
    parameter  int unsigned RESERVE    [NUM_CLASSES] = '{default: 0},
    localparam int unsigned CLASS_W                  = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // epochs
    input epoch_t i_epoch,
    input logic   i_drain_valid,
    input epoch_t i_drain_epoch,

    // reservations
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

  localparam int unsigned COUNT_W = UNIT_W + 1;

  logic active_r;
  logic active;
  epoch_t epoch_r;
  logic epoch_seen_r;
  logic close;
  logic free_accept;
  logic reserve_take;
  logic grant;
  logic granted_r;
  logic wait_r;
  logic capacity_r;
  logic [31:0] free_count_r;
  logic [31:0] deferred_count_r;
  logic [31:0] free_count_nxt;
  logic [31:0] deferred_count_nxt;
  logic corrected_r;
  logic fatal_r;

  logic [NUM_CLASSES-1:0] fits;
  logic [NUM_CLASSES-1:0] covers;
  logic [NUM_CLASSES-1:0] hungry;
  logic [NUM_CLASSES-1:0] unit_valid;
  logic [NUM_CLASSES-1:0] corrected;
  logic [NUM_CLASSES-1:0] uncorrectable;
  logic [COUNT_W-1:0] free[NUM_CLASSES];
  logic [COUNT_W-1:0] deferred[NUM_CLASSES];

  // An epoch closes when the tracker's current epoch moves on. It is seen one cycle late, so every
  // deferred free tagged with the closing epoch is already counted in the open count.
  assign close = epoch_seen_r && (i_epoch != epoch_r);

  assign free_accept = i_free_valid && o_free_ready;
  assign reserve_take = i_reserve_valid && o_reserve_ready;
  // a request that fits is covered, checked or not, because the units not held by reservations
  // never outnumber the free and deferred ones
  assign grant = reserve_take && (&fits);

  // classes
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    localparam int unsigned POINTER_W = (CAPACITY[c] > 1) ? $clog2(CAPACITY[c]) : 1;
    localparam logic [CLASS_W-1:0] CLASS = CLASS_W'(c);

    logic [POINTER_W-1:0] unit;

    kl_free_list #(
        .CAPACITY (CAPACITY[c]),
        .COUNT_W  (COUNT_W),
        .RESERVE_W(RESERVE_W),
        .RESERVE  (RESERVE[c])
    ) u_free_list (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_close        (close),
        .i_close_epoch  (epoch_r),
        .i_drain        (i_drain_valid),
        .i_drain_epoch  (i_drain_epoch),
        .i_request      (i_reserve_count[c]),
        .i_check        (i_reserve_check),
        .o_fits         (fits[c]),
        .o_covers       (covers[c]),
        .i_grant        (grant),
        .i_return       (i_return_valid),
        .i_return_count (i_return_count[c]),
        .o_unit_valid   (unit_valid[c]),
        .o_unit         (unit),
        .i_alloc        (i_alloc[c]),
        .i_free         (free_accept && (i_free_class == CLASS)),
        .i_free_deferred(i_free_deferred),
        .i_free_unit    (i_free_unit[POINTER_W-1:0]),
        .o_hungry       (hungry[c]),
        .o_free         (free[c]),
        .o_deferred     (deferred[c]),
        .o_corrected    (corrected[c]),
        .o_uncorrectable(uncorrectable[c])
    );

    always_comb begin
      o_unit[c] = '0;
      o_unit[c][POINTER_W-1:0] = unit;
    end
  end

  // Gate with the reset so that no transfer is offered in the first cycle of a reset, before the
  // registers have cleared.
  assign active = active_r && i_rst_n;
  assign o_unit_valid = active ? unit_valid : '0;

  // A class whose list has units but whose buffer is empty takes the ram port for one read, so a
  // stream of frees cannot starve its allocations.
  assign o_free_ready = active && !(|hungry);
  assign o_reserve_ready = active;

  // counts for the register file
  always_comb begin
    free_count_nxt = '0;
    deferred_count_nxt = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (i_select == 8'(c)) begin
        free_count_nxt = 32'(free[c]);
        deferred_count_nxt = 32'(deferred[c]);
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
      corrected_r <= 1'b0;
      fatal_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
      epoch_r <= i_epoch;
      epoch_seen_r <= 1'b1;
      granted_r <= grant;
      wait_r <= reserve_take && !(&fits) && (&covers);
      capacity_r <= reserve_take && !(&covers);
      free_count_r <= free_count_nxt;
      deferred_count_r <= deferred_count_nxt;
      corrected_r <= |corrected;
      fatal_r <= fatal_r || (|uncorrectable);
    end
  end

  assign o_reserve_granted = granted_r;
  assign o_reserve_wait = wait_r;
  assign o_reserve_capacity = capacity_r;
  assign o_free_count = free_count_r;
  assign o_deferred_count = deferred_count_r;
  assign o_corrected = corrected_r;
  assign o_fatal = fatal_r;

  // configuration checks
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    if ((CAPACITY[c] == 0) || (CAPACITY[c] > (1 << UNIT_W))) begin : g_bad_capacity
      $error("class capacity must be between 1 and 2**UNIT_W");
    end
    if (RESERVE[c] >= CAPACITY[c]) begin : g_bad_reserve
      $error("a class reserve must be smaller than its capacity");
    end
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_take && (&fits) |-> (&covers));

  a_answer_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserve_take |=> (granted_r || wait_r || capacity_r));

  a_no_return_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |-> !i_return_valid);

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc & ~o_unit_valid) == '0);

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
