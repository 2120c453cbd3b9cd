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
  longint number;
  longint opened;
  longint certain;
  int unsigned seq;
  bit is_group;
  int unsigned index;
  action_e old_action;
  action_e new_action;
  kl_tb_ecmp_group old_group;
  kl_tb_ecmp_group new_group;
endclass

// Next-hop actions and ECMP groups, which change by single writes and are not versioned. Writes
// take effect in the order they are logged, each at some edge between its opening and the edge at
// which it is certain, so the tables at any edge hold the first k writes for some k, and k never
// decreases. A backdoor write opens and is certain at the same edge. A write made by a command
// carries the command's sequence number (0 otherwise).
class kl_tb_result_tables;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  action_e action[int unsigned];
  kl_tb_ecmp_group group[int unsigned];
  kl_tb_result_change log[$];
  longint logged;

  function void clear();
    action.delete();
    group.delete();
    log.delete();
    logged = 0;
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

  local function kl_tb_result_change append(longint opened, longint certain, int unsigned seq);
    kl_tb_result_change change;
    change = new();
    change.number = logged++;
    change.opened = opened;
    change.certain = certain;
    change.seq = seq;
    log.push_back(change);
    return change;
  endfunction

  function kl_tb_result_change set_action(int unsigned index, action_e value, longint at,
                                          longint certain = -1, int unsigned seq = 0);
    kl_tb_result_change change;
    change = append(at, certain < 0 ? at : certain, seq);
    change.index = index;
    change.old_action = current_action(index);
    change.new_action = value;
    action[index] = value;
    return change;
  endfunction

  function kl_tb_result_change set_group(int unsigned index, kl_tb_ecmp_group value, longint at,
                                         longint certain = -1, int unsigned seq = 0);
    kl_tb_result_change change;
    change = append(at, certain < 0 ? at : certain, seq);
    change.is_group = 1;
    change.index = index;
    change.old_group = current_group(index);
    change.new_group = value.copy();
    group[index] = value.copy();
    return change;
  endfunction

  // value with the first k writes applied: undo the later ones
  function action_e action_at(int unsigned index, longint k);
    action_e value;
    value = current_action(index);
    for (int i = log.size() - 1; i >= 0; i--) begin
      if (log[i].number < k) break;
      if (!log[i].is_group && log[i].index == index) value = log[i].old_action;
    end
    return value;
  endfunction

  function kl_tb_ecmp_group group_at(int unsigned index, longint k);
    kl_tb_ecmp_group value;
    value = current_group(index);
    for (int i = log.size() - 1; i >= 0; i--) begin
      if (log[i].number < k) break;
      if (log[i].is_group && log[i].index == index) value = log[i].old_group;
    end
    return value;
  endfunction

  // writes applied for certain by an edge
  function longint applied_by(longint at);
    longint k;
    k = logged - log.size();
    foreach (log[i]) begin
      if (log[i].certain > at) break;
      k = log[i].number + 1;
    end
    return k;
  endfunction

  // writes that may have been applied by an edge
  function longint opened_by(longint at);
    longint k;
    k = logged - log.size();
    foreach (log[i]) begin
      if (log[i].opened > at) break;
      k = log[i].number + 1;
    end
    return k;
  endfunction

  // the write with number k - 1, if still logged
  function kl_tb_result_change entry(longint number);
    longint first;
    int position;
    first = logged - log.size();
    if (number < first || number >= logged) return null;
    position = int'(number - first);
    return log[position];
  endfunction

  // writes of commands earlier than sequence number seq
  function longint before_seq(int unsigned seq);
    longint k;
    k = logged - log.size();
    foreach (log[i]) if (log[i].seq != 0 && log[i].seq < seq) k = log[i].number + 1;
    return k;
  endfunction

  function void prune(longint oldest);
    while (log.size() > 0 && log[0].certain < oldest) void'(log.pop_front());
  endfunction

endclass
