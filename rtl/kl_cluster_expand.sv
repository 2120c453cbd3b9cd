module kl_cluster_expand
  import kl_pkg::*;
#(
    localparam int unsigned LANES = 4,
    localparam int unsigned LANE_W = $clog2(LANES),
    localparam int unsigned ADDRESSES = 1 << STRIDE_BITS,
    localparam int unsigned POSITIONS = 2 * ADDRESSES,
    localparam int unsigned POSITION_W = $clog2(POSITIONS),
    localparam int unsigned POSITION_BEAT_W = POSITION_W - LANE_W,
    localparam int unsigned CHILD_BEAT_W = STRIDE_BITS - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // accepted load writes
    input logic                            i_clear,
    input logic                            i_position_write,
    input logic      [POSITION_BEAT_W-1:0] i_position_beat,
    input logic      [          LANES-1:0] i_position_mask,
    input logic      [          LANES-1:0] i_position_present,
    input result_t   [          LANES-1:0] i_position_result,
    input logic                            i_child_write,
    input logic      [   CHILD_BEAT_W-1:0] i_child_beat,
    input logic      [          LANES-1:0] i_child_mask,
    input logic      [          LANES-1:0] i_child_present,
    input node_ptr_t [          LANES-1:0] i_child_node,

    // walk over the addresses, one entry item per run
    input  logic        i_start,
    output logic        o_busy,
    output logic        o_item_valid,
    output logic        o_item_pair,
    output walk_entry_t o_item_low,
    output walk_entry_t o_item_high,
    output logic        o_corrected,
    output logic        o_error
);

  localparam int unsigned REL_LENGTH_W = unsigned'($bits(walk_leaf_t)) - RESULT_W;
  localparam int unsigned RESULT_BEATS = POSITIONS / LANES;
  localparam int unsigned CHILD_BEATS = ADDRESSES / LANES;
  localparam logic [REL_LENGTH_W-1:0] FULL_LENGTH = REL_LENGTH_W'(STRIDE_BITS);
  localparam logic [STRIDE_BITS-1:0] LAST_ADDRESS = STRIDE_BITS'(ADDRESSES - 1);

  // presence of prefixes and children
  logic [POSITIONS-1:0] present_r;
  logic [POSITIONS-1:0] present_nxt;
  logic [ADDRESSES-1:0] child_present_r;
  logic [ADDRESSES-1:0] child_present_nxt;

  always_comb begin
    present_nxt = present_r;
    child_present_nxt = child_present_r;
    if (i_clear) begin
      present_nxt = '0;
      child_present_nxt = '0;
    end
    for (int unsigned k = 0; k < LANES; k++) begin
      if (i_position_write && i_position_mask[k]) begin
        present_nxt[{i_position_beat, LANE_W'(k)}] = i_position_present[k];
      end
      if (i_child_write && i_child_mask[k]) begin
        child_present_nxt[{i_child_beat, LANE_W'(k)}] = i_child_present[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
      child_present_r <= '0;
    end else begin
      present_r <= present_nxt;
      child_present_r <= child_present_nxt;
    end
  end

  // address issue
  logic issue_active_r;
  logic issue_active_nxt;
  logic [STRIDE_BITS-1:0] issue_address_r;
  logic [STRIDE_BITS-1:0] issue_address_nxt;
  logic issue;
  logic [POSITION_W-1:0] issue_chain;
  logic [STRIDE_BITS:1] issue_hit;
  logic [REL_LENGTH_W-1:0] issue_length;
  logic [POSITION_W-1:0] issue_position;
  logic issue_child;

  assign issue = issue_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_active_r  <= 1'b0;
      issue_address_r <= '0;
    end else begin
      issue_active_r  <= issue_active_nxt;
      issue_address_r <= issue_address_nxt;
    end
  end

  always_comb begin
    issue_active_nxt  = issue_active_r;
    issue_address_nxt = issue_address_r;
    if (i_start) begin
      issue_active_nxt  = 1'b1;
      issue_address_nxt = '0;
    end else if (issue) begin
      issue_active_nxt  = (issue_address_r != LAST_ADDRESS);
      issue_address_nxt = issue_address_r + STRIDE_BITS'(1'b1);
    end
  end

  // position of length len covering address a is {1, a} >> (8 - len)
  assign issue_chain = {1'b1, issue_address_r};

  for (genvar len = 1; len <= STRIDE_BITS; len++) begin : g_hit
    assign issue_hit[len] = present_r[issue_chain>>(STRIDE_BITS-len)];
  end

  always_comb begin
    issue_length = '0;
    for (int unsigned len = 1; len <= STRIDE_BITS; len++) begin
      if (issue_hit[len]) issue_length = REL_LENGTH_W'(len);
    end
  end

  assign issue_position = issue_chain >> (FULL_LENGTH - issue_length);
  assign issue_child = child_present_r[issue_address_r];

  // result memory, one line per beat of four positions
  logic result_ram_en;
  logic [POSITION_BEAT_W-1:0] result_ram_addr;
  logic [LANES*RESULT_W-1:0] result_ram_rdata;
  logic [LANES-1:0] result_ram_corrected;
  logic [LANES-1:0] result_ram_uncorrectable;

  assign result_ram_en = i_position_write || (issue && (issue_length != '0));
  assign result_ram_addr = i_position_write ? i_position_beat : issue_position[POSITION_W-1:LANE_W];

  kl_ram #(
      .DEPTH (RESULT_BEATS),
      .WORDS (LANES),
      .WORD_W(RESULT_W)
  ) u_result_ram (
      .i_clk          (i_clk),
      .i_en           (result_ram_en),
      .i_we           (i_position_write),
      .i_addr         (result_ram_addr),
      .i_wdata        ((LANES * RESULT_W)'(i_position_result)),
      .i_wmask        (i_position_mask),
      .i_poison       ('0),
      .o_rdata        (result_ram_rdata),
      .o_corrected    (result_ram_corrected),
      .o_uncorrectable(result_ram_uncorrectable)
  );

  // child memory, one line per beat of four addresses
  logic child_ram_en;
  logic [CHILD_BEAT_W-1:0] child_ram_addr;
  logic [LANES*NODE_PTR_W-1:0] child_ram_rdata;
  logic [LANES-1:0] child_ram_corrected;
  logic [LANES-1:0] child_ram_uncorrectable;

  assign child_ram_en   = i_child_write || (issue && issue_child);
  assign child_ram_addr = i_child_write ? i_child_beat : issue_address_r[STRIDE_BITS-1:LANE_W];

  kl_ram #(
      .DEPTH (CHILD_BEATS),
      .WORDS (LANES),
      .WORD_W(NODE_PTR_W)
  ) u_child_ram (
      .i_clk          (i_clk),
      .i_en           (child_ram_en),
      .i_we           (i_child_write),
      .i_addr         (child_ram_addr),
      .i_wdata        ((LANES * NODE_PTR_W)'(i_child_node)),
      .i_wmask        (i_child_mask),
      .i_poison       ('0),
      .o_rdata        (child_ram_rdata),
      .o_corrected    (child_ram_corrected),
      .o_uncorrectable(child_ram_uncorrectable)
  );

  result_t   result_ram_word[LANES];
  node_ptr_t child_ram_word [LANES];

  for (genvar k = 0; k < LANES; k++) begin : g_lane
    assign result_ram_word[k] = result_t'(result_ram_rdata[RESULT_W*k+:RESULT_W]);
    assign child_ram_word[k]  = node_ptr_t'(child_ram_rdata[NODE_PTR_W*k+:NODE_PTR_W]);
  end

  // read pipeline, matching the two-edge read of the memories
  logic fetch_valid_r;
  logic [STRIDE_BITS-1:0] fetch_address_r;
  logic [REL_LENGTH_W-1:0] fetch_length_r;
  logic [LANE_W-1:0] fetch_lane_r;
  logic fetch_child_r;
  logic decode_valid_r;
  logic [STRIDE_BITS-1:0] decode_address_r;
  logic [REL_LENGTH_W-1:0] decode_length_r;
  logic [LANE_W-1:0] decode_lane_r;
  logic decode_child_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r  <= 1'b0;
      decode_valid_r <= 1'b0;
    end else begin
      fetch_valid_r  <= issue;
      decode_valid_r <= fetch_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_address_r  <= issue_address_r;
    fetch_length_r   <= issue_length;
    fetch_lane_r     <= issue_position[LANE_W-1:0];
    fetch_child_r    <= issue_child;
    decode_address_r <= fetch_address_r;
    decode_length_r  <= fetch_length_r;
    decode_lane_r    <= fetch_lane_r;
    decode_child_r   <= fetch_child_r;
  end

  // expanded address
  logic decode_corrected;
  logic decode_error;
  logic expanded_valid_r;
  logic [STRIDE_BITS-1:0] expanded_address_r;
  logic expanded_leaf_valid_r;
  walk_leaf_t expanded_leaf_r;
  logic expanded_child_valid_r;
  node_ptr_t expanded_child_r;

  assign decode_corrected = decode_valid_r &&
      (((decode_length_r != '0) && result_ram_corrected[decode_lane_r]) ||
       (decode_child_r && child_ram_corrected[decode_address_r[LANE_W-1:0]]));
  assign decode_error = decode_valid_r &&
      (((decode_length_r != '0) && result_ram_uncorrectable[decode_lane_r]) ||
       (decode_child_r && child_ram_uncorrectable[decode_address_r[LANE_W-1:0]]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expanded_valid_r <= 1'b0;
    end else begin
      expanded_valid_r <= decode_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    expanded_address_r <= decode_address_r;
    expanded_leaf_valid_r <= (decode_length_r != '0);
    expanded_leaf_r.result <= result_ram_word[decode_lane_r];
    expanded_leaf_r.rel_length <= decode_length_r;
    expanded_child_valid_r <= decode_child_r;
    expanded_child_r <= child_ram_word[decode_address_r[LANE_W-1:0]];
  end

  // run boundaries
  logic previous_leaf_valid_r;
  walk_leaf_t previous_leaf_r;
  logic previous_child_r;
  logic run_start;
  logic attached;
  logic item_valid_nxt;
  walk_entry_t item_low_nxt;
  walk_entry_t item_high_nxt;

  always_ff @(posedge i_clk) begin
    if (expanded_valid_r) begin
      previous_leaf_valid_r <= expanded_leaf_valid_r;
      previous_leaf_r <= expanded_leaf_r;
      previous_child_r <= expanded_child_valid_r;
    end
  end

  // a full-length leaf over a child goes to the child's header, so it takes no entry here
  assign attached = expanded_child_valid_r && expanded_leaf_valid_r &&
      (expanded_leaf_r.rel_length != FULL_LENGTH);
  assign run_start = (expanded_address_r == '0) || expanded_child_valid_r || previous_child_r ||
      (expanded_leaf_valid_r != previous_leaf_valid_r) ||
      (expanded_leaf_valid_r && (expanded_leaf_r != previous_leaf_r));

  always_comb begin
    item_valid_nxt = expanded_valid_r && run_start &&
        (expanded_child_valid_r || expanded_leaf_valid_r || (expanded_address_r != '0));
    item_low_nxt.boundary = expanded_address_r;
    item_low_nxt.kind = ENTRY_NO_MATCH;
    item_low_nxt.payload = '0;
    item_high_nxt.boundary = expanded_address_r;
    item_high_nxt.kind = ENTRY_CHILD;
    item_high_nxt.payload = expanded_child_r;
    if (expanded_child_valid_r) begin
      if (attached) begin
        item_low_nxt.kind = ENTRY_ATTACHED;
        item_low_nxt.payload = expanded_leaf_r;
      end else begin
        item_low_nxt.kind = ENTRY_CHILD;
        item_low_nxt.payload = expanded_child_r;
      end
    end else if (expanded_leaf_valid_r) begin
      item_low_nxt.kind = ENTRY_LEAF;
      item_low_nxt.payload = expanded_leaf_r;
    end
  end

  logic item_valid_r;
  logic item_pair_r;
  walk_entry_t item_low_r;
  walk_entry_t item_high_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_valid_r <= 1'b0;
    end else begin
      item_valid_r <= item_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    item_pair_r <= attached;
    item_low_r  <= item_low_nxt;
    item_high_r <= item_high_nxt;
  end

  assign o_busy = issue_active_r || fetch_valid_r || decode_valid_r || expanded_valid_r ||
      item_valid_r;
  assign o_item_valid = item_valid_r;
  assign o_item_pair = item_pair_r;
  assign o_item_low = item_low_r;
  assign o_item_high = item_high_r;
  assign o_corrected = decode_corrected;
  assign o_error = decode_error;

  // assertions
`ifndef SYNTHESIS
  // the memories are written only while no walk is running
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_position_write || i_child_write || i_clear) |-> !o_busy);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  // every address once, in order
  a_expand_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expanded_valid_r && (expanded_address_r != '0) |-> $past(
      expanded_valid_r
  ) && ($past(
      expanded_address_r
  ) == expanded_address_r - 1'b1));

  a_first_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expanded_valid_r && !$past(
      expanded_valid_r
  ) |-> (expanded_address_r == '0));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_clear, i_position_write, i_child_write, i_start, o_busy, o_item_valid}
  ));

  a_item_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_item_valid |-> !$isunknown(
      {o_item_pair, o_item_low.boundary, o_item_low.kind}
  ));
`endif

endmodule
