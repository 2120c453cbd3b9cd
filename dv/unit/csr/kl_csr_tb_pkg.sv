package kl_csr_tb_pkg;
  import kl_pkg::*;

  localparam int unsigned ECC_SOURCES = 5;
  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned SECDED_DATA_W = 32;
  localparam int unsigned SECDED_CHECK_W = 7;
  localparam int unsigned SECDED_CODE_W = SECDED_DATA_W + SECDED_CHECK_W;

  // register map of the interface specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_CONTROL = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_RECORD_BASE_LO = 12'h018;
  localparam logic [11:0] A_RECORD_BASE_HI = 12'h01C;
  localparam logic [11:0] A_CMD_WORD0 = 12'h020;
  localparam logic [11:0] A_CMD_WORD7 = 12'h03C;
  localparam logic [11:0] A_CMD_PUSH = 12'h040;
  localparam logic [11:0] A_CMD_FREE = 12'h044;
  localparam logic [11:0] A_CPL_WORD0 = 12'h048;
  localparam logic [11:0] A_CPL_WORD1 = 12'h04C;
  localparam logic [11:0] A_CPL_POP = 12'h050;
  localparam logic [11:0] A_CPL_COUNT = 12'h054;
  localparam logic [11:0] A_ECC_CORRECTED = 12'h060;
  localparam logic [11:0] A_ECC_UNCORRECTABLE = 12'h064;
  localparam logic [11:0] A_ECC_LAST = 12'h068;
  localparam logic [11:0] A_CMD_ACCEPTED = 12'h070;
  localparam logic [11:0] A_CMD_FAILED = 12'h074;
  localparam logic [11:0] A_CMD_OVERFLOW = 12'h078;
  localparam logic [11:0] A_HOST_ERRORS = 12'h07C;
  localparam logic [11:0] A_FLIPS = 12'h080;
  localparam logic [11:0] A_UNIT_LEAKS = 12'h084;
  localparam logic [11:0] A_FREE_SELECT = 12'h090;
  localparam logic [11:0] A_FREE_COUNT = 12'h094;
  localparam logic [11:0] A_DEFERRED_COUNT = 12'h098;

  localparam int unsigned NUM_MAPPED = 34;
  localparam logic [11:0] MAPPED[NUM_MAPPED] = '{
      A_ID,
      A_VERSION,
      A_STATUS,
      A_CONTROL,
      A_IRQ_STATUS,
      A_IRQ_ENABLE,
      A_RECORD_BASE_LO,
      A_RECORD_BASE_HI,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      A_CMD_PUSH,
      A_CMD_FREE,
      A_CPL_WORD0,
      A_CPL_WORD1,
      A_CPL_POP,
      A_CPL_COUNT,
      A_ECC_CORRECTED,
      A_ECC_UNCORRECTABLE,
      A_ECC_LAST,
      A_CMD_ACCEPTED,
      A_CMD_FAILED,
      A_CMD_OVERFLOW,
      A_HOST_ERRORS,
      A_FLIPS,
      A_UNIT_LEAKS,
      A_FREE_SELECT,
      A_FREE_COUNT,
      A_DEFERRED_COUNT
  };

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [31:0] ID_VALUE = 32'h4B4C_504D;
  localparam logic [7:0] MEMORY_COMMAND = 8'd27;

  // secded encoder written from the microarchitecture document
  function automatic logic [SECDED_CODE_W-1:0] secded_encode(input logic [SECDED_DATA_W-1:0] data);
    logic [SECDED_CHECK_W-1:0] check;
    int unsigned position;
    int unsigned index;
    check = '0;
    position = 0;
    index = 0;
    while (index < SECDED_DATA_W) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        for (int unsigned j = 0; j < SECDED_CHECK_W - 1; j++) begin
          if (((position >> j) & 1) != 0) check[j] = check[j] ^ data[index];
        end
        index++;
      end
    end
    check[SECDED_CHECK_W-1] = ^{data, check[SECDED_CHECK_W-2:0]};
    return {check, data};
  endfunction

  function automatic logic [31:0] saturating_add(input logic [31:0] value,
                                                 input int unsigned amount);
    longint unsigned sum;
    sum = longint'(value) + longint'(amount);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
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
        $display("FAIL %0t: %s", $time, what);
      end
    endfunction

    static function void equal(input logic [63:0] actual, input logic [63:0] expected,
                               input string what);
      check(actual === expected, $sformatf("%s: got %h, expected %h", what, actual, expected));
    endfunction
  endclass

  // axi4-lite master; drives at the falling edge, so a transfer is decided before the rising one
  class kl_axil_master;
    virtual kl_csr_if vif;
    int unsigned max_delay;
    int unsigned ready_percent;

    function new(input virtual kl_csr_if bus);
      vif = bus;
      max_delay = 4;
      ready_percent = 60;
    endfunction

    function void idle_write();
      vif.awvalid = 1'b0;
      vif.wvalid  = 1'b0;
      vif.bready  = 1'b0;
      vif.awaddr  = '0;
      vif.awprot  = '0;
      vif.wdata   = '0;
      vif.wstrb   = '0;
    endfunction

    function void idle_read();
      vif.arvalid = 1'b0;
      vif.rready  = 1'b0;
      vif.araddr  = '0;
      vif.arprot  = '0;
    endfunction

    task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                         output logic [1:0] resp, output bit aborted);
      int unsigned aw_wait;
      int unsigned w_wait;
      bit aw_sent;
      bit w_sent;
      bit done;
      logic [2:0] prot;
      aw_wait = $urandom_range(0, max_delay);
      w_wait = $urandom_range(0, max_delay);
      prot = 3'($urandom);
      aw_sent = 1'b0;
      w_sent = 1'b0;
      done = 1'b0;
      aborted = 1'b0;
      resp = RESP_OKAY;
      while (!done) begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          idle_write();
          aborted = 1'b1;
          return;
        end
        vif.awvalid = !aw_sent && (aw_wait == 0);
        vif.awaddr  = vif.awvalid ? addr : 12'($urandom);
        vif.awprot  = vif.awvalid ? prot : 3'($urandom);
        vif.wvalid  = !w_sent && (w_wait == 0);
        vif.wdata   = vif.wvalid ? data : $urandom;
        vif.wstrb   = vif.wvalid ? strb : 4'($urandom);
        vif.bready  = ($urandom_range(0, 99) < ready_percent);
        if (aw_wait != 0) aw_wait--;
        if (w_wait != 0) w_wait--;
        if (vif.bvalid && vif.bready) begin
          kl_check::check(aw_sent && w_sent, "write response before address and data");
          resp = vif.bresp;
          done = 1'b1;
        end
        if (vif.awvalid && vif.awready) aw_sent = 1'b1;
        if (vif.wvalid && vif.wready) w_sent = 1'b1;
      end
      @(negedge vif.clk);
      vif.bready = 1'b0;
      if (!vif.rst_n) idle_write();
    endtask

    task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                        output bit aborted);
      int unsigned ar_wait;
      bit ar_sent;
      bit done;
      logic [2:0] prot;
      ar_wait = $urandom_range(0, max_delay);
      prot = 3'($urandom);
      ar_sent = 1'b0;
      done = 1'b0;
      aborted = 1'b0;
      data = '0;
      resp = RESP_OKAY;
      while (!done) begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          idle_read();
          aborted = 1'b1;
          return;
        end
        vif.arvalid = !ar_sent && (ar_wait == 0);
        vif.araddr  = vif.arvalid ? addr : 12'($urandom);
        vif.arprot  = vif.arvalid ? prot : 3'($urandom);
        vif.rready  = ($urandom_range(0, 99) < ready_percent);
        if (ar_wait != 0) ar_wait--;
        if (vif.rvalid && vif.rready) begin
          kl_check::check(ar_sent, "read data before address");
          data = vif.rdata;
          resp = vif.rresp;
          done = 1'b1;
        end
        if (vif.arvalid && vif.arready) ar_sent = 1'b1;
      end
      @(negedge vif.clk);
      vif.rready = 1'b0;
      if (!vif.rst_n) idle_read();
    endtask
  endclass

  // register map model
  class kl_csr_model;
    bit build_b;
    bit init_done;
    bit scrub_enable;
    bit [3:0] irq_enable;
    bit [3:1] irq_sticky;
    bit [31:12] record_base_lo;
    bit [31:0] record_base_hi;
    bit [31:0] command_word[8];
    bit [7:0] free_select;
    bit [2:0] fatal;
    bit [31:0] ecc_corrected;
    bit [31:0] ecc_uncorrectable;
    bit [31:0] ecc_last;
    bit [31:0] cmd_accepted;
    bit [31:0] cmd_failed;
    bit [31:0] cmd_overflow;
    bit [31:0] host_errors;
    bit [31:0] flips;
    bit [31:0] unit_leaks;
    bit [31:0] free_count_base;
    bit [31:0] deferred_count_base;
    int cmd_level;
    command_t expected_commands[$];
    completion_t completions[$];

    function new(input bit build_b_value, input bit [31:0] free_count_value,
                 input bit [31:0] deferred_count_value);
      build_b = build_b_value;
      free_count_base = free_count_value;
      deferred_count_base = deferred_count_value;
      reset();
    endfunction

    function void reset();
      init_done = 1'b0;
      scrub_enable = 1'b1;
      irq_enable = '0;
      irq_sticky = '0;
      record_base_lo = '0;
      record_base_hi = '0;
      foreach (command_word[i]) command_word[i] = '0;
      free_select = '0;
      fatal = '0;
      ecc_corrected = '0;
      ecc_uncorrectable = '0;
      ecc_last = '0;
      cmd_accepted = '0;
      cmd_failed = '0;
      cmd_overflow = '0;
      host_errors = '0;
      flips = '0;
      unit_leaks = '0;
      cmd_level = 0;
      expected_commands.delete();
      completions.delete();
    endfunction

    function bit mapped(input logic [11:0] addr);
      foreach (MAPPED[i]) if (addr === MAPPED[i]) return 1'b1;
      return 1'b0;
    endfunction

    function bit command_word_address(input logic [11:0] addr);
      return (addr >= A_CMD_WORD0) && (addr <= A_CMD_WORD7) && (addr[1:0] == 2'b00);
    endfunction

    function bit [3:0] irq_status();
      return {irq_sticky, completions.size() != 0};
    endfunction

    function bit irq();
      return |(irq_status() & irq_enable);
    endfunction

    function command_t staged_command();
      command_t command;
      for (int unsigned i = 0; i < 8; i++) command[32*i+:32] = command_word[i];
      return command;
    endfunction

    function void read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
      data = '0;
      resp = RESP_OKAY;
      if (!mapped(addr)) begin
        resp = RESP_SLVERR;
        return;
      end
      case (addr)
        A_ID: data = ID_VALUE;
        A_VERSION: data = {15'b0, build_b, 8'd1, 8'd0};
        A_STATUS: begin
          data[0] = init_done;
          data[3:1] = fatal;
          data[22:16] = 7'(cmd_level);
          data[30:24] = 7'(completions.size());
        end
        A_CONTROL: data[0] = scrub_enable;
        A_IRQ_STATUS: data[3:0] = irq_status();
        A_IRQ_ENABLE: data[3:0] = irq_enable;
        A_RECORD_BASE_LO: data[31:12] = record_base_lo;
        A_RECORD_BASE_HI: data = record_base_hi;
        A_CMD_FREE: data = 32'(FIFO_DEPTH - cmd_level);
        A_CPL_WORD0: data = (completions.size() != 0) ? completions[0][31:0] : '0;
        A_CPL_WORD1: data = (completions.size() != 0) ? completions[0][63:32] : '0;
        A_CPL_COUNT: data = 32'(completions.size());
        A_ECC_CORRECTED: data = ecc_corrected;
        A_ECC_UNCORRECTABLE: data = ecc_uncorrectable;
        A_ECC_LAST: data = ecc_last;
        A_CMD_ACCEPTED: data = cmd_accepted;
        A_CMD_FAILED: data = cmd_failed;
        A_CMD_OVERFLOW: data = cmd_overflow;
        A_HOST_ERRORS: data = host_errors;
        A_FLIPS: data = flips;
        A_UNIT_LEAKS: data = unit_leaks;
        A_FREE_SELECT: data[7:0] = free_select;
        A_FREE_COUNT: data = free_count_base ^ {24'b0, free_select};
        A_DEFERRED_COUNT: data = deferred_count_base ^ {24'b0, free_select};
        default: if (command_word_address(addr)) data = command_word[addr[4:2]];
      endcase
    endfunction

    function logic [1:0] write(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strb);
      if (!mapped(addr) || (strb != 4'hF)) return RESP_SLVERR;
      case (addr)
        A_CONTROL: scrub_enable = data[0];
        A_IRQ_STATUS: irq_sticky = irq_sticky & ~data[3:1];
        A_IRQ_ENABLE: irq_enable = data[3:0];
        A_RECORD_BASE_LO: record_base_lo = data[31:12];
        A_RECORD_BASE_HI: record_base_hi = data;
        A_CMD_PUSH: begin
          if (cmd_level >= int'(FIFO_DEPTH)) begin
            cmd_overflow  = saturating_add(cmd_overflow, 1);
            irq_sticky[3] = 1'b1;
            return RESP_SLVERR;
          end
          expected_commands.push_back(staged_command());
          cmd_level++;
        end
        A_CPL_POP: begin
          if (completions.size() == 0) return RESP_SLVERR;
          void'(completions.pop_front());
        end
        A_ECC_CORRECTED: ecc_corrected = '0;
        A_ECC_UNCORRECTABLE: ecc_uncorrectable = '0;
        A_CMD_ACCEPTED: cmd_accepted = '0;
        A_CMD_FAILED: cmd_failed = '0;
        A_CMD_OVERFLOW: cmd_overflow = '0;
        A_HOST_ERRORS: host_errors = '0;
        A_FLIPS: flips = '0;
        A_UNIT_LEAKS: unit_leaks = '0;
        A_FREE_SELECT: free_select = data[7:0];
        default: if (command_word_address(addr)) command_word[addr[4:2]] = data;
      endcase
      return RESP_OKAY;
    endfunction

    // events seen in one cycle, lowest source first
    function void ecc_cycle(input ecc_event_t events[$]);
      int unsigned corrected;
      int unsigned uncorrectable;
      bit last_seen;
      corrected = 0;
      uncorrectable = 0;
      last_seen = 1'b0;
      foreach (events[i]) begin
        corrected += int'(events[i].corrected);
        uncorrectable += int'(events[i].uncorrectable);
        if (events[i].uncorrectable && !last_seen) begin
          ecc_last  = {events[i].memory, events[i].line};
          last_seen = 1'b1;
        end
      end
      ecc_corrected = saturating_add(ecc_corrected, corrected);
      ecc_uncorrectable = saturating_add(ecc_uncorrectable, uncorrectable);
      if (uncorrectable != 0) irq_sticky[1] = 1'b1;
    endfunction

    function void fatal_levels(input bit [2:0] levels);
      if ((levels & ~fatal) != '0) irq_sticky[2] = 1'b1;
      fatal = fatal | levels;
    endfunction

    function void host_error();
      host_errors = saturating_add(host_errors, 1);
    endfunction

    function void flip();
      flips = saturating_add(flips, 1);
    endfunction

    function void leaks(input int unsigned count);
      unit_leaks = saturating_add(unit_leaks, count);
    endfunction

    function void command_taken();
      cmd_accepted = saturating_add(cmd_accepted, 1);
      cmd_level--;
    endfunction

    function void completion_posted(input completion_t completion);
      completions.push_back(completion);
      if (completion.status != STATUS_OK) cmd_failed = saturating_add(cmd_failed, 1);
    endfunction
  endclass

  // dispatcher stand-in with a random ready
  class kl_command_sink;
    virtual kl_csr_if vif;
    kl_csr_model model;
    int unsigned ready_percent;
    command_t received[$];
    bit received_error[$];
    longint unsigned taken_cycle[$];
    longint unsigned cycle;
    bit held;
    command_t held_command;

    function new(input virtual kl_csr_if bus, input kl_csr_model register_model);
      vif = bus;
      model = register_model;
      ready_percent = 0;
      cycle = 0;
      held = 1'b0;
    endfunction

    function void clear();
      received.delete();
      received_error.delete();
      taken_cycle.delete();
      held = 1'b0;
    endfunction

    task automatic run();
      vif.cmd_ready = 1'b0;
      forever begin
        @(negedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          vif.cmd_ready = 1'b0;
          clear();
          continue;
        end
        if (held) begin
          kl_check::check(vif.cmd_valid && (vif.cmd === held_command),
                          "command changed or dropped before it was taken");
        end
        if (vif.cmd_valid && !vif.init_done) begin
          kl_check::check(1'b0, "command offered before initialization ended");
        end
        vif.cmd_ready = ($urandom_range(0, 99) < ready_percent);
        held = vif.cmd_valid && !vif.cmd_ready;
        held_command = vif.cmd;
        if (vif.cmd_valid && vif.cmd_ready) begin
          received.push_back(vif.cmd);
          received_error.push_back(vif.cmd_ecc_error);
          taken_cycle.push_back(cycle);
          model.command_taken();
        end
      end
    endtask
  endclass

  // completion producer with random valid gaps
  class kl_completion_source;
    virtual kl_csr_if vif;
    kl_csr_model model;
    int unsigned valid_percent;
    completion_t pending[$];
    bit sent;

    function new(input virtual kl_csr_if bus, input kl_csr_model register_model);
      vif = bus;
      model = register_model;
      valid_percent = 70;
      sent = 1'b0;
    endfunction

    task automatic run();
      vif.cpl_valid = 1'b0;
      vif.cpl = '0;
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          vif.cpl_valid = 1'b0;
          pending.delete();
          sent = 1'b0;
          continue;
        end
        if (sent) begin
          vif.cpl_valid = 1'b0;
          void'(pending.pop_front());
          sent = 1'b0;
        end
        if (!vif.cpl_valid && (pending.size() != 0) && ($urandom_range(
                0, 99
            ) < valid_percent)) begin
          vif.cpl_valid = 1'b1;
          vif.cpl = pending[0];
        end
        if (!vif.cpl_valid) vif.cpl = completion_t'({$urandom, $urandom});
        if (vif.cpl_valid && vif.cpl_ready) begin
          model.completion_posted(vif.cpl);
          sent = 1'b1;
        end
      end
    endtask
  endclass

endpackage
