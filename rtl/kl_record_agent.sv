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
  localparam int unsigned IDLE_W = $clog2(IDLE_CYCLES + 1);
  localparam int unsigned SLOT_COUNT_W = RECORD_SLOT_W + 1;
  localparam int unsigned OWED_W = 4;
  localparam logic [BEAT_WORDS-1:0] ALL_WORDS = '1;
  localparam logic [RECORD_SLOTS-1:0] SLOT_ONE = 1;
  localparam logic [NUM_CLIENTS-1:0] CLIENT_ONE = 1;
  localparam logic [NUM_CLIENTS-1:0] CLIENT_TWO = 2;
  localparam logic [GROUP_BEATS-1:0] GROUP_ONE = 1;
  localparam logic [GROUP_BEATS-1:0] GROUP_TWO = 2;
  localparam logic [IDLE_W-1:0] IDLE_COUNT = IDLE_W'(IDLE_CYCLES);
  localparam logic [SLOT_COUNT_W-1:0] SPARE_LIMIT = SLOT_COUNT_W'(CLEAN_RESERVE);

  // requesters of the cache ram port
  localparam int unsigned PORT_FILL = 0;
  localparam int unsigned PORT_FLUSH = 1;
  localparam int unsigned PORT_CLIENT = 2;
  localparam int unsigned PORTS = 3;
  localparam logic [PORTS-1:0] PORT_ONE = 1;

  typedef logic [RECORD_BEATS-1:0] beat_row_t;

  function automatic logic [BEAT_DATA_W-1:0] word_mask(input logic [BEAT_WORDS-1:0] words);
    for (int unsigned w = 0; w < BEAT_WORDS; w++) begin
      word_mask[w*BEAT_WORD_W+:BEAT_WORD_W] = {BEAT_WORD_W{words[w]}};
    end
  endfunction

  function automatic logic [RECORD_SLOT_W-1:0] lowest_slot(input logic [RECORD_SLOTS-1:0] slots);
    lowest_slot = '0;
    for (int unsigned s = RECORD_SLOTS; s > 0; s--) begin
      if (slots[s-1]) lowest_slot = RECORD_SLOT_W'(s - 1);
    end
  endfunction

  // first set slot at or after the pointer, wrapping
  function automatic logic [RECORD_SLOT_W-1:0] next_slot(input logic [RECORD_SLOTS-1:0] slots,
                                                         input logic [RECORD_SLOT_W-1:0] pointer);
    logic [RECORD_SLOTS-1:0] ahead;
    ahead = slots & ~((SLOT_ONE << pointer) - SLOT_ONE);
    return (ahead != '0) ? lowest_slot(ahead) : lowest_slot(slots);
  endfunction

  function automatic logic [CLIENT_W-1:0] lowest_client(input logic [NUM_CLIENTS-1:0] clients);
    lowest_client = '0;
    for (int unsigned k = NUM_CLIENTS; k > 0; k--) begin
      if (clients[k-1]) lowest_client = CLIENT_W'(k - 1);
    end
  endfunction

  function automatic logic [SLOT_COUNT_W-1:0] count_slots(input logic [RECORD_SLOTS-1:0] slots);
    count_slots = '0;
    for (int unsigned s = 0; s < RECORD_SLOTS; s++) begin
      count_slots = count_slots + SLOT_COUNT_W'(slots[s]);
    end
  endfunction

  logic running_r;
  logic stopped;
  logic stopped_r;

  // client requests
  logic [NUM_CLIENTS-1:0] accept;
  logic [NUM_CLIENTS-1:0] busy_r;
  logic [NUM_CLIENTS-1:0] busy_nxt;
  logic [NUM_CLIENTS-1:0] waiting_r;
  logic [NUM_CLIENTS-1:0] waiting_nxt;
  logic [NUM_CLIENTS-1:0] issued_r;
  logic [NUM_CLIENTS-1:0] issued_nxt;
  logic [NUM_CLIENTS-1:0] failed_r;
  logic [NUM_CLIENTS-1:0] failed_nxt;
  logic [NUM_CLIENTS-1:0] failed_set;
  logic [NUM_CLIENTS-1:0] wake;
  record_op_e op_r[NUM_CLIENTS];
  logic [RECORD_W-1:0] record_r[NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] create_r;
  logic [RECORD_SLOT_W-1:0] slot_r[NUM_CLIENTS];
  logic [BEAT_W-1:0] cursor_r[NUM_CLIENTS];
  logic [BEAT_W-1:0] cursor_nxt[NUM_CLIENTS];
  logic [BEAT_W-1:0] last_r[NUM_CLIENTS];
  logic [GROUP_COUNT_W-1:0] fetch_group_r[NUM_CLIENTS];
  logic [GROUP_COUNT_W-1:0] fetch_group_nxt[NUM_CLIENTS];
  logic [BEAT_DATA_W-1:0] data_r[NUM_CLIENTS];
  logic [BEAT_WORDS-1:0] strobe_r[NUM_CLIENTS];
  logic [NUM_CLIENTS-1:0] opening;
  logic open_waiting;
  logic wake_all;

  // client selection
  logic [NUM_CLIENTS-1:0] eligible;
  logic [NUM_CLIENTS-1:0] eligible_ahead;
  logic [CLIENT_W-1:0] select_pick;
  logic select_valid_r;
  logic [CLIENT_W-1:0] select_client_r;
  logic [CLIENT_W-1:0] select_pointer_r;

  // slot state
  logic [RECORD_SLOTS-1:0] tag_valid_r;
  logic [RECORD_SLOTS-1:0] tag_valid_nxt;
  logic [RECORD_W-1:0] tag_r[RECORD_SLOTS];
  logic [HOLD_W-1:0] hold_r[RECORD_SLOTS];
  logic [HOLD_W-1:0] hold_nxt[RECORD_SLOTS];
  // Per beat, valid and dirty give four states: not cached, clean, dirty, and empty. An empty beat
  // (dirty without valid) reads as zero and has nothing in the ram until it is written or
  // written back, so a new record needs no ram cycles to clear.
  beat_row_t valid_r[RECORD_SLOTS];
  beat_row_t valid_nxt[RECORD_SLOTS];
  beat_row_t dirty_r[RECORD_SLOTS];
  beat_row_t dirty_nxt[RECORD_SLOTS];
  logic [TOP_RECORDS-1:0] present_r;
  logic [TOP_RECORDS-1:0] present_nxt;

  // slot summaries
  logic [RECORD_SLOTS-1:0] slot_dirty;
  logic [RECORD_SLOTS-1:0] slot_unheld;
  logic [RECORD_SLOTS-1:0] slot_filling;
  logic [RECORD_SLOTS-1:0] slot_flushing;
  logic [RECORD_SLOTS-1:0] untagged;
  logic [RECORD_SLOTS-1:0] clean;
  logic [RECORD_SLOTS-1:0] flushable;
  logic victim_valid;
  logic [RECORD_SLOT_W-1:0] victim;
  logic [RECORD_SLOT_W-1:0] victim_pointer_r;
  logic [RECORD_SLOT_W-1:0] flush_pointer_r;
  logic [SLOT_COUNT_W-1:0] spare_slots;
  logic flush_wanted;
  logic [IDLE_W-1:0] idle_r;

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
  logic [GROUP_W-1:0] scan_group;
  logic [GROUP_BEATS-1:0] scan_dirty;
  logic flush_done;
  logic access_valid;
  logic [RECORD_SLOT_W-1:0] access_slot;
  logic [BEAT_W-1:0] access_beat;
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
  logic [RECORD_SLOT_W-1:0] exec_slot;
  logic [BEAT_W-1:0] exec_beat;
  logic [BEAT_W-1:0] exec_last;
  logic [BEAT_DATA_W-1:0] exec_data;
  logic [BEAT_WORDS-1:0] exec_strobe;
  beat_row_t exec_row_valid;
  beat_row_t exec_row_dirty;
  logic exec_beat_valid;
  logic exec_beat_dirty;
  logic exec_busy;
  logic exec_top;
  logic exec_absent;
  logic [RECORD_SLOTS-1:0] exec_hits;
  logic exec_hit;
  logic [RECORD_SLOT_W-1:0] exec_hit_slot;
  logic [HOST_IDS-1:0] exec_covered;
  logic [HOST_IDS-1:0] exec_overlap;
  logic exec_demand_pending;
  logic exec_demand_ok;
  logic [BEAT_W-1:0] exec_group_end;
  logic [GROUP_COUNT_W-1:0] exec_cursor_group;
  logic [GROUP_COUNT_W-1:0] exec_last_group;
  logic [GROUP_COUNT_W-1:0] exec_target;
  logic [GROUP_W-1:0] exec_target_group;
  logic [BEAT_W-1:0] exec_target_first;
  logic [BEAT_W-1:0] exec_target_last;
  logic [GROUP_BEATS-1:0] exec_target_span;
  logic [GROUP_BEATS-1:0] exec_target_missing;
  logic exec_prefetch_wanted;
  logic exec_prefetch_skip;
  logic exec_prefetch_ok;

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

  // client requests
  assign o_request_ready = running_r ? ~busy_r : '0;
  assign accept = i_request_valid & o_request_ready;

  // client selection, round robin
  assign eligible = busy_r & ~waiting_r & ~issued_r;
  assign eligible_ahead = eligible & ~((CLIENT_TWO << select_pointer_r) - CLIENT_ONE);

  always_comb begin
    if (eligible_ahead != '0) begin
      select_pick = lowest_client(eligible_ahead);
    end else begin
      select_pick = lowest_client(eligible);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r   <= 1'b0;
      select_client_r  <= '0;
      select_pointer_r <= '0;
    end else begin
      select_valid_r  <= eligible != '0;
      select_client_r <= select_pick;
      if (eligible != '0) select_pointer_r <= select_pick;
    end
  end

  // slot summaries
  always_comb begin
    slot_filling = '0;
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      if (read_valid[i]) slot_filling[read_slot[i]] = 1'b1;
    end
    for (int unsigned s = 0; s < RECORD_SLOTS; s++) begin
      slot_dirty[s]  = dirty_r[s] != '0;
      slot_unheld[s] = hold_r[s] == '0;
    end
  end

  assign untagged = ~tag_valid_r;
  assign clean = tag_valid_r & slot_unheld & ~slot_dirty & ~slot_flushing & ~slot_filling;
  assign flushable = tag_valid_r & slot_unheld & slot_dirty & ~slot_flushing & ~slot_filling;
  assign victim_valid = (untagged | clean) != '0;
  assign victim = (untagged != '0) ? lowest_slot(untagged) : next_slot(clean, victim_pointer_r);

  // write back when clean slots run short, when an open waits, or when clients are idle
  always_comb begin
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      opening[k] = op_r[k] == RECORD_OPEN;
    end
  end

  assign open_waiting = (busy_r & waiting_r & opening) != '0;
  assign spare_slots  = count_slots(untagged | clean);
  assign flush_wanted = (spare_slots < SPARE_LIMIT) || open_waiting || (idle_r == IDLE_COUNT);
  assign flush_slot   = next_slot(flushable, flush_pointer_r);
  assign flush_start  = (flushable != '0) && flush_wanted && flush_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
    end else if (busy_r != '0) begin
      idle_r <= '0;
    end else if (idle_r != IDLE_COUNT) begin
      idle_r <= idle_r + 1'b1;
    end
  end

  // cache ram port, round robin between fills, write-back reads and clients
  assign exec_request = select_valid_r && eligible[select_client_r] && !(kill &&
      (reply_p3_r.client == select_client_r));
  assign port_request[PORT_FILL] = fill_valid;
  assign port_request[PORT_FLUSH] = access_valid;
  assign port_request[PORT_CLIENT] = exec_request;

  assign port_ahead = port_request & ~((port_last_r << 1) - PORT_ONE);

  always_comb begin
    if (port_ahead != '0) begin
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
  assign exec_client = select_client_r;
  assign exec_live = exec_request && port_grant[PORT_CLIENT];
  assign exec_op = op_r[exec_client];
  assign exec_record = record_r[exec_client];
  assign exec_slot = slot_r[exec_client];
  assign exec_beat = cursor_r[exec_client];
  assign exec_last = last_r[exec_client];
  assign exec_data = data_r[exec_client];
  assign exec_strobe = strobe_r[exec_client];
  assign exec_row_valid = valid_r[exec_slot];
  assign exec_row_dirty = dirty_r[exec_slot];
  assign exec_beat_valid = exec_row_valid[exec_beat];
  assign exec_beat_dirty = exec_row_dirty[exec_beat];
  assign exec_busy = slot_flushing[exec_slot];

  // open: cached copy, else a victim
  assign exec_top = exec_record < RECORD_W'(TOP_RECORDS);
  assign exec_absent = exec_top && !present_r[exec_record[TOP_RECORD_W-1:0]];

  always_comb begin
    for (int unsigned s = 0; s < RECORD_SLOTS; s++) begin
      exec_hits[s] = tag_valid_r[s] && (tag_r[s] == exec_record);
    end
  end

  assign exec_hit = exec_hits != '0;
  assign exec_hit_slot = lowest_slot(exec_hits);

  // reads already in flight for this beat or for the group ahead
  assign exec_cursor_group = GROUP_COUNT_W'(exec_beat[BEAT_W-1:POSITION_W]);
  assign exec_last_group = GROUP_COUNT_W'(exec_last[BEAT_W-1:POSITION_W]);
  assign exec_group_end = (exec_cursor_group == exec_last_group) ? exec_last :
      {exec_beat[BEAT_W-1:POSITION_W], POSITION_W'(GROUP_BEATS - 1)};
  assign exec_target = (fetch_group_r[exec_client] > exec_cursor_group) ?
      fetch_group_r[exec_client] : exec_cursor_group + 1'b1;
  assign exec_target_group = exec_target[GROUP_W-1:0];
  assign exec_target_first = {exec_target_group, POSITION_W'(0)};
  assign exec_target_last = (exec_target == exec_last_group) ? exec_last :
      {exec_target_group, POSITION_W'(GROUP_BEATS - 1)};
  assign exec_target_span = (exec_target == exec_last_group) ?
      (GROUP_TWO << exec_last[POSITION_W-1:0]) - GROUP_ONE : '1;
  assign exec_target_missing = exec_target_span
      & ~exec_row_valid[exec_target_first+:GROUP_BEATS]
      & ~exec_row_dirty[exec_target_first+:GROUP_BEATS];

  always_comb begin
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      exec_covered[i] = read_valid[i] && (read_slot[i] == exec_slot)
          && (read_first[i] <= exec_beat) && (exec_beat <= read_last[i]);
      exec_overlap[i] = read_valid[i] && (read_slot[i] == exec_slot)
          && (read_first[i] <= exec_target_last) && (exec_target_first <= read_last[i]);
    end
  end

  assign exec_demand_pending = exec_covered != '0;
  assign exec_demand_ok = !exec_demand_pending && !exec_busy && (free_reads != '0);
  assign exec_prefetch_wanted = exec_target <= exec_last_group;
  assign exec_prefetch_skip = (exec_target_missing == '0) || (exec_overlap != '0);
  assign exec_prefetch_ok = !exec_busy && (free_reads != '0);

  always_comb begin
    exec_reply = '0;
    exec_reply.client = exec_client;
    exec_reply.kind = REPLY_ACK;
    exec_reply.status = RECORD_OK;
    exec_reply.slot = exec_slot;
    exec_reply.beat = exec_beat;
    exec_ram_read = 1'b0;
    exec_ram_write = 1'b0;
    exec_wmask = ALL_WORDS;
    exec_alloc = 1'b0;
    exec_alloc_first = exec_beat;
    exec_alloc_last = exec_beat;
    exec_advance = 1'b0;
    exec_done = 1'b0;
    exec_wait = 1'b0;
    exec_fetch_group = fetch_group_r[exec_client];
    exec_hold_up = 1'b0;
    exec_hold_down = 1'b0;
    exec_hold_slot = exec_slot;
    exec_take_victim = 1'b0;
    exec_row_init = 1'b0;
    exec_row_zero = 1'b0;
    exec_beat_write = 1'b0;
    exec_close = 1'b0;

    if (exec_live) begin
      unique case (exec_op)
        RECORD_OPEN: begin
          if (stopped) begin
            exec_reply.kind = REPLY_FAIL;
            exec_reply.status = RECORD_STOPPED;
            exec_done = 1'b1;
          end else if (exec_hit) begin
            exec_hold_up = 1'b1;
            exec_hold_slot = exec_hit_slot;
            exec_row_init = create_r[exec_client];
            exec_row_zero = 1'b1;
            exec_reply.slot = exec_hit_slot;
            exec_done = 1'b1;
          end else if (victim_valid) begin
            exec_hold_up = 1'b1;
            exec_hold_slot = victim;
            exec_take_victim = 1'b1;
            exec_row_init = 1'b1;
            exec_row_zero = create_r[exec_client] || exec_absent;
            exec_reply.slot = victim;
            exec_done = 1'b1;
          end else begin
            exec_wait = 1'b1;
          end
        end

        RECORD_CLOSE: begin
          exec_hold_down = 1'b1;
          exec_close = 1'b1;
          exec_done = 1'b1;
        end

        RECORD_READ: begin
          if (failed_r[exec_client]) begin
            exec_reply.kind = REPLY_FAIL;
            exec_reply.status = RECORD_HOST_ERROR;
            exec_done = 1'b1;
          end else begin
            if (exec_beat_valid || exec_beat_dirty) begin
              exec_ram_read = exec_beat_valid;
              exec_reply.kind = exec_beat_valid ? REPLY_DATA : REPLY_ZERO;
              exec_advance = 1'b1;
              exec_done = exec_beat == exec_last;
            end else if (stopped) begin
              // the write-back holding the slot may never end, so a miss is not waited for
              exec_reply.kind = REPLY_FAIL;
              exec_reply.status = RECORD_STOPPED;
              exec_done = 1'b1;
            end else if (exec_demand_ok) begin
              exec_alloc = 1'b1;
              exec_alloc_last = exec_group_end;
            end

            // one group ahead per visit
            if (exec_prefetch_wanted && !exec_alloc && !stopped) begin
              if (exec_prefetch_skip) begin
                exec_fetch_group = exec_target + 1'b1;
              end else if (exec_prefetch_ok) begin
                exec_alloc = 1'b1;
                exec_alloc_first = exec_target_first;
                exec_alloc_last = exec_target_last;
                exec_fetch_group = exec_target + 1'b1;
              end
            end

            exec_wait = !exec_advance && !exec_alloc && !exec_done
                && (exec_fetch_group == fetch_group_r[exec_client]);
          end
        end

        RECORD_WRITE: begin
          if (failed_r[exec_client]) begin
            exec_reply.kind = REPLY_FAIL;
            exec_reply.status = RECORD_HOST_ERROR;
            exec_done = 1'b1;
          end else if (exec_beat_valid || exec_beat_dirty || (exec_strobe == ALL_WORDS)) begin
            exec_ram_write = 1'b1;
            exec_wmask = exec_beat_valid ? exec_strobe : ALL_WORDS;
            exec_beat_write = 1'b1;
            exec_done = 1'b1;
          end else if (stopped) begin
            exec_reply.kind = REPLY_FAIL;
            exec_reply.status = RECORD_STOPPED;
            exec_done = 1'b1;
          end else begin
            // a partial write to a beat not yet cached waits for the beat
            exec_alloc = exec_demand_ok;
            exec_wait  = 1'b1;
          end
        end
      endcase
    end

    exec_reply.valid = exec_live && (exec_done || exec_advance);
    exec_reply.last  = exec_done;
  end

  // fill from host memory, never over a cached or empty beat
  assign fill_live = fill_valid && port_grant[PORT_FILL];
  assign fill_write = fill_live && !fill_error && !valid_r[fill_slot][fill_beat]
      && !dirty_r[fill_slot][fill_beat];

  // write-back reads, and empty beats made real on their way out
  assign flush_live = access_valid && port_grant[PORT_FLUSH];
  assign access_zero = !valid_r[access_slot][access_beat];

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
    end else if (flush_live) begin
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

  // slot state
  always_comb begin
    tag_valid_nxt = tag_valid_r;
    present_nxt   = present_r;
    for (int unsigned s = 0; s < RECORD_SLOTS; s++) begin
      hold_nxt[s]  = hold_r[s];
      valid_nxt[s] = valid_r[s];
      dirty_nxt[s] = dirty_r[s];
    end

    if (exec_take_victim) tag_valid_nxt[victim] = 1'b1;
    if (exec_hold_up) hold_nxt[exec_hold_slot] = hold_r[exec_hold_slot] + 1'b1;
    if (exec_hold_down) hold_nxt[exec_hold_slot] = hold_r[exec_hold_slot] - 1'b1;

    // the write-back of an absent top record covers all its beats, so the record exists
    // in host memory before the slot can be reused
    if (flush_start && (tag_r[flush_slot] < RECORD_W'(TOP_RECORDS))) begin
      present_nxt[tag_r[flush_slot][TOP_RECORD_W-1:0]] = 1'b1;
    end

    // a clean beat with an uncorrectable word is dropped and read again
    if (drop) valid_nxt[reply_p3_r.slot][reply_p3_r.beat] = 1'b0;

    if (exec_row_init) begin
      valid_nxt[exec_hold_slot] = '0;
      dirty_nxt[exec_hold_slot] = exec_row_zero ? '1 : '0;
    end

    if (exec_beat_write) begin
      valid_nxt[exec_slot][exec_beat] = 1'b1;
      dirty_nxt[exec_slot][exec_beat] = 1'b1;
    end

    if (fill_write) valid_nxt[fill_slot][fill_beat] = 1'b1;

    if (flush_live) begin
      valid_nxt[access_slot][access_beat] = 1'b1;
      dirty_nxt[access_slot][access_beat] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      present_r <= '0;
      victim_pointer_r <= '0;
      flush_pointer_r <= '0;
      for (int unsigned s = 0; s < RECORD_SLOTS; s++) begin
        hold_r[s]  <= '0;
        valid_r[s] <= '0;
        dirty_r[s] <= '0;
      end
    end else begin
      tag_valid_r <= tag_valid_nxt;
      present_r   <= present_nxt;
      if (exec_take_victim) victim_pointer_r <= victim + 1'b1;
      if (flush_start) flush_pointer_r <= flush_slot + 1'b1;
      for (int unsigned s = 0; s < RECORD_SLOTS; s++) begin
        hold_r[s]  <= hold_nxt[s];
        valid_r[s] <= valid_nxt[s];
        dirty_r[s] <= dirty_nxt[s];
      end
    end
  end

  // tags are qualified by tag_valid_r
  always_ff @(posedge i_clk) begin
    if (exec_take_victim) tag_r[victim] <= exec_record;
  end

  // client state
  assign wake_all = read_freed || flush_done || exec_close || (stopped && !stopped_r);

  always_comb begin
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      failed_set[k] = fill_live && fill_error && fill_attached && (fill_client == CLIENT_W'(k));
      wake[k] = wake_all || failed_set[k] || (fill_live && (slot_r[k] == fill_slot));
    end
  end

  assign final_reply  = emit && o_response_last;
  assign detach_valid = final_reply;

  always_comb begin
    busy_nxt = busy_r;
    issued_nxt = issued_r;
    failed_nxt = failed_r | failed_set;
    waiting_nxt = waiting_r;
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      cursor_nxt[k] = cursor_r[k];
      fetch_group_nxt[k] = fetch_group_r[k];
    end

    if (exec_live) begin
      if (exec_advance) cursor_nxt[exec_client] = exec_beat + 1'b1;
      if (exec_done) issued_nxt[exec_client] = 1'b1;
      if (exec_wait) waiting_nxt[exec_client] = 1'b1;
      fetch_group_nxt[exec_client] = exec_fetch_group;
    end

    // a wake in the same cycle wins, because the condition waited on may just have changed
    waiting_nxt = waiting_nxt & ~wake;

    if (final_reply) busy_nxt[reply_p3_r.client] = 1'b0;

    if (drop) begin
      cursor_nxt[reply_p3_r.client]  = reply_p3_r.beat;
      issued_nxt[reply_p3_r.client]  = 1'b0;
      waiting_nxt[reply_p3_r.client] = 1'b0;
    end

    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      if (accept[k]) begin
        busy_nxt[k] = 1'b1;
        issued_nxt[k] = 1'b0;
        failed_nxt[k] = 1'b0;
        waiting_nxt[k] = 1'b0;
        cursor_nxt[k] = i_request_beat[k];
        fetch_group_nxt[k] = GROUP_COUNT_W'(i_request_beat[k][BEAT_W-1:POSITION_W]) + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      stopped_r <= 1'b0;
      busy_r <= '0;
      issued_r <= '0;
      failed_r <= '0;
      waiting_r <= '0;
    end else begin
      running_r <= 1'b1;
      stopped_r <= stopped;
      busy_r <= busy_nxt;
      issued_r <= issued_nxt;
      failed_r <= failed_nxt;
      waiting_r <= waiting_nxt;
    end
  end

  // request fields are qualified by busy_r
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      cursor_r[k] <= cursor_nxt[k];
      fetch_group_r[k] <= fetch_group_nxt[k];
      if (accept[k]) begin
        op_r[k] <= i_request_op[k];
        record_r[k] <= i_request_record[k];
        create_r[k] <= i_request_new[k];
        slot_r[k] <= i_request_slot[k];
        last_r[k] <= i_request_last[k];
        data_r[k] <= i_request_data[k];
        strobe_r[k] <= i_request_strobe[k];
      end
    end
  end

  // read engine
  kl_record_reader #(
      .RECORD_W(RECORD_W)
  ) u_reader (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_record_base  (i_record_base[HOST_ADDR_W-1:RECORD_OFFSET_W]),
      .i_alloc_valid  (exec_alloc),
      .i_alloc_slot   (exec_slot),
      .i_alloc_record (tag_r[exec_slot]),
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
  assign scan_dirty = dirty_r[scan_slot][{scan_group, POSITION_W'(0)}+:GROUP_BEATS];

  kl_record_writer #(
      .RECORD_W(RECORD_W)
  ) u_writer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_record_base  (i_record_base[HOST_ADDR_W-1:RECORD_OFFSET_W]),
      .i_start_valid  (flush_start),
      .i_start_slot   (flush_slot),
      .i_start_record (tag_r[flush_slot]),
      .o_start_ready  (flush_ready),
      .o_scan_slot    (scan_slot),
      .o_scan_group   (scan_group),
      .i_scan_dirty   (scan_dirty),
      .o_busy         (slot_flushing),
      .o_done         (flush_done),
      .o_access_valid (access_valid),
      .o_access_slot  (access_slot),
      .o_access_beat  (access_beat),
      .i_access_grant (flush_live),
      .i_beat_valid   (flush_p2_r.valid),
      .i_beat_data    (flush_p2_r.zero ? '0 : ram_rdata),
      .i_beat_good    (flush_p2_r.zero ? ALL_WORDS : ~ram_uncorrectable),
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

  assign flush_bad = flush_p2_r.valid && !flush_p2_r.zero && (ram_uncorrectable != '0);

  // response pipeline; read data is decoded two cycles after the execute cycle
  assign p3_bad = reply_p3_r.valid && (reply_p3_r.kind == REPLY_DATA) && uncorrectable_p3_r;
  assign drop = p3_bad && !dirty_r[reply_p3_r.slot][reply_p3_r.beat]
      && !slot_flushing[reply_p3_r.slot];
  assign ecc_fail = p3_bad && !drop;
  assign kill = p3_bad;
  assign emit = reply_p3_r.valid && !drop;
  assign ram_read_p2 = (reply_p2_r.valid && (reply_p2_r.kind == REPLY_DATA))
      || (flush_p2_r.valid && !flush_p2_r.zero);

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
      flush_p1_r.zero <= access_zero;
      flush_p1_r.slot <= access_slot;
      flush_p1_r.beat <= access_beat;
      flush_p2_r <= flush_p1_r;
      if (ecc_fail || flush_bad) fatal_record_r <= 1'b1;
      ecc_r.corrected <= ram_read_p2 && (ram_corrected != '0);
      ecc_r.uncorrectable <= ram_read_p2 && (ram_uncorrectable != '0);
      ecc_r.memory <= MEM_RECORD_CACHE;
      ecc_r.line <= 24'(flush_p2_r.valid ? {flush_p2_r.slot, flush_p2_r.beat} :
                        {reply_p2_r.slot, reply_p2_r.beat});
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
  assign o_fatal_host_memory = writer_fatal;
  assign o_fatal_record = fatal_record_r;
  assign o_ecc = ecc_r;

  // assertions
`ifndef SYNTHESIS
  a_clients :
  assert property (@(posedge i_clk) NUM_CLIENTS <= MAX_RECORD_CLIENTS);

  a_record_width :
  assert property (@(posedge i_clk) RECORD_W > TOP_RECORD_W);

  a_base_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_record_base[RECORD_OFFSET_W-1:0] == '0);

  a_response_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_response_valid));

  a_ram_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {exec_ram_read || exec_ram_write, fill_write, flush_live}
  ));

  for (genvar k = 0; k < NUM_CLIENTS; k++) begin : g_client_checks
    a_read_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept[k] && (i_request_op[k] == RECORD_READ) |-> i_request_beat[k] <= i_request_last[k]);

    a_request_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request_valid[k] |-> !$isunknown(
        i_request_op[k]
    ));
  end

  a_close_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_hold_down |-> hold_r[exec_hold_slot] != '0);

  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_hold_up |-> hold_r[exec_hold_slot] != '1);

  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(exec_hits));

  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_take_victim |-> !slot_flushing[victim] && !slot_filling[victim] && !slot_dirty[victim]
        && (hold_r[victim] == '0));

  a_flush_beat_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_live |-> valid_r[access_slot][access_beat] || dirty_r[access_slot][access_beat]);

  a_client_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_live && ((exec_op == RECORD_READ) || (exec_op == RECORD_WRITE)) |->
        hold_r[exec_slot] != '0);

  a_fill_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_alloc |-> !slot_flushing[exec_slot]);

  a_fatal_record_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fatal_record_r |=> fatal_record_r);

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r != '1);
`endif

endmodule
