package kl_slot_scheduler_tb_pkg;
  import kl_pkg::*;
  import kl_slot_pkg::*;

  // sizes of the scheduler under test
  localparam int unsigned TB_ROOT_FENCE_LINES = 64;
  localparam int unsigned TB_ROOT_RUN_LINES = 128;
  localparam int unsigned TB_STAGE_FENCE_LINES[NUM_WALK_STAGES] = '{32, 32, 16, 16, 8, 8, 8, 8};
  localparam int unsigned TB_STAGE_RUN_LINES[NUM_WALK_STAGES] = '{128, 64, 64, 64, 32, 32, 32, 32};
  localparam int unsigned TB_STAGE_LEAF_LINES[NUM_WALK_STAGES] = '{16, 8, 8, 4, 4, 4, 2, 4};
  localparam int unsigned TB_QUEUE_DEPTH = 4;
  localparam int unsigned TB_FLIP_DEPTH = 4;

  localparam int unsigned MEMORIES = 30;
  localparam int unsigned PORTS = 5;
  localparam int unsigned LANES = 5;
  localparam int unsigned PORT_SCRUB = 4;
  localparam int unsigned QUEUE_MEMORY_0 = 29;
  localparam int unsigned NONE = 32'hffff_ffff;

  // a request that waits this long with every higher port idle is starved: every entry ahead
  // drains within five frames even when it loses its read turn to other lanes
  localparam int unsigned STARVE_LIMIT = 16 * 5 * (TB_QUEUE_DEPTH + 1) + 32;
  localparam int unsigned HANG_LIMIT = 20000;

  typedef bit [SLOT_DATA_W-1:0] line_t;
  typedef bit [SLOT_WORDS-1:0] words_t;

  // memory numbers as requests carry them
  localparam int unsigned M_DESCRIPTOR = 0;
  localparam int unsigned M_ROOT_FENCE = 1;
  localparam int unsigned M_ROOT_RUN = 2;
  localparam int unsigned M_DIRECT = 3;
  localparam int unsigned M_ECMP = 20;
  localparam int unsigned M_NEXT_HOP = 21;
  localparam int unsigned M_WALK_LEAF_1 = 22;
  localparam int unsigned LEAF_WORD_W = 84;

  function automatic bit is_walk(int unsigned memory);
    return memory >= 4 && memory < 20;
  endfunction

  function automatic bit is_fence(int unsigned memory);
    return is_walk(memory) && ((memory - 4) % 2 == 0);
  endfunction

  function automatic bit is_leaf(int unsigned memory);
    return memory >= M_WALK_LEAF_1 && memory < M_WALK_LEAF_1 + NUM_WALK_STAGES;
  endfunction

  function automatic int unsigned stage_of(int unsigned memory);
    if (is_leaf(memory)) return memory - M_WALK_LEAF_1 + 1;
    return (memory - 4) / 2 + 1;
  endfunction

  function automatic string memory_name(int unsigned memory);
    case (memory)
      M_DESCRIPTOR: return "descriptor";
      M_ROOT_FENCE: return "root fence";
      M_ROOT_RUN: return "root run";
      M_DIRECT: return "direct";
      M_ECMP: return "ecmp";
      M_NEXT_HOP: return "next hop";
      default: begin
        if (is_fence(memory)) return $sformatf("walk %0d fence", stage_of(memory));
        if (is_leaf(memory)) return $sformatf("walk %0d leaf", stage_of(memory));
        return $sformatf("walk %0d run", stage_of(memory));
      end
    endcase
  endfunction

  // slot counter of each memory's write-slot cycle, from the sampling-offset table
  function automatic int unsigned calendar_slot(int unsigned memory);
    case (memory)
      M_DESCRIPTOR: return 0;
      M_ROOT_FENCE: return 2;
      M_ROOT_RUN: return 4;
      M_DIRECT: return 2;
      M_ECMP: return 6;
      M_NEXT_HOP: return 8;
      default: begin
        if (is_fence(memory)) return (2 + 4 * stage_of(memory)) % 16;
        return (4 + 4 * stage_of(memory)) % 16;
      end
    endcase
  endfunction

  function automatic int unsigned memory_lines(int unsigned memory);
    case (memory)
      M_DESCRIPTOR: return 4096;
      M_ROOT_FENCE: return TB_ROOT_FENCE_LINES;
      M_ROOT_RUN: return TB_ROOT_RUN_LINES;
      M_DIRECT: return 4 * 65536;
      M_ECMP: return 4096;
      M_NEXT_HOP: return 65536;
      default: begin
        if (is_fence(memory)) return TB_STAGE_FENCE_LINES[stage_of(memory)-1];
        if (is_leaf(memory)) return TB_STAGE_LEAF_LINES[stage_of(memory)-1];
        return TB_STAGE_RUN_LINES[stage_of(memory)-1];
      end
    endcase
  endfunction

  // word layout of each memory inside a request's data
  function automatic int unsigned memory_words(int unsigned memory);
    case (memory)
      M_DESCRIPTOR, M_DIRECT, M_NEXT_HOP: return 1;
      M_ECMP: return 72;
      default: return 4;
    endcase
  endfunction

  function automatic int unsigned word_lsb(int unsigned memory, int unsigned word);
    case (memory)
      M_ROOT_RUN, M_ROOT_FENCE: return 320 * word;
      M_ECMP: return (word < 64) ? 512 + 16 * word : 64 * (word - 64);
      default: return is_leaf(memory) ? LEAF_WORD_W * word : 128 * word;
    endcase
  endfunction

  function automatic int unsigned word_width(int unsigned memory, int unsigned word);
    case (memory)
      M_DESCRIPTOR: return 64;
      M_DIRECT: return 48;
      M_NEXT_HOP: return 4;
      M_ROOT_RUN, M_ROOT_FENCE: return 320;
      M_ECMP: return (word < 64) ? 16 : 64;
      default: return is_leaf(memory) ? LEAF_WORD_W : 128;
    endcase
  endfunction

  function automatic line_t word_bits(int unsigned memory, int unsigned word);
    line_t bits;
    bits = '0;
    for (int unsigned b = 0; b < word_width(memory, word); b++)
    bits[word_lsb(memory, word)+b] = 1'b1;
    return bits;
  endfunction

  function automatic line_t memory_bits(int unsigned memory, words_t mask);
    line_t bits;
    bits = '0;
    for (int unsigned w = 0; w < memory_words(memory); w++) begin
      if (mask[w]) bits |= word_bits(memory, w);
    end
    return bits;
  endfunction

  function automatic words_t all_words(int unsigned memory);
    words_t mask;
    mask = '0;
    for (int unsigned w = 0; w < memory_words(memory); w++) mask[w] = 1'b1;
    return mask;
  endfunction

  // lanes share a payload ram and an output register, so their members have distinct slots
  function automatic int unsigned lane_of(int unsigned memory);
    case (memory)
      M_DESCRIPTOR, M_ROOT_RUN, M_ECMP, M_NEXT_HOP, M_ROOT_FENCE: return 4;
      M_DIRECT: return 3;
      default:
      return ((is_fence(memory) || is_leaf(memory)) ? 0 : 2) + ((stage_of(memory) > 4) ? 1 : 0);
    endcase
  endfunction

  function automatic int unsigned member_of(int unsigned memory);
    case (memory)
      M_DESCRIPTOR: return 0;
      M_ROOT_RUN: return 1;
      M_ECMP: return 2;
      M_NEXT_HOP: return 3;
      M_ROOT_FENCE, M_DIRECT: return 4;
      default: return (is_leaf(memory) ? 4 : 0) + (stage_of(memory) - 1) % 4;
    endcase
  endfunction

  function automatic int unsigned lane_word_w(int unsigned lane);
    return (lane == 4) ? 64 : 128;
  endfunction

  function automatic int unsigned lane_words(int unsigned lane);
    return (lane == 4) ? 24 : 4;
  endfunction

  function automatic int unsigned lane_members(int unsigned lane);
    if (lane == 4) return 5;
    if (lane == 2) return 4;
    return (lane == 3) ? 5 : 8;
  endfunction

  // secded codeword of one payload word: data, then check bits
  function automatic int unsigned lane_code_w(int unsigned lane);
    int unsigned r;
    r = 1;
    while ((1 << r) < lane_word_w(lane) + r + 1) r++;
    return lane_word_w(lane) + r + 1;
  endfunction

  // memory words overlapping one payload word
  function automatic words_t overlap(int unsigned memory, int unsigned lane_word);
    words_t mask;
    int unsigned lsb;
    int unsigned msb;
    mask = '0;
    for (int unsigned w = 0; w < memory_words(memory); w++) begin
      lsb = word_lsb(memory, w);
      msb = lsb + word_width(memory, w) - 1;
      if (lsb < (lane_word + 1) * lane_word_w(
              lane_of(memory)
          ) && msb >= lane_word * lane_word_w(
              lane_of(memory)
          )) begin
        mask[w] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned i = 0; i < SLOT_DATA_W / 32; i++) line[32*i+:32] = $urandom;
    return line;
  endfunction

  typedef struct {
    bit valid;
    int unsigned memory;
    bit write;
    int unsigned addr;
    bit [SLOT_TAG_W-1:0] tag;
    words_t wmask;
    words_t poison;
    line_t wdata;
  } request_t;

  typedef struct {
    request_t request;
    int unsigned port;
    int unsigned seq;
    int unsigned accepted;
    int unsigned position;
    int unsigned corrupt_cycle;
    int unsigned corrupt_word;
    int unsigned corrupt_bits;
  } entry_t;

  typedef struct {
    bit valid;
    entry_t entry;
    words_t poison;
    words_t garbage;
  } access_t;

  typedef struct {
    int unsigned cycle;
    int unsigned port;
    bit [SLOT_TAG_W-1:0] tag;
    line_t rdata;
    words_t rerror;
    words_t rcorrected;
  } response_expect_t;

  typedef struct {
    int unsigned cycle;
    int unsigned lane;
    int unsigned line;
    bit corrected;
    bit uncorrectable;
  } ecc_expect_t;

  typedef struct {
    bit [VRF_W-1:0] vrf;
    int unsigned writes;
    int unsigned accepted;
  } flip_t;

  typedef struct {
    line_t  rdata;
    words_t rerror;
    words_t rcorrected;
  } read_data_t;

  // payload rams, reached through the testbench top
  virtual class kl_sched_backdoor;
    pure virtual function void flip_bits(int unsigned lane, int unsigned line,
                                         int unsigned position, int unsigned count);
  endclass

  class kl_sched_report;
    int unsigned errors;
    int unsigned checks;
    int unsigned printed;

    function void check(bit ok, int unsigned cycle, string message);
      checks++;
      if (!ok) begin
        errors++;
        if (printed < 30) begin
          printed++;
          $display("ERROR cycle %0d: %s", cycle, message);
        end
      end
    endfunction
  endclass

  // behavioural memories standing in for the lookup-side units
  class kl_sched_memories;
    line_t data[MEMORIES][int unsigned];
    words_t poisoned[MEMORIES][int unsigned];
    read_data_t returns[int unsigned][int unsigned];
    int unsigned error_rate;
    int unsigned writes;
    int unsigned reads;

    function new();
      error_rate = 3;
    endfunction

    function line_t peek(int unsigned memory, int unsigned addr);
      if (data[memory].exists(addr)) return data[memory][addr];
      return '0;
    endfunction

    function void write(int unsigned memory, int unsigned addr, line_t wdata, words_t wmask,
                        words_t poison);
      line_t  line;
      words_t flags;
      line_t  bits;
      line = peek(memory, addr);
      flags = poisoned[memory].exists(addr) ? poisoned[memory][addr] : '0;
      bits = memory_bits(memory, wmask);
      line = (line & ~bits) | (wdata & bits);
      flags = (flags & ~wmask) | (poison & wmask & all_words(memory));
      data[memory][addr] = line;
      poisoned[memory][addr] = flags;
      writes++;
    endfunction

    // the unit answers two cycles later, sometimes flagging a word it found uncorrectable
    function read_data_t read(int unsigned memory, int unsigned addr);
      read_data_t value;
      value.rdata  = peek(memory, addr) & memory_bits(memory, all_words(memory));
      value.rerror = poisoned[memory].exists(addr) ? poisoned[memory][addr] : '0;
      if ($urandom_range(99, 0) < error_rate) begin
        value.rerror[$urandom_range(memory_words(memory)-1, 0)] = 1'b1;
      end
      value.rcorrected = words_t'({$urandom, $urandom, $urandom}) &
          all_words(memory) & ~value.rerror;
      reads++;
      return value;
    endfunction

    function void clear_returns();
      returns.delete();
    endfunction
  endclass

  // reference model of the write-slot scheduler, written from its specification
  class kl_sched_model;
    virtual kl_slot_scheduler_if vif;
    kl_sched_report report;
    kl_sched_memories memories;

    entry_t queue[MEMORIES][$];
    bit armed[MEMORIES];
    int unsigned prefetch_cycle[MEMORIES];
    bit guard_valid[MEMORIES];
    int unsigned guard_line[MEMORIES];
    int unsigned push_count[MEMORIES];
    access_t next_access[MEMORIES];
    flip_t flips[$];
    bit next_flip_valid;
    bit [VRF_W-1:0] next_flip_vrf;
    int unsigned write_seq;
    bit outstanding[int unsigned];
    int unsigned rotation;
    response_expect_t responses[$];
    ecc_expect_t ecc_events[$];
    bit expect_ready[PORTS];

    // A lane's accepted write reaches its payload ram at the first later cycle without a payload
    // read. A payload read of that write before then keeps the lane from taking a write in the next
    // cycle.
    bit staged_valid[LANES];
    int unsigned staged_memory[LANES];
    int unsigned staged_seq[LANES];
    bit lane_read[LANES];
    bit lane_bypass[LANES];
    bit bypass_before[LANES];

    // what the scheduler did, for the checks that do not use the model's timing
    int unsigned performed_cycle[int unsigned];
    int unsigned flip_count;
    int unsigned last_flip_cycle;
    int unsigned back_to_back_flips;
    int unsigned drops;
    int unsigned collisions;
    int unsigned accepted_count[PORTS];
    int unsigned issued_count[MEMORIES];
    int unsigned payload_errors;

    function new(virtual kl_slot_scheduler_if vif, kl_sched_report report,
                 kl_sched_memories memories);
      this.vif = vif;
      this.report = report;
      this.memories = memories;
      clear();
    endfunction

    function void clear();
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        queue[m].delete();
        armed[m] = 1'b0;
        guard_valid[m] = 1'b0;
        guard_line[m] = 0;
        push_count[m] = 0;
        next_access[m].valid = 1'b0;
        prefetch_cycle[m] = 0;
      end
      flips.delete();
      next_flip_valid = 1'b0;
      outstanding.delete();
      rotation = 0;
      responses.delete();
      ecc_events.delete();
      for (int unsigned l = 0; l < LANES; l++) begin
        staged_valid[l]  = 1'b0;
        lane_read[l]     = 1'b0;
        lane_bypass[l]   = 1'b0;
        bypass_before[l] = 1'b0;
      end
    endfunction

    function bit staged(int unsigned memory, entry_t entry);
      int unsigned l;
      l = lane_of(memory);
      return staged_valid[l] && staged_memory[l] == memory && staged_seq[l] == entry.seq;
    endfunction

    function bit idle();
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if (queue[m].size() != 0 || next_access[m].valid) return 1'b0;
      end
      return flips.size() == 0 && !next_flip_valid && responses.size() == 0;
    endfunction

    function request_t observed_request(int unsigned port);
      request_t request;
      slot_request_t raw;
      raw = vif.req[port];
      request.valid = vif.req_valid[port];
      request.memory = int'(raw.memory);
      request.write = raw.write;
      request.addr = int'(raw.addr);
      request.tag = raw.tag;
      request.wmask = raw.wmask;
      request.poison = raw.poison;
      request.wdata = raw.wdata;
      return request;
    endfunction

    // compare what the scheduler presents in this cycle with the predictions
    function void check_outputs(int unsigned cycle, int unsigned slot, bit rst_n,
                                read_data_t reads[int unsigned]);
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        access_t expected;
        bit valid;
        expected = next_access[m];
        // no access goes out in a cycle with the reset low
        if (!rst_n) expected.valid = 1'b0;
        valid = vif.mem_valid[m];
        report.check(valid == expected.valid, cycle, $sformatf(
                     "%s: access %0d, expected %0d", memory_name(m), valid, expected.valid));
        if (valid) begin
          report.check(slot == calendar_slot(m) && !vif.init_active, cycle, $sformatf(
                       "%s accessed in slot %0d (init %0d)", memory_name(m), slot, vif.init_active
                       ));
          issued_count[m]++;
        end
        if (valid && expected.valid) begin
          request_t request;
          line_t checked;
          request = expected.entry.request;
          report.check(vif.mem_write[m] == request.write && int'(vif.mem_addr[m]) == request.addr,
                       cycle, $sformatf(
                       "%s: %s line %0d, expected %s line %0d",
                       memory_name(
                           m
                       ),
                       vif.mem_write[m] ? "write" : "read",
                       vif.mem_addr[m],
                       request.write ? "write" : "read",
                       request.addr
                       ));
          if (request.write) begin
            checked = memory_bits(m, request.wmask & ~expected.garbage);
            report.check(vif.mem_wmask[m] == (request.wmask & all_words(m)), cycle, $sformatf(
                         "%s: write mask %h, expected %h",
                         memory_name(
                             m
                         ),
                         vif.mem_wmask[m],
                         request.wmask & all_words(
                             m
                         )
                         ));
            report.check((vif.mem_poison[m] & request.wmask & all_words(m
                         )) == (expected.poison & request.wmask & all_words(m)), cycle, $sformatf(
                         "%s: poison %h, expected %h",
                         memory_name(
                             m
                         ),
                         vif.mem_poison[m] & request.wmask,
                         expected.poison & request.wmask
                         ));
            report.check((vif.mem_wdata[m] & checked) == (request.wdata & checked), cycle,
                         $sformatf("%s: write data differs", memory_name(m)));
          end else begin
            response_expect_t response;
            response.cycle = cycle + 3;
            response.port  = expected.entry.port;
            response.tag   = request.tag;
            if (reads.exists(m)) begin
              response.rdata = reads[m].rdata;
              response.rerror = reads[m].rerror;
              response.rcorrected = reads[m].rcorrected;
            end
            responses.push_back(response);
          end
        end
      end

      report.check(vif.flip_valid == next_flip_valid, cycle, $sformatf(
                   "flip %0d, expected %0d", vif.flip_valid, next_flip_valid));
      if (vif.flip_valid && next_flip_valid) begin
        report.check(vif.flip_vrf == next_flip_vrf, cycle, $sformatf(
                     "flip vrf %0d, expected %0d", vif.flip_vrf, next_flip_vrf));
      end
      if (vif.flip_valid) begin
        report.check(slot == 0 && !vif.init_active, cycle, $sformatf(
                     "flip in slot %0d (init %0d)", slot, vif.init_active));
        if (flip_count != 0 && cycle == last_flip_cycle + 16) back_to_back_flips++;
        flip_count++;
        last_flip_cycle = cycle;
      end

      // read responses
      for (int unsigned p = 0; p < PORTS; p++) begin
        bit found;
        response_expect_t expected;
        found = 1'b0;
        foreach (responses[i]) begin
          if (!found && responses[i].cycle == cycle && responses[i].port == p) begin
            found = 1'b1;
            expected = responses[i];
            responses.delete(i);
          end
        end
        report.check(vif.rsp_valid[p] == found, cycle, $sformatf(
                     "port %0d: response %0d, expected %0d", p, vif.rsp_valid[p], found));
        if (vif.rsp_valid[p] && found) begin
          report.check(vif.rsp[p].tag == expected.tag, cycle, $sformatf(
                       "port %0d: tag %0d, expected %0d", p, vif.rsp[p].tag, expected.tag));
          report.check(vif.rsp[p].rdata == expected.rdata, cycle, $sformatf(
                       "port %0d: read data differs", p));
          report.check(vif.rsp[p].rerror == expected.rerror, cycle, $sformatf(
                       "port %0d: read error %h, expected %h", p, vif.rsp[p].rerror, expected.rerror
                       ));
          report.check(vif.rsp[p].rcorrected == expected.rcorrected, cycle, $sformatf(
                       "port %0d: corrected words %h, expected %h",
                       p,
                       vif.rsp[p].rcorrected,
                       expected.rcorrected
                       ));
        end
      end
      foreach (responses[i]) begin
        report.check(responses[i].cycle > cycle, cycle, $sformatf(
                     "port %0d: response never came", responses[i].port));
      end
      while (responses.size() != 0 && responses[0].cycle <= cycle) void'(responses.pop_front());

      // payload ecc events
      for (int unsigned l = 0; l < LANES; l++) begin
        bit found;
        ecc_expect_t expected;
        found = 1'b0;
        expected = '{cycle: 0, lane: l, line: 0, corrected: 1'b0, uncorrectable: 1'b0};
        foreach (ecc_events[i]) begin
          if (ecc_events[i].cycle == cycle && ecc_events[i].lane == l) begin
            found = 1'b1;
            expected = ecc_events[i];
          end
        end
        report.check(
            vif.ecc[l].corrected == expected.corrected &&
                     vif.ecc[l].uncorrectable == expected.uncorrectable,
            cycle, $sformatf(
            "lane %0d: ecc event %0d/%0d line %0d, expected %0d/%0d line %0d",
            l,
            vif.ecc[l].corrected,
            vif.ecc[l].uncorrectable,
            vif.ecc[l].line,
            expected.corrected,
            expected.uncorrectable,
            expected.line
            ));
        if (found && (expected.corrected || expected.uncorrectable)) begin
          report.check(
              int'(vif.ecc[l].memory) == QUEUE_MEMORY_0 + l &&
                       int'(vif.ecc[l].line) == expected.line,
              cycle, $sformatf(
              "lane %0d: ecc event memory %0d line %0d, expected line %0d",
              l,
              vif.ecc[l].memory,
              vif.ecc[l].line,
              expected.line
              ));
        end
      end
      while (ecc_events.size() != 0 && ecc_events[0].cycle <= cycle) void'(ecc_events.pop_front());
    endfunction

    // readiness of every request port in this cycle
    function void predict_ready(int unsigned cycle, bit rst_n);
      request_t request[PORTS];
      bit outranked[PORTS];
      bit open[PORTS];
      bit wanted[PORTS];
      bit busy[LANES];
      int unsigned slot;
      slot = int'(vif.slot);
      for (int unsigned p = 0; p < PORTS; p++) request[p] = observed_request(p);
      for (int unsigned l = 0; l < LANES; l++) begin
        busy[l] = bypass_before[l];
        lane_read[l] = 1'b0;
        lane_bypass[l] = 1'b0;
      end
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if ((calendar_slot(
                m
            ) + 13) % 16 == slot && queue[m].size() != 0 && queue[m][0].request.write &&
            queue[m][0].port != PORT_SCRUB) begin
          busy[lane_of(m)] = 1'b1;
          lane_read[lane_of(m)] = 1'b1;
          lane_bypass[lane_of(m)] = staged(m, queue[m][0]);
        end
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        int unsigned m;
        m = request[p].memory;
        outranked[p] = 1'b0;
        for (int unsigned q = 0; q < p; q++) begin
          if (request[q].valid && request[q].memory == m) outranked[p] = 1'b1;
        end
        if (p == PORT_SCRUB) open[p] = queue[m].size() == 0;
        else open[p] = queue[m].size() < TB_QUEUE_DEPTH;
        wanted[p] = !outranked[p] && open[p] && request[p].write && p != PORT_SCRUB &&
            !busy[lane_of(m)];
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        bit won;
        won = wanted[p];
        for (int unsigned q = 0; q < p; q++) begin
          if (request[q].valid && wanted[q] && lane_of(
                  request[q].memory
              ) == lane_of(
                  request[p].memory
              )) begin
            won = 1'b0;
          end
        end
        expect_ready[p] = rst_n && !outranked[p] && open[p] &&
            (!request[p].write || won || p == PORT_SCRUB);
        if (request[p].valid) begin
          report.check(vif.req_ready[p] == expect_ready[p], cycle, $sformatf(
                       "port %0d (%s %s): ready %0d, expected %0d",
                       p,
                       request[p].write ? "write" : "read",
                       memory_name(
                           request[p].memory
                       ),
                       vif.req_ready[p],
                       expect_ready[p]
                       ));
        end
      end
      report.check(vif.flip_req_ready == (rst_n && flips.size() < TB_FLIP_DEPTH), cycle, $sformatf(
                   "flip ready %0d", vif.flip_req_ready));
    endfunction

    // decisions in the cycle count_before each slot, arming three cycles count_before it
    function void decide(int unsigned cycle);
      int unsigned slot;
      bit read_request[LANES];
      int unsigned read_port[LANES];
      int unsigned read_memory[LANES];
      slot = int'(vif.slot);
      for (int unsigned m = 0; m < MEMORIES; m++) next_access[m].valid = 1'b0;
      for (int unsigned l = 0; l < LANES; l++) read_request[l] = 1'b0;

      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if (calendar_slot(
                m
            ) == (slot + 1) % 16 && armed[m] && !vif.init_active &&
                !queue[m][0].request.write) begin
          read_request[lane_of(m)] = 1'b1;
          read_port[lane_of(m)] = queue[m][0].port;
          read_memory[lane_of(m)] = m;
        end
      end

      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if (calendar_slot(m) == (slot + 1) % 16) begin
          if (armed[m] && !vif.init_active) begin
            entry_t head;
            bit issue;
            bit drop;
            head  = queue[m][0];
            issue = 1'b0;
            drop  = 1'b0;
            if (head.request.write) begin
              bit guarded;
              guarded = guard_valid[m] && guard_line[m] == head.request.addr;
              if (head.port == PORT_SCRUB && !guarded) begin
                drop = 1'b1;
              end else begin
                issue = 1'b1;
              end
            end else begin
              int unsigned l;
              l = lane_of(m);
              issue = 1'b1;
              for (int unsigned k = 0; k < LANES; k++) begin
                if (k != l && read_request[k] && read_port[k] == head.port &&
                    (k + LANES - rotation) % LANES < (l + LANES - rotation) % LANES) begin
                  issue = 1'b0;
                end
              end
              if (!issue) collisions++;
            end
            if (issue) begin
              next_access[m].valid   = 1'b1;
              next_access[m].entry   = head;
              next_access[m].poison  = head.request.poison;
              next_access[m].garbage = '0;
              if (head.request.write && head.corrupt_cycle != NONE &&
                  prefetch_cycle[m] >= head.corrupt_cycle) begin
                if (head.corrupt_bits > 1) begin
                  next_access[m].poison |= overlap(m, head.corrupt_word);
                  next_access[m].garbage = overlap(m, head.corrupt_word);
                  payload_errors++;
                end
              end
              if (!head.request.write && head.port == PORT_SCRUB) begin
                guard_valid[m] = 1'b1;
                guard_line[m]  = head.request.addr;
              end else if (head.request.write && guard_valid[m] &&
                           guard_line[m] == head.request.addr) begin
                guard_valid[m] = 1'b0;
              end
            end
            if (drop) drops++;
            if (issue || drop) begin
              void'(queue[m].pop_front());
              if (head.request.write && head.port != PORT_SCRUB) begin
                outstanding.delete(head.seq);
                performed_cycle[head.seq] = cycle + 1;
              end
            end
          end
          armed[m] = 1'b0;
        end
      end

      // arming, with the payload read for a write at the head
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if (calendar_slot(m) == (slot + 3) % 16) begin
          armed[m] = queue[m].size() != 0;
          prefetch_cycle[m] = cycle;
          if (armed[m] && queue[m][0].request.write && queue[m][0].port != PORT_SCRUB) begin
            entry_t head;
            ecc_expect_t event_expect;
            head = queue[m][0];
            event_expect.cycle = cycle + 2;
            event_expect.lane = lane_of(m);
            event_expect.line = member_of(m) * TB_QUEUE_DEPTH + head.position;
            event_expect.corrected = 1'b0;
            event_expect.uncorrectable = 1'b0;
            if (head.corrupt_cycle != NONE && cycle >= head.corrupt_cycle) begin
              event_expect.corrected = head.corrupt_bits == 1;
              event_expect.uncorrectable = head.corrupt_bits > 1;
            end
            ecc_events.push_back(event_expect);
          end
        end
      end

      // flips in the cycle count_before the descriptor slot
      next_flip_valid = 1'b0;
      if (slot == 15 && flips.size() != 0 && flips[0].accepted < cycle && !vif.init_active) begin
        bit clear;
        clear = 1'b1;
        foreach (outstanding[seq]) begin
          if (seq < flips[0].writes) clear = 1'b0;
        end
        if (clear) begin
          next_flip_valid = 1'b1;
          next_flip_vrf   = flips[0].vrf;
          void'(flips.pop_front());
        end
      end
      if (slot == 15) rotation = (rotation + 1) % LANES;
    endfunction

    // requests and flips taken at the edge that ends this cycle
    function void accept(int unsigned cycle);
      bit staged_next[LANES];
      for (int unsigned l = 0; l < LANES; l++) begin
        staged_next[l] = staged_valid[l] && lane_read[l] && !lane_bypass[l];
        bypass_before[l] = lane_bypass[l];
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        request_t request;
        request = observed_request(p);
        if (request.valid && vif.req_ready[p]) begin
          entry_t entry;
          int unsigned m;
          m = request.memory;
          entry.request = request;
          entry.port = p;
          entry.seq = 0;
          entry.accepted = cycle;
          entry.position = push_count[m] % TB_QUEUE_DEPTH;
          entry.corrupt_cycle = NONE;
          entry.corrupt_word = 0;
          entry.corrupt_bits = 0;
          if (request.write && p != PORT_SCRUB) begin
            entry.seq = write_seq;
            outstanding[write_seq] = 1'b1;
            write_seq++;
            staged_next[lane_of(m)] = 1'b1;
            staged_memory[lane_of(m)] = m;
            staged_seq[lane_of(m)] = entry.seq;
          end
          push_count[m]++;
          accepted_count[p]++;
          report.check(queue[m].size() < TB_QUEUE_DEPTH, cycle, $sformatf(
                       "%s: queue overflow", memory_name(m)));
          queue[m].push_back(entry);
          for (int unsigned q = 0; q < p; q++) begin
            request_t other;
            other = observed_request(q);
            report.check(!(other.valid && other.memory == m && !vif.req_ready[q]), cycle, $sformatf(
                         "port %0d taken into %s ahead of waiting port %0d", p, memory_name(m), q));
          end
        end
      end
      for (int unsigned l = 0; l < LANES; l++) staged_valid[l] = staged_next[l];
      if (vif.flip_req_valid && vif.flip_req_ready) begin
        flip_t flip;
        flip.vrf = vif.flip_req_vrf;
        flip.writes = write_seq;
        flip.accepted = cycle;
        flips.push_back(flip);
      end
    endfunction

    // payload words flipped in every line of one lane's ram
    function void corrupt(int unsigned cycle, int unsigned lane, int unsigned word,
                          int unsigned bits);
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if (lane_of(m) == lane) begin
          foreach (queue[m][i]) begin
            if (queue[m][i].request.write && queue[m][i].port != PORT_SCRUB &&
                !staged(m, queue[m][i])) begin
              queue[m][i].corrupt_cycle = cycle;
              queue[m][i].corrupt_word  = word;
              queue[m][i].corrupt_bits  = bits;
            end
          end
        end
      end
    endfunction

    function void step(int unsigned cycle, bit rst_n, read_data_t reads[int unsigned]);
      check_outputs(cycle, int'(vif.slot), rst_n, reads);
      predict_ready(cycle, rst_n);
      if (!rst_n) begin
        clear();
        return;
      end
      decide(cycle);
      accept(cycle);
    endfunction
  endclass

  // one request port: a stream of requests shaped by the port's role
  class kl_sched_client;
    int unsigned port;
    request_t current;
    bit active;
    int unsigned rate;
    int unsigned cross_share;
    int unsigned small_share;
    int unsigned waited;
    int unsigned starve;
    int unsigned max_wait;
    int unsigned fixed_memory;
    bit fixed_write;
    int unsigned scrub_line[MEMORIES];
    int unsigned scrub_pending[$];
    int unsigned hold;
    line_t held_wdata;

    function new(int unsigned port);
      this.port = port;
      current.valid = 1'b0;
      active = 1'b0;
      max_wait = 0;
      rate = 50;
      cross_share = 15;
      small_share = 75;
      fixed_memory = NONE;
    endfunction

    function int unsigned node_memory();
      case ($urandom_range(
          9, 0
      ))
        0: return M_DESCRIPTOR;
        1: return M_ROOT_FENCE;
        2: return M_ROOT_RUN;
        3, 4: return M_WALK_LEAF_1 + $urandom_range(NUM_WALK_STAGES - 1, 0);
        default: return 4 + $urandom_range(15, 0);
      endcase
    endfunction

    function int unsigned random_addr(int unsigned memory);
      int unsigned lines;
      lines = memory_lines(memory);
      if ($urandom_range(99, 0) < small_share) begin
        if (memory == M_DIRECT) return $urandom_range(3, 0) * 65536 + $urandom_range(7, 0);
        return $urandom_range((lines < 8 ? lines : 8) - 1, 0);
      end
      return $urandom_range(lines - 1, 0);
    endfunction

    function words_t random_mask(int unsigned memory);
      words_t mask;
      mask = '0;
      if (memory_words(memory) == 1) return 1;
      if (memory == M_ECMP) begin
        for (int unsigned i = 0; i < 3; i++) mask[i*32+:32] = $urandom;
        mask &= all_words(memory);
      end else begin
        mask[3:0] = 4'($urandom);
      end
      if (mask == '0 || $urandom_range(3, 0) == 0) mask = all_words(memory);
      return mask;
    endfunction

    function request_t make(int unsigned memory, bit write, int unsigned addr);
      request_t request;
      request.valid = 1'b1;
      request.memory = memory;
      request.write = write;
      request.addr = addr;
      request.tag = SLOT_TAG_W'($urandom);
      request.wmask = write ? random_mask(memory) : words_t'($urandom);
      request.poison = '0;
      if (write && $urandom_range(19, 0) == 0) begin
        request.poison[SLOT_WORDS-1:0] = {$urandom, $urandom, $urandom};
      end
      request.wdata = random_line();
      return request;
    endfunction

    function request_t next_request();
      int unsigned memory;
      bit write;
      if (fixed_memory != NONE) return make(fixed_memory, fixed_write, random_addr(fixed_memory));
      if ($urandom_range(99, 0) < cross_share) begin
        memory = $urandom_range(MEMORIES - 1, 0);
        write  = $urandom_range(1, 0);
        if (port == PORT_SCRUB) write = 1'b0;
        return make(memory, write, random_addr(memory));
      end
      case (port)
        0: begin
          memory = node_memory();
          return make(memory, 1'b1, random_addr(memory));
        end
        1: begin
          memory = node_memory();
          return make(memory, 1'b0, random_addr(memory));
        end
        2: return make(M_DIRECT, $urandom_range(1, 0), random_addr(M_DIRECT));
        3: begin
          memory = $urandom_range(1, 0) ? M_ECMP : M_NEXT_HOP;
          return make(memory, $urandom_range(1, 0), random_addr(memory));
        end
        default: begin
          // write back the line just read, or now and then a line that was not
          if (scrub_pending.size() != 0 && $urandom_range(1, 0) == 0) begin
            memory = scrub_pending.pop_front();
            return make(memory, 1'b1, scrub_line[memory]);
          end
          if ($urandom_range(19, 0) == 0) begin
            memory = $urandom_range(MEMORIES - 1, 0);
            return make(memory, 1'b1, random_addr(memory));
          end
          memory = $urandom_range(MEMORIES - 1, 0);
          return make(memory, 1'b0, random_addr(memory));
        end
      endcase
    endfunction

    // the scrubber remembers the lines it has read
    function void observe_read(int unsigned memory, int unsigned addr);
      scrub_line[memory] = addr;
      scrub_pending.push_back(memory);
      if (scrub_pending.size() > 8) void'(scrub_pending.pop_front());
    endfunction

    // The scrubber keeps an accepted write-back's data on its port for the three cycles until the
    // write leaves its queue, and offers no other write meanwhile.
    function void update(bit accepted);
      if (accepted && port == PORT_SCRUB && current.write) begin
        hold = 3;
        held_wdata = current.wdata;
      end
      if (accepted) begin
        current.valid = 1'b0;
        if (waited > max_wait) max_wait = waited;
        waited = 0;
        starve = 0;
      end
      if (!current.valid && active && $urandom_range(99, 0) < rate) current = next_request();
    endfunction
  endclass

  // flip requests
  class kl_sched_flipper;
    bit valid;
    bit [VRF_W-1:0] vrf;
    bit active;
    int unsigned rate;

    function new();
      valid  = 1'b0;
      active = 1'b0;
      rate   = 2;
    endfunction

    function void update(bit accepted);
      if (accepted) valid = 1'b0;
      if (!valid && active && $urandom_range(99, 0) < rate) begin
        valid = 1'b1;
        vrf   = VRF_W'($urandom);
      end
    endfunction
  endclass

  class kl_sched_env;
    virtual kl_slot_scheduler_if vif;
    kl_sched_backdoor backdoor;
    kl_sched_report report;
    kl_sched_memories memories;
    kl_sched_model model;
    kl_sched_client clients[PORTS];
    kl_sched_flipper flipper;
    int unsigned cycle;
    int unsigned slot;
    bit rst_n;
    bit init_active;
    bit accepted[PORTS];
    bit flip_accepted;
    int unsigned scrub_read_memory[int unsigned];
    int unsigned scrub_read_addr[int unsigned];
    bit damage_valid;
    int unsigned damage_lane;
    int unsigned damage_word;
    int unsigned damage_bits;

    function new(virtual kl_slot_scheduler_if vif, kl_sched_backdoor backdoor);
      this.vif = vif;
      this.backdoor = backdoor;
      report = new;
      memories = new;
      model = new(vif, report, memories);
      for (int unsigned p = 0; p < PORTS; p++) begin
        clients[p]  = new(p);
        accepted[p] = 1'b0;
      end
      flipper = new;
      flip_accepted = 1'b0;
      damage_valid = 1'b0;
      cycle = 0;
      slot = 0;
      rst_n = 1'b0;
      init_active = 1'b1;
    endfunction

    function void drive();
      vif.rst_n = rst_n;
      vif.slot = SLOT_W'(slot);
      vif.init_active = init_active;
      for (int unsigned p = 0; p < PORTS; p++) begin
        request_t request;
        slot_request_t raw;
        clients[p].update(accepted[p]);
        request = clients[p].current;
        if (p == PORT_SCRUB) begin
          if (clients[p].hold != 0) begin
            request.wdata = clients[p].held_wdata;
            if (request.write) request.valid = 1'b0;
            clients[p].hold--;
          end
          // Like the scrubber, offer nothing during the initialization pass, and a write-back only
          // in the last cycle from which it goes out in its slot.
          if (init_active) request.valid = 1'b0;
          if (request.write && (slot + 4) % 16 != calendar_slot(request.memory)) request.valid = 1'b0;
        end
        raw.memory = slot_memory_e'(request.memory);
        raw.write = request.write;
        raw.addr = SLOT_ADDR_W'(request.addr);
        raw.tag = request.tag;
        raw.wmask = request.wmask;
        raw.poison = request.poison;
        raw.wdata = request.wdata;
        vif.req[p] = raw;
        vif.req_valid[p] = request.valid;
      end
      flipper.update(flip_accepted);
      vif.flip_req_valid = flipper.valid;
      vif.flip_req_vrf   = flipper.vrf;
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if (memories.returns.exists(cycle) && memories.returns[cycle].exists(m)) begin
          vif.mem_rvalid[m] = 1'b1;
          vif.mem_rdata[m] = memories.returns[cycle][m].rdata;
          vif.mem_rerror[m] = memories.returns[cycle][m].rerror;
          vif.mem_rcorrected[m] = memories.returns[cycle][m].rcorrected;
        end else begin
          vif.mem_rvalid[m] = 1'b0;
          vif.mem_rdata[m] = random_line();
          vif.mem_rerror[m] = words_t'($urandom);
          vif.mem_rcorrected[m] = words_t'($urandom);
        end
      end
      if (memories.returns.exists(cycle)) memories.returns.delete(cycle);
    endfunction

    // watch for starved ports and hung requests
    function void watch();
      for (int unsigned p = 0; p < PORTS; p++) begin
        bit higher;
        if (!vif.req_valid[p] || accepted[p]) continue;
        higher = 1'b0;
        for (int unsigned q = 0; q < p; q++) higher |= vif.req_valid[q];
        clients[p].waited++;
        if (higher) clients[p].starve = 0;
        else clients[p].starve++;
        report.check(clients[p].starve != STARVE_LIMIT, cycle, $sformatf(
                     "port %0d starved for %0d cycles with every higher port idle", p, STARVE_LIMIT
                     ));
        report.check(clients[p].waited != HANG_LIMIT, cycle, $sformatf(
                     "port %0d waited %0d cycles", p, HANG_LIMIT));
      end
    endfunction

    // one cycle: drive, let the logic settle, then check and predict
    task automatic step();
      read_data_t reads[int unsigned];
      @(negedge vif.clk);
      cycle++;
      drive();
      #1;

      // payload damage lands before this cycle's edge, so it reaches the reads at that edge
      if (damage_valid) begin
        for (int unsigned line = 0; line < lane_members(damage_lane) * TB_QUEUE_DEPTH; line++) begin
          backdoor.flip_bits(damage_lane, line, damage_word * lane_code_w(damage_lane) + 5,
                             damage_bits);
        end
        model.corrupt(cycle, damage_lane, damage_word, damage_bits);
        damage_valid = 1'b0;
      end

      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if (vif.mem_valid[m] && !vif.mem_write[m]) begin
          reads[m] = memories.read(m, int'(vif.mem_addr[m]));
          memories.returns[cycle+2][m] = reads[m];
        end
      end
      model.step(cycle, rst_n, reads);
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        if (vif.mem_valid[m] && vif.mem_write[m]) begin
          memories.write(m, int'(vif.mem_addr[m]), vif.mem_wdata[m], vif.mem_wmask[m],
                         vif.mem_poison[m]);
        end
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        accepted[p] = vif.req_valid[p] && vif.req_ready[p];
      end
      flip_accepted = vif.flip_req_valid && vif.flip_req_ready;
      watch();

      // the scrubber learns which lines it read when their data comes back
      if (accepted[PORT_SCRUB] && !clients[PORT_SCRUB].current.write) begin
        scrub_read_memory[int'(vif.req[PORT_SCRUB].tag)] = clients[PORT_SCRUB].current.memory;
        scrub_read_addr[int'(vif.req[PORT_SCRUB].tag)]   = clients[PORT_SCRUB].current.addr;
      end
      if (vif.rsp_valid[PORT_SCRUB] && scrub_read_memory.exists(
              int'(vif.rsp[PORT_SCRUB].tag)
          )) begin
        clients[PORT_SCRUB].observe_read(scrub_read_memory[int'(vif.rsp[PORT_SCRUB].tag)],
                                         scrub_read_addr[int'(vif.rsp[PORT_SCRUB].tag)]);
      end

      if (!rst_n) begin
        memories.clear_returns();
        slot = 0;
      end else begin
        slot = (slot + 1) % 16;
      end
    endtask

    task automatic run_cycles(int unsigned count);
      repeat (count) step();
    endtask

    // wait until the request a port presents has been taken
    task automatic wait_taken(int unsigned port);
      for (int unsigned limit = 0; !accepted[port]; limit++) begin
        if (limit == HANG_LIMIT) begin
          report.check(1'b0, cycle, $sformatf("port %0d: request never taken", port));
          break;
        end
        step();
      end
    endtask

    task automatic wait_flip_taken();
      for (int unsigned limit = 0; !flip_accepted; limit++) begin
        if (limit == HANG_LIMIT) begin
          report.check(1'b0, cycle, "flip request never taken");
          break;
        end
        step();
      end
    endtask

    function void set_active(bit [PORTS-1:0] mask, bit flips);
      for (int unsigned p = 0; p < PORTS; p++) clients[p].active = mask[p];
      flipper.active = flips;
    endfunction

    // stop new traffic and wait until every queue has drained
    task automatic drain();
      int unsigned quiet;
      set_active('0, 1'b0);
      quiet = 0;
      for (int unsigned limit = 0; quiet < 8; limit++) begin
        bit busy;
        if (limit == HANG_LIMIT) begin
          report.check(1'b0, cycle, "queues never drained");
          break;
        end
        step();
        busy = !model.idle() || flipper.valid;
        for (int unsigned p = 0; p < PORTS; p++) busy |= clients[p].current.valid;
        quiet = busy ? 0 : quiet + 1;
      end
    endtask

    // reset for some cycles, then the initialization pass for some more
    // the initialization flag is a register set by the reset, so it rises one cycle later
    task automatic reset(int unsigned cycles, int unsigned init_cycles);
      rst_n = 1'b0;
      step();
      init_active = 1'b1;
      run_cycles(cycles - 1);
      rst_n = 1'b1;
      run_cycles(init_cycles);
      init_active = 1'b0;
    endtask
  endclass

  class kl_sched_test;
    kl_sched_env env;
    int unsigned passed;
    int unsigned failed;
    string name;
    int unsigned errors_before;

    function new(virtual kl_slot_scheduler_if vif, kl_sched_backdoor backdoor);
      env = new(vif, backdoor);
      passed = 0;
      failed = 0;
    endfunction

    function void begin_test(string name);
      this.name = name;
      errors_before = env.report.errors;
    endfunction

    function void end_test(string detail);
      int unsigned errors;
      errors = env.report.errors - errors_before;
      if (errors == 0) passed++;
      else failed++;
      $display("%s %s: %s, %0d mismatches", errors == 0 ? "PASS" : "FAIL", name, detail, errors);
    endfunction

    function void fail(string message);
      env.report.check(1'b0, env.cycle, {name, ": ", message});
    endfunction

    function void reset_clients();
      for (int unsigned p = 0; p < PORTS; p++) begin
        env.clients[p].rate = 50;
        env.clients[p].cross_share = 15;
        env.clients[p].small_share = 75;
        env.clients[p].fixed_memory = NONE;
      end
      env.flipper.rate = 2;
    endfunction

    // requests taken during the initialization pass wait, and the first cycle after reset works
    task automatic test_init();
      int unsigned accepted_before;
      begin_test("init_interlock");
      reset_clients();
      env.set_active('1, 1'b1);
      env.reset(3, 300);
      accepted_before = 0;
      for (int unsigned p = 0; p < PORTS; p++) accepted_before += env.model.accepted_count[p];
      env.run_cycles(2000);
      env.drain();
      if (accepted_before == 0) fail("nothing was accepted during the initialization pass");
      end_test($sformatf("%0d requests taken during the pass", accepted_before));
    endtask

    // every port at once with pauses, flips mixed in
    task automatic test_random(int unsigned cycles);
      int unsigned done;
      int unsigned flips_before;
      begin_test("random_traffic");
      reset_clients();
      flips_before = env.model.flip_count;
      done = 0;
      while (done < cycles) begin
        int unsigned window;
        int unsigned paused;
        window = $urandom_range(1200, 300);
        // the ports above a random one pause, so lower ports must get through
        paused = ($urandom_range(9, 0) < 4) ? 0 : $urandom_range(PORTS - 1, 1);
        for (int unsigned p = 0; p < PORTS; p++) begin
          env.clients[p].active = p >= paused;
          env.clients[p].rate   = $urandom_range(100, 10);
        end
        env.flipper.active = 1'b1;
        env.flipper.rate   = $urandom_range(6, 0);
        env.run_cycles(window);
        done += window;
      end
      env.drain();
      end_test($sformatf(
               "%0d flips, %0d write-backs dropped, %0d read turns lost, waits %0d %0d %0d %0d %0d",
               env.model.flip_count - flips_before,
               env.model.drops,
               env.model.collisions,
               env.clients[0].max_wait,
               env.clients[1].max_wait,
               env.clients[2].max_wait,
               env.clients[3].max_wait,
               env.clients[4].max_wait
               ));
    endtask

    // flips with nothing to wait for leave in consecutive descriptor slots
    task automatic test_flip_burst();
      int unsigned count_before;
      begin_test("flip_back_to_back");
      reset_clients();
      env.drain();
      count_before = env.model.back_to_back_flips;
      env.flipper.active = 1'b1;
      env.flipper.rate = 100;
      env.run_cycles(16 * 12);
      env.drain();
      if (env.model.back_to_back_flips - count_before < 8) begin
        fail($sformatf("only %0d flips 16 cycles apart", env.model.back_to_back_flips - count_before
             ));
      end
      end_test($sformatf("%0d flips 16 cycles apart", env.model.back_to_back_flips - count_before));
    endtask

    // a flip waits for every earlier write, on every port, and for nothing else
    task automatic test_flip_order();
      int unsigned flip_cycle;
      int unsigned last_write;
      int unsigned write_seqs [$];
      begin_test("flip_after_writes");
      reset_clients();
      env.drain();
      for (int unsigned round = 0; round < 20; round++) begin
        // writes on several ports, reads behind them, then a flip at once
        env.clients[0].fixed_memory = slot_memory_walk_run($urandom_range(8, 1));
        env.clients[0].fixed_write  = 1'b1;
        env.clients[3].fixed_memory = M_ECMP;
        env.clients[3].fixed_write  = 1'b1;
        env.clients[1].fixed_memory = env.clients[0].fixed_memory;
        env.clients[1].fixed_write  = 1'b0;
        env.clients[2].fixed_memory = slot_memory_walk_leaf($urandom_range(8, 1));
        env.clients[2].fixed_write  = 1'b1;
        env.set_active(5'b01111, 1'b0);
        for (int unsigned p = 0; p < PORTS; p++) env.clients[p].rate = 100;
        env.run_cycles($urandom_range(12, 3));
        env.set_active('0, 1'b0);
        write_seqs.delete();
        env.flipper.valid = 1'b1;
        env.flipper.vrf   = VRF_W'($urandom);
        env.flip_accepted = 1'b0;
        env.wait_flip_taken();
        last_write = env.model.write_seq;
        flip_cycle = 0;
        for (int unsigned limit = 0; flip_cycle == 0 && limit < HANG_LIMIT; limit++) begin
          env.step();
          if (env.vif.flip_valid) flip_cycle = env.cycle;
        end
        if (flip_cycle == 0) fail("flip never came");
        for (int unsigned seq = 0; seq < last_write; seq++) begin
          if (env.model.performed_cycle.exists(
                  seq
              ) && env.model.performed_cycle[seq] > flip_cycle) begin
            fail($sformatf(
                 "write %0d performed in cycle %0d after the flip in cycle %0d",
                 seq,
                 env.model.performed_cycle[seq],
                 flip_cycle
                 ));
          end
        end
        env.drain();
      end
      end_test("20 flips behind writes");
    endtask

    // a port that keeps a queue busy holds lower ports off it, and they get in once it stops
    task automatic test_priority();
      int unsigned wait_cycles;
      begin_test("priority_and_starvation");
      reset_clients();
      env.drain();
      for (int unsigned round = 0; round < 6; round++) begin
        int unsigned memory;
        int unsigned low;
        memory = $urandom_range(MEMORIES - 1, 0);
        low = $urandom_range(PORTS - 1, 1);
        env.clients[0].fixed_memory = memory;
        env.clients[0].fixed_write = 1'b1;
        env.clients[0].rate = 100;
        env.clients[low].fixed_memory = memory;
        env.clients[low].fixed_write = $urandom_range(1, 0);
        env.clients[low].rate = 100;
        env.set_active(5'b00001, 1'b0);
        env.run_cycles(100);
        env.clients[low].active = 1'b1;
        env.clients[low].waited = 0;
        for (int unsigned c = 0; c < 300; c++) begin
          env.step();
          if (env.accepted[low]) fail($sformatf("port %0d taken while port 0 held the queue", low));
        end
        env.clients[0].active = 1'b0;
        wait_cycles = 0;
        while (!env.accepted[low] && wait_cycles < STARVE_LIMIT) begin
          env.step();
          wait_cycles++;
        end
        if (!env.accepted[low]) fail($sformatf("port %0d never taken after port 0 stopped", low));
        env.drain();
        env.clients[0].fixed_memory   = NONE;
        env.clients[low].fixed_memory = NONE;
      end
      end_test("6 rounds");
    endtask

    // reads of one port whose slots coincide take turns, among them a run memory and a leaf
    // memory of one stage
    task automatic test_read_turns();
      int unsigned count_before;
      int unsigned issued_before[2];
      int unsigned targets[2][4];
      begin_test("read_turns");
      reset_clients();
      env.drain();
      count_before = env.model.collisions;
      targets[0] = '{M_ROOT_FENCE, M_DIRECT, slot_memory_walk_fence(4), slot_memory_walk_fence(8)};
      targets[1] = '{
          slot_memory_walk_run(2),
          slot_memory_walk_leaf(2),
          slot_memory_walk_run(6),
          slot_memory_walk_leaf(6)
      };
      issued_before[0] = env.model.issued_count[M_DIRECT];
      issued_before[1] = env.model.issued_count[slot_memory_walk_leaf(2)];
      for (int unsigned round = 0; round < 400; round++) begin
        env.clients[1].fixed_memory = targets[round/200][round%4];
        env.clients[1].fixed_write = 1'b0;
        env.clients[1].rate = 100;
        env.clients[1].active = 1'b1;
        env.clients[1].current.valid = 1'b0;
        env.step();
        if (!env.accepted[1]) env.wait_taken(1);
      end
      env.drain();
      env.clients[1].fixed_memory = NONE;
      if (env.model.collisions == count_before) fail("no read lost its turn");
      if (env.model.issued_count[M_DIRECT] - issued_before[0] != 50) fail("reads were lost");
      if (env.model.issued_count[slot_memory_walk_leaf(2)] - issued_before[1] != 50) begin
        fail("leaf reads were lost");
      end
      end_test($sformatf("%0d turns lost", env.model.collisions - count_before));
    endtask

    // a scrubber write-back goes out only if no other write reached its line since its read
    task automatic test_scrub_guard();
      int unsigned memory;
      int unsigned addr;
      line_t value;
      begin_test("scrub_guard");
      reset_clients();
      env.drain();
      for (int unsigned round = 0; round < 16; round++) begin
        bit interfere;
        memory = $urandom_range(MEMORIES - 1, 0);
        addr = env.clients[PORT_SCRUB].random_addr(memory);
        interfere = round % 2;
        env.clients[PORT_SCRUB].current = env.clients[PORT_SCRUB].make(memory, 1'b0, addr);
        env.clients[PORT_SCRUB].active = 1'b0;
        env.wait_taken(PORT_SCRUB);
        env.run_cycles(40);
        if (interfere) begin
          env.clients[3].current = env.clients[3].make(memory, 1'b1, addr);
          env.clients[3].current.wmask = all_words(memory);
          env.clients[3].current.poison = '0;
          env.wait_taken(3);
          env.run_cycles(40);
        end
        value = env.memories.peek(memory, addr);
        env.clients[PORT_SCRUB].current = env.clients[PORT_SCRUB].make(memory, 1'b1, addr);
        env.clients[PORT_SCRUB].current.wmask = all_words(memory);
        env.clients[PORT_SCRUB].current.poison = '0;
        env.wait_taken(PORT_SCRUB);
        env.run_cycles(40);
        if (interfere && env.memories.peek(memory, addr) != value) begin
          fail($sformatf(
               "%s line %0d: write-back overwrote a newer write", memory_name(memory), addr));
        end
        if (!interfere && (env.memories.peek(
                memory, addr
            ) & memory_bits(
                memory, all_words(memory)
            )) != (env.clients[PORT_SCRUB].current.wdata & memory_bits(
                memory, all_words(memory)
            ))) begin
          fail($sformatf("%s line %0d: write-back missing", memory_name(memory), addr));
        end
      end
      env.drain();
      end_test("16 write-backs");
    endtask

    // payload words damaged while writes wait: one flipped bit is corrected, two poison the words
    task automatic test_payload_errors();
      int unsigned count_before;
      begin_test("payload_errors");
      reset_clients();
      env.drain();
      count_before = env.model.payload_errors;
      for (int unsigned round = 0; round < 10; round++) begin
        int unsigned lane;
        int unsigned word;
        int unsigned bits;
        lane = round % LANES;
        word = $urandom_range(lane_words(lane) - 1, 0);
        bits = (round < LANES) ? 2 : 1;
        env.set_active(5'b01101, 1'b0);
        for (int unsigned p = 0; p < PORTS; p++) begin
          env.clients[p].rate = 100;
          env.clients[p].cross_share = 100;
        end
        env.reset(2, 0);
        env.init_active = 1'b1;
        env.run_cycles(200);
        env.damage_valid = 1'b1;
        env.damage_lane  = lane;
        env.damage_word  = word;
        env.damage_bits  = bits;
        env.set_active('0, 1'b0);
        env.run_cycles(20);
        env.init_active = 1'b0;
        env.drain();
      end
      reset_clients();
      if (env.model.payload_errors == count_before) fail("no write carried a damaged payload word");
      end_test($sformatf("%0d writes poisoned", env.model.payload_errors - count_before));
    endtask

    // reset in the middle of traffic, and a request in the first cycle after it
    task automatic test_reset();
      begin_test("reset_under_traffic");
      reset_clients();
      for (int unsigned round = 0; round < 8; round++) begin
        env.set_active('1, 1'b1);
        for (int unsigned p = 0; p < PORTS; p++) env.clients[p].rate = 80;
        env.run_cycles($urandom_range(400, 50));
        // the pass is short here, and requests keep coming through it
        env.reset($urandom_range(3, 1), $urandom_range(30, 1));
        env.run_cycles(200);
      end
      env.drain();
      end_test("8 resets");
    endtask

    task automatic run(int unsigned cycles);
      env.vif.rst_n = 1'b0;
      env.vif.slot = '0;
      env.vif.init_active = 1'b0;
      env.vif.req_valid = '0;
      env.vif.flip_req_valid = 1'b0;
      env.vif.mem_rvalid = '0;
      // checks start once the first edge has reset the scheduler
      @(posedge env.vif.clk);
      begin_test("power_on_reset");
      env.reset(4, 20);
      env.run_cycles(40);
      end_test("reset from random state");
      test_init();
      test_flip_burst();
      test_flip_order();
      test_priority();
      test_read_turns();
      test_scrub_guard();
      test_payload_errors();
      test_random(cycles);
      test_reset();
      $display("%0d cycles, %0d checks, %0d memory writes, %0d memory reads", env.cycle,
               env.report.checks, env.memories.writes, env.memories.reads);
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
