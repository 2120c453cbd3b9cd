module kl_completion_fifo
  import kl_pkg::*;
#(
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // dispatcher
    input  logic        i_cpl_valid,
    output logic        o_cpl_ready,
    input  completion_t i_cpl,

    // register block
    input  logic                      i_pop,
    output logic                      o_head_valid,
    output completion_t               o_head,
    output logic        [LEVEL_W-1:0] o_level
);

  if (DEPTH != (1 << INDEX_W)) begin : g_depth_check
    $error("DEPTH must be a power of two");
  end

  logic                      push;
  logic                      ready_r;
  logic                      ready_nxt;
  logic        [INDEX_W-1:0] write_index_r;
  logic        [INDEX_W-1:0] write_index_nxt;
  logic        [INDEX_W-1:0] read_index_r;
  logic        [INDEX_W-1:0] read_index_nxt;
  logic        [LEVEL_W-1:0] level_r;
  logic        [LEVEL_W-1:0] level_nxt;
  completion_t               entry_r         [DEPTH];

  assign push = i_cpl_valid && ready_r;

  assign write_index_nxt = write_index_r + INDEX_W'(push);
  assign read_index_nxt = read_index_r + INDEX_W'(i_pop);
  assign level_nxt = level_r + LEVEL_W'(push) - LEVEL_W'(i_pop);
  assign ready_nxt = (level_nxt < LEVEL_W'(DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      write_index_r <= '0;
      read_index_r <= '0;
      level_r <= '0;
    end else begin
      ready_r <= ready_nxt;
      write_index_r <= write_index_nxt;
      read_index_r <= read_index_nxt;
      level_r <= level_nxt;
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) entry_r[write_index_r] <= i_cpl;
  end

  assign o_cpl_ready = ready_r;
  assign o_head_valid = (level_r != '0);
  assign o_head = entry_r[read_index_r];
  assign o_level = level_r;

  // assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (level_r < LEVEL_W'(DEPTH)));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH));

  a_indices_follow_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_index_r - read_index_r) == INDEX_W'(level_r));

  m_cpl_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cpl_valid && !o_cpl_ready) |=> (i_cpl_valid && $stable(
      i_cpl
  )));
`endif

endmodule
