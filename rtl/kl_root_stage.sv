module kl_root_stage
  import kl_pkg::*;
#(
    parameter int unsigned ROOT_FENCE_LINES = 2048,
    parameter int unsigned ROOT_RUN_LINES = 16384,
    localparam int unsigned DESCRIPTOR_LINES = 2 * NUM_DESCRIPTORS,
    localparam int unsigned DESCRIPTOR_ADDR_W = $clog2(DESCRIPTOR_LINES),
    localparam int unsigned FENCE_ADDR_W = (ROOT_FENCE_LINES > 1) ? $clog2(ROOT_FENCE_LINES) : 1,
    localparam int unsigned RUN_ADDR_W = (ROOT_RUN_LINES > 1) ? $clog2(ROOT_RUN_LINES) : 1,
    localparam int unsigned DIRECT_ADDR_W = ROOT_BITS,
    localparam int unsigned DIRECT_SELECT_W = $clog2(NUM_DIRECT_ROOTS),
    localparam int unsigned NODE_WORDS = 4,
    localparam int unsigned ECC_EVENTS = 3 + NUM_DIRECT_ROOTS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOT_W-1:0] i_slot,
    input logic i_init_active,
    input logic [INIT_INDEX_W-1:0] i_init_index,

    input  lookup_t     i_lookup,
    output walk_token_t o_token,

    input logic i_flip_valid,
    input logic [VRF_W-1:0] i_flip_vrf,

    input  logic                                i_descriptor_slot_valid,
    input  logic                                i_descriptor_slot_write,
    input  logic        [DESCRIPTOR_ADDR_W-1:0] i_descriptor_slot_addr,
    input  descriptor_t                         i_descriptor_slot_wdata,
    input  logic                                i_descriptor_slot_wmask,
    input  logic                                i_descriptor_slot_poison,
    output logic                                o_descriptor_slot_rvalid,
    output descriptor_t                         o_descriptor_slot_rdata,
    output logic                                o_descriptor_slot_rerror,
    output logic                                o_descriptor_slot_rcorrected,

    input  logic                                i_root_fence_slot_valid,
    input  logic                                i_root_fence_slot_write,
    input  logic             [FENCE_ADDR_W-1:0] i_root_fence_slot_addr,
    input  root_fence_line_t                    i_root_fence_slot_wdata,
    input  logic             [  NODE_WORDS-1:0] i_root_fence_slot_wmask,
    input  logic             [  NODE_WORDS-1:0] i_root_fence_slot_poison,
    output logic                                o_root_fence_slot_rvalid,
    output root_fence_line_t                    o_root_fence_slot_rdata,
    output logic             [  NODE_WORDS-1:0] o_root_fence_slot_rerror,
    output logic             [  NODE_WORDS-1:0] o_root_fence_slot_rcorrected,

    input  logic                       i_root_run_slot_valid,
    input  logic                       i_root_run_slot_write,
    input  logic [     RUN_ADDR_W-1:0] i_root_run_slot_addr,
    input  logic [ROOT_RUN_LINE_W-1:0] i_root_run_slot_wdata,
    input  logic [     NODE_WORDS-1:0] i_root_run_slot_wmask,
    input  logic [     NODE_WORDS-1:0] i_root_run_slot_poison,
    output logic                       o_root_run_slot_rvalid,
    output logic [ROOT_RUN_LINE_W-1:0] o_root_run_slot_rdata,
    output logic [     NODE_WORDS-1:0] o_root_run_slot_rerror,
    output logic [     NODE_WORDS-1:0] o_root_run_slot_rcorrected,

    input  logic                                i_direct_slot_valid,
    input  logic          [DIRECT_SELECT_W-1:0] i_direct_slot_root,
    input  logic                                i_direct_slot_write,
    input  logic          [  DIRECT_ADDR_W-1:0] i_direct_slot_addr,
    input  direct_entry_t                       i_direct_slot_wdata,
    input  logic                                i_direct_slot_wmask,
    input  logic                                i_direct_slot_poison,
    output logic                                o_direct_slot_rvalid,
    output direct_entry_t                       o_direct_slot_rdata,
    output logic                                o_direct_slot_rerror,
    output logic                                o_direct_slot_rcorrected,

    output ecc_event_t [ECC_EVENTS-1:0] o_ecc
);

  localparam int unsigned KEY_ROOT_LSB = ADDR_W - ROOT_BITS;
  localparam int unsigned ENTRIES_PER_WORD = ENTRIES_PER_LINE / NODE_WORDS;
  localparam int unsigned FENCE_ENTRIES_PER_WORD = ROOT_FENCE_ENTRIES / NODE_WORDS;
  localparam int unsigned ECC_LINE_W = $bits(o_ecc[0].line);
  localparam int unsigned ECC_DESCRIPTOR = 0;
  localparam int unsigned ECC_ROOT_FENCE = 1;
  localparam int unsigned ECC_ROOT_RUN = 2;
  localparam int unsigned ECC_DIRECT = 3;
  localparam logic [SLOT_W-1:0] DESCRIPTOR_SLOT = write_slot(OFFSET_DESCRIPTOR);
  localparam logic [SLOT_W-1:0] ROOT_FENCE_SLOT = write_slot(OFFSET_ROOT_FENCE);
  localparam logic [SLOT_W-1:0] DIRECT_SLOT = write_slot(OFFSET_DIRECT);
  localparam logic [SLOT_W-1:0] ROOT_RUN_SLOT = write_slot(OFFSET_ROOT_RUN);

  // bank select
  logic [NUM_VRF-1:0] bank_select_r;

  // descriptor memory
  logic descriptor_init;
  logic descriptor_slot_read;
  logic descriptor_ram_en;
  logic descriptor_ram_we;
  logic [DESCRIPTOR_ADDR_W-1:0] descriptor_ram_addr;
  descriptor_t descriptor_ram_wdata;
  logic descriptor_ram_wmask;
  logic descriptor_ram_poison;
  descriptor_t descriptor_rdata;
  logic descriptor_corrected;
  logic descriptor_uncorrectable;
  logic descriptor_read_r;
  logic descriptor_return_r;
  logic descriptor_slot_read_r;
  logic descriptor_slot_return_r;
  logic [DESCRIPTOR_ADDR_W-1:0] descriptor_line_read_r;
  logic [DESCRIPTOR_ADDR_W-1:0] descriptor_line_return_r;

  // root fence memory
  logic root_fence_init;
  logic root_fence_slot_read;
  logic root_fence_lookup_read;
  logic root_fence_ram_en;
  logic root_fence_ram_we;
  logic [FENCE_ADDR_W-1:0] root_fence_ram_addr;
  root_fence_line_t root_fence_ram_wdata;
  logic [NODE_WORDS-1:0] root_fence_ram_wmask;
  logic [NODE_WORDS-1:0] root_fence_ram_poison;
  root_fence_line_t root_fence_rdata;
  logic [NODE_WORDS-1:0] root_fence_corrected;
  logic [NODE_WORDS-1:0] root_fence_uncorrectable;
  logic root_fence_read_r;
  logic root_fence_return_r;
  logic root_fence_slot_read_r;
  logic root_fence_slot_return_r;
  logic [FENCE_ADDR_W-1:0] root_fence_line_read_r;
  logic [FENCE_ADDR_W-1:0] root_fence_line_return_r;

  // root run memory
  logic root_run_init;
  logic root_run_slot_read;
  logic root_run_lookup_read;
  logic root_run_ram_en;
  logic root_run_ram_we;
  logic [RUN_ADDR_W-1:0] root_run_ram_addr;
  logic [ROOT_RUN_LINE_W-1:0] root_run_ram_wdata;
  logic [NODE_WORDS-1:0] root_run_ram_wmask;
  logic [NODE_WORDS-1:0] root_run_ram_poison;
  logic [ROOT_RUN_LINE_W-1:0] root_run_rdata;
  logic [NODE_WORDS-1:0] root_run_corrected;
  logic [NODE_WORDS-1:0] root_run_uncorrectable;
  logic root_run_read_r;
  logic root_run_return_r;
  logic root_run_slot_read_r;
  logic root_run_slot_return_r;
  logic [RUN_ADDR_W-1:0] root_run_line_read_r;
  logic [RUN_ADDR_W-1:0] root_run_line_return_r;

  // direct roots
  logic direct_init;
  logic direct_slot_read;
  logic [NUM_DIRECT_ROOTS-1:0] direct_lookup_read;
  logic [NUM_DIRECT_ROOTS-1:0] direct_read;
  direct_entry_t [NUM_DIRECT_ROOTS-1:0] direct_rdata;
  logic [NUM_DIRECT_ROOTS-1:0] direct_corrected;
  logic [NUM_DIRECT_ROOTS-1:0] direct_uncorrectable;
  logic [NUM_DIRECT_ROOTS-1:0] direct_read_r;
  logic [NUM_DIRECT_ROOTS-1:0] direct_return_r;
  logic direct_slot_read_r;
  logic direct_slot_return_r;
  logic [DIRECT_SELECT_W-1:0] direct_slot_root_read_r;
  logic [DIRECT_SELECT_W-1:0] direct_slot_root_return_r;
  logic [DIRECT_ADDR_W-1:0] direct_line_read_r;
  logic [DIRECT_ADDR_W-1:0] direct_line_return_r;

  // lookup pipeline, each register named by the edge after admission that loads it
  lookup_t lookup_1_r;
  lookup_t lookup_2_r;

  descriptor_t descriptor;
  logic descriptor_live;
  logic root_read_nxt;
  logic direct_read_nxt;
  best_match_t default_best_nxt;
  lookup_t lookup_3_r;
  action_e miss_action_3_r;
  best_match_t default_best_3_r;
  logic root_read_3_r;
  node_ptr_t root_3_r;
  logic direct_read_3_r;
  logic [DIRECT_SELECT_W-1:0] direct_index_3_r;
  logic ecc_error_3_r;
  logic [GENERATION_W-1:0] generation_3_r;
  lookup_t lookup_4_r;
  action_e miss_action_4_r;
  best_match_t default_best_4_r;
  logic root_read_4_r;
  node_ptr_t root_4_r;
  logic direct_read_4_r;
  logic [DIRECT_SELECT_W-1:0] direct_index_4_r;
  logic ecc_error_4_r;
  logic [GENERATION_W-1:0] generation_4_r;

  logic root_is_fence;
  logic fence_error;
  logic direct_error;
  logic [NODE_WORDS-1:0][FENCE_ENTRIES_PER_WORD-1:0] fence_candidate;
  logic [NODE_WORDS-1:0][FENCE_ENTRIES_PER_WORD-1:0] fence_pick;
  logic [NODE_WORDS-1:0][ROOT_LINE_W-1:0] fence_word_line;
  logic [NODE_WORDS-1:0] fence_word_hit;
  logic [NODE_WORDS-1:0] fence_word_pick;
  logic fence_hit;
  logic [ROOT_LINE_W-1:0] fence_run_line;
  logic [NODE_WORDS-1:0] run_words;
  logic [ENTRIES_PER_LINE-1:0] run_entry_used_nxt;
  direct_entry_t direct_entry_nxt;
  logic ecc_error_5_nxt;
  lookup_t lookup_5_r;
  action_e miss_action_5_r;
  best_match_t default_best_5_r;
  // verilator lint_off UNUSEDSIGNAL
  // the reserved bits of the direct entry are not read
  direct_entry_t direct_entry_5_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [ENTRIES_PER_LINE-1:0] run_entry_used_5_r;
  logic ecc_error_5_r;
  logic [GENERATION_W-1:0] generation_5_r;

  best_match_t pass_best_nxt;
  lookup_t lookup_6_r;
  action_e miss_action_6_r;
  best_match_t default_best_6_r;
  best_match_t pass_best_6_r;
  logic direct_leaf_valid_6_r;
  logic [ROOT_LENGTH_W-1:0] direct_leaf_length_6_r;
  logic direct_child_valid_6_r;
  node_ptr_t direct_child_6_r;
  logic [ENTRIES_PER_LINE-1:0] run_entry_used_6_r;
  logic ecc_error_6_r;
  logic [GENERATION_W-1:0] generation_6_r;

  logic [NODE_WORDS-1:0] run_words_used;
  logic run_error;
  logic token_ecc_error;
  best_match_t combined_best;
  logic combined_child_valid;
  node_ptr_t combined_child;

  // bank select flips in the descriptor write slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_select_r <= '0;
    end else if (i_flip_valid) begin
      bank_select_r[i_flip_vrf] <= !bank_select_r[i_flip_vrf];
    end
  end

  // descriptor port, sampled at edge n+1
  assign descriptor_init = i_init_active && (32'(i_init_index) < DESCRIPTOR_LINES);
  assign descriptor_slot_read = !descriptor_init && i_descriptor_slot_valid &&
      !i_descriptor_slot_write;

  always_comb begin
    descriptor_ram_en = descriptor_init || i_descriptor_slot_valid || i_lookup.valid;
    descriptor_ram_we = descriptor_init || (i_descriptor_slot_valid && i_descriptor_slot_write);
    descriptor_ram_addr = {bank_select_r[i_lookup.vrf], i_lookup.vrf, i_lookup.family};
    descriptor_ram_wdata = '0;
    descriptor_ram_wdata.miss_action = ACTION_DROP;
    descriptor_ram_wmask = 1'b1;
    descriptor_ram_poison = 1'b0;
    if (descriptor_init) begin
      descriptor_ram_addr = i_init_index[DESCRIPTOR_ADDR_W-1:0];
    end else if (i_descriptor_slot_valid) begin
      descriptor_ram_addr   = i_descriptor_slot_addr;
      descriptor_ram_wdata  = i_descriptor_slot_wdata;
      descriptor_ram_wmask  = i_descriptor_slot_wmask;
      descriptor_ram_poison = i_descriptor_slot_poison;
    end
  end

  kl_ram #(
      .DEPTH (DESCRIPTOR_LINES),
      .WORDS (1),
      .WORD_W(DESCRIPTOR_W)
  ) u_descriptor_ram (
      .i_clk          (i_clk),
      .i_en           (descriptor_ram_en),
      .i_we           (descriptor_ram_we),
      .i_addr         (descriptor_ram_addr),
      .i_wdata        (descriptor_ram_wdata),
      .i_wmask        (descriptor_ram_wmask),
      .i_poison       (descriptor_ram_poison),
      .o_rdata        (descriptor_rdata),
      .o_corrected    (descriptor_corrected),
      .o_uncorrectable(descriptor_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    descriptor_read_r <= descriptor_ram_en && !descriptor_ram_we;
    descriptor_return_r <= descriptor_read_r;
    descriptor_slot_read_r <= descriptor_slot_read;
    descriptor_slot_return_r <= descriptor_slot_read_r;
    descriptor_line_read_r <= descriptor_ram_addr;
    descriptor_line_return_r <= descriptor_line_read_r;
    if (!i_rst_n) begin
      descriptor_read_r <= 1'b0;
      descriptor_return_r <= 1'b0;
      descriptor_slot_read_r <= 1'b0;
      descriptor_slot_return_r <= 1'b0;
    end
  end

  // admission to descriptor data
  always_ff @(posedge i_clk) begin
    lookup_1_r <= i_lookup;
    lookup_2_r <= lookup_1_r;
    if (!i_rst_n) begin
      lookup_1_r.valid <= 1'b0;
      lookup_2_r.valid <= 1'b0;
    end
  end

  // descriptor decode, for edge n+3
  assign descriptor = descriptor_rdata;

  always_comb begin
    descriptor_live = lookup_2_r.valid && !descriptor_uncorrectable && descriptor.valid;
    root_read_nxt = descriptor_live && descriptor.root_valid;
    direct_read_nxt = descriptor_live && descriptor.direct;
    default_best_nxt = '0;
    if (descriptor_live && descriptor.default_valid) begin
      default_best_nxt = '{valid: 1'b1, result: descriptor.default_result, length: '0};
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_3_r <= lookup_2_r;
    miss_action_3_r <= descriptor.miss_action;
    default_best_3_r <= default_best_nxt;
    root_read_3_r <= root_read_nxt;
    root_3_r <= descriptor.root;
    direct_read_3_r <= direct_read_nxt;
    direct_index_3_r <= descriptor.direct_index;
    ecc_error_3_r <= lookup_2_r.valid && descriptor_uncorrectable;
    generation_3_r <= descriptor.generation;
    lookup_4_r <= lookup_3_r;
    miss_action_4_r <= miss_action_3_r;
    default_best_4_r <= default_best_3_r;
    root_read_4_r <= root_read_3_r;
    root_4_r <= root_3_r;
    direct_read_4_r <= direct_read_3_r;
    direct_index_4_r <= direct_index_3_r;
    ecc_error_4_r <= ecc_error_3_r;
    generation_4_r <= generation_3_r;
    if (!i_rst_n) begin
      lookup_3_r.valid <= 1'b0;
      default_best_3_r.valid <= 1'b0;
      root_read_3_r <= 1'b0;
      direct_read_3_r <= 1'b0;
      ecc_error_3_r <= 1'b0;
      lookup_4_r.valid <= 1'b0;
      default_best_4_r.valid <= 1'b0;
      root_read_4_r <= 1'b0;
      direct_read_4_r <= 1'b0;
      ecc_error_4_r <= 1'b0;
    end
  end

  // root fence port, sampled at edge n+3
  assign root_fence_init = i_init_active && (32'(i_init_index) < ROOT_FENCE_LINES);
  assign root_fence_slot_read = !root_fence_init && i_root_fence_slot_valid &&
      !i_root_fence_slot_write;
  assign root_fence_lookup_read = root_read_nxt && (descriptor.root.format == FORMAT_FENCE);

  always_comb begin
    root_fence_ram_en = root_fence_init || i_root_fence_slot_valid || root_fence_lookup_read;
    root_fence_ram_we = root_fence_init || (i_root_fence_slot_valid && i_root_fence_slot_write);
    root_fence_ram_addr = FENCE_ADDR_W'(descriptor.root.line);
    root_fence_ram_wdata = '0;
    root_fence_ram_wmask = '1;
    root_fence_ram_poison = '0;
    if (root_fence_init) begin
      root_fence_ram_addr = i_init_index[FENCE_ADDR_W-1:0];
    end else if (i_root_fence_slot_valid) begin
      root_fence_ram_addr   = i_root_fence_slot_addr;
      root_fence_ram_wdata  = i_root_fence_slot_wdata;
      root_fence_ram_wmask  = i_root_fence_slot_wmask;
      root_fence_ram_poison = i_root_fence_slot_poison;
    end
  end

  kl_ram #(
      .DEPTH (ROOT_FENCE_LINES),
      .WORDS (NODE_WORDS),
      .WORD_W(ROOT_FENCE_QUARTER_W)
  ) u_root_fence_ram (
      .i_clk          (i_clk),
      .i_en           (root_fence_ram_en),
      .i_we           (root_fence_ram_we),
      .i_addr         (root_fence_ram_addr),
      .i_wdata        (root_fence_ram_wdata),
      .i_wmask        (root_fence_ram_wmask),
      .i_poison       (root_fence_ram_poison),
      .o_rdata        (root_fence_rdata),
      .o_corrected    (root_fence_corrected),
      .o_uncorrectable(root_fence_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    root_fence_read_r <= root_fence_ram_en && !root_fence_ram_we;
    root_fence_return_r <= root_fence_read_r;
    root_fence_slot_read_r <= root_fence_slot_read;
    root_fence_slot_return_r <= root_fence_slot_read_r;
    root_fence_line_read_r <= root_fence_ram_addr;
    root_fence_line_return_r <= root_fence_line_read_r;
    if (!i_rst_n) begin
      root_fence_read_r <= 1'b0;
      root_fence_return_r <= 1'b0;
      root_fence_slot_read_r <= 1'b0;
      root_fence_slot_return_r <= 1'b0;
    end
  end

  // direct root ports, sampled at edge n+3
  assign direct_init = i_init_active && (32'(i_init_index) < DIRECT_ENTRIES);
  assign direct_slot_read = !direct_init && i_direct_slot_valid && !i_direct_slot_write;

  for (genvar i = 0; i < NUM_DIRECT_ROOTS; i++) begin : g_direct
    localparam logic [DIRECT_SELECT_W-1:0] ROOT_INDEX = DIRECT_SELECT_W'(i);

    logic slot_select;
    logic ram_en;
    logic ram_we;
    logic [DIRECT_ADDR_W-1:0] ram_addr;
    direct_entry_t ram_wdata;
    logic ram_wmask;
    logic ram_poison;

    assign slot_select = i_direct_slot_valid && (i_direct_slot_root == ROOT_INDEX);
    assign direct_lookup_read[i] = direct_read_nxt && (descriptor.direct_index == ROOT_INDEX);

    always_comb begin
      ram_en = direct_init || slot_select || direct_lookup_read[i];
      ram_we = direct_init || (slot_select && i_direct_slot_write);
      ram_addr = lookup_2_r.key[KEY_ROOT_LSB+:ROOT_BITS];
      ram_wdata = '0;
      ram_wmask = 1'b1;
      ram_poison = 1'b0;
      if (direct_init) begin
        ram_addr = i_init_index[DIRECT_ADDR_W-1:0];
      end else if (slot_select) begin
        ram_addr   = i_direct_slot_addr;
        ram_wdata  = i_direct_slot_wdata;
        ram_wmask  = i_direct_slot_wmask;
        ram_poison = i_direct_slot_poison;
      end
    end

    assign direct_read[i] = ram_en && !ram_we;

    kl_ram #(
        .DEPTH (DIRECT_ENTRIES),
        .WORDS (1),
        .WORD_W(DIRECT_ENTRY_W)
    ) u_direct_ram (
        .i_clk          (i_clk),
        .i_en           (ram_en),
        .i_we           (ram_we),
        .i_addr         (ram_addr),
        .i_wdata        (ram_wdata),
        .i_wmask        (ram_wmask),
        .i_poison       (ram_poison),
        .o_rdata        (direct_rdata[i]),
        .o_corrected    (direct_corrected[i]),
        .o_uncorrectable(direct_uncorrectable[i])
    );
  end

  always_ff @(posedge i_clk) begin
    direct_read_r <= direct_read;
    direct_return_r <= direct_read_r;
    direct_slot_read_r <= direct_slot_read;
    direct_slot_return_r <= direct_slot_read_r;
    direct_slot_root_read_r <= i_direct_slot_root;
    direct_slot_root_return_r <= direct_slot_root_read_r;
    direct_line_read_r <= i_direct_slot_valid ?
        i_direct_slot_addr : lookup_2_r.key[KEY_ROOT_LSB+:ROOT_BITS];
    direct_line_return_r <= direct_line_read_r;
    if (!i_rst_n) begin
      direct_read_r <= '0;
      direct_return_r <= '0;
      direct_slot_read_r <= 1'b0;
      direct_slot_return_r <= 1'b0;
    end
  end

  // fence select and direct data, for edge n+5
  assign root_is_fence = root_4_r.format == FORMAT_FENCE;
  assign fence_error   = root_read_4_r && root_is_fence && (root_fence_uncorrectable != '0);
  assign direct_error  = direct_read_4_r && direct_uncorrectable[direct_index_4_r];

  // The highest entry at or below the key is picked within each word and then across the four
  // words, which keeps the 32-way select two short one-hot levels deep after the compare.
  always_comb begin
    for (int unsigned w = 0; w < NODE_WORDS; w++) begin
      fence_word_line[w] = '0;
      for (int unsigned i = 0; i < FENCE_ENTRIES_PER_WORD; i++) begin
        fence_candidate[w][i] = root_fence_rdata.entry[w*FENCE_ENTRIES_PER_WORD+i].valid &&
            (root_fence_rdata.entry[w*FENCE_ENTRIES_PER_WORD+i].boundary <=
             lookup_4_r.key[KEY_ROOT_LSB+:ROOT_BITS]);
      end
      for (int unsigned i = 0; i < FENCE_ENTRIES_PER_WORD; i++) begin
        fence_pick[w][i] = (fence_candidate[w] >> i) == FENCE_ENTRIES_PER_WORD'(1'b1);
        fence_word_line[w] = fence_word_line[w] | ({ROOT_LINE_W{fence_pick[w][i]}} &
            root_fence_rdata.entry[w*FENCE_ENTRIES_PER_WORD+i].line);
      end
      fence_word_hit[w] = fence_candidate[w] != '0;
    end
    fence_run_line = '0;
    for (int unsigned w = 0; w < NODE_WORDS; w++) begin
      fence_word_pick[w] = (fence_word_hit >> w) == NODE_WORDS'(1'b1);
      fence_run_line = fence_run_line | ({ROOT_LINE_W{fence_word_pick[w]}} & fence_word_line[w]);
    end
    fence_hit = fence_word_hit != '0;
  end

  // words of the run line that the node occupies
  always_comb begin
    case (root_4_r.format)
      FORMAT_QUARTER: run_words = NODE_WORDS'(2'b01) << root_4_r.quarter;
      FORMAT_HALF: run_words = NODE_WORDS'(2'b11) << root_4_r.quarter;
      FORMAT_LINE, FORMAT_FENCE: run_words = '1;
      default: run_words = '1;
    endcase
  end

  // A fence node whose fence line has no entry at or below the key leaves no run to read, so the
  // root entry is then taken as pass.
  assign root_run_lookup_read = root_read_4_r && !fence_error && !direct_error &&
      (!root_is_fence || fence_hit);

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES_PER_LINE; i++) begin
      run_entry_used_nxt[i] = root_run_lookup_read && run_words[i/ENTRIES_PER_WORD];
    end
    direct_entry_nxt = direct_read_4_r ? direct_rdata[direct_index_4_r] : '0;
    ecc_error_5_nxt  = ecc_error_4_r || fence_error || direct_error;
  end

  always_ff @(posedge i_clk) begin
    lookup_5_r <= lookup_4_r;
    miss_action_5_r <= miss_action_4_r;
    default_best_5_r <= default_best_4_r;
    direct_entry_5_r <= direct_entry_nxt;
    run_entry_used_5_r <= run_entry_used_nxt;
    ecc_error_5_r <= ecc_error_5_nxt;
    generation_5_r <= generation_4_r;
    if (!i_rst_n) begin
      lookup_5_r.valid <= 1'b0;
      default_best_5_r.valid <= 1'b0;
      direct_entry_5_r.leaf_valid <= 1'b0;
      direct_entry_5_r.child_valid <= 1'b0;
      run_entry_used_5_r <= '0;
      ecc_error_5_r <= 1'b0;
    end
  end

  // root run port, sampled at edge n+5
  assign root_run_init = i_init_active && (32'(i_init_index) < ROOT_RUN_LINES);
  assign root_run_slot_read = !root_run_init && i_root_run_slot_valid && !i_root_run_slot_write;

  always_comb begin
    root_run_ram_en = root_run_init || i_root_run_slot_valid || root_run_lookup_read;
    root_run_ram_we = root_run_init || (i_root_run_slot_valid && i_root_run_slot_write);
    root_run_ram_addr = RUN_ADDR_W'(root_is_fence ? LINE_W'(fence_run_line) : root_4_r.line);
    root_run_ram_wdata = '0;
    root_run_ram_wmask = '1;
    root_run_ram_poison = '0;
    if (root_run_init) begin
      root_run_ram_addr = i_init_index[RUN_ADDR_W-1:0];
    end else if (i_root_run_slot_valid) begin
      root_run_ram_addr   = i_root_run_slot_addr;
      root_run_ram_wdata  = i_root_run_slot_wdata;
      root_run_ram_wmask  = i_root_run_slot_wmask;
      root_run_ram_poison = i_root_run_slot_poison;
    end
  end

  kl_ram #(
      .DEPTH (ROOT_RUN_LINES),
      .WORDS (NODE_WORDS),
      .WORD_W(ROOT_RUN_QUARTER_W)
  ) u_root_run_ram (
      .i_clk          (i_clk),
      .i_en           (root_run_ram_en),
      .i_we           (root_run_ram_we),
      .i_addr         (root_run_ram_addr),
      .i_wdata        (root_run_ram_wdata),
      .i_wmask        (root_run_ram_wmask),
      .i_poison       (root_run_ram_poison),
      .o_rdata        (root_run_rdata),
      .o_corrected    (root_run_corrected),
      .o_uncorrectable(root_run_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    root_run_read_r <= root_run_ram_en && !root_run_ram_we;
    root_run_return_r <= root_run_read_r;
    root_run_slot_read_r <= root_run_slot_read;
    root_run_slot_return_r <= root_run_slot_read_r;
    root_run_line_read_r <= root_run_ram_addr;
    root_run_line_return_r <= root_run_line_read_r;
    if (!i_rst_n) begin
      root_run_read_r <= 1'b0;
      root_run_return_r <= 1'b0;
      root_run_slot_read_r <= 1'b0;
      root_run_slot_return_r <= 1'b0;
    end
  end

  // pass-through match, ready before the run data returns
  always_comb begin
    pass_best_nxt = default_best_5_r;
    if (direct_entry_5_r.leaf_valid) begin
      pass_best_nxt = '{
          valid: 1'b1,
          result: direct_entry_5_r.leaf_result,
          length: LENGTH_W'(direct_entry_5_r.leaf_length)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_6_r <= lookup_5_r;
    miss_action_6_r <= miss_action_5_r;
    default_best_6_r <= default_best_5_r;
    pass_best_6_r <= pass_best_nxt;
    direct_leaf_valid_6_r <= direct_entry_5_r.leaf_valid;
    direct_leaf_length_6_r <= direct_entry_5_r.leaf_length;
    direct_child_valid_6_r <= direct_entry_5_r.child_valid;
    direct_child_6_r <= direct_entry_5_r.child;
    run_entry_used_6_r <= run_entry_used_5_r;
    ecc_error_6_r <= ecc_error_5_r;
    generation_6_r <= generation_5_r;
    if (!i_rst_n) begin
      lookup_6_r.valid <= 1'b0;
      default_best_6_r.valid <= 1'b0;
      pass_best_6_r.valid <= 1'b0;
      direct_leaf_valid_6_r <= 1'b0;
      direct_child_valid_6_r <= 1'b0;
      run_entry_used_6_r <= '0;
      ecc_error_6_r <= 1'b0;
    end
  end

  // root combine, for edge n+7
  kl_root_combine u_root_combine (
      .i_line              (root_run_rdata),
      .i_entry_used        (run_entry_used_6_r),
      .i_key               (lookup_6_r.key[KEY_ROOT_LSB+:ROOT_BITS]),
      .i_direct_leaf_valid (direct_leaf_valid_6_r),
      .i_direct_leaf_length(direct_leaf_length_6_r),
      .i_direct_child_valid(direct_child_valid_6_r),
      .i_direct_child      (direct_child_6_r),
      .i_pass_best         (pass_best_6_r),
      .i_default_best      (default_best_6_r),
      .o_best              (combined_best),
      .o_child_valid       (combined_child_valid),
      .o_child             (combined_child)
  );

  always_comb begin
    for (int unsigned w = 0; w < NODE_WORDS; w++) begin
      run_words_used[w] = run_entry_used_6_r[w*ENTRIES_PER_WORD];
    end
  end

  assign run_error = (root_run_uncorrectable & run_words_used) != '0;
  assign token_ecc_error = ecc_error_6_r || run_error;

  always_comb begin
    o_token.lookup = lookup_6_r;
    o_token.miss_action = miss_action_6_r;
    o_token.best = token_ecc_error ? '0 : combined_best;
    o_token.walk_active = combined_child_valid && !token_ecc_error;
    o_token.node = combined_child;
    o_token.ecc_error = token_ecc_error;
    o_token.generation = generation_6_r;
  end

  // slot read data
  assign o_descriptor_slot_rvalid = descriptor_slot_return_r;
  assign o_descriptor_slot_rdata = descriptor_rdata;
  assign o_descriptor_slot_rerror = descriptor_uncorrectable;
  assign o_descriptor_slot_rcorrected = descriptor_corrected;
  assign o_root_fence_slot_rvalid = root_fence_slot_return_r;
  assign o_root_fence_slot_rdata = root_fence_rdata;
  assign o_root_fence_slot_rerror = root_fence_uncorrectable;
  assign o_root_fence_slot_rcorrected = root_fence_corrected;
  assign o_root_run_slot_rvalid = root_run_slot_return_r;
  assign o_root_run_slot_rdata = root_run_rdata;
  assign o_root_run_slot_rerror = root_run_uncorrectable;
  assign o_root_run_slot_rcorrected = root_run_corrected;
  assign o_direct_slot_rvalid = direct_slot_return_r;
  assign o_direct_slot_rdata = direct_rdata[direct_slot_root_return_r];
  assign o_direct_slot_rerror = direct_uncorrectable[direct_slot_root_return_r];
  assign o_direct_slot_rcorrected = direct_corrected[direct_slot_root_return_r];

  // ecc events, a lookup counting the run line's words of its node and a slot read every word
  logic [NODE_WORDS-1:0] run_counted;

  assign run_counted = root_run_slot_return_r ? '1 : run_words_used;

  always_comb begin
    o_ecc[ECC_DESCRIPTOR] = '{
        lookup: !descriptor_slot_return_r,
        corrected: descriptor_return_r && descriptor_corrected,
        uncorrectable: descriptor_return_r && descriptor_uncorrectable,
        memory: MEM_DESCRIPTOR,
        line: ECC_LINE_W'(descriptor_line_return_r)
    };
    o_ecc[ECC_ROOT_FENCE] = '{
        lookup: !root_fence_slot_return_r,
        corrected: root_fence_return_r && (root_fence_corrected != '0),
        uncorrectable: root_fence_return_r && (root_fence_uncorrectable != '0),
        memory: MEM_ROOT_FENCE,
        line: ECC_LINE_W'(root_fence_line_return_r)
    };
    o_ecc[ECC_ROOT_RUN] = '{
        lookup: !root_run_slot_return_r,
        corrected: root_run_return_r && ((root_run_corrected & run_counted) != '0),
        uncorrectable: root_run_return_r && ((root_run_uncorrectable & run_counted) != '0),
        memory: MEM_ROOT_RUN,
        line: ECC_LINE_W'(root_run_line_return_r)
    };
    for (int unsigned i = 0; i < NUM_DIRECT_ROOTS; i++) begin
      o_ecc[ECC_DIRECT+i] = '{
          lookup: !direct_slot_return_r,
          corrected: direct_return_r[i] && direct_corrected[i],
          uncorrectable: direct_return_r[i] && direct_uncorrectable[i],
          memory: 8'(MEM_DIRECT) + 8'(i),
          line: ECC_LINE_W'(direct_line_return_r)
      };
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_descriptor_slot_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_descriptor_slot_valid |-> (i_slot == DESCRIPTOR_SLOT));

  a_root_fence_slot_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_root_fence_slot_valid |-> (i_slot == ROOT_FENCE_SLOT));

  a_direct_slot_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_direct_slot_valid |-> (i_slot == DIRECT_SLOT));

  a_root_run_slot_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_root_run_slot_valid |-> (i_slot == ROOT_RUN_SLOT));

  a_flip_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flip_valid |-> (i_slot == DESCRIPTOR_SLOT));

  a_no_slot_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_active |-> !(i_descriptor_slot_valid || i_root_fence_slot_valid ||
      i_root_run_slot_valid || i_direct_slot_valid));

  a_no_lookup_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_active |-> !(i_lookup.valid || root_fence_lookup_read || (direct_lookup_read != '0) ||
      root_run_lookup_read));

  a_descriptor_slot_meets_no_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_descriptor_slot_valid && i_lookup.valid));

  a_root_fence_slot_meets_no_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_root_fence_slot_valid && root_fence_lookup_read));

  a_direct_slot_meets_no_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_direct_slot_valid && (direct_lookup_read != '0)));

  a_root_run_slot_meets_no_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_root_run_slot_valid && root_run_lookup_read));

  a_lookup_reads_follow_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (root_read_3_r || direct_read_3_r || ecc_error_3_r) |-> lookup_3_r.valid);

  a_run_read_without_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) root_run_lookup_read |-> !ecc_error_4_r);

  a_token_walk_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_token.walk_active |-> (o_token.lookup.valid && !o_token.ecc_error));

  a_token_error_no_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_token.ecc_error |-> !o_token.best.valid);

  a_token_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_token.lookup.valid |-> !(o_token.best.valid || o_token.walk_active || o_token.ecc_error));
`endif

endmodule
