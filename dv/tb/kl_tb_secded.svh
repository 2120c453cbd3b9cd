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

endclass
