module kl_record_agent
  import kl_pkg::*;
  import kl_record_pkg::*;
#(
    parameter  int unsigned NUM_CLIENTS   = 9,
    parameter  int unsigned RECORD_W      = 20,
    parameter  int unsigned IDLE_CYCLES   = 16,
    parameter  int unsigned CLEAN_RESERVE = 4,
    localparam int unsigned CLIENT_W      = RECORD_CLIENT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [HOST_ADDR_W-1:0] i_record_base,

    // client requests
    input  logic       [NUM_CLIENTS-1:0]                    i_request_valid,
    output logic       [NUM_CLIENTS-1:0]                    o_request_ready,
    input  record_op_e [NUM_CLIENTS-1:0]                    i_request_op,
    input  logic       [NUM_CLIENTS-1:0][     RECORD_W-1:0] i_request_record,
    input  logic       [NUM_CLIENTS-1:0]                    i_request_new,
    input  logic       [NUM_CLIENTS-1:0][RECORD_SLOT_W-1:0] i_request_slot,
    input  logic       [NUM_CLIENTS-1:0][       BEAT_W-1:0] i_request_beat,
    input  logic       [NUM_CLIENTS-1:0][       BEAT_W-1:0] i_request_last,
    input  logic       [NUM_CLIENTS-1:0][  BEAT_DATA_W-1:0] i_request_data,
    input  logic       [NUM_CLIENTS-1:0][   BEAT_WORDS-1:0] i_request_strobe,

    // client responses
    output logic           [  NUM_CLIENTS-1:0] o_response_valid,
    output record_status_e                     o_response_status,
    output logic           [RECORD_SLOT_W-1:0] o_response_slot,
    output logic           [       BEAT_W-1:0] o_response_beat,
    output logic           [  BEAT_DATA_W-1:0] o_response_data,
    output logic                               o_response_last,

    // status and events
    output logic       o_fatal_host_memory,
    output logic       o_fatal_record,
    output logic       o_host_error,
    output ecc_event_t o_ecc,

    // host memory
    output logic                     o_m_axi_arvalid,
    input  logic                     i_m_axi_arready,
    output logic [    HOST_ID_W-1:0] o_m_axi_arid,
    output logic [  HOST_ADDR_W-1:0] o_m_axi_araddr,
    output logic [              7:0] o_m_axi_arlen,
    output logic [              2:0] o_m_axi_arsize,
    output logic [              1:0] o_m_axi_arburst,
    output logic [              3:0] o_m_axi_arcache,
    output logic [              2:0] o_m_axi_arprot,
    output logic [              3:0] o_m_axi_arqos,
    output logic                     o_m_axi_arlock,
    input  logic                     i_m_axi_rvalid,
    output logic                     o_m_axi_rready,
    input  logic [    HOST_ID_W-1:0] i_m_axi_rid,
    input  logic [  BEAT_DATA_W-1:0] i_m_axi_rdata,
    input  logic [              1:0] i_m_axi_rresp,
    input  logic                     i_m_axi_rlast,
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

  localparam int unsigned CACHE_ADDR_W = RECORD_SLOT_W + BEAT_W;
  localparam int unsigned OWED_W = 4;
  localparam logic [BEAT_WORDS-1:0] ALL_WORDS = '1;

  // requesters of the cache ram port
  localparam int unsigned PORT_FILL = 0;
  localparam int unsigned PORT_FLUSH = 1;
  localparam int unsigned PORT_CLIENT = 2;
  localparam int unsigned PORTS = 3;
  localparam logic [PORTS-1:0] PORT_ONE = 1;

  function automatic logic [BEAT_DATA_W-1:0] word_mask(input logic [BEAT_WORDS-1:0] words);
    for (int unsigned w = 0; w < BEAT_WORDS; w++) begin
      word_mask[w*BEAT_WORD_W+:BEAT_WORD_W] = {BEAT_WORD_W{words[w]}};
    end
  endfunction

  logic stopped;
  logic stopped_r;
  logic wake_all;
  logic open_waiting;
  logic clients_idle;
  logic fetch_fatal;
  logic fetch_fatal_r;

  // slot state
  logic [RECORD_SLOTS-1:0] tag_valid;
  logic [RECORD_SLOTS-1:0][RECORD_W-1:0] tag;
  logic [RECORD_SLOTS-1:0] slot_held;
  logic [RECORD_SLOTS-1:0] slot_filling;
  logic [RECORD_SLOTS-1:0] slot_flushing;
  logic victim_valid;
  logic [RECORD_SLOT_W-1:0] victim;
  logic fill_ready;
  logic fill_owned;
  logic drop_dirty;
  logic state_corrected;
  logic state_uncorrectable;
  logic [STATE_LINE_W-1:0] state_line;
  logic state_fatal;

  // read engine
  logic [HOST_ID_COUNT_W-1:0] free_reads;
  logic [HOST_IDS-1:0] read_valid;
  logic [HOST_IDS-1:0][RECORD_SLOT_W-1:0] read_slot;
  logic [HOST_IDS-1:0][BEAT_W-1:0] read_first;
  logic [HOST_IDS-1:0][BEAT_W-1:0] read_last;
  logic read_freed;
  logic fill_valid;
  logic [RECORD_SLOT_W-1:0] fill_slot;
  logic [BEAT_W-1:0] fill_beat;
  logic [BEAT_DATA_W-1:0] fill_data;
  logic fill_error;
  logic fill_attached;
  logic [CLIENT_W-1:0] fill_client;
  logic fill_live;
  logic fill_write;
  logic detach_valid;

  // write-back engine
  logic flush_start;
  logic flush_ready;
  logic [RECORD_SLOT_W-1:0] flush_slot;
  logic [RECORD_SLOT_W-1:0] scan_slot;
  logic [RECORD_GROUPS-1:0] scan_groups;
  logic flush_done;
  logic access_valid;
  logic [RECORD_SLOT_W-1:0] access_slot;
  logic [BEAT_W-1:0] access_beat;
  logic access_retry;
  logic access_ready;
  logic access_cached;
  logic access_dirty;
  logic access_send;
  logic access_zero;
  logic flush_live;
  logic writer_error;
  logic writer_fatal;
  flush_beat_t flush_p1_r;
  flush_beat_t flush_p2_r;
  logic flush_bad;

  // cache ram port
  logic [PORTS-1:0] port_request;
  logic [PORTS-1:0] port_ahead;
  logic [PORTS-1:0] port_grant;
  logic [PORTS-1:0] port_last_r;
  logic ram_enable;
  logic ram_write;
  logic [CACHE_ADDR_W-1:0] ram_address;
  logic [BEAT_DATA_W-1:0] ram_wdata;
  logic [BEAT_WORDS-1:0] ram_wmask;
  logic [BEAT_DATA_W-1:0] ram_rdata;
  logic [BEAT_WORDS-1:0] ram_corrected;
  logic [BEAT_WORDS-1:0] ram_uncorrectable;

  // execute stage
  logic exec_request;
  logic exec_live;
  logic [CLIENT_W-1:0] exec_client;
  record_op_e exec_op;
  logic [RECORD_W-1:0] exec_record;
  logic exec_new;
  logic [RECORD_SLOT_W-1:0] exec_slot;
  logic [BEAT_W-1:0] exec_beat;
  logic [BEAT_W-1:0] exec_last;
  logic [BEAT_DATA_W-1:0] exec_data;
  logic [BEAT_WORDS-1:0] exec_strobe;
  logic [GROUP_COUNT_W-1:0] exec_client_group;
  logic exec_failed;
  logic exec_stream;
  logic exec_want;
  logic exec_ready;
  logic exec_beat_valid;
  logic exec_beat_dirty;
  logic target_want;
  logic [GROUP_W-1:0] target_group;
  logic target_ready;
  group_state_t target_state;
  logic exec_busy;
  logic exec_absent;

  // execute stage outcome
  reply_t exec_reply;
  logic exec_ram_read;
  logic exec_ram_write;
  logic [BEAT_WORDS-1:0] exec_wmask;
  logic exec_alloc;
  logic [BEAT_W-1:0] exec_alloc_first;
  logic [BEAT_W-1:0] exec_alloc_last;
  logic exec_advance;
  logic exec_done;
  logic exec_wait;
  logic [GROUP_COUNT_W-1:0] exec_fetch_group;
  logic exec_hold_up;
  logic exec_hold_down;
  logic [RECORD_SLOT_W-1:0] exec_hold_slot;
  logic exec_take_victim;
  logic exec_row_init;
  logic exec_row_zero;
  logic exec_beat_write;
  logic exec_close;

  // response pipeline
  reply_t reply_p1_r;
  reply_t reply_p2_r;
  reply_t reply_p2_nxt;
  reply_t reply_p3_r;
  reply_t reply_p3_nxt;
  logic [BEAT_DATA_W-1:0] data_p3_r;
  logic uncorrectable_p3_r;
  logic p3_bad;
  logic cache_event;
  logic cache_uncorrectable;
  logic flush_read;
  logic [BEAT_WORDS-1:0] flush_beat_good;
  logic drop;
  logic ecc_fail;
  logic emit;
  logic kill;
  logic final_reply;
  logic fatal_record_r;
  logic ram_read_p2;
  ecc_event_t ecc_r;
  logic [OWED_W-1:0] owed_r;
  logic [OWED_W-1:0] owed_sum;
  logic host_error_r;

  assign stopped = o_fatal_host_memory || fatal_record_r;

  // client requests and their selection
  kl_record_clients #(
      .NUM_CLIENTS(NUM_CLIENTS),
      .RECORD_W   (RECORD_W)
  ) u_clients (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_request_valid   (i_request_valid),
      .o_request_ready   (o_request_ready),
      .i_request_op      (i_request_op),
      .i_request_record  (i_request_record),
      .i_request_new     (i_request_new),
      .i_request_slot    (i_request_slot),
      .i_request_beat    (i_request_beat),
      .i_request_last    (i_request_last),
      .i_request_data    (i_request_data),
      .i_request_strobe  (i_request_strobe),
      .o_exec_request    (exec_request),
      .o_exec_client     (exec_client),
      .o_exec_op         (exec_op),
      .o_exec_record     (exec_record),
      .o_exec_new        (exec_new),
      .o_exec_slot       (exec_slot),
      .o_exec_beat       (exec_beat),
      .o_exec_last       (exec_last),
      .o_exec_data       (exec_data),
      .o_exec_strobe     (exec_strobe),
      .o_exec_fetch_group(exec_client_group),
      .o_exec_failed     (exec_failed),
      .o_exec_stream     (exec_stream),
      .i_exec_live       (exec_live),
      .i_exec_advance    (exec_advance),
      .i_exec_done       (exec_done),
      .i_exec_wait       (exec_wait),
      .i_exec_fetch_group(exec_fetch_group),
      .i_wake_all        (wake_all),
      .i_fill_valid      (fill_live),
      .i_fill_error      (fill_error),
      .i_fill_attached   (fill_attached),
      .i_fill_client     (fill_client),
      .i_fill_slot       (fill_slot),
      .i_final           (final_reply),
      .i_drop            (drop),
      .i_kill            (kill),
      .i_reply_client    (reply_p3_r.client),
      .i_drop_beat       (reply_p3_r.beat),
      .o_open_waiting    (open_waiting),
      .o_idle            (clients_idle),
      .o_fetch_fatal     (fetch_fatal)
  );

  assign wake_all = read_freed || flush_done || exec_close || (stopped && !stopped_r);
  assign final_reply = emit && o_response_last;
  assign detach_valid = final_reply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= 1'b0;
      fetch_fatal_r <= 1'b0;
    end else begin
      stopped_r <= stopped;
      if (fetch_fatal) fetch_fatal_r <= 1'b1;
    end
  end

  // slot state
  always_comb begin
    slot_filling = '0;
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      if (read_valid[i]) slot_filling[read_slot[i]] = 1'b1;
    end
  end

  kl_record_slots #(
      .RECORD_W     (RECORD_W),
      .IDLE_CYCLES  (IDLE_CYCLES),
      .CLEAN_RESERVE(CLEAN_RESERVE)
  ) u_slots (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_tag_valid        (tag_valid),
      .o_tag              (tag),
      .i_take_victim      (exec_take_victim),
      .i_take_record      (exec_record),
      .i_hold_up          (exec_hold_up),
      .i_hold_down        (exec_hold_down),
      .i_hold_slot        (exec_hold_slot),
      .o_held             (slot_held),
      .i_row_init         (exec_row_init),
      .i_row_zero         (exec_row_zero),
      .i_beat_write       (exec_beat_write),
      .i_fill_write       (fill_write),
      .i_access_grant     (flush_live && access_send),
      .i_drop             (drop),
      .i_drop_slot        (reply_p3_r.slot),
      .i_drop_beat        (reply_p3_r.beat),
      .i_exec_want        (exec_request && exec_want),
      .i_exec_read        (exec_live && exec_want),
      .i_exec_slot        (exec_slot),
      .i_exec_beat        (exec_beat),
      .i_exec_record      (exec_record),
      .o_exec_ready       (exec_ready),
      .o_exec_valid       (exec_beat_valid),
      .o_exec_dirty       (exec_beat_dirty),
      .o_exec_absent      (exec_absent),
      .i_target_want      (exec_request && target_want),
      .i_target_group     (target_group),
      .o_target_ready     (target_ready),
      .o_target_state     (target_state),
      .i_fill_want        (fill_valid),
      .i_fill_slot        (fill_slot),
      .i_fill_beat        (fill_beat),
      .o_fill_ready       (fill_ready),
      .o_fill_owned       (fill_owned),
      .i_access_want      (access_valid),
      .i_access_slot      (access_slot),
      .i_access_beat      (access_beat),
      .o_access_ready     (access_ready),
      .o_access_valid     (access_cached),
      .o_access_dirty     (access_dirty),
      .o_drop_dirty       (drop_dirty),
      .i_scan_slot        (scan_slot),
      .o_scan_groups      (scan_groups),
      .i_filling          (slot_filling),
      .i_flushing         (slot_flushing),
      .i_open_waiting     (open_waiting),
      .i_clients_idle     (clients_idle),
      .o_victim_valid     (victim_valid),
      .o_victim           (victim),
      .i_flush_ready      (flush_ready),
      .o_flush_start      (flush_start),
      .o_flush_slot       (flush_slot),
      .o_ecc_corrected    (state_corrected),
      .o_ecc_uncorrectable(state_uncorrectable),
      .o_ecc_line         (state_line),
      .o_fatal            (state_fatal)
  );

  // Cache ram port, round robin between fills, write-back reads and clients. A client streaming
  // cached beats keeps the port, so the read of a whole span is not stretched by the others.
  assign port_request[PORT_FILL] = fill_valid && fill_ready;
  assign port_request[PORT_FLUSH] = access_valid && access_ready && access_send;
  assign port_request[PORT_CLIENT] = exec_request && exec_ready;

  assign port_ahead = port_request & ~((port_last_r << 1) - PORT_ONE);

  always_comb begin
    if (exec_stream && port_request[PORT_CLIENT]) begin
      port_grant = PORT_ONE << PORT_CLIENT;
    end else if (port_ahead != '0) begin
      port_grant = port_ahead & (~port_ahead + PORT_ONE);
    end else begin
      port_grant = port_request & (~port_request + PORT_ONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_last_r <= PORT_ONE << PORT_CLIENT;
    end else if (port_grant != '0) begin
      port_last_r <= port_grant;
    end
  end

  // execute stage: the selected client's request against the slot state
  assign exec_live = exec_request && port_grant[PORT_CLIENT];
  assign exec_busy = slot_flushing[exec_slot];

  kl_record_execute #(
      .RECORD_W(RECORD_W)
  ) u_execute (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_live        (exec_live),
      .i_client      (exec_client),
      .i_op          (exec_op),
      .i_record      (exec_record),
      .i_new         (exec_new),
      .i_slot        (exec_slot),
      .i_beat        (exec_beat),
      .i_last        (exec_last),
      .i_strobe      (exec_strobe),
      .i_fetch_group (exec_client_group),
      .i_failed      (exec_failed),
      .i_stopped     (stopped),
      .i_tag_valid   (tag_valid),
      .i_tag         (tag),
      .i_beat_valid  (exec_beat_valid),
      .i_beat_dirty  (exec_beat_dirty),
      .i_target_ready(target_ready),
      .i_target_state(target_state),
      .i_busy        (exec_busy),
      .i_absent      (exec_absent),
      .i_victim_valid(victim_valid),
      .i_victim      (victim),
      .i_free_reads  (free_reads),
      .i_read_valid  (read_valid),
      .i_read_slot   (read_slot),
      .i_read_first  (read_first),
      .i_read_last   (read_last),
      .o_want        (exec_want),
      .o_target_want (target_want),
      .o_target_group(target_group),
      .o_reply       (exec_reply),
      .o_ram_read    (exec_ram_read),
      .o_ram_write   (exec_ram_write),
      .o_wmask       (exec_wmask),
      .o_alloc       (exec_alloc),
      .o_alloc_first (exec_alloc_first),
      .o_alloc_last  (exec_alloc_last),
      .o_advance     (exec_advance),
      .o_done        (exec_done),
      .o_wait        (exec_wait),
      .o_fetch_group (exec_fetch_group),
      .o_hold_up     (exec_hold_up),
      .o_hold_down   (exec_hold_down),
      .o_hold_slot   (exec_hold_slot),
      .o_take_victim (exec_take_victim),
      .o_row_init    (exec_row_init),
      .o_row_zero    (exec_row_zero),
      .o_beat_write  (exec_beat_write),
      .o_close       (exec_close)
  );

  // fill from host memory, never over a cached or empty beat
  assign fill_live   = fill_valid && port_grant[PORT_FILL];
  assign fill_write  = fill_live && !fill_error && !fill_owned;

  // Write-back beats. The first attempt of a burst sends its dirty beats, and a repeated one
  // every cached beat, because the first attempt cleaned its dirty beats. Empty beats are made
  // real on their way out. A beat sent without strobes needs no ram cycle, so it does not wait
  // for the port.
  assign flush_live  = access_valid && access_ready && (!access_send || port_grant[PORT_FLUSH]);
  assign access_send = access_dirty || (access_retry && access_cached);
  assign access_zero = !access_cached;

  // cache ram
  always_comb begin
    ram_enable  = 1'b0;
    ram_write   = 1'b0;
    ram_address = {exec_slot, exec_beat};
    ram_wdata   = exec_data & word_mask(exec_strobe);
    ram_wmask   = exec_wmask;
    if (exec_ram_read || exec_ram_write) begin
      ram_enable = 1'b1;
      ram_write  = exec_ram_write;
    end else if (fill_write) begin
      ram_enable  = 1'b1;
      ram_write   = 1'b1;
      ram_address = {fill_slot, fill_beat};
      ram_wdata   = fill_data;
      ram_wmask   = ALL_WORDS;
    end else if (flush_live && access_send) begin
      ram_enable  = 1'b1;
      ram_write   = access_zero;
      ram_address = {access_slot, access_beat};
      ram_wdata   = '0;
      ram_wmask   = ALL_WORDS;
    end
  end

  kl_ram #(
      .DEPTH (CACHE_LINES),
      .WORDS (BEAT_WORDS),
      .WORD_W(BEAT_WORD_W)
  ) u_cache_ram (
      .i_clk          (i_clk),
      .i_en           (ram_enable),
      .i_we           (ram_write),
      .i_addr         (ram_address),
      .i_wdata        (ram_wdata),
      .i_wmask        (ram_wmask),
      .i_poison       ('0),
      .o_rdata        (ram_rdata),
      .o_corrected    (ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  // read engine
  kl_record_reader #(
      .RECORD_W(RECORD_W)
  ) u_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_record_base  (i_record_base[HOST_ADDR_W-1:RECORD_OFFSET_W]),
      .i_alloc_valid  (exec_alloc),
      .i_alloc_slot   (exec_slot),
      .i_alloc_record (tag[exec_slot]),
      .i_alloc_first  (exec_alloc_first),
      .i_alloc_last   (exec_alloc_last),
      .i_alloc_client (exec_client),
      .o_free_count   (free_reads),
      .o_entry_valid  (read_valid),
      .o_entry_slot   (read_slot),
      .o_entry_first  (read_first),
      .o_entry_last   (read_last),
      .o_freed        (read_freed),
      .i_detach_valid (detach_valid),
      .i_detach_client(reply_p3_r.client),
      .o_fill_valid   (fill_valid),
      .o_fill_slot    (fill_slot),
      .o_fill_beat    (fill_beat),
      .o_fill_data    (fill_data),
      .o_fill_error   (fill_error),
      .o_fill_attached(fill_attached),
      .o_fill_client  (fill_client),
      .i_fill_take    (fill_live),
      .o_m_axi_arvalid(o_m_axi_arvalid),
      .i_m_axi_arready(i_m_axi_arready),
      .o_m_axi_arid   (o_m_axi_arid),
      .o_m_axi_araddr (o_m_axi_araddr),
      .o_m_axi_arlen  (o_m_axi_arlen),
      .o_m_axi_arsize (o_m_axi_arsize),
      .o_m_axi_arburst(o_m_axi_arburst),
      .o_m_axi_arcache(o_m_axi_arcache),
      .o_m_axi_arprot (o_m_axi_arprot),
      .o_m_axi_arqos  (o_m_axi_arqos),
      .o_m_axi_arlock (o_m_axi_arlock),
      .i_m_axi_rvalid (i_m_axi_rvalid),
      .o_m_axi_rready (o_m_axi_rready),
      .i_m_axi_rid    (i_m_axi_rid),
      .i_m_axi_rdata  (i_m_axi_rdata),
      .i_m_axi_rresp  (i_m_axi_rresp),
      .i_m_axi_rlast  (i_m_axi_rlast)
  );

  // write-back engine
  kl_record_writer #(
      .RECORD_W(RECORD_W)
  ) u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_record_base  (i_record_base[HOST_ADDR_W-1:RECORD_OFFSET_W]),
      .i_start_valid  (flush_start),
      .i_start_slot   (flush_slot),
      .i_start_record (tag[flush_slot]),
      .o_start_ready  (flush_ready),
      .o_scan_slot    (scan_slot),
      .i_scan_groups  (scan_groups),
      .o_busy         (slot_flushing),
      .o_done         (flush_done),
      .o_access_valid (access_valid),
      .o_access_slot  (access_slot),
      .o_access_beat  (access_beat),
      .o_access_retry (access_retry),
      .i_access_grant (flush_live),
      .i_beat_valid   (flush_p2_r.valid),
      .i_beat_data    (flush_p2_r.send && !flush_p2_r.zero ? ram_rdata : '0),
      .i_beat_good    (flush_beat_good),
      .o_host_error   (writer_error),
      .o_fatal        (writer_fatal),
      .o_m_axi_awvalid(o_m_axi_awvalid),
      .i_m_axi_awready(i_m_axi_awready),
      .o_m_axi_awid   (o_m_axi_awid),
      .o_m_axi_awaddr (o_m_axi_awaddr),
      .o_m_axi_awlen  (o_m_axi_awlen),
      .o_m_axi_awsize (o_m_axi_awsize),
      .o_m_axi_awburst(o_m_axi_awburst),
      .o_m_axi_awcache(o_m_axi_awcache),
      .o_m_axi_awprot (o_m_axi_awprot),
      .o_m_axi_awqos  (o_m_axi_awqos),
      .o_m_axi_awlock (o_m_axi_awlock),
      .o_m_axi_wvalid (o_m_axi_wvalid),
      .i_m_axi_wready (i_m_axi_wready),
      .o_m_axi_wdata  (o_m_axi_wdata),
      .o_m_axi_wstrb  (o_m_axi_wstrb),
      .o_m_axi_wlast  (o_m_axi_wlast),
      .i_m_axi_bvalid (i_m_axi_bvalid),
      .o_m_axi_bready (o_m_axi_bready),
      .i_m_axi_bid    (i_m_axi_bid),
      .i_m_axi_bresp  (i_m_axi_bresp)
  );

  assign flush_read = flush_p2_r.valid && flush_p2_r.send && !flush_p2_r.zero;
  assign flush_bad  = flush_read && (ram_uncorrectable != '0);

  always_comb begin
    if (!flush_p2_r.send) begin
      flush_beat_good = '0;
    end else if (flush_p2_r.zero) begin
      flush_beat_good = ALL_WORDS;
    end else begin
      flush_beat_good = ~ram_uncorrectable;
    end
  end

  // response pipeline; read data is decoded two cycles after the execute cycle
  assign p3_bad = reply_p3_r.valid && (reply_p3_r.kind == REPLY_DATA) && uncorrectable_p3_r;
  assign drop = p3_bad && !drop_dirty && !slot_flushing[reply_p3_r.slot];
  assign ecc_fail = p3_bad && !drop;
  assign kill = p3_bad;
  assign emit = reply_p3_r.valid && !drop;
  assign cache_uncorrectable = ram_read_p2 && (ram_uncorrectable != '0);
  assign cache_event = ram_read_p2 && ((ram_corrected != '0) || (ram_uncorrectable != '0));
  assign ram_read_p2 = (reply_p2_r.valid && (reply_p2_r.kind == REPLY_DATA)) || flush_read;

  // a beat that fails or is dropped takes the younger beats of its client with it
  always_comb begin
    reply_p2_nxt = reply_p1_r;
    reply_p3_nxt = reply_p2_r;
    if (kill && (reply_p1_r.client == reply_p3_r.client)) reply_p2_nxt.valid = 1'b0;
    if (kill && (reply_p2_r.client == reply_p3_r.client)) reply_p3_nxt.valid = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reply_p1_r <= '0;
      reply_p2_r <= '0;
      reply_p3_r <= '0;
      uncorrectable_p3_r <= 1'b0;
      flush_p1_r <= '0;
      flush_p2_r <= '0;
      fatal_record_r <= 1'b0;
      ecc_r <= '0;
    end else begin
      reply_p1_r <= exec_reply;
      reply_p2_r <= reply_p2_nxt;
      reply_p3_r <= reply_p3_nxt;
      uncorrectable_p3_r <= ram_uncorrectable != '0;
      flush_p1_r.valid <= flush_live;
      flush_p1_r.send <= access_send;
      flush_p1_r.zero <= access_zero;
      flush_p1_r.slot <= access_slot;
      flush_p1_r.beat <= access_beat;
      flush_p2_r <= flush_p1_r;
      if (ecc_fail || flush_bad || state_fatal) fatal_record_r <= 1'b1;

      // one event a cycle, uncorrectable ones first
      if (cache_event && !(state_uncorrectable && !cache_uncorrectable)) begin
        ecc_r.corrected <= ram_corrected != '0;
        ecc_r.uncorrectable <= cache_uncorrectable;
        ecc_r.memory <= MEM_RECORD_CACHE;
        ecc_r.line <= 24'(flush_read ? {flush_p2_r.slot, flush_p2_r.beat} :
                          {reply_p2_r.slot, reply_p2_r.beat});
      end else begin
        ecc_r.corrected <= state_corrected;
        ecc_r.uncorrectable <= state_uncorrectable;
        ecc_r.memory <= MEM_RECORD_STATE;
        ecc_r.line <= 24'(state_line);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_p3_r <= (reply_p2_r.kind == REPLY_DATA) ? ram_rdata : '0;
  end

  // responses
  assign o_response_valid = emit ? NUM_CLIENTS'(1) << reply_p3_r.client : '0;
  assign o_response_status = ecc_fail ? RECORD_ECC_ERROR : reply_p3_r.status;
  assign o_response_slot = reply_p3_r.slot;
  assign o_response_beat = reply_p3_r.beat;
  assign o_response_data = ecc_fail ? '0 : data_p3_r;
  assign o_response_last = reply_p3_r.last || ecc_fail;

  // status, with host errors of one cycle counted out one per cycle
  assign owed_sum = owed_r + OWED_W'(fill_live && fill_error) + OWED_W'(writer_error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      host_error_r <= 1'b0;
    end else begin
      owed_r <= (owed_sum != '0) ? owed_sum - 1'b1 : '0;
      host_error_r <= owed_sum != '0;
    end
  end

  assign o_host_error = host_error_r;
  assign o_fatal_host_memory = writer_fatal || fetch_fatal_r;
  assign o_fatal_record = fatal_record_r;
  assign o_ecc = ecc_r;

  // assertions
`ifndef SYNTHESIS
  a_record_width :
  assert property (@(posedge i_clk) RECORD_W > TOP_RECORD_W);

  a_base_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_record_base[RECORD_OFFSET_W-1:0] == '0);

  a_response_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_response_valid));

  a_ram_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {exec_ram_read || exec_ram_write, fill_write, flush_live && access_send}
  ));

  a_flush_read_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(flush_read && reply_p2_r.valid && (reply_p2_r.kind == REPLY_DATA)));

  a_client_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_live && ((exec_op == RECORD_READ) || (exec_op == RECORD_WRITE)) |-> slot_held[exec_slot]);

  a_fill_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_alloc |-> !slot_flushing[exec_slot]);

  a_fatal_record_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fatal_record_r |=> fatal_record_r);

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r != '1);
`endif

endmodule
