// one VRF as the host configured it: both families' route sets and the VRF settings
class kl_tb_route_table;

  bit enabled;
  action_e miss_action = ACTION_DROP;
  bit direct;
  int unsigned direct_index;
  kl_tb_result_t routes[2][kl_tb_route_key_t];

  // families configured apart, as commands do
  bit split_families;
  bit family_enabled[2];
  action_e family_miss[2];

  function bit enabled_for(bit family);
    return split_families ? family_enabled[family] : enabled;
  endfunction

  function action_e miss_for(bit family);
    return split_families ? family_miss[family] : miss_action;
  endfunction

  function kl_tb_route_table copy();
    kl_tb_route_table other;
    other = new();
    other.enabled = enabled;
    other.miss_action = miss_action;
    other.direct = direct;
    other.direct_index = direct_index;
    other.routes = routes;
    other.split_families = split_families;
    other.family_enabled = family_enabled;
    other.family_miss = family_miss;
    return other;
  endfunction

  static function int unsigned max_length(bit family);
    return family ? 128 : 32;
  endfunction

  function void add(bit family, int unsigned length, bit [ADDR_W-1:0] prefix,
                    kl_tb_result_t result);
    routes[family][tb_route_key(length, prefix)] = result;
  endfunction

  function void remove(bit family, int unsigned length, bit [ADDR_W-1:0] prefix);
    routes[family].delete(tb_route_key(length, prefix));
  endfunction

  function bit present(bit family, int unsigned length, bit [ADDR_W-1:0] prefix);
    return routes[family].exists(tb_route_key(length, prefix));
  endfunction

  // longest match
  function bit lookup(bit family, bit [ADDR_W-1:0] address, output kl_tb_result_t result,
                      output int unsigned length);
    kl_tb_route_key_t key;
    result = '0;
    length = 0;
    for (int l = int'(max_length(family)); l >= 0; l--) begin
      key = tb_route_key(l, address);
      if (routes[family].exists(key)) begin
        result = routes[family][key];
        length = l;
        return 1;
      end
    end
    return 0;
  endfunction

  function int unsigned size(bit family);
    return routes[family].num();
  endfunction

endclass
