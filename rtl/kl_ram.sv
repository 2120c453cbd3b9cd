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

  // macro choice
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

  localparam bit FLOP_ARRAY = DEPTH * LINE_W <= ARRAY_MAX_BITS;
  localparam macro_e MACRO = macro_select(DEPTH, WORDS, CODE_W);

  // The flop array of a small RAM. In simulation it also holds the contents of the macro columns,
  // so testbenches reach every RAM through mem_r whatever it is built from.
`ifdef SYNTHESIS
  localparam int unsigned STORED_LINES = FLOP_ARRAY ? DEPTH : 1;
`else
  localparam int unsigned STORED_LINES = DEPTH;
`endif

  logic [LINE_W-1:0] mem_r[STORED_LINES];

  if (FLOP_ARRAY) begin : g_array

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

  end else begin : g_macro

    localparam int unsigned MACRO_W = MACRO_SHAPE[MACRO].bits;
    localparam int unsigned MACRO_ROWS = MACRO_SHAPE[MACRO].rows;
    localparam int unsigned ROW_W = $clog2(MACRO_ROWS);
    localparam int unsigned COLUMNS = (CODE_W + MACRO_W - 1) / MACRO_W;
    localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned SLICE_W = COLUMNS * MACRO_W;

    // every address is below DEPTH, so {bank, row} fits the address width
    localparam int unsigned LINE_INDEX_W = ADDR_W;

    logic [ROW_W-1:0] row;
    logic [BANK_W-1:0] bank;
    logic [WORDS-1:0] bank_select[BANKS];
    // verilator lint_off UNUSEDSIGNAL
    // the pad columns above each codeword are written with zeros and never read
    logic [WORDS*SLICE_W-1:0] slice_wdata;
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
        assign bank_select[b][w] = select;

        for (genvar c = 0; c < COLUMNS; c++) begin : g_column
          localparam int unsigned LSB = w * SLICE_W + c * MACRO_W;

`ifdef SYNTHESIS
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
`else
          // Behavioural macro column. It holds bits [LSB, LSB + MACRO_W) of its bank's rows,
          // which are the codeword bits STORED_W wide at STORED_LSB of mem_r line {bank, row}.
          // The pad bits above a codeword read back as zeros.
          localparam int unsigned STORED_W = (CODE_W - c * MACRO_W < MACRO_W) ?
              CODE_W - c * MACRO_W : MACRO_W;
          localparam int unsigned STORED_LSB = w * CODE_W + c * MACRO_W;

          logic [LINE_INDEX_W-1:0] line;
          logic [     MACRO_W-1:0] rdata_r;

          assign line = LINE_INDEX_W'({BANK, row});

          // read data is undefined after a write or an idle cycle
          always_ff @(posedge i_clk) begin
            if (select && !i_we) rdata_r <= MACRO_W'(mem_r[line][STORED_LSB+:STORED_W]);
            else rdata_r <= 'x;
          end

          assign bank_rdata[b][LSB+:MACRO_W] = rdata_r;
`endif
        end
      end
    end

`ifndef SYNTHESIS
    // Writes of the behavioural macro columns. The columns of a word share their enable and
    // write data, and mem_r may be written by one process only, so the writes are made here.
    always_ff @(posedge i_clk) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (bank_select[b][w] && i_we) begin
            mem_r[LINE_INDEX_W'(b*MACRO_ROWS)+LINE_INDEX_W'(row)][w*CODE_W+:CODE_W] <=
                slice_wdata[w*SLICE_W+:CODE_W];
          end
        end
      end
    end
`endif

  end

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
