module kl_completion_buffer
  import kl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // allocation at admission
    output logic                  o_free,
    output logic [CB_INDEX_W-1:0] o_alloc_index,
    input  logic                  i_alloc,

    // result write
    input logic                       i_write_valid,
    input logic      [CB_INDEX_W-1:0] i_write_index,
    input response_t                  i_write_response,

    // response
    output logic      o_rsp_valid,
    input  logic      i_rsp_ready,
    output response_t o_rsp
);

  localparam logic [CB_INDEX_W-1:0] INDEX_LAST = CB_INDEX_W'(CB_DEPTH - 1);
  localparam int unsigned COUNT_W = $clog2(CB_DEPTH + 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(CB_DEPTH);

  if (CB_DEPTH > (1 << CB_INDEX_W)) begin : g_depth_check
    $error("CB_DEPTH does not fit CB_INDEX_W");
  end

  response_t entry_r[CB_DEPTH];
  logic [CB_DEPTH-1:0] written_r;
  logic [CB_DEPTH-1:0] written_nxt;
  logic [CB_INDEX_W-1:0] head_r;
  logic [CB_INDEX_W-1:0] head_nxt;
  logic [CB_INDEX_W-1:0] tail_r;
  logic [CB_INDEX_W-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic rsp_valid_r;
  logic rsp_valid_nxt;
  response_t rsp_r;
  response_t rsp_nxt;
  logic rsp_transfer;
  logic rsp_open;
  logic write_to_head;
  logic load_bypass;
  logic load_stored;
  logic write_stored;

  // response register
  assign rsp_transfer = o_rsp_valid && i_rsp_ready;
  assign rsp_open = !rsp_valid_r || i_rsp_ready;
  assign write_to_head = i_write_valid && (i_write_index == head_r);
  assign load_stored = rsp_open && written_r[head_r];
  assign load_bypass = rsp_open && !written_r[head_r] && write_to_head;
  assign write_stored = i_write_valid && !load_bypass;

  always_comb begin
    rsp_valid_nxt = rsp_valid_r && !i_rsp_ready;
    rsp_nxt = rsp_r;
    if (load_stored) begin
      rsp_valid_nxt = 1'b1;
      rsp_nxt = entry_r[head_r];
    end else if (load_bypass) begin
      rsp_valid_nxt = 1'b1;
      rsp_nxt = i_write_response;
    end
  end

  // written flags
  always_comb begin
    written_nxt = written_r;
    if (write_stored) begin
      written_nxt[i_write_index] = 1'b1;
    end
    if (load_stored) begin
      written_nxt[head_r] = 1'b0;
    end
  end

  // pointers and occupancy
  assign head_nxt = !(load_stored || load_bypass) ? head_r :
      (head_r == INDEX_LAST) ? '0 : head_r + 1'b1;
  assign tail_nxt = !i_alloc ? tail_r : (tail_r == INDEX_LAST) ? '0 : tail_r + 1'b1;

  always_comb begin
    count_nxt = count_r;
    if (i_alloc && !rsp_transfer) begin
      count_nxt = count_r + 1'b1;
    end else if (!i_alloc && rsp_transfer) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      rsp_valid_r <= 1'b0;
      rsp_r <= '0;
    end else begin
      written_r <= written_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
      rsp_valid_r <= rsp_valid_nxt;
      rsp_r <= rsp_nxt;
    end
  end

  // entry storage
  always_ff @(posedge i_clk) begin
    if (write_stored) begin
      entry_r[i_write_index] <= i_write_response;
    end
  end

  assign o_free = (count_r != COUNT_FULL);
  assign o_alloc_index = tail_r;

  // Gate with the reset so that no response transfers in the first cycle of a reset, before the
  // registers have cleared.
  assign o_rsp_valid = i_rst_n && rsp_valid_r;
  assign o_rsp = rsp_r;

  // assertions
`ifndef SYNTHESIS
  logic [CB_INDEX_W-1:0] write_offset;
  logic [CB_INDEX_W-1:0] tail_offset;
  logic [COUNT_W-1:0] waiting;
  response_t rsp_last_r;

  assign write_offset = (i_write_index >= head_r) ?
      i_write_index - head_r : i_write_index + INDEX_LAST + 1'b1 - head_r;
  assign tail_offset = (tail_r >= head_r) ? tail_r - head_r : tail_r + INDEX_LAST + 1'b1 - head_r;
  assign waiting = count_r - COUNT_W'(rsp_valid_r);

  always_ff @(posedge i_clk) begin
    rsp_last_r <= o_rsp;
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> (count_r != '0));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_FULL);

  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_r <= INDEX_LAST) && (tail_r <= INDEX_LAST));

  a_write_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_valid |-> (i_write_index <= INDEX_LAST));

  a_write_to_waiting_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_valid |-> (write_offset < waiting));

  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_valid |-> !written_r[i_write_index]);

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rsp_valid && !i_rsp_ready) |=> (o_rsp_valid && (o_rsp == rsp_last_r)));

  a_tail_follows_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tail_offset == ((waiting == COUNT_FULL) ? '0 : waiting));
`endif

endmodule
