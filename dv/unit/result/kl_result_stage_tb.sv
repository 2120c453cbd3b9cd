module kl_result_stage_tb;
  import kl_pkg::*;
  import kl_result_tb_pkg::*;

  localparam int unsigned MEMBER_CODE_W = NEXT_HOP_W + check_bits(NEXT_HOP_W);
  localparam int unsigned BOUNDARY_CODE_W = BOUNDARY_WORD_W + check_bits(BOUNDARY_WORD_W);
  localparam int unsigned HOP_CODE_W = NEXT_HOP_ENTRY_W + check_bits(NEXT_HOP_ENTRY_W);
  localparam int unsigned ECMP_WORDS = ECMP_MEMBERS + BOUNDARY_WORDS;
  localparam int unsigned RANDOM_CYCLES = 200000;

  // write-slot cycles, (15 + offset) mod 16
  localparam logic [SLOT_W-1:0] ECMP_SLOT = SLOT_W'((15 + 39) % 16);
  localparam logic [SLOT_W-1:0] HOP_SLOT = SLOT_W'((15 + 41) % 16);

  logic clk;
  logic rst_n;
  logic [SLOT_W-1:0] slot;
  logic init_active;
  logic [INIT_INDEX_W-1:0] init_index;
  walk_token_t token;
  logic cb_write_valid;
  logic [CB_INDEX_W-1:0] cb_write_index;
  response_t cb_write_response;
  logic release_valid;
  epoch_t release_epoch;
  logic ecmp_slot_valid;
  logic ecmp_slot_write;
  logic [ECMP_GROUP_W-1:0] ecmp_slot_addr;
  ecmp_line_t ecmp_slot_wdata;
  logic [ECMP_WORDS-1:0] ecmp_slot_wmask;
  logic [ECMP_WORDS-1:0] ecmp_slot_poison;
  logic ecmp_slot_rvalid;
  ecmp_line_t ecmp_slot_rdata;
  logic [ECMP_WORDS-1:0] ecmp_slot_rerror;
  logic hop_slot_valid;
  logic hop_slot_write;
  logic [NEXT_HOP_W-1:0] hop_slot_addr;
  next_hop_entry_t hop_slot_wdata;
  logic hop_slot_wmask;
  logic hop_slot_poison;
  logic hop_slot_rvalid;
  next_hop_entry_t hop_slot_rdata;
  logic hop_slot_rerror;
  ecc_event_t [2:0] ecc;

  kl_result_stage dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_slot                (slot),
      .i_init_active         (init_active),
      .i_init_index          (init_index),
      .i_token               (token),
      .o_cb_write_valid      (cb_write_valid),
      .o_cb_write_index      (cb_write_index),
      .o_cb_write_response   (cb_write_response),
      .o_release             (release_valid),
      .o_release_epoch       (release_epoch),
      .i_ecmp_slot_valid     (ecmp_slot_valid),
      .i_ecmp_slot_write     (ecmp_slot_write),
      .i_ecmp_slot_addr      (ecmp_slot_addr),
      .i_ecmp_slot_wdata     (ecmp_slot_wdata),
      .i_ecmp_slot_wmask     (ecmp_slot_wmask),
      .i_ecmp_slot_poison    (ecmp_slot_poison),
      .o_ecmp_slot_rvalid    (ecmp_slot_rvalid),
      .o_ecmp_slot_rdata     (ecmp_slot_rdata),
      .o_ecmp_slot_rerror    (ecmp_slot_rerror),
      .i_next_hop_slot_valid (hop_slot_valid),
      .i_next_hop_slot_write (hop_slot_write),
      .i_next_hop_slot_addr  (hop_slot_addr),
      .i_next_hop_slot_wdata (hop_slot_wdata),
      .i_next_hop_slot_wmask (hop_slot_wmask),
      .i_next_hop_slot_poison(hop_slot_poison),
      .o_next_hop_slot_rvalid(hop_slot_rvalid),
      .o_next_hop_slot_rdata (hop_slot_rdata),
      .o_next_hop_slot_rerror(hop_slot_rerror),
      .o_ecc                 (ecc)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  result_model model;
  int unsigned passed;
  int unsigned failed;
  longint edge_count;
  string test_name;

  // expectations by the edge the outputs are presented for
  expected_response_t expected_response[longint];
  hop_pending_t hop_pending[longint];
  expected_event_t expected_event[3][longint];
  expected_ecmp_read_t expected_ecmp_read[longint];
  expected_hop_read_t expected_hop_read[longint];

  // lines read at the last edge, kept out of backdoor changes for one cycle
  int ecmp_read_last;
  int hop_read_last;

  // what the run reached
  int unsigned seen_ecmp;
  int unsigned seen_plain;
  int unsigned seen_miss;
  int unsigned seen_token_error;
  int unsigned seen_member_used_error;
  int unsigned seen_member_unused_error;
  int unsigned seen_boundary_error;
  int unsigned seen_hop_error;
  int unsigned seen_corrected;
  int unsigned seen_reserved_action;
  int unsigned seen_last_member;
  int unsigned seen_slot_write_read_clash;
  int unsigned seen_ecmp_slot_read;
  int unsigned seen_hop_slot_read;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL [%s] edge %0d: %s", test_name, edge_count + 1, what);
    end
  endfunction

  // outputs presented for edge e
  function automatic void check_outputs(longint e);
    if (expected_response.exists(e)) begin
      expected_response_t x;
      x = expected_response[e];
      check(cb_write_valid && release_valid, "response and release expected");
      check(cb_write_index == x.cb_index && release_epoch == x.epoch, $sformatf(
            "index %0d epoch %0d, expected %0d %0d",
            cb_write_index,
            release_epoch,
            x.cb_index,
            x.epoch
            ));
      check(cb_write_response == x.response, $sformatf(
            "response %p, expected %p", cb_write_response, x.response));
      expected_response.delete(e);
    end else if (cb_write_valid || release_valid) begin
      check(1'b0, "response or release without a token");
    end

    for (int k = 0; k < 3; k++) begin
      expected_event_t x;
      x = '{corrected: 1'b0, uncorrectable: 1'b0, line: '0};
      if (expected_event[k].exists(e)) begin
        x = expected_event[k][e];
        expected_event[k].delete(e);
      end
      if (x.corrected || x.uncorrectable || ecc[k].corrected || ecc[k].uncorrectable) begin
        check(ecc[k].corrected == x.corrected && ecc[k].uncorrectable == x.uncorrectable, $sformatf(
              "ecc event %0d: %0d%0d, expected %0d%0d",
              k,
              ecc[k].corrected,
              ecc[k].uncorrectable,
              x.corrected,
              x.uncorrectable
              ));
        check(
            ecc[k].line == x.line && ecc[k].memory == (k == 0 ? MEM_ECMP_MEMBER :
              k == 1 ? MEM_ECMP_BOUNDARY : MEM_NEXT_HOP),
            $sformatf(
            "ecc event %0d line %0d memory %0d, expected line %0d",
            k,
            ecc[k].line,
            ecc[k].memory,
            x.line
            ));
      end
    end

    if (expected_ecmp_read.exists(e)) begin
      expected_ecmp_read_t x;
      logic [ECMP_LINE_W-1:0] mask;
      x = expected_ecmp_read[e];
      mask = '1;
      for (int m = 0; m < ECMP_MEMBERS; m++) if (x.rerror[m]) mask[512+16*m+:16] = '0;
      for (int w = 0; w < BOUNDARY_WORDS; w++) if (x.rerror[ECMP_MEMBERS+w]) mask[64*w+:64] = '0;
      check(ecmp_slot_rvalid, "ecmp slot read data expected");
      check(ecmp_slot_rerror == x.rerror, $sformatf(
            "ecmp slot rerror %h, expected %h", ecmp_slot_rerror, x.rerror));
      check((ecmp_slot_rdata & mask) == (x.line & mask), "ecmp slot read data");
      expected_ecmp_read.delete(e);
    end else if (ecmp_slot_rvalid) begin
      check(1'b0, "ecmp slot read data without a read");
    end

    if (expected_hop_read.exists(e)) begin
      expected_hop_read_t x;
      x = expected_hop_read[e];
      check(hop_slot_rvalid, "next-hop slot read data expected");
      check(hop_slot_rerror == x.rerror && (x.rerror || hop_slot_rdata == x.entry), $sformatf(
            "next-hop slot read %h/%0d, expected %h/%0d",
            hop_slot_rdata,
            hop_slot_rerror,
            x.entry,
            x.rerror
            ));
      expected_hop_read.delete(e);
    end else if (hop_slot_rvalid) begin
      check(1'b0, "next-hop slot read data without a read");
    end
  endfunction

  function automatic void expect_event(int k, longint e, expected_event_t x);
    expected_event[k][e] = x;
  endfunction

  function automatic void forget_after(longint e);
    longint keys[$];
    foreach (expected_response[key]) if (key > e) keys.push_back(key);
    foreach (keys[i]) expected_response.delete(keys[i]);
    keys.delete();
    foreach (hop_pending[key]) if (key > e) keys.push_back(key);
    foreach (keys[i]) hop_pending.delete(keys[i]);
    for (int k = 0; k < 3; k++) begin
      keys.delete();
      foreach (expected_event[k][key]) if (key > e) keys.push_back(key);
      foreach (keys[i]) expected_event[k].delete(keys[i]);
    end
    keys.delete();
    foreach (expected_ecmp_read[key]) if (key > e) keys.push_back(key);
    foreach (keys[i]) expected_ecmp_read.delete(keys[i]);
    keys.delete();
    foreach (expected_hop_read[key]) if (key > e) keys.push_back(key);
    foreach (keys[i]) expected_hop_read.delete(keys[i]);
  endfunction

  // reference behaviour for the inputs sampled at edge e
  function automatic void model_edge(longint e);
    ecmp_read_last = -1;
    hop_read_last  = -1;
    if (!rst_n) begin
      forget_after(e);
      return;
    end

    // next-hop reads of lookups two edges on
    if (hop_pending.exists(e)) begin
      hop_pending_t p;
      logic [NEXT_HOP_ENTRY_W-1:0] entry;
      logic error;
      p = hop_pending[e];
      hop_pending.delete(e);
      entry = '0;
      error = p.ecc_error;
      if (p.read) begin
        entry = model.hop_entry[p.index];
        if (model.hop_fault[p.index] == DOUBLE) begin
          error = 1'b1;
          seen_hop_error++;
        end
        if (entry[1:0] == 2'd3) seen_reserved_action++;
        expect_event(2, e + 2, model.hop_event(int'(p.index)));
        hop_read_last = int'(p.index);
      end
      expected_response[e+2] = '{
          cb_index: p.cb_index,
          epoch: p.epoch,
          response: model.respond(error, p.match, p.miss_action, p.index, p.length, entry)
      };
    end

    // lookup token
    if (token.lookup.valid) begin
      hop_pending_t p;
      p.valid = 1'b1;
      p.cb_index = token.lookup.cb_index;
      p.epoch = token.lookup.epoch;
      p.miss_action = token.miss_action;
      p.match = token.best.valid;
      p.length = token.best.length;
      p.index = token.best.result.index;
      p.ecc_error = token.ecc_error;
      if (token.ecc_error) seen_token_error++;
      else if (!token.best.valid) seen_miss++;
      else if (!token.best.result.ecmp) seen_plain++;
      if (!token.ecc_error && token.best.valid && token.best.result.ecmp) begin
        int unsigned group;
        int unsigned member;
        logic [7:0] fold;
        group = int'(token.best.result.index[ECMP_GROUP_W-1:0]);
        fold = token.lookup.hash[15:8] ^ token.lookup.hash[7:0];
        member = model.chosen_member(group, fold);
        p.index = model.member[group][member];
        seen_ecmp++;
        if (member == ECMP_MEMBERS - 1) seen_last_member++;
        if (model.boundary_uncorrectable(group)) begin
          p.ecc_error = 1'b1;
          seen_boundary_error++;
        end
        if (model.member_fault[group][member] == DOUBLE) begin
          p.ecc_error = 1'b1;
          seen_member_used_error++;
        end else if (model.member_event(group).uncorrectable) begin
          seen_member_unused_error++;
        end
        if (model.member_event(group).corrected || model.boundary_event(group).corrected) begin
          seen_corrected++;
        end
        expect_event(0, e + 2, model.member_lookup_event(group, member));
        expect_event(1, e + 2, model.boundary_event(group));
        ecmp_read_last = int'(group);
      end
      p.read = p.match && !p.ecc_error;
      hop_pending[e+2] = p;
    end

    // slot accesses
    if (ecmp_slot_valid) begin
      if (ecmp_slot_write) begin
        model.ecmp_write(int'(ecmp_slot_addr), ecmp_slot_wdata, ecmp_slot_wmask, ecmp_slot_poison);
      end else begin
        expected_ecmp_read[e+2] = model.ecmp_read(int'(ecmp_slot_addr));
        expect_event(0, e + 2, model.member_event(int'(ecmp_slot_addr)));
        expect_event(1, e + 2, model.boundary_event(int'(ecmp_slot_addr)));
        ecmp_read_last = int'(ecmp_slot_addr);
        seen_ecmp_slot_read++;
      end
    end
    if (hop_slot_valid) begin
      if (hop_slot_write) begin
        model.hop_write(int'(hop_slot_addr), hop_slot_wdata, hop_slot_poison);
      end else begin
        expected_hop_read[e+2] = '{
            entry: model.hop_entry[hop_slot_addr],
            rerror: model.hop_fault[hop_slot_addr] == DOUBLE
        };
        expect_event(2, e + 2, model.hop_event(int'(hop_slot_addr)));
        hop_read_last = int'(hop_slot_addr);
        seen_hop_slot_read++;
      end
    end

    // initialization writes
    if (init_active) begin
      if (int'(init_index) < TB_GROUPS) model.ecmp_write(int'(init_index), '0, '1, '0);
      if (int'(init_index) < TB_HOPS) model.hop_write(int'(init_index), 4'b0001, 1'b0);
    end
  endfunction

  function automatic void idle_inputs();
    token = '0;
    ecmp_slot_valid = 1'b0;
    ecmp_slot_write = 1'b0;
    ecmp_slot_addr = '0;
    ecmp_slot_wdata = '0;
    ecmp_slot_wmask = '0;
    ecmp_slot_poison = '0;
    hop_slot_valid = 1'b0;
    hop_slot_write = 1'b0;
    hop_slot_addr = '0;
    hop_slot_wdata = '0;
    hop_slot_wmask = 1'b0;
    hop_slot_poison = 1'b0;
    init_active = 1'b0;
    init_index = '0;
  endfunction

  // one cycle: check what is presented, model the edge, then take it
  task automatic tick();
    longint e;
    e = edge_count + 1;
    check_outputs(e);
    model_edge(e);
    @(posedge clk);
    edge_count = e;
    @(negedge clk);
    slot = slot + 1'b1;
    idle_inputs();
  endtask

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  task automatic drain();
    ticks(8);
  endtask

  task automatic wait_slot(logic [SLOT_W-1:0] value);
    while (slot != value) tick();
  endtask

  // backdoor access in the wrapper's array layout
  function automatic logic [71:0] flip_bits(logic [71:0] word, int unsigned width, int flips);
    int first;
    int second;
    first = $urandom_range(width - 1);
    if (flips >= 1) word[first] = !word[first];
    if (flips >= 2) begin
      do second = $urandom_range(width - 1); while (second == first);
      word[second] = !word[second];
    end
    return word;
  endfunction

  function automatic void put_member(int group, int m, int flips);
    logic [71:0] word;
    word = flip_bits(encode(64'(model.member[group][m]), NEXT_HOP_W, 0), MEMBER_CODE_W, flips);
    dut.u_ecmp_member_ram.mem_r[group][m*MEMBER_CODE_W+:MEMBER_CODE_W] = word[MEMBER_CODE_W-1:0];
    model.member_fault[group][m] = flips;
  endfunction

  function automatic void put_boundary(int group, int w, int flips);
    logic [71:0] word;
    word = flip_bits(encode(model.boundary_line[group][64*w+:64], BOUNDARY_WORD_W, 0),
                     BOUNDARY_CODE_W, flips);
    dut.u_ecmp_boundary_ram.mem_r[group][w*BOUNDARY_CODE_W+:BOUNDARY_CODE_W] =
        word[BOUNDARY_CODE_W-1:0];
    model.boundary_fault[group][w] = flips;
  endfunction

  function automatic void put_hop(int index, int flips);
    logic [71:0] word;
    word = flip_bits(encode(64'(model.hop_entry[index]), NEXT_HOP_ENTRY_W, 0), HOP_CODE_W, flips);
    dut.u_next_hop_ram.mem_r[index] = word[HOP_CODE_W-1:0];
    model.hop_fault[index] = flips;
  endfunction

  function automatic void load_group(int group, logic [ECMP_LINE_W-1:0] line);
    for (int m = 0; m < ECMP_MEMBERS; m++) begin
      model.member[group][m] = line[512+16*m+:16];
      put_member(group, m, 0);
    end
    model.boundary_line[group] = line[511:0];
    for (int w = 0; w < BOUNDARY_WORDS; w++) put_boundary(group, w, 0);
  endfunction

  function automatic void load_hop(int index, logic [NEXT_HOP_ENTRY_W-1:0] entry);
    model.hop_entry[index] = entry;
    put_hop(index, 0);
  endfunction

  // group line with sorted boundaries below the last member and junk above it
  function automatic logic [511:0] boundary_part(int unsigned last, int unsigned boundaries[$]);
    logic [511:0] part;
    part = '0;
    for (int i = 0; i < ECMP_BOUNDARIES; i++) begin
      part[8*i+:8] = (i < boundaries.size()) ? 8'(boundaries[i]) : 8'($urandom);
    end
    part[509:504] = 6'(last);
    part[511:510] = 2'($urandom);
    return part;
  endfunction

  function automatic logic [511:0] random_boundaries(int unsigned last);
    int unsigned values[$];
    for (int i = 0; i < last; i++) values.push_back($urandom_range(255));
    values.sort();
    return boundary_part(last, values);
  endfunction

  function automatic logic [NEXT_HOP_W-1:0] random_hop();
    return ($urandom_range(99) < 80) ? NEXT_HOP_W'($urandom_range(255)) : NEXT_HOP_W'($urandom);
  endfunction

  function automatic logic [ECMP_LINE_W-513:0] random_members();
    logic [ECMP_LINE_W-513:0] members;
    for (int m = 0; m < ECMP_MEMBERS; m++) members[16*m+:16] = random_hop();
    return members;
  endfunction

  function automatic logic [ECMP_LINE_W-1:0] random_line(int unsigned last);
    return {random_members(), random_boundaries(last)};
  endfunction

  function automatic int unsigned random_last();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 1;
      2: return ECMP_MEMBERS - 1;
      default: return $urandom_range(ECMP_MEMBERS - 1);
    endcase
  endfunction

  function automatic walk_token_t junk_token();
    walk_token_t t;
    t = '0;
    t.lookup.vrf = VRF_W'($urandom);
    t.lookup.family = 1'($urandom);
    t.lookup.pass = 1'($urandom);
    t.lookup.key = {$urandom, $urandom, $urandom, $urandom};
    t.walk_active = 1'($urandom);
    t.node = NODE_PTR_W'({$urandom, $urandom});
    t.lookup.cb_index = CB_INDEX_W'($urandom_range(CB_DEPTH - 1));
    t.lookup.epoch = epoch_t'($urandom);
    t.miss_action = ($urandom_range(1) == 1) ? ACTION_PUNT : ACTION_DROP;
    t.lookup.hash = HASH_W'($urandom);
    t.best.length = LENGTH_W'($urandom_range(128));
    return t;
  endfunction

  function automatic walk_token_t ecmp_token(int group, logic [HASH_W-1:0] hash);
    walk_token_t t;
    t = junk_token();
    t.lookup.valid = 1'b1;
    t.best.valid = 1'b1;
    t.best.result.ecmp = 1'b1;
    t.best.result.index = NEXT_HOP_W'(group);
    t.lookup.hash = hash;
    return t;
  endfunction

  function automatic walk_token_t hop_token(int index);
    walk_token_t t;
    t = junk_token();
    t.lookup.valid = 1'b1;
    t.best.valid = 1'b1;
    t.best.result.ecmp = 1'b0;
    t.best.result.index = NEXT_HOP_W'(index);
    return t;
  endfunction

  function automatic logic [HASH_W-1:0] hash_for_fold(int unsigned fold);
    logic [7:0] high;
    high = 8'($urandom);
    return {high, high ^ 8'(fold)};
  endfunction

  // present a token in the next cycle that may carry one
  task automatic lookup(walk_token_t t);
    if (slot == ECMP_SLOT) tick();
    token = t;
    tick();
  endtask

  task automatic ecmp_lookup(int group, int unsigned fold);
    lookup(ecmp_token(group, hash_for_fold(fold)));
  endtask

  task automatic ecmp_slot(bit write, int group, logic [ECMP_LINE_W-1:0] line,
                           logic [ECMP_WORDS-1:0] mask, logic [ECMP_WORDS-1:0] poison);
    wait_slot(ECMP_SLOT);
    ecmp_slot_valid  = 1'b1;
    ecmp_slot_write  = write;
    ecmp_slot_addr   = ECMP_GROUP_W'(group);
    ecmp_slot_wdata  = line;
    ecmp_slot_wmask  = mask;
    ecmp_slot_poison = poison;
    tick();
  endtask

  task automatic hop_slot(bit write, int index, logic [NEXT_HOP_ENTRY_W-1:0] entry, bit poison);
    wait_slot(HOP_SLOT);
    hop_slot_valid  = 1'b1;
    hop_slot_write  = write;
    hop_slot_addr   = NEXT_HOP_W'(index);
    hop_slot_wdata  = entry;
    hop_slot_wmask  = 1'b1;
    hop_slot_poison = poison;
    tick();
  endtask

  task automatic reset_block(int cycles);
    rst_n = 1'b0;
    ticks(cycles);
    rst_n = 1'b1;
  endtask

  task automatic init_pass();
    for (int i = 0; i < TB_HOPS; i++) begin
      init_active = 1'b1;
      init_index  = INIT_INDEX_W'(i);
      tick();
    end
  endtask

  function automatic void scramble_memories();
    for (int g = 0; g < TB_GROUPS; g++) begin
      for (int m = 0; m < ECMP_MEMBERS; m++) begin
        dut.u_ecmp_member_ram.mem_r[g][m*MEMBER_CODE_W+:MEMBER_CODE_W] = MEMBER_CODE_W'($urandom);
      end
      for (int w = 0; w < BOUNDARY_WORDS; w++) begin
        dut.u_ecmp_boundary_ram.mem_r[g][w*BOUNDARY_CODE_W+:BOUNDARY_CODE_W] = BOUNDARY_CODE_W'({
          $urandom, $urandom, $urandom
        });
      end
    end
    for (int i = 0; i < TB_HOPS; i++) dut.u_next_hop_ram.mem_r[i] = HOP_CODE_W'($urandom);
  endfunction

  // arrays hold the empty values with good check bits
  function automatic void check_empty_memories();
    int bad_ecmp;
    int bad_hop;
    logic [71:0] zero_member;
    logic [71:0] zero_boundary;
    logic [71:0] drop_hop;
    bad_ecmp = 0;
    bad_hop = 0;
    zero_member = encode(64'd0, NEXT_HOP_W, 0);
    zero_boundary = encode(64'd0, BOUNDARY_WORD_W, 0);
    drop_hop = encode(64'd1, NEXT_HOP_ENTRY_W, 0);
    for (int g = 0; g < TB_GROUPS; g++) begin
      for (int m = 0; m < ECMP_MEMBERS; m++) begin
        if (dut.u_ecmp_member_ram.mem_r[g][m*MEMBER_CODE_W+:MEMBER_CODE_W] !=
            zero_member[MEMBER_CODE_W-1:0])
          bad_ecmp++;
      end
      for (int w = 0; w < BOUNDARY_WORDS; w++) begin
        if (dut.u_ecmp_boundary_ram.mem_r[g][w*BOUNDARY_CODE_W+:BOUNDARY_CODE_W] !=
            zero_boundary[BOUNDARY_CODE_W-1:0])
          bad_ecmp++;
      end
    end
    for (int i = 0; i < TB_HOPS; i++) begin
      if (dut.u_next_hop_ram.mem_r[i] != drop_hop[HOP_CODE_W-1:0]) bad_hop++;
    end
    check(bad_ecmp == 0, $sformatf("%0d ecmp words not empty after initialization", bad_ecmp));
    check(bad_hop == 0, $sformatf("%0d next-hop words not drop after initialization", bad_hop));
  endfunction

  // the member a directed case was worked out to choose
  task automatic expect_member(int group, int unsigned fold, int unsigned member);
    check(model.chosen_member(group, 8'(fold)) == member, $sformatf(
          "group %0d fold %0d: reference member %0d, worked %0d",
          group,
          fold,
          model.chosen_member(
              group, 8'(fold)
          ),
          member
          ));
    ecmp_lookup(group, fold);
  endtask

  task automatic test_after_init();
    test_name = "after_init";
    for (int i = 0; i < 20; i++) ecmp_lookup($urandom_range(TB_GROUPS - 1), $urandom_range(255));
    for (int i = 0; i < 20; i++) lookup(hop_token($urandom));
    drain();
  endtask

  task automatic test_member_count_one();
    logic [ECMP_LINE_W-1:0] line;
    test_name = "member_count_one";
    line = random_line(0);
    line[512+:16] = 16'h1234;
    load_group(1, line);
    load_hop('h1234, 4'(ACTION_FORWARD));
    for (int f = 0; f < 256; f += 17) expect_member(1, f, 0);
    expect_member(1, 255, 0);
    drain();
  endtask

  task automatic test_member_count_two();
    test_name = "member_count_two";
    load_group(2, {random_members(), boundary_part(1, '{128})});
    expect_member(2, 0, 0);
    expect_member(2, 127, 0);
    expect_member(2, 128, 1);
    expect_member(2, 255, 1);
    drain();
  endtask

  task automatic test_member_count_64();
    int unsigned values[$];
    test_name = "member_count_64";
    for (int i = 0; i < ECMP_BOUNDARIES; i++) values.push_back(4 * (i + 1));
    load_group(3, {random_members(), boundary_part(ECMP_MEMBERS - 1, values)});
    for (int f = 0; f < 256; f++) expect_member(3, f, (f / 4 > 63) ? 63 : f / 4);
    drain();
  endtask

  task automatic test_equal_boundaries();
    test_name = "equal_boundaries";
    load_group(4, {random_members(), boundary_part(5, '{10, 10, 10, 50, 50})});
    for (int f = 0; f < 256; f++) expect_member(4, f, (f < 10) ? 0 : (f < 50) ? 3 : 5);
    load_group(5, {random_members(), boundary_part(3, '{0, 0, 255})});
    for (int f = 0; f < 256; f++) expect_member(5, f, (f < 255) ? 2 : 3);
    load_group(6, {random_members(), boundary_part(ECMP_MEMBERS - 1, '{})});
    for (int i = 0; i < ECMP_BOUNDARIES; i++) model.boundary_line[6][8*i+:8] = 8'd0;
    for (int w = 0; w < BOUNDARY_WORDS; w++) put_boundary(6, w, 0);
    for (int f = 0; f < 256; f += 51) expect_member(6, f, 63);
    drain();
  endtask

  task automatic test_folds_at_boundaries();
    test_name = "folds_at_boundaries";
    for (int g = 8; g < 24; g++) begin
      load_group(g, random_line(random_last()));
      for (int i = 0; i < model.last_member(g); i++) begin
        int unsigned b;
        b = model.boundary(g, i);
        if (b > 0) ecmp_lookup(g, b - 1);
        ecmp_lookup(g, b);
        if (b < 255) ecmp_lookup(g, b + 1);
      end
    end
    drain();
  endtask

  task automatic test_plain_next_hops();
    test_name = "plain_next_hops";
    for (int a = 0; a < 16; a++) begin
      load_hop(100 + a, 4'(a));
      lookup(hop_token(100 + a));
    end
    load_hop(0, 4'(ACTION_FORWARD));
    load_hop(TB_HOPS - 1, 4'(ACTION_PUNT));
    lookup(hop_token(0));
    lookup(hop_token(TB_HOPS - 1));
    drain();
  endtask

  task automatic test_misses();
    walk_token_t t;
    test_name = "misses";
    for (int i = 0; i < 16; i++) begin
      t = junk_token();
      t.lookup.valid = 1'b1;
      t.best.valid = 1'b0;
      t.best.result = RESULT_W'($urandom);
      t.miss_action = (i % 2 == 1) ? ACTION_PUNT : ACTION_DROP;
      lookup(t);
    end
    for (int i = 0; i < 16; i++) begin
      t = (i % 2 == 1) ? ecmp_token(i, HASH_W'($urandom)) : hop_token($urandom);
      t.ecc_error = 1'b1;
      lookup(t);
    end
    drain();
  endtask

  task automatic test_member_errors();
    logic [ECMP_LINE_W-1:0] line;
    test_name = "member_errors";
    line = {random_members(), boundary_part(3, '{64, 128, 192})};
    load_group(30, line);
    put_member(30, 2, 2);
    expect_member(30, 150, 2);
    expect_member(30, 10, 0);
    expect_member(30, 255, 3);
    put_member(30, 2, 0);
    put_member(30, 40, 2);
    for (int f = 0; f < 256; f += 32) ecmp_lookup(30, f);
    put_member(30, 1, 1);
    expect_member(30, 64, 1);
    expect_member(30, 200, 3);
    drain();
  endtask

  task automatic test_boundary_errors();
    test_name = "boundary_errors";
    for (int w = 0; w < BOUNDARY_WORDS; w++) begin
      load_group(31, random_line(ECMP_MEMBERS - 1));
      put_boundary(31, w, 2);
      ecmp_lookup(31, $urandom_range(255));
      put_boundary(31, w, 1);
      ecmp_lookup(31, $urandom_range(255));
    end
    load_group(32, random_line(1));
    put_boundary(32, 7, 2);
    ecmp_lookup(32, 0);
    drain();
  endtask

  task automatic test_next_hop_errors();
    test_name = "next_hop_errors";
    load_hop(500, 4'(ACTION_FORWARD));
    put_hop(500, 2);
    lookup(hop_token(500));
    put_hop(500, 1);
    lookup(hop_token(500));
    load_group(33, random_line(0));
    put_hop(int'(model.member[33][0]), 2);
    ecmp_lookup(33, $urandom_range(255));
    put_hop(int'(model.member[33][0]), 0);
    ecmp_lookup(33, $urandom_range(255));
    drain();
  endtask

  task automatic test_slot_ports();
    logic [ECMP_LINE_W-1:0] line;
    logic [ ECMP_WORDS-1:0] mask;
    test_name = "slot_ports";
    line = {random_members(), boundary_part(7, '{20, 40, 60, 80, 100, 120, 140})};
    ecmp_slot(1'b1, 40, line, '1, '0);
    ecmp_slot(1'b0, 40, '0, '0, '0);
    for (int f = 0; f < 256; f += 13) ecmp_lookup(40, f);

    // member replace between two lookups of the same flow
    line = '0;
    line[512+16*3+:16] = 16'hbeef;
    wait_slot(ECMP_SLOT - 1'b1);
    token = ecmp_token(40, hash_for_fold(70));
    tick();
    ecmp_slot_valid = 1'b1;
    ecmp_slot_write = 1'b1;
    ecmp_slot_addr  = 40;
    ecmp_slot_wdata = line;
    ecmp_slot_wmask = ECMP_WORDS'(1) << 3;
    tick();
    token = ecmp_token(40, hash_for_fold(70));
    tick();
    seen_slot_write_read_clash++;

    // weights only, then a poisoned member and a poisoned boundary word
    line = {1024'd0, random_boundaries(ECMP_MEMBERS - 1)};
    mask = '0;
    mask[ECMP_WORDS-1:ECMP_MEMBERS] = '1;
    ecmp_slot(1'b1, 40, line, mask, '0);
    for (int f = 0; f < 256; f += 7) ecmp_lookup(40, f);
    ecmp_slot(1'b1, 40, random_line(ECMP_MEMBERS - 1), ECMP_WORDS'(1) << 20, ECMP_WORDS'(1) << 20);
    ecmp_slot(1'b0, 40, '0, '0, '0);
    for (int f = 0; f < 256; f += 5) ecmp_lookup(40, f);
    ecmp_slot(1'b1, 40, random_line(2), '1, ECMP_WORDS'(1) << (ECMP_MEMBERS + 3));
    ecmp_slot(1'b0, 40, '0, '0, '0);
    ecmp_lookup(40, 0);
    ecmp_slot(1'b1, 40, random_line(2), '1, '0);
    ecmp_lookup(40, 99);

    // next-hop port
    hop_slot(1'b1, 777, 4'(ACTION_PUNT), 1'b0);
    hop_slot(1'b0, 777, '0, 1'b0);
    lookup(hop_token(777));
    hop_slot(1'b1, 777, 4'(ACTION_FORWARD), 1'b1);
    hop_slot(1'b0, 777, '0, 1'b0);
    lookup(hop_token(777));
    hop_slot(1'b1, 777, 4'(ACTION_FORWARD), 1'b0);
    lookup(hop_token(777));
    drain();
  endtask

  task automatic test_release();
    walk_token_t t;
    test_name = "release";
    for (int i = 0; i < 64; i++) begin
      case (i % 4)
        0: t = hop_token($urandom);
        1: t = ecmp_token($urandom_range(63), HASH_W'($urandom));
        2: begin
          t = junk_token();
          t.lookup.valid = 1'b1;
        end
        default: begin
          t = hop_token($urandom);
          t.ecc_error = 1'b1;
        end
      endcase
      t.lookup.epoch = epoch_t'(i / 16);
      t.lookup.cb_index = CB_INDEX_W'(i);
      lookup(t);
    end
    drain();
  endtask

  // random traffic on a hot set of groups and next hops
  function automatic walk_token_t random_token();
    walk_token_t t;
    int unsigned kind;
    t = junk_token();
    t.lookup.valid = 1'b1;
    kind = $urandom_range(99);
    if (kind < 2) begin
      t.ecc_error   = 1'b1;
      t.best.valid  = 1'($urandom);
      t.best.result = RESULT_W'($urandom);
    end else if (kind < 15) begin
      t.best.result = RESULT_W'($urandom);
    end else if (kind < 60) begin
      int unsigned group;
      group = ($urandom_range(99) < 90) ? $urandom_range(63) : $urandom_range(TB_GROUPS - 1);
      t = ecmp_token(group, HASH_W'($urandom));
      t.lookup.cb_index = CB_INDEX_W'($urandom_range(CB_DEPTH - 1));
      if ($urandom_range(99) < 5) t.best.result.index[15:12] = 4'($urandom);
    end else begin
      t = hop_token(int'(random_hop()));
    end
    return t;
  endfunction

  function automatic void random_fault();
    int unsigned choice;
    int flips;
    choice = $urandom_range(2);
    flips  = $urandom_range(2);
    if (choice == 0) begin
      int group;
      group = $urandom_range(63);
      if (group != ecmp_read_last) put_member(group, $urandom_range(ECMP_MEMBERS - 1), flips);
    end else if (choice == 1) begin
      int group;
      group = $urandom_range(63);
      if (group != ecmp_read_last) put_boundary(group, $urandom_range(BOUNDARY_WORDS - 1), flips);
    end else begin
      int index;
      index = $urandom_range(255);
      if (index != hop_read_last) put_hop(index, flips);
    end
  endfunction

  function automatic void random_ecmp_slot();
    int group;
    logic [ECMP_LINE_W-1:0] line;
    logic [ECMP_WORDS-1:0] mask;
    logic [ECMP_WORDS-1:0] poison;
    group = ($urandom_range(99) < 90) ? $urandom_range(63) : $urandom_range(TB_GROUPS - 1);
    ecmp_slot_valid = 1'b1;
    ecmp_slot_addr = ECMP_GROUP_W'(group);
    ecmp_slot_write = $urandom_range(99) < 60;
    if (!ecmp_slot_write) return;
    line = random_line(random_last());
    mask = '0;
    case ($urandom_range(
        3
    ))
      0: mask = '1;
      1: mask[$urandom_range(ECMP_MEMBERS-1)] = 1'b1;
      2: mask[ECMP_WORDS-1:ECMP_MEMBERS] = '1;
      default: begin
        mask[ECMP_MEMBERS-1:0] = {$urandom, $urandom};
        mask[0] = 1'b1;
      end
    endcase
    poison = '0;
    if ($urandom_range(99) < 10) begin
      int word;
      do word = $urandom_range(ECMP_WORDS - 1); while (!mask[word]);
      poison[word] = 1'b1;
    end
    ecmp_slot_wdata  = line;
    ecmp_slot_wmask  = mask;
    ecmp_slot_poison = poison;
  endfunction

  function automatic void random_hop_slot();
    hop_slot_valid = 1'b1;
    hop_slot_write = $urandom_range(99) < 60;
    hop_slot_addr = ($urandom_range(99) < 90) ? NEXT_HOP_W'($urandom_range(255)) :
        NEXT_HOP_W'($urandom);
    hop_slot_wdata = 4'($urandom);
    hop_slot_wmask = 1'b1;
    hop_slot_poison = $urandom_range(99) < 5;
  endfunction

  task automatic setup_hot_set();
    for (int g = 0; g < 64; g++) load_group(g, random_line(random_last()));
    for (int i = 0; i < TB_HOPS; i++) load_hop(i, 4'($urandom));
  endtask

  task automatic test_random(int cycles);
    int unsigned rate;
    test_name = "random";
    setup_hot_set();
    rate = 100;
    for (int c = 0; c < cycles; c++) begin
      if (c % 1000 == 0) rate = ($urandom_range(1) == 1) ? 100 : $urandom_range(30, 95);
      if ($urandom_range(99) < 3) random_fault();
      if (slot != ECMP_SLOT && $urandom_range(99) < rate) token = random_token();
      if (slot == ECMP_SLOT && $urandom_range(99) < 50) random_ecmp_slot();
      if (slot == HOP_SLOT && $urandom_range(99) < 50) random_hop_slot();
      tick();
    end
    drain();
  endtask

  // reset in mid-traffic, then a lookup or a slot access in the first cycle after it
  task automatic test_reset();
    test_name = "reset";
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < 50; c++) begin
        if (slot != ECMP_SLOT) token = random_token();
        if (slot == ECMP_SLOT) random_ecmp_slot();
        if (slot == HOP_SLOT) random_hop_slot();
        tick();
      end
      rst_n = 1'b0;
      ticks(2);
      if (round % 2 == 0) begin
        while (slot == ECMP_SLOT) tick();
        rst_n = 1'b1;
        token = random_token();
        tick();
      end else begin
        wait_slot(ECMP_SLOT);
        rst_n = 1'b1;
        random_ecmp_slot();
        ecmp_slot_write = 1'b0;
        tick();
      end
      for (int c = 0; c < 30; c++) begin
        if (slot != ECMP_SLOT) token = random_token();
        tick();
      end
      drain();
    end
  endtask

  initial begin
    model = new();
    passed = 0;
    failed = 0;
    edge_count = 0;
    ecmp_read_last = -1;
    hop_read_last = -1;
    test_name = "init";
    idle_inputs();
    slot  = SLOT_W'($urandom);
    rst_n = 1'b0;
    @(negedge clk);
    scramble_memories();
    ticks(4);
    rst_n = 1'b1;
    init_pass();
    drain();
    check_empty_memories();

    test_after_init();
    test_member_count_one();
    test_member_count_two();
    test_member_count_64();
    test_equal_boundaries();
    test_folds_at_boundaries();
    test_plain_next_hops();
    test_misses();
    test_member_errors();
    test_boundary_errors();
    test_next_hop_errors();
    test_slot_ports();
    test_release();
    test_random(RANDOM_CYCLES);
    test_reset();

    // a reset and a second initialization pass over a dirty array
    test_name = "reinit";
    reset_block(3);
    scramble_memories();
    init_pass();
    drain();
    check_empty_memories();
    test_after_init();

    test_name = "reached";
    check(expected_response.size() == 0, "responses still expected at the end");
    check(seen_ecmp > 1000 && seen_plain > 1000 && seen_miss > 100, "lookup kinds reached");
    check(seen_token_error > 10 && seen_member_used_error > 10 && seen_member_unused_error > 10,
          "token and member errors reached");
    check(seen_boundary_error > 10 && seen_hop_error > 10 && seen_corrected > 10,
          "boundary, next-hop and corrected errors reached");
    check(seen_reserved_action > 10 && seen_last_member > 10, "reserved action and member 63");
    check(seen_slot_write_read_clash > 0 && seen_ecmp_slot_read > 100 && seen_hop_slot_read > 100,
          "slot reads and a member replace between lookups");
    $display("reached: ecmp %0d plain %0d miss %0d token-error %0d member-used %0d", seen_ecmp,
             seen_plain, seen_miss, seen_token_error, seen_member_used_error);
    $display("reached: member-unused %0d boundary %0d next-hop %0d corrected %0d reserved %0d",
             seen_member_unused_error, seen_boundary_error, seen_hop_error, seen_corrected,
             seen_reserved_action);
    $display("reached: member-63 %0d ecmp-slot-reads %0d next-hop-slot-reads %0d",
             seen_last_member, seen_ecmp_slot_read, seen_hop_slot_read);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
