package kl_result_tb_pkg;
  import kl_pkg::*;

  localparam int unsigned TB_GROUPS = NUM_ECMP_GROUPS;
  localparam int unsigned TB_HOPS = NUM_NEXT_HOPS;
  localparam int unsigned BOUNDARY_WORD_W = 64;
  localparam int unsigned BOUNDARY_WORDS = 8;

  // fault state of one stored word
  localparam int unsigned CLEAN = 0;
  localparam int unsigned SINGLE = 1;
  localparam int unsigned DOUBLE = 2;

  // reference secded code, written from the code's definition
  function automatic int unsigned hamming_bits(int unsigned data_w);
    int unsigned r;
    r = 0;
    while ((1 << r) < data_w + r + 1) r++;
    return r;
  endfunction

  function automatic int unsigned check_bits(int unsigned data_w);
    return hamming_bits(data_w) + 1;
  endfunction

  function automatic logic [7:0] encode_check(logic [63:0] data, int unsigned data_w);
    logic [7:0] check;
    int unsigned r;
    int unsigned position;
    int unsigned next_data;
    r = hamming_bits(data_w);
    check = '0;
    position = 0;
    next_data = 0;
    while (next_data < data_w) begin
      position++;
      if ((position & (position - 1)) == 0) continue;
      for (int j = 0; j < r; j++) begin
        if (((position >> j) & 1) == 1) check[j] = check[j] ^ data[next_data];
      end
      next_data++;
    end
    for (int i = 0; i < data_w; i++) check[r] = check[r] ^ data[i];
    for (int j = 0; j < r; j++) check[r] = check[r] ^ check[j];
    return check;
  endfunction

  // codeword {check, data}, right-aligned
  function automatic logic [71:0] encode(logic [63:0] data, int unsigned data_w, bit poison);
    logic [ 7:0] check;
    logic [71:0] word;
    check = encode_check(data, data_w);
    if (poison) check[1:0] = ~check[1:0];
    word = '0;
    for (int i = 0; i < data_w; i++) word[i] = data[i];
    for (int j = 0; j < check_bits(data_w); j++) word[data_w+j] = check[j];
    return word;
  endfunction

  typedef struct {
    logic valid;
    logic read;
    logic [CB_INDEX_W-1:0] cb_index;
    epoch_t epoch;
    action_e miss_action;
    logic match;
    logic [LENGTH_W-1:0] length;
    logic [NEXT_HOP_W-1:0] index;
    logic ecc_error;
  } hop_pending_t;

  typedef struct {
    logic [CB_INDEX_W-1:0] cb_index;
    epoch_t epoch;
    response_t response;
  } expected_response_t;

  typedef struct {
    logic corrected;
    logic uncorrectable;
    logic [23:0] line;
  } expected_event_t;

  typedef struct {
    logic [ECMP_LINE_W-1:0] line;
    logic [ECMP_MEMBERS+BOUNDARY_WORDS-1:0] rerror;
  } expected_ecmp_read_t;

  typedef struct {
    logic [NEXT_HOP_ENTRY_W-1:0] entry;
    logic rerror;
  } expected_hop_read_t;

  // memory image and member choice as the interface defines them
  class result_model;
    logic [NEXT_HOP_W-1:0] member[TB_GROUPS][ECMP_MEMBERS];
    logic [BOUNDARY_WORD_W*BOUNDARY_WORDS-1:0] boundary_line[TB_GROUPS];
    int unsigned member_fault[TB_GROUPS][ECMP_MEMBERS];
    int unsigned boundary_fault[TB_GROUPS][BOUNDARY_WORDS];
    logic [NEXT_HOP_ENTRY_W-1:0] hop_entry[TB_HOPS];
    int unsigned hop_fault[TB_HOPS];

    function automatic int unsigned last_member(int unsigned group);
      return int'(boundary_line[group][509:504]);
    endfunction

    function automatic int unsigned boundary(int unsigned group, int unsigned i);
      return int'(boundary_line[group][8*i+:8]);
    endfunction

    // number of boundaries b[i] with i < L and b[i] <= h
    function automatic int unsigned chosen_member(int unsigned group, logic [7:0] fold);
      int unsigned count;
      count = 0;
      for (int unsigned i = 0; i < ECMP_BOUNDARIES; i++) begin
        if (i < last_member(group) && boundary(group, i) <= int'(fold)) count++;
      end
      return count;
    endfunction

    function automatic logic boundary_uncorrectable(int unsigned group);
      for (int w = 0; w < BOUNDARY_WORDS; w++) begin
        if (boundary_fault[group][w] == DOUBLE) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic expected_event_t member_event(int unsigned group);
      expected_event_t e;
      e = '{corrected: 1'b0, uncorrectable: 1'b0, line: 24'(group)};
      for (int m = 0; m < ECMP_MEMBERS; m++) begin
        if (member_fault[group][m] == SINGLE) e.corrected = 1'b1;
        if (member_fault[group][m] == DOUBLE) e.uncorrectable = 1'b1;
      end
      return e;
    endfunction

    // a lookup counts its chosen member's word, and nothing behind an uncorrectable boundary word
    function automatic expected_event_t member_lookup_event(int unsigned group,
                                                            int unsigned member);
      expected_event_t e;
      e = '{corrected: 1'b0, uncorrectable: 1'b0, line: 24'(group)};
      if (boundary_uncorrectable(group)) return e;
      e.corrected = member_fault[group][member] == SINGLE;
      e.uncorrectable = member_fault[group][member] == DOUBLE;
      return e;
    endfunction

    function automatic expected_event_t boundary_event(int unsigned group);
      expected_event_t e;
      e = '{corrected: 1'b0, uncorrectable: 1'b0, line: 24'(group)};
      for (int w = 0; w < BOUNDARY_WORDS; w++) begin
        if (boundary_fault[group][w] == SINGLE) e.corrected = 1'b1;
        if (boundary_fault[group][w] == DOUBLE) e.uncorrectable = 1'b1;
      end
      return e;
    endfunction

    function automatic expected_event_t hop_event(int unsigned index);
      return
      '{
          corrected: hop_fault[index] == SINGLE,
          uncorrectable: hop_fault[index] == DOUBLE,
          line: 24'(index)
      }
      ;
    endfunction

    function automatic expected_ecmp_read_t ecmp_read(int unsigned group);
      expected_ecmp_read_t r;
      for (int m = 0; m < ECMP_MEMBERS; m++) begin
        r.line[512+16*m+:16] = member[group][m];
        r.rerror[m] = member_fault[group][m] == DOUBLE;
      end
      r.line[511:0] = boundary_line[group];
      for (int w = 0; w < BOUNDARY_WORDS; w++) begin
        r.rerror[ECMP_MEMBERS+w] = boundary_fault[group][w] == DOUBLE;
      end
      return r;
    endfunction

    // slot write, per word
    function automatic void ecmp_write(int unsigned group, logic [ECMP_LINE_W-1:0] line,
                                       logic [ECMP_MEMBERS+BOUNDARY_WORDS-1:0] mask,
                                       logic [ECMP_MEMBERS+BOUNDARY_WORDS-1:0] poison);
      for (int m = 0; m < ECMP_MEMBERS; m++) begin
        if (mask[m]) begin
          member[group][m] = line[512+16*m+:16];
          member_fault[group][m] = poison[m] ? DOUBLE : CLEAN;
        end
      end
      for (int w = 0; w < BOUNDARY_WORDS; w++) begin
        if (mask[ECMP_MEMBERS+w]) begin
          boundary_line[group][64*w+:64] = line[64*w+:64];
          boundary_fault[group][w] = poison[ECMP_MEMBERS+w] ? DOUBLE : CLEAN;
        end
      end
    endfunction

    function automatic void hop_write(int unsigned index, logic [NEXT_HOP_ENTRY_W-1:0] entry,
                                      bit poison);
      hop_entry[index] = entry;
      hop_fault[index] = poison ? DOUBLE : CLEAN;
    endfunction

    // response table of the interface
    function automatic response_t respond(logic ecc_error, logic match, action_e miss_action,
                                          logic [NEXT_HOP_W-1:0] index, logic [LENGTH_W-1:0] length,
                                          logic [NEXT_HOP_ENTRY_W-1:0] entry);
      response_t r;
      r = '0;
      if (ecc_error) begin
        r.action = ACTION_PUNT;
        r.ecc_error = 1'b1;
      end else if (!match) begin
        r.action = miss_action;
      end else begin
        case (entry[1:0])
          2'd0: r.action = ACTION_FORWARD;
          2'd1: r.action = ACTION_DROP;
          default: r.action = ACTION_PUNT;
        endcase
        r.next_hop = index;
        r.match = 1'b1;
        r.length = length;
      end
      return r;
    endfunction
  endclass

endpackage
