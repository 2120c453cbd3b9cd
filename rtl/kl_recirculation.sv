module kl_recirculation
  import kl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOT_W-1:0] i_slot,

    // token leaving the last walk stage
    input  walk_token_t i_token,
    output logic        o_capture,

    // re-entry
    output logic        o_due,
    output walk_token_t o_token
);

  localparam int unsigned FRAME = 1 << SLOT_W;
  localparam int unsigned STAGE_1_OFFSET = offset_walk_fence(1);

  // A captured lookup waits from the cycle before edge n + OFFSET_ECMP to the cycle before edge
  // m + STAGE_1_OFFSET, m = n + RECIRCULATION_DELAY. That is exactly one frame, so one entry per
  // slot value holds it, and each entry is rewritten only after it has been read.
  localparam int unsigned HOLD = RECIRCULATION_DELAY + STAGE_1_OFFSET - OFFSET_ECMP;
  localparam logic [SLOT_W-1:0] DUE_AHEAD = SLOT_W'(int'(OFFSET_ECMP) - int'(RECIRCULATION_DELAY));

  if (RECIRCULATION_DELAY % FRAME != 0) begin : g_delay_check
    $error("RECIRCULATION_DELAY must be whole frames");
  end

  if (HOLD != FRAME) begin : g_hold_check
    $error("a recirculating lookup must be held for exactly one frame");
  end

  recirculation_t entry_r[FRAME];
  recirculation_t capture_entry;
  logic [FRAME-1:0] held_r;
  logic [FRAME-1:0] held_nxt;
  logic [SLOT_W-1:0] join_index;
  logic [SLOT_W-1:0] due_index;
  logic join_valid_r;
  recirculation_t join_r;

  // capture
  assign o_capture = i_token.lookup.valid && i_token.walk_active && !i_token.ecc_error &&
      (i_token.lookup.family == FAMILY_IPV6) && !i_token.lookup.pass;

  always_comb begin
    capture_entry.cb_index = i_token.lookup.cb_index;
    capture_entry.epoch = i_token.lookup.epoch;
    capture_entry.hash = i_token.lookup.hash;
    capture_entry.key = i_token.lookup.key[SECOND_KEY_W-1:0];
    capture_entry.miss_action = i_token.miss_action;
    capture_entry.best = i_token.best;
    capture_entry.node = i_token.node;
  end

  always_comb begin
    held_nxt = held_r;
    held_nxt[i_slot] = o_capture;
  end

  always_ff @(posedge i_clk) begin
    if (o_capture) begin
      entry_r[i_slot] <= capture_entry;
    end
  end

  // admission slot of the re-entry
  assign due_index = i_slot + DUE_AHEAD;
  assign o_due = held_r[due_index];

  // join at walk stage 1, read one cycle ahead
  assign join_index = i_slot + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      join_valid_r <= 1'b0;
    end else begin
      held_r <= held_nxt;
      join_valid_r <= held_r[join_index];
    end
  end

  always_ff @(posedge i_clk) begin
    join_r <= entry_r[join_index];
  end

  always_comb begin
    o_token = '0;
    o_token.lookup.valid = join_valid_r;
    o_token.lookup.cb_index = join_r.cb_index;
    o_token.lookup.epoch = join_r.epoch;
    o_token.lookup.family = FAMILY_IPV6;
    o_token.lookup.pass = 1'b1;
    o_token.lookup.key = ADDR_W'(join_r.key);
    o_token.lookup.hash = join_r.hash;
    o_token.miss_action = join_r.miss_action;
    o_token.best = join_r.best;
    o_token.walk_active = join_valid_r;
    o_token.node = join_r.node;
  end

  // the first pass has consumed the rest of the token
  logic unused_token;
  assign unused_token = ^{i_token.lookup.vrf, i_token.lookup.key[ADDR_W-1:SECOND_KEY_W]};

  // assertions
`ifndef SYNTHESIS
  a_capture_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_capture));

  a_capture_in_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture |-> (i_slot != write_slot(
      OFFSET_ECMP
  )));

  a_due_in_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_due |-> (i_slot != ADMISSION_BUBBLE));

  a_due_then_join :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_due |-> ##(STAGE_1_OFFSET) o_token.lookup.valid);

  a_join_after_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token.lookup.valid |-> $past(
      o_due, STAGE_1_OFFSET
  ));

  a_capture_then_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_capture |-> ##(RECIRCULATION_DELAY - OFFSET_ECMP) o_due);

  a_join_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token.lookup.valid |-> !$isunknown(
      {join_r.cb_index, join_r.epoch, join_r.best.valid, join_r.node}
  ));
`endif

endmodule
