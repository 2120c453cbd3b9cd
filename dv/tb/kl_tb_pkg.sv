package kl_tb_pkg;
  import kl_pkg::*;

  // testbench build of kl_lpm
  localparam int unsigned TB_ROOT_FENCE_LINES = 256;
  localparam int unsigned TB_ROOT_RUN_LINES = 1024;
  localparam int unsigned TB_STAGE_FENCE_LINES = 256;
  localparam int unsigned TB_STAGE_RUN_LINES = 1024;
  localparam int unsigned TB_STAGE_LEAF_LINES = 128;
  localparam int unsigned TB_RECORD_COUNT = 655360;
  localparam int unsigned TB_INIT_CYCLES = DIRECT_ENTRIES;

  // build B's host-route table: 256 IPv4 slots, so that tests fill it, and four generation bits,
  // so that a VRF's generation returns to zero within a test
  localparam int unsigned TB_HOST_LINES = 32;
  localparam int unsigned TB_HOST_GENERATION_BITS = 4;
  localparam int unsigned TB_HOST_WAYS = 4;
  localparam int unsigned TB_HOST_WORD_W = 99;
  localparam int unsigned TB_MEM_HOST_WAY = 47;

  // backdoor line widths
  localparam int unsigned TB_RAW_W = 1408;
  localparam int unsigned TB_DATA_W = 1280;
  localparam int unsigned TB_WORD_W = 320;
  localparam int unsigned TB_CODEWORD_W = 330;

  // lines unlinked by a flip are reused only after this many cycles, which covers the 92 cycles
  // of a recirculated lookup
  localparam int unsigned TB_GRACE_CYCLES = 96;

  // a recirculating lookup takes the admission slot 48 edges after its own and responds 92 edges
  // after it with the response port ready
  localparam int unsigned TB_REENTRY_DELAY = 48;
  localparam int unsigned TB_RECIRCULATED_LATENCY = 92;

  // strides below the root: eight of the first pass, six of the recirculated pass
  localparam int unsigned TB_LEVELS = (ADDR_W - ROOT_BITS) / STRIDE_BITS;

  typedef enum int {
    TB_DESCRIPTOR    = 0,
    TB_ROOT_FENCE    = 1,
    TB_ROOT_RUN      = 2,
    TB_DIRECT        = 3,
    TB_WALK_FENCE    = 4,
    TB_WALK_RUN      = 5,
    TB_ECMP_MEMBER   = 6,
    TB_ECMP_BOUNDARY = 7,
    TB_NEXT_HOP      = 8,
    TB_COMMAND       = 9,
    TB_WALK_LEAF     = 10,
    TB_HOST_WAY      = 11
  } kl_tb_memory_e;

  typedef bit [TB_RAW_W-1:0] kl_tb_raw_t;
  typedef bit [TB_DATA_W-1:0] kl_tb_data_t;
  typedef bit [TB_WORD_W-1:0] kl_tb_word_t;
  typedef bit [TB_CODEWORD_W-1:0] kl_tb_codeword_t;

  // {length, prefix} of a route
  typedef bit [LENGTH_W+ADDR_W-1:0] kl_tb_route_key_t;
  typedef bit [RESULT_W-1:0] kl_tb_result_t;

  function automatic int unsigned tb_words(kl_tb_memory_e memory);
    case (memory)
      TB_DESCRIPTOR, TB_DIRECT, TB_NEXT_HOP: return 1;
      TB_ECMP_MEMBER: return 64;
      TB_ECMP_BOUNDARY, TB_COMMAND: return 8;
      TB_HOST_WAY: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic int unsigned tb_word_w(kl_tb_memory_e memory);
    case (memory)
      TB_DESCRIPTOR, TB_ECMP_BOUNDARY: return 64;
      TB_ROOT_RUN, TB_ROOT_FENCE: return 320;
      TB_DIRECT: return 48;
      TB_ECMP_MEMBER: return 16;
      TB_NEXT_HOP: return 4;
      TB_COMMAND: return 32;
      TB_WALK_LEAF: return LEAF_WORD_W;
      TB_HOST_WAY: return TB_HOST_WORD_W;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned tb_lines(kl_tb_memory_e memory);
    case (memory)
      TB_DESCRIPTOR: return 2 * NUM_DESCRIPTORS;
      TB_ROOT_FENCE: return TB_ROOT_FENCE_LINES;
      TB_ROOT_RUN: return TB_ROOT_RUN_LINES;
      TB_DIRECT: return DIRECT_ENTRIES;
      TB_WALK_FENCE: return TB_STAGE_FENCE_LINES;
      TB_WALK_RUN: return TB_STAGE_RUN_LINES;
      TB_WALK_LEAF: return TB_STAGE_LEAF_LINES;
      TB_ECMP_MEMBER, TB_ECMP_BOUNDARY: return NUM_ECMP_GROUPS;
      TB_NEXT_HOP: return NUM_NEXT_HOPS;
      TB_HOST_WAY: return TB_HOST_LINES;
      default: return 64;
    endcase
  endfunction

  // memory number reported in ECC_LAST
  function automatic bit [7:0] tb_memory_number(kl_tb_memory_e memory, int unsigned unit);
    case (memory)
      TB_DESCRIPTOR: return MEM_DESCRIPTOR;
      TB_ROOT_FENCE: return MEM_ROOT_FENCE;
      TB_ROOT_RUN: return MEM_ROOT_RUN;
      TB_DIRECT: return 8'(3 + unit);
      TB_WALK_FENCE: return memory_walk_fence(unit);
      TB_WALK_RUN: return memory_walk_run(unit);
      TB_WALK_LEAF: return memory_walk_leaf(unit);
      TB_ECMP_MEMBER: return MEM_ECMP_MEMBER;
      TB_ECMP_BOUNDARY: return MEM_ECMP_BOUNDARY;
      TB_NEXT_HOP: return MEM_NEXT_HOP;
      TB_HOST_WAY: return 8'(TB_MEM_HOST_WAY + unit);
      default: return MEM_COMMAND;
    endcase
  endfunction

  function automatic bit [ADDR_W-1:0] tb_mask(int unsigned length);
    if (length == 0) return '0;
    return ~(ADDR_W)'(0) << (ADDR_W - length);
  endfunction

  function automatic kl_tb_route_key_t tb_route_key(int unsigned length, bit [ADDR_W-1:0] prefix);
    return {LENGTH_W'(length), prefix & tb_mask(length)};
  endfunction

  // walk stage memory that holds a level
  function automatic int unsigned tb_level_stage(int unsigned level);
    return level > NUM_WALK_STAGES ? level - NUM_WALK_STAGES : level;
  endfunction

  `include "kl_tb_report.svh"
  `include "kl_tb_random.svh"
  `include "kl_tb_coverage.svh"
  `include "kl_tb_secded.svh"
  `include "kl_tb_route_table.svh"
  `include "kl_tb_result_tables.svh"
  `include "kl_tb_lookup_item.svh"
  `include "kl_tb_command.svh"
  `include "kl_tb_host_ways.svh"
  `include "kl_tb_image.svh"
  `include "kl_tb_walker.svh"
  `include "kl_tb_unit_audit.svh"
  `include "kl_tb_model.svh"
  `include "kl_tb_command_model.svh"
  `include "kl_tb_compiler.svh"
  `include "kl_tb_route_generator.svh"
  `include "kl_tb_lookup_agent.svh"
  `include "kl_tb_axil_agent.svh"
  `include "kl_tb_host_memory.svh"
  `include "kl_tb_command_loopback.svh"
  `include "kl_tb_command_agent.svh"
  `include "kl_tb_env.svh"
  `include "kl_tb_test.svh"
  `include "kl_tb_tests_lookup.svh"
  `include "kl_tb_tests_ipv6.svh"
  `include "kl_tb_tests_command.svh"
  `include "kl_tb_tests_churn.svh"
  `include "kl_tb_tests_ipv6_changes.svh"
  `include "kl_tb_tests_scrub.svh"
  `include "kl_tb_tests_host.svh"
  `include "kl_tb_tests_errors.svh"
  `include "kl_tb_tests_ecc.svh"
  `include "kl_tb_tests_reset.svh"
  `include "kl_tb_tests_corner.svh"
  `include "kl_tb_tests_update_errors.svh"
  `include "kl_tb_tests_nodes.svh"
  `include "kl_tb_tests_full.svh"
  `include "kl_tb_tests_bursts.svh"
  `include "kl_tb_tests_control.svh"

endpackage
