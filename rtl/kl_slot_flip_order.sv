module kl_slot_flip_order
  import kl_pkg::*;
  import kl_slot_pkg::*;
#(
    parameter int unsigned FLIP_DEPTH = 4,
    parameter int unsigned WRITE_CAPACITY = 88,
    localparam int unsigned GROUPS = 2 * FLIP_DEPTH,
    localparam int unsigned GROUP_W = $clog2(GROUPS),
    localparam int unsigned PENDING_W = $clog2(WRITE_CAPACITY + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOT_W-1:0] i_slot,
    input logic i_init_active,

    // flip requests
    input  logic             i_flip_req_valid,
    output logic             o_flip_req_ready,
    input  logic [VRF_W-1:0] i_flip_req_vrf,

    // writes entering and leaving the queues
    input  logic [ PENDING_W-1:0]              i_accepted_writes,
    output logic [   GROUP_W-1:0]              o_open_group,
    input  logic [SLOT_LANES-1:0]              i_write_pop,
    input  logic [SLOT_LANES-1:0][GROUP_W-1:0] i_write_pop_group,

    // flips to the root stage and the epoch tracker
    output logic             o_flip_valid,
    output logic [VRF_W-1:0] o_flip_vrf
);

  localparam int unsigned FLIP_INDEX_W = $clog2(FLIP_DEPTH);
  localparam int unsigned FLIP_COUNT_W = $clog2(FLIP_DEPTH + 1);
  localparam logic [FLIP_COUNT_W-1:0] FLIP_FULL = FLIP_COUNT_W'(FLIP_DEPTH);
  localparam logic [SLOT_W-1:0] FLIP_DECIDE_SLOT = write_slot(OFFSET_DESCRIPTOR) - SLOT_W'(32'd1);

  if (FLIP_DEPTH < 2 || (FLIP_DEPTH & (FLIP_DEPTH - 1)) != 0) begin : g_depth_check
    $error("FLIP_DEPTH must be a power of two of at least 2");
  end

  logic [VRF_W-1:0] vrf_r[FLIP_DEPTH];
  logic [GROUP_W-1:0] group_r[FLIP_DEPTH];
  logic [FLIP_INDEX_W-1:0] head_r;
  logic [FLIP_INDEX_W-1:0] tail_r;
  logic [FLIP_COUNT_W-1:0] count_r;
  logic [FLIP_COUNT_W-1:0] count_nxt;
  logic [GROUP_W-1:0] open_group_r;
  logic [GROUP_W-1:0] head_group;
  logic [PENDING_W-1:0] pending_r[GROUPS];
  logic [PENDING_W-1:0] pending_nxt[GROUPS];
  logic [PENDING_W-1:0] group_pops[GROUPS];
  logic accept;
  logic release_flip;
  logic flip_valid_r;
  logic [VRF_W-1:0] flip_vrf_r;

  assign o_flip_req_ready = i_rst_n && (count_r != FLIP_FULL);
  assign accept = i_flip_req_valid && o_flip_req_ready;
  assign head_group = group_r[head_r];
  assign o_open_group = open_group_r;

  // Writes accepted at the edge that takes a flip belong to that flip's group. The head flip goes
  // out in the descriptor slot once its group is empty, counting the writes that leave the queues
  // at the same edge, because those reach their memories together with the flip.
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_pops[g] = '0;
      for (int unsigned l = 0; l < SLOT_LANES; l++) begin
        if (i_write_pop[l] && (i_write_pop_group[l] == GROUP_W'(g))) begin
          group_pops[g] = group_pops[g] + 1'b1;
        end
      end
      pending_nxt[g] = pending_r[g] - group_pops[g];
      if (open_group_r == GROUP_W'(g)) pending_nxt[g] = pending_nxt[g] + i_accepted_writes;
    end
    release_flip = (i_slot == FLIP_DECIDE_SLOT) && (count_r != '0) && !i_init_active &&
        (pending_r[head_group] == group_pops[head_group]);
    count_nxt = count_r + FLIP_COUNT_W'(accept) - FLIP_COUNT_W'(release_flip);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      open_group_r <= '0;
      for (int unsigned g = 0; g < GROUPS; g++) pending_r[g] <= '0;
      flip_valid_r <= 1'b0;
    end else begin
      head_r <= head_r + FLIP_INDEX_W'(release_flip);
      tail_r <= tail_r + FLIP_INDEX_W'(accept);
      count_r <= count_nxt;
      open_group_r <= open_group_r + GROUP_W'(accept);
      for (int unsigned g = 0; g < GROUPS; g++) pending_r[g] <= pending_nxt[g];
      flip_valid_r <= release_flip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      vrf_r[tail_r]   <= i_flip_req_vrf;
      group_r[tail_r] <= open_group_r;
    end
    if (release_flip) flip_vrf_r <= vrf_r[head_r];
  end

  assign o_flip_valid = flip_valid_r;
  assign o_flip_vrf   = flip_vrf_r;

  // assertions
`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flip_req_valid && !o_flip_req_ready |=> i_flip_req_valid && $stable(
      i_flip_req_vrf
  ));

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> count_r != FLIP_FULL);

  a_queue_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_flip |-> count_r != '0);

  a_flip_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flip_valid |-> (i_slot == write_slot(
      OFFSET_DESCRIPTOR
  )) && !i_init_active);

  a_head_group_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != '0 |-> head_group != open_group_r);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_assertions
    a_group_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) group_pops[g] <= pending_r[g]);

    a_group_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pending_r[g]) <= WRITE_CAPACITY);
  end
`endif

endmodule
