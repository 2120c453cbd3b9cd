typedef struct packed {
  bit [3:0]  memory;
  bit [3:0]  unit;
  bit [16:0] line;
  bit [6:0]  word;
} kl_tb_word_ref_t;

function automatic kl_tb_word_ref_t tb_word_ref(kl_tb_memory_e memory, int unsigned unit,
                                                int unsigned line, int unsigned word);
  kl_tb_word_ref_t target;
  target.memory = 4'(memory);
  target.unit   = 4'(unit);
  target.line   = 17'(line);
  target.word   = 7'(word);
  return target;
endfunction

// the testbench's own copy of every line it wrote, and the backdoor that writes them
class kl_tb_image;

  virtual kl_tb_backdoor_if backdoor;

  bit [63:0] descriptor[2*NUM_DESCRIPTORS];
  bit [ROOT_FENCE_LINE_W-1:0] root_fence[TB_ROOT_FENCE_LINES];
  bit [ROOT_RUN_LINE_W-1:0] root_run[TB_ROOT_RUN_LINES];
  bit [DIRECT_ENTRY_W-1:0] direct[NUM_DIRECT_ROOTS][DIRECT_ENTRIES];
  bit [FENCE_LINE_W-1:0] walk_fence[NUM_WALK_STAGES+1][TB_STAGE_FENCE_LINES];
  bit [RUN_LINE_W-1:0] walk_run[NUM_WALK_STAGES+1][TB_STAGE_RUN_LINES];
  bit [LEAF_LINE_W-1:0] walk_leaf[NUM_WALK_STAGES+1][TB_STAGE_LEAF_LINES];
  bit [ECMP_MEMBERS*NEXT_HOP_W-1:0] ecmp_member[NUM_ECMP_GROUPS];
  bit [ECMP_BOUNDARY_WORDS*ECMP_BOUNDARY_WORD_W-1:0] ecmp_boundary[NUM_ECMP_GROUPS];
  bit [NEXT_HOP_ENTRY_W-1:0] next_hop[NUM_NEXT_HOPS];
  bit bank[NUM_VRF];

  // injected bit flips per word, and how many of them are uncorrectable; a scan of errors on
  // every lookup costs more than the simulation once a test injects thousands of single-bit errors
  int unsigned errors[kl_tb_word_ref_t];
  int unsigned uncorrectable_count;

  // Live mode reads every line that a walk touches from the RAM models and decodes it, for tables
  // that the block built itself. Words that did not decode clean are kept with their state (1
  // corrected, 2 uncorrectable).
  bit live;
  int unsigned live_status[kl_tb_word_ref_t];

  function new(virtual kl_tb_backdoor_if backdoor);
    this.backdoor = backdoor;
    clear();
  endfunction

  static function bit [63:0] empty_descriptor();
    descriptor_t value;
    value = '0;
    value.miss_action = ACTION_DROP;
    return 64'(value);
  endfunction

  // the state the initialization pass leaves
  function void clear();
    foreach (descriptor[i]) descriptor[i] = empty_descriptor();
    foreach (root_fence[i]) root_fence[i] = '0;
    foreach (root_run[i]) root_run[i] = '0;
    foreach (direct[i, j]) direct[i][j] = '0;
    foreach (walk_fence[i, j]) walk_fence[i][j] = '0;
    foreach (walk_run[i, j]) walk_run[i][j] = '0;
    foreach (walk_leaf[i, j]) walk_leaf[i][j] = '0;
    foreach (ecmp_member[i]) ecmp_member[i] = '0;
    foreach (ecmp_boundary[i]) ecmp_boundary[i] = '0;
    foreach (next_hop[i]) next_hop[i] = NEXT_HOP_ENTRY_W'(ACTION_DROP);
    foreach (bank[i]) bank[i] = 1'b0;
    errors.delete();
    uncorrectable_count = 0;
    live_status.delete();
  endfunction

  // every RAM model through the backdoor, the host-route ways through their accessor
  function kl_tb_raw_t read_raw(int memory, int unit, int line);
    if (memory == int'(TB_HOST_WAY))
      return kl_tb_host_access::installed == null ? '0 :
          kl_tb_host_access::installed.read_raw(unit, line);
    return backdoor.read_raw(memory, unit, line);
  endfunction

  function void write_raw(int memory, int unit, int line, kl_tb_raw_t value);
    if (memory == int'(TB_HOST_WAY)) begin
      if (kl_tb_host_access::installed != null)
        kl_tb_host_access::installed.write_raw(unit, line, value);
      return;
    end
    backdoor.write_raw(memory, unit, line, value);
  endfunction

  // one line from the RAM model into the copy, corrected, with the state of each word
  function void fetch(kl_tb_memory_e memory, int unsigned unit, int unsigned line);
    kl_tb_raw_t raw;
    kl_tb_data_t data;
    kl_tb_word_t word;
    kl_tb_word_ref_t target;
    int unsigned width;
    int unsigned code_w;
    int unsigned state;
    if (!live || line >= tb_lines(memory)) return;
    width = tb_word_w(memory);
    code_w = codeword_w(memory);
    raw = read_raw(int'(memory), int'(unit), int'(line));
    data = '0;
    for (int unsigned w = 0; w < tb_words(memory); w++) begin
      state = kl_tb_secded::decode(kl_tb_codeword_t'(raw >> (w * code_w)) &
                                   ~(~kl_tb_codeword_t'(0) << code_w), width, word);
      data |= kl_tb_data_t'(word) << (w * width);
      target = tb_word_ref(memory, unit, line, w);
      if (state == 0) live_status.delete(target);
      else live_status[target] = state;
    end
    put(memory, unit, line, data);
  endfunction

  function void fetch_bank(int unsigned vrf);
    if (live) bank[vrf] = backdoor.bank(int'(vrf));
  endfunction

  // 0 clean, 1 corrected, 2 uncorrectable, as the last fetch or the injections say
  function int unsigned word_state(kl_tb_word_ref_t target);
    int unsigned bits;
    if (live) return live_status.exists(target) ? live_status[target] : 0;
    bits = error_bits(target);
    return bits >= 2 ? 2 : bits;
  endfunction

  // the stored codeword of one word, and its state read now
  function kl_tb_raw_t stored_codeword(kl_tb_word_ref_t target);
    kl_tb_memory_e memory;
    int unsigned code_w;
    memory = kl_tb_memory_e'(target.memory);
    code_w = codeword_w(memory);
    return (read_raw(int'(memory), int'(target.unit), int'(target.line)) >>
            (target.word * code_w)) & ~(~kl_tb_raw_t'(0) << code_w);
  endfunction

  function int unsigned stored_state(kl_tb_word_ref_t target, output kl_tb_word_t data);
    kl_tb_memory_e memory;
    memory = kl_tb_memory_e'(target.memory);
    return kl_tb_secded::decode(kl_tb_codeword_t'(stored_codeword(target)), tb_word_w(memory),
                                data);
  endfunction

  function kl_tb_data_t get(kl_tb_memory_e memory, int unsigned unit, int unsigned line);
    case (memory)
      TB_DESCRIPTOR: return kl_tb_data_t'(descriptor[line]);
      TB_ROOT_FENCE: return kl_tb_data_t'(root_fence[line]);
      TB_ROOT_RUN: return kl_tb_data_t'(root_run[line]);
      TB_DIRECT: return kl_tb_data_t'(direct[unit][line]);
      TB_WALK_FENCE: return kl_tb_data_t'(walk_fence[unit][line]);
      TB_WALK_RUN: return kl_tb_data_t'(walk_run[unit][line]);
      TB_WALK_LEAF: return kl_tb_data_t'(walk_leaf[unit][line]);
      TB_ECMP_MEMBER: return kl_tb_data_t'(ecmp_member[line]);
      TB_ECMP_BOUNDARY: return kl_tb_data_t'(ecmp_boundary[line]);
      TB_NEXT_HOP: return kl_tb_data_t'(next_hop[line]);
      default: return '0;
    endcase
  endfunction

  local function void put(kl_tb_memory_e memory, int unsigned unit, int unsigned line,
                          kl_tb_data_t data);
    case (memory)
      TB_DESCRIPTOR: descriptor[line] = data[63:0];
      TB_ROOT_FENCE: root_fence[line] = data[ROOT_FENCE_LINE_W-1:0];
      TB_ROOT_RUN: root_run[line] = data[ROOT_RUN_LINE_W-1:0];
      TB_DIRECT: direct[unit][line] = data[DIRECT_ENTRY_W-1:0];
      TB_WALK_FENCE: walk_fence[unit][line] = data[FENCE_LINE_W-1:0];
      TB_WALK_RUN: walk_run[unit][line] = data[RUN_LINE_W-1:0];
      TB_WALK_LEAF: walk_leaf[unit][line] = data[LEAF_LINE_W-1:0];
      TB_ECMP_MEMBER: ecmp_member[line] = data[ECMP_MEMBERS*NEXT_HOP_W-1:0];
      TB_ECMP_BOUNDARY: ecmp_boundary[line] = data[ECMP_BOUNDARY_WORDS*ECMP_BOUNDARY_WORD_W-1:0];
      TB_NEXT_HOP: next_hop[line] = data[NEXT_HOP_ENTRY_W-1:0];
      default: ;
    endcase
  endfunction

  static function kl_tb_word_t word_of(kl_tb_data_t data, kl_tb_memory_e memory, int unsigned word);
    int unsigned width;
    width = tb_word_w(memory);
    return kl_tb_word_t'((data >> (word * width)) & ~(~kl_tb_data_t'(0) << width));
  endfunction

  static function int unsigned codeword_w(kl_tb_memory_e memory);
    return tb_word_w(memory) + kl_tb_secded::check_width(tb_word_w(memory));
  endfunction

  // write the chosen words of a line with good check bits, leaving the others as they are
  function void write(kl_tb_memory_e memory, int unsigned unit, int unsigned line,
                      kl_tb_data_t data, bit [63:0] word_mask = '1);
    kl_tb_raw_t  raw;
    kl_tb_data_t shadow;
    kl_tb_data_t field;
    int unsigned width;
    int unsigned code_w;
    width = tb_word_w(memory);
    code_w = codeword_w(memory);
    raw = read_raw(int'(memory), int'(unit), int'(line));
    shadow = get(memory, unit, line);
    for (int unsigned w = 0; w < tb_words(memory); w++) begin
      if (!word_mask[w]) continue;
      raw &= ~(~(~kl_tb_raw_t'(0) << code_w) << (w * code_w));
      raw |= kl_tb_raw_t'(kl_tb_secded::encode(word_of(data, memory, w), width)) << (w * code_w);
      field  = ~(~kl_tb_data_t'(0) << width) << (w * width);
      shadow = (shadow & ~field) | (data & field);
      clear_error(tb_word_ref(memory, unit, line, w));
    end
    put(memory, unit, line, shadow);
    write_raw(int'(memory), int'(unit), int'(line), raw);
  endfunction

  // flip distinct bits of one stored codeword
  function void inject(kl_tb_word_ref_t target, int unsigned bits);
    kl_tb_raw_t raw;
    int unsigned code_w;
    int unsigned first;
    int unsigned position;
    kl_tb_memory_e memory;
    memory = kl_tb_memory_e'(target.memory);
    code_w = codeword_w(memory);
    raw = read_raw(int'(memory), int'(target.unit), int'(target.line));
    first = kl_tb_random::below(code_w);
    for (int unsigned i = 0; i < bits; i++) begin
      position = (first + i * (1 + code_w / 3)) % code_w;
      raw[target.word*code_w+position] ^= 1'b1;
    end
    write_raw(int'(memory), int'(target.unit), int'(target.line), raw);
    clear_error(target);
    errors[target] = bits;
    if (bits >= 2) uncorrectable_count++;
  endfunction

  // forget the error of a word that was written again
  function void clear_error(kl_tb_word_ref_t target);
    if (!errors.exists(target)) return;
    if (errors[target] >= 2) uncorrectable_count--;
    errors.delete(target);
  endfunction

  // Copy lines the block wrote itself, so that the walker can find the words a lookup uses in
  // tables built through commands. Only the location of an injected error is taken from it.
  function void mirror(kl_tb_memory_e memory, int unsigned unit, int unsigned line);
    kl_tb_raw_t raw;
    kl_tb_data_t data;
    int unsigned width;
    int unsigned code_w;
    width = tb_word_w(memory);
    code_w = codeword_w(memory);
    raw = read_raw(int'(memory), int'(unit), int'(line));
    data = '0;
    for (int unsigned w = 0; w < tb_words(memory); w++) begin
      data |= kl_tb_data_t'((raw >> (w * code_w)) & ~(~kl_tb_raw_t'(0) << width)) << (w * width);
    end
    put(memory, unit, line, data);
  endfunction

  function void mirror_tables();
    for (int unsigned line = 0; line < tb_lines(TB_DESCRIPTOR); line++)
      mirror(TB_DESCRIPTOR, 0, line);
    foreach (bank[v]) bank[v] = backdoor.bank(int'(v));
    for (int unsigned line = 0; line < TB_ROOT_FENCE_LINES; line++) mirror(TB_ROOT_FENCE, 0, line);
    for (int unsigned line = 0; line < TB_ROOT_RUN_LINES; line++) mirror(TB_ROOT_RUN, 0, line);
    for (int unsigned stage = 1; stage <= NUM_WALK_STAGES; stage++) begin
      for (int unsigned line = 0; line < TB_STAGE_FENCE_LINES; line++)
        mirror(TB_WALK_FENCE, stage, line);
      for (int unsigned line = 0; line < TB_STAGE_RUN_LINES; line++)
        mirror(TB_WALK_RUN, stage, line);
      for (int unsigned line = 0; line < TB_STAGE_LEAF_LINES; line++)
        mirror(TB_WALK_LEAF, stage, line);
    end
  endfunction

  function void repair(kl_tb_word_ref_t target);
    kl_tb_memory_e memory;
    memory = kl_tb_memory_e'(target.memory);
    write(memory, target.unit, target.line, get(memory, target.unit, target.line),
          64'(1) << target.word);
  endfunction

  function int unsigned error_bits(kl_tb_word_ref_t target);
    return errors.exists(target) ? errors[target] : 0;
  endfunction

  function bit has_uncorrectable();
    return uncorrectable_count != 0;
  endfunction

  // bank select: the flip lands before the next edge
  function int unsigned pending_bank(int unsigned vrf);
    return backdoor.bank(int'(vrf)) ? 0 : 1;
  endfunction

  function void flip(int unsigned vrf);
    bank[vrf] = backdoor.bank(int'(vrf)) ? 1'b0 : 1'b1;
    backdoor.flip(int'(vrf));
  endfunction

  static function int unsigned descriptor_line(int unsigned bank_index, int unsigned vrf,
                                               bit family);
    return (bank_index << (VRF_W + 1)) | (vrf << 1) | int'(family);
  endfunction

  function descriptor_t active_descriptor(int unsigned vrf, bit family);
    return descriptor_t'(descriptor[descriptor_line(bank[vrf], vrf, family)]);
  endfunction

endclass
