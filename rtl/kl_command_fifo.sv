module kl_command_fifo
  import kl_pkg::*;
#(
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // initialization
    input logic                    i_init_active,
    input logic [INIT_INDEX_W-1:0] i_init_index,
    input logic                    i_init_done,

    // push from the register block
    input  logic                   i_push,
    input  command_t               i_push_command,
    output logic                   o_push_stall,
    output logic                   o_full,
    output logic     [LEVEL_W-1:0] o_level,

    // dispatcher
    output logic     o_cmd_valid,
    input  logic     i_cmd_ready,
    output command_t o_cmd,
    output logic     o_cmd_ecc_error,

    // read event of the command ram
    output ecc_event_t o_ecc,

    // command ram port
    output logic                     o_ram_enable,
    output logic                     o_ram_write,
    output logic [      INDEX_W-1:0] o_ram_addr,
    output logic [    COMMAND_W-1:0] o_ram_wdata,
    input  logic [    COMMAND_W-1:0] i_ram_rdata,
    input  logic [COMMAND_WORDS-1:0] i_ram_corrected,
    input  logic [COMMAND_WORDS-1:0] i_ram_uncorrectable
);

  // output register plus a skid of two, enough to cover the two-cycle ram read
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned BUFFER_SLOTS = SKID_DEPTH + 1;
  // wide enough for the credit compare against BUFFER_SLOTS + 1
  localparam int unsigned OCCUPANCY_W = $clog2(BUFFER_SLOTS + 2);
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned SKID_INDEX_W = $clog2(SKID_DEPTH);
  localparam int unsigned POINTER_W = INDEX_W + 1;
  localparam logic [INDEX_W-1:0] LAST_LINE = INDEX_W'(DEPTH - 1);

  if (DEPTH != (1 << INDEX_W)) begin : g_depth_check
    $error("DEPTH must be a power of two");
  end

  logic                        ram_init;
  logic                        cleared_r;
  logic                        cleared_nxt;
  logic     [   POINTER_W-1:0] write_pointer_r;
  logic     [   POINTER_W-1:0] write_pointer_nxt;
  logic     [   POINTER_W-1:0] read_pointer_r;
  logic     [   POINTER_W-1:0] read_pointer_nxt;
  logic     [     LEVEL_W-1:0] level_r;
  logic     [     LEVEL_W-1:0] level_nxt;
  logic                        unread;
  logic                        fetch;
  logic                        pop;
  logic                        out_free;
  logic     [ OCCUPANCY_W-1:0] occupancy;
  logic                        fetch_pending_r;
  logic     [     INDEX_W-1:0] fetch_line_r;
  logic                        fetch_return_r;
  logic     [     INDEX_W-1:0] return_line_r;
  logic                        return_error;
  logic                        out_valid_r;
  logic                        out_valid_nxt;
  command_t                    out_command_r;
  command_t                    out_command_nxt;
  logic                        out_error_r;
  logic                        out_error_nxt;
  logic     [SKID_COUNT_W-1:0] skid_count_r;
  logic     [SKID_COUNT_W-1:0] skid_count_nxt;
  command_t                    skid_command_r      [SKID_DEPTH];
  command_t                    skid_command_nxt    [SKID_DEPTH];
  logic     [  SKID_DEPTH-1:0] skid_error_r;
  logic     [  SKID_DEPTH-1:0] skid_error_nxt;
  logic     [SKID_INDEX_W-1:0] skid_tail;
  logic     [SKID_INDEX_W-1:0] skid_tail_after_pop;

  // ram clearing during the initialization pass
  assign ram_init = i_init_active && (i_init_index < INIT_INDEX_W'(DEPTH));

  // A push waits until the pass has cleared every line, because the clearing write could otherwise
  // land on a line that already holds a command.
  assign cleared_nxt = cleared_r || i_init_done ||
      (ram_init && (i_init_index[INDEX_W-1:0] == LAST_LINE));
  assign o_push_stall = !cleared_r;

  // prefetch, counting every entry between the ram and the dispatcher
  assign pop = out_valid_r && i_cmd_ready;
  assign out_free = !out_valid_r || pop;
  assign unread = (read_pointer_r != write_pointer_r);
  assign occupancy = OCCUPANCY_W'(out_valid_r) + OCCUPANCY_W'(skid_count_r) +
      OCCUPANCY_W'(fetch_pending_r) + OCCUPANCY_W'(fetch_return_r);
  assign fetch = unread && i_init_done && !ram_init && !i_push &&
      (occupancy < OCCUPANCY_W'(BUFFER_SLOTS) + OCCUPANCY_W'(pop));

  // ram port, the initialization write first and a push ahead of the prefetch
  always_comb begin
    o_ram_enable = ram_init || i_push || fetch;
    o_ram_write  = ram_init || i_push;
    o_ram_addr   = read_pointer_r[INDEX_W-1:0];
    o_ram_wdata  = i_push_command;
    if (ram_init) begin
      o_ram_addr  = i_init_index[INDEX_W-1:0];
      o_ram_wdata = '0;
    end else if (i_push) begin
      o_ram_addr = write_pointer_r[INDEX_W-1:0];
    end
  end

  // pointers and level
  assign write_pointer_nxt = write_pointer_r + POINTER_W'(i_push);
  assign read_pointer_nxt = read_pointer_r + POINTER_W'(fetch);
  assign level_nxt = level_r + LEVEL_W'(i_push) - LEVEL_W'(pop);

  // read return
  assign return_error = |i_ram_uncorrectable;
  assign skid_tail = SKID_INDEX_W'(skid_count_r);
  assign skid_tail_after_pop = SKID_INDEX_W'(skid_count_r - 1'b1);

  always_comb begin
    out_valid_nxt = out_valid_r;
    out_command_nxt = out_command_r;
    out_error_nxt = out_error_r;
    skid_count_nxt = skid_count_r;
    skid_command_nxt = skid_command_r;
    skid_error_nxt = skid_error_r;

    if (out_free && (skid_count_r != '0)) begin
      // oldest skid entry moves out, the return joins the tail
      out_valid_nxt   = 1'b1;
      out_command_nxt = skid_command_r[0];
      out_error_nxt   = skid_error_r[0];
      for (int unsigned i = 0; i + 1 < SKID_DEPTH; i++) begin
        skid_command_nxt[i] = skid_command_r[i+1];
        skid_error_nxt[i]   = skid_error_r[i+1];
      end
      if (fetch_return_r) begin
        skid_command_nxt[skid_tail_after_pop] = i_ram_rdata;
        skid_error_nxt[skid_tail_after_pop]   = return_error;
      end else begin
        skid_count_nxt = skid_count_r - 1'b1;
      end
    end else if (out_free) begin
      out_valid_nxt = fetch_return_r;
      if (fetch_return_r) begin
        out_command_nxt = i_ram_rdata;
        out_error_nxt   = return_error;
      end
    end else if (fetch_return_r) begin
      skid_command_nxt[skid_tail] = i_ram_rdata;
      skid_error_nxt[skid_tail] = return_error;
      skid_count_nxt = skid_count_r + 1'b1;
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r <= 1'b0;
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      level_r <= '0;
      fetch_pending_r <= 1'b0;
      fetch_return_r <= 1'b0;
      out_valid_r <= 1'b0;
      out_error_r <= 1'b0;
      skid_count_r <= '0;
      skid_error_r <= '0;
    end else begin
      cleared_r <= cleared_nxt;
      write_pointer_r <= write_pointer_nxt;
      read_pointer_r <= read_pointer_nxt;
      level_r <= level_nxt;
      fetch_pending_r <= fetch;
      fetch_return_r <= fetch_pending_r;
      out_valid_r <= out_valid_nxt;
      out_error_r <= out_error_nxt;
      skid_count_r <= skid_count_nxt;
      skid_error_r <= skid_error_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_line_r   <= read_pointer_r[INDEX_W-1:0];
    return_line_r  <= fetch_line_r;
    out_command_r  <= out_command_nxt;
    skid_command_r <= skid_command_nxt;
  end

  // outputs
  assign o_full = (level_r == LEVEL_W'(DEPTH));
  assign o_level = level_r;
  assign o_cmd_valid = out_valid_r;
  assign o_cmd = out_command_r;
  assign o_cmd_ecc_error = out_error_r;

  always_comb begin
    o_ecc = '0;
    o_ecc.corrected = fetch_return_r && (|i_ram_corrected);
    o_ecc.uncorrectable = fetch_return_r && return_error;
    o_ecc.memory = MEM_COMMAND;
    o_ecc.line = 24'(return_line_r);
  end

  // assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (level_r != '0));

  a_push_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (cleared_r && !ram_init));

  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({ram_init, i_push, fetch}));

  a_level_accounts_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (LEVEL_W'(write_pointer_r - read_pointer_r) + LEVEL_W'(occupancy)) == level_r);

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= OCCUPANCY_W'(BUFFER_SLOTS));

  a_skid_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fetch_return_r && !out_free) |-> (skid_count_r < SKID_COUNT_W'(SKID_DEPTH)));

  a_held_until_init_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> i_init_done);

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cmd_valid && !i_cmd_ready) |=>
      (o_cmd_valid && $stable(
      o_cmd
  ) && $stable(
      o_cmd_ecc_error
  )));
`endif

endmodule
