module kl_walk_stage
  import kl_pkg::*;
#(
    parameter int unsigned STAGE = 1,
    parameter int unsigned FENCE_LINES = 1024,
    parameter int unsigned RUN_LINES = 4096,
    parameter int unsigned LEAF_LINES = 512,
    localparam int unsigned QUARTERS = 4,
    localparam int unsigned FENCE_ADDR_W = (FENCE_LINES > 1) ? $clog2(FENCE_LINES) : 1,
    localparam int unsigned RUN_ADDR_W = (RUN_LINES > 1) ? $clog2(RUN_LINES) : 1,
    localparam int unsigned LEAF_ADDR_W = (LEAF_LINES > 1) ? $clog2(LEAF_LINES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOT_W-1:0] i_slot,
    input logic i_init_active,
    input logic [INIT_INDEX_W-1:0] i_init_index,

    input  walk_token_t i_token,
    output walk_token_t o_token,

    input  logic                    i_fence_slot_valid,
    input  logic                    i_fence_slot_write,
    input  logic [FENCE_ADDR_W-1:0] i_fence_slot_addr,
    input  logic [FENCE_LINE_W-1:0] i_fence_slot_wdata,
    input  logic [    QUARTERS-1:0] i_fence_slot_wmask,
    input  logic [    QUARTERS-1:0] i_fence_slot_poison,
    output logic                    o_fence_slot_rvalid,
    output logic [FENCE_LINE_W-1:0] o_fence_slot_rdata,
    output logic [    QUARTERS-1:0] o_fence_slot_rerror,
    output logic [    QUARTERS-1:0] o_fence_slot_rcorrected,

    input  logic                  i_run_slot_valid,
    input  logic                  i_run_slot_write,
    input  logic [RUN_ADDR_W-1:0] i_run_slot_addr,
    input  logic [RUN_LINE_W-1:0] i_run_slot_wdata,
    input  logic [  QUARTERS-1:0] i_run_slot_wmask,
    input  logic [  QUARTERS-1:0] i_run_slot_poison,
    output logic                  o_run_slot_rvalid,
    output logic [RUN_LINE_W-1:0] o_run_slot_rdata,
    output logic [  QUARTERS-1:0] o_run_slot_rerror,
    output logic [  QUARTERS-1:0] o_run_slot_rcorrected,

    input  logic                   i_leaf_slot_valid,
    input  logic                   i_leaf_slot_write,
    // verilator lint_off UNUSEDSIGNAL
    // the slot address is a full line number, and only lines below LEAF_LINES exist
    input  logic [     LINE_W-1:0] i_leaf_slot_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [LEAF_LINE_W-1:0] i_leaf_slot_wdata,
    input  logic [   QUARTERS-1:0] i_leaf_slot_wmask,
    input  logic [   QUARTERS-1:0] i_leaf_slot_poison,
    output logic                   o_leaf_slot_rvalid,
    output logic [LEAF_LINE_W-1:0] o_leaf_slot_rdata,
    output logic [   QUARTERS-1:0] o_leaf_slot_rerror,
    output logic [   QUARTERS-1:0] o_leaf_slot_rcorrected,

    output ecc_event_t [2:0] o_ecc
);

  localparam int unsigned ENTRIES_PER_QUARTER = ENTRIES_PER_LINE / QUARTERS;
  localparam int unsigned ENTRY_KIND_W = $bits(entry_kind_e);
  localparam int unsigned ECC_FENCE = 0;
  localparam int unsigned ECC_RUN = 1;
  localparam int unsigned ECC_LEAF = 2;
  localparam logic [SLOT_W-1:0] FENCE_WRITE_SLOT = write_slot(offset_walk_fence(STAGE));
  localparam logic [SLOT_W-1:0] RUN_WRITE_SLOT = write_slot(offset_walk_run(STAGE));

  // prefix length base and key byte of each pass
  localparam int unsigned FIRST_BASE = ROOT_BITS + STRIDE_BITS * (STAGE - 1);
  localparam int unsigned SECOND_BASE = FIRST_BASE + STRIDE_BITS * NUM_WALK_STAGES;
  localparam bit SECOND_PASS_WALKS = SECOND_BASE + STRIDE_BITS <= ADDR_W;
  localparam int unsigned FIRST_KEY_MSB = ADDR_W - 1 - FIRST_BASE;
  // a recirculated pass never reaches stages 7 and 8, so their second key byte is a placeholder
  localparam int unsigned SECOND_KEY_MSB = SECOND_PASS_WALKS ? ADDR_W - 1 - SECOND_BASE :
      STRIDE_BITS - 1;

  function automatic best_match_t leaf_match(walk_leaf_t leaf, logic second_pass);
    best_match_t match;
    match.valid = 1'b1;
    match.result = leaf.result;
    match.length = (second_pass ? LENGTH_W'(SECOND_BASE) : LENGTH_W'(FIRST_BASE)) +
        LENGTH_W'(leaf.rel_length);
    return match;
  endfunction

  // token pipeline, only the valid bits are reset
  walk_token_t fence_token_r;
  walk_token_t fence_decode_token_r;
  walk_token_t run_token_nxt;
  walk_token_t run_token_r;
  walk_token_t run_decode_token_r;
  logic fence_valid_r;
  logic fence_decode_valid_r;
  logic run_valid_r;
  logic run_decode_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_valid_r <= 1'b0;
      fence_decode_valid_r <= 1'b0;
      run_valid_r <= 1'b0;
      run_decode_valid_r <= 1'b0;
    end else begin
      fence_valid_r <= i_token.lookup.valid;
      fence_decode_valid_r <= fence_valid_r;
      run_valid_r <= fence_decode_valid_r;
      run_decode_valid_r <= run_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fence_token_r <= i_token;
    fence_decode_token_r <= fence_token_r;
    run_token_r <= run_token_nxt;
    run_decode_token_r <= run_token_r;
  end

  // lookup reads
  logic fence_lookup_read;
  logic fence_decode_read;
  logic run_lookup_read;
  logic run_decode_read;
  logic [LINE_W-1:0] run_line_nxt;
  logic token_active;

  assign token_active = i_token.lookup.valid && i_token.walk_active && !i_token.ecc_error;
  assign fence_lookup_read = token_active && (i_token.node.format == FORMAT_FENCE);
  assign fence_decode_read = fence_decode_valid_r && fence_decode_token_r.walk_active &&
      !fence_decode_token_r.ecc_error && (fence_decode_token_r.node.format == FORMAT_FENCE);
  assign run_lookup_read = fence_decode_valid_r && run_token_nxt.walk_active &&
      !run_token_nxt.ecc_error;
  assign run_decode_read = run_decode_valid_r && run_decode_token_r.walk_active &&
      !run_decode_token_r.ecc_error;

  // fence port
  logic fence_init_write;
  logic fence_slot_access;
  logic fence_ram_en;
  logic fence_ram_we;
  logic [FENCE_ADDR_W-1:0] fence_ram_addr;
  logic [FENCE_LINE_W-1:0] fence_ram_wdata;
  logic [QUARTERS-1:0] fence_ram_wmask;
  logic [QUARTERS-1:0] fence_ram_poison;
  logic [FENCE_LINE_W-1:0] fence_ram_rdata;
  logic [QUARTERS-1:0] fence_ram_corrected;
  logic [QUARTERS-1:0] fence_ram_uncorrectable;

  assign fence_init_write  = i_init_active && (32'(i_init_index) < FENCE_LINES);
  assign fence_slot_access = i_fence_slot_valid && !i_init_active;

  // the lookup address arrives late in the cycle, so it is selected last
  always_comb begin
    fence_ram_en = fence_init_write || fence_slot_access || fence_lookup_read;
    fence_ram_we = fence_init_write || (fence_slot_access && i_fence_slot_write);
    fence_ram_addr = i_fence_slot_addr;
    fence_ram_wdata = i_fence_slot_wdata;
    fence_ram_wmask = i_fence_slot_wmask;
    fence_ram_poison = i_fence_slot_poison;
    if (fence_init_write) begin
      fence_ram_addr   = i_init_index[FENCE_ADDR_W-1:0];
      fence_ram_wdata  = '0;
      fence_ram_wmask  = '1;
      fence_ram_poison = '0;
    end
    if (fence_lookup_read && !fence_init_write && !fence_slot_access) begin
      fence_ram_addr = i_token.node.line[FENCE_ADDR_W-1:0];
    end
  end

  kl_ram #(
      .DEPTH (FENCE_LINES),
      .WORDS (QUARTERS),
      .WORD_W(FENCE_QUARTER_W)
  ) u_fence_ram (
      .i_clk          (i_clk),
      .i_en           (fence_ram_en),
      .i_we           (fence_ram_we),
      .i_addr         (fence_ram_addr),
      .i_wdata        (fence_ram_wdata),
      .i_wmask        (fence_ram_wmask),
      .i_poison       (fence_ram_poison),
      .o_rdata        (fence_ram_rdata),
      .o_corrected    (fence_ram_corrected),
      .o_uncorrectable(fence_ram_uncorrectable)
  );

  // run port
  logic run_init_write;
  logic run_slot_access;
  logic run_ram_en;
  logic run_ram_we;
  logic [RUN_ADDR_W-1:0] run_ram_addr;
  logic [RUN_LINE_W-1:0] run_ram_wdata;
  logic [QUARTERS-1:0] run_ram_wmask;
  logic [QUARTERS-1:0] run_ram_poison;
  logic [RUN_LINE_W-1:0] run_ram_rdata;
  logic [QUARTERS-1:0] run_ram_corrected;
  logic [QUARTERS-1:0] run_ram_uncorrectable;

  assign run_init_write  = i_init_active && (32'(i_init_index) < RUN_LINES);
  assign run_slot_access = i_run_slot_valid && !i_init_active;

  always_comb begin
    run_ram_en = run_init_write || run_slot_access || run_lookup_read;
    run_ram_we = run_init_write || (run_slot_access && i_run_slot_write);
    run_ram_addr = i_run_slot_addr;
    run_ram_wdata = i_run_slot_wdata;
    run_ram_wmask = i_run_slot_wmask;
    run_ram_poison = i_run_slot_poison;
    if (run_init_write) begin
      run_ram_addr   = i_init_index[RUN_ADDR_W-1:0];
      run_ram_wdata  = '0;
      run_ram_wmask  = '1;
      run_ram_poison = '0;
    end
    if (run_lookup_read && !run_init_write && !run_slot_access) begin
      run_ram_addr = run_line_nxt[RUN_ADDR_W-1:0];
    end
  end

  kl_ram #(
      .DEPTH (RUN_LINES),
      .WORDS (QUARTERS),
      .WORD_W(RUN_QUARTER_W)
  ) u_run_ram (
      .i_clk          (i_clk),
      .i_en           (run_ram_en),
      .i_we           (run_ram_we),
      .i_addr         (run_ram_addr),
      .i_wdata        (run_ram_wdata),
      .i_wmask        (run_ram_wmask),
      .i_poison       (run_ram_poison),
      .o_rdata        (run_ram_rdata),
      .o_corrected    (run_ram_corrected),
      .o_uncorrectable(run_ram_uncorrectable)
  );

  // leaf port, read beside the run line when that line has a leaf line
  logic leaf_lookup_read;
  logic leaf_init_write;
  logic leaf_slot_access;
  logic leaf_ram_en;
  logic leaf_ram_we;
  logic [LEAF_ADDR_W-1:0] leaf_ram_addr;
  logic [LEAF_LINE_W-1:0] leaf_ram_wdata;
  logic [QUARTERS-1:0] leaf_ram_wmask;
  logic [QUARTERS-1:0] leaf_ram_poison;
  logic [LEAF_LINE_W-1:0] leaf_ram_rdata;
  logic [QUARTERS-1:0] leaf_ram_corrected;
  logic [QUARTERS-1:0] leaf_ram_uncorrectable;

  assign leaf_lookup_read = run_lookup_read && (32'(run_line_nxt) < LEAF_LINES);
  assign leaf_init_write  = i_init_active && (32'(i_init_index) < LEAF_LINES);
  assign leaf_slot_access = i_leaf_slot_valid && !i_init_active;

  always_comb begin
    leaf_ram_en = leaf_init_write || leaf_slot_access || leaf_lookup_read;
    leaf_ram_we = leaf_init_write || (leaf_slot_access && i_leaf_slot_write);
    leaf_ram_addr = i_leaf_slot_addr[LEAF_ADDR_W-1:0];
    leaf_ram_wdata = i_leaf_slot_wdata;
    leaf_ram_wmask = i_leaf_slot_wmask;
    leaf_ram_poison = i_leaf_slot_poison;
    if (leaf_init_write) begin
      leaf_ram_addr   = i_init_index[LEAF_ADDR_W-1:0];
      leaf_ram_wdata  = '0;
      leaf_ram_wmask  = '1;
      leaf_ram_poison = '0;
    end
    if (leaf_lookup_read && !leaf_init_write && !leaf_slot_access) begin
      leaf_ram_addr = run_line_nxt[LEAF_ADDR_W-1:0];
    end
  end

  kl_ram #(
      .DEPTH (LEAF_LINES),
      .WORDS (QUARTERS),
      .WORD_W(LEAF_WORD_W)
  ) u_leaf_ram (
      .i_clk          (i_clk),
      .i_en           (leaf_ram_en),
      .i_we           (leaf_ram_we),
      .i_addr         (leaf_ram_addr),
      .i_wdata        (leaf_ram_wdata),
      .i_wmask        (leaf_ram_wmask),
      .i_poison       (leaf_ram_poison),
      .o_rdata        (leaf_ram_rdata),
      .o_corrected    (leaf_ram_corrected),
      .o_uncorrectable(leaf_ram_uncorrectable)
  );

  // read bookkeeping for slot data and ecc events
  logic fence_slot_read_r;
  logic fence_slot_rvalid_r;
  logic run_slot_read_r;
  logic run_slot_rvalid_r;
  logic leaf_slot_read_r;
  logic leaf_slot_rvalid_r;
  logic leaf_read_r;
  logic leaf_decode_read_r;
  logic [FENCE_ADDR_W-1:0] fence_addr_r;
  logic [FENCE_ADDR_W-1:0] fence_decode_addr_r;
  logic [RUN_ADDR_W-1:0] run_addr_r;
  logic [RUN_ADDR_W-1:0] run_decode_addr_r;
  logic [LEAF_ADDR_W-1:0] leaf_addr_r;
  logic [LEAF_ADDR_W-1:0] leaf_decode_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_slot_read_r <= 1'b0;
      fence_slot_rvalid_r <= 1'b0;
      run_slot_read_r <= 1'b0;
      run_slot_rvalid_r <= 1'b0;
      leaf_slot_read_r <= 1'b0;
      leaf_slot_rvalid_r <= 1'b0;
      leaf_read_r <= 1'b0;
      leaf_decode_read_r <= 1'b0;
    end else begin
      fence_slot_read_r <= fence_slot_access && !i_fence_slot_write;
      fence_slot_rvalid_r <= fence_slot_read_r;
      run_slot_read_r <= run_slot_access && !i_run_slot_write;
      run_slot_rvalid_r <= run_slot_read_r;
      leaf_slot_read_r <= leaf_slot_access && !i_leaf_slot_write;
      leaf_slot_rvalid_r <= leaf_slot_read_r;
      leaf_read_r <= leaf_lookup_read;
      leaf_decode_read_r <= leaf_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fence_addr_r <= fence_ram_addr;
    fence_decode_addr_r <= fence_addr_r;
    run_addr_r <= run_ram_addr;
    run_decode_addr_r <= run_addr_r;
    leaf_addr_r <= leaf_ram_addr;
    leaf_decode_addr_r <= leaf_addr_r;
  end

  // fence decode
  // verilator lint_off UNUSEDSIGNAL
  // the reserved bits of a fence line are never read
  walk_fence_line_t fence_line;
  // verilator lint_on UNUSEDSIGNAL
  logic [STRIDE_BITS-1:0] fence_key;
  logic fence_error;
  logic [ENTRIES_PER_LINE-1:0] fence_candidate;
  logic [ENTRIES_PER_LINE-1:0][STRIDE_BITS-1:0] fence_boundary;
  logic [ENTRIES_PER_LINE-1:0] fence_select;
  logic fence_found;
  logic [LINE_W-1:0] fence_run_line;

  assign fence_line = walk_fence_line_t'(fence_ram_rdata);
  assign fence_key = fence_decode_token_r.lookup.pass ?
      fence_decode_token_r.lookup.key[SECOND_KEY_MSB-:STRIDE_BITS] :
      fence_decode_token_r.lookup.key[FIRST_KEY_MSB-:STRIDE_BITS];
  assign fence_error = |fence_ram_uncorrectable;

  for (genvar i = 0; i < ENTRIES_PER_LINE; i++) begin : g_fence_entry
    assign fence_candidate[i] = fence_line.entry[i].valid;
    assign fence_boundary[i]  = fence_line.entry[i].boundary;
  end

  kl_walk_select u_fence_select (
      .i_candidate(fence_candidate),
      .i_boundary (fence_boundary),
      .i_key      (fence_key),
      .o_select   (fence_select),
      .o_found    (fence_found)
  );

  always_comb begin
    fence_run_line = '0;
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      fence_run_line |= {LINE_W{fence_select[i]}} & fence_line.entry[i].line;
    end
  end

  // fence header, then the run line to read
  always_comb begin
    run_token_nxt = fence_decode_token_r;
    run_line_nxt  = fence_decode_token_r.node.line;
    if (fence_decode_read) begin
      if (fence_error) begin
        run_token_nxt.ecc_error   = 1'b1;
        run_token_nxt.walk_active = 1'b0;
      end else begin
        if (fence_line.header.valid) begin
          run_token_nxt.best = leaf_match(fence_line.header.leaf, fence_decode_token_r.lookup.pass);
        end
        if (fence_found) begin
          run_line_nxt = fence_run_line;
        end else begin
          run_token_nxt.walk_active = 1'b0;
        end
      end
    end
  end

  // quarters of the node in the run line
  logic [QUARTERS-1:0] used_quarter;

  always_comb begin
    unique case (run_decode_token_r.node.format)
      FORMAT_QUARTER: used_quarter = QUARTERS'(1'b1) << run_decode_token_r.node.quarter;
      FORMAT_HALF: used_quarter = QUARTERS'(2'b11) << run_decode_token_r.node.quarter;
      FORMAT_LINE: used_quarter = '1;
      FORMAT_FENCE: used_quarter = '1;
    endcase
  end

  // run entries
  walk_entry_t [ENTRIES_PER_LINE-1:0] run_entry;
  logic [ENTRIES_PER_LINE-1:0] entry_used;
  logic [ENTRIES_PER_LINE-1:0] entry_first;
  logic [ENTRIES_PER_LINE-1:0] entry_candidate;
  logic [ENTRIES_PER_LINE-1:0] entry_attached;
  logic [ENTRIES_PER_LINE-1:0] entry_child_leaf;
  logic [ENTRIES_PER_LINE-1:0][STRIDE_BITS-1:0] run_boundary;

  for (genvar i = 0; i < ENTRIES_PER_LINE; i++) begin : g_run_entry
    localparam int unsigned Q = i / ENTRIES_PER_QUARTER;

    assign run_entry[i] = walk_entry_t'(run_ram_rdata[i*WALK_ENTRY_W+:WALK_ENTRY_W]);
    assign entry_used[i] = used_quarter[Q];
    assign run_boundary[i] = run_entry[i].boundary;
    assign entry_child_leaf[i] = run_entry[i].kind == ENTRY_CHILD_LEAF;
    assign entry_candidate[i] = entry_used[i] && ((run_entry[i].kind == ENTRY_NO_MATCH) ||
        (run_entry[i].kind == ENTRY_LEAF) || (run_entry[i].kind == ENTRY_CHILD) ||
        (run_entry[i].kind == ENTRY_CHILD_LEAF));

    // the header sits in the first entry of the node's first quarter
    if (i == 0) begin : g_first
      assign entry_first[i]    = used_quarter[Q];
      assign entry_attached[i] = 1'b0;
    end else begin : g_next
      if (i % ENTRIES_PER_QUARTER == 0) begin : g_quarter_start
        assign entry_first[i] = used_quarter[Q] && !used_quarter[Q-1];
      end else begin : g_quarter_inner
        assign entry_first[i] = 1'b0;
      end
      assign entry_attached[i] = entry_used[i-1] && (run_entry[i-1].kind == ENTRY_ATTACHED) &&
          (run_entry[i-1].boundary == run_entry[i].boundary);
    end
  end

  // entry compare
  logic [STRIDE_BITS-1:0] run_key;
  logic [ENTRIES_PER_LINE-1:0] run_select;
  logic run_found;

  assign run_key = run_decode_token_r.lookup.pass ?
      run_decode_token_r.lookup.key[SECOND_KEY_MSB-:STRIDE_BITS] :
      run_decode_token_r.lookup.key[FIRST_KEY_MSB-:STRIDE_BITS];

  kl_walk_select u_run_select (
      .i_candidate(entry_candidate),
      .i_boundary (run_boundary),
      .i_key      (run_key),
      .o_select   (run_select),
      .o_found    (run_found)
  );

  // selected, attached and header entries
  logic run_error;
  logic header_hit;
  logic attached_hit;
  logic [ENTRY_KIND_W-1:0] selected_kind;
  logic [PAYLOAD_W-1:0] selected_bits;
  logic [PAYLOAD_W-1:0] attached_bits;
  logic [PAYLOAD_W-1:0] header_bits;

  assign run_error = |(run_ram_uncorrectable & used_quarter);
  assign attached_hit = |(run_select & entry_attached);

  // leaf of a child with leaf, only its own word checked
  walk_leaf_line_t leaf_line;
  logic [QUARTERS-1:0] select_word;
  logic child_leaf_hit;
  logic leaf_error;
  logic [WALK_LEAF_W-1:0] leaf_bits;

  assign leaf_line = walk_leaf_line_t'(leaf_ram_rdata);
  assign child_leaf_hit = |(run_select & entry_child_leaf);

  for (genvar q = 0; q < QUARTERS; q++) begin : g_select_word
    assign select_word[q] = |run_select[q*ENTRIES_PER_QUARTER+:ENTRIES_PER_QUARTER];
  end

  assign leaf_error = child_leaf_hit && |(leaf_ram_uncorrectable & select_word);

  always_comb begin
    leaf_bits = '0;
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      leaf_bits |= {WALK_LEAF_W{run_select[i]}} & leaf_line[i];
    end
  end

  always_comb begin
    selected_kind = '0;
    selected_bits = '0;
    attached_bits = '0;
    header_bits = '0;
    header_hit = 1'b0;
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      selected_kind |= {ENTRY_KIND_W{run_select[i]}} & ENTRY_KIND_W'(run_entry[i].kind);
      selected_bits |= {PAYLOAD_W{run_select[i]}} & run_entry[i].payload;
      header_bits |= {PAYLOAD_W{entry_first[i]}} & run_entry[i].payload;
      header_hit |= entry_first[i] && (run_entry[i].kind == ENTRY_HEADER);
    end
    for (int unsigned i = 1; i < ENTRIES_PER_LINE; i++) begin
      attached_bits |= {PAYLOAD_W{run_select[i] && entry_attached[i]}} & run_entry[i-1].payload;
    end
    if (run_decode_token_r.node.format == FORMAT_FENCE) header_hit = 1'b0;
  end

  // next token
  logic pass;

  assign pass = run_decode_token_r.lookup.pass;

  always_comb begin
    o_token = run_decode_token_r;
    o_token.lookup.valid = run_decode_valid_r;
    if (run_decode_read) begin
      if (run_error || leaf_error) begin
        o_token.ecc_error   = 1'b1;
        o_token.walk_active = 1'b0;
      end else begin
        if (header_hit) o_token.best = leaf_match(walk_leaf_t'(header_bits), pass);
        if (run_found && ((entry_kind_e'(selected_kind) == ENTRY_CHILD) ||
                          (entry_kind_e'(selected_kind) == ENTRY_CHILD_LEAF))) begin
          if (attached_hit) o_token.best = leaf_match(walk_leaf_t'(attached_bits), pass);
          if (child_leaf_hit) o_token.best = leaf_match(walk_leaf_t'(leaf_bits), pass);
          o_token.node = node_ptr_t'(selected_bits);
        end else begin
          o_token.walk_active = 1'b0;
          if (run_found && (entry_kind_e'(selected_kind) == ENTRY_LEAF)) begin
            o_token.best = leaf_match(walk_leaf_t'(selected_bits), pass);
          end
        end
      end
    end
  end

  // slot read data and ecc events
  logic fence_decoded;
  logic run_decoded;

  assign fence_decoded = fence_decode_read || fence_slot_rvalid_r;
  assign run_decoded   = run_decode_read || run_slot_rvalid_r;

  // a lookup reports the words it used, a slot read every word
  logic [QUARTERS-1:0] run_counted;
  logic [QUARTERS-1:0] leaf_counted;

  assign run_counted = run_slot_rvalid_r ? '1 : run_decode_read ? used_quarter : '0;

  assign leaf_counted = leaf_slot_rvalid_r ? '1 :
      (run_decode_read && leaf_decode_read_r && !run_error && child_leaf_hit) ? select_word : '0;

  assign o_fence_slot_rvalid = fence_slot_rvalid_r;
  assign o_fence_slot_rdata = fence_ram_rdata;
  assign o_fence_slot_rerror = fence_ram_uncorrectable;
  assign o_fence_slot_rcorrected = fence_ram_corrected;
  assign o_run_slot_rvalid = run_slot_rvalid_r;
  assign o_run_slot_rdata = run_ram_rdata;
  assign o_run_slot_rerror = run_ram_uncorrectable;
  assign o_run_slot_rcorrected = run_ram_corrected;
  assign o_leaf_slot_rvalid = leaf_slot_rvalid_r;
  assign o_leaf_slot_rdata = leaf_ram_rdata;
  assign o_leaf_slot_rerror = leaf_ram_uncorrectable;
  assign o_leaf_slot_rcorrected = leaf_ram_corrected;

  always_comb begin
    o_ecc[ECC_FENCE].lookup = fence_decode_read;
    o_ecc[ECC_FENCE].corrected = fence_decoded && (fence_ram_corrected != '0);
    o_ecc[ECC_FENCE].uncorrectable = fence_decoded && (fence_ram_uncorrectable != '0);
    o_ecc[ECC_FENCE].memory = memory_walk_fence(STAGE);
    o_ecc[ECC_FENCE].line = 24'(fence_decode_addr_r);
    o_ecc[ECC_RUN].lookup = run_decode_read;
    o_ecc[ECC_RUN].corrected = (run_ram_corrected & run_counted) != '0;
    o_ecc[ECC_RUN].uncorrectable = (run_ram_uncorrectable & run_counted) != '0;
    o_ecc[ECC_RUN].memory = memory_walk_run(STAGE);
    o_ecc[ECC_RUN].line = 24'(run_decode_addr_r);
    o_ecc[ECC_LEAF].lookup = run_decode_read;
    o_ecc[ECC_LEAF].corrected = (leaf_ram_corrected & leaf_counted) != '0;
    o_ecc[ECC_LEAF].uncorrectable = (leaf_ram_uncorrectable & leaf_counted) != '0;
    o_ecc[ECC_LEAF].memory = memory_walk_leaf(STAGE);
    o_ecc[ECC_LEAF].line = 24'(leaf_decode_addr_r);
  end

`ifndef SYNTHESIS
  // slot accesses
  a_fence_slot_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_slot_valid |-> (i_slot == FENCE_WRITE_SLOT) && !i_init_active);

  a_run_slot_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run_slot_valid |-> (i_slot == RUN_WRITE_SLOT) && !i_init_active);

  a_leaf_slot_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_leaf_slot_valid |-> (i_slot == RUN_WRITE_SLOT) && !i_init_active);

  a_leaf_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_leaf_slot_valid |-> 32'(i_leaf_slot_addr) < LEAF_LINES);

  a_fence_slot_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_fence_slot_valid && fence_lookup_read));

  a_run_slot_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_run_slot_valid && run_lookup_read));

  a_leaf_slot_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_leaf_slot_valid && leaf_lookup_read));

  a_slot_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_fence_slot_valid, i_run_slot_valid, i_leaf_slot_valid}
  ));

  // no lookup reads during initialization
  a_init_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_active |-> !fence_lookup_read && !run_lookup_read);

  // lookup reads stay inside the memories
  a_fence_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_lookup_read |-> 32'(i_token.node.line) < FENCE_LINES);

  a_run_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_lookup_read |-> 32'(run_line_nxt) < RUN_LINES);

  // a child with leaf is selected only in a run line that has a leaf line
  a_child_leaf_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_decode_read && !run_error && child_leaf_hit |-> leaf_decode_read_r &&
      (32'(run_decode_addr_r) < LEAF_LINES));

  // node pointer shape
  a_half_quarter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_active && (i_token.node.format == FORMAT_HALF) |-> !i_token.node.quarter[0]);

  if (!SECOND_PASS_WALKS) begin : g_first_pass_only
    a_second_pass_stage :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(token_active && i_token.lookup.pass));
  end

  // tokens carry known fields
  a_token_in_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_token.lookup.valid));

  a_token_in_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_token.lookup.valid |-> !$isunknown(
      {
        i_token.lookup,
        i_token.miss_action,
        i_token.best.valid,
        i_token.walk_active,
        i_token.ecc_error
      }
  ));

  a_token_in_best_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token.lookup.valid && i_token.best.valid |-> !$isunknown(
      i_token.best
  ));

  a_token_in_node_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_active |-> !$isunknown(
      i_token.node
  ));

  a_token_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_token.lookup.valid |-> !$isunknown(
      {
        o_token.lookup,
        o_token.miss_action,
        o_token.best.valid,
        o_token.walk_active,
        o_token.ecc_error
      }
  ));

  a_token_out_node_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_token.lookup.valid && o_token.walk_active && !o_token.ecc_error |-> !$isunknown(
      o_token.node
  ));

  // a walk that goes on has read its run line
  a_walk_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_token.lookup.valid && o_token.walk_active && !o_token.ecc_error |-> run_decode_read);

  // read data decoded only for a read
  a_fence_decode_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fence_decode_read && fence_slot_rvalid_r));

  a_run_decode_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(run_decode_read && run_slot_rvalid_r));

  a_leaf_decode_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(leaf_decode_read_r && leaf_slot_rvalid_r));

  a_leaf_with_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaf_decode_read_r |-> run_decode_read);

  a_decode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fence_decoded || run_decoded |-> !$isunknown(
      {fence_decoded ? fence_ram_uncorrectable : '0, run_decoded ? run_ram_uncorrectable : '0}
  ));
`endif

endmodule
