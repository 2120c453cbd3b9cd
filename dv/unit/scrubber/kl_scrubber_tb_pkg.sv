package kl_scrubber_tb_pkg;
  import kl_pkg::*;
  import kl_slot_pkg::*;

  localparam int unsigned MEMORIES = 30;
  localparam int unsigned FRAME = 16;
  localparam int unsigned OFFER_LEAD = 4;
  localparam int unsigned ISSUE_DELAY = 4;
  localparam int unsigned RETURN_DELAY = 7;

  typedef bit [SLOT_WORDS-1:0] words_t;
  typedef bit [SLOT_DATA_W-1:0] line_t;

  typedef struct {
    words_t corrected;
    words_t uncorrectable;
  } fault_t;

  typedef struct {
    bit valid;
    int unsigned line;
    line_t data;
    words_t corrected;
    words_t uncorrectable;
  } last_read_t;

  typedef struct {
    int unsigned cycle;
    int unsigned memory;
    int unsigned line;
    bit [SLOT_TAG_W-1:0] tag;
    line_t data;
    words_t corrected;
    words_t uncorrectable;
  } scrub_response_t;

  // memory map of the write slots, written from the interface specification
  function automatic int unsigned memory_offset(int unsigned memory);
    case (memory)
      0:  return 1;
      1:  return 3;
      2:  return 5;
      3:  return 3;
      20: return 39;
      21: return 41;
      default: begin
        if (memory >= 22) return 5 + 4 * (memory - 21);
        if (memory % 2 == 0) return 3 + 4 * ((memory - 4) / 2 + 1);
        return 5 + 4 * ((memory - 5) / 2 + 1);
      end
    endcase
  endfunction

  function automatic int unsigned memory_slot(int unsigned memory);
    return (15 + memory_offset(memory)) % FRAME;
  endfunction

  function automatic int unsigned memory_words(int unsigned memory);
    if (memory == 20) return 72;
    if (memory == 0 || memory == 3 || memory == 21) return 1;
    return 4;
  endfunction

  function automatic words_t all_words(int unsigned memory);
    words_t mask;
    mask = '0;
    for (int unsigned w = 0; w < memory_words(memory); w++) mask[w] = 1'b1;
    return mask;
  endfunction

  function automatic line_t word_bits(int unsigned memory, words_t mask);
    line_t bits;
    bits = '0;
    for (int unsigned w = 0; w < memory_words(memory); w++) begin
      if (mask[w]) begin
        for (int unsigned b = 0; b < slot_word_width(slot_memory_e'(memory), w); b++) begin
          bits[slot_word_lsb(slot_memory_e'(memory), w)+b] = 1'b1;
        end
      end
    end
    return bits;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int unsigned i = 0; i < SLOT_DATA_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  class kl_scrubber_model;
    int unsigned lines[MEMORIES];
    int unsigned group_lines[FRAME];
    int unsigned slot_memories[FRAME][$];
    int unsigned slowest;
    int unsigned longest;

    // knobs
    int unsigned ready_percent;
    int unsigned corrected_per_mille;
    int unsigned uncorrectable_per_mille;
    int unsigned other_write_per_mille;

    // state
    bit visited[MEMORIES][];
    fault_t faults[longint];
    last_read_t last_read[MEMORIES];
    bit guard_valid[MEMORIES];
    int unsigned guard_line[MEMORIES];
    int unsigned scrub_issue_cycle[MEMORIES];
    scrub_response_t responses[$];

    // results
    int unsigned errors;
    int unsigned reads;
    int unsigned rereads;
    int unsigned refused;
    int unsigned write_backs;
    int unsigned dropped;
    int unsigned other_writes;
    int unsigned injected_corrected;
    int unsigned injected_uncorrectable;
    int unsigned passes;
    int unsigned pass_start;
    int unsigned pass_cycles[$];
    int unsigned slowest_lost;
    int unsigned printed;

    function new(int unsigned line_counts[MEMORIES]);
      lines = line_counts;
      foreach (group_lines[g]) group_lines[g] = 0;
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        visited[m] = new[lines[m]];
        group_lines[memory_slot(m)] += lines[m];
        slot_memories[memory_slot(m)].push_back(m);
      end
      longest = 0;
      foreach (group_lines[g]) begin
        if (group_lines[g] > longest) begin
          longest = group_lines[g];
          slowest = g;
        end
      end
      ready_percent = 100;
      corrected_per_mille = 0;
      uncorrectable_per_mille = 0;
      other_write_per_mille = 0;
      reset(0);
    endfunction

    function void fail(int unsigned cycle, string text);
      errors++;
      if (printed < 20) $display("FAIL cycle %0d: %s", cycle, text);
      printed++;
    endfunction

    function longint key(int unsigned memory, int unsigned line);
      return (longint'(memory) << 20) | line;
    endfunction

    // what the scheduler and memories forget at reset; the memory contents stay
    function void reset(int unsigned cycle);
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        foreach (visited[m][i]) visited[m][i] = 1'b0;
        last_read[m].valid = 1'b0;
        guard_valid[m] = 1'b0;
        scrub_issue_cycle[m] = '1;
      end
      responses.delete();
      pass_start   = cycle;
      slowest_lost = 0;
    endfunction

    function bit ready_draw();
      return $urandom_range(99, 0) < ready_percent;
    endfunction

    // response due in this cycle, if any
    function bit response_due(int unsigned cycle, output scrub_response_t response);
      if (responses.size() != 0 && responses[0].cycle == cycle) begin
        response = responses[0];
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // writes of other ports, in slots that the scrubber does not use
    function void other_port(int unsigned cycle, int unsigned slot);
      if (other_write_per_mille == 0) return;
      foreach (slot_memories[slot][i]) begin
        int unsigned m;
        int unsigned line;
        m = slot_memories[slot][i];
        if (scrub_issue_cycle[m] == cycle) continue;
        if ($urandom_range(999, 0) >= other_write_per_mille) continue;
        if (last_read[m].valid && $urandom_range(1, 0) == 1) line = last_read[m].line;
        else line = $urandom_range(lines[m] - 1, 0);
        if (guard_valid[m] && guard_line[m] == line) guard_valid[m] = 1'b0;
        faults.delete(key(m, line));
        other_writes++;
      end
    endfunction

    function void respond(int unsigned cycle);
      scrub_response_t response;
      if (!response_due(cycle, response)) return;
      void'(responses.pop_front());
      visited[response.memory][response.line] = 1'b1;
    endfunction

    function void accept(int unsigned cycle, int unsigned slot, slot_request_t request);
      int unsigned memory;
      int unsigned line;
      memory = 32'(request.memory);
      line   = 32'(request.addr);
      if (memory >= MEMORIES) begin
        fail(cycle, $sformatf("memory %0d out of range", memory));
        return;
      end
      if (line >= lines[memory]) begin
        fail(cycle, $sformatf("memory %0d line %0d out of range", memory, line));
        return;
      end
      if ((slot + OFFER_LEAD) % FRAME != memory_slot(memory)) begin
        fail(cycle, $sformatf("memory %0d offered in slot %0d", memory, slot));
      end
      scrub_issue_cycle[memory] = cycle + ISSUE_DELAY;

      if (!request.write) begin
        scrub_response_t response;
        fault_t fault;
        reads++;
        if (last_read[memory].valid && last_read[memory].line == line &&
            last_read[memory].corrected != '0) begin
          rereads++;
        end
        fault = faults.exists(key(memory, line)) ? faults[key(memory, line)] : '{default: '0};
        if ($urandom_range(999, 0) < corrected_per_mille) begin
          int unsigned word;
          word = $urandom_range(memory_words(memory) - 1, 0);
          if (!fault.uncorrectable[word]) begin
            fault.corrected[word] = 1'b1;
            injected_corrected++;
          end
        end
        if ($urandom_range(999, 0) < uncorrectable_per_mille) begin
          int unsigned word;
          word = $urandom_range(memory_words(memory) - 1, 0);
          fault.uncorrectable[word] = 1'b1;
          fault.corrected[word] = 1'b0;
          injected_uncorrectable++;
        end
        if (fault.corrected != '0 || fault.uncorrectable != '0) faults[key(memory, line)] = fault;
        // the write-back or the second read takes one more frame
        if (fault.corrected != '0 && memory_slot(memory) == slowest) slowest_lost++;
        response.cycle = cycle + RETURN_DELAY;
        response.memory = memory;
        response.line = line;
        response.tag = request.tag;
        response.data = random_line() & word_bits(memory, all_words(memory));
        response.corrected = fault.corrected;
        response.uncorrectable = fault.uncorrectable;
        responses.push_back(response);
        last_read[memory] = '{
            valid: 1'b1,
            line: line,
            data: response.data,
            corrected: fault.corrected,
            uncorrectable: fault.uncorrectable
        };
        guard_valid[memory] = 1'b1;
        guard_line[memory] = line;
        return;
      end

      // write-back
      write_backs++;
      if (!last_read[memory].valid || last_read[memory].line != line) begin
        fail(cycle, $sformatf("memory %0d line %0d written back without a read of it", memory, line
             ));
      end
      if (request.wmask == '0) fail(cycle, "write-back with an empty mask");
      if ((request.wmask & last_read[memory].uncorrectable) != '0) begin
        fail(cycle, $sformatf(
             "memory %0d line %0d: uncorrectable words %h written back",
             memory,
             line,
             request.wmask & last_read[memory].uncorrectable
             ));
      end
      if (request.wmask != last_read[memory].corrected) begin
        fail(cycle, $sformatf(
             "memory %0d line %0d: write mask %h, corrected words %h",
             memory,
             line,
             request.wmask,
             last_read[memory].corrected
             ));
      end
      if (request.poison != '0) fail(cycle, "write-back with poison");
      if ((line_t'(request.wdata) & word_bits(
              memory, request.wmask
          )) != (last_read[memory].data & word_bits(
              memory, request.wmask
          ))) begin
        fail(cycle, $sformatf(
             "memory %0d line %0d: write-back data differs from the read", memory, line));
      end

      // the scheduler's rule
      if (guard_valid[memory] && guard_line[memory] == line) begin
        if (faults.exists(key(memory, line))) begin
          faults[key(memory, line)].corrected &= ~words_t'(request.wmask);
        end
      end else begin
        dropped++;
      end
      guard_valid[memory] = 1'b0;
    endfunction

    function void refuse(int unsigned slot, slot_request_t request);
      refused++;
      if (memory_slot(32'(request.memory)) == slowest) slowest_lost++;
    endfunction

    // every line of every memory read, and no single-bit error left
    function void pass_end(int unsigned cycle, bit check_length, bit exact);
      int unsigned missing;
      int unsigned left;
      int unsigned length;
      missing = 0;
      left = 0;
      for (int unsigned m = 0; m < MEMORIES; m++) begin
        foreach (visited[m][i]) begin
          if (!visited[m][i]) begin
            if (missing < 5)
              fail(cycle, $sformatf("memory %0d line %0d not read in the pass", m, i));
            missing++;
          end
          visited[m][i] = 1'b0;
        end
      end
      foreach (faults[k]) if (faults[k].corrected != '0) left++;
      if (left != 0) fail(cycle, $sformatf("%0d lines still hold a corrected error", left));
      length = cycle - pass_start;
      pass_cycles.push_back(length);
      passes++;
      $display("pass %0d: %0d cycles, %0d lost frames in the slowest group, %0d missing lines",
               passes, length, slowest_lost, missing);
      if (check_length) begin
        // the first offer after the start waits for its group's cycle in the frame
        if (exact && (length > FRAME * longest || length + FRAME < FRAME * longest)) begin
          fail(cycle, $sformatf("pass of %0d cycles, expected %0d", length, FRAME * longest));
        end
        if (!exact && (length < FRAME * longest ||
                       length > FRAME * (longest + slowest_lost) + 2 * FRAME)) begin
          fail(cycle, $sformatf(
               "pass of %0d cycles outside %0d to %0d",
               length,
               FRAME * longest,
               FRAME * (longest + slowest_lost) + 2 * FRAME
               ));
        end
      end
      pass_start   = cycle;
      slowest_lost = 0;
    endfunction

    function int unsigned uncorrectable_lines();
      int unsigned count;
      count = 0;
      foreach (faults[k]) if (faults[k].uncorrectable != '0) count++;
      return count;
    endfunction

  endclass

endpackage
