class kl_tb_axil_item;
  bit write;
  bit [11:0] address;
  bit [31:0] data;
  bit [3:0] strobe = 4'hf;
  bit [1:0] response;
  bit done;
  bit aborted;
  longint accepted;
  longint finished;
endclass

// AXI4-Lite master for CSRs and commands, one read and one write at a time, random channel delays
class kl_tb_axil_agent;

  virtual kl_tb_axil_if vif;
  int unsigned max_delay = 3;
  int unsigned ready_percent = 70;

  kl_tb_axil_item writes[$];
  kl_tb_axil_item reads[$];
  kl_tb_axil_item write_item;
  kl_tb_axil_item read_item;
  int aw_wait;
  int w_wait;
  bit aw_done;
  bit w_done;
  int ar_wait;
  bit ar_done;

  bit irq;
  int unsigned irq_rises;

  function new(virtual kl_tb_axil_if vif);
    this.vif = vif;
    reset();
  endfunction

  // transfers in progress are lost; queued ones start after the reset
  function void reset();
    if (write_item != null) begin
      write_item.aborted = 1;
      write_item.done = 1;
    end
    if (read_item != null) begin
      read_item.aborted = 1;
      read_item.done = 1;
    end
    write_item = null;
    read_item = null;
    aw_done = 0;
    w_done = 0;
    ar_done = 0;
    irq = 0;
  endfunction

  function bit idle();
    return write_item == null && read_item == null && writes.size() == 0 && reads.size() == 0;
  endfunction

  function void sample (longint at);
    if (vif.irq && !irq) irq_rises++;
    irq = vif.irq;

    if (write_item != null) begin
      if (vif.awvalid && vif.awready) aw_done = 1;
      if (vif.wvalid && vif.wready) w_done = 1;
      if (aw_done && w_done && write_item.accepted < 0) write_item.accepted = at;
      if (vif.bvalid && vif.bready) begin
        if (!aw_done || !w_done)
          kl_tb_report::fail($sformatf(
                             "AXI4-Lite write response before address and data, edge %0d", at));
        write_item.response = vif.bresp;
        write_item.finished = at;
        write_item.done = 1;
        write_item = null;
      end
    end else if (vif.bvalid) begin
      kl_tb_report::fail($sformatf("AXI4-Lite bvalid with no write outstanding, edge %0d", at));
    end

    if (read_item != null) begin
      if (vif.arvalid && vif.arready) begin
        ar_done = 1;
        read_item.accepted = at;
      end
      if (vif.rvalid && vif.rready) begin
        if (!ar_done)
          kl_tb_report::fail($sformatf("AXI4-Lite read data before address, edge %0d", at));
        read_item.data = vif.rdata;
        read_item.response = vif.rresp;
        read_item.finished = at;
        read_item.done = 1;
        read_item = null;
      end
    end else if (vif.rvalid) begin
      kl_tb_report::fail($sformatf("AXI4-Lite rvalid with no read outstanding, edge %0d", at));
    end
  endfunction

  function void drive(bit in_reset);
    if (in_reset) begin
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.rready  = 0;
      return;
    end

    // write
    if (write_item == null && writes.size() > 0) begin
      write_item = writes.pop_front();
      aw_done = 0;
      w_done = 0;
      aw_wait = kl_tb_random::range(0, int'(max_delay));
      w_wait = kl_tb_random::range(0, int'(max_delay));
      vif.awprot = 3'(kl_tb_random::next());
    end
    vif.awvalid = 0;
    vif.wvalid  = 0;
    if (write_item != null) begin
      if (!aw_done) begin
        if (aw_wait > 0) aw_wait--;
        else vif.awvalid = 1;
      end
      if (!w_done) begin
        if (w_wait > 0) w_wait--;
        else vif.wvalid = 1;
      end
      vif.awaddr = write_item.address;
      vif.wdata  = write_item.data;
      vif.wstrb  = write_item.strobe;
    end else begin
      vif.awaddr = 12'(kl_tb_random::next());
      vif.wdata  = 32'(kl_tb_random::next());
      vif.wstrb  = 4'(kl_tb_random::next());
    end
    vif.bready = kl_tb_random::chance(ready_percent);

    // read
    if (read_item == null && reads.size() > 0) begin
      read_item = reads.pop_front();
      ar_done = 0;
      ar_wait = kl_tb_random::range(0, int'(max_delay));
      vif.arprot = 3'(kl_tb_random::next());
    end
    vif.arvalid = 0;
    if (read_item != null) begin
      if (!ar_done) begin
        if (ar_wait > 0) ar_wait--;
        else vif.arvalid = 1;
      end
      vif.araddr = read_item.address;
    end else begin
      vif.araddr = 12'(kl_tb_random::next());
    end
    vif.rready = kl_tb_random::chance(ready_percent);
  endfunction

  function kl_tb_axil_item queue_write(bit [11:0] address, bit [31:0] data,
                                       bit [3:0] strobe = 4'hf);
    kl_tb_axil_item item;
    item = new();
    item.accepted = -1;
    item.write = 1;
    item.address = address;
    item.data = data;
    item.strobe = strobe;
    writes.push_back(item);
    return item;
  endfunction

  function kl_tb_axil_item queue_read(bit [11:0] address);
    kl_tb_axil_item item;
    item = new();
    item.accepted = -1;
    item.address = address;
    reads.push_back(item);
    return item;
  endfunction

endclass
