module kl_ram_tb #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WORDS = 4,
    parameter int unsigned WORD_W = 128,
    parameter int unsigned SEED = 1,
    parameter int unsigned OPERATIONS = 20000,
    // macro the wrapper must pick, in the order of its macro list, or -1 for a flop array
    parameter int EXPECT_MACRO = 4
);

  import kl_secded_model_pkg::*;

  typedef secded_model#(WORD_W) model_t;

  localparam int unsigned CODE_W = WORD_W + hamming_bits(WORD_W) + 1;
  localparam int unsigned LINE_W = WORDS * CODE_W;
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned DATA_W = WORDS * WORD_W;
  localparam int unsigned SWEEP_PAIRS_MAX = 10000;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [WORDS-1:0] flags_t;

  typedef struct {
    bit    read;
    bit    write;
    int    address;
    data_t rdata;
    flags_t corrected;
    flags_t uncorrectable;
  } expect_t;

  logic                clk;
  logic                en;
  logic                we;
  logic   [ADDR_W-1:0] addr;
  data_t               wdata;
  flags_t              wmask;
  flags_t              poison;
  data_t               rdata;
  flags_t              corrected;
  flags_t              uncorrectable;

  kl_ram #(
      .DEPTH (DEPTH),
      .WORDS (WORDS),
      .WORD_W(WORD_W)
  ) dut (
      .i_clk          (clk),
      .i_en           (en),
      .i_we           (we),
      .i_addr         (addr),
      .i_wdata        (wdata),
      .i_wmask        (wmask),
      .i_poison       (poison),
      .o_rdata        (rdata),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // tallies
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned reads_checked = 0;
  int unsigned hold_checked = 0;
  int unsigned layout_checked = 0;
  int unsigned corrected_seen = 0;
  int unsigned uncorrectable_seen = 0;

  // reference state: stored codewords, and the read pipeline
  line_t       shadow                 [DEPTH];
  expect_t     pipe                   [    2];
  expect_t     current;
  bit          current_valid = 1'b0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  function automatic data_t random_data();
    logic [DATA_W+31:0] value;
    for (int unsigned i = 0; i < DATA_W; i += 32) value[i+:32] = 32'($urandom());
    return value[DATA_W-1:0];
  endfunction

  function automatic int random_address();
    return int'($urandom_range(DEPTH - 1, 0));
  endfunction

  // expected decoder outputs for a stored line
  function automatic expect_t predict(int address);
    expect_t result;
    result.read = 1'b1;
    result.write = 1'b0;
    result.address = address;
    for (int unsigned w = 0; w < WORDS; w++) begin
      model_t::data_t word;
      decode_flags_t  flags;
      flags = model_t::decode(shadow[address][w*CODE_W+:CODE_W], word);
      result.corrected[w] = flags.corrected;
      result.uncorrectable[w] = flags.uncorrectable;
      result.rdata[w*WORD_W+:WORD_W] = word;
    end
    return result;
  endfunction

  // one clock: check the outputs, then drive the next request
  task automatic drive(bit enable, bit write, int address, data_t data, flags_t mask,
                       flags_t poisoned);
    expect_t request;
    @(negedge clk);

    if (pipe[1].read) begin
      current = pipe[1];
      current_valid = 1'b1;
    end
    if (current_valid) begin
      bit match;
      match = rdata == current.rdata && corrected == current.corrected &&
          uncorrectable == current.uncorrectable;
      check(match, $sformatf(
            "line %0d read %h/%b/%b, expected %h/%b/%b",
            current.address,
            rdata,
            corrected,
            uncorrectable,
            current.rdata,
            current.corrected,
            current.uncorrectable
            ));
      if (pipe[1].read) begin
        reads_checked++;
        corrected_seen += $countones(corrected);
        uncorrectable_seen += $countones(uncorrectable);
      end else begin
        hold_checked++;
      end
    end
    if (pipe[0].write) begin
      line_t stored;
      stored = dut.mem_r[pipe[0].address];
      check(stored == shadow[pipe[0].address], $sformatf(
            "line %0d stored %h, expected %h", pipe[0].address, stored, shadow[pipe[0].address]));
      layout_checked++;
    end
    pipe[1] = pipe[0];

    request = '{default: '0};
    if (enable && !write) begin
      request = predict(address);
    end else if (enable && write) begin
      request.write   = 1'b1;
      request.address = address;
      for (int unsigned w = 0; w < WORDS; w++) begin
        if (mask[w]) begin
          shadow[address][w*CODE_W+:CODE_W] = model_t::encode(data[w*WORD_W+:WORD_W], poisoned[w]);
        end
      end
    end
    pipe[0] = request;

    en = enable;
    we = write;
    addr = ADDR_W'(address);
    wdata = data;
    wmask = mask;
    poison = poisoned;
  endtask

  task automatic idle();
    drive(1'b0, 1'b0, 0, random_data(), random_flags(), random_flags());
  endtask

  task automatic read(int address);
    drive(1'b1, 1'b0, address, random_data(), random_flags(), random_flags());
  endtask

  task automatic write(int address, data_t data, flags_t mask, flags_t poisoned);
    drive(1'b1, 1'b1, address, data, mask, poisoned);
  endtask

  // Flips stored bits after two idle cycles, so no read in flight samples the line halfway. A flop
  // array reads its line in the cycle after the address edge.
  task automatic inject(int address, line_t flips);
    idle();
    idle();
    dut.mem_r[address] = dut.mem_r[address] ^ flips;
    shadow[address] = shadow[address] ^ flips;
  endtask

  function automatic line_t word_bit(int unsigned word, int unsigned position);
    line_t flips;
    flips = '0;
    flips[word*CODE_W+position] = 1'b1;
    return flips;
  endfunction

  function automatic flags_t random_flags();
    flags_t flags;
    for (int unsigned w = 0; w < WORDS; w++) flags[w] = 1'($urandom());
    return flags;
  endfunction

  function automatic flags_t random_mask();
    flags_t mask;
    do mask = random_flags(); while (mask == '0);
    return mask;
  endfunction

  function automatic flags_t random_poison(int unsigned percent);
    flags_t mask;
    for (int unsigned w = 0; w < WORDS; w++) mask[w] = $urandom_range(99, 0) < percent;
    return mask;
  endfunction

  // every single-bit error of one line, with its flags and data checked against the code rule
  task automatic single_sweep(int address);
    expect_t clean;
    clean = predict(address);
    for (int unsigned w = 0; w < WORDS; w++) begin
      for (int unsigned position = 0; position < CODE_W; position++) begin
        expect_t flipped;
        inject(address, word_bit(w, position));
        flipped = predict(address);
        check(
            flipped.rdata == clean.rdata && flipped.corrected == (clean.corrected | (1 << w)) &&
              flipped.uncorrectable == clean.uncorrectable,
            $sformatf("model: single error word %0d bit %0d", w, position));
        read(address);
        inject(address, word_bit(w, position));
      end
    end
  endtask

  // double-bit errors in one word, every pair where that stays within SWEEP_PAIRS_MAX
  task automatic double_sweep(int address, int unsigned word);
    int unsigned pairs;
    pairs = CODE_W * (CODE_W - 1) / 2;
    for (int unsigned first = 0; first < CODE_W; first++) begin
      for (int unsigned second = first + 1; second < CODE_W; second++) begin
        if (pairs <= SWEEP_PAIRS_MAX || $urandom_range(pairs - 1, 0) < SWEEP_PAIRS_MAX) begin
          line_t   flips;
          expect_t flipped;
          flips = word_bit(word, first) | word_bit(word, second);
          inject(address, flips);
          flipped = predict(address);
          check(flipped.uncorrectable[word] && !flipped.corrected[word], $sformatf(
                "model: double error bits %0d and %0d", first, second));
          read(address);
          inject(address, flips);
        end
      end
    end
  endtask

  task automatic poison_test();
    for (int unsigned n = 0; n < 64; n++) begin
      int address;
      flags_t poisoned;
      expect_t result;
      address  = random_address();
      poisoned = random_poison(50);
      write(address, random_data(), '1, poisoned);
      result = predict(address);
      check(result.uncorrectable == poisoned && result.corrected == '0, $sformatf(
            "model: poison %b flagged %b", poisoned, result.uncorrectable));
      read(address);
    end
  endtask

  // a masked write must leave the other words exactly as stored, poisoned or in error
  task automatic mask_test();
    for (int unsigned n = 0; n < 64; n++) begin
      int address;
      address = random_address();
      write(address, random_data(), '1, random_poison(20));
      inject(address, word_bit($urandom_range(WORDS - 1, 0), $urandom_range(CODE_W - 1, 0)));
      write(address, random_data(), random_mask(), random_poison(20));
      read(address);
    end
  endtask

  // a read output holds through idle cycles and writes, including one to the line just read
  task automatic hold_test();
    int first;
    int second;
    first  = random_address();
    second = (first + 1) % DEPTH;
    read(first);
    for (int unsigned n = 0; n < 4; n++) idle();
    write(first, random_data(), '1, '0);
    idle();
    write(second, random_data(), random_mask(), '0);
    for (int unsigned n = 0; n < 3; n++) idle();
    read(first);
    write(first, random_data(), '1, '0);
    read(second);
    read(first);
    idle();
    idle();
  endtask

  task automatic random_phase();
    int hot[8];
    foreach (hot[i]) hot[i] = random_address();
    for (int unsigned n = 0; n < OPERATIONS; n++) begin
      int address;
      int unsigned choice;
      address = ($urandom_range(3, 0) == 0) ? hot[$urandom_range(7, 0)] : random_address();
      choice  = $urandom_range(99, 0);
      if (choice < 35) begin
        read(address);
      end else if (choice < 70) begin
        write(address, random_data(), random_mask(), random_poison(5));
      end else if (choice < 85) begin
        idle();
      end else if (choice < 91) begin
        inject(address, word_bit($urandom_range(WORDS - 1, 0), $urandom_range(CODE_W - 1, 0)));
      end else if (choice < 94) begin
        int unsigned word;
        int unsigned first;
        int unsigned second;
        word   = $urandom_range(WORDS - 1, 0);
        first  = $urandom_range(CODE_W - 1, 0);
        second = (first + 1 + $urandom_range(CODE_W - 2, 0)) % CODE_W;
        inject(address, word_bit(word, first) | word_bit(word, second));
      end else if (choice < 95) begin
        line_t flips;
        for (int unsigned i = 0; i < LINE_W; i++) flips[i] = $urandom_range(15, 0) == 0;
        inject(address, flips);
      end else begin
        read(address);
      end
    end
  endtask

  initial begin
    void'($urandom(SEED));
    pipe[0] = '{default: '0};
    pipe[1] = '{default: '0};
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    poison = '0;

    // initialization pass
    for (int address = 0; address < DEPTH; address++) write(address, random_data(), '1, '0);
    for (int address = 0; address < DEPTH; address++) read(address);

    // storage the wrapper built
    if (dut.FLOP_ARRAY) begin
      $display("kl_ram %0dx%0dx%0d: flop array", DEPTH, WORDS, WORD_W);
      check(EXPECT_MACRO < 0, $sformatf("flop array, expected macro %0d", EXPECT_MACRO));
    end else begin
      $display("kl_ram %0dx%0dx%0d: %s", DEPTH, WORDS, WORD_W, dut.MACRO.name());
      check(int'(dut.MACRO) == EXPECT_MACRO, $sformatf(
            "macro %s, expected %0d", dut.MACRO.name(), EXPECT_MACRO));
    end

    hold_test();
    single_sweep(0);
    single_sweep(DEPTH - 1);
    single_sweep(random_address());
    double_sweep(random_address(), $urandom_range(WORDS - 1, 0));
    poison_test();
    mask_test();
    random_phase();
    for (int unsigned n = 0; n < 3; n++) idle();

    $display("kl_ram %0dx%0dx%0d: %0d reads, %0d hold cycles, %0d stored lines compared,", DEPTH,
             WORDS, WORD_W, reads_checked, hold_checked, layout_checked);
    $display("%0d corrected and %0d uncorrectable word flags seen", corrected_seen,
             uncorrectable_seen);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
