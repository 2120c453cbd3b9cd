// The netlist has neither the RAM arrays nor the named registers of the RTL, so every backdoor
// access stops the test. A test that reads the scrubber counters or the slot trace cannot run on
// the netlist either, because they never count here.
interface kl_tb_backdoor_if;
  import kl_pkg::*;

  localparam int unsigned RAW_W = 1408;
  localparam int unsigned CHAINS = 4;
  localparam int unsigned CHAIN_DEPTH = 256;
  localparam int unsigned CHAIN_ENTRY_W = kl_update_pkg::CLASS_W + kl_update_pkg::UNIT_W;
  localparam int unsigned LIST_ENTRY_W = kl_update_pkg::CLASS_W + kl_update_pkg::UNIT_W;
  localparam int unsigned LIST_RAW_W = LIST_ENTRY_W + secded_check_w(LIST_ENTRY_W);

  function automatic void refuse(string name);
    $display("FAIL gate-level run: the test uses the backdoor (%s), which the netlist does not have",
             name);
    $fatal(1, "backdoor access in a gate-level run");
  endfunction

  function automatic logic [RAW_W-1:0] read_raw(int memory, int unit, int line);
    refuse("read_raw");
    return '0;
  endfunction

  function automatic void write_raw(int memory, int unit, int line, logic [RAW_W-1:0] value);
    refuse("write_raw");
  endfunction

  function automatic bit bank(int vrf);
    refuse("bank");
    return 1'b0;
  endfunction

  function automatic void flip(int vrf);
    refuse("flip");
  endfunction

  function automatic bit update_idle();
    refuse("update_idle");
    return 1'b0;
  endfunction

  function automatic int unsigned busy_contexts();
    refuse("busy_contexts");
    return 0;
  endfunction

  function automatic bit drain_open();
    refuse("drain_open");
    return 1'b0;
  endfunction

  function automatic int unsigned direct_used(int root);
    refuse("direct_used");
    return 0;
  endfunction

  function automatic bit chain_open(int chain);
    refuse("chain_open");
    return 1'b0;
  endfunction

  function automatic int unsigned chain_head(int chain);
    refuse("chain_head");
    return 0;
  endfunction

  function automatic int unsigned chain_level(int chain);
    refuse("chain_level");
    return 0;
  endfunction

  function automatic logic [CHAIN_ENTRY_W-1:0] chain_entry(int line);
    refuse("chain_entry");
    return '0;
  endfunction

  function automatic int unsigned change_state(int index);
    refuse("change_state");
    return 0;
  endfunction

  function automatic logic [LIST_RAW_W-1:0] list_raw(int index, bit unlinked, int entry);
    refuse("list_raw");
    return '0;
  endfunction

  function automatic void list_write_raw(int index, bit unlinked, int entry,
                                         logic [LIST_RAW_W-1:0] value);
    refuse("list_write_raw");
  endfunction

  function automatic int unsigned list_count(int index, bit unlinked);
    refuse("list_count");
    return 0;
  endfunction

  // never counted
  int unsigned scrub_passes;
  int unsigned scrub_pass_cycles;
  int unsigned scrub_running_cycles;
  bit slot_trace_on;
  longint slot_trace_cycle;
  longint slot_trace[$];
  int unsigned scrub_writebacks;

  initial begin
    scrub_passes = 0;
    scrub_pass_cycles = 0;
    scrub_running_cycles = 0;
    scrub_writebacks = 0;
  end

endinterface
