module kl_record_reader
  import kl_record_pkg::*;
#(
    parameter  int unsigned RECORD_W    = 20,
    localparam int unsigned BASE_W      = HOST_ADDR_W - RECORD_OFFSET_W,
    localparam int unsigned FIFO_DEPTH  = 2,
    localparam int unsigned FIFO_FILL_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [HOST_ADDR_W-1:RECORD_OFFSET_W] i_record_base,

    // allocation
    input  logic                       i_alloc_valid,
    input  logic [  RECORD_SLOT_W-1:0] i_alloc_slot,
    input  logic [       RECORD_W-1:0] i_alloc_record,
    input  logic [         BEAT_W-1:0] i_alloc_first,
    input  logic [         BEAT_W-1:0] i_alloc_last,
    input  logic [RECORD_CLIENT_W-1:0] i_alloc_client,
    output logic [HOST_ID_COUNT_W-1:0] o_free_count,

    // outstanding reads
    output logic [HOST_IDS-1:0]                    o_entry_valid,
    output logic [HOST_IDS-1:0][RECORD_SLOT_W-1:0] o_entry_slot,
    output logic [HOST_IDS-1:0][       BEAT_W-1:0] o_entry_first,
    output logic [HOST_IDS-1:0][       BEAT_W-1:0] o_entry_last,
    output logic                                   o_freed,

    // a client whose request ended no longer hears of its reads
    input logic                       i_detach_valid,
    input logic [RECORD_CLIENT_W-1:0] i_detach_client,

    // read data towards the cache
    output logic                       o_fill_valid,
    output logic [  RECORD_SLOT_W-1:0] o_fill_slot,
    output logic [         BEAT_W-1:0] o_fill_beat,
    output logic [    BEAT_DATA_W-1:0] o_fill_data,
    output logic                       o_fill_error,
    output logic                       o_fill_attached,
    output logic [RECORD_CLIENT_W-1:0] o_fill_client,
    input  logic                       i_fill_take,

    // host memory read channels
    output logic                   o_m_axi_arvalid,
    input  logic                   i_m_axi_arready,
    output logic [  HOST_ID_W-1:0] o_m_axi_arid,
    output logic [HOST_ADDR_W-1:0] o_m_axi_araddr,
    output logic [            7:0] o_m_axi_arlen,
    output logic [            2:0] o_m_axi_arsize,
    output logic [            1:0] o_m_axi_arburst,
    output logic [            3:0] o_m_axi_arcache,
    output logic [            2:0] o_m_axi_arprot,
    output logic [            3:0] o_m_axi_arqos,
    output logic                   o_m_axi_arlock,
    input  logic                   i_m_axi_rvalid,
    output logic                   o_m_axi_rready,
    input  logic [  HOST_ID_W-1:0] i_m_axi_rid,
    input  logic [BEAT_DATA_W-1:0] i_m_axi_rdata,
    input  logic [            1:0] i_m_axi_rresp,
    input  logic                   i_m_axi_rlast
);

  function automatic logic [HOST_ID_W-1:0] lowest_id(input logic [HOST_IDS-1:0] ids);
    lowest_id = '0;
    for (int unsigned i = HOST_IDS; i > 0; i--) begin
      if (ids[i-1]) lowest_id = HOST_ID_W'(i - 1);
    end
  endfunction

  logic running_r;

  // read table, one entry per id
  logic [HOST_IDS-1:0] valid_r;
  logic [HOST_IDS-1:0] valid_nxt;
  logic [HOST_IDS-1:0] send_r;
  logic [HOST_IDS-1:0] send_nxt;
  logic [HOST_IDS-1:0] attached_r;
  logic [HOST_IDS-1:0] attached_nxt;
  logic [RECORD_SLOT_W-1:0] slot_r[HOST_IDS];
  logic [RECORD_W-1:0] record_r[HOST_IDS];
  logic [BEAT_W-1:0] first_r[HOST_IDS];
  logic [BEAT_W-1:0] last_r[HOST_IDS];
  logic [BEAT_W-1:0] next_r[HOST_IDS];
  logic [BEAT_W-1:0] next_nxt[HOST_IDS];
  logic [RECORD_CLIENT_W-1:0] client_r[HOST_IDS];

  logic [HOST_ID_W-1:0] alloc_id;
  logic [HOST_ID_W-1:0] send_id;
  logic send_load;

  // read address register
  logic arvalid_r;
  logic [HOST_ID_W-1:0] arid_r;
  logic [HOST_ADDR_W-1:0] araddr_r;
  logic [7:0] arlen_r;

  // read data fifo
  logic [HOST_ID_W-1:0] fifo_id_r[FIFO_DEPTH];
  logic [BEAT_DATA_W-1:0] fifo_data_r[FIFO_DEPTH];
  logic [1:0] fifo_resp_r[FIFO_DEPTH];
  logic fifo_last_r[FIFO_DEPTH];
  logic fifo_head_r;
  logic fifo_tail_r;
  logic [FIFO_FILL_W-1:0] fifo_count_r;
  logic fifo_push;
  logic fifo_pop;
  logic [HOST_ID_W-1:0] head_id;
  logic head_last;

  // free ids
  assign alloc_id = lowest_id(~valid_r);

  always_comb begin
    o_free_count = '0;
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      o_free_count = o_free_count + HOST_ID_COUNT_W'(!valid_r[i]);
    end
  end

  for (genvar i = 0; i < HOST_IDS; i++) begin : g_entry_out
    assign o_entry_slot[i]  = slot_r[i];
    assign o_entry_first[i] = first_r[i];
    assign o_entry_last[i]  = last_r[i];
  end

  assign o_entry_valid = valid_r;

  // address channel
  assign send_id = lowest_id(send_r);
  assign send_load = (send_r != '0) && (!arvalid_r || i_m_axi_arready);

  assign o_m_axi_arvalid = arvalid_r && i_rst_n;
  assign o_m_axi_arid = arid_r;
  assign o_m_axi_araddr = araddr_r;
  assign o_m_axi_arlen = arlen_r;
  assign o_m_axi_arsize = AXI_SIZE_BEAT;
  assign o_m_axi_arburst = AXI_BURST_INCR;
  assign o_m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_m_axi_arprot = AXI_PROT_DATA;
  assign o_m_axi_arqos = AXI_QOS_NONE;
  assign o_m_axi_arlock = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (send_load) begin
      arvalid_r <= 1'b1;
    end else if (i_m_axi_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_load) begin
      arid_r <= send_id;
      araddr_r <= {i_record_base + BASE_W'(record_r[send_id]), first_r[send_id], BEAT_OFFSET_W'(0)};
      arlen_r <= last_r[send_id] - first_r[send_id];
    end
  end

  // read data fifo
  assign o_m_axi_rready = running_r && i_rst_n && (fifo_count_r != FIFO_FILL_W'(FIFO_DEPTH));
  assign fifo_push = i_m_axi_rvalid && o_m_axi_rready;
  assign fifo_pop = i_fill_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      fifo_head_r  <= fifo_head_r ^ fifo_pop;
      fifo_tail_r  <= fifo_tail_r ^ fifo_push;
      fifo_count_r <= fifo_count_r + FIFO_FILL_W'(fifo_push) - FIFO_FILL_W'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_id_r[fifo_tail_r]   <= i_m_axi_rid;
      fifo_data_r[fifo_tail_r] <= i_m_axi_rdata;
      fifo_resp_r[fifo_tail_r] <= i_m_axi_rresp;
      fifo_last_r[fifo_tail_r] <= i_m_axi_rlast;
    end
  end

  // fill port
  assign head_id = fifo_id_r[fifo_head_r];
  assign head_last = fifo_last_r[fifo_head_r];

  assign o_fill_valid = fifo_count_r != '0;
  assign o_fill_slot = slot_r[head_id];
  assign o_fill_beat = next_r[head_id];
  assign o_fill_data = fifo_data_r[fifo_head_r];
  assign o_fill_error = fifo_resp_r[fifo_head_r][1];
  assign o_fill_attached = attached_r[head_id];
  assign o_fill_client = client_r[head_id];
  assign o_freed = fifo_pop && head_last;

  // table updates
  always_comb begin
    valid_nxt = valid_r;
    send_nxt = send_r;
    attached_nxt = attached_r;
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      next_nxt[i] = next_r[i];
    end

    if (send_load) begin
      send_nxt[send_id] = 1'b0;
    end

    if (i_detach_valid) begin
      for (int unsigned i = 0; i < HOST_IDS; i++) begin
        if (client_r[i] == i_detach_client) attached_nxt[i] = 1'b0;
      end
    end

    if (fifo_pop) begin
      next_nxt[head_id] = next_r[head_id] + 1'b1;
      if (head_last) valid_nxt[head_id] = 1'b0;
    end

    if (i_alloc_valid) begin
      valid_nxt[alloc_id] = 1'b1;
      send_nxt[alloc_id] = 1'b1;
      attached_nxt[alloc_id] = 1'b1;
      next_nxt[alloc_id] = i_alloc_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      valid_r <= '0;
      send_r <= '0;
      attached_r <= '0;
    end else begin
      running_r <= 1'b1;
      valid_r <= valid_nxt;
      send_r <= send_nxt;
      attached_r <= attached_nxt;
    end
  end

  // entry fields are qualified by valid_r
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      next_r[i] <= next_nxt[i];
    end
    if (i_alloc_valid) begin
      slot_r[alloc_id]   <= i_alloc_slot;
      record_r[alloc_id] <= i_alloc_record;
      first_r[alloc_id]  <= i_alloc_first;
      last_r[alloc_id]   <= i_alloc_last;
      client_r[alloc_id] <= i_alloc_client;
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic [HOST_ID_COUNT_W-1:0] outstanding_r;
  logic ar_done;
  logic r_done;

  assign ar_done = o_m_axi_arvalid && i_m_axi_arready;
  assign r_done  = fifo_push && i_m_axi_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + HOST_ID_COUNT_W'(ar_done) - HOST_ID_COUNT_W'(r_done);
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !valid_r[alloc_id]);

  a_alloc_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (i_alloc_first <= i_alloc_last)
        && (i_alloc_first[BEAT_W-1:POSITION_W] == i_alloc_last[BEAT_W-1:POSITION_W]));

  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid
        && $stable(
      {o_m_axi_arid, o_m_axi_araddr, o_m_axi_arlen}
  ));

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_m_axi_arvalid || o_m_axi_rready));

  a_ar_within_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid |-> (13'(o_m_axi_araddr[RECORD_OFFSET_W-1:0])
        + ((13'(o_m_axi_arlen) + 13'd1) << BEAT_OFFSET_W)) <= 13'd4096);

  a_ar_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= HOST_ID_COUNT_W'(HOST_IDS));

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_push |-> valid_r[i_m_axi_rid] && !send_r[i_m_axi_rid]
        && !(arvalid_r && (arid_r == i_m_axi_rid)));

  a_rlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_pop |-> head_last == (next_r[head_id] == last_r[head_id]));

  a_fill_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_valid |-> !$isunknown(
      {head_id, head_last}
  ));
`endif

endmodule
