// Build B's host-route ways exist only in that build, so kl_tb_top hands in an accessor from
// its build-B generate block. Without it the ways read as empty.
virtual class kl_tb_host_access;
  pure virtual function kl_tb_raw_t read_raw(int unsigned way, int unsigned line);
  pure virtual function void write_raw(int unsigned way, int unsigned line, kl_tb_raw_t value);

  static kl_tb_host_access installed;
endclass

// line index of each way, from the hash masks of the microarchitecture's host-route table
class kl_tb_host_hash;

  localparam int unsigned KEY_W = VRF_W + 1 + ADDR_W;
  localparam int unsigned INDEX_BITS = 16;

  static bit [KEY_W-1:0] masks[TB_HOST_WAYS][INDEX_BITS];
  static bit built;

  static function void build();
    bit [ 31:0] x;
    bit [159:0] mask;
    for (int unsigned way = 0; way < TB_HOST_WAYS; way++) begin
      x = 32'h2545F491 + way;
      for (int unsigned j = 0; j < INDEX_BITS; j++) begin
        mask = '0;
        for (int unsigned part = 0; part < 5; part++) begin
          x ^= x << 13;
          x ^= x >> 17;
          x ^= x << 5;
          mask[32*part+:32] = x;
        end
        masks[way][j] = mask[KEY_W-1:0];
      end
    end
    built = 1;
  endfunction

  static function int unsigned line(int unsigned way, int unsigned vrf, bit family,
                                    bit [ADDR_W-1:0] key);
    bit [KEY_W-1:0] value;
    int unsigned index;
    if (!built) build();
    value = {VRF_W'(vrf), family, key};
    index = 0;
    for (int unsigned j = 0; j < INDEX_BITS && (1 << j) < TB_HOST_LINES; j++)
    index |= int'(^(value & masks[way][j])) << j;
    return index;
  endfunction

endclass
