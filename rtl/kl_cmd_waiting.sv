module kl_cmd_waiting
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    localparam int unsigned COUNT_W = WAIT_INDEX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // head command, its behind bits, and its entry into the set
    input  waiting_command_t                  i_head,
    input  logic             [SEQUENCE_W-1:0] i_head_sequence,
    output logic                              o_head_behind,
    input  logic                              i_insert,
    output logic                              o_full,
    output logic                              o_empty,

    // candidate chosen a cycle ahead, and the outcome of its examination
    output logic                              o_candidate_valid,
    output waiting_command_t                  o_candidate,
    output logic             [SEQUENCE_W-1:0] o_candidate_sequence,
    input  logic                              i_candidate_remove,
    input  logic                              i_candidate_run,
    input  logic                              i_candidate_block,
    input  logic                              i_unblock,

    // fences at the publisher, and the one whose done pulse names its vrf
    output logic                  o_running_valid,
    output logic    [COUNT_W-1:0] o_running_count,
    output logic    [       15:0] o_running_tag,
    output opcode_e               o_running_opcode,
    input  logic                  i_running_done,
    input  logic    [  VRF_W-1:0] i_running_done_vrf
);

  localparam int unsigned LEVELS = WAIT_INDEX_W;

  waiting_command_t entry_r[WAIT_ENTRIES];
  logic [SEQUENCE_W-1:0] sequence_r[WAIT_ENTRIES];
  logic [WAIT_ENTRIES-1:0] behind_r[WAIT_ENTRIES];
  logic [WAIT_ENTRIES-1:0] valid_r;
  logic [WAIT_ENTRIES-1:0] valid_nxt;
  logic [WAIT_ENTRIES-1:0] blocked_r;
  logic [WAIT_ENTRIES-1:0] blocked_nxt;
  logic [WAIT_ENTRIES-1:0] running_r;
  logic [WAIT_ENTRIES-1:0] running_nxt;
  logic [COUNT_W-1:0] count_r;

  logic [WAIT_ENTRIES-1:0] leaving;
  logic [WAIT_ENTRIES-1:0] head_match;
  logic [WAIT_ENTRIES-1:0] head_behind;
  logic [WAIT_ENTRIES-1:0] free;
  logic [WAIT_INDEX_W-1:0] free_index;
  logic [WAIT_ENTRIES-1:0] eligible;
  logic [WAIT_ENTRIES-1:0] choosable;
  logic [WAIT_ENTRIES-1:0] done_match;
  logic [WAIT_INDEX_W-1:0] running_index;

  logic candidate_valid_r;
  logic [WAIT_INDEX_W-1:0] candidate_index_r;
  logic choice_valid;
  logic [WAIT_INDEX_W-1:0] choice_index;

  // choice tree, leaves at level 0
  logic tree_valid[LEVELS+1][WAIT_ENTRIES];
  logic [WAIT_INDEX_W-1:0] tree_index[LEVELS+1][WAIT_ENTRIES];
  logic [SEQUENCE_W-1:0] tree_sequence[LEVELS+1][WAIT_ENTRIES];

  // entries leaving at this edge
  always_comb begin
    leaving = '0;
    if (i_candidate_remove) leaving[candidate_index_r] = 1'b1;
    if (i_running_done) leaving[running_index] = 1'b1;
  end

  // Head compares: a fence follows its whole vrf, a change the fences of its vrf and its key. An
  // entry that leaves in this cycle still counts, to keep the examination off this path, and its
  // bit is cleared at the next edge.
  always_comb begin
    for (int unsigned e = 0; e < WAIT_ENTRIES; e++) begin
      if (i_head.fence || entry_r[e].fence) begin
        head_match[e] = (entry_r[e].vrf == i_head.vrf);
      end else begin
        head_match[e] = (entry_r[e].key == i_head.key);
      end
    end
    head_behind = head_match & valid_r;
  end

  assign o_head_behind = |head_behind;

  // free entry for the head
  always_comb begin
    free = ~valid_r;
    free_index = '0;
    for (int e = WAIT_ENTRIES - 1; e >= 0; e--) begin
      if (free[e]) free_index = WAIT_INDEX_W'(e);
    end
  end

  assign o_full  = (valid_r == '1);
  assign o_empty = (valid_r == '0);

  // Fences at the publisher. Each vrf has at most one, because a fence is behind every entry of
  // its vrf, so the vrf of a done pulse names the entry.
  always_comb begin
    running_index = '0;
    for (int e = WAIT_ENTRIES - 1; e >= 0; e--) begin
      done_match[e] = running_r[e] && (entry_r[e].vrf == i_running_done_vrf);
      if (done_match[e]) running_index = WAIT_INDEX_W'(e);
    end
  end

  assign o_running_valid = |running_r;
  assign o_running_count = COUNT_W'($countones(running_r));
  assign o_running_tag = entry_r[running_index].tag;
  assign o_running_opcode = entry_r[running_index].opcode;

  // The entry under examination is left out of the next choice, because its outcome is only
  // seen at the next edge.
  always_comb begin
    for (int unsigned e = 0; e < WAIT_ENTRIES; e++) begin
      eligible[e] = valid_r[e] && !running_r[e] && !blocked_r[e] && (behind_r[e] == '0);
    end
    choosable = eligible;
    if (candidate_valid_r) choosable[candidate_index_r] = 1'b0;
  end

  // oldest choosable entry
  always_comb begin
    for (int unsigned e = 0; e < WAIT_ENTRIES; e++) begin
      tree_valid[0][e] = choosable[e];
      tree_index[0][e] = WAIT_INDEX_W'(e);
      tree_sequence[0][e] = sequence_r[e];
    end
    for (int unsigned l = 1; l <= LEVELS; l++) begin
      for (int unsigned n = 0; n < WAIT_ENTRIES; n++) begin
        tree_valid[l][n] = 1'b0;
        tree_index[l][n] = '0;
        tree_sequence[l][n] = '0;
      end
      for (int unsigned n = 0; n < (WAIT_ENTRIES >> l); n++) begin
        if (tree_valid[l-1][2*n] && (!tree_valid[l-1][2*n+1] || older(
                tree_sequence[l-1][2*n], tree_sequence[l-1][2*n+1]
            ))) begin
          tree_valid[l][n] = 1'b1;
          tree_index[l][n] = tree_index[l-1][2*n];
          tree_sequence[l][n] = tree_sequence[l-1][2*n];
        end else begin
          tree_valid[l][n] = tree_valid[l-1][2*n+1];
          tree_index[l][n] = tree_index[l-1][2*n+1];
          tree_sequence[l][n] = tree_sequence[l-1][2*n+1];
        end
      end
    end
    choice_valid = tree_valid[LEVELS][0];
    choice_index = tree_index[LEVELS][0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      candidate_valid_r <= 1'b0;
      candidate_index_r <= '0;
    end else begin
      candidate_valid_r <= choice_valid;
      candidate_index_r <= choice_index;
    end
  end

  // behind bits cannot be set again, so a chosen entry stays eligible unless examined
  assign o_candidate_valid = candidate_valid_r && eligible[candidate_index_r];
  assign o_candidate = entry_r[candidate_index_r];
  assign o_candidate_sequence = sequence_r[candidate_index_r];

  // entry state
  always_comb begin
    valid_nxt   = valid_r & ~leaving;
    running_nxt = running_r & ~leaving;
    blocked_nxt = blocked_r;
    if (i_candidate_run) running_nxt[candidate_index_r] = 1'b1;
    if (i_candidate_block) blocked_nxt[candidate_index_r] = 1'b1;
    if (i_unblock) blocked_nxt = '0;
    if (i_insert) begin
      valid_nxt[free_index]   = 1'b1;
      blocked_nxt[free_index] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      running_r <= '0;
      blocked_r <= '0;
      count_r   <= '0;
    end else begin
      valid_r   <= valid_nxt;
      running_r <= running_nxt;
      blocked_r <= blocked_nxt;
      count_r   <= count_r + COUNT_W'(i_insert) - COUNT_W'($countones(leaving));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < WAIT_ENTRIES; e++) begin
      behind_r[e] <= behind_r[e] & valid_r & ~leaving;
    end
    if (i_insert) begin
      entry_r[free_index] <= i_head;
      sequence_r[free_index] <= i_head_sequence;
      behind_r[free_index] <= head_behind;
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == COUNT_W'($countones(
      valid_r
  )));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(WAIT_ENTRIES));

  a_insert_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert |-> !o_full);

  a_outcome_of_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_candidate_remove || i_candidate_run || i_candidate_block) |-> o_candidate_valid);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_candidate_remove, i_candidate_run, i_candidate_block}
  ));

  a_done_names_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_running_done |-> $onehot(done_match));

  a_running_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (running_r & ~valid_r) == '0);

  a_done_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_running_done |-> o_running_valid);

  a_behind_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_insert |-> ((head_behind & ~valid_r) == '0)));

  for (genvar e = 0; e < WAIT_ENTRIES; e++) begin : g_entry_assertions
    a_behind_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[e] |-> ((behind_r[e] & ~valid_r & ~$past(
        leaving
    )) == '0));

    a_not_behind_itself :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[e] |-> !behind_r[e][e]);

    for (genvar f = e + 1; f < WAIT_ENTRIES; f++) begin : g_pair
      a_one_running_per_vrf :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        running_r[e] && running_r[f] |-> (entry_r[e].vrf != entry_r[f].vrf));
    end
  end
`endif

endmodule
