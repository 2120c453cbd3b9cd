module kl_node_alloc_props
  import kl_pkg::*;
#(
    parameter  int unsigned NUM_CLASSES              = 2,
    parameter  int unsigned CAPACITY   [NUM_CLASSES] = '{default: 4},
    parameter  int unsigned UNIT_W                   = 2,
    parameter  int unsigned RESERVE_W                = 6,
    localparam int unsigned CLASS_W                  = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1,
    localparam int unsigned UNITS                    = 1 << UNIT_W,
    parameter  int unsigned FLIGHT_W                 = 8,
    localparam int unsigned COUNT_W                  = UNIT_W + 1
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
    output logic [   FLIGHT_W-1:0]              o_in_flight[NUM_EPOCHS],
    output logic [NUM_CLASSES-1:0][  UNITS-1:0] o_allocated,
    output logic [NUM_CLASSES-1:0][COUNT_W-1:0] o_reserved
);

  logic [FLIGHT_W-1:0] in_flight_r[NUM_EPOCHS];
  logic [NUM_CLASSES-1:0][UNITS-1:0] allocated_r;
  logic [NUM_CLASSES-1:0][UNITS-1:0][NUM_EPOCHS-1:0] blocking_r;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] reserved_r;
  logic [NUM_CLASSES-1:0][RESERVE_W-1:0] request_r;
  logic request_pending_r;
  logic [COUNT_W-1:0] allocated_count_r[NUM_CLASSES];
  logic [COUNT_W-1:0] selected_allocated_r;
  logic [31:0] selected_capacity_r;
  logic count_check_r;
  logic free_accept;
  logic [NUM_CLASSES-1:0] alloc_fresh;
  logic [NUM_CLASSES-1:0] alloc_drained;
  logic [NUM_CLASSES-1:0] alloc_in_range;
  logic conservation;

  assign free_accept = i_free_valid && i_free_ready;


  // shadow update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        in_flight_r[e] <= '0;
      end
      allocated_r <= '0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        allocated_count_r[c] <= '0;
      end
      blocking_r <= '0;
      reserved_r <= '0;
      request_pending_r <= 1'b0;
      count_check_r <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        in_flight_r[e] <= in_flight_r[e]
            + FLIGHT_W'(i_admit && (i_epoch == epoch_t'(e)))
            - FLIGHT_W'(i_release && (i_release_epoch == epoch_t'(e)));
      end

      // a unit stops being blocked by an epoch once that epoch has had no lookup in flight
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned u = 0; u < UNITS; u++) begin
          for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
            if (in_flight_r[e] == '0) blocking_r[c][u][e] <= 1'b0;
          end
          if (i_alloc[c] && (i_unit[c] == UNIT_W'(u))) allocated_r[c][u] <= 1'b1;
        end
      end

      // units handed out and not yet freed
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        allocated_count_r[c] <= allocated_count_r[c] + COUNT_W'(i_alloc[c])
            - COUNT_W'(free_accept && (32'(i_free_class) == c));
      end

      // a deferred unit is blocked by every lookup in flight when it is freed, admissions included
      if (free_accept) begin
        allocated_r[i_free_class][i_free_unit] <= 1'b0;
        for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
          blocking_r[i_free_class][i_free_unit][e] <= i_free_deferred &&
              ((in_flight_r[e] != '0) || (i_admit && (i_epoch == epoch_t'(e))));
        end
      end

      // reservations as granted, one cycle after the request
      request_pending_r <= i_reserve_valid && i_reserve_ready;
      request_r <= i_reserve_count;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        reserved_r[c] <= reserved_r[c]
            + ((request_pending_r && i_reserve_granted) ? COUNT_W'(request_r[c]) : '0)
            - (i_return_valid ? COUNT_W'(i_return_count[c]) : '0)
            - COUNT_W'(i_alloc[c]);
      end

      // counts shown one cycle after the select
      count_check_r <= 1'b1;
      selected_allocated_r <= '0;
      selected_capacity_r <= '0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (i_select == 8'(c)) begin
          selected_allocated_r <= allocated_count_r[c];
          selected_capacity_r  <= CAPACITY[c];
        end
      end
    end
  end

  // properties
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign alloc_fresh[c] = !allocated_r[c][i_unit[c]];
    assign alloc_drained[c] = blocking_r[c][i_unit[c]] == '0;
    assign alloc_in_range[c] = 32'(i_unit[c]) < CAPACITY[c];
  end

  assign conservation = (i_free_count + i_deferred_count + 32'(selected_allocated_r))
      == selected_capacity_r;

  // Yosys proves only one-expression immediate assertions, so the same properties are written
  // twice: immediate under FORMAL and concurrent for the simulators.
`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        assert (!i_alloc[c] || alloc_fresh[c]);
        assert (!i_alloc[c] || alloc_drained[c]);
        assert (!i_alloc[c] || alloc_in_range[c]);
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
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_check_r |-> conservation);
`endif

  assign o_in_flight = in_flight_r;
  assign o_allocated = allocated_r;
  assign o_reserved  = reserved_r;

endmodule
