// xorshift64*, so every run is fixed by +SEED alone
class kl_tb_random;

  static bit [63:0] state = 64'h9e3779b97f4a7c15;

  static function void seed(int unsigned value);
    state = {32'h9e3779b9, value} ^ 64'hd1b54a32d192ed03;
    if (state == 0) state = 1;
    repeat (8) void'(next());
  endfunction

  static function bit [63:0] next();
    bit [63:0] x;
    x = state;
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    state = x;
    return x * 64'h2545f4914f6cdd1d;
  endfunction

  static function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next() % 64'(limit));
  endfunction

  static function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(below(32'(high - low + 1)));
  endfunction

  static function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  static function bit [127:0] bits128();
    return {next(), next()};
  endfunction

endclass
