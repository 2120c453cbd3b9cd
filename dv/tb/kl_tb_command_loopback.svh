typedef class kl_tb_env;

// The testbench's own check of its command flow (+CMD_LOOPBACK): commands are not pushed to the
// block but carried out here through the backdoor, in command order, each published at a random
// edge after its push and completed later, with the status the command model expects. A test that
// fails in this mode has a fault in the testbench, not in the block.
class kl_tb_command_loopback;

  kl_tb_env env;
  kl_tb_command queue[$];
  kl_tb_route_table tables[int unsigned];
  kl_tb_route_table staged[int unsigned];
  int unsigned delay_max = 200;
  int unsigned executed;
  longint last_flip;

  function new(kl_tb_env env);
    this.env = env;
  endfunction

  function void reset();
    queue.delete();
    tables.delete();
    staged.delete();
  endfunction

  local function kl_tb_route_table table_of(int unsigned vrf);
    kl_tb_route_table created;
    if (tables.exists(vrf)) return tables[vrf];
    created = new();
    created.split_families = 1;
    created.family_enabled = '{0, 0};
    created.family_miss = '{ACTION_DROP, ACTION_DROP};
    tables[vrf] = created;
    return created;
  endfunction

  task run();
    kl_tb_command command;
    forever begin
      while (queue.size() == 0) env.wait_cycles(1);
      command = queue.pop_front();
      env.wait_cycles(kl_tb_random::range(1, int'(delay_max)));
      execute(command);
      env.wait_cycles(kl_tb_random::range(0, 40));
      env.commands.complete(command, command.expected, env.cycle);
      executed++;
    end
  endtask

  local task execute(kl_tb_command command);
    kl_tb_route_table target;
    kl_tb_route_table working;
    longint at;
    if (command.expected != STATUS_OK) return;

    // a result write waits until lookups admitted before the last flip have read their results
    if (command.is_result()) while (env.cycle < last_flip + LOOKUP_LATENCY + 4) env.wait_cycles(1);
    case (command.opcode)
      OP_ROUTE_ADD, OP_ROUTE_MODIFY, OP_ROUTE_DELETE: begin
        working = staged.exists(command.vrf) ? staged[command.vrf] : table_of(command.vrf);
        if (command.opcode == OP_ROUTE_DELETE)
          working.remove(command.family, command.length, command.address);
        else working.add(command.family, command.length, command.address, command.result);
        if (!staged.exists(command.vrf))
          env.publish_images(command.vrf, working, working.direct && kl_tb_random::chance(20), at);
        last_flip = at;
      end
      OP_VRF_CONFIGURE: begin
        target = table_of(command.vrf);
        target.family_enabled[command.family] = command.operand_lo[0];
        target.family_miss[command.family] = action_e'(command.operand_lo[5:4]);
        target.direct = command.operand_lo[1];
        target.direct_index = command.operand_lo[3:2];
        env.publish_images(command.vrf, target, 0, at);
        last_flip = at;
      end
      OP_TXN_BEGIN: staged[command.vrf] = table_of(command.vrf).copy();
      OP_TXN_COMMIT: begin
        tables[command.vrf] = staged[command.vrf];
        staged.delete(command.vrf);
        env.publish_images(command.vrf, tables[command.vrf], 0, at);
        last_flip = at;
      end
      OP_NEXT_HOP_WRITE:
      env.write_next_hop_image(command.operand_lo[15:0], command.change.new_action);
      default: if (command.change != null) env.write_group_image(command.change.index,
                                                                 command.change.new_group);
    endcase
  endtask

endclass
