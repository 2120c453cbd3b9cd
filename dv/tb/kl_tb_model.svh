class kl_tb_version;
  int unsigned number;
  longint opened;
  longint certain;
  kl_tb_route_table route_set;
endclass

typedef class kl_tb_command_model;

// versioned scoreboard: a response must equal the longest match in some version of its VRF's
// table open between admission and response, never older than one an earlier lookup saw
class kl_tb_model;

  kl_tb_version versions[int unsigned][$];
  int unsigned floor_number[int unsigned];
  int unsigned next_number[int unsigned];
  kl_tb_result_tables results;
  kl_tb_walker walker;
  kl_tb_command_model commands;

  int unsigned checked;
  int unsigned only_older;
  int unsigned only_newer;
  int unsigned ecc_punts;

  // ECC events of answered lookups, one per RAM and edge, with an uncorrectable used word and with
  // a corrected one, and reads that met errors only in words they do not use
  int unsigned reads_uncorrectable;
  int unsigned reads_corrected;
  int unsigned reads_unused_error;
  int unsigned host_reads_corrected;
  int unsigned host_lookups_corrected;

  // the uncorrectable events reported at the latest edge since reset, as ECC_LAST values; the
  // register is not cleared with the counters
  bit [31:0] last_events[$];
  longint last_report_at;

  function new(kl_tb_walker walker);
    this.walker = walker;
    results = new();
    commands = new(this);
  endfunction

  function void clear();
    versions.delete();
    floor_number.delete();
    next_number.delete();
    results.clear();
    commands.clear();
    clear_reads();
    last_events.delete();
  endfunction

  local function void ensure(int unsigned vrf);
    kl_tb_version first;
    if (versions.exists(vrf)) return;
    first = new();
    first.number = 0;
    first.opened = 0;
    first.certain = 0;
    first.route_set = new();
    versions[vrf].push_back(first);
    floor_number[vrf] = 0;
    next_number[vrf]  = 1;
  endfunction

  function kl_tb_route_table latest(int unsigned vrf);
    ensure(vrf);
    return versions[vrf][$].route_set;
  endfunction

  function void publish(int unsigned vrf, kl_tb_route_table route_set, longint opened,
                        longint certain);
    kl_tb_version version;
    ensure(vrf);
    version = new();
    version.number = next_number[vrf];
    next_number[vrf]++;
    version.opened = opened;
    version.certain = certain;
    version.route_set = route_set.copy();
    versions[vrf].push_back(version);
  endfunction

  // the group line is read with the first k_group result writes applied, the next hop later, with
  // the first k_next_hop
  function kl_tb_lookup_response evaluate(kl_tb_route_table route_set, kl_tb_lookup_request request,
                                          longint k_group, longint k_next_hop = -1);
    kl_tb_result_t result;
    int unsigned length;
    if (!route_set.enabled_for(request.family))
      return kl_tb_lookup_response::miss(route_set.miss_for(request.family));
    if (!route_set.lookup(request.family, request.address, result, length))
      return kl_tb_lookup_response::miss(route_set.miss_for(request.family));
    return resolve(result, length, request, k_group, k_next_hop);
  endfunction

  function kl_tb_lookup_response resolve(kl_tb_result_t result, int unsigned length,
                                         kl_tb_lookup_request request, longint k_group,
                                         longint k_next_hop);
    int unsigned next_hop;
    kl_tb_ecmp_group group;
    next_hop = result[NEXT_HOP_W-1:0];
    if (result[RESULT_W-1]) begin
      group = results.group_at(result[ECMP_GROUP_W-1:0], k_group);
      next_hop = group.next_hop[group.member(request.hash)];
    end
    if (k_next_hop < k_group) k_next_hop = k_group;
    return kl_tb_lookup_response::make(
        results.action_at(next_hop, k_next_hop), next_hop, 1, length, 0
    );
  endfunction

  // A lookup punts with the ECC flag exactly when its walk, taken at the sampling edge of each
  // read, used a word that was uncorrectable at that edge. Everything else goes on to the version
  // check.
  function string ecc_check(kl_tb_lookup_request request, kl_tb_lookup_response got);
    kl_tb_walk walk;
    kl_tb_memory_e bad_memory;
    walk = request.walk;
    if (walk == null || walk.step != WALK_DONE)
      return $sformatf(
          "%s admitted at %0d: response before its walk ended", request.show(), request.admitted
      );
    reads_uncorrectable += walk.reads_uncorrectable;
    reads_corrected += walk.reads_corrected;
    reads_unused_error += walk.reads_unused_error;
    host_reads_corrected += walk.host_reads_corrected;
    host_lookups_corrected += walk.host_lookup_corrected;
    if (walk.bad_events.size() > 0) begin
      if (last_events.size() == 0 || request.admitted + walk.bad_report_edge > last_report_at) begin
        last_events.delete();
        last_report_at = request.admitted + walk.bad_report_edge;
      end
      if (request.admitted + walk.bad_report_edge == last_report_at)
        foreach (walk.bad_events[i]) last_events.push_back(walk.bad_events[i]);
    end
    if (walk.uncorrectable) begin
      if (!got.same(kl_tb_lookup_response::ecc_punt()))
        return $sformatf(
            "%s admitted at %0d: got %s, expected the ECC punt, because it read %s uncorrectable",
            request.show(),
            request.admitted,
            got.show(),
            walk.show_bad()
        );
      checked++;
      ecc_punts++;
      bad_memory = kl_tb_memory_e'(walk.bad_word.memory);
      if (walk.recirculated) kl_tb_coverage::hit($sformatf("ecc.punt.%s.pass2", bad_memory.name()));
      else kl_tb_coverage::hit($sformatf("ecc.punt.%s", bad_memory.name()));
      return "";
    end
    if (got.ecc_error)
      return $sformatf(
          "%s admitted at %0d: got %s, but none of the %0d words it read was uncorrectable at its edge (walk %s)",
          request.show(),
          request.admitted,
          got.show(),
          walk.used.size(),
          walk.response.show()
      );
    return "";
  endfunction

  // the ECC tallies of the lookups answered since
  function void clear_reads();
    reads_uncorrectable = 0;
    reads_corrected = 0;
    reads_unused_error = 0;
    host_reads_corrected = 0;
    host_lookups_corrected = 0;
  endfunction

  // ECC_LOOKUP_LAST: of the events reported at the latest edge, the one with the lowest memory
  // number (zero when there was none)
  function bit [31:0] lookup_last();
    bit [31:0] lowest;
    lowest = '0;
    foreach (last_events[i])
    if (i == 0 || last_events[i][31:24] < lowest[31:24]) lowest = last_events[i];
    return lowest;
  endfunction

  // whether ECC_LAST may name the value when the latest uncorrectable events were the lookups'
  function bit lookup_last_allows(bit [31:0] last);
    foreach (last_events[i]) if (last_events[i] == last) return 1;
    return 0;
  endfunction

  // "" when the response fits some open version, otherwise the reason
  function string check(kl_tb_lookup_request request, kl_tb_lookup_response got, longint responded);
    kl_tb_version list[$];
    longint k_low;
    longint k_high;
    kl_tb_lookup_response expected;
    int unsigned matched[$];
    int unsigned eligible[$];
    string wanted;
    bit found;
    int unsigned vrf;

    vrf = request.vrf;
    wanted = ecc_check(request, got);
    if (wanted != "" || request.walk.uncorrectable) return wanted;
    if (commands.manages(vrf)) begin
      results.prune(request.admitted);
      checked++;
      return commands.check(request, got, responded);
    end
    ensure(vrf);
    checked++;

    // drop versions no later lookup can see
    while (versions[vrf].size() > 1 && versions[vrf][1].certain <= request.admitted) begin
      void'(versions[vrf].pop_front());
    end
    results.prune(request.admitted);
    list = versions[vrf];

    k_low  = results.applied_by(request.admitted);
    k_high = results.opened_by(responded);
    wanted = "";
    foreach (list[i]) begin
      if (list[i].number < floor_number[vrf]) continue;
      if (list[i].opened > responded) continue;
      eligible.push_back(list[i].number);
      found = 0;
      for (longint p = k_low; p <= k_high && !found; p++) begin
        for (longint q = p; q <= k_high && !found; q++) begin
          expected = evaluate(list[i].route_set, request, p, q);
          if (expected.same(got)) found = 1;
          else if (p == q) wanted = {wanted, $sformatf(" v%0d%s", list[i].number, expected.show())};
        end
      end
      if (found) matched.push_back(list[i].number);
    end
    if (matched.size() == 0) begin
      if (floor_number[vrf] > list[0].number)
        wanted = {
          wanted,
          $sformatf(" (older versions ruled out: an earlier lookup saw v%0d)", floor_number[vrf])
        };
      return $sformatf(
          "%s admitted at %0d: got %s, expected%s",
          request.show(),
          request.admitted,
          got.show(),
          wanted
      );
    end

    if (eligible.size() > 1) kl_tb_coverage::hit("scoreboard.open_window");
    if (matched[0] > floor_number[vrf]) floor_number[vrf] = matched[0];
    if (matched.size() == 1 && eligible.size() > 1) begin
      if (matched[0] == eligible[$]) only_newer++;
      else only_older++;
    end
    return "";
  endfunction

endclass
