module kl_cmd_aside
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    localparam int unsigned COUNT_W = ASIDE_INDEX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // a delete set aside by its context
    input  logic                        i_insert,
    input  change_t                     i_insert_change,
    input  logic                        i_insert_spilled,
    input  logic                        i_insert_due,
    input  logic    [  ASIDE_AGE_W-1:0] i_insert_age,
    output logic    [ASIDE_INDEX_W-1:0] o_free_index,
    output logic    [      COUNT_W-1:0] o_count,

    // units may have come back, or one more try of every entry before one is given up
    input logic i_wake,

    // age ticks, and whether an entry has reached the age at which it is given up
    input  logic i_tick,
    output logic o_expired,

    // lowest due entry, issued again
    output logic                        o_due_valid,
    output logic    [ASIDE_INDEX_W-1:0] o_due_index,
    output change_t                     o_due_change,
    output logic                        o_due_spilled,
    output logic    [  ASIDE_AGE_W-1:0] o_due_age,
    input  logic                        i_due_take,

    // entry completed without being issued again: the lowest expired one, else the lowest
    output logic                        o_first_valid,
    output logic    [ASIDE_INDEX_W-1:0] o_first_index,
    output logic    [             15:0] o_first_tag,
    output opcode_e                     o_first_opcode,
    input  logic                        i_first_remove,

    // vrf of a fence under examination
    input  logic [VRF_W-1:0] i_vrf,
    output logic             o_vrf_busy
);

  change_t change_r[ASIDE_ENTRIES];
  logic [ASIDE_ENTRIES-1:0] spilled_r;
  logic [ASIDE_ENTRIES-1:0] valid_r;
  logic [ASIDE_ENTRIES-1:0] valid_nxt;
  logic [ASIDE_ENTRIES-1:0] due_r;
  logic [ASIDE_ENTRIES-1:0] due_nxt;
  logic [ASIDE_ENTRIES-1:0][ASIDE_AGE_W-1:0] age_r;
  logic [ASIDE_ENTRIES-1:0] expired;
  logic [ASIDE_ENTRIES-1:0] ready;
  logic [COUNT_W-1:0] count_r;
  logic [ASIDE_ENTRIES-1:0] vrf_match;

  // An expired entry is never issued again, so its give-up does not wait for a quiet set.
  always_comb begin
    for (int unsigned e = 0; e < ASIDE_ENTRIES; e++) begin
      expired[e] = valid_r[e] && (age_r[e] == ASIDE_AGE_W'(ASIDE_AGE_LIMIT));
    end
    ready = valid_r & due_r & ~expired;
  end

  // lowest free, due, expired and valid entries
  always_comb begin
    logic [ASIDE_INDEX_W-1:0] expired_index;
    logic [ASIDE_INDEX_W-1:0] valid_index;
    o_free_index  = '0;
    o_due_index   = '0;
    expired_index = '0;
    valid_index   = '0;
    for (int e = ASIDE_ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) o_free_index = ASIDE_INDEX_W'(e);
      if (ready[e]) o_due_index = ASIDE_INDEX_W'(e);
      if (expired[e]) expired_index = ASIDE_INDEX_W'(e);
      if (valid_r[e]) valid_index = ASIDE_INDEX_W'(e);
    end
    o_first_index = o_expired ? expired_index : valid_index;
  end

  assign o_expired = (expired != '0);
  assign o_due_valid = (ready != '0);
  assign o_due_age = age_r[o_due_index];
  assign o_due_change = change_r[o_due_index];
  assign o_due_spilled = spilled_r[o_due_index];
  assign o_first_valid = (valid_r != '0);
  assign o_first_tag = change_r[o_first_index].tag;
  assign o_first_opcode = change_r[o_first_index].opcode;
  assign o_count = count_r;

  always_comb begin
    for (int unsigned e = 0; e < ASIDE_ENTRIES; e++) begin
      vrf_match[e] = valid_r[e] && (change_r[e].vrf == i_vrf);
    end
  end

  assign o_vrf_busy = (vrf_match != '0);

  // entry state
  always_comb begin
    valid_nxt = valid_r;
    due_nxt   = due_r;
    if (i_due_take) valid_nxt[o_due_index] = 1'b0;
    if (i_first_remove) valid_nxt[o_first_index] = 1'b0;
    if (i_wake) due_nxt = '1;
    if (i_insert) begin
      valid_nxt[o_free_index] = 1'b1;
      due_nxt[o_free_index]   = i_insert_due || i_wake;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      due_r   <= '0;
      count_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      due_r   <= due_nxt;
      count_r <= count_r + COUNT_W'(i_insert) - COUNT_W'(i_due_take) - COUNT_W'(i_first_remove);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < ASIDE_ENTRIES; e++) begin
      if (i_tick && (age_r[e] != ASIDE_AGE_W'(ASIDE_AGE_LIMIT))) age_r[e] <= age_r[e] + 1'b1;
    end
    if (i_insert) begin
      change_r[o_free_index]  <= i_insert_change;
      spilled_r[o_free_index] <= i_insert_spilled;
      age_r[o_free_index]     <= i_insert_age;
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == COUNT_W'($countones(
      valid_r
  )));

  a_insert_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert |-> (valid_r != '1));

  a_take_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_due_take |-> o_due_valid);

  a_remove_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_first_remove |-> o_first_valid);

  // an expired entry is never due, so an issue and a give-up in one cycle leave different entries
  a_one_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_due_take && i_first_remove |-> (o_due_index != o_first_index));

  a_deletes_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_insert |-> (i_insert_change.opcode == OP_ROUTE_DELETE));
`endif

endmodule
