// Commands through the AXI4-Lite agent: staging words, CMD_PUSH within the CMD_FREE credit, and
// completions collected on the interrupt or by polling and matched to their commands by tag.
class kl_tb_command_agent;

  kl_tb_env env;
  kl_tb_model model;
  kl_tb_command_loopback loopback;

  // settings
  bit use_interrupt = 1;
  int unsigned gap_max = 3;
  int unsigned poll_max = 40;
  int unsigned rewrite_percent = 10;
  longint progress_limit = 30000;
  bit trace;

  // state
  bit running;
  bit pushing;
  // completions are left in the FIFO while set; collecting is high while one is being taken
  bit hold_completions;
  bit collecting;
  int unsigned credit;
  bit [31:0] staged[COMMAND_WORDS];
  bit [15:0] next_tag;
  kl_tb_command outstanding[$];
  kl_tb_command by_tag[bit [15:0]];
  longint last_progress;

  // figures
  int unsigned pushed;
  int unsigned completed;
  int unsigned failed;
  int unsigned status_count[16];
  int unsigned irq_wakeups;
  int unsigned polls;
  int unsigned free_reads;
  longint first_push;
  longint last_completion;

  function new(kl_tb_env env, kl_tb_model model);
    this.env = env;
    this.model = model;
    trace = $test$plusargs("CMD_TRACE");
    void'($value$plusargs("PROGRESS_LIMIT=%d", progress_limit));
    reset();
  endfunction

  // a reset drops every command and completion
  function void reset();
    foreach (staged[w]) staged[w] = '0;
    credit = 0;
    outstanding.delete();
    by_tag.delete();
    pushing = 0;
    running = 0;
    next_tag = 16'(kl_tb_random::next());
    first_push = -1;
    last_completion = -1;
  endfunction

  function bit idle();
    return outstanding.size() == 0 && !pushing;
  endfunction

  task start();
    if (running) return;
    running = 1;
    last_progress = env.cycle;
    if (use_interrupt) env.write_ok(REG_IRQ_ENABLE, 32'h1);
    else env.write_ok(REG_IRQ_ENABLE, 32'h0);
    if (loopback != null) begin
      fork
        loopback.run();
      join_none
      return;
    end
    fork
      collect();
    join_none
  endtask

  local task gap();
    env.wait_cycles(kl_tb_random::range(0, int'(gap_max)));
  endtask

  // called every cycle by the environment: a command that never completes stops the test
  function void watch(longint now);
    kl_tb_command oldest;
    if (outstanding.size() == 0) return;
    oldest = outstanding[0];
    if (now - last_progress <= progress_limit || now - oldest.queued <= progress_limit) return;
    kl_tb_report::fail($sformatf(
                       "command watchdog: no completion for %0d cycles with %0d commands outstanding, oldest %s queued at edge %0d (CMD_FREE credit %0d)",
                       now - last_progress,
                       outstanding.size(),
                       oldest.show(),
                       oldest.queued,
                       credit
                       ));
  endfunction

  local function bit [15:0] take_tag();
    while (by_tag.exists(next_tag)) next_tag++;
    return next_tag++;
  endfunction

  // stage, wait for room, push; returns once the push is answered
  task push(kl_tb_command command);
    kl_tb_axil_item item;
    bit [31:0] free;
    bit [1:0] response;
    while (pushing) env.wait_cycles(1);
    pushing = 1;
    command.encode();
    command.retag(take_tag());

    foreach (command.words[w]) begin
      if (command.words[w] == staged[w] && !kl_tb_random::chance(rewrite_percent)) continue;
      gap();
      env.write_ok(REG_CMD_WORD0 + 12'(4 * w), command.words[w]);
      staged[w] = command.words[w];
    end

    if (loopback != null) begin
      model.commands.queued(command, env.cycle);
      by_tag[command.tag] = command;
      outstanding.push_back(command);
      if (first_push < 0) first_push = env.cycle;
      if (outstanding.size() == 1) last_progress = env.cycle;
      command.pushed = env.cycle;
      loopback.queue.push_back(command);
      pushed++;
      pushing = 0;
      return;
    end

    while (credit == 0) begin
      env.read_ok(REG_CMD_FREE, free);
      free_reads++;
      if (free > 64) kl_tb_report::fail($sformatf("CMD_FREE read %0d", free));
      credit = free;
      if (credit == 0) env.wait_cycles(kl_tb_random::range(1, int'(poll_max)));
    end

    gap();
    model.commands.queued(command, env.cycle);
    by_tag[command.tag] = command;
    outstanding.push_back(command);
    if (first_push < 0) first_push = env.cycle;
    if (outstanding.size() == 1) last_progress = env.cycle;
    item = env.csr.queue_write(REG_CMD_PUSH, 32'(kl_tb_random::next()));
    while (!item.done) env.wait_cycles(1);
    response = item.aborted ? 2'b01 : item.response;
    if (response != RESP_OKAY)
      kl_tb_report::fail($sformatf(
                         "push of %s answered %0d with a CMD_FREE credit of %0d",
                         command.show(),
                         response,
                         credit
                         ));
    command.pushed = item.accepted;
    credit--;
    pushed++;
    pushing = 0;
  endtask

  task wait_done(kl_tb_command command);
    while (!command.done) env.wait_cycles(1);
  endtask

  task wait_idle();
    while (!idle()) env.wait_cycles(1);
  endtask

  // completions: on the interrupt, or by polling CPL_COUNT
  local task collect();
    bit [31:0] count;
    forever begin
      if (use_interrupt) begin
        while (!env.csr.irq) env.wait_cycles(1);
        irq_wakeups++;
      end else begin
        env.wait_cycles(kl_tb_random::range(1, int'(poll_max)));
      end
      while (hold_completions) env.wait_cycles(1);
      collecting = 1;
      env.read_ok(REG_CPL_COUNT, count);
      polls++;
      if (count > 64) kl_tb_report::fail($sformatf("CPL_COUNT read %0d", count));
      // o_irq is registered, so it can still be high just after the last pop
      if (use_interrupt && count == 0) env.wait_cycles(4);
      for (int unsigned i = 0; i < count; i++) take_one();
      collecting = 0;
    end
  endtask

  local task take_one();
    kl_tb_axil_item word0;
    bit [31:0] word1;
    bit [1:0] response;
    completion_t completion;
    kl_tb_command command;

    gap();
    word0 = env.csr.queue_read(REG_CPL_WORD0);
    while (!word0.done) env.wait_cycles(1);
    if (word0.response != RESP_OKAY) kl_tb_report::fail("read of CPL_WORD0 not OKAY");
    gap();
    env.read_ok(REG_CPL_WORD1, word1);
    gap();
    env.csr_write(REG_CPL_POP, 32'(kl_tb_random::next()), response);
    if (response != RESP_OKAY)
      kl_tb_report::fail("CPL_POP answered SLVERR after CPL_COUNT showed a completion");

    completion = completion_t'({word1, word0.data});
    if (completion.reserved != 0)
      kl_tb_report::fail($sformatf("completion word 0 %08h has reserved bits set", word0.data));
    if (!by_tag.exists(completion.tag))
      kl_tb_report::fail($sformatf(
                         "completion %08h_%08h has tag %0d, which no outstanding command carries",
                         word1,
                         word0.data,
                         completion.tag
                         ));
    command = by_tag[completion.tag];
    if (completion.opcode != command.words[0][3:0])
      kl_tb_report::fail($sformatf(
                         "completion of %s carries opcode %0h", command.show(), completion.opcode));
    command.detail = completion.detail;
    if (completion.detail != 0)
      kl_tb_report::fail($sformatf(
                         "completion of %s carries detail %08h, which no command defines",
                         command.show(),
                         completion.detail
                         ));
    complete(command, completion.status, word0.finished);
  endtask

  // a completion matched to its command, at the edge it was read
  function void complete(kl_tb_command command, status_e status, longint at);
    string reason;
    command.status = status;
    command.completed = at;
    command.done = 1;
    check_order(command);

    by_tag.delete(command.tag);
    foreach (outstanding[i]) begin
      if (outstanding[i] == command) begin
        outstanding.delete(i);
        break;
      end
    end
    completed++;
    if (command.status != STATUS_OK) failed++;
    status_count[command.status]++;
    last_progress = env.cycle;
    last_completion = command.completed;
    kl_tb_coverage::hit($sformatf("cmd.%s.%s", kl_tb_command::opcode_name(command.opcode),
                                  kl_tb_command::status_name(command.status)));
    if (trace)
      $display("[%0d] completed %s %s", at, command.show(),
               kl_tb_command::status_name(command.status));
    reason = model.commands.completed(command);
    if (reason != "") kl_tb_report::fail($sformatf("edge %0d: %s", command.completed, reason));
  endfunction

  // completion order that the interface specification fixes
  local function void check_order(kl_tb_command command);
    foreach (outstanding[i]) begin
      kl_tb_command earlier;
      earlier = outstanding[i];
      if (earlier.seq >= command.seq) continue;
      if (command.barrier || earlier.barrier)
        kl_tb_report::fail($sformatf(
                           "%s completed before the earlier %s (next-hop and ECMP writes are barriers)",
                           command.show(),
                           earlier.show()
                           ));
      if (command.ordered && earlier.ordered && command.vrf == earlier.vrf
          && command.key == earlier.key)
        kl_tb_report::fail($sformatf(
                           "%s completed before the earlier %s of the same VRF and lock key",
                           command.show(),
                           earlier.show()
                           ));
    end
  endfunction

  function string figures();
    string text;
    longint span;
    span = last_completion - first_push;
    text = $sformatf(
        "commands: pushed=%0d completed=%0d failed=%0d interrupts=%0d CPL_COUNT reads=%0d CMD_FREE reads=%0d span=%0d cycles",
        pushed,
        completed,
        failed,
        irq_wakeups,
        polls,
        free_reads,
        first_push < 0 ? 0 : span
    );
    for (int unsigned s = 0; s < 16; s++) begin
      if (status_count[s] > 0)
        text = {text, $sformatf(" %s=%0d", kl_tb_command::status_name(status_e'(s)), status_count[s])};
    end
    return text;
  endfunction

endclass
