// random route sets and lookup keys
class kl_tb_route_generator;

  int unsigned next_hop_low = 1;
  int unsigned next_hop_high = 2000;
  int unsigned group_low = 1;
  int unsigned group_high = 0;
  int unsigned group_percent = 0;

  function kl_tb_result_t result();
    if (group_high >= group_low && kl_tb_random::chance(group_percent))
      return {1'b1, NEXT_HOP_W'(kl_tb_random::range(int'(group_low), int'(group_high)))};
    return {1'b0, NEXT_HOP_W'(kl_tb_random::range(int'(next_hop_low), int'(next_hop_high)))};
  endfunction

  // the reference paper's mix: 56% /24, 13% /16, 8% /23, the rest spread
  static function int unsigned ipv4_length();
    int unsigned roll;
    roll = kl_tb_random::below(100);
    if (roll < 56) return 24;
    if (roll < 69) return 16;
    if (roll < 77) return 23;
    if (roll < 80) return kl_tb_random::range(8, 15);
    if (roll < 90) return kl_tb_random::range(17, 22);
    return kl_tb_random::range(25, 32);
  endfunction

  // routes under a few /16s, as a compact root needs; an empty pool spreads them everywhere
  function void ipv4_routes(kl_tb_route_table route_set, int unsigned count, bit [15:0] pool[$]);
    int unsigned length;
    bit [ADDR_W-1:0] address;
    int unsigned added;
    int unsigned tries;
    added = 0;
    tries = 0;
    while (added < count && tries < 20 * count) begin
      tries++;
      length  = ipv4_length();
      address = kl_tb_random::bits128();
      if (pool.size() > 0) begin
        address[127:112] = pool[kl_tb_random::below(pool.size())];
        // few short prefixes, so the root stays small
        if (length < 16 && !kl_tb_random::chance(10)) length = 16;
      end
      if (route_set.present(FAMILY_IPV4, length, address)) continue;
      route_set.add(FAMILY_IPV4, length, address, result());
      added++;
    end
  endfunction

  // IPv6 prefixes of one pass (17 to 80 bits) under a few /16s, typical lengths weighted
  function void ipv6_routes(kl_tb_route_table route_set, int unsigned count, bit [15:0] pool[$]);
    int unsigned length;
    int unsigned roll;
    bit [ADDR_W-1:0] address;
    int unsigned added;
    int unsigned tries;
    added = 0;
    tries = 0;
    while (added < count && tries < 20 * count) begin
      tries++;
      roll = kl_tb_random::below(100);
      if (roll < 30) length = 48;
      else if (roll < 45) length = 32;
      else if (roll < 60) length = 64;
      else if (roll < 70) length = 56;
      else if (roll < 78) length = 80;
      else length = kl_tb_random::range(17, 80);
      address = kl_tb_random::bits128();
      address[127:112] = pool[kl_tb_random::below(pool.size())];
      // share upper bits so clusters hold several prefixes
      address[111:96] = 16'(kl_tb_random::below(8));
      if (route_set.present(FAMILY_IPV6, length, address)) continue;
      route_set.add(FAMILY_IPV6, length, address, result());
      added++;
    end
  endfunction

  // IPv6 prefixes past /80, which take the second pass, under a few /64s; some of the first
  // pass and a share of /127 and /128
  function void ipv6_deep_routes(kl_tb_route_table route_set, int unsigned count,
                                 bit [15:0] pool[$]);
    int unsigned length;
    int unsigned roll;
    bit [ADDR_W-1:0] address;
    int unsigned added;
    int unsigned tries;
    added = 0;
    tries = 0;
    while (added < count && tries < 20 * count) begin
      tries++;
      roll = kl_tb_random::below(100);
      if (roll < 25) length = 128;
      else if (roll < 35) length = 127;
      else if (roll < 50) length = 96;
      else if (roll < 58) length = 112;
      else if (roll < 66) length = 81;
      else if (roll < 72) length = 80;
      else if (roll < 76) length = 64;
      else length = kl_tb_random::range(81, 128);
      address = kl_tb_random::bits128();
      address[127:112] = pool[kl_tb_random::below(pool.size())];
      address[111:64] = 48'(kl_tb_random::below(6));
      address[63:48] = 16'(kl_tb_random::below(4));
      if (kl_tb_random::chance(50)) address[47:16] = 32'(kl_tb_random::below(4));
      if (route_set.present(FAMILY_IPV6, length, address)) continue;
      route_set.add(FAMILY_IPV6, length, address, result());
      added++;
    end
  endfunction

  static function void make_pool(int unsigned size, ref bit [15:0] pool[$]);
    bit [15:0] value;
    pool.delete();
    while (pool.size() < size) begin
      value = 16'(kl_tb_random::below(65536));
      if (!(value inside {pool})) pool.push_back(value);
    end
  endfunction

endclass

// lookup keys, mostly inside installed prefixes of the newest table
class kl_tb_lookup_generator;

  int unsigned vrfs[$];
  kl_tb_route_key_t keys[int unsigned][$];
  kl_tb_route_key_t keys6[int unsigned][$];
  int unsigned random_percent = 15;
  int unsigned edge_percent = 20;
  int unsigned ipv6_percent = 0;

  function void refresh(int unsigned vrf, kl_tb_route_table route_set);
    keys[vrf].delete();
    keys6[vrf].delete();
    foreach (route_set.routes[FAMILY_IPV4][key]) keys[vrf].push_back(key);
    foreach (route_set.routes[FAMILY_IPV6][key]) keys6[vrf].push_back(key);
  endfunction

  // one more key of an IPv4 table, replacing a random one beyond the limit
  function void add_key(int unsigned vrf, kl_tb_route_key_t key, int unsigned limit = 3000);
    if (keys[vrf].size() < limit) keys[vrf].push_back(key);
    else keys[vrf][kl_tb_random::below(limit)] = key;
  endfunction

  function void add_key6(int unsigned vrf, kl_tb_route_key_t key, int unsigned limit = 3000);
    if (keys6[vrf].size() < limit) keys6[vrf].push_back(key);
    else keys6[vrf][kl_tb_random::below(limit)] = key;
  endfunction

  function kl_tb_lookup_request next();
    kl_tb_lookup_request request;
    kl_tb_route_key_t key;
    int unsigned length;
    bit [ADDR_W-1:0] mask;
    request = new();
    request.vrf = VRF_W'(vrfs.size() > 0 ? vrfs[kl_tb_random::below(vrfs.size())] : 0);
    request.family = FAMILY_IPV4;
    request.hash = HASH_W'(kl_tb_random::next());
    request.address = kl_tb_random::bits128();
    if (kl_tb_random::chance(ipv6_percent)) begin
      request.family = FAMILY_IPV6;
      if (!keys6.exists(
              request.vrf
          ) || keys6[request.vrf].size() == 0 || kl_tb_random::chance(
              random_percent
          ))
        return request;
      key = keys6[request.vrf][kl_tb_random::below(keys6[request.vrf].size())];
    end else begin
      if (!keys.exists(
              request.vrf
          ) || keys[request.vrf].size() == 0 || kl_tb_random::chance(
              random_percent
          ))
        return request;
      key = keys[request.vrf][kl_tb_random::below(keys[request.vrf].size())];
    end
    length = key[ADDR_W+:LENGTH_W];
    mask = tb_mask(length);
    request.address = (key[ADDR_W-1:0] & mask) | (request.address & ~mask);
    if (kl_tb_random::chance(edge_percent)) begin
      if (kl_tb_random::chance(50)) request.address = key[ADDR_W-1:0] & mask;
      else request.address = key[ADDR_W-1:0] | ~mask;
    end
    return request;
  endfunction

endclass
