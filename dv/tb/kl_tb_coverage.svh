// named cover points, counted by every component and listed at the end of a test
class kl_tb_coverage;

  static int unsigned hits[string];

  static function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  static function int unsigned count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  static function void report();
    string line;
    line = "cover:";
    foreach (hits[name]) line = {line, $sformatf(" %s=%0d", name, hits[name])};
    kl_tb_report::note(line);
  endfunction

  // a test fails when a cover point it exists for was not reached
  static function void require(string names[$]);
    foreach (names[i]) begin
      if (count(names[i]) == 0)
        kl_tb_report::fail($sformatf("cover point %s not reached", names[i]));
    end
  endfunction

endclass
