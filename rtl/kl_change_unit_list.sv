module kl_change_unit_list
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    parameter  int unsigned DEPTH   = 256,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // pushes and pops come in separate phases of a change
    input logic               i_clear,
    input logic               i_push,
    input logic [CLASS_W-1:0] i_push_class,
    input logic [ UNIT_W-1:0] i_push_unit,
    input logic               i_fetch,
    input logic               i_pop,

    output logic               o_empty,
    output logic               o_full,
    output logic               o_head_valid,
    output logic [CLASS_W-1:0] o_head_class,
    output logic [ UNIT_W-1:0] o_head_unit,
    output logic               o_drop,

    // an error event is held until it is taken
    output logic               o_ecc_valid,
    input  logic               i_ecc_ready,
    output logic               o_ecc_corrected,
    output logic               o_ecc_uncorrectable,
    output logic [INDEX_W-1:0] o_ecc_index
);

  localparam int unsigned ENTRY_W = CLASS_W + UNIT_W;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  logic [INDEX_W-1:0] head_r;
  logic [INDEX_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic pending_r;
  logic loaded_r;
  logic fresh_r;
  logic ecc_valid_r;
  logic ecc_corrected_r;
  logic ecc_uncorrectable_r;
  logic [INDEX_W-1:0] ecc_index_r;

  function automatic logic [INDEX_W-1:0] step(logic [INDEX_W-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + 1'b1;
  endfunction

  // head read, two cycles, never beside a push and never while an error event waits
  logic read_issue;
  logic [ENTRY_W-1:0] ram_rdata;
  logic ram_corrected;
  logic ram_uncorrectable;

  assign read_issue = i_fetch && !i_clear && !i_push && (count_r != '0) && !loaded_r &&
      !pending_r && !ecc_valid_r;

  kl_ram #(
      .DEPTH (DEPTH),
      .WORDS (1),
      .WORD_W(ENTRY_W)
  ) u_ram (
      .i_clk          (i_clk),
      .i_en           (i_push || read_issue),
      .i_we           (i_push),
      .i_addr         (i_push ? tail_r : head_r),
      .i_wdata        ({i_push_class, i_push_unit}),
      .i_wmask        (1'b1),
      .i_poison       (1'b0),
      .o_rdata        (ram_rdata),
      .o_corrected    (ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  // An uncorrectable entry names no unit that can be trusted, so it is dropped and its unit stays
  // allocated. The error event reports it.
  logic drop;
  logic advance;

  assign o_head_valid = loaded_r && !ram_uncorrectable;
  assign drop = loaded_r && ram_uncorrectable;
  assign advance = (o_head_valid && i_pop) || drop;
  assign {o_head_class, o_head_unit} = ram_rdata;
  assign o_drop = drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      pending_r <= 1'b0;
      loaded_r <= 1'b0;
      fresh_r <= 1'b0;
    end else begin
      if (i_push) tail_r <= step(tail_r);
      if (advance) head_r <= step(head_r);
      count_r   <= count_r + COUNT_W'(i_push) - COUNT_W'(advance);
      pending_r <= read_issue;
      loaded_r  <= (loaded_r && !advance) || pending_r;
      fresh_r   <= pending_r;
    end
  end

  // error event of the entry just read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_valid_r <= 1'b0;
      ecc_corrected_r <= 1'b0;
      ecc_uncorrectable_r <= 1'b0;
      ecc_index_r <= '0;
    end else if (fresh_r && (ram_corrected || ram_uncorrectable)) begin
      ecc_valid_r <= 1'b1;
      ecc_corrected_r <= ram_corrected;
      ecc_uncorrectable_r <= ram_uncorrectable;
      ecc_index_r <= head_r;
    end else if (i_ecc_ready) begin
      ecc_valid_r <= 1'b0;
    end
  end

  assign o_empty = (count_r == '0);
  assign o_full = (count_r == COUNT_W'(DEPTH));
  assign o_ecc_valid = ecc_valid_r;
  assign o_ecc_corrected = ecc_corrected_r;
  assign o_ecc_uncorrectable = ecc_uncorrectable_r;
  assign o_ecc_index = ecc_index_r;

  // assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !i_clear |-> !o_full);

  a_pop_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && !i_clear |-> o_head_valid);

  a_no_push_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !pending_r && !loaded_r);

  a_event_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fresh_r && (ram_corrected || ram_uncorrectable) |-> !ecc_valid_r);
`endif

endmodule
