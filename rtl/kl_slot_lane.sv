module kl_slot_lane
  import kl_pkg::*;
  import kl_slot_pkg::*;
#(
    parameter int unsigned MEMBERS = 4,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WORDS = 4,
    parameter int unsigned WORD_W = 128,
    parameter int unsigned MASK_W = 4,
    parameter int unsigned LINE_ADDR_W = SLOT_ADDR_W,
    parameter int unsigned GROUP_W = 3,
    parameter logic [7:0] MEMORY_NUMBER = MEM_SLOT_QUEUE_0,
    parameter logic [MEMBERS-1:0][SLOT_W-1:0] MEMBER_SLOT = '0,
    parameter logic [MEMBERS-1:0][MASK_W-1:0][WORDS-1:0] ERROR_MAP = '0,
    localparam int unsigned DATA_W = WORDS * WORD_W,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned MEMBER_W = (MEMBERS > 1) ? $clog2(MEMBERS) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOT_W-1:0] i_slot,
    input logic i_init_active,

    // requests of every port, cut to the lane's widths
    input logic [SLOT_PORTS-1:0] i_request_write,
    input logic [SLOT_PORTS-1:0][LINE_ADDR_W-1:0] i_request_addr,
    input logic [SLOT_PORTS-1:0][SLOT_TAG_W-1:0] i_request_tag,
    input logic [SLOT_PORTS-1:0][MASK_W-1:0] i_request_wmask,
    input logic [SLOT_PORTS-1:0][MASK_W-1:0] i_request_poison,
    input logic [SLOT_PORTS-1:0][DATA_W-1:0] i_request_wdata,

    // accepted requests, at most one per member and one write per lane
    input  logic [MEMBERS-1:0]                  i_push,
    input  logic [MEMBERS-1:0][SLOT_PORT_W-1:0] i_push_port,
    input  logic [GROUP_W-1:0]                  i_push_group,
    output logic [MEMBERS-1:0]                  o_full,
    output logic [MEMBERS-1:0]                  o_empty,
    output logic                                o_payload_busy,

    // read at the head of the member whose slot comes next
    output logic                   o_read_request,
    output logic [SLOT_PORT_W-1:0] o_read_port,
    input  logic                   i_read_grant,

    // writes leaving the queues, issued or dropped
    output logic [MEMBERS-1:0] o_write_pop,
    output logic [GROUP_W-1:0] o_write_pop_group,

    // memory slot ports
    output logic [    MEMBERS-1:0]             o_slot_valid,
    output logic                               o_slot_write,
    output logic [LINE_ADDR_W-1:0]             o_slot_addr,
    output logic [     DATA_W-1:0]             o_slot_wdata,
    output logic [     MASK_W-1:0]             o_slot_wmask,
    output logic [     MASK_W-1:0]             o_slot_poison,
    input  logic [    MEMBERS-1:0]             i_slot_rvalid,
    input  logic [    MEMBERS-1:0][DATA_W-1:0] i_slot_rdata,
    input  logic [    MEMBERS-1:0][MASK_W-1:0] i_slot_rerror,
    input  logic [    MEMBERS-1:0][MASK_W-1:0] i_slot_rcorrected,

    // read responses
    output logic                   o_response_valid,
    output logic [SLOT_PORT_W-1:0] o_response_port,
    output logic [ SLOT_TAG_W-1:0] o_response_tag,
    output logic [     DATA_W-1:0] o_response_rdata,
    output logic [     MASK_W-1:0] o_response_rerror,
    output logic [     MASK_W-1:0] o_response_rcorrected,

    output ecc_event_t o_ecc
);

  localparam int unsigned RAM_DEPTH = MEMBERS * DEPTH;
  localparam int unsigned RAM_ADDR_W = MEMBER_W + INDEX_W;
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("DEPTH must be a power of two of at least 2");
  end

  for (genvar j = 0; j < MEMBERS; j++) begin : g_slot_check
    for (genvar k = 0; k < j; k++) begin : g_pair
      if (MEMBER_SLOT[j] == MEMBER_SLOT[k]) begin : g_clash
        $error("members of one lane need distinct write slots");
      end
    end
  end

  typedef struct packed {
    logic write;
    logic [SLOT_PORT_W-1:0] port;
    logic [SLOT_TAG_W-1:0] tag;
    logic [LINE_ADDR_W-1:0] addr;
    logic [MASK_W-1:0] wmask;
    logic [MASK_W-1:0] poison;
    logic [GROUP_W-1:0] group;
  } entry_t;

  // Queue state. The entries are packed so that synthesis keeps them as registers. Unpacked, the
  // wide lane's entries become one memory of 5,600 bits, which the flow's memory check refuses.
  entry_t [MEMBERS-1:0][DEPTH-1:0] entry_r;
  entry_t head_entry[MEMBERS];
  logic [INDEX_W-1:0] head_r[MEMBERS];
  logic [INDEX_W-1:0] head_nxt[MEMBERS];
  logic [INDEX_W-1:0] tail_r[MEMBERS];
  logic [INDEX_W-1:0] tail_nxt[MEMBERS];
  logic [COUNT_W-1:0] count_r[MEMBERS];
  logic [COUNT_W-1:0] count_nxt[MEMBERS];
  logic [MEMBERS-1:0] armed_r;
  logic [MEMBERS-1:0] armed_nxt;
  logic [MEMBERS-1:0] guard_valid_r;
  logic [MEMBERS-1:0] guard_valid_nxt;
  logic [LINE_ADDR_W-1:0] guard_line_r[MEMBERS];
  logic [LINE_ADDR_W-1:0] guard_line_nxt[MEMBERS];

  // slot calendar
  logic [MEMBERS-1:0] prefetch_next;
  logic [MEMBERS-1:0] decide_next;
  logic [MEMBERS-1:0] prefetch_hit;
  logic [MEMBERS-1:0] decide_hit;
  logic [MEMBERS-1:0] prefetch_hit_r;
  logic [MEMBERS-1:0] decide_hit_r;

  // payload ram
  logic [MEMBERS-1:0] push_write;
  logic [MEMBERS-1:0] payload_read_member;
  logic payload_read;
  logic payload_write;
  logic [MEMBER_W-1:0] read_member;
  logic [MEMBER_W-1:0] write_member;
  logic [SLOT_PORT_W-1:0] write_port;
  logic ram_en;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [RAM_ADDR_W-1:0] read_addr;
  logic [RAM_ADDR_W-1:0] write_addr;
  logic [DATA_W-1:0] ram_rdata;
  logic [WORDS-1:0] ram_corrected;
  logic [WORDS-1:0] ram_uncorrectable;
  logic payload_read_r;
  logic decode_valid_r;
  logic ram_read;
  logic ram_write;
  logic bypass;
  logic bypass_read_r;
  logic bypass_decode_r;
  logic [WORDS-1:0] payload_uncorrectable;

  // staged payload write
  logic stage_valid_r;
  logic stage_valid_nxt;
  logic [RAM_ADDR_W-1:0] stage_addr_r;
  logic [DATA_W-1:0] stage_data_r;
  logic [RAM_ADDR_W-1:0] payload_addr_r;
  logic [RAM_ADDR_W-1:0] decode_addr_r;

  // issue
  logic [MEMBERS-1:0] candidate;
  logic [MEMBERS-1:0] read_candidate;
  logic [MEMBERS-1:0] scrub_write;
  logic decide_scrub_write;
  logic [MEMBERS-1:0] guard_match;
  logic [MEMBERS-1:0] issue;
  logic [MEMBERS-1:0] drop;
  logic [MEMBERS-1:0] pop;
  entry_t decide_entry;
  logic [MASK_W-1:0] error_poison;

  // slot output register
  logic [MEMBERS-1:0] slot_valid_r;
  logic slot_write_r;
  logic [LINE_ADDR_W-1:0] slot_addr_r;
  logic [DATA_W-1:0] slot_wdata_r;
  logic [MASK_W-1:0] slot_wmask_r;
  logic [MASK_W-1:0] slot_poison_r;
  logic [SLOT_PORT_W-1:0] slot_port_r;
  logic [SLOT_TAG_W-1:0] slot_tag_r;

  // read return pipeline
  logic read_sampled_valid_r;
  logic [MEMBERS-1:0] read_sampled_member_r;
  logic [SLOT_PORT_W-1:0] read_sampled_port_r;
  logic [SLOT_TAG_W-1:0] read_sampled_tag_r;
  logic read_return_valid_r;
  logic [MEMBERS-1:0] read_return_member_r;
  logic [SLOT_PORT_W-1:0] read_return_port_r;
  logic [SLOT_TAG_W-1:0] read_return_tag_r;
  logic [DATA_W-1:0] return_rdata;
  logic [MASK_W-1:0] return_rerror;
  logic [MASK_W-1:0] return_rcorrected;
  logic response_valid_r;
  logic [SLOT_PORT_W-1:0] response_port_r;
  logic [SLOT_TAG_W-1:0] response_tag_r;
  logic [DATA_W-1:0] response_rdata_r;
  logic [MASK_W-1:0] response_rerror_r;
  logic [MASK_W-1:0] response_rcorrected_r;

  // A write's payload is read three cycles before its slot, two for the ram and one for the output
  // register. Only a request already at the head of its queue then goes out in that slot. The slot
  // counter advances every cycle, so the hits are registered in the cycle before, which keeps the
  // slot input off the payload and issue paths.
  for (genvar j = 0; j < MEMBERS; j++) begin : g_calendar
    localparam logic [SLOT_W-1:0] PREFETCH_SLOT = MEMBER_SLOT[j] - SLOT_W'(32'd3);
    localparam logic [SLOT_W-1:0] DECIDE_SLOT = MEMBER_SLOT[j] - SLOT_W'(32'd1);

    assign prefetch_next[j] = (i_slot == PREFETCH_SLOT - SLOT_W'(32'd1));
    assign decide_next[j] = (i_slot == DECIDE_SLOT - SLOT_W'(32'd1));
    assign head_entry[j] = entry_r[j][head_r[j]];
    assign o_full[j] = (count_r[j] == COUNT_FULL);
    assign o_empty[j] = (count_r[j] == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefetch_hit_r <= '0;
      decide_hit_r   <= '0;
    end else begin
      prefetch_hit_r <= prefetch_next;
      decide_hit_r   <= decide_next;
    end
  end

  assign prefetch_hit = prefetch_hit_r;
  assign decide_hit   = decide_hit_r;

  // A scrubber write-back never enters the payload ram. Its data is taken from the scrubber's
  // buffer, held until the write leaves the queue, so it never makes the lane refuse another port.
  // An accepted write waits in the stage register and goes to the payload ram in the next cycle
  // without a payload read, so the port arbitration and the SECDED encoder sit in separate cycles.
  // A write accepted in the cycle before its own payload read is written from the stage in place of
  // that read, and its data is taken from the stage two cycles later. The lane refuses writes in
  // the cycle between to keep the stage.
  always_comb begin
    for (int unsigned j = 0; j < MEMBERS; j++) begin
      push_write[j] = i_push[j] && i_request_write[i_push_port[j]] &&
          (i_push_port[j] != SLOT_PORT_SCRUB);
      payload_read_member[j] = prefetch_hit[j] && !o_empty[j] && head_entry[j].write &&
          (head_entry[j].port != SLOT_PORT_SCRUB);
    end
    payload_read  = |payload_read_member;
    payload_write = |push_write;
    read_member   = '0;
    write_member  = '0;
    for (int unsigned j = 0; j < MEMBERS; j++) begin
      if (payload_read_member[j]) read_member = MEMBER_W'(j);
      if (push_write[j]) write_member = MEMBER_W'(j);
    end
    write_port = i_push_port[write_member];
    read_addr = {read_member, head_r[read_member]};
    write_addr = {write_member, tail_r[write_member]};
    bypass = payload_read && stage_valid_r && (stage_addr_r == read_addr);
    ram_read = payload_read && !bypass;
    ram_write = stage_valid_r && !ram_read;
    ram_addr = ram_read ? read_addr : stage_addr_r;
    ram_en = i_rst_n && (ram_read || ram_write);
    stage_valid_nxt = payload_write || (stage_valid_r && ram_read);
  end

  assign o_payload_busy = payload_read || bypass_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r   <= 1'b0;
      bypass_read_r   <= 1'b0;
      bypass_decode_r <= 1'b0;
    end else begin
      stage_valid_r   <= stage_valid_nxt;
      bypass_read_r   <= bypass;
      bypass_decode_r <= bypass_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (payload_write) begin
      stage_addr_r <= write_addr;
      stage_data_r <= i_request_wdata[write_port];
    end
  end

  kl_ram #(
      .DEPTH (RAM_DEPTH),
      .WORDS (WORDS),
      .WORD_W(WORD_W)
  ) u_payload_ram (
      .i_clk          (i_clk),
      .i_en           (ram_en),
      .i_we           (ram_write),
      .i_addr         (ram_addr),
      .i_wdata        (stage_data_r),
      .i_wmask        ('1),
      .i_poison       ('0),
      .o_rdata        (ram_rdata),
      .o_corrected    (ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  assign payload_uncorrectable = bypass_decode_r ? '0 : ram_uncorrectable;

  // candidates, kept apart from the issue so that the read request does not depend on its grant
  always_comb begin
    for (int unsigned j = 0; j < MEMBERS; j++) begin
      candidate[j] = decide_hit[j] && armed_r[j] && !i_init_active;
      read_candidate[j] = candidate[j] && !head_entry[j].write;
    end
  end

  // issue in the cycle before the slot
  always_comb begin
    decide_entry = '0;
    error_poison = '0;
    for (int unsigned j = 0; j < MEMBERS; j++) begin
      scrub_write[j] = head_entry[j].write && (head_entry[j].port == SLOT_PORT_SCRUB);
      guard_match[j] = guard_valid_r[j] && (guard_line_r[j] == head_entry[j].addr);
      if (head_entry[j].write) begin
        issue[j] = candidate[j] && (!scrub_write[j] || guard_match[j]);
      end else begin
        issue[j] = candidate[j] && i_read_grant;
      end
      drop[j] = candidate[j] && scrub_write[j] && !guard_match[j];
      pop[j] = issue[j] || drop[j];
      o_write_pop[j] = pop[j] && head_entry[j].write && !scrub_write[j];
      if (decide_hit[j]) begin
        decide_entry = head_entry[j];
        for (int unsigned w = 0; w < MASK_W; w++) begin
          error_poison[w] = !scrub_write[j] && |(payload_uncorrectable & ERROR_MAP[j][w]);
        end
      end
    end
  end

  assign decide_scrub_write = decide_entry.write && (decide_entry.port == SLOT_PORT_SCRUB);
  assign o_read_request = |read_candidate;
  assign o_read_port = decide_entry.port;
  assign o_write_pop_group = decide_entry.group;

  // A scrubber write-back goes out only while the scrubber's last read of the memory was of the
  // same line and no write to that line has gone out since. Otherwise it is dropped, because the
  // line may hold newer content than the corrected copy.
  always_comb begin
    for (int unsigned j = 0; j < MEMBERS; j++) begin
      head_nxt[j]  = head_r[j] + INDEX_W'(pop[j]);
      tail_nxt[j]  = tail_r[j] + INDEX_W'(i_push[j]);
      count_nxt[j] = count_r[j] + COUNT_W'(i_push[j]) - COUNT_W'(pop[j]);

      armed_nxt[j] = armed_r[j];
      if (prefetch_hit[j]) armed_nxt[j] = !o_empty[j];
      else if (decide_hit[j]) armed_nxt[j] = 1'b0;

      guard_valid_nxt[j] = guard_valid_r[j];
      guard_line_nxt[j]  = guard_line_r[j];
      if (issue[j] && !head_entry[j].write && (head_entry[j].port == SLOT_PORT_SCRUB)) begin
        guard_valid_nxt[j] = 1'b1;
        guard_line_nxt[j]  = head_entry[j].addr;
      end else if (issue[j] && head_entry[j].write && guard_match[j]) begin
        guard_valid_nxt[j] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned j = 0; j < MEMBERS; j++) begin
        head_r[j]  <= '0;
        tail_r[j]  <= '0;
        count_r[j] <= '0;
      end
      armed_r <= '0;
      guard_valid_r <= '0;
    end else begin
      for (int unsigned j = 0; j < MEMBERS; j++) begin
        head_r[j]  <= head_nxt[j];
        tail_r[j]  <= tail_nxt[j];
        count_r[j] <= count_nxt[j];
      end
      armed_r <= armed_nxt;
      guard_valid_r <= guard_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < MEMBERS; j++) begin
      guard_line_r[j] <= guard_line_nxt[j];
      if (i_push[j]) begin
        entry_r[j][tail_r[j]] <= '{
            write: i_request_write[i_push_port[j]],
            port: i_push_port[j],
            tag: i_request_tag[i_push_port[j]],
            addr: i_request_addr[i_push_port[j]],
            wmask: i_request_wmask[i_push_port[j]],
            poison: i_request_poison[i_push_port[j]],
            group: i_push_group
        };
      end
    end
  end

  // slot output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (|issue) begin
      slot_write_r  <= decide_entry.write;
      slot_addr_r   <= decide_entry.addr;
      slot_wmask_r  <= decide_entry.wmask;
      slot_poison_r <= decide_entry.poison | error_poison;
      slot_port_r   <= decide_entry.port;
      slot_tag_r    <= decide_entry.tag;
    end
    if (|issue && decide_entry.write) begin
      if (decide_scrub_write) slot_wdata_r <= i_request_wdata[SLOT_PORT_SCRUB];
      else if (bypass_decode_r) slot_wdata_r <= stage_data_r;
      else slot_wdata_r <= ram_rdata;
    end
  end

  // the lane registers hold random values until the first reset edge
  assign o_slot_valid  = slot_valid_r & {MEMBERS{i_rst_n}};
  assign o_slot_write  = slot_write_r;
  assign o_slot_addr   = slot_addr_r;
  assign o_slot_wdata  = slot_wdata_r;
  assign o_slot_wmask  = slot_wmask_r;
  assign o_slot_poison = slot_poison_r;

  // read data comes back two edges after the slot edge
  always_comb begin
    return_rdata = '0;
    return_rerror = '0;
    return_rcorrected = '0;
    for (int unsigned j = 0; j < MEMBERS; j++) begin
      if (read_return_member_r[j]) begin
        return_rdata = return_rdata | i_slot_rdata[j];
        return_rerror = return_rerror | i_slot_rerror[j];
        return_rcorrected = return_rcorrected | i_slot_rcorrected[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_sampled_valid_r <= 1'b0;
      read_return_valid_r <= 1'b0;
      response_valid_r <= 1'b0;
    end else begin
      read_sampled_valid_r <= |slot_valid_r && !slot_write_r;
      read_return_valid_r <= read_sampled_valid_r;
      response_valid_r <= read_return_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_sampled_member_r <= slot_valid_r;
    read_sampled_port_r <= slot_port_r;
    read_sampled_tag_r <= slot_tag_r;
    read_return_member_r <= read_sampled_member_r;
    read_return_port_r <= read_sampled_port_r;
    read_return_tag_r <= read_sampled_tag_r;
    if (read_return_valid_r) begin
      response_port_r   <= read_return_port_r;
      response_tag_r    <= read_return_tag_r;
      response_rdata_r  <= return_rdata;
      response_rerror_r <= return_rerror;
      response_rcorrected_r <= return_rcorrected;
    end
  end

  assign o_response_valid  = response_valid_r;
  assign o_response_port   = response_port_r;
  assign o_response_tag    = response_tag_r;
  assign o_response_rdata  = response_rdata_r;
  assign o_response_rerror = response_rerror_r;
  assign o_response_rcorrected = response_rcorrected_r;

  // payload ecc events, in the cycle the payload is decoded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      payload_read_r <= 1'b0;
      decode_valid_r <= 1'b0;
    end else begin
      payload_read_r <= ram_read;
      decode_valid_r <= payload_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    payload_addr_r <= read_addr;
    decode_addr_r  <= payload_addr_r;
  end

  assign o_ecc = '{
          lookup: 1'b0,
          corrected: decode_valid_r && |ram_corrected,
          uncorrectable: decode_valid_r && |ram_uncorrectable,
          memory: MEMORY_NUMBER,
          line: 24'(decode_addr_r)
      };

  // assertions
`ifndef SYNTHESIS
  for (genvar j = 0; j < MEMBERS; j++) begin : g_member_assertions
    a_queue_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[j] |-> !o_full[j]);

    a_queue_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[j] |-> !o_empty[j]);

    a_slot_cycle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_valid[j] |-> (i_slot == MEMBER_SLOT[j]));

    a_write_payload_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue[j] && head_entry[j].write && !scrub_write[j] |-> (decode_valid_r || bypass_decode_r) && (decode_addr_r == {
        MEMBER_W'(j), head_r[j]}));

    a_scrub_data_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_push[j] && (i_push_port[j] == SLOT_PORT_SCRUB) && i_request_write[SLOT_PORT_SCRUB]) ||
        (!o_empty[j] && scrub_write[j] && !pop[j]) |=> $stable(
        i_request_wdata[SLOT_PORT_SCRUB]
    ));

    a_read_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_valid[j] && !o_slot_write |-> ##2 i_slot_rvalid[j]);

    a_return_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_slot_rvalid[j] |-> read_return_valid_r && read_return_member_r[j]);
  end

  a_one_payload_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(push_write));

  a_payload_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(payload_read && payload_write));

  a_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    payload_write |-> !stage_valid_r || ram_write);

  a_stage_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_read_r |-> !payload_write);

  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_valid_r));

  a_no_access_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_slot_valid |-> !i_init_active);

  a_response_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |o_slot_valid && !o_slot_write |-> ##3 o_response_valid &&
      (o_response_tag == $past(
      slot_tag_r, 3
  )) && (o_response_port == $past(
      slot_port_r, 3
  )));
`endif

endmodule
