module kl_secded_dec #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = kl_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] i_codeword,
    output logic [DATA_W-1:0] o_data,
    output logic              o_corrected,
    output logic              o_uncorrectable
);

  localparam int unsigned SYNDROME_W = CHECK_W - 1;
  localparam int unsigned LAST_POSITION = DATA_W + SYNDROME_W;
  localparam bit SHORTENED = LAST_POSITION < (1 << SYNDROME_W) - 1;

  // hamming position of a data bit, skipping the powers of two
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    position = 2;
    for (int unsigned i = 0; i <= index; i++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  logic [    DATA_W-1:0] data;
  logic [   CHECK_W-1:0] stored_check;
  // verilator lint_off UNUSEDSIGNAL
  // the recomputed overall parity is not used, parity is taken flat over the stored word
  logic [   CHECK_W-1:0] computed_check;
  // verilator lint_on UNUSEDSIGNAL
  logic [SYNDROME_W-1:0] syndrome;
  logic                  parity;
  logic                  out_of_range;
  logic [    DATA_W-1:0] flip;

  assign {stored_check, data} = i_codeword;

  kl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encode (
      .i_data  (data),
      .i_poison(1'b0),
      .o_check (computed_check)
  );

  assign syndrome = computed_check[SYNDROME_W-1:0] ^ stored_check[SYNDROME_W-1:0];
  assign parity   = ^{stored_check, data};

  // correct
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam logic [SYNDROME_W-1:0] POSITION = SYNDROME_W'(data_position(i));
    assign flip[i] = parity && (syndrome == POSITION);
  end

  assign o_data = data ^ flip;

  // syndromes past the last position exist only in a shortened code
  if (SHORTENED) begin : g_shortened
    assign out_of_range = syndrome > SYNDROME_W'(LAST_POSITION);
  end else begin : g_perfect
    assign out_of_range = 1'b0;
  end

  assign o_corrected = parity && !out_of_range;
  assign o_uncorrectable = parity ? out_of_range : (syndrome != '0);

  // assertions
`ifndef SYNTHESIS
  always_comb begin
    a_flags_exclusive : assert ($isunknown(i_codeword) || !(o_corrected && o_uncorrectable));
  end
`endif

endmodule
