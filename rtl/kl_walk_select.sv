module kl_walk_select
  import kl_pkg::*;
(
    input  logic [ENTRIES_PER_LINE-1:0]                  i_candidate,
    input  logic [ENTRIES_PER_LINE-1:0][STRIDE_BITS-1:0] i_boundary,
    input  logic [     STRIDE_BITS-1:0]                  i_key,
    output logic [ENTRIES_PER_LINE-1:0]                  o_select,
    output logic                                         o_found
);

  logic [ENTRIES_PER_LINE-1:0] qualify;
  logic [ENTRIES_PER_LINE-1:0] covered;

  // boundary compares
  for (genvar i = 0; i < ENTRIES_PER_LINE; i++) begin : g_compare
    assign qualify[i] = i_candidate[i] && (i_boundary[i] <= i_key);
  end

  // highest qualifying entry wins
  for (genvar i = 0; i < ENTRIES_PER_LINE; i++) begin : g_priority
    if (i == ENTRIES_PER_LINE - 1) begin : g_top
      assign covered[i] = 1'b0;
    end else begin : g_below
      assign covered[i] = |qualify[ENTRIES_PER_LINE-1:i+1];
    end
  end

  assign o_select = qualify & ~covered;
  assign o_found  = |qualify;

`ifndef SYNTHESIS
  a_select_onehot :
  assert final ($onehot0(o_select) && (o_found == (o_select != '0)));
`endif

endmodule
