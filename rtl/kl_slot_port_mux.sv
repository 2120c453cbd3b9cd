module kl_slot_port_mux
  import kl_slot_pkg::*;
#(
    parameter int unsigned REQUESTERS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic          [REQUESTERS-1:0] i_valid,
    output logic          [REQUESTERS-1:0] o_ready,
    input  slot_request_t [REQUESTERS-1:0] i_req,

    output logic          o_valid,
    input  logic          i_ready,
    output slot_request_t o_req
);

  localparam int unsigned INDEX_W = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1;

  logic [INDEX_W-1:0] last_r;
  logic held_r;
  logic [INDEX_W-1:0] held_index_r;
  logic [INDEX_W-1:0] pick;
  logic found;

  // round robin after the last grant; a request left waiting keeps its grant so its payload holds
  always_comb begin
    pick = held_index_r;
    found = held_r;
    for (int unsigned step = 1; step <= REQUESTERS; step++) begin
      if (!found && i_valid[(32'(last_r) + step) % REQUESTERS]) begin
        pick = INDEX_W'((32'(last_r) + step) % REQUESTERS);
        found = 1'b1;
      end
    end
  end

  assign o_valid = found && i_valid[pick];
  assign o_req = i_req[pick];

  always_comb begin
    o_ready = '0;
    o_ready[pick] = found && i_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= INDEX_W'(REQUESTERS - 1);
      held_r <= 1'b0;
      held_index_r <= '0;
    end else begin
      held_r <= o_valid && !i_ready;
      held_index_r <= pick;
      if (o_valid && i_ready) last_r <= pick;
    end
  end

`ifndef SYNTHESIS
  // a waiting request is never withdrawn or changed
  a_held_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r |-> o_valid && $stable(o_req));

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready));
`endif

endmodule
