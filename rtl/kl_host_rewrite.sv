module kl_host_rewrite
  import kl_pkg::*;
  import kl_host_pkg::*;
#(
    parameter int unsigned REWRITES = 32,
    parameter int unsigned GENERATION_BITS = GENERATION_W,
    parameter int unsigned QUERIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_active,
    input logic [INIT_INDEX_W-1:0] i_init_index,

    input  logic          i_push_valid,
    input  host_rewrite_t i_push,
    output logic          o_push_space,

    output logic          o_job_valid,
    input  logic          i_job_ready,
    output host_rewrite_t o_job,

    input logic                      i_flip_valid,
    input logic   [       VRF_W-1:0] i_flip_vrf,
    input logic   [GENERATION_W-1:0] i_flip_generation,
    input epoch_t                    i_epoch,
    input logic                      i_drain_valid,
    input epoch_t                    i_drain_epoch,

    input  logic [QUERIES-1:0][VRF_W-1:0] i_owed_vrf,
    output logic [QUERIES-1:0]            o_owed,

    output logic       o_empty,
    output ecc_event_t o_ecc
);

  localparam int unsigned POINTER_W = $clog2(REWRITES);
  localparam int unsigned COUNT_W = $clog2(REWRITES + 1);
  localparam int unsigned VRF_LINES = NUM_VRF;

  typedef struct packed {
    host_rewrite_t rewrite;
    logic published;
    flip_sequence_t stamp;
  } queued_t;

  typedef enum logic [1:0] {
    EXAMINE_IDLE,
    EXAMINE_WAIT,
    EXAMINE_DECIDE
  } examine_e;

  function automatic logic sequence_reached(flip_sequence_t a, flip_sequence_t b);
    flip_sequence_t difference;
    difference = a - b;
    return !difference[FLIP_SEQUENCE_W-1];
  endfunction

  // flips, and the last flip of each epoch, so a drain report names the flips it covers
  flip_sequence_t flip_sequence_r;
  flip_sequence_t drained_sequence_r;
  flip_sequence_t [NUM_EPOCHS-1:0] epoch_sequence_r;
  logic flip_counted;
  logic drain_advances;
  epoch_t epoch_r;

  // A release returns its vrf to generation 0 and is no epoch flip. Counting it would stamp the
  // rewrites examined after it with a flip whose epoch closes only at the next epoch flip, which
  // may never come while a request waits for one of those rewrites.
  assign flip_counted = i_flip_valid && (i_flip_generation != '0);

  // An epoch without a counted flip reports an older sequence, which must not move the mark back.
  assign drain_advances = i_drain_valid &&
      sequence_reached(epoch_sequence_r[i_drain_epoch], drained_sequence_r);

  // An epoch can close without a flip, so each epoch starts with the flips seen before it, and a
  // drain of an epoch without flips never reports an older count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flip_sequence_r <= '0;
      drained_sequence_r <= '0;
      epoch_sequence_r <= '0;
      epoch_r <= '0;
    end else begin
      epoch_r <= i_epoch;
      if (i_epoch != epoch_r) epoch_sequence_r[i_epoch] <= flip_sequence_r;
      if (flip_counted) begin
        flip_sequence_r <= flip_sequence_r + 1'b1;
        epoch_sequence_r[i_epoch] <= flip_sequence_r + 1'b1;
      end
      if (drain_advances) drained_sequence_r <= epoch_sequence_r[i_drain_epoch];
    end
  end

  // published generation of every vrf
  logic generation_init;
  logic examine_read;
  logic generation_en;
  logic generation_we;
  logic [$clog2(VRF_LINES)-1:0] generation_addr;
  logic [GENERATION_W-1:0] generation_wdata;
  logic [GENERATION_W-1:0] generation_rdata;
  logic generation_corrected;
  logic generation_uncorrectable;
  logic generation_read_r;
  logic generation_return_r;
  logic [$clog2(VRF_LINES)-1:0] generation_line_read_r;
  logic [$clog2(VRF_LINES)-1:0] generation_line_return_r;

  queued_t [REWRITES-1:0] queue_r;
  logic [REWRITES-1:0] occupied_r;
  logic [POINTER_W-1:0] head_r;
  logic [POINTER_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  examine_e examine_r;
  queued_t head;

  assign head = queue_r[head_r];
  assign generation_init = i_init_active && (32'(i_init_index) < VRF_LINES);
  assign examine_read = !generation_init && !i_flip_valid && (examine_r == EXAMINE_IDLE) &&
      (count_r != '0);

  always_comb begin
    generation_en = generation_init || i_flip_valid || examine_read;
    generation_we = generation_init || i_flip_valid;
    generation_addr = head.rewrite.vrf;
    generation_wdata = i_flip_generation;
    if (generation_init) begin
      generation_addr  = i_init_index[$clog2(VRF_LINES)-1:0];
      generation_wdata = '0;
    end else if (i_flip_valid) begin
      generation_addr = i_flip_vrf;
    end
  end

  kl_ram #(
      .DEPTH (VRF_LINES),
      .WORDS (1),
      .WORD_W(GENERATION_W)
  ) u_generation_ram (
      .i_clk          (i_clk),
      .i_en           (generation_en),
      .i_we           (generation_we),
      .i_addr         (generation_addr),
      .i_wdata        (generation_wdata),
      .i_wmask        (1'b1),
      .i_poison       (1'b0),
      .o_rdata        (generation_rdata),
      .o_corrected    (generation_corrected),
      .o_uncorrectable(generation_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    generation_read_r <= generation_en && !generation_we;
    generation_return_r <= generation_read_r;
    generation_line_read_r <= generation_addr;
    generation_line_return_r <= generation_line_read_r;
    if (!i_rst_n) begin
      generation_read_r   <= 1'b0;
      generation_return_r <= 1'b0;
    end
  end

  // The head is examined once per pass: a rewrite whose generation is published and whose grace
  // period has passed is offered, any other goes back to the tail. Rewrites of different vrfs are
  // published in any order, so none waits behind another.
  logic published;
  flip_sequence_t stamp;
  logic ready;
  logic offer;
  logic rotate;
  logic pop;
  queued_t rotated;

  always_comb begin
    published = head.published || (!generation_uncorrectable && generation_reached(
                                   generation_rdata, head.rewrite.generation, GENERATION_BITS));
    stamp = head.published ? head.stamp : flip_sequence_r;
    ready = published && sequence_reached(drained_sequence_r, stamp);
    offer = (examine_r == EXAMINE_DECIDE) && ready;
    rotate = (examine_r == EXAMINE_DECIDE) && !ready && !i_push_valid;
    pop = (offer && i_job_ready) || rotate;
    rotated = head;
    rotated.published = published;
    rotated.stamp = stamp;
  end

  assign o_job_valid = offer;
  assign o_job = head.rewrite;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      examine_r <= EXAMINE_IDLE;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
    end else begin
      case (examine_r)
        EXAMINE_IDLE: if (examine_read) examine_r <= EXAMINE_WAIT;
        EXAMINE_WAIT: examine_r <= EXAMINE_DECIDE;
        EXAMINE_DECIDE: if (pop) examine_r <= EXAMINE_IDLE;
        default: examine_r <= EXAMINE_IDLE;
      endcase
      if (pop) head_r <= head_r + 1'b1;
      if (i_push_valid || rotate) tail_r <= tail_r + 1'b1;
      count_r <= count_r + COUNT_W'(i_push_valid) - COUNT_W'(offer && i_job_ready);
    end
  end

  // occupied places, a rotated head leaving one place and taking another
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r <= '0;
    end else begin
      if (pop) occupied_r[head_r] <= 1'b0;
      if (i_push_valid || rotate) occupied_r[tail_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_valid) begin
      queue_r[tail_r] <= '{rewrite: i_push, published: 1'b0, stamp: '0};
    end else if (rotate) begin
      queue_r[tail_r] <= rotated;
    end

    // an offered rewrite keeps the stamp it was offered with
    if (offer && !head.published) begin
      queue_r[head_r].published <= 1'b1;
      queue_r[head_r].stamp <= stamp;
    end
  end

  // rewrites still owed to each vrf asked about
  always_comb begin
    o_owed = '0;
    for (int unsigned q = 0; q < QUERIES; q++) begin
      for (int unsigned k = 0; k < REWRITES; k++) begin
        o_owed[q] |= occupied_r[k] && (queue_r[k].rewrite.vrf == i_owed_vrf[q]);
      end
    end
  end

  assign o_push_space = 32'(count_r) + 2 <= REWRITES;
  assign o_empty = count_r == '0;

  assign o_ecc = '{
          lookup: 1'b0,
          corrected: generation_return_r && generation_corrected,
          uncorrectable: generation_return_r && generation_uncorrectable,
          memory: MEM_HOST_GENERATION,
          line: 24'(generation_line_return_r)
      };

  // assertions
`ifndef SYNTHESIS
  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid |-> 32'(count_r) < REWRITES);

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= REWRITES);

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));

  a_occupied_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(occupied_r) == 32'(count_r));

  a_examine_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(examine_r));

  a_no_flip_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_active |-> !i_flip_valid);
`endif

endmodule
