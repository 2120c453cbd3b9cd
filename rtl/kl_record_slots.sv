module kl_record_slots
  import kl_record_pkg::*;
#(
    parameter int unsigned RECORD_W      = 20,
    parameter int unsigned IDLE_CYCLES   = 16,
    parameter int unsigned CLEAN_RESERVE = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // tags
    output logic [RECORD_SLOTS-1:0]               o_tag_valid,
    output logic [RECORD_SLOTS-1:0][RECORD_W-1:0] o_tag,
    input  logic                                  i_take_victim,
    input  logic [    RECORD_W-1:0]               i_take_record,

    // holders
    input  logic                     i_hold_up,
    input  logic                     i_hold_down,
    input  logic [RECORD_SLOT_W-1:0] i_hold_slot,
    output logic [ RECORD_SLOTS-1:0] o_held,

    // beat state changes
    input logic                     i_row_init,
    input logic                     i_row_zero,
    input logic                     i_beat_write,
    input logic                     i_fill_write,
    input logic                     i_access_grant,
    input logic                     i_drop,
    input logic [RECORD_SLOT_W-1:0] i_drop_slot,
    input logic [       BEAT_W-1:0] i_drop_beat,

    // beat state seen by the execute stage
    input  logic                             i_exec_want,
    input  logic                             i_exec_read,
    input  logic         [RECORD_SLOT_W-1:0] i_exec_slot,
    input  logic         [       BEAT_W-1:0] i_exec_beat,
    input  logic         [     RECORD_W-1:0] i_exec_record,
    output logic                             o_exec_ready,
    output logic                             o_exec_valid,
    output logic                             o_exec_dirty,
    output logic                             o_exec_absent,
    input  logic                             i_target_want,
    input  logic         [      GROUP_W-1:0] i_target_group,
    output logic                             o_target_ready,
    output group_state_t                     o_target_state,

    // beat state seen by fills and write-back reads
    input  logic                     i_fill_want,
    input  logic [RECORD_SLOT_W-1:0] i_fill_slot,
    input  logic [       BEAT_W-1:0] i_fill_beat,
    output logic                     o_fill_ready,
    output logic                     o_fill_owned,
    input  logic                     i_access_want,
    input  logic [RECORD_SLOT_W-1:0] i_access_slot,
    input  logic [       BEAT_W-1:0] i_access_beat,
    output logic                     o_access_ready,
    output logic                     o_access_valid,
    output logic                     o_access_dirty,
    output logic                     o_drop_dirty,

    // groups holding a dirty beat, for the write-back scan
    input  logic [RECORD_SLOT_W-1:0] i_scan_slot,
    output logic [RECORD_GROUPS-1:0] o_scan_groups,

    // victim and write-back choice
    input  logic [ RECORD_SLOTS-1:0] i_filling,
    input  logic [ RECORD_SLOTS-1:0] i_flushing,
    input  logic                     i_open_waiting,
    input  logic                     i_clients_idle,
    output logic                     o_victim_valid,
    output logic [RECORD_SLOT_W-1:0] o_victim,
    input  logic                     i_flush_ready,
    output logic                     o_flush_start,
    output logic [RECORD_SLOT_W-1:0] o_flush_slot,

    // state ram errors
    output logic                    o_ecc_corrected,
    output logic                    o_ecc_uncorrectable,
    output logic [STATE_LINE_W-1:0] o_ecc_line,
    output logic                    o_fatal
);

  localparam int unsigned IDLE_W = $clog2(IDLE_CYCLES + 1);
  localparam int unsigned SLOT_COUNT_W = RECORD_SLOT_W + 1;
  localparam int unsigned PIN_W = 2;
  localparam int unsigned STATE_W = 2 * GROUP_BEATS;
  localparam logic [RECORD_SLOTS-1:0] SLOT_ONE = 1;
  localparam logic [GROUP_BEATS-1:0] BEAT_ONE = 1;
  localparam logic [IDLE_W-1:0] IDLE_COUNT = IDLE_W'(IDLE_CYCLES);
  localparam logic [SLOT_COUNT_W-1:0] SPARE_LIMIT = SLOT_COUNT_W'(CLEAN_RESERVE);
  // an exec read's drop comes three cycles later
  localparam logic [PIN_W-1:0] PIN_CYCLES = 2'd3;

  typedef logic [STATE_LINE_W-1:0] line_t;
  typedef logic [LINE_ENTRIES-1:0] entry_set_t;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_READ,
    LOAD_WAIT,
    LOAD_TAKE
  } load_state_e;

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

  function automatic logic [SLOT_COUNT_W-1:0] count_slots(input logic [RECORD_SLOTS-1:0] slots);
    count_slots = '0;
    for (int unsigned s = 0; s < RECORD_SLOTS; s++) begin
      count_slots = count_slots + SLOT_COUNT_W'(slots[s]);
    end
  endfunction

  function automatic logic [LINE_ENTRY_W-1:0] lowest_entry(input entry_set_t entries);
    lowest_entry = '0;
    for (int unsigned e = LINE_ENTRIES; e > 0; e--) begin
      if (entries[e-1]) lowest_entry = LINE_ENTRY_W'(e - 1);
    end
  endfunction

  function automatic logic [LINE_ENTRY_W-1:0] next_entry(input entry_set_t entries,
                                                         input logic [LINE_ENTRY_W-1:0] pointer);
    entry_set_t ahead;
    ahead = entries & ~((entry_set_t'(1) << pointer) - entry_set_t'(1));
    return (ahead != '0) ? lowest_entry(ahead) : lowest_entry(entries);
  endfunction

  logic [RECORD_SLOTS-1:0] tag_valid_r;
  logic [RECORD_SLOTS-1:0][RECORD_W-1:0] tag_r;
  logic [RECORD_SLOTS-1:0][HOLD_W-1:0] hold_r;
  logic [TOP_RECORDS-1:0] present_r;

  // Beat states of the lines in use. Valid and dirty give four states per beat: not cached,
  // clean, dirty, and empty (dirty without valid), which reads as zero and has nothing in the
  // cache ram until it is written or written back.
  entry_set_t entry_valid_r;
  line_t entry_line_r[LINE_ENTRIES];
  group_state_t entry_state_r[LINE_ENTRIES];
  group_state_t entry_state_nxt[LINE_ENTRIES];
  logic [PIN_W-1:0] pin_r[LINE_ENTRIES];

  // per slot and group: a dirty beat held, and lines still to be taken as opened
  logic [RECORD_SLOTS-1:0][RECORD_GROUPS-1:0] group_dirty_r;
  logic [RECORD_SLOTS-1:0][RECORD_GROUPS-1:0] stale_r;
  logic [RECORD_SLOTS-1:0] opened_empty_r;

  // lookups
  line_t exec_line;
  line_t target_line;
  line_t fill_line;
  line_t access_line;
  line_t drop_line;
  entry_set_t exec_hits;
  entry_set_t target_hits;
  entry_set_t fill_hits;
  entry_set_t access_hits;
  entry_set_t drop_hits;
  group_state_t exec_state;
  group_state_t fill_state;
  group_state_t access_state;
  group_state_t drop_state;
  logic exec_missing;
  logic target_missing;
  logic fill_missing;
  logic access_missing;
  entry_set_t wanted;
  entry_set_t init_hits;

  // line loads
  load_state_e load_state_r;
  line_t load_line_r;
  logic [LINE_ENTRY_W-1:0] load_entry_r;
  logic [LINE_ENTRY_W-1:0] victim_pointer_entry_r;
  logic load_start;
  line_t load_pick;
  entry_set_t evictable;
  logic [LINE_ENTRY_W-1:0] load_victim;
  logic load_stale;
  logic load_take;
  group_state_t load_value;
  group_state_t opened_value;
  logic ram_enable;
  logic ram_write;
  line_t ram_address;
  group_state_t ram_wdata;
  group_state_t ram_rdata;
  logic ram_corrected;
  logic ram_uncorrectable;

  // slot summaries
  logic [RECORD_SLOTS-1:0] slot_dirty;
  logic [RECORD_SLOTS-1:0] untagged;
  logic [RECORD_SLOTS-1:0] clean;
  logic [RECORD_SLOTS-1:0] flushable;
  logic [RECORD_SLOT_W-1:0] victim_pointer_r;
  logic [RECORD_SLOT_W-1:0] flush_pointer_r;
  logic [SLOT_COUNT_W-1:0] spare_slots;
  logic flush_wanted;
  logic [IDLE_W-1:0] idle_r;
  logic exec_top;

  assign o_tag_valid = tag_valid_r;
  assign o_tag = tag_r;

  // line lookups
  assign exec_line = {i_exec_slot, i_exec_beat[BEAT_W-1:POSITION_W]};
  assign target_line = {i_exec_slot, i_target_group};
  assign fill_line = {i_fill_slot, i_fill_beat[BEAT_W-1:POSITION_W]};
  assign access_line = {i_access_slot, i_access_beat[BEAT_W-1:POSITION_W]};
  assign drop_line = {i_drop_slot, i_drop_beat[BEAT_W-1:POSITION_W]};

  always_comb begin
    for (int unsigned e = 0; e < LINE_ENTRIES; e++) begin
      exec_hits[e]   = entry_valid_r[e] && (entry_line_r[e] == exec_line);
      target_hits[e] = entry_valid_r[e] && (entry_line_r[e] == target_line);
      fill_hits[e]   = entry_valid_r[e] && (entry_line_r[e] == fill_line);
      access_hits[e] = entry_valid_r[e] && (entry_line_r[e] == access_line);
      drop_hits[e]   = entry_valid_r[e] && (entry_line_r[e] == drop_line);
      init_hits[e]   = entry_valid_r[e] && (entry_line_r[e][STATE_LINE_W-1:GROUP_W] == i_hold_slot);
    end
  end

  // entries hit are one-hot, so the states are or-ed
  always_comb begin
    exec_state = '0;
    fill_state = '0;
    access_state = '0;
    drop_state = '0;
    o_target_state = '0;
    for (int unsigned e = 0; e < LINE_ENTRIES; e++) begin
      if (exec_hits[e]) exec_state = exec_state | entry_state_r[e];
      if (target_hits[e]) o_target_state = o_target_state | entry_state_r[e];
      if (fill_hits[e]) fill_state = fill_state | entry_state_r[e];
      if (access_hits[e]) access_state = access_state | entry_state_r[e];
      if (drop_hits[e]) drop_state = drop_state | entry_state_r[e];
    end
  end

  assign o_exec_ready = !i_exec_want || (exec_hits != '0);
  assign o_exec_valid = exec_state.valid[i_exec_beat[POSITION_W-1:0]];
  assign o_exec_dirty = exec_state.dirty[i_exec_beat[POSITION_W-1:0]];
  assign o_target_ready = target_hits != '0;
  assign o_fill_ready = fill_hits != '0;
  assign o_fill_owned = fill_state.valid[i_fill_beat[POSITION_W-1:0]]
      || fill_state.dirty[i_fill_beat[POSITION_W-1:0]];
  assign o_access_ready = access_hits != '0;
  assign o_access_valid = access_state.valid[i_access_beat[POSITION_W-1:0]];
  assign o_access_dirty = access_state.dirty[i_access_beat[POSITION_W-1:0]];
  assign o_drop_dirty = drop_state.dirty[i_drop_beat[POSITION_W-1:0]];
  assign o_scan_groups = group_dirty_r[i_scan_slot];

  assign exec_top = i_exec_record < RECORD_W'(TOP_RECORDS);
  assign o_exec_absent = exec_top && !present_r[i_exec_record[TOP_RECORD_W-1:0]];

  // beat state changes; later changes in a cycle win over earlier ones
  assign opened_value.valid = '0;
  assign opened_value.dirty = i_row_zero ? '1 : '0;

  always_comb begin
    for (int unsigned e = 0; e < LINE_ENTRIES; e++) begin
      entry_state_nxt[e] = entry_state_r[e];

      // a clean beat with an uncorrectable word is dropped and read again
      if (i_drop && drop_hits[e]) begin
        entry_state_nxt[e].valid[i_drop_beat[POSITION_W-1:0]] = 1'b0;
      end

      if (i_row_init && init_hits[e]) entry_state_nxt[e] = opened_value;

      if (i_beat_write && exec_hits[e]) begin
        entry_state_nxt[e].valid[i_exec_beat[POSITION_W-1:0]] = 1'b1;
        entry_state_nxt[e].dirty[i_exec_beat[POSITION_W-1:0]] = 1'b1;
      end

      if (i_fill_write && fill_hits[e]) begin
        entry_state_nxt[e].valid[i_fill_beat[POSITION_W-1:0]] = 1'b1;
      end

      if (i_access_grant && access_hits[e]) begin
        entry_state_nxt[e].valid[i_access_beat[POSITION_W-1:0]] = 1'b1;
        entry_state_nxt[e].dirty[i_access_beat[POSITION_W-1:0]] = 1'b0;
      end
    end
  end

  // Only a client write, an open and a write-back read change dirty bits, and only one of them
  // acts in a cycle, so the group flags follow that one line.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_dirty_r <= '0;
      stale_r <= '1;
      opened_empty_r <= '0;
    end else begin
      if (i_beat_write) group_dirty_r[i_exec_slot][i_exec_beat[BEAT_W-1:POSITION_W]] <= 1'b1;
      if (i_access_grant) begin
        group_dirty_r[i_access_slot][i_access_beat[BEAT_W-1:POSITION_W]] <=
            (access_state.dirty & ~(BEAT_ONE << i_access_beat[POSITION_W-1:0])) != '0;
      end

      // a line taken with an uncorrectable word has no dirty beat left
      if (load_take) begin
        group_dirty_r[load_line_r[STATE_LINE_W-1:GROUP_W]][load_line_r[GROUP_W-1:0]] <=
            load_value.dirty != '0;
      end

      // a line written back holds the state from then on
      if (load_start && entry_valid_r[load_victim]) begin
        stale_r[entry_line_r[load_victim][STATE_LINE_W-1:GROUP_W]][entry_line_r[load_victim][GROUP_W-1:0]] <= 1'b0;
      end

      if (i_row_init) begin
        group_dirty_r[i_hold_slot] <= i_row_zero ? '1 : '0;
        stale_r[i_hold_slot] <= '1;
        opened_empty_r[i_hold_slot] <= i_row_zero;
      end
    end
  end

  // Lines wanted by a waiting request, or read by the execute stage in the last three cycles,
  // stay. Every other line may be written back to make room.
  always_comb begin
    wanted = '0;
    if (i_exec_want) wanted = wanted | exec_hits;
    if (i_target_want) wanted = wanted | target_hits;
    if (i_fill_want) wanted = wanted | fill_hits;
    if (i_access_want) wanted = wanted | access_hits;
    for (int unsigned e = 0; e < LINE_ENTRIES; e++) begin
      evictable[e] = !wanted[e] && (pin_r[e] == '0);
    end
  end

  assign exec_missing   = i_exec_want && (exec_hits == '0);
  assign target_missing = i_target_want && (target_hits == '0);
  assign fill_missing   = i_fill_want && (fill_hits == '0);
  assign access_missing = i_access_want && (access_hits == '0);

  // fills first, because read data waiting for its line holds up every read
  always_comb begin
    load_pick = exec_line;
    if (fill_missing) begin
      load_pick = fill_line;
    end else if (access_missing) begin
      load_pick = access_line;
    end else if (exec_missing) begin
      load_pick = exec_line;
    end else if (target_missing) begin
      load_pick = target_line;
    end
  end

  assign load_victim = (entry_valid_r != '1) ? lowest_entry(
      ~entry_valid_r
  ) : next_entry(
      evictable, victim_pointer_entry_r
  );
  assign load_start = (load_state_r == LOAD_IDLE)
      && (exec_missing || fill_missing || access_missing || target_missing)
      && ((entry_valid_r != '1) || (evictable != '0));

  // an open in the same cycle makes the line stale
  assign load_stale = stale_r[load_line_r[STATE_LINE_W-1:GROUP_W]][load_line_r[GROUP_W-1:0]]
      || (i_row_init && (load_line_r[STATE_LINE_W-1:GROUP_W] == i_hold_slot));
  assign load_take = ((load_state_r == LOAD_READ) && load_stale) || (load_state_r == LOAD_TAKE);

  // An uncorrectable word in a group without dirty beats is taken as not cached, so its beats
  // are read again. In a dirty group it may hide the only copy of a beat, which is fatal.
  always_comb begin
    if (load_stale) begin
      load_value.valid = '0;
      load_value.dirty = opened_empty_r[load_line_r[STATE_LINE_W-1:GROUP_W]] ? '1 : '0;
      if (i_row_init && (load_line_r[STATE_LINE_W-1:GROUP_W] == i_hold_slot)) begin
        load_value = opened_value;
      end
    end else if (ram_uncorrectable) begin
      load_value = '0;
    end else begin
      load_value = ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_state_r <= LOAD_IDLE;
      victim_pointer_entry_r <= '0;
    end else begin
      unique case (load_state_r)
        LOAD_IDLE: begin
          if (load_start) begin
            load_state_r <= LOAD_READ;
            victim_pointer_entry_r <= load_victim + 1'b1;
          end
        end
        LOAD_READ: load_state_r <= load_stale ? LOAD_IDLE : LOAD_WAIT;
        LOAD_WAIT: load_state_r <= LOAD_TAKE;
        LOAD_TAKE: load_state_r <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_start) begin
      load_line_r  <= load_pick;
      load_entry_r <= load_victim;
    end
  end

  // entries
  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < LINE_ENTRIES; e++) begin
      if (!i_rst_n) begin
        entry_valid_r[e] <= 1'b0;
        pin_r[e] <= '0;
      end else begin
        if (load_start && (load_victim == LINE_ENTRY_W'(e))) begin
          entry_valid_r[e] <= 1'b0;
        end else if (load_take && (load_entry_r == LINE_ENTRY_W'(e))) begin
          entry_valid_r[e] <= 1'b1;
        end
        if (i_exec_read && exec_hits[e]) begin
          pin_r[e] <= PIN_CYCLES;
        end else if (pin_r[e] != '0) begin
          pin_r[e] <= pin_r[e] - 1'b1;
        end
      end
    end
  end

  // entry contents are qualified by entry_valid_r
  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < LINE_ENTRIES; e++) begin
      if (load_take && (load_entry_r == LINE_ENTRY_W'(e))) begin
        entry_line_r[e]  <= load_line_r;
        entry_state_r[e] <= load_value;
      end else begin
        entry_state_r[e] <= entry_state_nxt[e];
      end
    end
  end

  // state ram: a victim written back, then the wanted line read
  always_comb begin
    ram_enable  = 1'b0;
    ram_write   = 1'b0;
    ram_address = load_line_r;
    ram_wdata   = entry_state_nxt[load_victim];
    if (load_start && entry_valid_r[load_victim]) begin
      ram_enable  = 1'b1;
      ram_write   = 1'b1;
      ram_address = entry_line_r[load_victim];
    end else if ((load_state_r == LOAD_READ) && !load_stale) begin
      ram_enable = 1'b1;
    end
  end

  kl_ram #(
      .DEPTH (STATE_LINES),
      .WORDS (1),
      .WORD_W(STATE_W)
  ) u_state_ram (
      .i_clk          (i_clk),
      .i_en           (ram_enable),
      .i_we           (ram_write),
      .i_addr         (ram_address),
      .i_wdata        (ram_wdata),
      .i_wmask        (1'b1),
      .i_poison       (1'b0),
      .o_rdata        (ram_rdata),
      .o_corrected    (ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  assign o_ecc_corrected = (load_state_r == LOAD_TAKE) && ram_corrected;
  assign o_ecc_uncorrectable = (load_state_r == LOAD_TAKE) && ram_uncorrectable;
  assign o_ecc_line = load_line_r;
  assign o_fatal = o_ecc_uncorrectable && !load_stale
      && group_dirty_r[load_line_r[STATE_LINE_W-1:GROUP_W]][load_line_r[GROUP_W-1:0]];

  // holders and tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      hold_r <= '0;
    end else begin
      if (i_take_victim) tag_valid_r[o_victim] <= 1'b1;
      if (i_hold_up) hold_r[i_hold_slot] <= hold_r[i_hold_slot] + 1'b1;
      if (i_hold_down) hold_r[i_hold_slot] <= hold_r[i_hold_slot] - 1'b1;
    end
  end

  for (genvar s = 0; s < RECORD_SLOTS; s++) begin : g_slot
    assign slot_dirty[s] = group_dirty_r[s] != '0;
    assign o_held[s] = hold_r[s] != '0;
  end

  // tags are qualified by tag_valid_r
  always_ff @(posedge i_clk) begin
    if (i_take_victim) tag_r[o_victim] <= i_take_record;
  end

  // The write-back of an absent top record covers all its beats, so the record exists in host
  // memory before the slot can be reused.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
    end else if (o_flush_start && (tag_r[o_flush_slot] < RECORD_W'(TOP_RECORDS))) begin
      present_r[tag_r[o_flush_slot][TOP_RECORD_W-1:0]] <= 1'b1;
    end
  end

  // victims
  assign untagged = ~tag_valid_r;
  assign clean = tag_valid_r & ~o_held & ~slot_dirty & ~i_flushing & ~i_filling;
  assign flushable = tag_valid_r & ~o_held & slot_dirty & ~i_flushing & ~i_filling;
  assign o_victim_valid = (untagged | clean) != '0;
  assign o_victim = (untagged != '0) ? lowest_slot(untagged) : next_slot(clean, victim_pointer_r);

  // write back when clean slots run short, when an open waits, or when clients are idle
  assign spare_slots = count_slots(untagged | clean);
  assign flush_wanted = (spare_slots < SPARE_LIMIT) || i_open_waiting || (idle_r == IDLE_COUNT);
  assign o_flush_slot = next_slot(flushable, flush_pointer_r);
  assign o_flush_start = (flushable != '0) && flush_wanted && i_flush_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_pointer_r <= '0;
      flush_pointer_r <= '0;
      idle_r <= '0;
    end else begin
      if (i_take_victim) victim_pointer_r <= o_victim + 1'b1;
      if (o_flush_start) flush_pointer_r <= o_flush_slot + 1'b1;
      if (!i_clients_idle) begin
        idle_r <= '0;
      end else if (idle_r != IDLE_COUNT) begin
        idle_r <= idle_r + 1'b1;
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_close_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_down |-> o_held[i_hold_slot]);

  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold_up |-> hold_r[i_hold_slot] != '1);

  a_hold_one_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_hold_up && i_hold_down));

  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_victim |-> o_victim_valid && !i_flushing[o_victim] && !i_filling[o_victim]
        && !slot_dirty[o_victim] && !o_held[o_victim]);

  a_lines_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      exec_hits
  ) && $onehot0(
      target_hits
  ) && $onehot0(
      fill_hits
  ) && $onehot0(
      access_hits
  ) && $onehot0(
      drop_hits
  ));

  a_drop_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop |-> drop_hits != '0);

  a_write_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_write |-> exec_hits != '0);

  a_fill_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_write |-> fill_hits != '0);

  a_access_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_access_grant |-> access_hits != '0);

  a_one_dirty_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_beat_write, i_access_grant, i_row_init}
  ));

  a_fill_not_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_write |-> !o_fill_owned);

  a_load_not_cached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_start |-> !(entry_valid_r[load_victim] && (entry_line_r[load_victim] == load_pick)));

  // the group flags follow the lines held
  for (genvar e = 0; e < LINE_ENTRIES; e++) begin : g_entry_checks
    a_flag_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      entry_valid_r[e] |-> group_dirty_r[entry_line_r[e][STATE_LINE_W-1:GROUP_W]][entry_line_r[e][GROUP_W-1:0]]
          == (entry_state_r[e].dirty != '0));
  end
`endif

endmodule
