package kl_record_agent_tb_pkg;
  import kl_record_pkg::*;

  // figures from the interface specification, kept apart from the design's own package
  localparam int unsigned SPEC_SLOTS = 32;
  localparam int unsigned SPEC_BEATS = 256;
  localparam int unsigned SPEC_BURST = 16;
  localparam int unsigned SPEC_TOP_RECORDS = 2048;
  localparam int unsigned SPEC_READS = 8;
  localparam int unsigned SPEC_ATTEMPTS = 8;
  localparam logic [2:0] SPEC_SIZE = 3'd4;
  localparam logic [1:0] SPEC_INCR = 2'b01;
  localparam logic [3:0] SPEC_CACHE = 4'b0011;
  localparam logic [2:0] SPEC_PROT = 3'b000;
  localparam logic [3:0] SPEC_QOS = 4'b0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  localparam int unsigned CLIENTS = 9;
  localparam int unsigned TB_RECORD_W = 20;
  localparam logic [HOST_ADDR_W-1:0] RECORD_BASE = 64'h0000_0040_0000_0000;
  localparam int unsigned MAX_HOLDS = 3;
  localparam int unsigned PRIVATE_BASE = 4096;
  localparam int unsigned PRIVATE_POOL = 14;
  localparam int unsigned SHARED_TOPS = 6;
  localparam int unsigned SHARED_TOP[SHARED_TOPS] = '{0, 1, 2, 3, 1000, 2047};
  localparam int unsigned WRITE_FAILURE_CAP = 3;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef bit [BEAT_DATA_W-1:0] beat_t;
  typedef virtual kl_record_agent_if #(
      .CLIENTS (CLIENTS),
      .RECORD_W(TB_RECORD_W)
  ) agent_vif_t;

  function automatic longint unsigned beat_key(input int unsigned record, input int unsigned beat);
    return (64'(record) << BEAT_W) | 64'(beat);
  endfunction

  function automatic beat_t random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic beat_t strobe_mask(input bit [BEAT_WORDS-1:0] strobe);
    beat_t mask;
    for (int unsigned w = 0; w < BEAT_WORDS; w++) begin
      mask[w*BEAT_WORD_W+:BEAT_WORD_W] = {BEAT_WORD_W{strobe[w]}};
    end
    return mask;
  endfunction

  function automatic beat_t byte_mask(input bit [BEAT_STROBE_W-1:0] strobe);
    beat_t mask;
    for (int unsigned b = 0; b < BEAT_STROBE_W; b++) begin
      mask[b*8+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  // pass and fail tally
  class kl_check;
    static int unsigned passed = 0;
    static int unsigned failed = 0;

    static function void check(input bit condition, input string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 50) $display("FAIL %0t: %s", $time, what);
      end
    endfunction
  endclass

  // reference model of record contents: the client-visible value of every beat, and which
  // beats hold data that host memory has not yet confirmed
  class kl_scoreboard;
    beat_t content[longint unsigned];
    bit dirty[longint unsigned];
    bit maybe_dirty[longint unsigned];
    longint unsigned modified[longint unsigned];
    longint unsigned cycle;
    bit created[int unsigned];
    int unsigned holds[int unsigned];
    int unsigned slot_of[int unsigned];
    int unsigned record_in_slot[int unsigned];
    longint unsigned error_cycle[$];
    int unsigned error_record[$];
    int unsigned error_beat[$];

    function void reset();
      content.delete();
      dirty.delete();
      maybe_dirty.delete();
      modified.delete();
      created.delete();
      holds.delete();
      slot_of.delete();
      record_in_slot.delete();
      error_cycle.delete();
      error_record.delete();
      error_beat.delete();
    endfunction

    function beat_t value(input int unsigned record, input int unsigned beat);
      longint unsigned key;
      key = beat_key(record, beat);
      return content.exists(key) ? content[key] : '0;
    endfunction

    function bit may_write_back(input int unsigned record, input int unsigned beat);
      return dirty.exists(beat_key(record, beat)) || maybe_dirty.exists(beat_key(record, beat));
    endfunction

    function void create(input int unsigned record);
      for (int unsigned b = 0; b < SPEC_BEATS; b++) begin
        content.delete(beat_key(record, b));
        dirty[beat_key(record, b)] = 1'b1;
        modified[beat_key(record, b)] = cycle;
      end
      created[record] = 1'b1;
    endfunction

    function void opened(input int unsigned record, input int unsigned slot, input bit create_flag);
      if (holds.exists(record) && (holds[record] != 0)) begin
        kl_check::check(
            slot_of[record] == slot, $sformatf(
            "record %0d opened in slot %0d while held in slot %0d", record, slot, slot_of[record]));
      end else begin
        holds[record] = 0;
      end
      if (record_in_slot.exists(slot)) begin
        kl_check::check(record_in_slot[slot] == record, $sformatf(
                        "slot %0d given to record %0d while record %0d holds it",
                        slot,
                        record,
                        record_in_slot[slot]
                        ));
      end
      holds[record]++;
      slot_of[record] = slot;
      record_in_slot[slot] = record;
      if (create_flag || ((record < SPEC_TOP_RECORDS) && !created.exists(record))) begin
        create(record);
      end else begin
        kl_check::check(created.exists(record), $sformatf(
                        "record %0d opened as existing before it was created", record));
      end
    endfunction

    function void closed(input int unsigned record);
      kl_check::check(holds.exists(record) && (holds[record] != 0), $sformatf(
                      "close of record %0d that is not held", record));
      if (holds.exists(record) && (holds[record] != 0)) begin
        holds[record]--;
        if (holds[record] == 0) begin
          record_in_slot.delete(slot_of[record]);
          slot_of.delete(record);
        end
      end
    endfunction

    function void write(input int unsigned record, input int unsigned beat, input beat_t data,
                        input bit [BEAT_WORDS-1:0] strobe);
      beat_t mask;
      mask = strobe_mask(strobe);
      content[beat_key(record, beat)] = (value(record, beat) & ~mask) | (data & mask);
      dirty[beat_key(record, beat)] = 1'b1;
      modified[beat_key(record, beat)] = cycle;
    endfunction

    // A beat stays dirty until host memory holds its current value. The agent reads a beat for
    // its write-back at some point after the write address is first offered, so a change made
    // after that point, which leaves the same value, may or may not be written again.
    function void written_back(input int unsigned record, input int unsigned beat,
                               input beat_t data, input longint unsigned offered);
      longint unsigned key;
      key = beat_key(record, beat);
      maybe_dirty.delete(key);
      if (value(record, beat) == data) begin
        dirty.delete(key);
        if (modified.exists(key) && (modified[key] >= offered)) maybe_dirty[key] = 1'b1;
      end
    endfunction

    function void log_error(input longint unsigned when, input int unsigned record,
                            input int unsigned beat);
      error_cycle.push_back(when);
      error_record.push_back(record);
      error_beat.push_back(beat);
    endfunction

    // a failed read must follow an error on one of its own beats
    function bit error_justified(input int unsigned record, input int unsigned first,
                                 input int unsigned last, input longint unsigned since);
      for (int i = 0; i < error_cycle.size(); i++) begin
        if ((error_record[i] == record) && (error_beat[i] >= first) && (error_beat[i] <= last)
            && (error_cycle[i] + 8 >= since)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

  class kl_read_burst;
    bit [HOST_ID_W-1:0] id;
    int unsigned record;
    int unsigned first;
    int unsigned beats;
    int unsigned sent;
    longint unsigned ready_cycle;
    beat_t data[$];
    bit [1:0] resp[$];
  endclass

  class kl_write_burst;
    bit [HOST_ID_W-1:0] id;
    bit have_address;
    bit complete;
    bit scheduled;
    int unsigned record;
    int unsigned first;
    int unsigned beats;
    beat_t data[$];
    bit [BEAT_STROBE_W-1:0] strobe[$];
    longint unsigned ready_cycle;
    bit [1:0] resp;
    longint unsigned offered;
    bit repeated;
  endclass

  // host memory: an axi4 slave over a sparse beat store
  class kl_host_memory;
    agent_vif_t vif;
    kl_scoreboard board;

    beat_t memory[longint unsigned];
    bit written[longint unsigned];
    kl_read_burst reads[$];
    kl_read_burst current_read;
    bit r_presenting;
    kl_write_burst writes[$];
    kl_write_burst current_b;
    bit b_presenting;
    bit aw_offered;
    longint unsigned aw_offered_cycle;
    longint unsigned cycle;

    // knobs
    int unsigned min_latency;
    int unsigned max_latency;
    int unsigned ready_percent;
    int unsigned valid_percent;
    int unsigned read_error_percent;
    int unsigned write_error_percent;
    int fail_read_record;
    int fail_next_read_record;
    int fail_write_record;
    bit partial_strobe_allowed;

    // statistics
    int unsigned outstanding_reads;
    int unsigned max_outstanding_reads;
    int unsigned host_errors;
    int unsigned read_count[int unsigned];
    int unsigned total_reads;
    int unsigned total_writes;
    int unsigned write_attempts[longint unsigned];
    int unsigned consecutive_failures[longint unsigned];

    // write bursts in the order their data completed: record, first beat, length, beats with
    // strobes
    int unsigned burst_record[$];
    int unsigned burst_first[$];
    int unsigned burst_beats[$];
    int unsigned burst_strobed[$];

    function new(input agent_vif_t bus, input kl_scoreboard model);
      vif = bus;
      board = model;
      min_latency = 50;
      max_latency = 400;
      ready_percent = 70;
      valid_percent = 85;
      read_error_percent = 0;
      write_error_percent = 0;
      fail_read_record = -1;
      fail_next_read_record = -1;
      fail_write_record = -1;
      partial_strobe_allowed = 1'b0;
      cycle = 0;
      reset();
    endfunction

    // host memory keeps its contents over a reset of the block, but no transaction survives
    function void reset();
      reads.delete();
      writes.delete();
      current_read = null;
      current_b = null;
      r_presenting = 1'b0;
      b_presenting = 1'b0;
      aw_offered = 1'b0;
      outstanding_reads = 0;
      written.delete();
      write_attempts.delete();
      consecutive_failures.delete();
      burst_record.delete();
      burst_first.delete();
      burst_beats.delete();
      burst_strobed.delete();
      vif.arready = 1'b0;
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.rvalid = 1'b0;
      vif.bvalid = 1'b0;
      vif.rid = '0;
      vif.rdata = '0;
      vif.rresp = '0;
      vif.rlast = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
    endfunction

    function bit idle();
      return (reads.size() == 0) && (writes.size() == 0) && !vif.arvalid && !vif.awvalid
          && !vif.wvalid;
    endfunction

    function int unsigned latency();
      return $urandom_range(max_latency, min_latency);
    endfunction

    function bit chance(input int unsigned percent);
      return $urandom_range(99, 0) < percent;
    endfunction

    function void decode(input logic [HOST_ADDR_W-1:0] address, output int unsigned record,
                         output int unsigned beat);
      logic [HOST_ADDR_W-1:0] offset;
      offset = address - RECORD_BASE;
      kl_check::check((address >= RECORD_BASE) && (offset[HOST_ADDR_W-1:32] == '0), $sformatf(
                      "address %h outside the record area", address));
      kl_check::check(offset[BEAT_OFFSET_W-1:0] == '0, $sformatf(
                      "address %h not aligned to a beat", address));
      record = 32'(offset[31:RECORD_OFFSET_W]);
      beat   = 32'(offset[RECORD_OFFSET_W-1:BEAT_OFFSET_W]);
    endfunction

    function int unsigned record_of(input logic [HOST_ADDR_W-1:0] address);
      logic [HOST_ADDR_W-1:0] offset;
      offset = address - RECORD_BASE;
      return 32'(offset >> RECORD_OFFSET_W);
    endfunction

    // writes from the address handshake, or from the address being offered, to the response
    function int unsigned writes_in_flight(input int unsigned record);
      int unsigned count;
      count = 0;
      foreach (writes[i]) begin
        if (writes[i].have_address && (writes[i].record == record)) count++;
      end
      if (vif.awvalid && (record_of(vif.awaddr) == record)) count++;
      return count;
    endfunction

    function void take_read_address();
      kl_read_burst burst;
      int unsigned record;
      int unsigned beat;
      bit error_all;
      int unsigned error_index;
      bit inject;
      burst = new();
      decode(vif.araddr, record, beat);
      kl_check::check(
          (vif.arsize == SPEC_SIZE) && (vif.arburst == SPEC_INCR)
                      && (vif.arcache == SPEC_CACHE) && (vif.arprot == SPEC_PROT)
                      && (vif.arqos == SPEC_QOS) && !vif.arlock,
          "read address constants");
      kl_check::check(beat + 32'(vif.arlen) + 1 <= SPEC_BEATS, "read burst crosses 4 KB");
      foreach (reads[i]) begin
        kl_check::check(reads[i].id != vif.arid, $sformatf("read id %0d reused", vif.arid));
      end
      kl_check::check(writes_in_flight(record) == 0, $sformatf(
                      "read of record %0d while its write-back is in flight", record));
      burst.id = vif.arid;
      burst.record = record;
      burst.first = beat;
      burst.beats = 32'(vif.arlen) + 1;
      burst.sent = 0;
      burst.ready_cycle = cycle + 64'(latency());
      inject = chance(read_error_percent) || (int'(record) == fail_read_record);
      error_all = chance(50) || (int'(record) == fail_read_record);
      error_index = $urandom_range(burst.beats - 1, 0);
      if (int'(record) == fail_next_read_record) begin
        inject = 1'b1;
        error_all = 1'b0;
        error_index = 0;
        fail_next_read_record = -1;
      end
      for (int unsigned b = 0; b < burst.beats; b++) begin
        longint unsigned key;
        key = beat_key(record, beat + b);
        kl_check::check(written.exists(key), $sformatf(
                        "read of record %0d beat %0d, not written since reset", record, beat + b));
        burst.data.push_back(memory.exists(key) ? memory[key] : random_beat());
        if (inject && (error_all || (b == error_index))) begin
          burst.resp.push_back(error_all ? RESP_DECERR : RESP_SLVERR);
        end else begin
          burst.resp.push_back(RESP_OKAY);
        end
      end
      reads.push_back(burst);
      outstanding_reads++;
      total_reads++;
      if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
      kl_check::check(outstanding_reads <= SPEC_READS, "more than eight reads outstanding");
      if (!read_count.exists(record)) read_count[record] = 0;
      read_count[record]++;
    endfunction

    function kl_write_burst open_burst(input bit by_address);
      kl_write_burst burst;
      foreach (writes[i]) begin
        if (by_address ? !writes[i].have_address : !writes[i].complete) return writes[i];
      end
      burst = new();
      writes.push_back(burst);
      return burst;
    endfunction

    function void take_write_address();
      kl_write_burst burst;
      int unsigned record;
      int unsigned beat;
      longint unsigned key;
      burst = open_burst(1'b1);
      decode(vif.awaddr, record, beat);
      kl_check::check(
          (vif.awsize == SPEC_SIZE) && (vif.awburst == SPEC_INCR)
                      && (vif.awcache == SPEC_CACHE) && (vif.awprot == SPEC_PROT)
                      && (vif.awqos == SPEC_QOS) && !vif.awlock,
          "write address constants");
      kl_check::check(beat + 32'(vif.awlen) + 1 <= SPEC_BEATS, "write burst crosses 4 KB");
      kl_check::check(
          (beat % SPEC_BURST == 0) && ((32'(vif.awlen) + 1) % SPEC_BURST == 0), $sformatf(
          "write burst of beats %0d to %0d not whole groups", beat, beat + 32'(vif.awlen)));
      foreach (writes[i]) begin
        if (writes[i].have_address) begin
          kl_check::check(writes[i].id != vif.awid, $sformatf("write id %0d reused", vif.awid));
          kl_check::check(
              !((writes[i].record == record)
                            && (writes[i].first < beat + 32'(vif.awlen) + 1)
                            && (beat < writes[i].first + writes[i].beats)),
              $sformatf("two writes in flight to record %0d beat %0d", record, beat));
        end
      end
      burst.have_address = 1'b1;
      burst.offered = aw_offered_cycle;
      burst.id = vif.awid;
      burst.record = record;
      burst.first = beat;
      burst.beats = 32'(vif.awlen) + 1;
      key = beat_key(record, beat);
      if (!write_attempts.exists(key)) write_attempts[key] = 0;
      if (!consecutive_failures.exists(key)) consecutive_failures[key] = 0;
      burst.repeated = consecutive_failures[key] != 0;
      write_attempts[key]++;
      total_writes++;
      if ((int'(record) == fail_write_record) || (chance(
              write_error_percent
          ) && (consecutive_failures[key] < WRITE_FAILURE_CAP))) begin
        burst.resp = RESP_SLVERR;
        consecutive_failures[key]++;
      end else begin
        burst.resp = RESP_OKAY;
        consecutive_failures[key] = 0;
      end
      check_burst(burst);
    endfunction

    function void take_write_data();
      kl_write_burst burst;
      burst = open_burst(1'b0);
      burst.data.push_back(vif.wdata);
      burst.strobe.push_back(vif.wstrb);
      if (vif.wlast) burst.complete = 1'b1;
      check_burst(burst);
    endfunction

    // Once both halves of a write are in, check it and start its response latency. The first
    // attempt of a burst writes only dirty beats, and a repeated one every cached beat, whose
    // value host memory either holds already or is still to get.
    function void check_burst(input kl_write_burst burst);
      int unsigned strobed;
      if (!burst.have_address || !burst.complete || burst.scheduled) return;
      burst.scheduled = 1'b1;
      burst.ready_cycle = cycle + 64'(latency());
      strobed = 0;
      kl_check::check(burst.data.size() == int'(burst.beats), $sformatf(
                      "write burst of %0d beats carried %0d", burst.beats, burst.data.size()));
      for (int unsigned b = 0; (b < burst.beats) && (b < unsigned'(burst.data.size())); b++) begin
        if (burst.strobe[b] == '0) continue;
        strobed++;
        kl_check::check(
            burst.repeated || board.may_write_back(burst.record, burst.first + b), $sformatf(
            "write-back of clean beat %0d of record %0d", burst.first + b, burst.record));
        kl_check::check(partial_strobe_allowed || (burst.strobe[b] == '1), $sformatf(
                        "write strobe %h", burst.strobe[b]));
      end
      burst_record.push_back(burst.record);
      burst_first.push_back(burst.first);
      burst_beats.push_back(burst.beats);
      burst_strobed.push_back(strobed);
    endfunction

    function void finish_write(input kl_write_burst burst);
      if (burst.resp != RESP_OKAY) begin
        host_errors++;
        return;
      end
      for (int unsigned b = 0; b < burst.beats; b++) begin
        longint unsigned key;
        beat_t mask;
        beat_t old;
        if (burst.strobe[b] == '0) continue;
        key = beat_key(burst.record, burst.first + b);
        mask = byte_mask(burst.strobe[b]);
        old = memory.exists(key) ? memory[key] : '0;
        memory[key] = (old & ~mask) | (burst.data[b] & mask);
        written[key] = 1'b1;
        board.written_back(burst.record, burst.first + b, memory[key], burst.offered);
      end
    endfunction

    function void step(input longint unsigned now);
      cycle = now;

      // address and write data channels
      vif.arready = chance(ready_percent);
      if (vif.arvalid && vif.arready) take_read_address();
      if (vif.awvalid && !aw_offered) aw_offered_cycle = cycle;
      aw_offered  = vif.awvalid;
      vif.awready = chance(ready_percent);
      if (vif.awvalid && vif.awready) begin
        take_write_address();
        aw_offered = 1'b0;
      end
      vif.wready = chance(ready_percent);
      if (vif.wvalid && vif.wready) take_write_data();

      // read data, one burst at a time
      if (!r_presenting) begin
        if (current_read == null) begin
          foreach (reads[i]) begin
            if ((reads[i].ready_cycle <= cycle) && (current_read == null)) current_read = reads[i];
          end
        end
        if ((current_read != null) && chance(valid_percent)) r_presenting = 1'b1;
      end
      vif.rvalid = r_presenting;
      if (r_presenting) begin
        vif.rid   = current_read.id;
        vif.rdata = current_read.data[current_read.sent];
        vif.rresp = current_read.resp[current_read.sent];
        vif.rlast = current_read.sent + 1 == current_read.beats;
      end else begin
        vif.rid   = HOST_ID_W'($urandom);
        vif.rdata = random_beat();
        vif.rresp = 2'($urandom);
        vif.rlast = 1'($urandom);
      end
      if (r_presenting && vif.rready) begin
        if (current_read.resp[current_read.sent] != RESP_OKAY) begin
          host_errors++;
          board.log_error(cycle, current_read.record, current_read.first + current_read.sent);
        end
        current_read.sent++;
        r_presenting = 1'b0;
        if (current_read.sent == current_read.beats) begin
          foreach (reads[i]) begin
            if (reads[i] == current_read) begin
              reads.delete(i);
              break;
            end
          end
          current_read = null;
          outstanding_reads--;
        end
      end

      // write responses in any order
      if (!b_presenting) begin
        kl_write_burst ready_bursts[$];
        foreach (writes[i]) begin
          if (writes[i].scheduled && (writes[i].ready_cycle <= cycle)) begin
            ready_bursts.push_back(writes[i]);
          end
        end
        if ((ready_bursts.size() != 0) && chance(valid_percent)) begin
          current_b = ready_bursts[$urandom_range(unsigned'(ready_bursts.size()-1), 0)];
          b_presenting = 1'b1;
        end
      end
      vif.bvalid = b_presenting;
      vif.bid = b_presenting ? current_b.id : HOST_ID_W'($urandom);
      vif.bresp = b_presenting ? current_b.resp : 2'($urandom);
      if (b_presenting && vif.bready) begin
        finish_write(current_b);
        foreach (writes[i]) begin
          if (writes[i] == current_b) begin
            writes.delete(i);
            break;
          end
        end
        current_b = null;
        b_presenting = 1'b0;
      end
    endfunction
  endclass

  class kl_op;
    record_op_e op;
    int unsigned record;
    bit create;
    int unsigned first;
    int unsigned last;
    beat_t data;
    bit [BEAT_WORDS-1:0] strobe;

    function new(input record_op_e kind, input int unsigned number, input int unsigned beat = 0,
                 input int unsigned final_beat = 0);
      op = kind;
      record = number;
      create = 1'b0;
      first = beat;
      last = (kind == RECORD_READ) ? final_beat : beat;
      data = random_beat();
      strobe = '1;
    endfunction
  endclass

  function automatic kl_op make_op(input record_op_e kind, input int unsigned record,
                                   input int unsigned first = 0, input int unsigned last = 0);
    kl_op op;
    op = new(kind, record, first, last);
    return op;
  endfunction

  // one client: random or scripted requests, one at a time, checked against the model
  class kl_client;
    int unsigned index;
    agent_vif_t vif;
    kl_scoreboard board;

    bit random_mode;
    bit stopping;
    bit ecc_allowed;
    kl_op script[$];
    int unsigned held_record[$];
    int unsigned held_slot[$];

    bit presenting;
    bit busy;
    kl_op current;
    logic [RECORD_SLOT_W-1:0] current_slot;
    int unsigned next_beat;
    longint unsigned accept_cycle;
    longint unsigned finish_cycle;
    int unsigned delay;

    record_status_e last_status;
    beat_t read_data[$];
    int unsigned completed;
    int unsigned host_failures;
    int unsigned stopped_misses;

    function new(input int unsigned number, input agent_vif_t bus, input kl_scoreboard model);
      index = number;
      vif   = bus;
      board = model;
      reset();
    endfunction

    function void reset();
      random_mode = 1'b0;
      stopping = 1'b0;
      script.delete();
      held_record.delete();
      held_slot.delete();
      presenting = 1'b0;
      busy = 1'b0;
      delay = 0;
      read_data.delete();
      vif.request_valid[index] = 1'b0;
    endfunction

    function bit stopped();
      return vif.fatal_host_memory || vif.fatal_record;
    endfunction

    function bit idle();
      return !presenting && !busy && (script.size() == 0)
          && !(stopping && (held_record.size() != 0));
    endfunction

    function bit holds(input int unsigned record);
      foreach (held_record[i]) begin
        if (held_record[i] == record) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int unsigned slot_for(input int unsigned record);
      foreach (held_record[i]) begin
        if (held_record[i] == record) return held_slot[i];
      end
      kl_check::check(1'b0, $sformatf("client %0d uses record %0d it does not hold", index, record
                      ));
      return 0;
    endfunction

    function int unsigned hot_beat();
      return (chance_of(50)) ? $urandom_range(15, 0) : $urandom_range(SPEC_BEATS - 1, 0);
    endfunction

    function bit chance_of(input int unsigned percent);
      return $urandom_range(99, 0) < percent;
    endfunction

    function kl_op random_open();
      kl_op op;
      int unsigned record;
      for (int attempt = 0; attempt < 4; attempt++) begin
        if (chance_of(30)) begin
          record = SHARED_TOP[$urandom_range(SHARED_TOPS-1, 0)];
        end else begin
          record = PRIVATE_BASE + index * PRIVATE_POOL + $urandom_range(PRIVATE_POOL - 1, 0);
        end
        if (!holds(record)) begin
          op = new(RECORD_OPEN, record);
          op.create = (record >= SPEC_TOP_RECORDS) &&
              (!board.created.exists(record) || chance_of(3));
          return op;
        end
      end
      return null;
    endfunction

    function kl_op random_op();
      kl_op op;
      int unsigned pick;
      int unsigned record;
      int unsigned first;
      int unsigned last;
      pick = $urandom_range(99, 0);
      if ((held_record.size() == 0)
          || ((pick < 15) && (held_record.size() < int'(MAX_HOLDS)))) begin
        op = random_open();
        if (op != null) return op;
      end
      if (held_record.size() == 0) return null;
      record = held_record[$urandom_range(unsigned'(held_record.size()-1), 0)];
      if (pick < 30) return make_op(RECORD_CLOSE, record);
      if (pick < 65) begin
        pick = $urandom_range(99, 0);
        if (pick < 50) begin
          first = hot_beat();
          return make_op(RECORD_READ, record, first, first);
        end
        if (pick < 85) begin
          first = $urandom_range(SPEC_BEATS - 1, 0);
          last  = first + $urandom_range(39, 0);
          return make_op(RECORD_READ, record, first, (last < SPEC_BEATS) ? last : SPEC_BEATS - 1);
        end
        return make_op(RECORD_READ, record, 0, SPEC_BEATS - 1);
      end
      op = new(RECORD_WRITE, record, hot_beat());
      op.strobe = chance_of(30) ? '1 : BEAT_WORDS'($urandom_range(2 ** BEAT_WORDS - 1, 1));
      return op;
    endfunction

    function kl_op choose();
      if (script.size() != 0) return script.pop_front();
      if (random_mode && !stopping) return random_op();
      if (held_record.size() != 0 && stopping) return make_op(RECORD_CLOSE, held_record[0]);
      return null;
    endfunction

    function void drive();
      vif.request_valid[index] = presenting;
      vif.request_op[index] = presenting ? current.op : record_op_e'($urandom);
      vif.request_record[index] = presenting ? TB_RECORD_W'(current.record) :
          TB_RECORD_W'($urandom);
      vif.request_new[index] = presenting ? current.create : 1'($urandom);
      vif.request_slot[index] = presenting ? current_slot : RECORD_SLOT_W'($urandom);
      vif.request_beat[index] = presenting ? BEAT_W'(current.first) : BEAT_W'($urandom);
      vif.request_last[index] = presenting ? BEAT_W'(current.last) : BEAT_W'($urandom);
      vif.request_data[index] = presenting ? current.data : random_beat();
      vif.request_strobe[index] = presenting ? current.strobe : BEAT_WORDS'($urandom);
    endfunction

    function void step(input longint unsigned cycle);
      if (!presenting && !busy) begin
        if (delay != 0) begin
          delay--;
        end else begin
          current = choose();
          if (current != null) begin
            presenting = 1'b1;
            current_slot = (current.op == RECORD_OPEN) ? '0 :
                RECORD_SLOT_W'(slot_for(current.record));
          end
        end
      end
      drive();
      if (presenting && vif.request_ready[index]) begin
        presenting = 1'b0;
        busy = 1'b1;
        accept_cycle = cycle;
        next_beat = current.first;
        if (current.op == RECORD_READ) read_data.delete();
      end
    endfunction

    function void respond(input record_status_e status, input int unsigned slot,
                          input int unsigned beat, input beat_t data, input bit last);
      string who;
      who = $sformatf("client %0d", index);
      kl_check::check(busy, $sformatf("%s: response without a request", who));
      if (!busy) return;
      unique case (current.op)
        RECORD_OPEN: begin
          kl_check::check(last, $sformatf("%s: open response not last", who));
          if (status == RECORD_OK) begin
            board.opened(current.record, slot, current.create);
            held_record.push_back(current.record);
            held_slot.push_back(slot);
          end else begin
            kl_check::check((status == RECORD_STOPPED) && stopped(), $sformatf(
                            "%s: open answered %s", who, status.name()));
          end
        end
        RECORD_READ: begin
          if (status == RECORD_OK) begin
            kl_check::check(beat == next_beat, $sformatf(
                            "%s: read beat %0d, expected %0d", who, beat, next_beat));
            kl_check::check(data == board.value(current.record, beat), $sformatf(
                            "%s: record %0d beat %0d read %h, expected %h",
                            who,
                            current.record,
                            beat,
                            data,
                            board.value(
                                current.record, beat
                            )
                            ));
            kl_check::check(last == (beat == current.last), $sformatf(
                            "%s: last flag %0d on beat %0d", who, last, beat));
            read_data.push_back(data);
            next_beat = beat + 1;
          end else if (status == RECORD_HOST_ERROR) begin
            kl_check::check(last, $sformatf("%s: read error not last", who));
            kl_check::check(board.error_justified(
                            current.record, current.first, current.last, accept_cycle), $sformatf(
                            "%s: read error on record %0d beats %0d to %0d without a host error",
                            who,
                            current.record,
                            current.first,
                            current.last
                            ));
            host_failures++;
          end else if (status == RECORD_STOPPED) begin
            kl_check::check(last && stopped(), $sformatf("%s: read stopped", who));
            stopped_misses++;
          end else begin
            kl_check::check(ecc_allowed && (status == RECORD_ECC_ERROR) && last, $sformatf(
                            "%s: read answered %s", who, status.name()));
          end
        end
        RECORD_WRITE: begin
          kl_check::check(last, $sformatf("%s: write response not last", who));
          if (status == RECORD_OK) begin
            board.write(current.record, current.first, current.data, current.strobe);
          end else begin
            // a write may carry a published change, so only a stop ends it without effect
            kl_check::check((status == RECORD_STOPPED) && stopped(), $sformatf(
                            "%s: write answered %s", who, status.name()));
            stopped_misses++;
          end
        end
        RECORD_CLOSE: begin
          kl_check::check(last && (status == RECORD_OK), $sformatf(
                          "%s: close answered %s", who, status.name()));
          board.closed(current.record);
          foreach (held_record[i]) begin
            if (held_record[i] == current.record) begin
              held_record.delete(i);
              held_slot.delete(i);
              break;
            end
          end
        end
      endcase
      if (last) begin
        busy = 1'b0;
        finish_cycle = board.cycle;
        last_status = status;
        completed++;
        delay = $urandom_range(3, 0);
      end
    endfunction
  endclass

  // environment: stepped once per cycle at the falling edge
  class kl_env;
    agent_vif_t vif;
    kl_scoreboard board;
    kl_host_memory host;
    kl_client client[CLIENTS];
    longint unsigned cycle;
    int unsigned host_error_pulses;
    int unsigned ecc_uncorrectable;
    int unsigned ecc_last_memory;
    int unsigned ecc_last_line;
    int unsigned reset_edges;
    bit fatal_allowed;

    function new(input agent_vif_t bus);
      vif   = bus;
      board = new();
      host  = new(bus, board);
      for (int unsigned k = 0; k < CLIENTS; k++) begin
        client[k] = new(k, bus, board);
      end
      cycle = 0;
      host_error_pulses = 0;
      ecc_uncorrectable = 0;
      reset_edges = 0;
      fatal_allowed = 1'b0;
    endfunction

    function void reset();
      board.reset();
      host.reset();
      for (int unsigned k = 0; k < CLIENTS; k++) begin
        client[k].reset();
        client[k].drive();
      end
      host_error_pulses = 0;
      host.host_errors = 0;
      fatal_allowed = 1'b0;
    endfunction

    function bit clients_idle();
      for (int unsigned k = 0; k < CLIENTS; k++) begin
        if (!client[k].idle()) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void step();
      cycle++;
      if (!vif.rst_n) begin
        // no port takes a transfer while the block is in reset
        if (reset_edges != 0) begin
          kl_check::check(
              vif.request_ready == '0 && !vif.arvalid && !vif.awvalid && !vif.wvalid
                          && !vif.rready && !vif.bready && (vif.response_valid == '0)
                          && !vif.fatal_host_memory && !vif.fatal_record && !vif.host_error,
              "ports quiet in reset");
        end
        reset_edges++;
        return;
      end
      reset_edges = 0;
      board.cycle = cycle;
      if (vif.host_error) host_error_pulses++;
      if (vif.ecc.uncorrectable) begin
        ecc_uncorrectable++;
        ecc_last_memory = vif.ecc.memory;
        ecc_last_line   = vif.ecc.line;
      end
      host.step(cycle);
      kl_check::check($onehot0(vif.response_valid), "one response per cycle");
      for (int unsigned k = 0; k < CLIENTS; k++) begin
        if (vif.response_valid[k]) begin
          client[k].respond(vif.response_status, 32'(vif.response_slot), 32'(vif.response_beat),
                            vif.response_data, vif.response_last);
        end
      end
      if (!fatal_allowed) begin
        kl_check::check(!vif.fatal_host_memory && !vif.fatal_record, "no fatal status");
      end
      for (int unsigned k = 0; k < CLIENTS; k++) begin
        client[k].step(cycle);
      end
    endfunction

    // every record created since reset is in host memory with its current value
    function void check_host_copy();
      int unsigned mismatches;
      int unsigned records;
      mismatches = 0;
      records = 0;
      foreach (board.created[record]) begin
        records++;
        for (int unsigned b = 0; b < SPEC_BEATS; b++) begin
          longint unsigned key;
          key = beat_key(record, b);
          if (!host.written.exists(key) || (host.memory[key] != board.value(record, b))) begin
            mismatches++;
            if (mismatches <= 5) begin
              $display("record %0d beat %0d: host %h, model %h", record, b, host.memory.exists(key
                       ) ? host.memory[key] : '0, board.value(record, b));
            end
          end
        end
      end
      kl_check::check(mismatches == 0, $sformatf(
                      "%0d beats of %0d records differ in host memory", mismatches, records));
      kl_check::check(board.dirty.size() == 0, $sformatf(
                      "%0d beats still dirty after the write-back", board.dirty.size()));
      kl_check::check(
          host_error_pulses == host.host_errors, $sformatf(
          "host error pulses %0d, error responses %0d", host_error_pulses, host.host_errors));
    endfunction
  endclass

endpackage
