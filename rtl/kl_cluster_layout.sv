module kl_cluster_layout
  import kl_pkg::*;
#(
    localparam int unsigned ADDRESSES = 1 << STRIDE_BITS,
    localparam int unsigned LAYOUT_LINES = ENTRIES_PER_LINE,
    localparam int unsigned LAYOUT_ADDR_W = $clog2(LAYOUT_LINES),
    localparam int unsigned RUN_COUNT_W = $clog2(ADDRESSES + 1),
    localparam int unsigned PACKED_COUNT_W = $clog2(2 * ADDRESSES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // runs in address order
    input logic        i_start,
    input logic        i_item_valid,
    input logic        i_item_pair,
    input walk_entry_t i_item_low,
    input walk_entry_t i_item_high,

    // totals of the cluster
    output logic [   RUN_COUNT_W-1:0]                  o_runs,
    output logic [PACKED_COUNT_W-1:0]                  o_packed_entries,
    output logic [  LAYOUT_LINES-1:0]                  o_leaf_lines,
    output logic [  LAYOUT_LINES-1:0][STRIDE_BITS-1:0] o_first_boundary,
    output logic                                       o_overflow,

    // emission reads, data in the second cycle after the request
    input  logic                                i_read,
    input  logic                                i_read_packed,
    input  logic            [LAYOUT_ADDR_W-1:0] i_read_line,
    output logic            [   RUN_LINE_W-1:0] o_run_data,
    output walk_leaf_line_t                     o_leaf_data,
    output logic                                o_run_corrected,
    output logic                                o_run_error,
    output logic                                o_leaf_corrected,
    output logic                                o_leaf_error
);

  localparam int unsigned LINE_SLOT_W = $clog2(ENTRIES_PER_LINE);
  localparam int unsigned PACKED_SLOT_W = $clog2(ENTRIES_PER_LINE + 1);
  localparam int unsigned ENTRY_KIND_W = $bits(entry_kind_e);
  localparam logic [RUN_COUNT_W-1:0] RUN_LIMIT = RUN_COUNT_W'(LAYOUT_LINES * ENTRIES_PER_LINE);

  // counts
  logic [RUN_COUNT_W-1:0] run_count_r;
  logic [RUN_COUNT_W-1:0] run_count_nxt;
  logic [PACKED_COUNT_W-1:0] packed_count_r;
  logic [PACKED_COUNT_W-1:0] packed_count_nxt;
  logic [LAYOUT_LINES-1:0] leaf_lines_r;
  logic [LAYOUT_LINES-1:0] leaf_lines_nxt;
  logic overflow_r;
  logic overflow_nxt;
  logic [PACKED_SLOT_W-1:0] item_size;
  logic [LAYOUT_ADDR_W-1:0] fence_line;
  logic [LINE_SLOT_W-1:0] fence_slot;
  logic fence_fits;
  logic [PACKED_COUNT_W-1:0] packed_end;
  logic packed_fits;

  assign item_size   = i_item_pair ? PACKED_SLOT_W'(2'd2) : PACKED_SLOT_W'(1'b1);
  assign fence_line  = run_count_r[LINE_SLOT_W+:LAYOUT_ADDR_W];
  assign fence_slot  = run_count_r[LINE_SLOT_W-1:0];
  assign fence_fits  = (run_count_r < RUN_LIMIT);
  assign packed_end  = packed_count_r + PACKED_COUNT_W'(item_size);
  assign packed_fits = (packed_end <= PACKED_COUNT_W'(ENTRIES_PER_LINE));

  always_comb begin
    run_count_nxt = run_count_r;
    packed_count_nxt = packed_count_r;
    leaf_lines_nxt = leaf_lines_r;
    overflow_nxt = overflow_r;
    if (i_start) begin
      run_count_nxt = '0;
      packed_count_nxt = '0;
      leaf_lines_nxt = '0;
      overflow_nxt = 1'b0;
    end else if (i_item_valid) begin
      packed_count_nxt = packed_end;
      if (fence_fits) begin
        run_count_nxt = run_count_r + RUN_COUNT_W'(1'b1);
        if (i_item_pair) leaf_lines_nxt[fence_line] = 1'b1;
      end else begin
        overflow_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_count_r <= '0;
      packed_count_r <= '0;
      leaf_lines_r <= '0;
      overflow_r <= 1'b0;
    end else begin
      run_count_r <= run_count_nxt;
      packed_count_r <= packed_count_nxt;
      leaf_lines_r <= leaf_lines_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  // fence layout: run r is entry r mod 16 of run line r / 16, a child with a shorter match is
  // one child-with-leaf entry and its leaf goes to the same slot of the leaf line
  logic fence_write;
  logic leaf_write;
  walk_entry_t fence_entry;
  logic [LAYOUT_LINES-1:0][STRIDE_BITS-1:0] first_boundary_r;

  assign fence_write = i_item_valid && fence_fits;
  assign leaf_write  = fence_write && i_item_pair;

  always_comb begin
    fence_entry = i_item_low;
    if (i_item_pair) begin
      fence_entry.kind = ENTRY_CHILD_LEAF;
      fence_entry.payload = i_item_high.payload;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fence_write && (fence_slot == '0)) first_boundary_r[fence_line] <= i_item_low.boundary;
  end

  // packed layout of a quarter, half or line node, an attached entry below each child with a
  // shorter match, written while the entries fit one line
  logic packed_write;
  logic [PACKED_SLOT_W-1:0] packed_slot;
  logic [RUN_LINE_W-1:0] packed_wdata;
  logic [ENTRIES_PER_LINE-1:0] packed_wmask;

  assign packed_write = i_item_valid && packed_fits;
  assign packed_slot  = PACKED_SLOT_W'(packed_count_r);

  for (genvar s = 0; s < ENTRIES_PER_LINE; s++) begin : g_packed_slot
    localparam logic [PACKED_SLOT_W-1:0] SLOT = PACKED_SLOT_W'(s);

    assign packed_wdata[WALK_ENTRY_W*s+:WALK_ENTRY_W] = (i_item_pair && (SLOT != packed_slot)) ?
        i_item_high : i_item_low;
    assign packed_wmask[s] = (SLOT >= packed_slot) && (SLOT < packed_slot + item_size);
  end

  // read pipeline, matching the two-edge read of the memories
  logic fetch_packed_r;
  logic [LAYOUT_ADDR_W-1:0] fetch_line_r;
  logic decode_packed_r;
  logic [LAYOUT_ADDR_W-1:0] decode_line_r;

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      fetch_packed_r <= i_read_packed;
      fetch_line_r   <= i_read_line;
    end
    decode_packed_r <= fetch_packed_r;
    decode_line_r   <= fetch_line_r;
  end

  // memories
  logic fence_ram_en;
  logic [LAYOUT_ADDR_W-1:0] fence_ram_addr;
  logic [RUN_LINE_W-1:0] fence_ram_rdata;
  logic [ENTRIES_PER_LINE-1:0] fence_ram_corrected;
  logic [ENTRIES_PER_LINE-1:0] fence_ram_uncorrectable;
  logic leaf_ram_en;
  logic [LEAF_LINE_W-1:0] leaf_ram_rdata;
  logic [ENTRIES_PER_LINE-1:0] leaf_ram_corrected;
  logic [ENTRIES_PER_LINE-1:0] leaf_ram_uncorrectable;
  logic packed_ram_en;
  logic [RUN_LINE_W-1:0] packed_ram_rdata;
  logic [ENTRIES_PER_LINE-1:0] packed_ram_corrected;
  logic [ENTRIES_PER_LINE-1:0] packed_ram_uncorrectable;
  logic fence_read;

  assign fence_read = i_read && !i_read_packed;

  // the item pipeline holds random values until the first reset edge
  assign fence_ram_en = i_rst_n && (fence_write || fence_read);
  assign fence_ram_addr = fence_write ? fence_line : i_read_line;
  assign leaf_ram_en = i_rst_n && (leaf_write || fence_read);
  assign packed_ram_en = i_rst_n && (packed_write || (i_read && i_read_packed));

  kl_ram #(
      .DEPTH (LAYOUT_LINES),
      .WORDS (ENTRIES_PER_LINE),
      .WORD_W(WALK_ENTRY_W)
  ) u_fence_ram (
      .i_clk          (i_clk),
      .i_en           (fence_ram_en),
      .i_we           (fence_write),
      .i_addr         (fence_ram_addr),
      .i_wdata        ({ENTRIES_PER_LINE{fence_entry}}),
      .i_wmask        (ENTRIES_PER_LINE'(1'b1) << fence_slot),
      .i_poison       ('0),
      .o_rdata        (fence_ram_rdata),
      .o_corrected    (fence_ram_corrected),
      .o_uncorrectable(fence_ram_uncorrectable)
  );

  kl_ram #(
      .DEPTH (LAYOUT_LINES),
      .WORDS (ENTRIES_PER_LINE),
      .WORD_W(WALK_LEAF_W)
  ) u_leaf_ram (
      .i_clk          (i_clk),
      .i_en           (leaf_ram_en),
      .i_we           (leaf_write),
      .i_addr         (fence_ram_addr),
      .i_wdata        ({ENTRIES_PER_LINE{walk_leaf_t'(i_item_low.payload)}}),
      .i_wmask        (ENTRIES_PER_LINE'(1'b1) << fence_slot),
      .i_poison       ('0),
      .o_rdata        (leaf_ram_rdata),
      .o_corrected    (leaf_ram_corrected),
      .o_uncorrectable(leaf_ram_uncorrectable)
  );

  kl_ram #(
      .DEPTH (1),
      .WORDS (ENTRIES_PER_LINE),
      .WORD_W(WALK_ENTRY_W)
  ) u_packed_ram (
      .i_clk          (i_clk),
      .i_en           (packed_ram_en),
      .i_we           (packed_write),
      .i_addr         (1'b0),
      .i_wdata        (packed_wdata),
      .i_wmask        (packed_wmask),
      .i_poison       ('0),
      .o_rdata        (packed_ram_rdata),
      .o_corrected    (packed_ram_corrected),
      .o_uncorrectable(packed_ram_uncorrectable)
  );

  // slots that hold entries of this cluster, the others are stale and read as empty
  logic [RUN_COUNT_W-1:0] decode_first_run;
  logic [ENTRIES_PER_LINE-1:0] run_used;
  logic [ENTRIES_PER_LINE-1:0] leaf_used;
  logic [RUN_LINE_W-1:0] run_rdata;
  logic [ENTRIES_PER_LINE-1:0] run_corrected;
  logic [ENTRIES_PER_LINE-1:0] run_uncorrectable;

  assign decode_first_run = RUN_COUNT_W'({decode_line_r, LINE_SLOT_W'(0)});
  assign run_rdata = decode_packed_r ? packed_ram_rdata : fence_ram_rdata;
  assign run_corrected = decode_packed_r ? packed_ram_corrected : fence_ram_corrected;
  assign run_uncorrectable = decode_packed_r ? packed_ram_uncorrectable : fence_ram_uncorrectable;

  for (genvar s = 0; s < ENTRIES_PER_LINE; s++) begin : g_read_slot
    entry_kind_e kind;

    assign kind = entry_kind_e'(fence_ram_rdata[WALK_ENTRY_W*s+PAYLOAD_W+:ENTRY_KIND_W]);
    assign run_used[s] = decode_packed_r ? (PACKED_COUNT_W'(s) < packed_count_r) :
        ((decode_first_run + RUN_COUNT_W'(s)) < run_count_r);
    assign leaf_used[s] = !decode_packed_r && run_used[s] && (kind == ENTRY_CHILD_LEAF);
    assign o_run_data[WALK_ENTRY_W*s+:WALK_ENTRY_W] = run_used[s] ?
        run_rdata[WALK_ENTRY_W*s+:WALK_ENTRY_W] : '0;
    assign o_leaf_data[s] = leaf_used[s] ?
        walk_leaf_t'(leaf_ram_rdata[WALK_LEAF_W*s+:WALK_LEAF_W]) : '0;
  end

  assign o_run_corrected = (run_corrected & run_used) != '0;
  assign o_run_error = (run_uncorrectable & run_used) != '0;
  assign o_leaf_corrected = (leaf_ram_corrected & leaf_used) != '0;
  assign o_leaf_error = (leaf_ram_uncorrectable & leaf_used) != '0;

  assign o_runs = run_count_r;
  assign o_packed_entries = packed_count_r;
  assign o_leaf_lines = leaf_lines_r;
  assign o_first_boundary = first_boundary_r;
  assign o_overflow = overflow_r;

  // assertions
`ifndef SYNTHESIS
  // an 8-bit stride has at most 256 runs, so the fence layout never overflows
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow_r);

  // a run is one entry of the fence layout and one or two of the packed layout
  a_packed_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (PACKED_COUNT_W'(run_count_r) <= packed_count_r) &&
      (packed_count_r <= 2 * PACKED_COUNT_W'(run_count_r)));

  // a pair stays whole inside the packed line
  a_packed_within_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      packed_write |-> (packed_slot + item_size) <= PACKED_SLOT_W'(ENTRIES_PER_LINE));

  a_pair_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && i_item_pair |->
      (i_item_low.kind == ENTRY_ATTACHED) && (i_item_high.kind == ENTRY_CHILD) &&
      (i_item_low.boundary == i_item_high.boundary));

  // the memories are written during expansion and read during emission, never both
  a_single_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_item_valid && i_read));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && i_item_valid));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_start, i_item_valid, i_read}
  ));

  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> !$isunknown(
      {i_read_packed, i_read_line}
  ));
`endif

endmodule
