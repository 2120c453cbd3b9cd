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

  assign read = i_en && !i_we;

  // encode and decode per word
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

    kl_secded_dec #(
        .DATA_W(WORD_W)
    ) u_decode (
        .i_codeword     (line_r[w*CODE_W+:CODE_W]),
        .o_data         (o_rdata[w*WORD_W+:WORD_W]),
        .o_corrected    (o_corrected[w]),
        .o_uncorrectable(o_uncorrectable[w])
    );
  end

  // output register after the bank multiplexer, loaded only by a read
  always_ff @(posedge i_clk) begin
    read_r <= read;
  end

  always_ff @(posedge i_clk) begin
    if (read_r) line_r <= read_line;
  end

`ifndef SYNTHESIS

  // behavioural array, read at the sampling edge like the macros
  logic [LINE_W-1:0] mem_r       [DEPTH];
  logic [LINE_W-1:0] mem_rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        if (i_wmask[w]) mem_r[i_addr][w*CODE_W+:CODE_W] <= write_line[w*CODE_W+:CODE_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) mem_rdata_r <= mem_r[i_addr];
  end

  assign read_line = mem_rdata_r;

`else

  localparam int unsigned ARRAY_MAX_BITS = 4096;

  typedef enum logic [2:0] {
    FAKERAM7_2048X39,
    FAKERAM7_256X256,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM7_256X32,
    FAKERAM7_128X64,
    FAKERAM_512X8,
    FAKERAM7_64X28
  } macro_e;

  localparam int unsigned MACRO_COUNT = 8;

  typedef struct packed {
    int unsigned bits;
    int unsigned rows;
    int unsigned width_nm;
    int unsigned height_nm;
  } macro_shape_t;

  // indexed by macro_e, outlines from the lef files
  localparam macro_shape_t MACRO_SHAPE[MACRO_COUNT] = '{
      '{bits: 39, rows: 2048, width_nm: 20330, height_nm: 166600},
      '{bits: 256, rows: 256, width_nm: 33250, height_nm: 84000},
      '{bits: 128, rows: 256, width_nm: 16720, height_nm: 84000},
      '{bits: 64, rows: 256, width_nm: 16720, height_nm: 42000},
      '{bits: 32, rows: 256, width_nm: 8360, height_nm: 42000},
      '{bits: 64, rows: 128, width_nm: 16720, height_nm: 21600},
      '{bits: 8, rows: 512, width_nm: 4180, height_nm: 42000},
      '{bits: 28, rows: 64, width_nm: 14630, height_nm: 6000}
  };

  // the footprint counts the placement halo on every side, so a tiling of many small macros
  // pays for its halos
  localparam longint unsigned HALO_NM = 2000;

  function automatic longint unsigned macro_area(macro_e macro, int unsigned depth,
                                                 int unsigned words, int unsigned code_w);
    macro_shape_t shape;
    int unsigned  columns;
    int unsigned  banks;
    shape   = MACRO_SHAPE[macro];
    columns = (code_w + shape.bits - 1) / shape.bits;
    banks   = (depth + shape.rows - 1) / shape.rows;
    return 64'(words * columns * banks) * (64'(shape.width_nm) + 2 * HALO_NM) *
        (64'(shape.height_nm) + 2 * HALO_NM);
  endfunction

  // smallest total footprint, the earlier entry on a tie
  function automatic macro_e macro_select(int unsigned depth, int unsigned words,
                                          int unsigned code_w);
    macro_e best;
    longint unsigned best_area;
    best = macro_e'(0);
    best_area = macro_area(best, depth, words, code_w);
    for (int unsigned m = 1; m < MACRO_COUNT; m++) begin
      longint unsigned area;
      area = macro_area(macro_e'(m), depth, words, code_w);
      if (area < best_area) begin
        best = macro_e'(m);
        best_area = area;
      end
    end
    return best;
  endfunction

  if (DEPTH * LINE_W <= ARRAY_MAX_BITS) begin : g_array

    logic [LINE_W-1:0] array_r[DEPTH];
    logic [ADDR_W-1:0] address_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (i_wmask[w]) array_r[i_addr][w*CODE_W+:CODE_W] <= write_line[w*CODE_W+:CODE_W];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      address_r <= i_addr;
    end

    assign read_line = array_r[address_r];

  end else begin : g_macro

    localparam macro_e MACRO = macro_select(DEPTH, WORDS, CODE_W);
    localparam int unsigned MACRO_W = MACRO_SHAPE[MACRO].bits;
    localparam int unsigned MACRO_ROWS = MACRO_SHAPE[MACRO].rows;
    localparam int unsigned ROW_W = $clog2(MACRO_ROWS);
    localparam int unsigned COLUMNS = (CODE_W + MACRO_W - 1) / MACRO_W;
    localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned SLICE_W = COLUMNS * MACRO_W;

    logic [ROW_W-1:0] row;
    logic [BANK_W-1:0] bank;
    logic [WORDS*SLICE_W-1:0] slice_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // the pad columns above each codeword are written with zeros and never read
    logic [WORDS*SLICE_W-1:0] bank_rdata[BANKS];
    logic [WORDS*SLICE_W-1:0] selected_rdata;
    // verilator lint_on UNUSEDSIGNAL

    // address split and bank multiplexer
    if (BANKS > 1) begin : g_banked
      logic [BANK_W-1:0] bank_r;

      assign row  = i_addr[ROW_W-1:0];
      assign bank = i_addr[ADDR_W-1:ROW_W];

      always_ff @(posedge i_clk) begin
        bank_r <= bank;
      end

      assign selected_rdata = bank_rdata[bank_r];
    end else begin : g_single
      always_comb begin
        row = '0;
        row[ADDR_W-1:0] = i_addr;
      end
      assign bank = '0;
      assign selected_rdata = bank_rdata[0];
    end

    // each word in its own macro columns
    for (genvar w = 0; w < WORDS; w++) begin : g_pad
      assign slice_wdata[w*SLICE_W+:SLICE_W] = SLICE_W'(write_line[w*CODE_W+:CODE_W]);
      assign read_line[w*CODE_W+:CODE_W] = selected_rdata[w*SLICE_W+:CODE_W];
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      localparam logic [BANK_W-1:0] BANK = BANK_W'(b);

      for (genvar w = 0; w < WORDS; w++) begin : g_slice
        logic select;

        assign select = i_en && (bank == BANK) && (!i_we || i_wmask[w]);

        for (genvar c = 0; c < COLUMNS; c++) begin : g_column
          localparam int unsigned LSB = w * SLICE_W + c * MACRO_W;

          case (MACRO)
            FAKERAM7_2048X39: begin : g_fakeram7_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (i_clk),
                  .ce_in  (select),
                  .we_in  (i_we),
                  .addr_in(row),
                  .wd_in  (slice_wdata[LSB+:MACRO_W]),
                  .rd_out (bank_rdata[b][LSB+:MACRO_W])
              );
            end
            FAKERAM7_256X256: begin : g_fakeram7_256x256
              fakeram7_256x256 u_macro (
                  .clk    (i_clk),
                  .ce_in  (select),
                  .we_in  (i_we),
                  .addr_in(row),
                  .wd_in  (slice_wdata[LSB+:MACRO_W]),
                  .rd_out (bank_rdata[b][LSB+:MACRO_W])
              );
            end
            FAKERAM_256X128: begin : g_fakeram_256x128
              fakeram_256x128 u_macro (
                  .clk    (i_clk),
                  .ce_in  (select),
                  .we_in  (i_we),
                  .addr_in(row),
                  .wd_in  (slice_wdata[LSB+:MACRO_W]),
                  .rd_out (bank_rdata[b][LSB+:MACRO_W])
              );
            end
            FAKERAM_256X64: begin : g_fakeram_256x64
              fakeram_256x64 u_macro (
                  .clk    (i_clk),
                  .ce_in  (select),
                  .we_in  (i_we),
                  .addr_in(row),
                  .wd_in  (slice_wdata[LSB+:MACRO_W]),
                  .rd_out (bank_rdata[b][LSB+:MACRO_W])
              );
            end
            FAKERAM7_256X32: begin : g_fakeram7_256x32
              fakeram7_256x32 u_macro (
                  .clk    (i_clk),
                  .ce_in  (select),
                  .we_in  (i_we),
                  .addr_in(row),
                  .wd_in  (slice_wdata[LSB+:MACRO_W]),
                  .rd_out (bank_rdata[b][LSB+:MACRO_W])
              );
            end
            FAKERAM7_128X64: begin : g_fakeram7_128x64
              fakeram7_128x64 u_macro (
                  .clk    (i_clk),
                  .ce_in  (select),
                  .we_in  (i_we),
                  .addr_in(row),
                  .wd_in  (slice_wdata[LSB+:MACRO_W]),
                  .rd_out (bank_rdata[b][LSB+:MACRO_W])
              );
            end
            FAKERAM_512X8: begin : g_fakeram_512x8
              fakeram_512x8 u_macro (
                  .clk    (i_clk),
                  .ce_in  (select),
                  .we_in  (i_we),
                  .addr_in(row),
                  .wd_in  (slice_wdata[LSB+:MACRO_W]),
                  .rd_out (bank_rdata[b][LSB+:MACRO_W])
              );
            end
            FAKERAM7_64X28: begin : g_fakeram7_64x28
              fakeram7_64x28 u_macro (
                  .clk    (i_clk),
                  .ce_in  (select),
                  .we_in  (i_we),
                  .addr_in(row),
                  .wd_in  (slice_wdata[LSB+:MACRO_W]),
                  .rd_out (bank_rdata[b][LSB+:MACRO_W])
              );
            end
          endcase
        end
      end
    end

  end

`endif

  // assertions
`ifndef SYNTHESIS
  a_enable_known :
  assert property (@(posedge i_clk) !$isunknown(i_en));

  a_request_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));

  a_write_known :
  assert property (@(posedge i_clk) i_en && i_we |-> !$isunknown({i_wmask, i_wmask & i_poison}));

  a_write_mask :
  assert property (@(posedge i_clk) i_en && i_we |-> i_wmask != '0);

  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    a_address_range :
    assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);
  end
`endif

endmodule
