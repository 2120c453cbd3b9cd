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

  logic [INDEX_W-1:0] pick;
  logic [REQUESTERS-1:0] grant;

  // round robin, and a request left waiting keeps its grant so its payload holds
  kl_change_arbiter #(
      .N(REQUESTERS)
  ) u_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_request (i_valid),
      .i_transfer(o_valid && i_ready),
      .o_valid   (o_valid),
      .o_index   (pick),
      .o_grant   (grant)
  );

  assign o_req   = i_req[pick];
  assign o_ready = grant & {REQUESTERS{i_ready}};

`ifndef SYNTHESIS
  // a waiting request is never withdrawn or changed
  a_held_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_req
  ));

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready));
`endif

endmodule
