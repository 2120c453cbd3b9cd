class kl_tb_ecmp_group;

  bit [5:0] last_member;
  bit [7:0] boundary[ECMP_BOUNDARIES];
  bit [NEXT_HOP_W-1:0] next_hop[ECMP_MEMBERS];

  function kl_tb_ecmp_group copy();
    kl_tb_ecmp_group other;
    other = new();
    other.last_member = last_member;
    other.boundary = boundary;
    other.next_hop = next_hop;
    return other;
  endfunction

  static function bit [7:0] fold(bit [HASH_W-1:0] hash);
    return hash[15:8] ^ hash[7:0];
  endfunction

  function int unsigned member(bit [HASH_W-1:0] hash);
    int unsigned chosen;
    bit [7:0] h;
    h = fold(hash);
    chosen = 0;
    for (int unsigned i = 0; i < ECMP_BOUNDARIES; i++) begin
      if (i < last_member && boundary[i] <= h) chosen++;
    end
    return chosen;
  endfunction

endclass

class kl_tb_result_change;
  longint at;
  bit is_group;
  int unsigned index;
  action_e old_action;
  action_e new_action;
  kl_tb_ecmp_group old_group;
  kl_tb_ecmp_group new_group;
endclass

// next-hop actions and ecmp groups, which change by single writes and are not versioned
class kl_tb_result_tables;

  action_e action[int unsigned];
  kl_tb_ecmp_group group[int unsigned];
  kl_tb_result_change log[$];

  function void clear();
    action.delete();
    group.delete();
    log.delete();
  endfunction

  function action_e current_action(int unsigned index);
    return action.exists(index) ? action[index] : ACTION_DROP;
  endfunction

  function kl_tb_ecmp_group current_group(int unsigned index);
    kl_tb_ecmp_group empty;
    if (group.exists(index)) return group[index];
    empty = new();
    foreach (empty.boundary[i]) empty.boundary[i] = '0;
    foreach (empty.next_hop[i]) empty.next_hop[i] = '0;
    return empty;
  endfunction

  function void set_action(int unsigned index, action_e value, longint at);
    kl_tb_result_change change;
    change = new();
    change.at = at;
    change.index = index;
    change.old_action = current_action(index);
    change.new_action = value;
    log.push_back(change);
    action[index] = value;
  endfunction

  function void set_group(int unsigned index, kl_tb_ecmp_group value, longint at);
    kl_tb_result_change change;
    change = new();
    change.at = at;
    change.is_group = 1;
    change.index = index;
    change.old_group = current_group(index);
    change.new_group = value.copy();
    log.push_back(change);
    group[index] = value.copy();
  endfunction

  // value in force at an edge: undo the later changes
  function action_e action_at(int unsigned index, longint at);
    action_e value;
    value = current_action(index);
    for (int i = log.size() - 1; i >= 0; i--) begin
      if (log[i].at > at && !log[i].is_group && log[i].index == index) value = log[i].old_action;
    end
    return value;
  endfunction

  function kl_tb_ecmp_group group_at(int unsigned index, longint at);
    kl_tb_ecmp_group value;
    value = current_group(index);
    for (int i = log.size() - 1; i >= 0; i--) begin
      if (log[i].at > at && log[i].is_group && log[i].index == index) value = log[i].old_group;
    end
    return value;
  endfunction

  // edges at which a lookup between admission and response could have read a different value
  function void change_points(longint admitted, longint responded, ref longint points[$]);
    points.delete();
    points.push_back(admitted);
    foreach (log[i]) begin
      if (log[i].at > admitted && log[i].at <= responded) points.push_back(log[i].at);
    end
  endfunction

  function void prune(longint oldest);
    while (log.size() > 0 && log[0].at < oldest) void'(log.pop_front());
  endfunction

endclass
