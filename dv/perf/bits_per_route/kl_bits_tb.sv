module kl_bits_tb;
  import kl_pkg::*;
  import kl_bits_tb_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned POSITION_BEATS = POSITIONS / LANES;
  localparam int unsigned CHILD_BEATS = ADDRESSES / LANES;
  localparam int unsigned POSITION_BEAT_W = $clog2(POSITION_BEATS);
  localparam int unsigned CHILD_BEAT_W = $clog2(CHILD_BEATS);
  localparam int unsigned ENTRY_COUNT_W = $clog2(2 * ADDRESSES + 1);
  localparam int unsigned RUN_LINE_COUNT_W = $clog2(ENTRIES_PER_LINE + 1);
  localparam int unsigned WAIT_LIMIT = 2000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // cluster load
  logic clear;
  logic load_ready;
  logic position_valid;
  logic [POSITION_BEAT_W-1:0] position_beat;
  logic [LANES-1:0] position_mask;
  logic [LANES-1:0] position_present;
  result_t [LANES-1:0] position_result;
  logic child_valid;
  logic [CHILD_BEAT_W-1:0] child_beat;
  logic [LANES-1:0] child_mask;
  logic [LANES-1:0] child_present;
  node_ptr_t [LANES-1:0] child_node;

  // expansion and analysis
  logic start_valid;
  logic start_ready;
  logic start_header_valid;
  result_t start_header_result;
  logic result_valid;
  logic [ENTRY_COUNT_W-1:0] result_entries;
  node_format_e result_format;
  logic [RUN_LINE_COUNT_W-1:0] result_run_lines;
  logic result_capacity;
  logic result_error;
  logic result_leaf;
  logic [ENTRIES_PER_LINE-1:0] result_leaf_lines;

  // emission, used only to discard
  logic emit_valid;
  logic emit_ready;
  logic emit_discard;

  // unused ports
  logic copy_ready;
  logic line_valid;
  logic line_fence;
  logic line_leaf;
  logic [LINE_W-1:0] line_number;
  logic [RUN_LINE_W-1:0] line_data;
  logic [QUARTERS-1:0] line_wmask;
  logic line_last;
  logic line_rebuild;
  logic ecc_corrected;
  logic ecc_uncorrectable;

  kl_cluster_builder u_builder (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_clear              (clear),
      .o_load_ready         (load_ready),
      .i_position_valid     (position_valid),
      .i_position_beat      (position_beat),
      .i_position_mask      (position_mask),
      .i_position_present   (position_present),
      .i_position_result    (position_result),
      .i_child_valid        (child_valid),
      .i_child_beat         (child_beat),
      .i_child_mask         (child_mask),
      .i_child_present      (child_present),
      .i_child_node         (child_node),
      .i_start_valid        (start_valid),
      .o_start_ready        (start_ready),
      .i_start_header_valid (start_header_valid),
      .i_start_header_result(start_header_result),
      .o_result_valid       (result_valid),
      .o_result_entries     (result_entries),
      .o_result_format      (result_format),
      .o_result_run_lines   (result_run_lines),
      .o_result_capacity    (result_capacity),
      .o_result_error       (result_error),
      .o_result_leaf        (result_leaf),
      .o_result_leaf_lines  (result_leaf_lines),
      .i_emit_valid         (emit_valid),
      .o_emit_ready         (emit_ready),
      .i_emit_discard       (emit_discard),
      .i_emit_line          ('0),
      .i_emit_quarter       ('0),
      .i_emit_run_line      ('0),
      .i_copy_valid         (1'b0),
      .o_copy_ready         (copy_ready),
      .i_copy_last          (1'b0),
      .i_copy_fence         (1'b0),
      .i_copy_format        (FORMAT_QUARTER),
      .i_copy_source_quarter('0),
      .i_copy_target_quarter('0),
      .i_copy_address       ('0),
      .i_copy_remove        (1'b0),
      .i_copy_child         ('0),
      .i_copy_line          ('0),
      .i_copy_run_line      ('0),
      .i_copy_data          ('0),
      .i_copy_rerror        ('0),
      .o_line_valid         (line_valid),
      .i_line_ready         (1'b1),
      .o_line_fence         (line_fence),
      .o_line_leaf          (line_leaf),
      .o_line_number        (line_number),
      .o_line_data          (line_data),
      .o_line_wmask         (line_wmask),
      .o_line_last          (line_last),
      .o_line_rebuild       (line_rebuild),
      .o_ecc_corrected      (ecc_corrected),
      .o_ecc_uncorrectable  (ecc_uncorrectable)
  );

  // inputs change at falling edges, and every ready is registered in the builder
  task automatic quiet_load();
    clear = 1'b0;
    position_valid = 1'b0;
    position_beat = '0;
    position_mask = '0;
    position_present = '0;
    position_result = '0;
    child_valid = 1'b0;
    child_beat = '0;
    child_mask = '0;
    child_present = '0;
    child_node = '0;
  endtask

  task automatic next_cycle(ref int unsigned cycles, input string what);
    @(negedge clk);
    cycles++;
    if (cycles == WAIT_LIMIT) $fatal(1, "cluster builder never raised %s", what);
  endtask

  // a clear and the beats that hold prefixes or children
  task automatic load(kl_bits_cluster cluster);
    int unsigned position_beats[$];
    int unsigned child_beats[$];
    int unsigned steps;
    int unsigned waited;

    for (int unsigned beat = 0; beat < POSITION_BEATS; beat++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        if (cluster.present[LANES*beat+k]) begin
          position_beats.push_back(beat);
          break;
        end
      end
    end
    for (int unsigned beat = 0; beat < CHILD_BEATS; beat++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        if (cluster.child[LANES*beat+k]) begin
          child_beats.push_back(beat);
          break;
        end
      end
    end

    steps = (position_beats.size() > child_beats.size()) ? position_beats.size() :
        child_beats.size();
    if (steps == 0) steps = 1;
    for (int unsigned step = 0; step < steps; step++) begin
      quiet_load();
      clear = (step == 0);
      if (step < position_beats.size()) begin
        int unsigned beat;
        beat = position_beats[step];
        position_valid = 1'b1;
        position_beat = POSITION_BEAT_W'(beat);
        for (int unsigned k = 0; k < LANES; k++) begin
          position_mask[k] = cluster.present[LANES*beat+k];
          position_present[k] = cluster.present[LANES*beat+k];
          position_result[k] = cluster.result[LANES*beat+k];
        end
      end
      if (step < child_beats.size()) begin
        int unsigned beat;
        beat = child_beats[step];
        child_valid = 1'b1;
        child_beat = CHILD_BEAT_W'(beat);
        for (int unsigned k = 0; k < LANES; k++) begin
          child_mask[k] = cluster.child[LANES*beat+k];
          child_present[k] = cluster.child[LANES*beat+k];
          child_node[k].format = FORMAT_QUARTER;
          child_node[k].line = LINE_W'(LANES * beat + k);
          child_node[k].quarter = '0;
        end
      end
      waited = 0;
      while (!load_ready) next_cycle(waited, "load ready");
      @(negedge clk);
    end
    quiet_load();
  endtask

  // expansion and analysis, then the node is discarded
  task automatic measure(kl_bits_cluster cluster, output analysis_t got);
    int unsigned waited;
    load(cluster);

    start_valid = 1'b1;
    start_header_valid = cluster.header_valid;
    start_header_result = cluster.header_result;
    waited = 0;
    while (!start_ready) next_cycle(waited, "start ready");
    @(negedge clk);
    start_valid = 1'b0;
    start_header_valid = 1'b0;

    waited = 0;
    while (!result_valid) next_cycle(waited, "result valid");
    if (result_error) $fatal(1, "memory error in the cluster builder");
    got.entries = int'(result_entries);
    got.format = result_format;
    got.run_lines = int'(result_run_lines);
    got.capacity = result_capacity;
    got.leaf_lines = result_leaf_lines;

    emit_valid = 1'b1;
    emit_discard = 1'b1;
    waited = 0;
    while (!emit_ready) next_cycle(waited, "emit ready");
    @(negedge clk);
    emit_valid   = 1'b0;
    emit_discard = 1'b0;
  endtask

  task automatic measure_table(kl_bits_table route_table, kl_bits_tally tally);
    kl_bits_cluster cluster;
    analysis_t got;

    foreach (route_table.stage1_keys[sixteen]) begin
      cluster = route_table.stage1_cluster(sixteen);
      measure(cluster, got);
      tally.add_cluster(cluster, got);
    end
    foreach (route_table.stage2_routes[parent]) begin
      cluster = route_table.stage2_cluster(parent);
      measure(cluster, got);
      tally.add_cluster(cluster, got);
    end
    tally.set_root(route_table.root_runs());
  endtask

  initial begin
    string manifest;
    int fd;
    int unsigned passed;
    int unsigned failed;
    int unsigned paper_tables;
    real worst;

    quiet_load();
    start_valid = 1'b0;
    start_header_valid = 1'b0;
    start_header_result = '0;
    emit_valid = 1'b0;
    emit_discard = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (!$value$plusargs("manifest=%s", manifest)) $fatal(1, "no +manifest=<file>");
    fd = $fopen(manifest, "r");
    if (fd == 0) $fatal(1, "cannot open %s", manifest);

    passed = 0;
    failed = 0;
    paper_tables = 0;
    worst = 0.0;
    forever begin
      string name;
      string kind;
      string path;
      kl_bits_table route_table;
      kl_bits_tally tally;
      if ($fscanf(fd, "%s %s %s\n", name, kind, path) != 3) break;
      route_table = new(name, kind);
      if (!route_table.read(path)) $fatal(1, "cannot read table %s from %s", name, path);
      tally = new;
      measure_table(route_table, tally);
      tally.print(route_table);
      if (tally.passed(route_table.routes.size())) passed++;
      else failed++;
      if (kind == "paper") begin
        paper_tables++;
        if (tally.figure(route_table.routes.size()) > worst)
          worst = tally.figure(route_table.routes.size());
      end
    end
    $fclose(fd);

    if (paper_tables == 0) $fatal(1, "no paper-shaped table in %s", manifest);
    $display("bits per route: %0.1f (target %0.0f)", worst, TARGET_BITS);
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

  // every node is discarded, so no line leaves the builder
  a_no_lines :
  assert property (@(posedge clk) disable iff (!rst_n) !line_valid);

  a_no_memory_errors :
  assert property (@(posedge clk) disable iff (!rst_n) !ecc_corrected && !ecc_uncorrectable);

endmodule
