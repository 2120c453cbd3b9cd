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
    input logic [RECORD_SLOT_W-1:0] i_write_slot,
    input logic [       BEAT_W-1:0] i_write_beat,
    input logic                     i_fill_write,
    input logic [RECORD_SLOT_W-1:0] i_fill_slot,
    input logic [       BEAT_W-1:0] i_fill_beat,
    input logic                     i_access_grant,
    input logic [RECORD_SLOT_W-1:0] i_access_slot,
    input logic [       BEAT_W-1:0] i_access_beat,
    input logic                     i_drop,
    input logic [RECORD_SLOT_W-1:0] i_drop_slot,
    input logic [       BEAT_W-1:0] i_drop_beat,

    // beat state seen by the execute stage, fills, write-back and responses
    input  logic [RECORD_SLOT_W-1:0] i_exec_slot,
    input  logic [     RECORD_W-1:0] i_exec_record,
    output logic [ RECORD_BEATS-1:0] o_exec_valid,
    output logic [ RECORD_BEATS-1:0] o_exec_dirty,
    output logic                     o_exec_absent,
    output logic                     o_fill_owned,
    output logic                     o_access_zero,
    input  logic [RECORD_SLOT_W-1:0] i_scan_slot,
    input  logic [      GROUP_W-1:0] i_scan_group,
    output logic [  GROUP_BEATS-1:0] o_scan_dirty,
    output logic                     o_drop_dirty,

    // victim and write-back choice
    input  logic [ RECORD_SLOTS-1:0] i_filling,
    input  logic [ RECORD_SLOTS-1:0] i_flushing,
    input  logic                     i_open_waiting,
    input  logic                     i_clients_idle,
    output logic                     o_victim_valid,
    output logic [RECORD_SLOT_W-1:0] o_victim,
    input  logic                     i_flush_ready,
    output logic                     o_flush_start,
    output logic [RECORD_SLOT_W-1:0] o_flush_slot
);

  localparam int unsigned IDLE_W = $clog2(IDLE_CYCLES + 1);
  localparam int unsigned SLOT_COUNT_W = RECORD_SLOT_W + 1;
  localparam logic [RECORD_SLOTS-1:0] SLOT_ONE = 1;
  localparam logic [RECORD_BEATS-1:0] BEAT_ONE = 1;
  localparam logic [IDLE_W-1:0] IDLE_COUNT = IDLE_W'(IDLE_CYCLES);
  localparam logic [SLOT_COUNT_W-1:0] SPARE_LIMIT = SLOT_COUNT_W'(CLEAN_RESERVE);

  typedef logic [RECORD_BEATS-1:0] beat_row_t;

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

  logic [RECORD_SLOTS-1:0] tag_valid_r;
  logic [RECORD_SLOTS-1:0][RECORD_W-1:0] tag_r;
  logic [RECORD_SLOTS-1:0][HOLD_W-1:0] hold_r;
  logic [TOP_RECORDS-1:0] present_r;

  // Per beat, valid and dirty give four states: not cached, clean, dirty, and empty. An empty beat
  // (dirty without valid) reads as zero and has nothing in the ram until it is written or
  // written back, so a new record needs no ram cycles to clear. Each row is its own register
  // with one-hot row and beat enables, because the rows are read whole by the execute stage.
  beat_row_t [RECORD_SLOTS-1:0] valid_r;
  beat_row_t [RECORD_SLOTS-1:0] dirty_r;

  // one-hot decodes
  logic [RECORD_SLOTS-1:0] hold_row;
  logic [RECORD_SLOTS-1:0] write_row;
  logic [RECORD_SLOTS-1:0] fill_row;
  logic [RECORD_SLOTS-1:0] access_row;
  logic [RECORD_SLOTS-1:0] drop_row;
  beat_row_t write_bit;
  beat_row_t fill_bit;
  beat_row_t access_bit;
  beat_row_t drop_bit;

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

  // beat state reads
  assign o_exec_valid = valid_r[i_exec_slot];
  assign o_exec_dirty = dirty_r[i_exec_slot];
  assign o_fill_owned = valid_r[i_fill_slot][i_fill_beat] || dirty_r[i_fill_slot][i_fill_beat];
  assign o_access_zero = !valid_r[i_access_slot][i_access_beat];
  assign o_scan_dirty = dirty_r[i_scan_slot][{i_scan_group, POSITION_W'(0)}+:GROUP_BEATS];
  assign o_drop_dirty = dirty_r[i_drop_slot][i_drop_beat];

  assign exec_top = i_exec_record < RECORD_W'(TOP_RECORDS);
  assign o_exec_absent = exec_top && !present_r[i_exec_record[TOP_RECORD_W-1:0]];

  // one-hot decodes
  assign hold_row = SLOT_ONE << i_hold_slot;
  assign write_row = i_beat_write ? SLOT_ONE << i_write_slot : '0;
  assign fill_row = i_fill_write ? SLOT_ONE << i_fill_slot : '0;
  assign access_row = i_access_grant ? SLOT_ONE << i_access_slot : '0;
  assign drop_row = i_drop ? SLOT_ONE << i_drop_slot : '0;
  assign write_bit = BEAT_ONE << i_write_beat;
  assign fill_bit = BEAT_ONE << i_fill_beat;
  assign access_bit = BEAT_ONE << i_access_beat;
  assign drop_bit = BEAT_ONE << i_drop_beat;

  // beat rows; later changes in a cycle win over earlier ones
  for (genvar s = 0; s < RECORD_SLOTS; s++) begin : g_row
    beat_row_t valid_nxt;
    beat_row_t dirty_nxt;

    always_comb begin
      valid_nxt = valid_r[s];
      dirty_nxt = dirty_r[s];

      // a clean beat with an uncorrectable word is dropped and read again
      if (drop_row[s]) valid_nxt = valid_nxt & ~drop_bit;

      if (i_row_init && hold_row[s]) begin
        valid_nxt = '0;
        dirty_nxt = i_row_zero ? '1 : '0;
      end

      if (write_row[s]) begin
        valid_nxt = valid_nxt | write_bit;
        dirty_nxt = dirty_nxt | write_bit;
      end

      if (fill_row[s]) valid_nxt = valid_nxt | fill_bit;

      if (access_row[s]) begin
        valid_nxt = valid_nxt | access_bit;
        dirty_nxt = dirty_nxt & ~access_bit;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[s] <= '0;
        dirty_r[s] <= '0;
      end else begin
        valid_r[s] <= valid_nxt;
        dirty_r[s] <= dirty_nxt;
      end
    end

    assign slot_dirty[s] = dirty_r[s] != '0;
    assign o_held[s] = hold_r[s] != '0;
  end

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

  a_flush_beat_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_access_grant |-> valid_r[i_access_slot][i_access_beat]
        || dirty_r[i_access_slot][i_access_beat]);

  a_fill_not_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_write |-> !o_fill_owned);
`endif

endmodule
