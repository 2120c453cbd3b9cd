typedef class kl_tb_walk;

class kl_tb_lookup_request;

  bit [VRF_W-1:0] vrf;
  bit family;
  bit [ADDR_W-1:0] address;
  bit [HASH_W-1:0] hash;
  longint admitted;
  longint presented;
  bit recirculated;

  // the walk of the RAM contents that each sampling edge of the lookup saw
  kl_tb_walk walk;
  bit pass_seen;

  // the versions the lookup may read differ in whether it recirculates
  bit either;

  function string show();
    if (family == FAMILY_IPV4)
      return $sformatf(
          "vrf=%0d ipv4 %0d.%0d.%0d.%0d hash=%04h",
          vrf,
          address[127:120],
          address[119:112],
          address[111:104],
          address[103:96],
          hash
      );
    return $sformatf("vrf=%0d ipv6 %032h hash=%04h", vrf, address, hash);
  endfunction

endclass

class kl_tb_lookup_response;

  action_e action;
  bit [NEXT_HOP_W-1:0] next_hop;
  bit match;
  bit [LENGTH_W-1:0] length;
  bit ecc_error;

  static function kl_tb_lookup_response make(action_e action, int unsigned next_hop, bit match,
                                             int unsigned length, bit ecc_error);
    kl_tb_lookup_response response;
    response = new();
    response.action = action;
    response.next_hop = NEXT_HOP_W'(next_hop);
    response.match = match;
    response.length = LENGTH_W'(length);
    response.ecc_error = ecc_error;
    return response;
  endfunction

  static function kl_tb_lookup_response miss(action_e action);
    return make(action, 0, 0, 0, 0);
  endfunction

  static function kl_tb_lookup_response ecc_punt();
    return make(ACTION_PUNT, 0, 0, 0, 1);
  endfunction

  function bit same(kl_tb_lookup_response other);
    return action == other.action && next_hop == other.next_hop && match == other.match
           && length == other.length && ecc_error == other.ecc_error;
  endfunction

  function string show();
    string name;
    case (action)
      ACTION_FORWARD: name = "forward";
      ACTION_DROP: name = "drop";
      ACTION_PUNT: name = "punt";
      default: name = "reserved";
    endcase
    return $sformatf(
        "{%s nh=%0d match=%0d len=%0d ecc=%0d}", name, next_hop, match, length, ecc_error
    );
  endfunction

endclass
