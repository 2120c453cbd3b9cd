// hamming positions with check bit j at 2^j, data in the other positions, overall parity on top
class kl_tb_secded;

  static kl_tb_word_t mask_table[int unsigned];

  static function int unsigned check_width(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  static function void build(int unsigned data_w);
    int unsigned r;
    int unsigned position;
    int unsigned d;
    kl_tb_word_t masks[10];
    r = check_width(data_w) - 1;
    foreach (masks[j]) masks[j] = '0;
    position = 1;
    d = 0;
    while (d < data_w) begin
      if ((position & (position - 1)) != 0) begin
        for (int unsigned j = 0; j < r; j++) if (position[j]) masks[j][d] = 1'b1;
        d++;
      end
      position++;
    end
    for (int unsigned j = 0; j < r; j++) mask_table[data_w*16+j] = masks[j];
  endfunction

  static function kl_tb_codeword_t encode(kl_tb_word_t data, int unsigned data_w);
    int unsigned r;
    bit [9:0] check;
    kl_tb_codeword_t codeword;
    if (!mask_table.exists(data_w * 16)) build(data_w);
    r = check_width(data_w) - 1;
    data &= ~(~kl_tb_word_t'(0) << data_w);
    check = '0;
    for (int unsigned j = 0; j < r; j++) check[j] = ^(data & mask_table[data_w*16+j]);
    check[r] = (^data) ^ (^check);
    codeword = kl_tb_codeword_t'(data);
    codeword |= kl_tb_codeword_t'(check) << data_w;
    return codeword;
  endfunction

  // 0 clean, 1 one bit corrected, 2 uncorrectable; data comes back corrected where it can be
  static function int unsigned decode(kl_tb_codeword_t codeword, int unsigned data_w,
                                      output kl_tb_word_t data);
    int unsigned r;
    int unsigned syndrome;
    int unsigned position;
    int unsigned d;
    bit [9:0] stored;
    bit parity;
    kl_tb_codeword_t fresh;
    r = check_width(data_w) - 1;
    data = kl_tb_word_t'(codeword) & ~(~kl_tb_word_t'(0) << data_w);
    stored = 10'(codeword >> data_w);
    fresh = encode(data, data_w);
    syndrome = 0;
    for (int unsigned j = 0; j < r; j++) if (stored[j] != fresh[data_w+j]) syndrome |= 1 << j;
    parity = ^(codeword & ~(~kl_tb_codeword_t'(0) << (data_w + r + 1)));
    if (syndrome == 0 && !parity) return 0;
    if (!parity) return 2;
    if (syndrome == 0 || (syndrome & (syndrome - 1)) == 0) return 1;
    if (syndrome > data_w + r) return 2;

    // the data bit at hamming position syndrome
    position = 1;
    d = 0;
    while (position < syndrome) begin
      if ((position & (position - 1)) != 0) d++;
      position++;
    end
    data[d] = !data[d];
    return 1;
  endfunction

endclass
