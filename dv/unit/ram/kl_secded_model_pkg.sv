package kl_secded_model_pkg;

  // hamming check bits r, the smallest with 2^r >= k + r + 1
  function automatic int unsigned hamming_bits(int unsigned data_w);
    int unsigned r;
    r = 0;
    while ((1 << r) < data_w + r + 1) r++;
    return r;
  endfunction

  function automatic bit is_power_of_two(int unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  typedef struct {
    bit corrected;
    bit uncorrectable;
  } decode_flags_t;

  class secded_model #(
      int unsigned DATA_W = 32
  );
    localparam int unsigned R = hamming_bits(DATA_W);
    localparam int unsigned CHECK_W = R + 1;
    localparam int unsigned CODE_W = DATA_W + CHECK_W;
    localparam int unsigned POSITIONS = DATA_W + R;

    typedef logic [DATA_W-1:0] data_t;
    typedef logic [CODE_W-1:0] code_t;

    static function code_t encode(data_t data, bit poison);
      logic [CHECK_W-1:0] check;
      int unsigned index;
      check = '0;
      index = 0;
      for (int unsigned position = 1; position <= POSITIONS; position++) begin
        if (!is_power_of_two(position)) begin
          for (int unsigned j = 0; j < R; j++) begin
            if (((position >> j) & 1) != 0) check[j] ^= data[index];
          end
          index++;
        end
      end
      check[R] = ^data;
      for (int unsigned j = 0; j < R; j++) check[R] ^= check[j];
      if (poison) begin
        check[0] = ~check[0];
        check[1] = ~check[1];
      end
      return {check, data};
    endfunction

    // stored bits laid out at their hamming positions; the syndrome is the xor of the positions
    // of every set bit
    static function decode_flags_t decode(code_t code, output data_t data);
      decode_flags_t flags;
      int unsigned syndrome;
      int unsigned index;
      int unsigned data_index[int unsigned];
      bit parity;
      bit value;
      data = code[DATA_W-1:0];
      syndrome = 0;
      index = 0;
      for (int unsigned position = 1; position <= POSITIONS; position++) begin
        if (is_power_of_two(position)) begin
          value = code[DATA_W+$clog2(position)];
        end else begin
          value = code[index];
          data_index[position] = index;
          index++;
        end
        if (value) syndrome ^= position;
      end
      parity = ^code;
      flags.corrected = 1'b0;
      flags.uncorrectable = 1'b0;
      if (parity) begin
        if (syndrome > POSITIONS) begin
          flags.uncorrectable = 1'b1;
        end else begin
          flags.corrected = 1'b1;
          if (data_index.exists(syndrome)) data[data_index[syndrome]] = ~data[data_index[syndrome]];
        end
      end else if (syndrome != 0) begin
        flags.uncorrectable = 1'b1;
      end
      return flags;
    endfunction
  endclass

endpackage
