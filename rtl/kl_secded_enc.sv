module kl_secded_enc #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = kl_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic               i_poison,
    output logic [CHECK_W-1:0] o_check
);

  localparam int unsigned SYNDROME_W = CHECK_W - 1;

  // data bits covered by check bit, positions skipping the powers of two
  function automatic logic [DATA_W-1:0] check_mask(int unsigned check_index);
    logic [DATA_W-1:0] mask;
    int unsigned position;
    mask = '0;
    position = 2;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
      mask[i] = ((position >> check_index) & 1) != 0;
    end
    return mask;
  endfunction

  logic [SYNDROME_W-1:0] hamming;

  for (genvar j = 0; j < SYNDROME_W; j++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign hamming[j] = ^(i_data & MASK);
  end

  // a poisoned word has check bits 0 and 1 inverted, which leaves syndrome 3 with even parity
  always_comb begin
    o_check = {^{i_data, hamming}, hamming};
    o_check[1:0] = o_check[1:0] ^ {2{i_poison}};
  end

  // assertions
`ifndef SYNTHESIS
  always_comb begin
    a_even_parity : assert ($isunknown({i_data, i_poison}) || ^{o_check, i_data} == 1'b0);
  end
`endif

endmodule
