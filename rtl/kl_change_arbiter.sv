module kl_change_arbiter #(
    parameter  int unsigned N          = 8,
    parameter  bit          REGISTERED = 1'b0,
    localparam int unsigned INDEX_W    = (N > 1) ? $clog2(N) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // a grant stays with its requester until the transfer or until the request drops
    input  logic [      N-1:0] i_request,
    input  logic               i_transfer,
    output logic               o_valid,
    output logic [INDEX_W-1:0] o_index,
    output logic [      N-1:0] o_grant
);

  logic owner_valid_r;
  logic [INDEX_W-1:0] owner_r;
  logic [INDEX_W-1:0] pointer_r;
  logic [INDEX_W-1:0] pick;
  logic keep;

  // first request at or after the pointer, wrapping
  always_comb begin
    pick = '0;
    for (int unsigned k = N; k > 0; k--) begin
      if (i_request[k-1]) pick = INDEX_W'(k - 1);
    end
    for (int unsigned k = N; k > 0; k--) begin
      if (i_request[k-1] && (INDEX_W'(k - 1) >= pointer_r)) pick = INDEX_W'(k - 1);
    end
  end

  // A registered arbiter grants only the owner it picked in an earlier cycle, so its index comes
  // from a register, at the cost of a cycle whenever the grant moves.
  assign keep = owner_valid_r && i_request[owner_r];
  assign o_index = (keep || REGISTERED) ? owner_r : pick;
  assign o_valid = REGISTERED ? keep : (i_request != '0);

  always_comb begin
    o_grant = '0;
    if (o_valid) o_grant[o_index] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_valid_r <= 1'b0;
      owner_r <= '0;
      pointer_r <= '0;
    end else if (!REGISTERED) begin
      owner_valid_r <= o_valid && !i_transfer;
      owner_r <= o_index;
      if (o_valid) pointer_r <= (o_index == INDEX_W'(N - 1)) ? '0 : o_index + 1'b1;
    end else if (!o_valid || i_transfer) begin
      owner_valid_r <= (i_request != '0);
      owner_r <= pick;
      if (i_request != '0) pointer_r <= (pick == INDEX_W'(N - 1)) ? '0 : pick + 1'b1;
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);

  a_transfer_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_transfer |-> o_valid);

  a_grant_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      o_valid && !i_transfer
  ) && i_request[$past(
      o_index
  )] |-> o_index == $past(
      o_index
  ));
`endif

endmodule
