module kl_pool_search
  import kl_pkg::*;
  import kl_pool_pkg::*;
#(
    parameter  int unsigned LINES      = 1024,
    parameter  int unsigned LEAF_LINES = 128,
    localparam int unsigned UNIT_W     = $clog2(LINES) + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // initialization and acceptance
    output logic o_ready,
    output logic o_open,

    // operation, accepted at the edge where i_start is high
    input logic               i_start,
    input logic               i_fill,
    input kind_e              i_kind,
    input logic               i_release,
    input logic  [UNIT_W-1:0] i_unit,

    // result, in the cycle before the edge that writes the bitmaps, where a fill may be cancelled
    input  logic                   i_cancel,
    output logic                   o_done,
    output logic                   o_done_fill,
    output kind_e                  o_done_kind,
    output logic                   o_done_release,
    output logic      [UNIT_W-1:0] o_done_unit,
    output logic      [       3:0] o_done_old_mask,
    output logic      [       3:0] o_done_new_mask,
    output category_e              o_done_old_category,
    output category_e              o_done_new_category,
    output logic                   o_done_leaf,
    output logic                   o_done_missed,

    // errors
    output logic o_corrected,
    output logic o_uncorrectable
);

  localparam int unsigned LINE_INDEX_W = UNIT_W - 2;
  localparam int unsigned MASK_WORDS = (LINES + LINES_PER_WORD - 1) / LINES_PER_WORD;
  localparam int unsigned GROUPS = (MASK_WORDS + WORDS_PER_GROUP - 1) / WORDS_PER_GROUP;
  localparam int unsigned MASK_ADDR_W = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned INDEX_W = $clog2(WORDS_PER_GROUP);
  localparam int unsigned SLOT_INDEX_W = $clog2(LINES_PER_WORD);
  localparam int unsigned LEVEL1_W = CATEGORIES * WORDS_PER_GROUP;
  localparam int unsigned STAGES = 5;

  // initial contents: lines below LINES free, leaf-backed below LEAF_LINES
  localparam int unsigned LEAF_WORDS = (LEAF_LINES + LINES_PER_WORD - 1) / LINES_PER_WORD;
  localparam int unsigned FIRST_PLAIN_WORD = LEAF_LINES / LINES_PER_WORD;
  localparam bit HAS_PLAIN = LEAF_LINES < LINES;
  localparam int unsigned LAST_WORD_LINES = LINES - (MASK_WORDS - 1) * LINES_PER_WORD;

  function automatic logic [MASK_WORD_W-1:0] last_word_masks();
    logic [MASK_WORD_W-1:0] masks;
    masks = '0;
    for (int unsigned i = 0; i < LINES_PER_WORD; i++) begin
      if (i < LAST_WORD_LINES) masks[4*i+:4] = 4'b1111;
    end
    return masks;
  endfunction

  function automatic logic [CATEGORIES-1:0][GROUPS-1:0] initial_summary();
    logic [CATEGORIES-1:0][GROUPS-1:0] summary;
    summary = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (int'(g * WORDS_PER_GROUP) < int'(LEAF_WORDS)) summary[CATEGORY_L][g] = 1'b1;
      if (HAS_PLAIN && ((g + 1) * WORDS_PER_GROUP > FIRST_PLAIN_WORD)) begin
        summary[CATEGORY_F][g] = 1'b1;
      end
    end
    return summary;
  endfunction

  localparam logic [MASK_WORD_W-1:0] LAST_WORD_MASKS = last_word_masks();
  localparam logic [CATEGORIES-1:0][GROUPS-1:0] INITIAL_SUMMARY = initial_summary();

  // best-fit order of categories per kind, lending L last
  function automatic category_e choose_category(kind_e kind, logic [CATEGORIES-1:0] available);
    case (kind)
      KIND_QUARTER: begin
        if (available[CATEGORY_A]) return CATEGORY_A;
        if (available[CATEGORY_D]) return CATEGORY_D;
        if (available[CATEGORY_C]) return CATEGORY_C;
        if (available[CATEGORY_B]) return CATEGORY_B;
        if (available[CATEGORY_F]) return CATEGORY_F;
        if (available[CATEGORY_L]) return CATEGORY_L;
      end
      KIND_HALF: begin
        if (available[CATEGORY_B]) return CATEGORY_B;
        if (available[CATEGORY_C]) return CATEGORY_C;
        if (available[CATEGORY_F]) return CATEGORY_F;
        if (available[CATEGORY_L]) return CATEGORY_L;
      end
      KIND_LINE: begin
        if (available[CATEGORY_F]) return CATEGORY_F;
        if (available[CATEGORY_L]) return CATEGORY_L;
      end
      default: begin
        if (available[CATEGORY_L]) return CATEGORY_L;
      end
    endcase
    return CATEGORY_NONE;
  endfunction

  // initialization
  logic initializing_r;
  logic initializing_nxt;
  logic [MASK_ADDR_W-1:0] init_word_r;
  logic [MASK_ADDR_W-1:0] init_word_nxt;
  logic init_last;
  logic init_group;
  logic [LEVEL1_W-1:0] init_level1;

  // operation in flight
  logic [STAGES-1:0] stage_r;
  logic [STAGES-1:0] stage_nxt;
  logic fill_r;
  logic release_r;
  kind_e kind_r;
  logic [UNIT_W-1:0] unit_r;
  category_e category_r;
  logic [GROUP_W-1:0] group_r;
  logic [INDEX_W-1:0] index_r;
  logic [CATEGORIES-1:0] others_r;
  logic [LINES_PER_WORD-1:0] leaf_lines_r;
  logic missed_r;


  logic [CATEGORIES-1:0][GROUPS-1:0] summary_r;
  logic [CATEGORIES-1:0][GROUPS-1:0] summary_nxt;

  // bit j of category c of a level-1 word at c * 64 + j
  logic level1_en;
  logic level1_we;
  logic [GROUP_W-1:0] level1_addr;
  logic [LEVEL1_W-1:0] level1_wdata;
  logic [LEVEL1_W-1:0] level1_rdata;
  logic [CATEGORIES-1:0] level1_corrected;
  logic [CATEGORIES-1:0] level1_uncorrectable;

  logic mask_en;
  logic mask_we;
  logic [MASK_ADDR_W-1:0] mask_addr;
  logic [MASK_WORD_W-1:0] mask_wdata;
  logic [MASK_WORD_W-1:0] mask_rdata;
  logic mask_corrected;
  logic mask_uncorrectable;

  // first stage: category and group
  logic [CATEGORIES-1:0] present;
  category_e category;
  logic [GROUPS-1:0] group_bits;
  logic [GROUP_W-1:0] group;
  logic [31:0] own_line;
  logic [31:0] own_word;

  // third stage: word in the group
  logic [WORDS_PER_GROUP-1:0] word_bits;
  logic [INDEX_W-1:0] index;
  logic [CATEGORIES-1:0] others;
  logic [31:0] word_number;
  logic [LINES_PER_WORD-1:0] leaf_lines;

  // fifth stage: line, new mask and write-back
  category_e line_categories[LINES_PER_WORD];
  logic [LINES_PER_WORD-1:0] line_match;
  logic [SLOT_INDEX_W-1:0] slot;
  logic [3:0] old_mask;
  logic [3:0] new_mask;
  logic [3:0] piece;
  logic [1:0] quarter;
  category_e old_category;
  category_e new_category;
  logic [CATEGORIES-1:0] word_presence;
  logic [LEVEL1_W-1:0] level1_update;
  logic [MASK_WORD_W-1:0] mask_update;
  logic missed;
  logic [LINE_INDEX_W-1:0] line;

  assign o_ready = !initializing_r;
  assign o_open = !initializing_r && ((stage_r == '0) || stage_r[STAGES-1]);

  // initialization pass, one mask word and one level-1 word per cycle
  assign init_last = init_word_r == MASK_ADDR_W'(MASK_WORDS - 1);
  assign init_group = 32'(init_word_r) < GROUPS;
  assign initializing_nxt = initializing_r && !init_last;
  assign init_word_nxt = initializing_r ? init_word_r + 1'b1 : init_word_r;

  always_comb begin
    init_level1 = '0;
    for (int unsigned j = 0; j < WORDS_PER_GROUP; j++) begin
      logic [31:0] word;
      word = (32'(init_word_r) << INDEX_W) | j;
      if (int'(word) < int'(LEAF_WORDS)) init_level1[CATEGORY_L*WORDS_PER_GROUP+j] = 1'b1;
      if (HAS_PLAIN && (int'(word) >= int'(FIRST_PLAIN_WORD)) && (word < MASK_WORDS)) begin
        init_level1[CATEGORY_F*WORDS_PER_GROUP+j] = 1'b1;
      end
    end
  end

  assign stage_nxt = {stage_r[STAGES-2:0], i_start};

  // first stage
  always_comb begin
    for (int unsigned c = 0; c < CATEGORIES; c++) begin
      present[c] = |summary_r[c];
    end
  end

  assign category = choose_category(kind_r, present);
  assign own_line = 32'(unit_r[UNIT_W-1:2]);
  assign own_word = own_line >> SLOT_INDEX_W;

  always_comb begin
    group_bits = '0;
    if (category != CATEGORY_NONE) group_bits = summary_r[category];
    group = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (group_bits[i]) group = GROUP_W'(i);
    end
    if (!fill_r) group = GROUP_W'(own_word >> INDEX_W);
  end

  // third stage
  always_comb begin
    word_bits = '0;
    if (category_r != CATEGORY_NONE) begin
      word_bits = level1_rdata[category_r*WORDS_PER_GROUP+:WORDS_PER_GROUP];
    end
    index = '0;
    for (int i = WORDS_PER_GROUP - 1; i >= 0; i--) begin
      if (word_bits[i]) index = INDEX_W'(i);
    end
    if (!fill_r) index = own_word[INDEX_W-1:0];
  end

  always_comb begin
    for (int unsigned c = 0; c < CATEGORIES; c++) begin
      logic [WORDS_PER_GROUP-1:0] bits;
      bits = level1_rdata[c*WORDS_PER_GROUP+:WORDS_PER_GROUP];
      bits[index] = 1'b0;
      others[c] = |bits;
    end
  end

  // fourth stage
  assign word_number = (32'(group_r) << INDEX_W) | 32'(index_r);

  always_comb begin
    for (int unsigned i = 0; i < LINES_PER_WORD; i++) begin
      leaf_lines[i] = int'((word_number << SLOT_INDEX_W) | i) < int'(LEAF_LINES);
    end
  end

  // fifth stage
  always_comb begin
    for (int unsigned i = 0; i < LINES_PER_WORD; i++) begin
      line_categories[i] = line_category(mask_rdata[4*i+:4], leaf_lines_r[i]);
      line_match[i] = line_categories[i] == category_r;
    end
    slot = '0;
    for (int i = LINES_PER_WORD - 1; i >= 0; i--) begin
      if (line_match[i]) slot = SLOT_INDEX_W'(i);
    end
    if (!fill_r) slot = own_line[SLOT_INDEX_W-1:0];
  end

  always_comb begin
    old_mask = mask_rdata[4*slot+:4];
    old_category = line_categories[slot];
    if (fill_r) begin
      quarter = carve_quarter(kind_r, category_r, old_mask);
      piece = piece_bits(kind_r, quarter);
      new_mask = i_cancel ? old_mask : old_mask & ~piece;
      missed = (category_r == CATEGORY_NONE) || !line_match[slot] || missed_r;
    end else begin
      quarter = unit_r[1:0];
      piece = piece_bits(kind_r, quarter);
      new_mask = old_mask | piece;
      missed = (old_mask & piece) != '0;
    end
    new_category = line_category(new_mask, leaf_lines_r[slot]);
  end

  always_comb begin
    word_presence = '0;
    for (int unsigned i = 0; i < LINES_PER_WORD; i++) begin
      if ((SLOT_INDEX_W'(i) != slot) && (line_categories[i] != CATEGORY_NONE)) begin
        word_presence[line_categories[i]] = 1'b1;
      end
    end
    if (new_category != CATEGORY_NONE) word_presence[new_category] = 1'b1;
  end

  always_comb begin
    mask_update = mask_rdata;
    mask_update[4*slot+:4] = new_mask;
    level1_update = level1_rdata;
    for (int unsigned c = 0; c < CATEGORIES; c++) begin
      level1_update[c*WORDS_PER_GROUP+32'(index_r)] = word_presence[c];
    end
  end

  always_comb begin
    summary_nxt = summary_r;
    if (stage_r[STAGES-1]) begin
      for (int unsigned c = 0; c < CATEGORIES; c++) begin
        summary_nxt[c][group_r] = others_r[c] || word_presence[c];
      end
    end
  end

  assign line = LINE_INDEX_W'((word_number << SLOT_INDEX_W) | 32'(slot));

  // ram ports
  always_comb begin
    level1_en = 1'b0;
    level1_we = 1'b0;
    level1_addr = group;
    level1_wdata = level1_update;
    if (initializing_r) begin
      level1_en = init_group;
      level1_we = 1'b1;
      level1_addr = GROUP_W'(init_word_r);
      level1_wdata = init_level1;
    end else if (stage_r[0]) begin
      level1_en = 1'b1;
    end else if (stage_r[STAGES-1]) begin
      level1_en   = 1'b1;
      level1_we   = 1'b1;
      level1_addr = group_r;
    end
  end

  always_comb begin
    mask_en = 1'b0;
    mask_we = 1'b0;
    mask_addr = MASK_ADDR_W'((32'(group_r) << INDEX_W) | 32'(index));
    mask_wdata = mask_update;
    if (initializing_r) begin
      mask_en = 1'b1;
      mask_we = 1'b1;
      mask_addr = init_word_r;
      mask_wdata = init_last ? LAST_WORD_MASKS : '1;
    end else if (stage_r[2]) begin
      mask_en = 1'b1;
    end else if (stage_r[STAGES-1]) begin
      mask_en   = 1'b1;
      mask_we   = 1'b1;
      mask_addr = MASK_ADDR_W'(word_number);
    end
  end

  kl_ram #(
      .DEPTH (GROUPS),
      .WORDS (CATEGORIES),
      .WORD_W(WORDS_PER_GROUP)
  ) u_level1 (
      .i_clk          (i_clk),
      .i_en           (i_rst_n && level1_en),
      .i_we           (level1_we),
      .i_addr         (level1_addr),
      .i_wdata        (level1_wdata),
      .i_wmask        ('1),
      .i_poison       ('0),
      .o_rdata        (level1_rdata),
      .o_corrected    (level1_corrected),
      .o_uncorrectable(level1_uncorrectable)
  );

  kl_ram #(
      .DEPTH (MASK_WORDS),
      .WORDS (1),
      .WORD_W(MASK_WORD_W)
  ) u_masks (
      .i_clk          (i_clk),
      .i_en           (i_rst_n && mask_en),
      .i_we           (mask_we),
      .i_addr         (mask_addr),
      .i_wdata        (mask_wdata),
      .i_wmask        (1'b1),
      .i_poison       (1'b0),
      .o_rdata        (mask_rdata),
      .o_corrected    (mask_corrected),
      .o_uncorrectable(mask_uncorrectable)
  );

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      initializing_r <= 1'b1;
      init_word_r <= '0;
      stage_r <= '0;
      summary_r <= INITIAL_SUMMARY;
    end else begin
      initializing_r <= initializing_nxt;
      init_word_r <= init_word_nxt;
      stage_r <= stage_nxt;
      summary_r <= summary_nxt;
    end
  end

  // operation fields, qualified by stage_r
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      fill_r <= i_fill;
      kind_r <= i_kind;
      release_r <= i_release;
      unit_r <= i_unit;
    end
    if (stage_r[0]) begin
      category_r <= fill_r ? category : CATEGORY_NONE;
      group_r <= group;
    end
    if (stage_r[2]) begin
      index_r  <= index;
      others_r <= others;
      missed_r <= fill_r && (word_bits == '0);
    end
    if (stage_r[3]) begin
      leaf_lines_r <= leaf_lines;
    end
  end

  // A cancelled fill writes its line back unchanged, for a budget returned while it was in flight.
  assign o_done = stage_r[STAGES-1];
  assign o_done_fill = fill_r;
  assign o_done_kind = kind_r;
  assign o_done_release = release_r;
  assign o_done_unit = {line, quarter};
  assign o_done_old_mask = old_mask;
  assign o_done_new_mask = new_mask;
  assign o_done_old_category = old_category;
  assign o_done_new_category = new_category;
  assign o_done_leaf = leaf_lines_r[slot];
  assign o_done_missed = missed;

  // a word is checked in the cycle its read data is used
  assign o_corrected = (stage_r[2] && (|level1_corrected)) || (stage_r[4] && mask_corrected);
  assign o_uncorrectable = (stage_r[2] && (|level1_uncorrectable)) ||
      (stage_r[4] && mask_uncorrectable);

  // configuration checks
  if (LINES < 2) begin : g_bad_lines
    $error("a pool needs at least two lines");
  end
  if (LEAF_LINES > LINES) begin : g_bad_leaf_lines
    $error("leaf-backed lines must be pool lines");
  end

  // assertions
`ifndef SYNTHESIS
  a_start_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_open);

  a_one_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(stage_r));

  a_start_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !$isunknown(
      {i_fill, i_kind, i_release, i_unit}
  ));

  a_own_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !i_fill |-> (32'(i_unit[UNIT_W-1:2]) < LINES));

  a_cancel_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel |-> (o_done && o_done_fill));

  a_fill_category :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_r[0] && fill_r |-> (category != CATEGORY_NONE));
`endif

endmodule
