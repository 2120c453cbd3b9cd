package kl_pool_pkg;

  // line categories, numbered as the bits of a level-1 word
  localparam int unsigned CATEGORIES = 6;
  localparam int unsigned CATEGORY_W = 3;

  typedef enum logic [CATEGORY_W-1:0] {
    CATEGORY_A    = 3'd0,
    CATEGORY_D    = 3'd1,
    CATEGORY_B    = 3'd2,
    CATEGORY_C    = 3'd3,
    CATEGORY_F    = 3'd4,
    CATEGORY_L    = 3'd5,
    CATEGORY_NONE = 3'd7
  } category_e;

  // piece kinds, numbered as the request slots of a pool
  localparam int unsigned KIND_W = 2;

  typedef enum logic [KIND_W-1:0] {
    KIND_QUARTER = 2'd0,
    KIND_HALF    = 2'd1,
    KIND_LINE    = 2'd2,
    KIND_LEAF    = 2'd3
  } kind_e;

  localparam int unsigned LINES_PER_WORD = 16;
  localparam int unsigned WORDS_PER_GROUP = 64;
  localparam int unsigned MASK_WORD_W = 4 * LINES_PER_WORD;

  function automatic category_e line_category(logic [3:0] mask, logic leaf);
    case (mask)
      4'b0000: return CATEGORY_NONE;
      4'b0001, 4'b0010, 4'b0100, 4'b1000: return CATEGORY_A;
      4'b0101, 4'b1010, 4'b1001, 4'b0110: return CATEGORY_D;
      4'b0011, 4'b1100: return CATEGORY_B;
      4'b1111: return leaf ? CATEGORY_L : CATEGORY_F;
      default: return CATEGORY_C;
    endcase
  endfunction

  function automatic logic [2:0] kind_quarters(kind_e kind);
    case (kind)
      KIND_QUARTER: return 3'd1;
      KIND_HALF: return 3'd2;
      default: return 3'd4;
    endcase
  endfunction

  // mask bits of a piece whose first quarter is quarter
  function automatic logic [3:0] piece_bits(kind_e kind, logic [1:0] quarter);
    case (kind)
      KIND_QUARTER: return 4'b0001 << quarter;
      KIND_HALF: return quarter[1] ? 4'b1100 : 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  // free aligned halves of a partial line
  function automatic logic partial_half(category_e category);
    return (category == CATEGORY_B) || (category == CATEGORY_C);
  endfunction

  function automatic logic [1:0] lowest_quarter(logic [3:0] mask);
    if (mask[0]) return 2'd0;
    if (mask[1]) return 2'd1;
    if (mask[2]) return 2'd2;
    if (mask[3]) return 2'd3;
    return 2'd0;
  endfunction

  // first quarter of the piece carved for kind from a line of the given mask, by best fit
  function automatic logic [1:0] carve_quarter(kind_e kind, category_e category, logic [3:0] mask);
    if (kind == KIND_QUARTER) begin
      if (category == CATEGORY_C) begin
        return (mask[1:0] == 2'b11) ? lowest_quarter(mask & 4'b1100) :
            lowest_quarter(mask & 4'b0011);
      end
      return lowest_quarter(mask);
    end
    if (kind == KIND_HALF) return (mask[1:0] == 2'b11) ? 2'd0 : 2'd2;
    return 2'd0;
  endfunction

endpackage
