module kl_record_writer
  import kl_record_pkg::*;
#(
    parameter  int unsigned RECORD_W    = 20,
    localparam int unsigned BASE_W      = HOST_ADDR_W - RECORD_OFFSET_W,
    localparam int unsigned FIFO_DEPTH  = 4,
    localparam int unsigned FIFO_W      = 2,
    localparam int unsigned FIFO_FILL_W = 3,
    localparam int unsigned LENGTH_W    = BURST_LENGTH_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [HOST_ADDR_W-1:RECORD_OFFSET_W] i_record_base,

    // write-back of one slot
    input  logic                     i_start_valid,
    input  logic [RECORD_SLOT_W-1:0] i_start_slot,
    input  logic [     RECORD_W-1:0] i_start_record,
    output logic                     o_start_ready,

    // groups of the slot being scanned that hold a dirty beat
    output logic [RECORD_SLOT_W-1:0] o_scan_slot,
    input  logic [RECORD_GROUPS-1:0] i_scan_groups,

    // slots with a write-back in flight
    output logic [RECORD_SLOTS-1:0] o_busy,
    output logic                    o_done,

    // cache reads for the write data channel
    output logic                     o_access_valid,
    output logic [RECORD_SLOT_W-1:0] o_access_slot,
    output logic [       BEAT_W-1:0] o_access_beat,
    output logic                     o_access_retry,
    input  logic                     i_access_grant,
    input  logic                     i_beat_valid,
    input  logic [  BEAT_DATA_W-1:0] i_beat_data,
    input  logic [   BEAT_WORDS-1:0] i_beat_good,

    // status
    output logic o_host_error,
    output logic o_fatal,

    // host memory write channels
    output logic                     o_m_axi_awvalid,
    input  logic                     i_m_axi_awready,
    output logic [    HOST_ID_W-1:0] o_m_axi_awid,
    output logic [  HOST_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [              7:0] o_m_axi_awlen,
    output logic [              2:0] o_m_axi_awsize,
    output logic [              1:0] o_m_axi_awburst,
    output logic [              3:0] o_m_axi_awcache,
    output logic [              2:0] o_m_axi_awprot,
    output logic [              3:0] o_m_axi_awqos,
    output logic                     o_m_axi_awlock,
    output logic                     o_m_axi_wvalid,
    input  logic                     i_m_axi_wready,
    output logic [  BEAT_DATA_W-1:0] o_m_axi_wdata,
    output logic [BEAT_STROBE_W-1:0] o_m_axi_wstrb,
    output logic                     o_m_axi_wlast,
    input  logic                     i_m_axi_bvalid,
    output logic                     o_m_axi_bready,
    input  logic [    HOST_ID_W-1:0] i_m_axi_bid,
    input  logic [              1:0] i_m_axi_bresp
);

  localparam int unsigned SCAN_W = GROUP_COUNT_W;
  localparam logic [RECORD_GROUPS-1:0] GROUP_ONE = 1;
  localparam logic [ATTEMPT_W-1:0] LAST_ATTEMPT = ATTEMPT_W'(WRITE_ATTEMPTS - 1);

  function automatic logic [HOST_ID_W-1:0] lowest_id(input logic [HOST_IDS-1:0] ids);
    lowest_id = '0;
    for (int unsigned i = HOST_IDS; i > 0; i--) begin
      if (ids[i-1]) lowest_id = HOST_ID_W'(i - 1);
    end
  endfunction

  function automatic logic [GROUP_W-1:0] lowest_group(input logic [RECORD_GROUPS-1:0] groups);
    lowest_group = '0;
    for (int unsigned i = RECORD_GROUPS; i > 0; i--) begin
      if (groups[i-1]) lowest_group = GROUP_W'(i - 1);
    end
  endfunction

  function automatic logic [SCAN_W-1:0] leading_run(input logic [RECORD_GROUPS-1:0] groups);
    logic broken;
    leading_run = '0;
    broken = 1'b0;
    for (int unsigned i = 0; i < RECORD_GROUPS; i++) begin
      broken = broken || !groups[i];
      if (!broken) leading_run = leading_run + 1'b1;
    end
  endfunction

  logic running_r;

  // scan of the slot being written back
  logic scan_active_r;
  logic [RECORD_SLOT_W-1:0] scan_slot_r;
  logic [RECORD_W-1:0] scan_record_r;
  logic [SCAN_W-1:0] scan_position_r;
  logic start;
  logic [RECORD_GROUPS-1:0] scan_ahead;
  logic [GROUP_W-1:0] run_start;
  logic [SCAN_W-1:0] run_groups;
  logic scan_issue;
  logic scan_finish;

  // write table, one entry per id
  logic [HOST_IDS-1:0] valid_r;
  logic [HOST_IDS-1:0] valid_nxt;
  logic [HOST_IDS-1:0] pending_r;
  logic [HOST_IDS-1:0] pending_nxt;
  logic [HOST_IDS-1:0] awaiting_r;
  logic [HOST_IDS-1:0] awaiting_nxt;
  logic [ATTEMPT_W-1:0] failures_r[HOST_IDS];
  logic [ATTEMPT_W-1:0] failures_nxt[HOST_IDS];
  logic [RECORD_SLOT_W-1:0] slot_r[HOST_IDS];
  logic [RECORD_W-1:0] record_r[HOST_IDS];
  logic [BEAT_W-1:0] first_r[HOST_IDS];
  logic [LENGTH_W-1:0] length_r[HOST_IDS];
  logic [HOST_ID_W-1:0] alloc_id;
  logic fatal_r;
  logic fatal_nxt;

  // write address register
  logic awvalid_r;
  logic [HOST_ID_W-1:0] awid_r;
  logic [HOST_ADDR_W-1:0] awaddr_r;
  logic [7:0] awlen_r;
  logic [HOST_ID_W-1:0] send_id;
  logic send_load;
  logic aw_done;

  // ids in write address order, for the write data channel
  logic [HOST_ID_W-1:0] order_r[HOST_IDS];
  logic [HOST_ID_W-1:0] order_head_r;
  logic [HOST_ID_W-1:0] order_tail_r;
  logic [HOST_ID_COUNT_W-1:0] order_count_r;
  logic order_pop;
  logic [HOST_ID_W-1:0] data_id;
  logic [LENGTH_W-1:0] data_beat_r;
  logic data_last;

  // cache read pipeline and write data fifo
  logic [1:0] pipe_valid_r;
  logic [1:0] pipe_last_r;
  logic [FIFO_FILL_W-1:0] pipe_count;
  logic [BEAT_DATA_W-1:0] fifo_data_r[FIFO_DEPTH];
  logic [BEAT_STROBE_W-1:0] fifo_strobe_r[FIFO_DEPTH];
  logic fifo_last_r[FIFO_DEPTH];
  logic [FIFO_W-1:0] fifo_head_r;
  logic [FIFO_W-1:0] fifo_tail_r;
  logic [FIFO_FILL_W-1:0] fifo_count_r;
  logic fifo_push;
  logic fifo_pop;
  logic [BEAT_STROBE_W-1:0] beat_strobe;

  // write responses
  logic b_done;
  logic b_okay;

  // scan
  assign o_start_ready = !scan_active_r;
  assign start = i_start_valid && o_start_ready;
  assign o_scan_slot = scan_slot_r;

  // one burst for every run of groups that hold a dirty beat
  assign scan_ahead = (scan_position_r[GROUP_W] ? '0 : i_scan_groups)
      & ~((GROUP_ONE << scan_position_r[GROUP_W-1:0]) - GROUP_ONE);
  assign run_start = lowest_group(scan_ahead);
  assign run_groups = leading_run(scan_ahead >> run_start);
  assign scan_issue = scan_active_r && (scan_ahead != '0) && (valid_r != '1);
  assign scan_finish = scan_active_r && (scan_ahead == '0);
  assign alloc_id = lowest_id(~valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_active_r <= 1'b0;
    end else if (start) begin
      scan_active_r <= 1'b1;
    end else if (scan_finish) begin
      scan_active_r <= 1'b0;
    end
  end

  // scan position is qualified by scan_active_r
  always_ff @(posedge i_clk) begin
    if (start) begin
      scan_slot_r <= i_start_slot;
      scan_record_r <= i_start_record;
      scan_position_r <= '0;
    end else if (scan_issue) begin
      scan_position_r <= SCAN_W'(run_start) + run_groups;
    end
  end

  always_comb begin
    o_busy = '0;
    if (scan_active_r) o_busy[scan_slot_r] = 1'b1;
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      if (valid_r[i]) o_busy[slot_r[i]] = 1'b1;
    end
  end

  assign o_done = scan_finish || (b_done && b_okay);

  // address channel
  assign send_id = lowest_id(pending_r);
  assign send_load = (pending_r != '0) && (!awvalid_r || i_m_axi_awready);
  assign aw_done = awvalid_r && i_m_axi_awready;

  assign o_m_axi_awvalid = awvalid_r && i_rst_n;
  assign o_m_axi_awid = awid_r;
  assign o_m_axi_awaddr = awaddr_r;
  assign o_m_axi_awlen = awlen_r;
  assign o_m_axi_awsize = AXI_SIZE_BEAT;
  assign o_m_axi_awburst = AXI_BURST_INCR;
  assign o_m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_m_axi_awprot = AXI_PROT_DATA;
  assign o_m_axi_awqos = AXI_QOS_NONE;
  assign o_m_axi_awlock = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (send_load) begin
      awvalid_r <= 1'b1;
    end else if (i_m_axi_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_load) begin
      awid_r <= send_id;
      awaddr_r <= {i_record_base + BASE_W'(record_r[send_id]), first_r[send_id], BEAT_OFFSET_W'(0)};
      awlen_r <= 8'(length_r[send_id] - 1'b1);
    end
  end

  // data channel order follows the address register loads
  assign data_id = order_r[order_head_r];
  assign data_last = data_beat_r == (length_r[data_id] - 1'b1);
  assign pipe_count = FIFO_FILL_W'(pipe_valid_r[0]) + FIFO_FILL_W'(pipe_valid_r[1]);
  assign o_access_valid = (order_count_r != '0)
      && ((fifo_count_r + pipe_count) < FIFO_FILL_W'(FIFO_DEPTH));
  assign o_access_slot = slot_r[data_id];
  assign o_access_beat = first_r[data_id] + BEAT_W'(data_beat_r);
  assign o_access_retry = failures_r[data_id] != '0;
  assign order_pop = i_access_grant && data_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_head_r  <= '0;
      order_tail_r  <= '0;
      order_count_r <= '0;
      data_beat_r   <= '0;
      pipe_valid_r  <= '0;
    end else begin
      order_head_r  <= order_head_r + HOST_ID_W'(order_pop);
      order_tail_r  <= order_tail_r + HOST_ID_W'(send_load);
      order_count_r <= order_count_r + HOST_ID_COUNT_W'(send_load) - HOST_ID_COUNT_W'(order_pop);
      if (i_access_grant) data_beat_r <= data_last ? '0 : data_beat_r + 1'b1;
      pipe_valid_r <= {pipe_valid_r[0], i_access_grant};
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_load) order_r[order_tail_r] <= send_id;
    pipe_last_r <= {pipe_last_r[0], data_last};
  end

  // write data fifo
  for (genvar w = 0; w < BEAT_WORDS; w++) begin : g_strobe
    assign beat_strobe[w*(BEAT_WORD_W/8)+:(BEAT_WORD_W/8)] = {(BEAT_WORD_W / 8) {i_beat_good[w]}};
  end

  assign fifo_push = i_beat_valid;
  assign fifo_pop  = o_m_axi_wvalid && i_m_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      fifo_head_r  <= fifo_head_r + FIFO_W'(fifo_pop);
      fifo_tail_r  <= fifo_tail_r + FIFO_W'(fifo_push);
      fifo_count_r <= fifo_count_r + FIFO_FILL_W'(fifo_push) - FIFO_FILL_W'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_data_r[fifo_tail_r]   <= i_beat_data;
      fifo_strobe_r[fifo_tail_r] <= beat_strobe;
      fifo_last_r[fifo_tail_r]   <= pipe_last_r[1];
    end
  end

  assign o_m_axi_wvalid = (fifo_count_r != '0) && i_rst_n;
  assign o_m_axi_wdata = fifo_data_r[fifo_head_r];
  assign o_m_axi_wstrb = fifo_strobe_r[fifo_head_r];
  assign o_m_axi_wlast = fifo_last_r[fifo_head_r];

  // write responses, retries and the fatal stop
  assign o_m_axi_bready = running_r && i_rst_n;
  assign b_done = i_m_axi_bvalid && o_m_axi_bready;
  assign b_okay = i_m_axi_bresp == AXI_RESP_OKAY;
  assign o_host_error = b_done && !b_okay;

  always_comb begin
    valid_nxt = valid_r;
    pending_nxt = pending_r;
    awaiting_nxt = awaiting_r;
    fatal_nxt = fatal_r;
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      failures_nxt[i] = failures_r[i];
    end

    if (send_load) pending_nxt[send_id] = 1'b0;
    if (aw_done) awaiting_nxt[awid_r] = 1'b1;

    // after the last attempt the entry stays, so its slot is never reused
    if (b_done) begin
      awaiting_nxt[i_m_axi_bid] = 1'b0;
      if (b_okay) begin
        valid_nxt[i_m_axi_bid] = 1'b0;
      end else if (failures_r[i_m_axi_bid] == LAST_ATTEMPT) begin
        fatal_nxt = 1'b1;
      end else begin
        failures_nxt[i_m_axi_bid] = failures_r[i_m_axi_bid] + 1'b1;
        pending_nxt[i_m_axi_bid]  = 1'b1;
      end
    end

    if (scan_issue) begin
      valid_nxt[alloc_id] = 1'b1;
      pending_nxt[alloc_id] = 1'b1;
      failures_nxt[alloc_id] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      valid_r <= '0;
      pending_r <= '0;
      awaiting_r <= '0;
      fatal_r <= 1'b0;
      for (int unsigned i = 0; i < HOST_IDS; i++) begin
        failures_r[i] <= '0;
      end
    end else begin
      running_r <= 1'b1;
      valid_r <= valid_nxt;
      pending_r <= pending_nxt;
      awaiting_r <= awaiting_nxt;
      fatal_r <= fatal_nxt;
      for (int unsigned i = 0; i < HOST_IDS; i++) begin
        failures_r[i] <= failures_nxt[i];
      end
    end
  end

  // entry fields are qualified by valid_r
  always_ff @(posedge i_clk) begin
    if (scan_issue) begin
      slot_r[alloc_id]   <= scan_slot_r;
      record_r[alloc_id] <= scan_record_r;
      first_r[alloc_id]  <= {run_start, POSITION_W'(0)};
      length_r[alloc_id] <= LENGTH_W'(run_groups) << POSITION_W;
    end
  end

  assign o_fatal = fatal_r;

  // assertions
`ifndef SYNTHESIS
  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid
        && $stable(
      {o_m_axi_awid, o_m_axi_awaddr, o_m_axi_awlen}
  ));

  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid
        && $stable(
      {o_m_axi_wdata, o_m_axi_wstrb, o_m_axi_wlast}
  ));

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_m_axi_awvalid || o_m_axi_wvalid || o_m_axi_bready));

  a_aw_within_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid |-> (13'(o_m_axi_awaddr[RECORD_OFFSET_W-1:0])
        + ((13'(o_m_axi_awlen) + 13'd1) << BEAT_OFFSET_W)) <= 13'd4096);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_done |-> valid_r[i_m_axi_bid] && awaiting_r[i_m_axi_bid]);

  a_beat_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid == pipe_valid_r[1]);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_access_grant |-> o_access_valid);

  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_count_r <= FIFO_FILL_W'(FIFO_DEPTH));

  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    order_count_r <= HOST_ID_COUNT_W'(HOST_IDS));

  a_run_inside_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scan_issue |-> (run_groups != '0)
        && ((SCAN_W'(run_start) + run_groups) <= SCAN_W'(RECORD_GROUPS)));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> !$isunknown(
      i_start_slot
  ));

  a_fatal_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fatal_r |=> fatal_r);
`endif

endmodule
