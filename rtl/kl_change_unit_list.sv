module kl_change_unit_list
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    parameter  int unsigned DEPTH   = 48,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_push,
    input logic [CLASS_W-1:0] i_push_class,
    input logic [UNIT_W-1:0] i_push_unit,
    input logic i_pop,

    output logic o_empty,
    output logic o_full,
    output logic [CLASS_W-1:0] o_head_class,
    output logic [UNIT_W-1:0] o_head_unit
);

  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  logic [CLASS_W-1:0] class_r [DEPTH];
  logic [ UNIT_W-1:0] unit_r  [DEPTH];
  logic [INDEX_W-1:0] head_r;
  logic [INDEX_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [INDEX_W-1:0] step(logic [INDEX_W-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) tail_r <= step(tail_r);
      if (i_pop) head_r <= step(head_r);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      class_r[tail_r] <= i_push_class;
      unit_r[tail_r]  <= i_push_unit;
    end
  end

  assign o_empty = (count_r == '0);
  assign o_full = (count_r == COUNT_W'(DEPTH));
  assign o_head_class = class_r[head_r];
  assign o_head_unit = unit_r[head_r];

  // assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !i_clear |-> !o_full);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && !i_clear |-> !o_empty);
`endif

endmodule
