module kl_record_execute
  import kl_record_pkg::*;
#(
    parameter  int unsigned RECORD_W = 20,
    localparam int unsigned CLIENT_W = RECORD_CLIENT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // selected client's request
    input logic                           i_live,
    input logic       [     CLIENT_W-1:0] i_client,
    input record_op_e                     i_op,
    input logic       [     RECORD_W-1:0] i_record,
    input logic                           i_new,
    input logic       [RECORD_SLOT_W-1:0] i_slot,
    input logic       [       BEAT_W-1:0] i_beat,
    input logic       [       BEAT_W-1:0] i_last,
    input logic       [   BEAT_WORDS-1:0] i_strobe,
    input logic       [GROUP_COUNT_W-1:0] i_fetch_group,
    input logic                           i_failed,

    // slot state
    input logic                                           i_stopped,
    input logic         [ RECORD_SLOTS-1:0]               i_tag_valid,
    input logic         [ RECORD_SLOTS-1:0][RECORD_W-1:0] i_tag,
    input logic                                           i_beat_valid,
    input logic                                           i_beat_dirty,
    input logic                                           i_target_ready,
    input group_state_t                                   i_target_state,
    input logic                                           i_busy,
    input logic                                           i_absent,
    input logic                                           i_victim_valid,
    input logic         [RECORD_SLOT_W-1:0]               i_victim,

    // reads in flight
    input logic [HOST_ID_COUNT_W-1:0]                    i_free_reads,
    input logic [       HOST_IDS-1:0]                    i_read_valid,
    input logic [       HOST_IDS-1:0][RECORD_SLOT_W-1:0] i_read_slot,
    input logic [       HOST_IDS-1:0][       BEAT_W-1:0] i_read_first,
    input logic [       HOST_IDS-1:0][       BEAT_W-1:0] i_read_last,

    // lines of beat state the request needs
    output logic               o_want,
    output logic               o_target_want,
    output logic [GROUP_W-1:0] o_target_group,

    // outcome
    output reply_t                     o_reply,
    output logic                       o_ram_read,
    output logic                       o_ram_write,
    output logic   [   BEAT_WORDS-1:0] o_wmask,
    output logic                       o_alloc,
    output logic   [       BEAT_W-1:0] o_alloc_first,
    output logic   [       BEAT_W-1:0] o_alloc_last,
    output logic                       o_advance,
    output logic                       o_done,
    output logic                       o_wait,
    output logic   [GROUP_COUNT_W-1:0] o_fetch_group,
    output logic                       o_hold_up,
    output logic                       o_hold_down,
    output logic   [RECORD_SLOT_W-1:0] o_hold_slot,
    output logic                       o_take_victim,
    output logic                       o_row_init,
    output logic                       o_row_zero,
    output logic                       o_beat_write,
    output logic                       o_close
);

  localparam logic [BEAT_WORDS-1:0] ALL_WORDS = '1;
  localparam logic [GROUP_BEATS-1:0] GROUP_ONE = 1;
  localparam logic [GROUP_BEATS-1:0] GROUP_TWO = 2;

  function automatic logic [RECORD_SLOT_W-1:0] lowest_slot(input logic [RECORD_SLOTS-1:0] slots);
    lowest_slot = '0;
    for (int unsigned s = RECORD_SLOTS; s > 0; s--) begin
      if (slots[s-1]) lowest_slot = RECORD_SLOT_W'(s - 1);
    end
  endfunction

  // request
  logic exec_live;
  logic [CLIENT_W-1:0] exec_client;
  record_op_e exec_op;
  logic [RECORD_W-1:0] exec_record;
  logic [RECORD_SLOT_W-1:0] exec_slot;
  logic [BEAT_W-1:0] exec_beat;
  logic [BEAT_W-1:0] exec_last;
  logic [BEAT_WORDS-1:0] exec_strobe;
  logic [GROUP_COUNT_W-1:0] exec_client_group;
  logic exec_new;
  logic exec_failed;
  logic stopped;
  logic victim_valid;
  logic [RECORD_SLOT_W-1:0] victim;
  logic [HOST_ID_COUNT_W-1:0] free_reads;

  // lookups
  logic exec_beat_valid;
  logic exec_beat_dirty;
  logic exec_busy;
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

  // outcome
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

  assign exec_live = i_live;
  assign exec_client = i_client;
  assign exec_op = i_op;
  assign exec_record = i_record;
  assign exec_slot = i_slot;
  assign exec_beat = i_beat;
  assign exec_last = i_last;
  assign exec_strobe = i_strobe;
  assign exec_client_group = i_fetch_group;
  assign exec_new = i_new;
  assign exec_failed = i_failed;
  assign stopped = i_stopped;
  assign victim_valid = i_victim_valid;
  assign victim = i_victim;
  assign free_reads = i_free_reads;
  assign exec_beat_valid = i_beat_valid;
  assign exec_beat_dirty = i_beat_dirty;
  assign exec_busy = i_busy;

  // open: cached copy, else a victim
  always_comb begin
    for (int unsigned s = 0; s < RECORD_SLOTS; s++) begin
      exec_hits[s] = i_tag_valid[s] && (i_tag[s] == exec_record);
    end
  end

  assign exec_hit = exec_hits != '0;
  assign exec_hit_slot = lowest_slot(exec_hits);

  // reads already in flight for this beat or for the group ahead
  assign exec_cursor_group = GROUP_COUNT_W'(exec_beat[BEAT_W-1:POSITION_W]);
  assign exec_last_group = GROUP_COUNT_W'(exec_last[BEAT_W-1:POSITION_W]);
  assign exec_group_end = (exec_cursor_group == exec_last_group) ? exec_last :
      {exec_beat[BEAT_W-1:POSITION_W], POSITION_W'(GROUP_BEATS - 1)};
  assign exec_target = (exec_client_group > exec_cursor_group) ?
      exec_client_group : exec_cursor_group + 1'b1;
  assign exec_target_group = exec_target[GROUP_W-1:0];
  assign exec_target_first = {exec_target_group, POSITION_W'(0)};
  assign exec_target_last = (exec_target == exec_last_group) ? exec_last :
      {exec_target_group, POSITION_W'(GROUP_BEATS - 1)};
  assign exec_target_span = (exec_target == exec_last_group) ?
      (GROUP_TWO << exec_last[POSITION_W-1:0]) - GROUP_ONE : '1;
  assign exec_target_missing = exec_target_span & ~i_target_state.valid & ~i_target_state.dirty;

  always_comb begin
    for (int unsigned i = 0; i < HOST_IDS; i++) begin
      exec_covered[i] = i_read_valid[i] && (i_read_slot[i] == exec_slot)
          && (i_read_first[i] <= exec_beat) && (exec_beat <= i_read_last[i]);
      exec_overlap[i] = i_read_valid[i] && (i_read_slot[i] == exec_slot)
          && (i_read_first[i] <= exec_target_last) && (exec_target_first <= i_read_last[i]);
    end
  end

  assign exec_demand_pending = exec_covered != '0;
  assign exec_demand_ok = !exec_demand_pending && !exec_busy && (free_reads != '0);
  assign exec_prefetch_wanted = exec_target <= exec_last_group;

  // the target group's state is used only once its line is held
  assign o_want = (exec_op == RECORD_READ) || (exec_op == RECORD_WRITE);
  assign o_target_want = (exec_op == RECORD_READ) && exec_prefetch_wanted && !stopped;
  assign o_target_group = exec_target_group;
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
    exec_fetch_group = exec_client_group;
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
            exec_row_init = exec_new;
            exec_row_zero = 1'b1;
            exec_reply.slot = exec_hit_slot;
            exec_done = 1'b1;
          end else if (victim_valid) begin
            exec_hold_up = 1'b1;
            exec_hold_slot = victim;
            exec_take_victim = 1'b1;
            exec_row_init = 1'b1;
            exec_row_zero = exec_new || i_absent;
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
          if (exec_failed) begin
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
            if (exec_prefetch_wanted && i_target_ready && !exec_alloc && !stopped) begin
              if (exec_prefetch_skip) begin
                exec_fetch_group = exec_target + 1'b1;
              end else if (exec_prefetch_ok) begin
                exec_alloc = 1'b1;
                exec_alloc_first = exec_target_first;
                exec_alloc_last = exec_target_last;
                exec_fetch_group = exec_target + 1'b1;
              end
            end

            // a prefetch held back only by its line being loaded is tried again at once
            exec_wait = !exec_advance && !exec_alloc && !exec_done
                && (exec_fetch_group == exec_client_group)
                && !(exec_prefetch_wanted && !i_target_ready && !stopped);
          end
        end

        RECORD_WRITE: begin
          if (exec_beat_valid || exec_beat_dirty || (exec_strobe == ALL_WORDS)) begin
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

  assign o_reply = exec_reply;
  assign o_ram_read = exec_ram_read;
  assign o_ram_write = exec_ram_write;
  assign o_wmask = exec_wmask;
  assign o_alloc = exec_alloc;
  assign o_alloc_first = exec_alloc_first;
  assign o_alloc_last = exec_alloc_last;
  assign o_advance = exec_advance;
  assign o_done = exec_done;
  assign o_wait = exec_wait;
  assign o_fetch_group = exec_fetch_group;
  assign o_hold_up = exec_hold_up;
  assign o_hold_down = exec_hold_down;
  assign o_hold_slot = exec_hold_slot;
  assign o_take_victim = exec_take_victim;
  assign o_row_init = exec_row_init;
  assign o_row_zero = exec_row_zero;
  assign o_beat_write = exec_beat_write;
  assign o_close = exec_close;

  // assertions
`ifndef SYNTHESIS
  a_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(exec_hits));

  a_victim_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_take_victim |-> victim_valid);

  a_write_not_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_live && (exec_op == RECORD_WRITE) |-> !exec_failed);

  a_one_reply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exec_reply.valid |-> exec_live && !(exec_ram_read && exec_ram_write));
`endif

endmodule
