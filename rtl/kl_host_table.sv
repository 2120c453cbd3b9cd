module kl_host_table
  import kl_pkg::*;
  import kl_host_pkg::*;
#(
    parameter  int unsigned LINES           = HOST_LINES,
    parameter  int unsigned RELOCATIONS     = 8,
    parameter  int unsigned REWRITES        = HOST_REWRITES,
    parameter  int unsigned GENERATION_BITS = GENERATION_W,
    parameter  int unsigned QUERIES         = 4,
    localparam int unsigned LINE_ADDR_W     = $clog2(LINES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOT_W-1:0] i_slot,
    input logic i_init_active,
    input logic [INIT_INDEX_W-1:0] i_init_index,

    input  walk_token_t i_token,
    input  walk_token_t i_last_token,
    output walk_token_t o_last_token,

    input  logic                           i_request_valid,
    output logic                           o_request_ready,
    input  host_request_t                  i_request,
    output logic                           o_done_valid,
    input  logic                           i_done_ready,
    output logic          [HOST_TAG_W-1:0] o_done_tag,
    output status_e                        o_done_status,

    input logic                      i_flip_valid,
    input logic   [       VRF_W-1:0] i_flip_vrf,
    input logic   [GENERATION_W-1:0] i_flip_generation,
    input epoch_t                    i_epoch,
    input logic                      i_drain_valid,
    input epoch_t                    i_drain_epoch,

    input  logic [QUERIES-1:0][VRF_W-1:0] i_owed_vrf,
    output logic [QUERIES-1:0]            o_owed,

    output logic o_idle,
    output ecc_event_t [HOST_WAYS:0] o_ecc
);

  localparam logic [SLOT_W-1:0] WRITE_SLOT = write_slot(OFFSET_HOST);
  localparam int unsigned ECC_LINE_W = $bits(o_ecc[0].line);

  if (LINES < 2 || LINES > (1 << HOST_HASH_W) || (LINES & (LINES - 1)) != 0) begin : g_lines_check
    $error("LINES must be a power of two from 2 to 2^16");
  end

  if (GENERATION_BITS < 2 || GENERATION_BITS > GENERATION_W) begin : g_generation_check
    $error("GENERATION_BITS must be from 2 to GENERATION_W");
  end

  // lookup taken as it enters walk stage 8, for edge n+35
  logic lookup_a_r;
  logic lookup_b_r;
  logic lookup_c_r;
  // verilator lint_off UNUSEDSIGNAL
  // the tokens are copied whole, and the compare reads only the key, vrf and generation
  walk_token_t token_a_r;
  walk_token_t token_b_r;
  walk_token_t token_c_r;
  // verilator lint_on UNUSEDSIGNAL
  logic [HOST_KEY_W-1:0] key_a;
  logic [HOST_WAYS-1:0][LINE_ADDR_W-1:0] lookup_lines;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_a_r <= 1'b0;
      lookup_b_r <= 1'b0;
      lookup_c_r <= 1'b0;
    end else begin
      lookup_a_r <= i_token.lookup.valid && !i_token.lookup.pass && !i_token.ecc_error;
      lookup_b_r <= lookup_a_r;
      lookup_c_r <= lookup_b_r;
    end
  end

  always_ff @(posedge i_clk) begin
    token_a_r <= i_token;
    token_b_r <= token_a_r;
    token_c_r <= token_b_r;
  end

  // four hashes, for the ways' sampling edge n+36
  assign key_a = host_key(token_a_r.lookup.vrf, token_a_r.lookup.family, token_a_r.lookup.key);

  always_comb begin
    for (int unsigned w = 0; w < HOST_WAYS; w++) begin
      lookup_lines[w] = LINE_ADDR_W'(host_hash(w, key_a));
    end
  end

  // updater access in the write slot
  logic access_valid;
  logic access_write;
  logic [HOST_WAYS-1:0] access_ways;
  logic [HOST_WAYS-1:0][LINE_ADDR_W-1:0] access_line;
  host_line_t access_wdata;
  logic [HOST_LINE_WORDS-1:0] access_wmask;
  logic access_read_r;
  logic access_return_r;

  // ways
  logic init_write;
  host_line_t [HOST_WAYS-1:0] way_rdata;
  logic [HOST_WAYS-1:0][HOST_LINE_WORDS-1:0] way_corrected;
  logic [HOST_WAYS-1:0][HOST_LINE_WORDS-1:0] way_uncorrectable;
  logic [HOST_WAYS-1:0] way_read_r;
  logic [HOST_WAYS-1:0] way_return_r;
  logic [HOST_WAYS-1:0][LINE_ADDR_W-1:0] way_line_read_r;
  logic [HOST_WAYS-1:0][LINE_ADDR_W-1:0] way_line_return_r;

  assign init_write = i_init_active && (32'(i_init_index) < LINES);

  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_way
    logic ram_en;
    logic ram_we;
    logic [LINE_ADDR_W-1:0] ram_addr;
    host_line_t ram_wdata;
    logic [HOST_LINE_WORDS-1:0] ram_wmask;

    always_comb begin
      ram_en = lookup_a_r;
      ram_we = 1'b0;
      ram_addr = lookup_lines[w];
      ram_wdata = access_wdata;
      ram_wmask = access_wmask;
      if (init_write) begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = i_init_index[LINE_ADDR_W-1:0];
        ram_wdata = '0;
        ram_wmask = '1;
      end else if (access_valid) begin
        ram_en   = access_ways[w];
        ram_we   = access_write;
        ram_addr = access_line[w];
      end
    end

    kl_ram #(
        .DEPTH (LINES),
        .WORDS (HOST_LINE_WORDS),
        .WORD_W(HOST_WORD_W)
    ) u_way_ram (
        .i_clk          (i_clk),
        .i_en           (ram_en),
        .i_we           (ram_we),
        .i_addr         (ram_addr),
        .i_wdata        (ram_wdata),
        .i_wmask        (ram_wmask),
        .i_poison       ('0),
        .o_rdata        (way_rdata[w]),
        .o_corrected    (way_corrected[w]),
        .o_uncorrectable(way_uncorrectable[w])
    );

    always_ff @(posedge i_clk) begin
      way_read_r[w] <= ram_en && !ram_we;
      way_return_r[w] <= way_read_r[w];
      way_line_read_r[w] <= ram_addr;
      way_line_return_r[w] <= way_line_read_r[w];
      if (!i_rst_n) begin
        way_read_r[w]   <= 1'b0;
        way_return_r[w] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_read_r   <= 1'b0;
      access_return_r <= 1'b0;
    end else begin
      access_read_r   <= access_valid && !access_write && !init_write;
      access_return_r <= access_read_r;
    end
  end

  // compare and visibility, for edge n+38
  logic [HOST_WAYS-1:0] way_hit;
  logic [HOST_WAYS-1:0] way_error;
  logic hit_nxt;
  logic error_nxt;
  result_t result_nxt;
  logic hit_valid_r;
  logic hit_r;
  logic error_r;
  result_t result_r;
  logic family_r;
  logic [CB_INDEX_W-1:0] hit_cb_index_r;

  always_comb begin
    host_head_t head[HOST_LINE_WORDS];
    logic [HOST_LINE_WORDS-1:0] word_hit;
    hit_nxt = 1'b0;
    error_nxt = 1'b0;
    result_nxt = '0;
    for (int unsigned w = 0; w < HOST_WAYS; w++) begin
      for (int unsigned k = 0; k < HOST_LINE_WORDS; k++) begin
        head[k] = host_head_t'(way_rdata[w][k]);
        word_hit[k] = host_match_ipv4(head[k], token_c_r.lookup.vrf, token_c_r.lookup.key) &&
            host_visible(head[k], token_c_r.generation, GENERATION_BITS);
      end
      if (token_c_r.lookup.family == FAMILY_IPV6) begin
        word_hit = '0;
        word_hit[0] = host_match_ipv6(way_rdata[w], token_c_r.lookup.vrf, token_c_r.lookup.key) &&
            host_visible(head[0], token_c_r.generation, GENERATION_BITS);
      end
      way_hit[w]   = word_hit != '0;
      way_error[w] = way_uncorrectable[w] != '0;
      for (int unsigned k = 0; k < HOST_LINE_WORDS; k++) begin
        result_nxt |= {RESULT_W{word_hit[k]}} & head[k].result;
      end
    end
    hit_nxt   = way_hit != '0;
    error_nxt = way_error != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_valid_r <= 1'b0;
    end else begin
      hit_valid_r <= lookup_c_r;
    end
  end

  // Several copies of one route can be visible while a relocation is written, and they are
  // equal, so their results are ored.
  always_ff @(posedge i_clk) begin
    hit_r <= hit_nxt;
    error_r <= error_nxt;
    result_r <= result_nxt;
    family_r <= token_c_r.lookup.family;
    hit_cb_index_r <= token_c_r.lookup.cb_index;
  end

  // a visible host route is the longest match, and an ipv6 hit ends the walk
  always_comb begin
    o_last_token = i_last_token;
    if (hit_valid_r && !i_last_token.ecc_error) begin
      if (error_r) begin
        o_last_token.ecc_error   = 1'b1;
        o_last_token.walk_active = 1'b0;
      end else if (hit_r) begin
        o_last_token.best = '{
            valid: 1'b1,
            result: result_r,
            length: family_r ? LENGTH_W'(ADDR_W) : LENGTH_W'(HOST_HEAD_ADDR_W)
        };
        o_last_token.walk_active = 1'b0;
      end
    end
  end

  // update side
  logic job_valid;
  logic job_ready;
  host_rewrite_t job;
  logic push_valid;
  host_rewrite_t push;
  logic push_space;
  logic update_idle;
  logic rewrite_empty;
  logic rewrite_active;
  logic [VRF_W-1:0] rewrite_vrf;
  logic [QUERIES-1:0] queue_owed;

  kl_host_update #(
      .LINES          (LINES),
      .RELOCATIONS    (RELOCATIONS),
      .GENERATION_BITS(GENERATION_BITS)
  ) u_update (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (i_slot),
      .i_init_active   (i_init_active),
      .i_request_valid (i_request_valid),
      .o_request_ready (o_request_ready),
      .i_request       (i_request),
      .o_done_valid    (o_done_valid),
      .i_done_ready    (i_done_ready),
      .o_done_tag      (o_done_tag),
      .o_done_status   (o_done_status),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_push_valid    (push_valid),
      .o_push          (push),
      .i_push_space    (push_space),
      .o_access_valid  (access_valid),
      .o_access_write  (access_write),
      .o_access_ways   (access_ways),
      .o_access_line   (access_line),
      .o_access_wdata  (access_wdata),
      .o_access_wmask  (access_wmask),
      .i_access_rvalid (access_return_r),
      .i_access_rdata  (way_rdata),
      .i_access_rerror (way_uncorrectable),
      .o_idle          (update_idle),
      .o_rewrite_active(rewrite_active),
      .o_rewrite_vrf   (rewrite_vrf)
  );

  kl_host_rewrite #(
      .REWRITES       (REWRITES),
      .GENERATION_BITS(GENERATION_BITS),
      .QUERIES        (QUERIES)
  ) u_rewrite (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_active    (i_init_active),
      .i_init_index     (i_init_index),
      .i_push_valid     (push_valid),
      .i_push           (push),
      .o_push_space     (push_space),
      .o_job_valid      (job_valid),
      .i_job_ready      (job_ready),
      .o_job            (job),
      .i_flip_valid     (i_flip_valid),
      .i_flip_vrf       (i_flip_vrf),
      .i_flip_generation(i_flip_generation),
      .i_epoch          (i_epoch),
      .i_drain_valid    (i_drain_valid),
      .i_drain_epoch    (i_drain_epoch),
      .i_owed_vrf       (i_owed_vrf),
      .o_owed           (queue_owed),
      .o_empty          (rewrite_empty),
      .o_ecc            (o_ecc[HOST_WAYS])
  );

  assign o_idle = update_idle && rewrite_empty;

  // A vrf is owed a rewrite while one of its rewrites is queued or being made. The answer comes a
  // cycle late, which is safe because a rewrite is queued only while a request of its vrf is in
  // the table, and that request completes after the push.
  logic [QUERIES-1:0] owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      for (int unsigned q = 0; q < QUERIES; q++) begin
        owed_r[q] <= queue_owed[q] || (rewrite_active && (rewrite_vrf == i_owed_vrf[q]));
      end
    end
  end

  assign o_owed = owed_r;

  // Way events are held one cycle, until the token leaves walk stage 8, and a lookup's are dropped
  // when the walk has set the token's ecc error, because the lookup's response then does not depend
  // on the ways.
  logic [HOST_WAYS-1:0] way_event_corrected_r;
  logic [HOST_WAYS-1:0] way_event_uncorrectable_r;
  logic [HOST_WAYS-1:0][LINE_ADDR_W-1:0] way_event_line_r;
  logic way_event_counted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_event_corrected_r <= '0;
      way_event_uncorrectable_r <= '0;
    end else begin
      for (int unsigned w = 0; w < HOST_WAYS; w++) begin
        way_event_corrected_r[w] <= way_return_r[w] && (way_corrected[w] != '0);
        way_event_uncorrectable_r[w] <= way_return_r[w] && (way_uncorrectable[w] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    way_event_line_r <= way_line_return_r;
  end

  assign way_event_counted = !hit_valid_r || !i_last_token.ecc_error;

  for (genvar w = 0; w < HOST_WAYS; w++) begin : g_way_ecc
    assign o_ecc[w] = '{
            lookup: hit_valid_r,
            corrected: way_event_corrected_r[w] && way_event_counted,
            uncorrectable: way_event_uncorrectable_r[w] && way_event_counted,
            memory: MEM_HOST_WAY_0 + 8'(w),
            line: ECC_LINE_W'(way_event_line_r[w])
        };
  end

  // assertions
`ifndef SYNTHESIS
  a_access_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_valid |-> (i_slot == WRITE_SLOT));

  a_lookup_outside_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_a_r |-> (i_slot != WRITE_SLOT));

  a_no_access_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_active |-> !(access_valid || lookup_a_r));

  a_hit_meets_its_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hit_valid_r |-> (i_last_token.lookup.valid && !i_last_token.lookup.pass &&
      (i_last_token.lookup.cb_index == hit_cb_index_r)));

  a_token_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_last_token.lookup.valid && o_last_token.walk_active |-> !o_last_token.ecc_error);
`endif

endmodule
