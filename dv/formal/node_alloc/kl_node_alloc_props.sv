module kl_node_alloc_props
  import kl_pkg::*;
#(
    parameter  int unsigned WALK_STAGES                          = 1,
    parameter  int unsigned STAGE_RUN_LINES        [WALK_STAGES] = '{default: 8},
    parameter  int unsigned STAGE_LEAF_LINES       [WALK_STAGES] = '{default: 2},
    parameter  int unsigned STAGE_FENCE_LINES      [WALK_STAGES] = '{default: 2},
    parameter  int unsigned ROOT_RUN_LINES                       = 2,
    parameter  int unsigned ROOT_FENCE_LINES                     = 2,
    parameter  int unsigned RECORD_UNITS                         = 2,
    parameter  int unsigned UNIT_W                               = 20,
    parameter  int unsigned RESERVE_W                            = 6,
    parameter  int unsigned FLIGHT_W                             = 8,
    localparam int unsigned STAGE_CLASSES                        = 5,
    localparam int unsigned ROOT_CLASS_BASE                      = STAGE_CLASSES * WALK_STAGES,
    localparam int unsigned NUM_CLASSES                          = ROOT_CLASS_BASE + 5,
    localparam int unsigned CLASS_W                              = $clog2(NUM_CLASSES),
    localparam int unsigned POOLS                                = WALK_STAGES + 1,
    localparam int unsigned LISTS                                = WALK_STAGES + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookups as the epoch tracker sees them
    input epoch_t i_epoch,
    input logic   i_admit,
    input logic   i_release,
    input epoch_t i_release_epoch,

    // allocator ports
    input logic                                  i_reserve_valid,
    input logic                                  i_reserve_ready,
    input logic [NUM_CLASSES-1:0][RESERVE_W-1:0] i_reserve_count,
    input logic                                  i_reserve_granted,
    input logic                                  i_return_valid,
    input logic [NUM_CLASSES-1:0][RESERVE_W-1:0] i_return_count,
    input logic [NUM_CLASSES-1:0][   UNIT_W-1:0] i_unit,
    input logic [NUM_CLASSES-1:0]                i_alloc,
    input logic                                  i_free_valid,
    input logic                                  i_free_ready,
    input logic [    CLASS_W-1:0]                i_free_class,
    input logic [     UNIT_W-1:0]                i_free_unit,
    input logic                                  i_free_deferred,
    input logic [            7:0]                i_select,
    input logic [           31:0]                i_free_count,
    input logic [           31:0]                i_deferred_count,

    // shadow state for the environment
    output logic [FLIGHT_W-1:0] o_in_flight[NUM_EPOCHS],
    output logic                o_free_known,
    output logic [        31:0] o_reserved [NUM_CLASSES]
);

  // memories: pool p is stage p's run lines or, last, the root's; list l is stage l's fence lines,
  // then the root fence lines and the record numbers
  function automatic int unsigned max_of(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned pool_lines(int unsigned p);
    return (p < WALK_STAGES) ? STAGE_RUN_LINES[p] : ROOT_RUN_LINES;
  endfunction

  function automatic int unsigned pool_leaf_lines(int unsigned p);
    return (p < WALK_STAGES) ? STAGE_LEAF_LINES[p] : 0;
  endfunction

  function automatic int unsigned pool_kinds(int unsigned p);
    return (p < WALK_STAGES) ? 4 : 3;
  endfunction

  function automatic int unsigned pool_class(int unsigned p, int unsigned kind);
    return (p < WALK_STAGES) ? STAGE_CLASSES * p + kind : ROOT_CLASS_BASE + kind;
  endfunction

  function automatic int unsigned list_units(int unsigned l);
    if (l < WALK_STAGES) return STAGE_FENCE_LINES[l];
    return (l == WALK_STAGES) ? ROOT_FENCE_LINES : RECORD_UNITS;
  endfunction

  function automatic int unsigned list_class(int unsigned l);
    if (l < WALK_STAGES) return STAGE_CLASSES * l + 4;
    return ROOT_CLASS_BASE + 3 + (l - WALK_STAGES);
  endfunction

  function automatic int unsigned max_quarters();
    int unsigned quarters;
    quarters = 0;
    for (int unsigned p = 0; p < POOLS; p++) quarters = max_of(quarters, 4 * pool_lines(p));
    return quarters;
  endfunction

  function automatic int unsigned max_units();
    int unsigned units;
    units = 0;
    for (int unsigned l = 0; l < LISTS; l++) units = max_of(units, list_units(l));
    return units;
  endfunction

  function automatic logic [3:0] piece_quarters(int unsigned kind, logic [1:0] quarter);
    case (kind)
      0: return 4'b0001 << quarter;
      1: return quarter[1] ? 4'b1100 : 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  localparam int unsigned QUARTERS = max_quarters();
  localparam int unsigned UNITS = max_units();

  logic [FLIGHT_W-1:0] in_flight_r[NUM_EPOCHS];
  logic free_accept;

  // pools in quarters: allocated quarters, the kind of a piece at its first quarter, and the
  // epochs that still hold a freed quarter
  logic [POOLS-1:0][QUARTERS-1:0] taken_r;
  logic [POOLS-1:0][QUARTERS-1:0] head_r;
  logic [1:0] head_kind_r[POOLS][QUARTERS];
  logic [POOLS-1:0][QUARTERS-1:0][NUM_EPOCHS-1:0] quarter_blocking_r;
  logic [31:0] pool_taken_r[POOLS];

  // lists in units
  logic [LISTS-1:0][UNITS-1:0] allocated_r;
  logic [LISTS-1:0][UNITS-1:0][NUM_EPOCHS-1:0] blocking_r;
  logic [31:0] allocated_count_r[LISTS];

  // reservations
  logic [31:0] reserved_r[NUM_CLASSES];
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] request_r;
  logic request_pending_r;

  // counts selected one cycle earlier
  logic count_check_r;
  logic count_pool_r;
  logic [31:0] selected_allocated_r;
  logic [31:0] selected_capacity_r;

  assign free_accept = i_free_valid && i_free_ready;

  // shadow update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        in_flight_r[e] <= '0;
      end
      taken_r <= '0;
      head_r <= '0;
      quarter_blocking_r <= '0;
      for (int unsigned p = 0; p < POOLS; p++) begin
        pool_taken_r[p] <= '0;
      end
      allocated_r <= '0;
      blocking_r <= '0;
      for (int unsigned l = 0; l < LISTS; l++) begin
        allocated_count_r[l] <= '0;
      end
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        reserved_r[c] <= '0;
      end
      request_pending_r <= 1'b0;
      count_check_r <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        in_flight_r[e] <= in_flight_r[e]
            + FLIGHT_W'(i_admit && (i_epoch == epoch_t'(e)))
            - FLIGHT_W'(i_release && (i_release_epoch == epoch_t'(e)));
      end

      // a quarter or unit stops being blocked by an epoch once it has had no lookup in flight
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        if (in_flight_r[e] == '0) begin
          for (int unsigned p = 0; p < POOLS; p++) begin
            for (int unsigned q = 0; q < QUARTERS; q++) quarter_blocking_r[p][q][e] <= 1'b0;
          end
          for (int unsigned l = 0; l < LISTS; l++) begin
            for (int unsigned u = 0; u < UNITS; u++) blocking_r[l][u][e] <= 1'b0;
          end
        end
      end

      // pool pieces taken and freed; a deferred free is blocked by every lookup in flight,
      // admissions included
      for (int unsigned p = 0; p < POOLS; p++) begin
        logic [31:0] count;
        count = pool_taken_r[p];
        for (int unsigned k = 0; k < pool_kinds(p); k++) begin
          if (i_alloc[pool_class(p, k)]) begin
            logic [31:0] first;
            logic [ 3:0] piece;
            first = 32'(i_unit[pool_class(p, k)]);
            piece = piece_quarters(k, first[1:0]);
            count = count + 32'($countones(piece));
            if (first < QUARTERS) begin
              head_r[p][first] <= 1'b1;
              head_kind_r[p][first] <= 2'(k);
            end
            for (int unsigned i = 0; i < 4; i++) begin
              if (piece[i] && (((first & ~32'd3) | i) < QUARTERS)) begin
                taken_r[p][(first&~32'd3)|i] <= 1'b1;
              end
            end
          end
        end
        for (int unsigned k = 0; k < pool_kinds(p); k++) begin
          if (free_accept && (32'(i_free_class) == pool_class(p, k))) begin
            logic [31:0] first;
            logic [ 3:0] piece;
            first = 32'(i_free_unit);
            piece = piece_quarters(k, first[1:0]);
            count = count - 32'($countones(piece));
            if (first < QUARTERS) head_r[p][first] <= 1'b0;
            for (int unsigned i = 0; i < 4; i++) begin
              if (piece[i] && (((first & ~32'd3) | i) < QUARTERS)) begin
                taken_r[p][(first&~32'd3)|i] <= 1'b0;
                for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
                  quarter_blocking_r[p][(first&~32'd3)|i][e] <= i_free_deferred &&
                      ((in_flight_r[e] != '0) || (i_admit && (i_epoch == epoch_t'(e))));
                end
              end
            end
          end
        end
        pool_taken_r[p] <= count;
      end

      // list units taken and freed
      for (int unsigned l = 0; l < LISTS; l++) begin
        logic [31:0] count;
        count = allocated_count_r[l];
        if (i_alloc[list_class(l)]) begin
          count = count + 1;
          if (32'(i_unit[list_class(l)]) < UNITS) allocated_r[l][i_unit[list_class(l)]] <= 1'b1;
        end
        if (free_accept && (32'(i_free_class) == list_class(l))) begin
          count = count - 1;
          if (32'(i_free_unit) < UNITS) begin
            allocated_r[l][i_free_unit] <= 1'b0;
            for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
              blocking_r[l][i_free_unit][e] <= i_free_deferred &&
                  ((in_flight_r[e] != '0) || (i_admit && (i_epoch == epoch_t'(e))));
            end
          end
        end
        allocated_count_r[l] <= count;
      end

      // reservations as granted, one cycle after the request
      request_pending_r <= i_reserve_valid && i_reserve_ready;
      request_r <= i_reserve_count;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        reserved_r[c] <= reserved_r[c]
            + ((request_pending_r && i_reserve_granted) ? 32'(request_r[c]) : 0)
            - (i_return_valid ? 32'(i_return_count[c]) : 0)
            - 32'(i_alloc[c]);
      end

      // counts shown one cycle after the select: a list's units, a pool's quarters
      count_check_r <= 1'b0;
      count_pool_r <= 1'b0;
      selected_allocated_r <= '0;
      selected_capacity_r <= '0;
      for (int unsigned l = 0; l < LISTS; l++) begin
        if (32'(i_select) == list_class(l)) begin
          count_check_r <= 1'b1;
          selected_allocated_r <= allocated_count_r[l];
          selected_capacity_r <= list_units(l);
        end
      end
      for (int unsigned p = 0; p < POOLS; p++) begin
        if (32'(i_select) == pool_class(p, 0)) begin
          count_check_r <= 1'b1;
          count_pool_r <= 1'b1;
          selected_allocated_r <= pool_taken_r[p];
          selected_capacity_r <= 4 * pool_lines(p);
        end
      end
    end
  end

  // properties
  logic [NUM_CLASSES-1:0] alloc_fresh;
  logic [NUM_CLASSES-1:0] alloc_drained;
  logic [NUM_CLASSES-1:0] alloc_in_range;
  logic [NUM_CLASSES-1:0] alloc_apart;
  logic conservation;

  for (genvar p = 0; p < POOLS; p++) begin : g_pool
    for (genvar k = 0; k < pool_kinds(p); k++) begin : g_kind
      localparam int unsigned CLASS = pool_class(p, k);

      logic [31:0] first;
      logic [31:0] line;
      logic [ 3:0] piece;

      assign first = 32'(i_unit[CLASS]);
      assign line  = first >> 2;
      assign piece = piece_quarters(k, first[1:0]);

      // the piece's quarters are neither out nor held by a lookup, and no other kind of the same
      // pool takes one of them at the same edge
      always_comb begin
        alloc_fresh[CLASS] = 1'b1;
        alloc_drained[CLASS] = 1'b1;
        alloc_apart[CLASS] = 1'b1;
        for (int unsigned i = 0; i < 4; i++) begin
          logic [31:0] quarter;
          quarter = (first & ~32'd3) | i;
          if (piece[i] && (quarter < QUARTERS)) begin
            if (taken_r[p][quarter]) alloc_fresh[CLASS] = 1'b0;
            if (quarter_blocking_r[p][quarter] != '0) alloc_drained[CLASS] = 1'b0;
          end
        end
        for (int unsigned j = 0; j < pool_kinds(p); j++) begin
          if ((j != k) && i_alloc[pool_class(p, j)] &&
              ((32'(i_unit[pool_class(p, j)]) >> 2) == line) &&
              ((piece & piece_quarters(j, i_unit[pool_class(p, j)][1:0])) != '0)) begin
            alloc_apart[CLASS] = 1'b0;
          end
        end
      end

      // a line of the pool, a leaf-backed line for that kind, aligned to the piece's size
      assign alloc_in_range[CLASS] = (line < pool_lines(p)) &&
          ((k != 3) || (line < pool_leaf_lines(p))) && ((k == 0) || (first[0] == 1'b0)) &&
          ((k < 2) || (first[1] == 1'b0));
    end
  end

  for (genvar l = 0; l < LISTS; l++) begin : g_list
    localparam int unsigned CLASS = list_class(l);

    assign alloc_fresh[CLASS] = (32'(i_unit[CLASS]) >= UNITS) || !allocated_r[l][i_unit[CLASS]];
    assign alloc_drained[CLASS] = (32'(i_unit[CLASS]) >= UNITS) ||
        (blocking_r[l][i_unit[CLASS]] == '0);
    assign alloc_in_range[CLASS] = 32'(i_unit[CLASS]) < list_units(l);
    assign alloc_apart[CLASS] = 1'b1;
  end

  // The half, line and leaf-backed counts of a pool are of other things, and a pool's buffered
  // and in-flight quarters are not shown, so for a pool the shown counts bound the taken ones.
  assign conservation = count_pool_r ?
      ((i_free_count + i_deferred_count + selected_allocated_r) <= selected_capacity_r) :
      ((i_free_count + i_deferred_count + selected_allocated_r) == selected_capacity_r);

  // a free names a piece that is out, with its kind, or a list unit that is out
  always_comb begin
    o_free_known = 1'b0;
    for (int unsigned p = 0; p < POOLS; p++) begin
      for (int unsigned k = 0; k < pool_kinds(p); k++) begin
        if ((32'(i_free_class) == pool_class(p, k)) && (32'(i_free_unit) < QUARTERS) &&
            head_r[p][i_free_unit] && (head_kind_r[p][i_free_unit] == 2'(k))) begin
          o_free_known = 1'b1;
        end
      end
    end
    for (int unsigned l = 0; l < LISTS; l++) begin
      if ((32'(i_free_class) == list_class(l)) && (32'(i_free_unit) < UNITS) &&
          allocated_r[l][i_free_unit]) begin
        o_free_known = 1'b1;
      end
    end
  end

  // Yosys proves only one-expression immediate assertions, so the same properties are written
  // twice: immediate under FORMAL and concurrent for the simulators.
`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        assert (!i_alloc[c] || alloc_fresh[c]);
        assert (!i_alloc[c] || alloc_drained[c]);
        assert (!i_alloc[c] || alloc_in_range[c]);
        assert (!i_alloc[c] || alloc_apart[c]);
      end
      assert (!count_check_r || conservation);
    end
  end
`else
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_assertions
    a_unit_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc[c] |-> alloc_fresh[c]);

    a_unit_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc[c] |-> alloc_drained[c]);

    a_unit_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc[c] |-> alloc_in_range[c]);

    a_unit_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc[c] |-> alloc_apart[c]);
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_check_r |-> conservation);
`endif

  assign o_in_flight = in_flight_r;
  assign o_reserved  = reserved_r;

endmodule
