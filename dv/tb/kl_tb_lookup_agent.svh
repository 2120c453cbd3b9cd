// lookup driver, request and response monitors, latency and admission checks
class kl_tb_lookup_agent;

  virtual kl_tb_lookup_if vif;
  kl_tb_model model;
  kl_tb_lookup_generator generator;

  // driver settings
  kl_tb_lookup_request directed[$];
  int unsigned random_left;
  int unsigned valid_percent = 100;
  int unsigned ready_percent = 100;
  int unsigned hold_percent = 0;
  int unsigned hold_max = 0;

  kl_tb_lookup_request current;
  bit presenting;
  int hold_left;

  // in flight, in admission order
  kl_tb_lookup_request in_flight[$];
  longint last_transfer;
  int unsigned occupancy;

  // recirculation, from the testbench's walk of its own images
  kl_tb_lookup_request unclassified;
  longint reentries[$];
  kl_tb_lookup_request undecided[$];

  // admission pattern
  bit ready_seen;
  longint first_ready;
  int phase;
  bit [15:0] window_valid;
  bit [15:0] window_admit;
  bit [15:0] window_open;
  int unsigned windows_checked;

  // count admission slots lost beyond the write slot instead of failing on the first
  bit count_lost;
  int unsigned lost_slots;

  // figures
  int unsigned admitted;
  int unsigned responded;
  int unsigned exact_latency;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned recirculated;
  int unsigned reentered;
  int unsigned recirculated_responses;
  int unsigned recirculated_exact;
  int unsigned recirculated_latency_max;
  int unsigned single_latency_max;
  int unsigned max_occupancy;
  int unsigned full_cycles;
  int unsigned held_cycles;

  function new(virtual kl_tb_lookup_if vif, kl_tb_model model);
    this.vif   = vif;
    this.model = model;
    generator  = new();
    clear_figures();
    reset();
  endfunction

  function void clear_figures();
    admitted = 0;
    responded = 0;
    exact_latency = 0;
    latency_min = '1;
    latency_max = 0;
    recirculated = 0;
    reentered = 0;
    recirculated_responses = 0;
    recirculated_exact = 0;
    recirculated_latency_max = 0;
    single_latency_max = 0;
    max_occupancy = 0;
    full_cycles = 0;
    held_cycles = 0;
    windows_checked = 0;
  endfunction

  // a reset drops every lookup in flight and the request being presented
  function void reset();
    current = null;
    presenting = 0;
    hold_left = 0;
    in_flight.delete();
    unclassified = null;
    reentries.delete();
    undecided.delete();
    last_transfer = -1000;
    occupancy = 0;
    ready_seen = 0;
    first_ready = 0;
    phase = -1;
    window_valid = '0;
    window_admit = '0;
    window_open = '0;
  endfunction

  function bit idle();
    return current == null && directed.size() == 0 && random_left == 0 && in_flight.size() == 0;
  endfunction

  function void push(int unsigned vrf, bit family, bit [ADDR_W-1:0] address, bit [HASH_W-1:0] hash);
    kl_tb_lookup_request request;
    request = new();
    request.vrf = VRF_W'(vrf);
    request.family = family;
    request.address = address;
    request.hash = hash;
    directed.push_back(request);
  endfunction

  // values the next edge samples
  function void sample (longint at);
    kl_tb_lookup_response got;
    kl_tb_lookup_request head;
    kl_tb_lookup_request open_request;
    longint due;
    longint due_recirculated;
    int unsigned latency;
    bit admit;
    bit reentry;
    string reason;

    // Each walk reads the RAMs here, before the edge that samples them, so a write or an injection
    // that lands before that edge is seen exactly as the block sees it.
    foreach (in_flight[i]) advance_walk(in_flight[i], at);

    // A lookup of a VRF changed through commands is classified at the edge after its admission,
    // where it samples its descriptor, so a flip landing in between is seen as the block sees it.
    if (unclassified != null) begin
      if (model.commands.manages(unclassified.vrf)) begin
        // tables built by the block through commands: the route model decides
        case (model.commands.recirculation(unclassified, at))
          1: unclassified.recirculated = 1;
          2: begin
            unclassified.either = 1;
            undecided.push_back(unclassified);
          end
          default: ;
        endcase
      end
      if (unclassified.recirculated) add_reentry(unclassified);
      unclassified = null;
    end
    reentry = reentries.size() > 0 && reentries[0] == at;

    // A lookup that either version allows is decided by o_req_ready at its re-entry edge, which
    // nothing else lowers there unless the completion buffer is full. When it is full the
    // response time decides.
    if (!reentry && undecided.size() > 0 && undecided[0].admitted + TB_REENTRY_DELAY == at) begin
      open_request = undecided.pop_front();
      if (ready_seen && phase >= 0 && occupancy < CB_DEPTH && (at % 16) != longint'(phase)) begin
        open_request.either = 0;
        open_request.recirculated = !vif.req_ready;
        if (open_request.recirculated) begin
          reentries.push_front(at);
          reentry = 1;
          recirculated++;
          kl_tb_coverage::hit("lookup.recirculated");
          kl_tb_coverage::hit("lookup.recirculation_decided_by_change");
        end
      end
    end
    if (reentry) begin
      void'(reentries.pop_front());
      reentered++;
      if (occupancy >= CB_DEPTH) kl_tb_coverage::hit("lookup.reentry_while_full");
    end

    // ready: low only in the write slot, when a lookup re-enters and when the completion buffer
    // is full
    if (vif.req_ready && !ready_seen) begin
      ready_seen  = 1;
      first_ready = at;
    end
    if (ready_seen) begin
      if (phase < 0) begin
        if (!vif.req_ready && occupancy < CB_DEPTH && !reentry) phase = int'(at % 16);
      end else if (count_lost && !vif.req_ready && (at % 16) != longint'(phase)
                   && occupancy < CB_DEPTH && !reentry) begin
        lost_slots++;
      end else if (vif.req_ready != ((at % 16) != longint'(phase) && occupancy < CB_DEPTH && !reentry))
      begin
        kl_tb_report::fail($sformatf(
                           "o_req_ready=%0d at edge %0d, slot %0d of 16 after the write slot, %0d in flight, re-entry %0d",
                           vif.req_ready,
                           at,
                           (at - phase + 16) % 16,
                           occupancy,
                           reentry
                           ));
      end
      if (reentry && longint'(phase) == at % 16)
        kl_tb_report::fail($sformatf("re-entry due in the write slot at edge %0d", at));
      if (occupancy >= CB_DEPTH) full_cycles++;
    end

    // admission
    admit = vif.req_valid && vif.req_ready;
    if (admit) begin
      if (current == null || !presenting) kl_tb_report::fail("admission with no request presented");
      current.admitted = at;
      current.presented = -1;
      current.walk = model.walker.start(current.vrf, current.family, current.address, current.hash);
      current.pass_seen = 0;
      in_flight.push_back(current);
      unclassified = current;
      current = null;
      presenting = 0;
      admitted++;
    end

    // admissions and re-entries fill 15 of every 16 cycles of continuous requests
    if (ready_seen && phase >= 0) begin
      window_valid = {window_valid[14:0], vif.req_valid};
      window_admit = {window_admit[14:0], admit || reentry};
      window_open  = {window_open[14:0], occupancy < CB_DEPTH};
      if (&window_valid && &window_open) begin
        windows_checked++;
        if ($countones(window_admit) != 15 && !count_lost)
          kl_tb_report::fail($sformatf(
                             "%0d admissions and re-entries in the 16 cycles ending at edge %0d",
                             $countones(window_admit),
                             at
                             ));
      end
    end

    // response: exactly at its due edge, then held until taken
    if (in_flight.size() == 0) begin
      if (vif.rsp_valid)
        kl_tb_report::fail($sformatf("o_rsp_valid at edge %0d with no lookup in flight", at));
    end else begin
      head = in_flight[0];
      due  = head.admitted + (head.recirculated ? TB_RECIRCULATED_LATENCY : LOOKUP_LATENCY);
      if (last_transfer + 1 > due) due = last_transfer + 1;
      due_recirculated = head.admitted + TB_RECIRCULATED_LATENCY;
      if (last_transfer + 1 > due_recirculated) due_recirculated = last_transfer + 1;
      if (!head.either) due_recirculated = due;
      if (vif.rsp_valid) begin
        if (head.presented < 0) begin
          if (at != due && at != due_recirculated)
            kl_tb_report::fail($sformatf(
                               "response of %s admitted at %0d presented at edge %0d, due %0d",
                               head.show(),
                               head.admitted,
                               at,
                               due
                               ));
          if (head.either && at != due) begin
            head.recirculated = 1;
            recirculated++;
          end
          head.either = 0;
          head.presented = at;
        end
        if (vif.rsp_ready) begin
          got = kl_tb_lookup_response::make(
              action_e'(vif.rsp_action),
              vif.rsp_next_hop,
              vif.rsp_match,
              vif.rsp_length,
              vif.rsp_ecc_error
          );
          latency = int'(at - head.admitted);
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (head.recirculated) begin
            recirculated_responses++;
            if (latency == TB_RECIRCULATED_LATENCY) recirculated_exact++;
            if (latency > recirculated_latency_max) recirculated_latency_max = latency;
          end else begin
            if (latency == LOOKUP_LATENCY) exact_latency++;
            if (latency > single_latency_max) single_latency_max = latency;
          end
          responded++;
          last_transfer = at;
          void'(in_flight.pop_front());
          reason = model.check(head, got, at);
          if (reason != "") kl_tb_report::fail($sformatf("edge %0d: %s", at, reason));
          count_response(got);
        end else begin
          held_cycles++;
        end
      end else if (head.presented >= 0) begin
        kl_tb_report::fail($sformatf("o_rsp_valid dropped at edge %0d before transfer", at));
      end else if (at >= due_recirculated) begin
        kl_tb_report::fail(
            $sformatf(
            "response of %s admitted at %0d missing at edge %0d", head.show(), head.admitted, at));
      end
    end

    occupancy = in_flight.size();
    if (occupancy > CB_DEPTH)
      kl_tb_report::fail($sformatf("%0d lookups in flight at edge %0d", occupancy, at));
    if (occupancy > max_occupancy) max_occupancy = occupancy;
  endfunction

  local function void add_reentry(kl_tb_lookup_request request);
    longint due;
    int position;
    due = request.admitted + TB_REENTRY_DELAY;
    position = reentries.size();
    while (position > 0 && reentries[position-1] > due) position--;
    reentries.insert(position, due);
    recirculated++;
    kl_tb_coverage::hit("lookup.recirculated");
  endfunction

  // The walk decides recirculation for tables the testbench built. For tables built through
  // commands the route model does, unless the first pass met an uncorrectable word, which ends
  // the walk.
  local function void advance_walk(kl_tb_lookup_request request, longint at);
    kl_tb_walk walk;
    walk = request.walk;
    if (walk == null) return;
    model.walker.advance(walk, int'(at - request.admitted));
    if (!walk.pass_ended || request.pass_seen) return;
    request.pass_seen = 1;
    if (!model.commands.manages(request.vrf)) begin
      request.recirculated = walk.recirculated;
      if (request.recirculated) add_reentry(request);
      return;
    end
    if (!walk.uncorrectable) return;
    if (request.either) begin
      foreach (undecided[i]) begin
        if (undecided[i] == request) begin
          undecided.delete(i);
          break;
        end
      end
      request.either = 0;
    end
    if (request.recirculated) begin
      foreach (reentries[i]) begin
        if (reentries[i] == request.admitted + TB_REENTRY_DELAY) begin
          reentries.delete(i);
          break;
        end
      end
      request.recirculated = 0;
      recirculated--;
    end
  endfunction

  local function void count_response(kl_tb_lookup_response got);
    if (got.ecc_error) kl_tb_coverage::hit("response.ecc_punt");
    else if (!got.match) kl_tb_coverage::hit($sformatf("response.miss_%s", got.action.name()));
    else begin
      kl_tb_coverage::hit($sformatf("response.%s", got.action.name()));
      if (got.length == 0) kl_tb_coverage::hit("response.default_route");
    end
  endfunction

  function void drive(bit in_reset);
    if (in_reset) begin
      vif.req_valid = 0;
      vif.rsp_ready = 0;
      drive_idle_payload();
      return;
    end

    // request
    if (current == null) begin
      if (directed.size() > 0) current = directed.pop_front();
      else if (random_left > 0) begin
        current = generator.next();
        random_left--;
      end
      presenting = 0;
    end
    if (current != null && !presenting) presenting = kl_tb_random::chance(valid_percent);
    vif.req_valid = presenting;
    if (presenting) begin
      vif.req_vrf = current.vrf;
      vif.req_family = current.family;
      vif.req_addr = current.address;
      vif.req_hash = current.hash;
    end else begin
      drive_idle_payload();
    end

    // response back-pressure
    if (hold_left > 0) begin
      hold_left--;
      vif.rsp_ready = 0;
    end else if (hold_max > 0 && kl_tb_random::chance(hold_percent)) begin
      hold_left = kl_tb_random::range(1, int'(hold_max));
      vif.rsp_ready = 0;
    end else begin
      vif.rsp_ready = kl_tb_random::chance(ready_percent);
    end
  endfunction

  local function void drive_idle_payload();
    vif.req_vrf = VRF_W'(kl_tb_random::next());
    vif.req_family = 1'(kl_tb_random::next());
    vif.req_addr = kl_tb_random::bits128();
    vif.req_hash = HASH_W'(kl_tb_random::next());
  endfunction

  function string figures();
    return $sformatf(
        "lookups=%0d responses=%0d latency min=%0d max=%0d exact44=%0d recirculated=%0d (exact92=%0d max=%0d) admission windows=%0d max in flight=%0d",
        admitted,
        responded,
        responded > 0 ? latency_min : 0,
        latency_max,
        exact_latency,
        recirculated_responses,
        recirculated_exact,
        recirculated_latency_max,
        windows_checked,
        max_occupancy
    );
  endfunction

endclass
