module kl_oldest_choice
  import kl_update_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned INDEX_W = $clog2(N)
) (
    input  logic [      N-1:0]                 i_valid,
    input  logic [      N-1:0][SEQUENCE_W-1:0] i_sequence,
    output logic                               o_valid,
    output logic [INDEX_W-1:0]                 o_index
);

  localparam int unsigned LEVELS = $clog2(N);

  // tree of compares, leaves at level 0
  logic tree_valid[LEVELS+1][N];
  logic [INDEX_W-1:0] tree_index[LEVELS+1][N];
  logic [SEQUENCE_W-1:0] tree_sequence[LEVELS+1][N];

  always_comb begin
    for (int unsigned e = 0; e < N; e++) begin
      tree_valid[0][e] = i_valid[e];
      tree_index[0][e] = INDEX_W'(e);
      tree_sequence[0][e] = i_sequence[e];
    end
    for (int unsigned l = 1; l <= LEVELS; l++) begin
      for (int unsigned n = 0; n < N; n++) begin
        tree_valid[l][n] = 1'b0;
        tree_index[l][n] = '0;
        tree_sequence[l][n] = '0;
      end
      for (int unsigned n = 0; n < (N >> l); n++) begin
        if (tree_valid[l-1][2*n] && (!tree_valid[l-1][2*n+1] || sequence_older(
                tree_sequence[l-1][2*n], tree_sequence[l-1][2*n+1]
            ))) begin
          tree_valid[l][n] = 1'b1;
          tree_index[l][n] = tree_index[l-1][2*n];
          tree_sequence[l][n] = tree_sequence[l-1][2*n];
        end else begin
          tree_valid[l][n] = tree_valid[l-1][2*n+1];
          tree_index[l][n] = tree_index[l-1][2*n+1];
          tree_sequence[l][n] = tree_sequence[l-1][2*n+1];
        end
      end
    end
  end

  assign o_valid = tree_valid[LEVELS][0];
  assign o_index = tree_index[LEVELS][0];

  // assertions
`ifndef SYNTHESIS
  if (N != (1 << LEVELS)) begin : g_bad_size
    $error("N must be a power of two");
  end
`endif

endmodule
