class kl_tb_axi_burst;
  int unsigned number;
  bit [2:0] id;
  bit [63:0] address;
  int unsigned length;
  int unsigned beat;
  longint due;
  bit [1:0] response;
endclass

// host memory on the AXI4 master port: sparse, random latency, chosen bursts answered with errors
class kl_tb_host_memory;

  virtual kl_tb_axi_if vif;
  bit [127:0] memory[bit [59:0]];
  int unsigned read_latency_min = 50;
  int unsigned read_latency_max = 400;
  int unsigned write_latency_min = 50;
  int unsigned write_latency_max = 400;
  int unsigned ready_percent = 80;

  // arready, and awready with wready, held low while set
  bit hold_read_address;
  bit hold_writes;

  // response per burst number, SLVERR 2 or DECERR 3
  bit [1:0] read_error[int unsigned];
  bit [1:0] write_error[int unsigned];

  // every write burst from this number on answers SLVERR
  int unsigned write_fail_from = 32'hffff_ffff;

  kl_tb_axi_burst reads[$];
  kl_tb_axi_burst read_active;
  kl_tb_axi_burst write_addresses[$];
  kl_tb_axi_burst write_responses[$];
  int unsigned read_count;
  int unsigned write_count;
  int unsigned beats_read;
  int unsigned beats_written;
  bit trace;

  // After a reset the block reads nothing it has not written since. With the check on, a reset
  // scrambles every stored beat, so that old content cannot pass for good data, and a read of a beat
  // not written since the last reset fails the test.
  bit check_unwritten;
  bit written[bit [59:0]];
  int unsigned resets;

  function new(virtual kl_tb_axi_if vif);
    this.vif = vif;
    trace = $test$plusargs("HOST_TRACE");
    reset();
  endfunction

  // no transaction survives a reset; the memory content stays
  function void reset();
    reads.delete();
    read_active = null;
    write_addresses.delete();
    write_responses.delete();
    written.delete();
    resets++;
    if (check_unwritten) foreach (memory[beat]) memory[beat] = ~memory[beat] ^ {4{32'(beat)}};
  endfunction

  function void sample (longint at);
    kl_tb_axi_burst burst;

    // read address
    if (vif.arvalid && vif.arready) begin
      burst = new();
      burst.number = read_count++;
      burst.id = vif.arid;
      burst.address = vif.araddr;
      burst.length = vif.arlen + 1;
      burst.due = at + kl_tb_random::range(int'(read_latency_min), int'(read_latency_max));
      burst.response = read_error.exists(burst.number) ? read_error[burst.number] : 2'b00;
      if (trace)
        $display("[%0d] host read %0d address %h length %0d response %0d", at, burst.number,
                 burst.address, burst.length, burst.response);
      reads.push_back(burst);
    end

    // read data
    if (vif.rvalid && vif.rready) begin
      if (check_unwritten && read_active.response == 2'b00) begin
        bit [63:0] beat_address;
        beat_address = read_active.address + 64'(16 * read_active.beat);
        if (!written.exists(beat_address[63:4]))
          kl_tb_report::fail($sformatf(
                             "host memory: beat %0h (record offset %0h, beat %0d of a read of %0d at %0h) read at edge %0d, not written since reset %0d",
                             beat_address, beat_address[11:0], read_active.beat, read_active.length,
                             read_active.address, at, resets));
      end
      beats_read++;
      read_active.beat++;
      if (read_active.beat == read_active.length) read_active = null;
    end

    // write address and data, in address order
    if (vif.awvalid && vif.awready) begin
      burst = new();
      burst.number = write_count++;
      burst.id = vif.awid;
      burst.address = vif.awaddr;
      burst.length = vif.awlen + 1;
      burst.response = write_error.exists(burst.number) ? write_error[burst.number] : 2'b00;
      if (burst.number >= write_fail_from) burst.response = 2'b10;
      if (trace)
        $display("[%0d] host write %0d address %h length %0d response %0d", at, burst.number,
                 burst.address, burst.length, burst.response);
      write_addresses.push_back(burst);
    end
    if (vif.wvalid && vif.wready) begin
      if (write_addresses.size() == 0)
        kl_tb_report::fail($sformatf("AXI4 write data before its address, edge %0d", at));
      burst = write_addresses[0];
      if (vif.wlast != (burst.beat + 1 == burst.length))
        kl_tb_report::fail($sformatf(
                           "AXI4 wlast=%0d on beat %0d of %0d, edge %0d",
                           vif.wlast,
                           burst.beat + 1,
                           burst.length,
                           at
                           ));
      if (burst.response == 2'b00)
        write_beat(burst.address + 64'(16 * burst.beat), vif.wdata, vif.wstrb);
      beats_written++;
      burst.beat++;
      if (burst.beat == burst.length) begin
        void'(write_addresses.pop_front());
        burst.due = at + kl_tb_random::range(int'(write_latency_min), int'(write_latency_max));
        write_responses.push_back(burst);
      end
    end
    if (vif.bvalid && vif.bready) void'(write_responses.pop_front());
  endfunction

  local function void write_beat(bit [63:0] address, bit [127:0] data, bit [15:0] strobe);
    bit [127:0] value;
    value = memory.exists(address[63:4]) ? memory[address[63:4]] : '0;
    for (int unsigned b = 0; b < 16; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
    memory[address[63:4]] = value;
    if (strobe != 0) written[address[63:4]] = 1;
  endfunction

  function void drive(bit in_reset, longint now);
    bit [63:0] address;
    int chosen;
    vif.arready = !in_reset && kl_tb_random::chance(ready_percent) && !hold_read_address;
    vif.awready = !in_reset && kl_tb_random::chance(ready_percent) && !hold_writes;
    // write data waits for its address, which AXI4 allows a slave to require
    vif.wready  = !in_reset && (write_addresses.size() != 0) && kl_tb_random::chance(ready_percent)
                  && !hold_writes;
    vif.rvalid  = 0;
    vif.bvalid  = 0;
    if (in_reset) return;

    // bursts return whole, the earliest due first
    if (read_active == null) begin
      chosen = -1;
      foreach (reads[i]) begin
        if (reads[i].due <= now && (chosen < 0 || reads[i].due < reads[chosen].due)) chosen = i;
      end
      if (chosen >= 0) begin
        read_active = reads[chosen];
        reads.delete(chosen);
      end
    end
    if (read_active != null) begin
      address = read_active.address + 64'(16 * read_active.beat);
      vif.rvalid = 1;
      vif.rid = read_active.id;
      vif.rresp = read_active.response;
      vif.rlast = read_active.beat + 1 == read_active.length;
      vif.rdata = memory.exists(address[63:4]) ? memory[address[63:4]] : '0;
    end

    if (write_responses.size() > 0 && write_responses[0].due <= now) begin
      vif.bvalid = 1;
      vif.bid = write_responses[0].id;
      vif.bresp = write_responses[0].response;
    end
  endfunction

endclass
