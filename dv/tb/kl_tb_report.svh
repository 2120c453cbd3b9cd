class kl_tb_report;

  static string test_name = "";
  static int unsigned seed = 0;
  static longint cycle = 0;
  static bit failed = 0;

  static function void fail(string reason);
    if (failed) return;
    failed = 1;
    $display("FAIL %s seed=%0d: %s", test_name, seed, reason);
    $fatal(1, "test failed at cycle %0d", cycle);
  endfunction

  static function void pass();
    if (failed) return;
    $display("PASS %s seed=%0d", test_name, seed);
    $finish;
  endfunction

  static function void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

endclass
