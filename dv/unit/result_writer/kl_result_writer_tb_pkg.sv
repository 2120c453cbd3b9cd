package kl_result_writer_tb_pkg;
  import kl_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;

  localparam int unsigned GROUPS_USED = 6;
  localparam int unsigned HOPS_USED = 6;
  localparam int unsigned ISSUE_DELAY = 4;
  localparam int unsigned READ_DELAY = 3;
  localparam int unsigned DONE_LIMIT = 2000;

  class kl_tally;
    static int unsigned checks = 0;
    static int unsigned errors = 0;

    static function void check(bit condition, string what);
      checks++;
      if (!condition) begin
        errors++;
        if (errors <= 40) $display("FAIL %0t: %s", $time, what);
      end
    endfunction
  endclass

  // an ecmp line as 72 words with an uncorrectable flag each
  class kl_line;
    logic [SLOT_WORDS-1:0][63:0] word;
    bit error[SLOT_WORDS];

    function new();
      word = '0;
      foreach (error[w]) error[w] = 0;
    endfunction

    function kl_line copy();
      kl_line other;
      other = new();
      other.word = word;
      other.error = error;
      return other;
    endfunction

    function void set_member(int unsigned m, logic [15:0] value);
      word[m] = 64'(value);
    endfunction

    // boundary i sits in boundary word i / 8, the last member in bits 61:56 of word 7
    function void set_weights(logic [7:0] boundary[63], logic [5:0] last_member);
      for (int unsigned w = 0; w < 8; w++) word[ECMP_MEMBERS+w] = '0;
      for (int unsigned i = 0; i < 63; i++) begin
        word[ECMP_MEMBERS+i/8][8*(i%8)+:8] = boundary[i];
      end
      word[ECMP_MEMBERS+7][61:56] = last_member;
    endfunction

    function int unsigned width(int unsigned w);
      return (w < ECMP_MEMBERS) ? 16 : 64;
    endfunction

    function logic [SLOT_DATA_W-1:0] pack(bit garbage);
      logic [SLOT_DATA_W-1:0] data;
      logic [63:0] value;
      data = '0;
      for (int unsigned w = 0; w < SLOT_WORDS; w++) begin
        value = (garbage && error[w]) ? {$urandom(), $urandom()} : word[w];
        for (int unsigned b = 0; b < width(w); b++) begin
          data[slot_word_lsb(SLOT_MEM_ECMP, w)+b] = value[b];
        end
      end
      return data;
    endfunction

    function void unpack(int unsigned w, logic [SLOT_DATA_W-1:0] data);
      word[w] = '0;
      for (int unsigned b = 0; b < width(w); b++) begin
        word[w][b] = data[slot_word_lsb(SLOT_MEM_ECMP, w)+b];
      end
    endfunction
  endclass

  class kl_writer_env;
    virtual kl_result_writer_if vif;
    longint unsigned edge_number;

    // memory behind the slot port, and the values the specification expects in it
    kl_line ecmp[int unsigned];
    kl_line ecmp_expected[int unsigned];
    logic [1:0] hop[int unsigned];
    bit hop_error[int unsigned];
    logic [1:0] hop_expected[int unsigned];
    logic [7:0] staging[63];

    // slot port model
    slot_request_t queue[$];
    longint unsigned queue_due[$];
    slot_response_t responses[$];
    longint unsigned response_due[$];
    int unsigned ready_percent;
    int unsigned writes;
    int unsigned ecmp_full_writes;
    longint unsigned last_write_edge;

    // command in flight
    bit presenting;
    result_command_t command;
    bit done_seen;
    status_e done_status;
    int unsigned passed;
    int unsigned failed;

    function new(virtual kl_result_writer_if vif_handle);
      vif = vif_handle;
      edge_number = 0;
      ready_percent = 60;
      passed = 0;
      failed = 0;
      foreach (staging[i]) staging[i] = 0;
      for (int unsigned g = 0; g < GROUPS_USED; g++) begin
        ecmp[g] = new();
        ecmp_expected[g] = new();
      end
      for (int unsigned h = 0; h < HOPS_USED; h++) begin
        hop[h] = 2'd1;
        hop_error[h] = 0;
        hop_expected[h] = 2'd1;
      end
      vif.result_valid = 0;
      vif.result = '0;
      vif.slot_ready = 0;
      vif.slot_rsp_valid = 0;
      vif.slot_rsp = '0;
    endfunction

    function bit chance(int unsigned percent);
      return $urandom_range(99) < percent;
    endfunction

    // the scheduler's queue for one memory, first in first out, and its read returns
    function void perform(slot_request_t request);
      slot_response_t response;
      int unsigned address;
      address = 32'(request.addr);
      if (request.memory == SLOT_MEM_NEXT_HOP) begin
        if (request.write) begin
          kl_tally::check(request.wmask[0], "next-hop write enables its word");
          hop[address] = request.wdata[1:0];
          hop_error[address] = request.poison[0];
          kl_tally::check(request.wdata[3:2] == 0, "next-hop reserved bits written as zero");
          writes++;
          last_write_edge = edge_number;
        end else begin
          response = '0;
          response.tag = request.tag;
          response.rdata = SLOT_DATA_W'(hop[address]);
          response.rerror = SLOT_WORDS'(hop_error[address]);
          responses.push_back(response);
          response_due.push_back(edge_number + READ_DELAY);
        end
      end else begin
        kl_tally::check(request.memory == SLOT_MEM_ECMP, "writer uses only its two memories");
        if (request.write) begin
          kl_tally::check(request.wmask == '1, "an ecmp write rewrites the whole line");
          if (request.wmask == '1) ecmp_full_writes++;
          for (int unsigned w = 0; w < SLOT_WORDS; w++) begin
            if (request.wmask[w]) begin
              ecmp[address].unpack(w, request.wdata);
              ecmp[address].error[w] = request.poison[w];
            end
          end
          writes++;
          last_write_edge = edge_number;
        end else begin
          response = '0;
          response.tag = request.tag;
          response.rdata = ecmp[address].pack(1);
          for (int unsigned w = 0; w < SLOT_WORDS; w++) response.rerror[w] = ecmp[address].error[w];
          responses.push_back(response);
          response_due.push_back(edge_number + READ_DELAY);
        end
      end
    endfunction

    task cycle();
      @(negedge vif.clk);
      edge_number++;
      vif.slot_ready = chance(ready_percent);
      vif.slot_rsp_valid = (response_due.size() != 0) && (response_due[0] == edge_number);
      vif.slot_rsp = vif.slot_rsp_valid ? responses[0] : slot_response_t'('0);
      vif.result_valid = presenting;
      vif.result = command;
      #1;
      if (!vif.rst_n) begin
        kl_tally::check(!vif.result_ready && !vif.slot_valid && !vif.result_done,
                        "no transfer while in reset");
        return;
      end
      if (vif.slot_rsp_valid) begin
        void'(responses.pop_front());
        void'(response_due.pop_front());
      end
      if (vif.result_valid && vif.result_ready) presenting = 0;
      if (vif.slot_valid && vif.slot_ready) begin
        kl_tally::check(!done_seen, "slot request after done");
        queue.push_back(vif.slot_req);
        queue_due.push_back(edge_number + ISSUE_DELAY + 16 * $urandom_range(1));
      end
      if ((queue.size() != 0) && (queue_due[0] <= edge_number)) begin
        perform(queue.pop_front());
        void'(queue_due.pop_front());
      end
      if (vif.result_done) begin
        kl_tally::check(!done_seen, "one done per command");
        done_seen   = 1;
        done_status = vif.result_status;
      end
    endtask

    // one command, as the dispatcher sends it, checked against the expected memory
    task execute(result_command_t c, status_e expected_status, int unsigned expected_writes);
      int unsigned waited;
      int unsigned writes_before;
      writes_before = writes;
      command = c;
      presenting = 1;
      done_seen = 0;
      waited = 0;
      while (!done_seen && (waited < DONE_LIMIT)) begin
        cycle();
        waited++;
      end
      kl_tally::check(done_seen, $sformatf("command opcode %0h never done", c.opcode));
      kl_tally::check(done_status == expected_status, $sformatf(
                      "opcode %0h status %0h, expected %0h", c.opcode, done_status, expected_status
                      ));
      kl_tally::check(writes - writes_before == expected_writes, $sformatf(
                      "opcode %0h made %0d writes, expected %0d",
                      c.opcode,
                      writes - writes_before,
                      expected_writes
                      ));
      if (expected_writes != 0) begin
        kl_tally::check(last_write_edge < edge_number, "write performed before done");
      end
      kl_tally::check(queue.size() == 0, "nothing queued after done");
      compare();
      repeat ($urandom_range(3)) cycle();
    endtask

    function void compare();
      foreach (hop[h]) begin
        kl_tally::check(!hop_error[h], $sformatf("next hop %0d poisoned", h));
        kl_tally::check(hop[h] == hop_expected[h], $sformatf(
                        "next hop %0d action %0d, expected %0d", h, hop[h], hop_expected[h]));
      end
      foreach (ecmp[g]) begin
        for (int unsigned w = 0; w < SLOT_WORDS; w++) begin
          kl_tally::check(ecmp[g].error[w] == ecmp_expected[g].error[w], $sformatf(
                          "group %0d word %0d uncorrectable %0b, expected %0b",
                          g,
                          w,
                          ecmp[g].error[w],
                          ecmp_expected[g].error[w]
                          ));
          if (!ecmp_expected[g].error[w]) begin
            kl_tally::check(ecmp[g].word[w] == ecmp_expected[g].word[w], $sformatf(
                            "group %0d word %0d is %0h, expected %0h",
                            g,
                            w,
                            ecmp[g].word[w],
                            ecmp_expected[g].word[w]
                            ));
          end
        end
      end
    endfunction

    // double-bit errors in the ram, seen by both copies
    function void inject(int unsigned group);
      int unsigned w;
      repeat ($urandom_range(
          3
      )) begin
        w = $urandom_range(SLOT_WORDS - 1);
        ecmp[group].error[w] = 1;
        ecmp_expected[group].error[w] = 1;
      end
    endfunction

    task next_hop_write();
      result_command_t c;
      int unsigned index;
      logic [1:0] action;
      index = $urandom_range(HOPS_USED - 1);
      action = 2'($urandom_range(2));
      c = '0;
      c.opcode = OP_NEXT_HOP_WRITE;
      c.operand_lo = {14'h0, action, 16'(index)};
      c.operand_hi = $urandom();
      hop_expected[index] = action;
      execute(c, STATUS_OK, 1);
    endtask

    task member_replace();
      result_command_t c;
      int unsigned group;
      int unsigned member;
      logic [15:0] next_hop;
      group = $urandom_range(GROUPS_USED - 1);
      member = $urandom_range(ECMP_MEMBERS - 1);
      next_hop = 16'($urandom());
      if (chance(30)) inject(group);
      c = '0;
      c.opcode = OP_ECMP_MEMBER_REPLACE;
      c.operand_lo = {14'h0, 6'(member), 12'(group)};
      c.operand_hi = {16'h0, next_hop};
      c.address = {$urandom(), $urandom(), $urandom(), $urandom()};
      ecmp_expected[group].set_member(member, next_hop);
      ecmp_expected[group].error[member] = 0;
      execute(c, STATUS_OK, 1);
    endtask

    // one chunk, sorted or not, applied or not
    task weight_write(bit apply, bit sorted);
      result_command_t c;
      int unsigned group;
      int unsigned chunk;
      int unsigned last_member;
      logic [7:0] value;
      bit ordered;
      group = $urandom_range(GROUPS_USED - 1);
      chunk = $urandom_range(3);
      last_member = $urandom_range(ECMP_MEMBERS - 1);
      c = '0;
      c.opcode = OP_ECMP_WEIGHT_WRITE;
      c.operand_lo = {11'h0, apply, 2'(chunk), 6'(last_member), 12'(group)};
      value = sorted ? 8'(16 * chunk * 3) : 8'($urandom());
      for (int unsigned i = 0; i < 16; i++) begin
        c.address[8*i+:8] = value;
        if (16 * chunk + i < 63) staging[16*chunk+i] = value;
        value = sorted ? value + 8'($urandom_range(2)) : 8'($urandom());
      end
      if (!apply) begin
        execute(c, STATUS_OK, 0);
        return;
      end
      if (chance(30)) inject(group);
      ordered = 1;
      for (int unsigned i = 1; i < last_member; i++) begin
        if (staging[i] < staging[i-1]) ordered = 0;
      end
      if (ordered) begin
        ecmp_expected[group].set_weights(staging, 6'(last_member));
        for (int unsigned w = ECMP_MEMBERS; w < SLOT_WORDS; w++) begin
          ecmp_expected[group].error[w] = 0;
        end
        execute(c, STATUS_OK, 1);
      end else begin
        execute(c, STATUS_BAD_COMMAND, 0);
      end
    endtask

    // four sorted chunks, then the apply
    task sorted_weights();
      logic [7:0] value;
      int unsigned group;
      result_command_t c;
      group = $urandom_range(GROUPS_USED - 1);
      value = 0;
      for (int unsigned k = 0; k < 4; k++) begin
        c = '0;
        c.opcode = OP_ECMP_WEIGHT_WRITE;
        c.operand_lo = {11'h0, 1'b0, 2'(k), 6'd0, 12'(group)};
        for (int unsigned i = 0; i < 16; i++) begin
          c.address[8*i+:8] = value;
          if (16 * k + i < 63) staging[16*k+i] = value;
          if (value < 8'd252) value = value + 8'($urandom_range(4));
        end
        execute(c, STATUS_OK, 0);
      end
      weight_write(1, 1);
    endtask

    task reset(int unsigned cycles);
      vif.rst_n  = 0;
      presenting = 0;
      repeat (cycles) cycle();
      queue.delete();
      queue_due.delete();
      responses.delete();
      response_due.delete();
      foreach (staging[i]) staging[i] = 0;
      foreach (ecmp[g]) ecmp_expected[g] = ecmp[g].copy();
      foreach (hop[h]) hop_expected[h] = hop[h];
      @(negedge vif.clk);
      vif.slot_rsp_valid = 0;
      vif.result_valid = 0;
      vif.rst_n = 1;
    endtask

    task run_test(string name);
      int unsigned errors_before;
      errors_before = kl_tally::errors;
      case (name)
        "directed": begin
          next_hop_write();
          member_replace();
          sorted_weights();
          weight_write(1, 0);
        end
        "random": begin
          repeat (600) begin
            case ($urandom_range(
                5
            ))
              0: next_hop_write();
              1, 2: member_replace();
              3: weight_write(0, chance(50));
              4: weight_write(1, chance(70));
              default: sorted_weights();
            endcase
          end
        end
        "reset_mid_command": begin
          repeat (20) begin
            command = '0;
            command.opcode = OP_ECMP_MEMBER_REPLACE;
            command.operand_lo = 32'($urandom_range(GROUPS_USED - 1));
            command.operand_hi = 32'($urandom_range(65535));
            presenting = 1;
            done_seen = 0;
            repeat ($urandom_range(40, 1)) cycle();
            reset($urandom_range(3, 1));
            member_replace();
            weight_write(1, 1);
          end
        end
        default: kl_tally::check(0, {"unknown test ", name});
      endcase
      if (kl_tally::errors == errors_before) begin
        passed++;
        $display("PASS %s", name);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors)", name, kl_tally::errors - errors_before);
      end
    endtask

    task run_all();
      @(posedge vif.clk);
      reset(4);
      run_test("directed");
      run_test("random");
      run_test("reset_mid_command");
      $display("%0d writes, %0d whole-line ecmp writes", writes, ecmp_full_writes);
      $display("%0d checks, %0d failed checks", kl_tally::checks, kl_tally::errors);
      $display("%0d passed, %0d failed", passed, failed);
    endtask
  endclass

endpackage
