package kl_bits_tb_pkg;
  import kl_pkg::*;

  localparam int unsigned ADDRESSES = 1 << STRIDE_BITS;
  localparam int unsigned POSITIONS = 2 * ADDRESSES;
  localparam int unsigned SIXTEENS = 1 << ROOT_BITS;
  localparam int unsigned NODE_ENTRIES = 16;
  localparam int unsigned FENCE_RUN_LINES = 16;
  localparam int unsigned STAGES = 2;
  localparam int unsigned FORMATS = 4;

  typedef longint unsigned bits_t;

  // node sizes in data bits
  localparam bits_t QUARTER_NODE_BITS = 128;
  localparam bits_t HALF_NODE_BITS = 256;
  localparam bits_t LINE_NODE_BITS = 512;
  localparam bits_t FENCE_LINE_BITS = 512;
  localparam bits_t RUN_LINE_BITS = 512;
  localparam bits_t LEAF_LINE_BITS = 336;
  localparam bits_t ROOT_ENTRY_BITS = 80;
  localparam bits_t ROOT_RUN_LINE_BITS = 1280;
  localparam bits_t ROOT_FENCE_LINE_BITS = 512;
  localparam int unsigned ROOT_RUN_LIMIT = 256;
  localparam bits_t DIRECT_ROOT_BITS = bits_t'(SIXTEENS) * 48;
  localparam real TARGET_BITS = 128.0;

  typedef struct {
    int unsigned address;
    int unsigned length;
    result_t result;
  } route_t;

  typedef struct {
    bit valid;
    int unsigned length;
    result_t result;
  } leaf_t;

  typedef struct {
    int unsigned entries;
    node_format_e format;
    int unsigned run_lines;
    int unsigned leaf_lines;
    bit capacity;
  } analysis_t;

  function automatic string dotted(int unsigned address, int unsigned length);
    return $sformatf("%0d.%0d.%0d.%0d/%0d", address[31:24], address[23:16], address[15:8],
                     address[7:0], length);
  endfunction

  function automatic string format_name(node_format_e format);
    case (format)
      FORMAT_QUARTER: return "quarter";
      FORMAT_HALF: return "half";
      FORMAT_LINE: return "line";
      default: return "fence";
    endcase
  endfunction

  function automatic bits_t node_bits(analysis_t node);
    case (node.format)
      FORMAT_QUARTER: return QUARTER_NODE_BITS;
      FORMAT_HALF: return HALF_NODE_BITS;
      FORMAT_LINE: return LINE_NODE_BITS;
      default: begin
        return FENCE_LINE_BITS + RUN_LINE_BITS * bits_t'(node.run_lines) +
            LEAF_LINE_BITS * bits_t'(node.leaf_lines);
      end
    endcase
  endfunction

  function automatic bit same_leaf(leaf_t a, leaf_t b);
    if (a.valid != b.valid) return 1'b0;
    return !a.valid || ((a.length == b.length) && (a.result == b.result));
  endfunction

  // one cluster as the cluster builder is given it
  class kl_bits_cluster;
    int unsigned stage;
    int unsigned prefix;
    int unsigned base;
    bit present[POSITIONS];
    result_t result[POSITIONS];
    bit child[ADDRESSES];
    bit header_valid;
    result_t header_result;
    int unsigned length_count[STRIDE_BITS+1];
    int unsigned routes;

    function new(int unsigned walk_stage, int unsigned cluster_prefix);
      stage = walk_stage;
      base = ROOT_BITS + STRIDE_BITS * (walk_stage - 1);
      prefix = cluster_prefix;
      header_valid = 1'b0;
      header_result = '0;
      routes = 0;
      foreach (present[p]) begin
        present[p] = 1'b0;
        result[p]  = '0;
      end
      foreach (child[a]) child[a] = 1'b0;
      foreach (length_count[l]) length_count[l] = 0;
    endfunction

    function void add_route(route_t route);
      int unsigned relative;
      int unsigned value;
      relative = route.length - base;
      value = (route.address >> (32 - route.length)) & ((1 << relative) - 1);
      present[(1<<relative)|value] = 1'b1;
      result[(1<<relative)|value] = route.result;
      length_count[relative]++;
      routes++;
    endfunction

    function void add_child(int unsigned address);
      child[address] = 1'b1;
    endfunction

    function void set_header(result_t leaf_result);
      header_valid  = 1'b1;
      header_result = leaf_result;
    endfunction

    function int unsigned child_count();
      int unsigned count;
      count = 0;
      foreach (child[a]) count += child[a];
      return count;
    endfunction

    // longest prefix of this cluster over each address
    function void expand(ref leaf_t leaves[ADDRESSES]);
      foreach (leaves[a]) begin
        leaves[a].valid  = 1'b0;
        leaves[a].length = 0;
        leaves[a].result = '0;
        for (int unsigned length = 1; length <= STRIDE_BITS; length++) begin
          int unsigned position;
          position = (1 << length) | (a >> (STRIDE_BITS - length));
          if (present[position]) begin
            leaves[a].valid  = 1'b1;
            leaves[a].length = length;
            leaves[a].result = result[position];
          end
        end
      end
    endfunction

    // Independent count of entries, format, run lines and leaf lines. A packed node holds a run
    // with a child and a shorter match as two entries, and a fence node as one child with leaf
    // whose leaf sits in the leaf line of its run line.
    function analysis_t analyse(output int unsigned attached);
      leaf_t leaves[ADDRESSES];
      analysis_t node;
      int unsigned entries;
      int unsigned runs;
      bit line_has_leaf[FENCE_RUN_LINES];
      int unsigned small_entries;

      expand(leaves);
      entries = 0;
      runs = 0;
      attached = 0;
      foreach (line_has_leaf[l]) line_has_leaf[l] = 1'b0;
      for (int unsigned a = 0; a < ADDRESSES; a++) begin
        bit run_start;
        run_start = (a == 0) || child[a] || child[a-1] || !same_leaf(leaves[a], leaves[a-1]);
        if (!run_start) continue;

        // the leading run without a match is implicit
        if ((a == 0) && !child[a] && !leaves[a].valid) continue;

        entries++;
        if (child[a] && leaves[a].valid && (leaves[a].length != STRIDE_BITS)) begin
          entries++;
          attached++;
          line_has_leaf[runs/NODE_ENTRIES] = 1'b1;
        end
        runs++;
      end

      small_entries   = entries + int'(header_valid);
      node.capacity   = 1'b0;
      node.run_lines  = 0;
      node.leaf_lines = 0;
      node.entries    = small_entries;
      if (small_entries <= NODE_ENTRIES / 4) node.format = FORMAT_QUARTER;
      else if (small_entries <= NODE_ENTRIES / 2) node.format = FORMAT_HALF;
      else if (small_entries <= NODE_ENTRIES) node.format = FORMAT_LINE;
      else begin
        node.format = FORMAT_FENCE;
        node.entries = runs;
        node.run_lines = (runs + NODE_ENTRIES - 1) / NODE_ENTRIES;
        foreach (line_has_leaf[l]) node.leaf_lines += line_has_leaf[l];
      end
      return node;
    endfunction

    function string shape(analysis_t got);
      string lengths;
      string listed;
      string where;
      string head;
      string tail;
      int unsigned attached;
      void'(analyse(attached));
      lengths = "";
      for (int unsigned relative = 1; relative <= STRIDE_BITS; relative++) begin
        if (length_count[relative] != 0) begin
          lengths = {lengths, $sformatf(" /%0d:%0d", base + relative, length_count[relative])};
        end
      end
      where = dotted(prefix, base);
      listed = lengths.substr(1, lengths.len() - 1);
      head = $sformatf("stage %0d cluster %s, %0d prefixes (%s)", stage, where, routes, listed);
      tail = $sformatf(
          ", %0d children (%0d with a shorter match), %s, %0d entries",
          child_count(),
          attached,
          header_valid ? "header" : "no header",
          got.entries
      );
      return {head, tail};
    endfunction
  endclass

  // a route table split into its root prefixes and its clusters
  class kl_bits_table;
    string name;
    string kind;
    route_t routes[$];
    int unsigned root_routes[$];
    int unsigned stage1_routes[int unsigned][$];
    int unsigned stage2_routes[int unsigned][$];
    result_t twenty_four[int unsigned];
    bit stage1_keys[int unsigned];

    function new(string table_name, string table_kind);
      name = table_name;
      kind = table_kind;
    endfunction

    function bit read(string path);
      int fd;
      int count;
      int unsigned address;
      int unsigned length;
      int unsigned leaf_result;
      fd = $fopen(path, "r");
      if (fd == 0) return 1'b0;
      forever begin
        route_t route;
        count = $fscanf(fd, "%h %d %h\n", address, length, leaf_result);
        if (count != 3) break;
        if ((length == 0) || (length > 32)) begin
          $fclose(fd);
          return 1'b0;
        end
        route.address = address;
        route.length  = length;
        route.result  = result_t'(leaf_result);
        add(route);
      end
      $fclose(fd);
      return routes.size() != 0;
    endfunction

    function void add(route_t route);
      int unsigned index;
      index = routes.size();
      routes.push_back(route);
      if (route.length <= ROOT_BITS) begin
        root_routes.push_back(index);
      end else if (route.length <= ROOT_BITS + STRIDE_BITS) begin
        stage1_routes[route.address>>16].push_back(index);
        stage1_keys[route.address>>16] = 1'b1;
        if (route.length == ROOT_BITS + STRIDE_BITS) twenty_four[route.address>>8] = route.result;
      end else begin
        stage2_routes[route.address>>8].push_back(index);
        stage1_keys[route.address>>16] = 1'b1;
      end
    endfunction

    function kl_bits_cluster stage1_cluster(int unsigned sixteen);
      kl_bits_cluster cluster;
      cluster = new(1, sixteen << 16);
      if (stage1_routes.exists(sixteen)) begin
        foreach (stage1_routes[sixteen][i]) cluster.add_route(routes[stage1_routes[sixteen][i]]);
      end
      for (int unsigned a = 0; a < ADDRESSES; a++) begin
        if (stage2_routes.exists((sixteen << 8) | a)) cluster.add_child(a);
      end
      return cluster;
    endfunction

    function kl_bits_cluster stage2_cluster(int unsigned parent);
      kl_bits_cluster cluster;
      cluster = new(2, parent << 8);
      foreach (stage2_routes[parent][i]) cluster.add_route(routes[stage2_routes[parent][i]]);
      if (twenty_four.exists(parent)) cluster.set_header(twenty_four[parent]);
      return cluster;
    endfunction

    // share of routes per length group, in percent
    function string length_mix();
      int unsigned groups[6];
      int unsigned bounds[6] = '{15, 16, 22, 23, 24, 32};
      string names[6] = '{"/1-15", "/16", "/17-22", "/23", "/24", "/25-32"};
      string mix;
      real share;
      foreach (groups[g]) groups[g] = 0;
      foreach (routes[i]) begin
        for (int unsigned g = 0; g < 6; g++) begin
          if (routes[i].length <= bounds[g]) begin
            groups[g]++;
            break;
          end
        end
      end
      mix = "";
      foreach (groups[g]) begin
        share = 100.0 * real'(groups[g]) / real'(routes.size());
        mix   = {mix, (g == 0) ? "" : ", ", $sformatf("%s %0.1f%%", names[g], share)};
      end
      return mix;
    endfunction

    // runs of a compact root: a leaf change or a child /16 starts a new run
    function int unsigned root_runs();
      leaf_t leaves[];
      int unsigned runs;
      leaves = new[SIXTEENS];
      foreach (leaves[s]) begin
        leaves[s].valid  = 1'b0;
        leaves[s].length = 0;
        leaves[s].result = '0;
      end
      for (int unsigned length = 1; length <= ROOT_BITS; length++) begin
        foreach (root_routes[i]) begin
          route_t route;
          int unsigned first;
          route = routes[root_routes[i]];
          if (route.length != length) continue;
          first = route.address >> 16;
          for (int unsigned s = first; s < first + (1 << (ROOT_BITS - length)); s++) begin
            leaves[s].valid  = 1'b1;
            leaves[s].length = length;
            leaves[s].result = route.result;
          end
        end
      end
      runs = 0;
      for (int unsigned s = 0; s < SIXTEENS; s++) begin
        bit run_start;
        run_start = (s == 0) || stage1_keys.exists(s);
        if (s != 0) run_start |= stage1_keys.exists(s - 1) || !same_leaf(leaves[s], leaves[s-1]);
        runs += int'(run_start);
      end
      return runs;
    endfunction
  endclass

  // node memory of one table
  class kl_bits_tally;
    bits_t walk_bits[STAGES];
    int unsigned clusters[STAGES];
    int unsigned formats[STAGES][FORMATS];
    int unsigned run_lines[STAGES];
    int unsigned leaf_lines[STAGES];
    int unsigned root_runs;
    bit direct;
    bits_t root_bits;
    string misses[$];
    int unsigned miss_routes;
    string mismatches[$];

    function new();
      foreach (walk_bits[s]) begin
        walk_bits[s]  = 0;
        clusters[s]   = 0;
        run_lines[s]  = 0;
        leaf_lines[s] = 0;
        foreach (formats[s][f]) formats[s][f] = 0;
      end
      root_runs = 0;
      direct = 1'b0;
      root_bits = 0;
      miss_routes = 0;
    endfunction

    function void add_cluster(kl_bits_cluster cluster, analysis_t got);
      analysis_t model;
      int unsigned attached;
      int unsigned stage;
      string builder;
      string expected;
      stage = cluster.stage - 1;
      model = cluster.analyse(attached);
      if (got != model) begin
        builder = $sformatf(
            ", builder %s with %0d run lines%s",
            format_name(
                got.format
            ),
            got.run_lines,
            got.capacity ? " refused" : ""
        );
        if (got.leaf_lines != 0)
          builder = {builder, $sformatf(" and %0d leaf lines", got.leaf_lines)};
        expected = $sformatf(
            ", model %0d entries, %s with %0d run lines%s",
            model.entries,
            format_name(
                model.format
            ),
            model.run_lines,
            model.capacity ? " refused" : ""
        );
        if (model.leaf_lines != 0)
          expected = {expected, $sformatf(" and %0d leaf lines", model.leaf_lines)};
        mismatches.push_back({cluster.shape(got), builder, expected});
      end
      // the node memory is counted in the layout of the model, which the builder must match
      clusters[stage]++;
      if (model.capacity) begin
        misses.push_back(cluster.shape(model));
        miss_routes += cluster.routes;
        return;
      end
      formats[stage][model.format]++;
      run_lines[stage] += model.run_lines;
      leaf_lines[stage] += model.leaf_lines;
      walk_bits[stage] += node_bits(model);
    endfunction

    function void set_root(int unsigned runs);
      root_runs = runs;
      direct = runs > ROOT_RUN_LIMIT;
      if (direct) root_bits = 0;
      else if (runs <= NODE_ENTRIES / 4) root_bits = ROOT_ENTRY_BITS * NODE_ENTRIES / 4;
      else if (runs <= NODE_ENTRIES / 2) root_bits = ROOT_ENTRY_BITS * NODE_ENTRIES / 2;
      else if (runs <= NODE_ENTRIES) root_bits = ROOT_RUN_LINE_BITS;
      else begin
        root_bits = ROOT_FENCE_LINE_BITS +
            ROOT_RUN_LINE_BITS * bits_t'((runs + 32'(NODE_ENTRIES) - 1) / 32'(NODE_ENTRIES));
      end
    endfunction

    function real figure(int unsigned routes);
      return real'(walk_bits[0] + walk_bits[1] + root_bits) / real'(routes);
    endfunction

    function bit passed(int unsigned routes);
      return (figure(routes) <= TARGET_BITS) && (misses.size() == 0) && (mismatches.size() == 0);
    endfunction

    function void print(kl_bits_table route_table);
      int unsigned routes;
      bits_t walk;
      string placement;
      routes = route_table.routes.size();
      placement = (route_table.kind == "paper") ? "clustered as in the paper" :
          "random placement, the harder case";
      $display("table %s, %s: %0d routes", route_table.name, placement, routes);
      $display("  lengths: %s", route_table.length_mix());
      for (int unsigned s = 0; s < STAGES; s++) begin
        $display("  walk stage %0d: %0d clusters, %0d bits, %0.1f per route", s + 1, clusters[s],
                 walk_bits[s], real'(walk_bits[s]) / real'(routes));
        $display(
            "    quarter %0d, half %0d, line %0d, fence %0d over %0d run lines and %0d leaf lines",
            formats[s][FORMAT_QUARTER], formats[s][FORMAT_HALF], formats[s][FORMAT_LINE],
            formats[s][FORMAT_FENCE], run_lines[s], leaf_lines[s]);
      end
      if (direct) begin
        $display("  root: %0d runs, over %0d, so a direct root with an empty overlay, 0 bits",
                 root_runs, ROOT_RUN_LIMIT);
      end else begin
        $display("  root: %0d runs in a compact root, %0d bits", root_runs, root_bits);
      end
      walk = walk_bits[0] + walk_bits[1];
      $display("  node memory: %0d walk-stage bits + %0d root-node bits = %0d bits", walk,
               root_bits, walk + root_bits);
      if (direct) begin
        $display("  bits per route: %0.1f, direct-root share beside it: %0.1f", figure(routes),
                 real'(DIRECT_ROOT_BITS) / real'(routes));
      end else begin
        $display("  bits per route: %0.1f, no direct root", figure(routes));
      end
      $display("  misses: %0d clusters refused, holding %0d routes", misses.size(), miss_routes);
      foreach (misses[i]) $display("    miss: %s", misses[i]);
      foreach (mismatches[i]) $display("    model mismatch: %s", mismatches[i]);
      $display("  table %s", passed(routes) ? "passed" : "failed");
    endfunction
  endclass

endpackage
