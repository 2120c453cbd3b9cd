module kl_front_smoke_tb;
  import kl_pkg::*;

  localparam int unsigned INIT_DEPTH = 300;
  localparam int unsigned PIPE_STAGES = OFFSET_RESPONSE - 1;
  localparam int unsigned IPV4_ADDR_W = 32;
  localparam longint unsigned LATENCY = 64'(LOOKUP_LATENCY);
  localparam longint unsigned DEEP_LATENCY = 92;
  localparam longint unsigned REENTRY_DELAY = 48;
  localparam longint unsigned JOIN_DELAY = REENTRY_DELAY + 7;

  // pipe entries in the cycle before walk stage 1 and in the cycle that leaves walk stage 8
  localparam int unsigned JOIN_STAGE = 5;
  localparam int unsigned LAST_STAGE = 37;

  // check categories
  typedef enum logic [4:0] {
    CHK_SLOT,
    CHK_INIT,
    CHK_RESET_QUIET,
    CHK_READY,
    CHK_FIFTEEN_OF_SIXTEEN,
    CHK_FULL,
    CHK_LOOKUP,
    CHK_RSP_TIMING,
    CHK_LATENCY,
    CHK_RSP_ORDER,
    CHK_EPOCH_COUNT,
    CHK_EPOCH_ADVANCE,
    CHK_LIVE_WINDOW,
    CHK_DRAIN,
    CHK_REENTRY,
    CHK_COVERAGE,
    CHK_END_STATE
  } check_e;

  localparam int NUM_CHECKS = int'(CHK_END_STATE) + 1;

  typedef struct {
    longint unsigned admit_edge;
    longint unsigned latency;
    response_t response;
  } expected_t;

  logic clk;
  logic rst_n;

  // request and response drive
  logic req_valid;
  logic [VRF_W-1:0] req_vrf;
  logic req_family;
  logic [ADDR_W-1:0] req_addr;
  logic [HASH_W-1:0] req_hash;
  logic rsp_ready;
  logic flip;

  // dut wiring
  logic req_ready;
  logic cb_free;
  logic [CB_INDEX_W-1:0] cb_alloc_index;
  logic admit;
  epoch_t epoch;
  lookup_t admitted;
  logic [SLOT_W-1:0] slot;
  logic init_active;
  logic [INIT_INDEX_W-1:0] init_index;
  logic init_done;
  logic write_valid;
  logic [CB_INDEX_W-1:0] write_index;
  response_t write_response;
  logic rsp_valid;
  response_t rsp;
  logic release_valid;
  epoch_t release_epoch;
  logic [NUM_EPOCHS-1:0] live;
  epoch_t oldest;
  logic drain_valid;
  epoch_t drain_epoch;
  walk_token_t last_token;
  logic recirculate;
  walk_token_t reentry_token;

  kl_front_end #(
      .INIT_DEPTH(INIT_DEPTH)
  ) u_front_end (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req_vrf       (req_vrf),
      .i_req_family    (req_family),
      .i_req_addr      (req_addr),
      .i_req_hash      (req_hash),
      .i_cb_free       (cb_free),
      .i_cb_alloc_index(cb_alloc_index),
      .o_admit         (admit),
      .i_epoch         (epoch),
      .o_lookup        (admitted),
      .i_last_token    (last_token),
      .o_recirculate   (recirculate),
      .o_reentry_token (reentry_token),
      .o_slot          (slot),
      .o_init_active   (init_active),
      .o_init_index    (init_index),
      .o_init_done     (init_done)
  );

  kl_completion_buffer u_completion_buffer (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_free          (cb_free),
      .o_alloc_index   (cb_alloc_index),
      .i_alloc         (admit),
      .i_write_valid   (write_valid),
      .i_write_index   (write_index),
      .i_write_response(write_response),
      .o_rsp_valid     (rsp_valid),
      .i_rsp_ready     (rsp_ready),
      .o_rsp           (rsp)
  );

  kl_epoch_tracker u_epoch_tracker (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_epoch        (epoch),
      .i_admit        (admit),
      .i_release      (release_valid),
      .i_release_epoch(release_epoch),
      .i_flip         (flip),
      .o_live         (live),
      .o_oldest       (oldest),
      .o_drain_valid  (drain_valid),
      .o_drain_epoch  (drain_epoch)
  );

  // response model, shared by the stand-in pipeline and the scoreboard
  function automatic response_t model_response(logic [VRF_W-1:0] vrf, logic family,
                                               logic [ADDR_W-1:0] key, logic [HASH_W-1:0] hash);
    logic [31:0] mix;
    response_t response;
    mix = key[127:96] ^ key[95:64] ^ key[63:32] ^ key[31:0] ^ {5'd0, vrf, family, hash};
    mix = mix ^ {mix[15:0], mix[31:16]} ^ 32'h9e37_79b9;
    response.action = (mix[1:0] == 2'd3) ? ACTION_PUNT : action_e'(mix[1:0]);
    response.next_hop = mix[31:16] ^ hash;
    response.match = mix[2];
    response.length = family ? {1'b0, mix[9:3]} : {3'd0, mix[7:3]};
    response.ecc_error = mix[10] & mix[11];
    return response;
  endfunction

  // an IPv6 key with bit 5 set still holds a child after walk stage 8
  function automatic logic deep(logic family, logic [ADDR_W-1:0] key);
    return family && key[5];
  endfunction

  // walk state carried through the recirculation, made from the fields that survive it
  function automatic walk_token_t walk_state(lookup_t lookup);
    walk_token_t token;
    token = '0;
    token.lookup = lookup;
    token.miss_action = action_e'(lookup.hash[1:0]);
    token.best.valid = lookup.key[6];
    token.best.result = {lookup.key[7], lookup.hash ^ lookup.key[23:8]};
    token.best.length = lookup.key[31:24];
    token.node = node_ptr_t'(lookup.key[47:27] ^ {5'd0, lookup.hash});
    return token;
  endfunction

  // fixed-latency stand-in for the lookup pipeline, which takes back a first pass that recirculates
  lookup_t pipe_r[PIPE_STAGES];

  always_comb begin
    last_token = walk_state(pipe_r[LAST_STAGE]);
    last_token.walk_active = pipe_r[LAST_STAGE].valid && !pipe_r[LAST_STAGE].pass &&
        deep(pipe_r[LAST_STAGE].family, pipe_r[LAST_STAGE].key);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < PIPE_STAGES; s++) begin
        pipe_r[s] <= '0;
      end
    end else begin
      pipe_r[0] <= admitted;
      for (int unsigned s = 1; s < PIPE_STAGES; s++) begin
        pipe_r[s] <= pipe_r[s-1];
      end
      if (reentry_token.lookup.valid) pipe_r[JOIN_STAGE+1] <= reentry_token.lookup;
      if (recirculate) pipe_r[LAST_STAGE+1].valid <= 1'b0;
    end
  end

  assign write_valid = pipe_r[PIPE_STAGES-1].valid;
  assign write_index = pipe_r[PIPE_STAGES-1].cb_index;
  assign write_response = model_response(
      pipe_r[PIPE_STAGES-1].vrf,
      pipe_r[PIPE_STAGES-1].family,
      pipe_r[PIPE_STAGES-1].key,
      pipe_r[PIPE_STAGES-1].hash
  );
  assign release_valid = pipe_r[PIPE_STAGES-1].valid;
  assign release_epoch = pipe_r[PIPE_STAGES-1].epoch;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // check bookkeeping
  int unsigned check_pass[NUM_CHECKS];
  int unsigned check_fail[NUM_CHECKS];
  longint unsigned edge_count;

  function automatic void check(check_e id, bit ok, string message);
    if (ok) begin
      check_pass[id]++;
    end else begin
      check_fail[id]++;
      if (check_fail[id] <= 5) begin
        $display("FAIL %s at edge %0d: %s", id.name(), edge_count, message);
      end
    end
  endfunction

  // scoreboard state
  logic [SLOT_W-1:0] m_slot;
  int unsigned m_init_cycles;
  int unsigned m_outstanding;
  logic [CB_INDEX_W-1:0] m_alloc_index;
  expected_t expected_q[$];
  longint unsigned reentry_q[$];
  longint unsigned join_q[$];
  longint unsigned last_transfer_edge;
  logic last_admit;
  lookup_t last_lookup;
  logic [15:0] admit_history;
  int unsigned full_rate_run;
  epoch_t m_epoch;
  logic m_pending;
  int unsigned m_count[NUM_EPOCHS];
  epoch_t closed_q[$];
  logic taken;

  // coverage
  int unsigned cov_full_cycles;
  int unsigned cov_latency_44;
  int unsigned cov_held_responses;
  int unsigned cov_flip_advance;
  int unsigned cov_pending_advance;
  int unsigned cov_flip_blocked;
  int unsigned cov_window_full;
  int unsigned cov_drains;
  int unsigned cov_sixteen_windows;
  int unsigned cov_resets;
  int unsigned cov_ready_valid_low;
  int unsigned cov_ready_valid_high;
  int unsigned cov_reentries;
  int unsigned cov_reentry_full;
  int unsigned cov_latency_92;

  function automatic void model_reset();
    m_slot = '0;
    m_init_cycles = 0;
    m_outstanding = 0;
    m_alloc_index = '0;
    expected_q.delete();
    reentry_q.delete();
    join_q.delete();
    last_transfer_edge = 0;
    last_admit = 1'b0;
    last_lookup = '0;
    admit_history = '0;
    full_rate_run = 0;
    m_epoch = '0;
    m_pending = 1'b0;
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      m_count[e] = 0;
    end
    closed_q.delete();
  endfunction

  function automatic logic [ADDR_W-1:0] model_key(logic family, logic [ADDR_W-1:0] addr);
    if (family) begin
      return addr;
    end
    return {addr[ADDR_W-1-:IPV4_ADDR_W], {(ADDR_W - IPV4_ADDR_W) {1'b0}}};
  endfunction

  // monitor and scoreboard, sampling the values that precede each edge
  initial begin
    forever begin
      @(posedge clk);
      edge_count++;
      taken = 1'b0;
      if (!rst_n) begin
        check(CHK_RESET_QUIET, !req_ready && !rsp_valid, "ready or response valid during reset");
        model_reset();
      end else begin
        check_edge();
      end
    end
  end

  task automatic check_edge();
    logic expected_init_done;
    logic expected_ready;
    logic expected_valid;
    longint unsigned earliest;
    epoch_t next_epoch;
    epoch_t order[$];
    int first_live;
    logic [NUM_EPOCHS-1:0] expected_live;
    logic expected_drain;
    logic advance_now;
    logic reentry_now;
    walk_token_t carried;
    expected_t entry;

    // slot counter and initialization
    expected_init_done = (m_init_cycles == INIT_DEPTH);
    check(CHK_SLOT, slot == m_slot, $sformatf("slot %0d, expected %0d", slot, m_slot));
    if (m_init_cycles < INIT_DEPTH) begin
      check(CHK_INIT, init_active && !init_done && (init_index == INIT_INDEX_W'(m_init_cycles)),
            $sformatf(
            "init cycle %0d: active %0b done %0b index %0d",
            m_init_cycles,
            init_active,
            init_done,
            init_index
            ));
      m_init_cycles++;
    end else begin
      check(CHK_INIT, !init_active && init_done, "init still active or done low after the pass");
    end

    // re-entry in the admission slot 48 edges after its own, joining stage 1 seven edges later
    reentry_now = (reentry_q.size() > 0) && (reentry_q[0] == edge_count);
    if (reentry_now) begin
      void'(reentry_q.pop_front());
      check(CHK_REENTRY, m_slot != ADMISSION_BUBBLE, "re-entry in the write slot");
      cov_reentries++;
      if (m_outstanding >= CB_DEPTH) cov_reentry_full++;
    end
    if (reentry_token.lookup.valid) begin
      check(CHK_REENTRY, (join_q.size() > 0) && (join_q[0] == edge_count), $sformatf(
            "re-entering token at edge %0d, expected %0d", edge_count,
            (join_q.size() > 0) ? join_q[0] : 0));
      if (join_q.size() > 0) void'(join_q.pop_front());
      check(CHK_REENTRY, !pipe_r[JOIN_STAGE].valid, "re-entering token meets an admitted lookup");
      carried = walk_state(reentry_token.lookup);
      check(CHK_REENTRY, reentry_token.lookup.pass && reentry_token.lookup.family &&
            reentry_token.walk_active && !reentry_token.ecc_error &&
            (reentry_token.best == carried.best) && (reentry_token.node == carried.node) &&
            (reentry_token.miss_action == carried.miss_action), "re-entering token fields");
    end else begin
      check(CHK_REENTRY, (join_q.size() == 0) || (join_q[0] != edge_count),
            "re-entering token missing");
      if ((join_q.size() > 0) && (join_q[0] == edge_count)) void'(join_q.pop_front());
    end

    // ready
    expected_ready = expected_init_done && (m_slot != ADMISSION_BUBBLE) &&
        (m_outstanding < CB_DEPTH) && !reentry_now;
    check(CHK_READY, req_ready == expected_ready, $sformatf(
          "ready %0b, expected %0b (slot %0d, outstanding %0d, valid %0b)",
          req_ready,
          expected_ready,
          m_slot,
          m_outstanding,
          req_valid
          ));
    check(CHK_READY, admit == (req_valid && req_ready), "admit differs from valid and ready");
    if (req_ready && req_valid) cov_ready_valid_high++;
    if (req_ready && !req_valid) cov_ready_valid_low++;
    if (m_outstanding >= CB_DEPTH) begin
      cov_full_cycles++;
      check(CHK_FULL, !req_ready && (m_outstanding == CB_DEPTH), $sformatf(
            "outstanding %0d with ready %0b", m_outstanding, req_ready));
    end

    // fifteen of sixteen
    admit_history = {admit_history[14:0], admit || reentry_now};
    if (expected_init_done && req_valid && (m_outstanding < CB_DEPTH - 16)) begin
      full_rate_run++;
    end else begin
      full_rate_run = 0;
    end
    if (full_rate_run >= 16) begin
      cov_sixteen_windows++;
      check(CHK_FIFTEEN_OF_SIXTEEN, $countones(admit_history) == 15, $sformatf(
            "%0d admissions in 16 cycles", $countones(admit_history)));
    end

    // admission register
    check(CHK_LOOKUP, admitted.valid == last_admit, "admission register valid mismatch");
    if (last_admit) begin
      check(CHK_LOOKUP, admitted == last_lookup, $sformatf(
            "admission register %h, expected %h", admitted, last_lookup));
    end
    last_admit = admit;
    if (admit) begin
      last_lookup.valid = 1'b1;
      last_lookup.cb_index = m_alloc_index;
      last_lookup.epoch = m_epoch;
      last_lookup.vrf = req_vrf;
      last_lookup.family = req_family;
      last_lookup.pass = 1'b0;
      last_lookup.key = model_key(req_family, req_addr);
      last_lookup.hash = req_hash;
      entry.admit_edge = edge_count;
      entry.latency = LATENCY;
      entry.response =
          model_response(req_vrf, req_family, model_key(req_family, req_addr), req_hash);
      if (deep(req_family, req_addr)) begin
        entry.latency = DEEP_LATENCY;
        entry.response = model_response('0, 1'b1, ADDR_W'(req_addr[SECOND_KEY_W-1:0]), req_hash);
        reentry_q.push_back(edge_count + REENTRY_DELAY);
        join_q.push_back(edge_count + JOIN_DELAY);
      end
      expected_q.push_back(entry);
      m_alloc_index = (m_alloc_index == CB_INDEX_W'(CB_DEPTH - 1)) ? '0 : m_alloc_index + 1'b1;
      taken = 1'b1;
    end

    // response timing, order and payload
    expected_valid = 1'b0;
    if (expected_q.size() > 0) begin
      earliest = expected_q[0].admit_edge + expected_q[0].latency;
      if (last_transfer_edge + 1 > earliest) earliest = last_transfer_edge + 1;
      expected_valid = edge_count >= earliest;
      if ((edge_count == expected_q[0].admit_edge + expected_q[0].latency) && rsp_ready) begin
        check(CHK_LATENCY, rsp_valid, $sformatf(
              "response not transferred %0d edges after admission", expected_q[0].latency));
        if (expected_q[0].latency == LATENCY) cov_latency_44++;
        else cov_latency_92++;
      end
    end
    check(CHK_RSP_TIMING, rsp_valid == expected_valid, $sformatf(
          "response valid %0b, expected %0b", rsp_valid, expected_valid));
    if (rsp_valid && (expected_q.size() > 0)) begin
      check(CHK_RSP_ORDER, rsp == expected_q[0].response, $sformatf(
            "response %h, expected %h", rsp, expected_q[0].response));
      if (rsp_ready) begin
        if (edge_count > expected_q[0].admit_edge + expected_q[0].latency) cov_held_responses++;
        void'(expected_q.pop_front());
        last_transfer_edge = edge_count;
        m_outstanding--;
      end
    end
    if (admit) m_outstanding++;

    // epoch counts
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      check(CHK_EPOCH_COUNT, u_epoch_tracker.count_r[e] == 7'(m_count[e]), $sformatf(
            "epoch %0d count %0d, expected %0d", e, u_epoch_tracker.count_r[e], m_count[e]));
    end
    if (release_valid) begin
      check(CHK_EPOCH_COUNT, m_count[release_epoch] > 0, $sformatf(
            "release from epoch %0d with no lookup in flight", release_epoch));
    end

    // epoch advance from the previous edge
    check(CHK_EPOCH_ADVANCE, epoch == m_epoch, $sformatf("epoch %0d, expected %0d", epoch, m_epoch
          ));

    // live window and oldest epoch
    order = closed_q;
    order.push_back(m_epoch);
    first_live = order.size() - 1;
    for (int i = order.size() - 1; i >= 0; i--) begin
      if (m_count[order[i]] != 0) first_live = i;
    end
    expected_live = '0;
    for (int i = first_live; i < order.size(); i++) begin
      expected_live[order[i]] = 1'b1;
    end
    check(CHK_LIVE_WINDOW, (live == expected_live) && (oldest == order[first_live]), $sformatf(
          "live %b oldest %0d, expected %b and %0d", live, oldest, expected_live, order[first_live]
          ));
    if (order.size() == int'(NUM_EPOCHS)) cov_window_full++;

    // drain reports
    expected_drain = (closed_q.size() > 0) && (m_count[closed_q[0]] == 0);
    check(CHK_DRAIN,
          (drain_valid == expected_drain) && (!drain_valid || (drain_epoch == closed_q[0])),
          $sformatf("drain %0b epoch %0d, expected %0b", drain_valid, drain_epoch, expected_drain));
    if (expected_drain) begin
      void'(closed_q.pop_front());
      cov_drains++;
    end

    // next epoch
    next_epoch  = m_epoch + 1'b1;
    advance_now = (m_pending || flip) && (m_count[next_epoch] == 0);
    if (advance_now) begin
      foreach (closed_q[i]) begin
        check(CHK_DRAIN, closed_q[i] != next_epoch, "epoch reused before its drain report");
      end
      closed_q.push_back(m_epoch);
      if (flip) cov_flip_advance++;
      else cov_pending_advance++;
    end else if (flip && !m_pending) begin
      cov_flip_blocked++;
    end
    m_pending = (m_pending || flip) && !advance_now;

    // count updates at this edge
    if (admit) m_count[m_epoch]++;
    if (release_valid && (m_count[release_epoch] > 0)) m_count[release_epoch]--;
    if (advance_now) m_epoch = next_epoch;

    m_slot = m_slot + 1'b1;
  endtask

  // request driver
  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic new_request();
    req_vrf = VRF_W'($urandom());
    req_family = chance(30);
    req_addr = {$urandom(), $urandom(), $urandom(), $urandom()};
    req_hash = HASH_W'($urandom());
  endtask

  int unsigned flip_burst;

  task automatic run(int unsigned cycles, int unsigned valid_percent, int unsigned ready_percent,
                     int unsigned flip_percent, int unsigned burst_percent);
    repeat (cycles) begin
      @(negedge clk);
      if (!req_valid || taken) begin
        req_valid = chance(valid_percent);
        if (req_valid) new_request();
      end
      rsp_ready = chance(ready_percent);
      if (flip_burst > 0) begin
        flip = 1'b1;
        flip_burst--;
      end else if (chance(burst_percent)) begin
        flip = 1'b1;
        flip_burst = $urandom_range(7, 3);
      end else begin
        flip = chance(flip_percent);
      end
    end
  endtask

  task automatic reset_for(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    cov_resets++;
  endtask

  task automatic report();
    int unsigned passed;
    int unsigned failed;
    passed = 0;
    failed = 0;
    for (int i = 0; i < NUM_CHECKS; i++) begin
      check_e id;
      id = check_e'(i);
      if ((check_fail[i] == 0) && (check_pass[i] > 0)) begin
        passed++;
        $display("PASS %-24s %0d evaluations", id.name(), check_pass[i]);
      end else begin
        failed++;
        $display("FAIL %-24s %0d evaluations, %0d failures", id.name(),
                 check_pass[i] + check_fail[i], check_fail[i]);
      end
    end
    $display("coverage: full cycles %0d, latency-44 responses %0d, held responses %0d",
             cov_full_cycles, cov_latency_44, cov_held_responses);
    $display("coverage: advances on flip %0d, pending advances %0d, blocked flips %0d",
             cov_flip_advance, cov_pending_advance, cov_flip_blocked);
    $display("coverage: full window cycles %0d, drains %0d, 16-cycle windows %0d, resets %0d",
             cov_window_full, cov_drains, cov_sixteen_windows, cov_resets);
    $display("coverage: ready with valid high %0d, with valid low %0d", cov_ready_valid_high,
             cov_ready_valid_low);
    $display("coverage: re-entries %0d, re-entries with the buffer full %0d, latency-92 responses %0d",
             cov_reentries, cov_reentry_full, cov_latency_92);
    $display("%0d passed, %0d failed", passed, failed);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    rst_n = 1'b0;
    req_valid = 1'b0;
    req_vrf = '0;
    req_family = 1'b0;
    req_addr = '0;
    req_hash = '0;
    rsp_ready = 1'b0;
    flip = 1'b0;
    flip_burst = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // initialization pass under a waiting request
    run(INIT_DEPTH + 20, 100, 100, 0, 0);

    // random gaps and back-pressure
    run(10000, 70, 60, 3, 1);

    // full rate with the response port ready
    run(2000, 100, 100, 0, 0);

    // response port held until the buffer fills
    run(400, 100, 0, 2, 0);
    run(300, 100, 100, 2, 2);

    // flip bursts against long-lived epochs
    run(8000, 90, 80, 0, 3);

    // reset in mid-traffic, then traffic again
    run(500, 80, 50, 3, 1);
    reset_for($urandom_range(3, 1));
    run(INIT_DEPTH + 2000, 80, 50, 3, 1);
    run(300, 100, 0, 5, 0);
    reset_for(1);
    run(INIT_DEPTH + 2000, 90, 70, 2, 2);

    // drain
    run(300, 0, 100, 1, 0);
    run(20, 0, 100, 0, 0);

    check(CHK_END_STATE, expected_q.size() == 0, $sformatf(
          "%0d responses never given", expected_q.size()));
    check(CHK_END_STATE, (reentry_q.size() == 0) && (join_q.size() == 0), "re-entries never made");
    check(CHK_END_STATE, closed_q.size() == 0, $sformatf(
          "%0d closed epochs never reported", closed_q.size()));
    for (int unsigned e = 0; e < NUM_EPOCHS; e++) begin
      check(CHK_END_STATE, m_count[e] == 0, $sformatf("epoch %0d count %0d", e, m_count[e]));
    end
    check(CHK_END_STATE, (live == (NUM_EPOCHS'(1'b1) << epoch)) && (oldest == epoch),
          "live window not reduced to the current epoch");

    check(CHK_COVERAGE, cov_full_cycles > 0, "buffer never full");
    check(CHK_COVERAGE, cov_latency_44 > 0, "no response at latency 44");
    check(CHK_COVERAGE, cov_held_responses > 0, "no held response");
    check(CHK_COVERAGE, cov_flip_advance > 0, "no advance on a flip");
    check(CHK_COVERAGE, cov_pending_advance > 0, "no pending advance without a flip");
    check(CHK_COVERAGE, cov_flip_blocked > 0, "no blocked flip");
    check(CHK_COVERAGE, cov_window_full > 0, "window never held four epochs");
    check(CHK_COVERAGE, cov_drains > 0, "no drain report");
    check(CHK_COVERAGE, cov_sixteen_windows > 0, "no full-rate window");
    check(CHK_COVERAGE, cov_resets >= 2, "no reset in mid-traffic");
    check(CHK_COVERAGE, (cov_ready_valid_high > 0) && (cov_ready_valid_low > 0),
          "ready not seen with both valid values");
    check(CHK_COVERAGE, cov_reentries > 0, "no re-entry");
    check(CHK_COVERAGE, cov_reentry_full > 0, "no re-entry with the buffer full");
    check(CHK_COVERAGE, cov_latency_92 > 0, "no recirculated response at latency 92");

    report();
    $finish;
  end

endmodule
