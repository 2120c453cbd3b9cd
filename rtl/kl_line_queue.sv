module kl_line_queue
  import kl_pkg::*;
#(
    parameter  int unsigned DEPTH    = 3,
    localparam int unsigned QUARTERS = 4,
    localparam int unsigned INDEX_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W  = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_push,
    input logic                  i_fence,
    input logic                  i_leaf,
    input logic [    LINE_W-1:0] i_number,
    input logic [RUN_LINE_W-1:0] i_data,
    input logic [  QUARTERS-1:0] i_wmask,
    input logic                  i_last,
    input logic                  i_rebuild,

    output logic [LEVEL_W-1:0] o_level,

    output logic                  o_valid,
    input  logic                  i_ready,
    output logic                  o_fence,
    output logic                  o_leaf,
    output logic [    LINE_W-1:0] o_number,
    output logic [RUN_LINE_W-1:0] o_data,
    output logic [  QUARTERS-1:0] o_wmask,
    output logic                  o_last,
    output logic                  o_rebuild
);

  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  logic pop;
  logic [INDEX_W-1:0] head_r;
  logic [INDEX_W-1:0] head_nxt;
  logic [INDEX_W-1:0] tail_r;
  logic [INDEX_W-1:0] tail_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic fence_r[DEPTH];
  logic leaf_r[DEPTH];
  logic [LINE_W-1:0] number_r[DEPTH];
  logic [RUN_LINE_W-1:0] data_r[DEPTH];
  logic [QUARTERS-1:0] wmask_r[DEPTH];
  logic last_r[DEPTH];
  logic rebuild_r[DEPTH];

  assign pop = o_valid && i_ready;

  always_comb begin
    head_nxt = head_r;
    tail_nxt = tail_r;
    if (pop) head_nxt = (head_r == LAST_INDEX) ? '0 : head_r + INDEX_W'(1'b1);
    if (i_push) tail_nxt = (tail_r == LAST_INDEX) ? '0 : tail_r + INDEX_W'(1'b1);
    level_nxt = level_r + LEVEL_W'(i_push) - LEVEL_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      level_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      level_r <= level_nxt;
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      fence_r[tail_r]   <= i_fence;
      leaf_r[tail_r]    <= i_leaf;
      number_r[tail_r]  <= i_number;
      data_r[tail_r]    <= i_data;
      wmask_r[tail_r]   <= i_wmask;
      last_r[tail_r]    <= i_last;
      rebuild_r[tail_r] <= i_rebuild;
    end
  end

  assign o_level = level_r;
  assign o_valid = (level_r != '0);
  assign o_fence = fence_r[head_r];
  assign o_leaf = leaf_r[head_r];
  assign o_number = number_r[head_r];
  assign o_data = data_r[head_r];
  assign o_wmask = wmask_r[head_r];
  assign o_last = last_r[head_r];
  assign o_rebuild = rebuild_r[head_r];

  // assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> (level_r < LEVEL_W'(DEPTH)) || pop);

  a_indices_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_r <= LAST_INDEX) && (tail_r <= LAST_INDEX));

  a_indices_follow_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((level_r == '0) || (level_r == LEVEL_W'(DEPTH))) == (head_r == tail_r));

  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      {o_fence, o_leaf, o_number, o_data, o_wmask, o_last, o_rebuild}
  ));

  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_push, i_ready}));
`endif

endmodule
