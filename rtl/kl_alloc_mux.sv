module kl_alloc_mux
  import kl_update_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // requesters: index 0 the change engine, 1 the root publisher
    input  logic [1:0]                                 i_reserve_valid,
    output logic [1:0]                                 o_reserve_ready,
    input  logic [1:0][NUM_CLASSES-1:0][RESERVE_W-1:0] i_reserve_count,
    input  logic [1:0]                                 i_reserve_check,
    output logic [1:0]                                 o_reserve_granted,
    output logic [1:0]                                 o_reserve_wait,
    output logic [1:0]                                 o_reserve_capacity,
    input  logic [1:0]                                 i_return_valid,
    input  logic [1:0][NUM_CLASSES-1:0][RESERVE_W-1:0] i_return_count,
    input  logic [1:0][NUM_CLASSES-1:0]                i_alloc,
    input  logic [1:0]                                 i_free_valid,
    output logic [1:0]                                 o_free_ready,
    input  logic [1:0][CLASS_W-1:0]                    i_free_class,
    input  logic [1:0][UNIT_W-1:0]                     i_free_unit,
    input  logic [1:0]                                 i_free_deferred,

    // node allocator
    output logic                                  o_reserve_valid,
    input  logic                                  i_reserve_ready,
    output logic [NUM_CLASSES-1:0][RESERVE_W-1:0] o_reserve_count,
    output logic                                  o_reserve_check,
    input  logic                                  i_reserve_granted,
    input  logic                                  i_reserve_wait,
    input  logic                                  i_reserve_capacity,
    output logic                                  o_return_valid,
    output logic [NUM_CLASSES-1:0][RESERVE_W-1:0] o_return_count,
    output logic [NUM_CLASSES-1:0]                o_alloc,
    output logic                                  o_free_valid,
    input  logic                                  i_free_ready,
    output logic [CLASS_W-1:0]                    o_free_class,
    output logic [UNIT_W-1:0]                     o_free_unit,
    output logic                                  o_free_deferred
);

  logic reserve_pick;
  logic reserve_turn_r;
  logic reserve_owner_r;
  logic free_pick;
  logic free_turn_r;

  // reservations alternate when both ask; the answer comes a cycle after the take
  assign reserve_pick = (&i_reserve_valid) ? reserve_turn_r : i_reserve_valid[1];
  assign o_reserve_valid = |i_reserve_valid;
  assign o_reserve_count = i_reserve_count[reserve_pick];
  assign o_reserve_check = i_reserve_check[reserve_pick];

  always_comb begin
    o_reserve_ready = '0;
    o_reserve_ready[reserve_pick] = i_reserve_ready;
    o_reserve_granted = '0;
    o_reserve_wait = '0;
    o_reserve_capacity = '0;
    o_reserve_granted[reserve_owner_r] = i_reserve_granted;
    o_reserve_wait[reserve_owner_r] = i_reserve_wait;
    o_reserve_capacity[reserve_owner_r] = i_reserve_capacity;
  end

  // the two requesters use disjoint classes, so returns and allocations merge
  always_comb begin
    o_return_valid = |i_return_valid;
    o_alloc = i_alloc[0] | i_alloc[1];
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      o_return_count[c] = (i_return_valid[0] ? i_return_count[0][c] : '0) |
          (i_return_valid[1] ? i_return_count[1][c] : '0);
    end
  end

  assign free_pick = (&i_free_valid) ? free_turn_r : i_free_valid[1];
  assign o_free_valid = |i_free_valid;
  assign o_free_class = i_free_class[free_pick];
  assign o_free_unit = i_free_unit[free_pick];
  assign o_free_deferred = i_free_deferred[free_pick];

  always_comb begin
    o_free_ready = '0;
    o_free_ready[free_pick] = i_free_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_turn_r <= 1'b0;
      reserve_owner_r <= 1'b0;
      free_turn_r <= 1'b0;
    end else begin
      if (o_reserve_valid && i_reserve_ready) begin
        reserve_turn_r <= !reserve_pick;
        reserve_owner_r <= reserve_pick;
      end
      if (o_free_valid && i_free_ready) free_turn_r <= !free_pick;
    end
  end

`ifndef SYNTHESIS
  a_classes_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc[0] & i_alloc[1]) == '0);

  a_returns_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&i_return_valid) |-> (i_return_count[0] & i_return_count[1]) == '0);
`endif

endmodule
