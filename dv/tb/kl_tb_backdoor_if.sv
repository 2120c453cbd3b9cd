interface kl_tb_backdoor_if;
  import kl_pkg::*;

  localparam int unsigned RAW_W = 1408;

  // codeword line widths
  localparam int unsigned DESCRIPTOR_RAW_W = 1 * (64 + secded_check_w(64));
  localparam int unsigned ROOT_FENCE_RAW_W = 4 * (320 + secded_check_w(320));
  localparam int unsigned ROOT_RUN_RAW_W = 4 * (320 + secded_check_w(320));
  localparam int unsigned DIRECT_RAW_W = 1 * (48 + secded_check_w(48));
  localparam int unsigned WALK_FENCE_RAW_W = 4 * (128 + secded_check_w(128));
  localparam int unsigned WALK_RUN_RAW_W = 4 * (128 + secded_check_w(128));
  localparam int unsigned WALK_LEAF_RAW_W = 4 * (84 + secded_check_w(84));
  localparam int unsigned ECMP_MEMBER_RAW_W = 64 * (16 + secded_check_w(16));
  localparam int unsigned ECMP_BOUNDARY_RAW_W = 8 * (64 + secded_check_w(64));
  localparam int unsigned NEXT_HOP_RAW_W = 1 * (4 + secded_check_w(4));
  localparam int unsigned COMMAND_RAW_W = 8 * (32 + secded_check_w(32));

  function automatic logic [RAW_W-1:0] read_raw(int memory, int unit, int line);
    logic [RAW_W-1:0] value;
    value = '0;
    case (memory)
      0: value = RAW_W'(kl_tb_top.u_dut.u_root_stage.u_descriptor_ram.mem_r[line]);
      1: value = RAW_W'(kl_tb_top.u_dut.u_root_stage.u_root_fence_ram.mem_r[line]);
      2: value = RAW_W'(kl_tb_top.u_dut.u_root_stage.u_root_run_ram.mem_r[line]);
      6: value = RAW_W'(kl_tb_top.u_dut.u_result_stage.u_ecmp_member_ram.mem_r[line]);
      7: value = RAW_W'(kl_tb_top.u_dut.u_result_stage.u_ecmp_boundary_ram.mem_r[line]);
      8: value = RAW_W'(kl_tb_top.u_dut.u_result_stage.u_next_hop_ram.mem_r[line]);
      9: value = RAW_W'(kl_tb_top.u_dut.u_csr.u_command_ram.mem_r[line]);
      3: begin
        case (unit)
          0: value = RAW_W'(kl_tb_top.u_dut.u_root_stage.g_direct[0].u_direct_ram.mem_r[line]);
          1: value = RAW_W'(kl_tb_top.u_dut.u_root_stage.g_direct[1].u_direct_ram.mem_r[line]);
          2: value = RAW_W'(kl_tb_top.u_dut.u_root_stage.g_direct[2].u_direct_ram.mem_r[line]);
          3: value = RAW_W'(kl_tb_top.u_dut.u_root_stage.g_direct[3].u_direct_ram.mem_r[line]);
          default: ;
        endcase
      end
      4: begin
        case (unit)
          1: value = RAW_W'(kl_tb_top.u_dut.g_walk[0].u_walk_stage.u_fence_ram.mem_r[line]);
          2: value = RAW_W'(kl_tb_top.u_dut.g_walk[1].u_walk_stage.u_fence_ram.mem_r[line]);
          3: value = RAW_W'(kl_tb_top.u_dut.g_walk[2].u_walk_stage.u_fence_ram.mem_r[line]);
          4: value = RAW_W'(kl_tb_top.u_dut.g_walk[3].u_walk_stage.u_fence_ram.mem_r[line]);
          5: value = RAW_W'(kl_tb_top.u_dut.g_walk[4].u_walk_stage.u_fence_ram.mem_r[line]);
          6: value = RAW_W'(kl_tb_top.u_dut.g_walk[5].u_walk_stage.u_fence_ram.mem_r[line]);
          7: value = RAW_W'(kl_tb_top.u_dut.g_walk[6].u_walk_stage.u_fence_ram.mem_r[line]);
          8: value = RAW_W'(kl_tb_top.u_dut.g_walk[7].u_walk_stage.u_fence_ram.mem_r[line]);
          default: ;
        endcase
      end
      5: begin
        case (unit)
          1: value = RAW_W'(kl_tb_top.u_dut.g_walk[0].u_walk_stage.u_run_ram.mem_r[line]);
          2: value = RAW_W'(kl_tb_top.u_dut.g_walk[1].u_walk_stage.u_run_ram.mem_r[line]);
          3: value = RAW_W'(kl_tb_top.u_dut.g_walk[2].u_walk_stage.u_run_ram.mem_r[line]);
          4: value = RAW_W'(kl_tb_top.u_dut.g_walk[3].u_walk_stage.u_run_ram.mem_r[line]);
          5: value = RAW_W'(kl_tb_top.u_dut.g_walk[4].u_walk_stage.u_run_ram.mem_r[line]);
          6: value = RAW_W'(kl_tb_top.u_dut.g_walk[5].u_walk_stage.u_run_ram.mem_r[line]);
          7: value = RAW_W'(kl_tb_top.u_dut.g_walk[6].u_walk_stage.u_run_ram.mem_r[line]);
          8: value = RAW_W'(kl_tb_top.u_dut.g_walk[7].u_walk_stage.u_run_ram.mem_r[line]);
          default: ;
        endcase
      end
      10: begin
        case (unit)
          1: value = RAW_W'(kl_tb_top.u_dut.g_walk[0].u_walk_stage.u_leaf_ram.mem_r[line]);
          2: value = RAW_W'(kl_tb_top.u_dut.g_walk[1].u_walk_stage.u_leaf_ram.mem_r[line]);
          3: value = RAW_W'(kl_tb_top.u_dut.g_walk[2].u_walk_stage.u_leaf_ram.mem_r[line]);
          4: value = RAW_W'(kl_tb_top.u_dut.g_walk[3].u_walk_stage.u_leaf_ram.mem_r[line]);
          5: value = RAW_W'(kl_tb_top.u_dut.g_walk[4].u_walk_stage.u_leaf_ram.mem_r[line]);
          6: value = RAW_W'(kl_tb_top.u_dut.g_walk[5].u_walk_stage.u_leaf_ram.mem_r[line]);
          7: value = RAW_W'(kl_tb_top.u_dut.g_walk[6].u_walk_stage.u_leaf_ram.mem_r[line]);
          8: value = RAW_W'(kl_tb_top.u_dut.g_walk[7].u_walk_stage.u_leaf_ram.mem_r[line]);
          default: ;
        endcase
      end
      default: ;
    endcase
    return value;
  endfunction

  function automatic void write_raw(int memory, int unit, int line, logic [RAW_W-1:0] value);
    case (memory)
      0: kl_tb_top.u_dut.u_root_stage.u_descriptor_ram.mem_r[line] = value[DESCRIPTOR_RAW_W-1:0];
      1: kl_tb_top.u_dut.u_root_stage.u_root_fence_ram.mem_r[line] = value[ROOT_FENCE_RAW_W-1:0];
      2: kl_tb_top.u_dut.u_root_stage.u_root_run_ram.mem_r[line] = value[ROOT_RUN_RAW_W-1:0];
      6:
      kl_tb_top.u_dut.u_result_stage.u_ecmp_member_ram.mem_r[line] = value[ECMP_MEMBER_RAW_W-1:0];
      7:
      kl_tb_top.u_dut.u_result_stage.u_ecmp_boundary_ram.mem_r[line] = value[ECMP_BOUNDARY_RAW_W-1:0];
      8: kl_tb_top.u_dut.u_result_stage.u_next_hop_ram.mem_r[line] = value[NEXT_HOP_RAW_W-1:0];
      9: kl_tb_top.u_dut.u_csr.u_command_ram.mem_r[line] = value[COMMAND_RAW_W-1:0];
      3: begin
        case (unit)
          0:
          kl_tb_top.u_dut.u_root_stage.g_direct[0].u_direct_ram.mem_r[line] = value[DIRECT_RAW_W-1:0];
          1:
          kl_tb_top.u_dut.u_root_stage.g_direct[1].u_direct_ram.mem_r[line] = value[DIRECT_RAW_W-1:0];
          2:
          kl_tb_top.u_dut.u_root_stage.g_direct[2].u_direct_ram.mem_r[line] = value[DIRECT_RAW_W-1:0];
          3:
          kl_tb_top.u_dut.u_root_stage.g_direct[3].u_direct_ram.mem_r[line] = value[DIRECT_RAW_W-1:0];
          default: ;
        endcase
      end
      4: begin
        case (unit)
          1:
          kl_tb_top.u_dut.g_walk[0].u_walk_stage.u_fence_ram.mem_r[line] = value[WALK_FENCE_RAW_W-1:0];
          2:
          kl_tb_top.u_dut.g_walk[1].u_walk_stage.u_fence_ram.mem_r[line] = value[WALK_FENCE_RAW_W-1:0];
          3:
          kl_tb_top.u_dut.g_walk[2].u_walk_stage.u_fence_ram.mem_r[line] = value[WALK_FENCE_RAW_W-1:0];
          4:
          kl_tb_top.u_dut.g_walk[3].u_walk_stage.u_fence_ram.mem_r[line] = value[WALK_FENCE_RAW_W-1:0];
          5:
          kl_tb_top.u_dut.g_walk[4].u_walk_stage.u_fence_ram.mem_r[line] = value[WALK_FENCE_RAW_W-1:0];
          6:
          kl_tb_top.u_dut.g_walk[5].u_walk_stage.u_fence_ram.mem_r[line] = value[WALK_FENCE_RAW_W-1:0];
          7:
          kl_tb_top.u_dut.g_walk[6].u_walk_stage.u_fence_ram.mem_r[line] = value[WALK_FENCE_RAW_W-1:0];
          8:
          kl_tb_top.u_dut.g_walk[7].u_walk_stage.u_fence_ram.mem_r[line] = value[WALK_FENCE_RAW_W-1:0];
          default: ;
        endcase
      end
      5: begin
        case (unit)
          1:
          kl_tb_top.u_dut.g_walk[0].u_walk_stage.u_run_ram.mem_r[line] = value[WALK_RUN_RAW_W-1:0];
          2:
          kl_tb_top.u_dut.g_walk[1].u_walk_stage.u_run_ram.mem_r[line] = value[WALK_RUN_RAW_W-1:0];
          3:
          kl_tb_top.u_dut.g_walk[2].u_walk_stage.u_run_ram.mem_r[line] = value[WALK_RUN_RAW_W-1:0];
          4:
          kl_tb_top.u_dut.g_walk[3].u_walk_stage.u_run_ram.mem_r[line] = value[WALK_RUN_RAW_W-1:0];
          5:
          kl_tb_top.u_dut.g_walk[4].u_walk_stage.u_run_ram.mem_r[line] = value[WALK_RUN_RAW_W-1:0];
          6:
          kl_tb_top.u_dut.g_walk[5].u_walk_stage.u_run_ram.mem_r[line] = value[WALK_RUN_RAW_W-1:0];
          7:
          kl_tb_top.u_dut.g_walk[6].u_walk_stage.u_run_ram.mem_r[line] = value[WALK_RUN_RAW_W-1:0];
          8:
          kl_tb_top.u_dut.g_walk[7].u_walk_stage.u_run_ram.mem_r[line] = value[WALK_RUN_RAW_W-1:0];
          default: ;
        endcase
      end
      10: begin
        case (unit)
          1:
          kl_tb_top.u_dut.g_walk[0].u_walk_stage.u_leaf_ram.mem_r[line] = value[WALK_LEAF_RAW_W-1:0];
          2:
          kl_tb_top.u_dut.g_walk[1].u_walk_stage.u_leaf_ram.mem_r[line] = value[WALK_LEAF_RAW_W-1:0];
          3:
          kl_tb_top.u_dut.g_walk[2].u_walk_stage.u_leaf_ram.mem_r[line] = value[WALK_LEAF_RAW_W-1:0];
          4:
          kl_tb_top.u_dut.g_walk[3].u_walk_stage.u_leaf_ram.mem_r[line] = value[WALK_LEAF_RAW_W-1:0];
          5:
          kl_tb_top.u_dut.g_walk[4].u_walk_stage.u_leaf_ram.mem_r[line] = value[WALK_LEAF_RAW_W-1:0];
          6:
          kl_tb_top.u_dut.g_walk[5].u_walk_stage.u_leaf_ram.mem_r[line] = value[WALK_LEAF_RAW_W-1:0];
          7:
          kl_tb_top.u_dut.g_walk[6].u_walk_stage.u_leaf_ram.mem_r[line] = value[WALK_LEAF_RAW_W-1:0];
          8:
          kl_tb_top.u_dut.g_walk[7].u_walk_stage.u_leaf_ram.mem_r[line] = value[WALK_LEAF_RAW_W-1:0];
          default: ;
        endcase
      end
      default: ;
    endcase
  endfunction

  function automatic bit bank(int vrf);
    return kl_tb_top.u_dut.u_root_stage.bank_select_r[vrf];
  endfunction

  // the flip lands in this time step, between two clock edges
  function automatic void flip(int vrf);
    kl_tb_top.u_dut.u_root_stage.bank_select_r[vrf] <= !kl_tb_top.u_dut.u_root_stage.bank_select_r[vrf];
  endfunction

  // update side at rest: no change context busy, the publisher idle and no free offered
  function automatic bit update_idle();
    return kl_tb_top.u_dut.context_busy == '0 && kl_tb_top.u_dut.publisher_idle &&
        !kl_tb_top.u_dut.alloc_free_valid;
  endfunction

  function automatic int unsigned busy_contexts();
    return $countones(kl_tb_top.u_dut.context_busy);
  endfunction

  // the root publisher's overlay drain between its capture and its publication
  function automatic bit drain_open();
    return kl_tb_top.u_dut.u_root_publisher.u_drain.state_r != '0;
  endfunction

  // entries of a direct root that hold a leaf or a child, as the drain counts them
  function automatic int unsigned direct_used(int root);
    return kl_tb_top.u_dut.u_root_publisher.u_drain.used_r[root];
  endfunction

  // transaction chains of the publisher, chain c at lines c * CHAIN_DEPTH upwards
  localparam int unsigned CHAINS = 4;
  localparam int unsigned CHAIN_DEPTH = 256;
  localparam int unsigned CHAIN_ENTRY_W = kl_update_pkg::CLASS_W + kl_update_pkg::UNIT_W;

  function automatic bit chain_open(int chain);
    return kl_tb_top.u_dut.u_root_publisher.u_chain.open_r[chain];
  endfunction

  function automatic int unsigned chain_head(int chain);
    return int'(kl_tb_top.u_dut.u_root_publisher.u_chain.head_r[chain]);
  endfunction

  function automatic int unsigned chain_level(int chain);
    return int'(kl_tb_top.u_dut.u_root_publisher.u_chain.level_r[chain]);
  endfunction

  // {class, unit}, the data bits of the entry's codeword
  function automatic logic [CHAIN_ENTRY_W-1:0] chain_entry(int line);
    return CHAIN_ENTRY_W'(kl_tb_top.u_dut.u_root_publisher.u_chain.u_chain_ram.mem_r[line]);
  endfunction

  // change contexts: the control state and the unit lists, the unlinked list when unlinked is set
  localparam int unsigned LIST_ENTRY_W = kl_update_pkg::CLASS_W + kl_update_pkg::UNIT_W;
  localparam int unsigned LIST_RAW_W = LIST_ENTRY_W + secded_check_w(LIST_ENTRY_W);

  function automatic int unsigned change_state(int index);
    case (index)
      0: return int'(kl_tb_top.u_dut.u_change_engine.g_context[0].u_context.u_control.state_r);
      1: return int'(kl_tb_top.u_dut.u_change_engine.g_context[1].u_context.u_control.state_r);
      2: return int'(kl_tb_top.u_dut.u_change_engine.g_context[2].u_context.u_control.state_r);
      3: return int'(kl_tb_top.u_dut.u_change_engine.g_context[3].u_context.u_control.state_r);
      4: return int'(kl_tb_top.u_dut.u_change_engine.g_context[4].u_context.u_control.state_r);
      5: return int'(kl_tb_top.u_dut.u_change_engine.g_context[5].u_context.u_control.state_r);
      6: return int'(kl_tb_top.u_dut.u_change_engine.g_context[6].u_context.u_control.state_r);
      7: return int'(kl_tb_top.u_dut.u_change_engine.g_context[7].u_context.u_control.state_r);
      default: return 0;
    endcase
  endfunction

  function automatic logic [LIST_RAW_W-1:0] list_raw(int index, bit unlinked, int entry);
    case (index)
      0: return unlinked ? kl_tb_top.u_dut.u_change_engine.g_context[0].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] :
          kl_tb_top.u_dut.u_change_engine.g_context[0].u_context.u_lists.u_created.u_ram.mem_r[entry];
      1: return unlinked ? kl_tb_top.u_dut.u_change_engine.g_context[1].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] :
          kl_tb_top.u_dut.u_change_engine.g_context[1].u_context.u_lists.u_created.u_ram.mem_r[entry];
      2: return unlinked ? kl_tb_top.u_dut.u_change_engine.g_context[2].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] :
          kl_tb_top.u_dut.u_change_engine.g_context[2].u_context.u_lists.u_created.u_ram.mem_r[entry];
      3: return unlinked ? kl_tb_top.u_dut.u_change_engine.g_context[3].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] :
          kl_tb_top.u_dut.u_change_engine.g_context[3].u_context.u_lists.u_created.u_ram.mem_r[entry];
      4: return unlinked ? kl_tb_top.u_dut.u_change_engine.g_context[4].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] :
          kl_tb_top.u_dut.u_change_engine.g_context[4].u_context.u_lists.u_created.u_ram.mem_r[entry];
      5: return unlinked ? kl_tb_top.u_dut.u_change_engine.g_context[5].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] :
          kl_tb_top.u_dut.u_change_engine.g_context[5].u_context.u_lists.u_created.u_ram.mem_r[entry];
      6: return unlinked ? kl_tb_top.u_dut.u_change_engine.g_context[6].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] :
          kl_tb_top.u_dut.u_change_engine.g_context[6].u_context.u_lists.u_created.u_ram.mem_r[entry];
      7: return unlinked ? kl_tb_top.u_dut.u_change_engine.g_context[7].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] :
          kl_tb_top.u_dut.u_change_engine.g_context[7].u_context.u_lists.u_created.u_ram.mem_r[entry];
      default: return '0;
    endcase
  endfunction

  function automatic void list_write_raw(int index, bit unlinked, int entry,
                                         logic [LIST_RAW_W-1:0] value);
    case (index)
      0: begin
        if (unlinked) kl_tb_top.u_dut.u_change_engine.g_context[0].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] = value;
        else kl_tb_top.u_dut.u_change_engine.g_context[0].u_context.u_lists.u_created.u_ram.mem_r[entry] = value;
      end
      1: begin
        if (unlinked) kl_tb_top.u_dut.u_change_engine.g_context[1].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] = value;
        else kl_tb_top.u_dut.u_change_engine.g_context[1].u_context.u_lists.u_created.u_ram.mem_r[entry] = value;
      end
      2: begin
        if (unlinked) kl_tb_top.u_dut.u_change_engine.g_context[2].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] = value;
        else kl_tb_top.u_dut.u_change_engine.g_context[2].u_context.u_lists.u_created.u_ram.mem_r[entry] = value;
      end
      3: begin
        if (unlinked) kl_tb_top.u_dut.u_change_engine.g_context[3].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] = value;
        else kl_tb_top.u_dut.u_change_engine.g_context[3].u_context.u_lists.u_created.u_ram.mem_r[entry] = value;
      end
      4: begin
        if (unlinked) kl_tb_top.u_dut.u_change_engine.g_context[4].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] = value;
        else kl_tb_top.u_dut.u_change_engine.g_context[4].u_context.u_lists.u_created.u_ram.mem_r[entry] = value;
      end
      5: begin
        if (unlinked) kl_tb_top.u_dut.u_change_engine.g_context[5].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] = value;
        else kl_tb_top.u_dut.u_change_engine.g_context[5].u_context.u_lists.u_created.u_ram.mem_r[entry] = value;
      end
      6: begin
        if (unlinked) kl_tb_top.u_dut.u_change_engine.g_context[6].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] = value;
        else kl_tb_top.u_dut.u_change_engine.g_context[6].u_context.u_lists.u_created.u_ram.mem_r[entry] = value;
      end
      7: begin
        if (unlinked) kl_tb_top.u_dut.u_change_engine.g_context[7].u_context.u_lists.u_unlinked.u_ram.mem_r[entry] = value;
        else kl_tb_top.u_dut.u_change_engine.g_context[7].u_context.u_lists.u_created.u_ram.mem_r[entry] = value;
      end
      default: ;
    endcase
  endfunction

  function automatic int unsigned list_count(int index, bit unlinked);
    case (index)
      0: return unlinked ? int'(kl_tb_top.u_dut.u_change_engine.g_context[0].u_context.u_lists.u_unlinked.count_r) :
          int'(kl_tb_top.u_dut.u_change_engine.g_context[0].u_context.u_lists.u_created.count_r);
      1: return unlinked ? int'(kl_tb_top.u_dut.u_change_engine.g_context[1].u_context.u_lists.u_unlinked.count_r) :
          int'(kl_tb_top.u_dut.u_change_engine.g_context[1].u_context.u_lists.u_created.count_r);
      2: return unlinked ? int'(kl_tb_top.u_dut.u_change_engine.g_context[2].u_context.u_lists.u_unlinked.count_r) :
          int'(kl_tb_top.u_dut.u_change_engine.g_context[2].u_context.u_lists.u_created.count_r);
      3: return unlinked ? int'(kl_tb_top.u_dut.u_change_engine.g_context[3].u_context.u_lists.u_unlinked.count_r) :
          int'(kl_tb_top.u_dut.u_change_engine.g_context[3].u_context.u_lists.u_created.count_r);
      4: return unlinked ? int'(kl_tb_top.u_dut.u_change_engine.g_context[4].u_context.u_lists.u_unlinked.count_r) :
          int'(kl_tb_top.u_dut.u_change_engine.g_context[4].u_context.u_lists.u_created.count_r);
      5: return unlinked ? int'(kl_tb_top.u_dut.u_change_engine.g_context[5].u_context.u_lists.u_unlinked.count_r) :
          int'(kl_tb_top.u_dut.u_change_engine.g_context[5].u_context.u_lists.u_created.count_r);
      6: return unlinked ? int'(kl_tb_top.u_dut.u_change_engine.g_context[6].u_context.u_lists.u_unlinked.count_r) :
          int'(kl_tb_top.u_dut.u_change_engine.g_context[6].u_context.u_lists.u_created.count_r);
      7: return unlinked ? int'(kl_tb_top.u_dut.u_change_engine.g_context[7].u_context.u_lists.u_unlinked.count_r) :
          int'(kl_tb_top.u_dut.u_change_engine.g_context[7].u_context.u_lists.u_created.count_r);
      default: return 0;
    endcase
  endfunction

  // scrubber passes, timed in cycles in which the scrubber may run
  int unsigned scrub_passes;
  int unsigned scrub_pass_cycles;
  int unsigned scrub_running_cycles;

  always @(posedge kl_tb_top.clk) begin
    if (!kl_tb_top.u_dut.i_rst_n) begin
      scrub_passes = 0;
      scrub_pass_cycles = 0;
      scrub_running_cycles = 0;
    end else if (kl_tb_top.u_dut.u_scrubber.pass_end) begin
      scrub_passes++;
      scrub_pass_cycles = scrub_running_cycles + 1;
      scrub_running_cycles = 0;
    end else if (kl_tb_top.u_dut.scrub_enable && kl_tb_top.u_dut.init_done) begin
      scrub_running_cycles++;
    end
  end

  // Update-port requests, their slots and the flips, cycle by cycle while slot_trace_on is set.
  // An entry is {cycle, kind, lane or port, member mask, ready or port}.
  bit slot_trace_on;
  longint slot_trace_cycle;
  longint slot_trace[$];
  int unsigned scrub_writebacks;

  function automatic void trace_issue(int lane, logic [7:0] valid, logic [2:0] port, logic write);
    if (valid != '0 && port != 3'(kl_slot_pkg::SLOT_PORT_SCRUB))
      slot_trace.push_back({slot_trace_cycle[39:0], 4'd1, 4'(lane), valid, 5'(port)});
    if (valid != '0 && port == 3'(kl_slot_pkg::SLOT_PORT_SCRUB) && write) scrub_writebacks++;
  endfunction

  always @(posedge kl_tb_top.clk) begin
    if (slot_trace_on && kl_tb_top.u_dut.i_rst_n) begin
      for (int p = 0; p < int'(kl_slot_pkg::SLOT_PORT_SCRUB); p++) begin
        if (kl_tb_top.u_dut.slot_req_valid[p])
          slot_trace.push_back({slot_trace_cycle[39:0], 4'd0, 4'(p), 8'd0,
                                5'(kl_tb_top.u_dut.slot_req_ready[p])});
      end
      trace_issue(0, 8'(kl_tb_top.u_dut.u_slot_scheduler.g_fence_lane[0].u_lane.slot_valid_r),
                  kl_tb_top.u_dut.u_slot_scheduler.g_fence_lane[0].u_lane.slot_port_r,
                  kl_tb_top.u_dut.u_slot_scheduler.g_fence_lane[0].u_lane.slot_write_r);
      trace_issue(1, 8'(kl_tb_top.u_dut.u_slot_scheduler.g_fence_lane[1].u_lane.slot_valid_r),
                  kl_tb_top.u_dut.u_slot_scheduler.g_fence_lane[1].u_lane.slot_port_r,
                  kl_tb_top.u_dut.u_slot_scheduler.g_fence_lane[1].u_lane.slot_write_r);
      trace_issue(2, 8'(kl_tb_top.u_dut.u_slot_scheduler.g_run_lane[0].u_lane.slot_valid_r),
                  kl_tb_top.u_dut.u_slot_scheduler.g_run_lane[0].u_lane.slot_port_r,
                  kl_tb_top.u_dut.u_slot_scheduler.g_run_lane[0].u_lane.slot_write_r);
      trace_issue(3, 8'(kl_tb_top.u_dut.u_slot_scheduler.g_run_lane[1].u_lane.slot_valid_r),
                  kl_tb_top.u_dut.u_slot_scheduler.g_run_lane[1].u_lane.slot_port_r,
                  kl_tb_top.u_dut.u_slot_scheduler.g_run_lane[1].u_lane.slot_write_r);
      trace_issue(4, 8'(kl_tb_top.u_dut.u_slot_scheduler.u_wide_lane.slot_valid_r),
                  kl_tb_top.u_dut.u_slot_scheduler.u_wide_lane.slot_port_r,
                  kl_tb_top.u_dut.u_slot_scheduler.u_wide_lane.slot_write_r);
      if (kl_tb_top.u_dut.flip_valid)
        slot_trace.push_back({slot_trace_cycle[39:0], 4'd2, 4'd0, 8'd0, 5'd0});
      slot_trace_cycle++;
    end
  end

endinterface
