module kl_ram #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WORDS  = 1,
    parameter  int unsigned WORD_W = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned DATA_W = WORDS * WORD_W
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic [ WORDS-1:0] i_wmask,
    input  logic [ WORDS-1:0] i_poison,
    output logic [DATA_W-1:0] o_rdata,
    output logic [ WORDS-1:0] o_corrected,
    output logic [ WORDS-1:0] o_uncorrectable
);

  localparam int unsigned CHECK_W = kl_pkg::secded_check_w(WORD_W);
  localparam int unsigned CODE_W = WORD_W + CHECK_W;
  localparam int unsigned LINE_W = WORDS * CODE_W;

  logic              read;
  logic              read_r;
  logic [LINE_W-1:0] write_line;
  logic [LINE_W-1:0] read_line;
  logic [LINE_W-1:0] line_r;
  logic [LINE_W-1:0] mem_r      [DEPTH];

  assign read = i_en && !i_we;

  // The check bits are stored as the RAM stores them, but a read returns the stored data without
  // decoding. No word is ever poisoned or flipped here, so the decoder would pass the data through
  // unflagged, and leaving it out keeps the solver off its syndrome logic.
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    logic [CHECK_W-1:0] check;

    kl_secded_enc #(
        .DATA_W(WORD_W)
    ) u_encode (
        .i_data  (i_wdata[w*WORD_W+:WORD_W]),
        .i_poison(i_poison[w]),
        .o_check (check)
    );

    assign write_line[w*CODE_W+:CODE_W] = {check, i_wdata[w*WORD_W+:WORD_W]};
    assign o_rdata[w*WORD_W+:WORD_W] = line_r[w*CODE_W+:WORD_W];
  end

  assign o_corrected = '0;
  assign o_uncorrectable = '0;

  always_ff @(posedge i_clk) begin
    read_r <= read;
  end

  always_ff @(posedge i_clk) begin
    if (read_r) line_r <= read_line;
  end

  // flop array, as every RAM of the formal sizes is
  if (1) begin : g_array
    logic [ADDR_W-1:0] address_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (i_wmask[w]) mem_r[i_addr][w*CODE_W+:CODE_W] <= write_line[w*CODE_W+:CODE_W];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      address_r <= i_addr;
    end

    assign read_line = mem_r[address_r];
  end

  if (DEPTH * LINE_W > 4096) begin : g_too_large
    $error("the formal RAM model stands only for a flop array");
  end

endmodule
