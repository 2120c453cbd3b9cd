module kl_epoch_tracker
  import kl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // admission and release
    output epoch_t o_epoch,
    input  logic   i_admit,
    input  logic   i_release,
    input  epoch_t i_release_epoch,

    // publication
    input logic i_flip,

    // grace periods
    output logic   [NUM_EPOCHS-1:0] o_live,
    output epoch_t                  o_oldest,
    output logic                    o_drain_valid,
    output epoch_t                  o_drain_epoch
);

  localparam int unsigned COUNT_W = $clog2(CB_DEPTH + 1);
  localparam logic [COUNT_W-1:0] COUNT_LIMIT = COUNT_W'(CB_DEPTH);

  logic [COUNT_W-1:0] count_r[NUM_EPOCHS];
  logic [COUNT_W-1:0] count_nxt[NUM_EPOCHS];
  epoch_t current_r;
  epoch_t current_nxt;
  epoch_t drain_epoch_r;
  epoch_t drain_epoch_nxt;
  logic pending_r;
  logic pending_nxt;
  epoch_t next_epoch;
  logic advance;
  logic drain;
  epoch_t drain_span;
  epoch_t oldest;
  epoch_t live_span;

  // in-flight counts
  always_comb begin
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      count_nxt[e] = count_r[e];
      if (i_admit && (current_r == epoch_t'(e)) &&
          !(i_release && (i_release_epoch == epoch_t'(e)))) begin
        count_nxt[e] = count_r[e] + 1'b1;
      end else if (i_release && (i_release_epoch == epoch_t'(e)) &&
                   !(i_admit && (current_r == epoch_t'(e)))) begin
        count_nxt[e] = count_r[e] - 1'b1;
      end
    end
  end

  // Advance only into an epoch whose count is zero. Every epoch outside the window from
  // drain_epoch_r to current_r has a zero count. When the window holds all four epochs, the next
  // epoch is drain_epoch_r, and its drain is reported at the same edge.
  assign next_epoch = current_r + 1'b1;
  assign advance = (pending_r || i_flip) && (count_r[next_epoch] == '0);
  assign current_nxt = advance ? next_epoch : current_r;
  assign pending_nxt = (pending_r || i_flip) && !advance;

  // drain reports, oldest first
  assign drain = (drain_epoch_r != current_r) && (count_r[drain_epoch_r] == '0);
  assign drain_epoch_nxt = drain ? drain_epoch_r + 1'b1 : drain_epoch_r;

  // oldest epoch still in flight
  assign drain_span = current_r - drain_epoch_r;

  always_comb begin
    oldest = current_r;
    for (int unsigned k = NUM_EPOCHS; k > 0; k--) begin
      if ((epoch_t'(k - 1) <= drain_span) && (count_r[drain_epoch_r+epoch_t'(k-1)] != '0)) begin
        oldest = drain_epoch_r + epoch_t'(k - 1);
      end
    end
  end

  // live window
  assign live_span = current_r - oldest;

  always_comb begin
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      o_live[e] = (epoch_t'(e) - oldest) <= live_span;
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        count_r[e] <= '0;
      end
      current_r <= '0;
      drain_epoch_r <= '0;
      pending_r <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
        count_r[e] <= count_nxt[e];
      end
      current_r <= current_nxt;
      drain_epoch_r <= drain_epoch_nxt;
      pending_r <= pending_nxt;
    end
  end

  assign o_epoch = current_r;
  assign o_oldest = oldest;
  assign o_drain_valid = drain;
  assign o_drain_epoch = drain_epoch_r;

  // assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_admit && !(i_release && (i_release_epoch == current_r))) |->
      (count_r[current_r] < COUNT_LIMIT));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> (count_r[i_release_epoch] != '0));

  a_release_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_live[i_release_epoch]);

  a_advance_into_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    advance |-> ((count_r[next_epoch] == '0) && ((next_epoch != drain_epoch_r) || drain)));

  a_epoch_steps_by_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (current_nxt != current_r) |-> (current_nxt == next_epoch));

  a_pending_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pending_r && (count_r[next_epoch] == '0)) |-> !pending_nxt);

  a_drain_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_valid |-> ((count_r[o_drain_epoch] == '0) && (o_drain_epoch != current_r)));

  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_epoch_assertions
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[e] <= COUNT_LIMIT);

    a_outside_window_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((epoch_t'(e) - drain_epoch_r) > drain_span) |-> (count_r[e] == '0));

    a_live_covers_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r[e] != '0) |-> o_live[e]);
  end
`endif

endmodule
