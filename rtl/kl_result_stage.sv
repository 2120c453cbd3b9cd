module kl_result_stage
  import kl_pkg::*;
#(
    parameter  int unsigned ECMP_GROUPS = NUM_ECMP_GROUPS,
    parameter  int unsigned NEXT_HOPS   = NUM_NEXT_HOPS,
    localparam int unsigned ECMP_WORDS  = ECMP_MEMBERS + ECMP_BOUNDARY_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SLOT_W-1:0] i_slot,
    input logic i_init_active,
    input logic [INIT_INDEX_W-1:0] i_init_index,

    input walk_token_t i_token,

    output logic o_cb_write_valid,
    output logic [CB_INDEX_W-1:0] o_cb_write_index,
    output response_t o_cb_write_response,
    output logic o_release,
    output epoch_t o_release_epoch,

    input logic i_ecmp_slot_valid,
    input logic i_ecmp_slot_write,
    input logic [ECMP_GROUP_W-1:0] i_ecmp_slot_addr,
    input ecmp_line_t i_ecmp_slot_wdata,
    input logic [ECMP_WORDS-1:0] i_ecmp_slot_wmask,
    input logic [ECMP_WORDS-1:0] i_ecmp_slot_poison,
    output logic o_ecmp_slot_rvalid,
    output ecmp_line_t o_ecmp_slot_rdata,
    output logic [ECMP_WORDS-1:0] o_ecmp_slot_rerror,
    output logic [ECMP_WORDS-1:0] o_ecmp_slot_rcorrected,

    input logic i_next_hop_slot_valid,
    input logic i_next_hop_slot_write,
    input logic [NEXT_HOP_W-1:0] i_next_hop_slot_addr,
    input next_hop_entry_t i_next_hop_slot_wdata,
    input logic i_next_hop_slot_wmask,
    input logic i_next_hop_slot_poison,
    output logic o_next_hop_slot_rvalid,
    output next_hop_entry_t o_next_hop_slot_rdata,
    output logic o_next_hop_slot_rerror,
    output logic o_next_hop_slot_rcorrected,

    output ecc_event_t [2:0] o_ecc
);

  localparam int unsigned ECMP_ADDR_W = (ECMP_GROUPS > 1) ? $clog2(ECMP_GROUPS) : 1;
  localparam int unsigned HOP_ADDR_W = (NEXT_HOPS > 1) ? $clog2(NEXT_HOPS) : 1;
  localparam int unsigned MEMBER_LINE_W = ECMP_MEMBERS * NEXT_HOP_W;
  localparam int unsigned BOUNDARY_LINE_W = ECMP_BOUNDARY_WORDS * ECMP_BOUNDARY_WORD_W;
  localparam int unsigned ECC_MEMBER = 0;
  localparam int unsigned ECC_BOUNDARY = 1;
  localparam int unsigned ECC_NEXT_HOP = 2;
  localparam next_hop_entry_t NEXT_HOP_EMPTY = '{reserved: '0, action: ACTION_DROP};

  // ecmp read request, presented for edge n+39
  logic ecmp_lookup;
  logic [HASH_W/2-1:0] fold;

  assign ecmp_lookup = i_token.lookup.valid && !i_token.ecc_error && i_token.best.valid &&
      i_token.best.result.ecmp;
  assign fold = i_token.lookup.hash[HASH_W-1:HASH_W/2] ^ i_token.lookup.hash[HASH_W/2-1:0];

  // ecmp port
  logic ecmp_en;
  logic member_en;
  logic boundary_en;
  logic ecmp_we;
  logic [ECMP_ADDR_W-1:0] ecmp_addr;
  logic [MEMBER_LINE_W-1:0] member_wdata;
  logic [BOUNDARY_LINE_W-1:0] boundary_wdata;
  logic [ECMP_WORDS-1:0] ecmp_wmask;
  logic [ECMP_WORDS-1:0] ecmp_poison;
  logic ecmp_slot_read;

  always_comb begin
    ecmp_en = 1'b0;
    ecmp_we = 1'b0;
    ecmp_addr = ECMP_ADDR_W'(i_token.best.result.index);
    member_wdata = i_ecmp_slot_wdata[ECMP_LINE_W-1:BOUNDARY_LINE_W];
    boundary_wdata = i_ecmp_slot_wdata[BOUNDARY_LINE_W-1:0];
    ecmp_wmask = i_ecmp_slot_wmask;
    ecmp_poison = i_ecmp_slot_poison;
    if (i_init_active) begin
      ecmp_en = 32'(i_init_index) < ECMP_GROUPS;
      ecmp_we = 1'b1;
      ecmp_addr = ECMP_ADDR_W'(i_init_index);
      member_wdata = '0;
      boundary_wdata = '0;
      ecmp_wmask = '1;
      ecmp_poison = '0;
    end else if (i_ecmp_slot_valid) begin
      ecmp_en   = 1'b1;
      ecmp_we   = i_ecmp_slot_write;
      ecmp_addr = ECMP_ADDR_W'(i_ecmp_slot_addr);
    end else begin
      ecmp_en = ecmp_lookup;
    end
    ecmp_en = ecmp_en && i_rst_n;
  end

  // a write leaves a ram whose words it does not touch idle
  assign member_en = ecmp_en && (!ecmp_we || |ecmp_wmask[ECMP_MEMBERS-1:0]);
  assign boundary_en = ecmp_en && (!ecmp_we || |ecmp_wmask[ECMP_WORDS-1:ECMP_MEMBERS]);

  assign ecmp_slot_read = i_rst_n && !i_init_active && i_ecmp_slot_valid && !i_ecmp_slot_write;

  logic [MEMBER_LINE_W-1:0] member_rdata;
  logic [ECMP_MEMBERS-1:0] member_corrected;
  logic [ECMP_MEMBERS-1:0] member_uncorrectable;
  logic [BOUNDARY_LINE_W-1:0] boundary_rdata;
  logic [ECMP_BOUNDARY_WORDS-1:0] boundary_corrected;
  logic [ECMP_BOUNDARY_WORDS-1:0] boundary_uncorrectable;

  kl_ram #(
      .DEPTH (ECMP_GROUPS),
      .WORDS (ECMP_MEMBERS),
      .WORD_W(NEXT_HOP_W)
  ) u_ecmp_member_ram (
      .i_clk          (i_clk),
      .i_en           (member_en),
      .i_we           (ecmp_we),
      .i_addr         (ecmp_addr),
      .i_wdata        (member_wdata),
      .i_wmask        (ecmp_wmask[ECMP_MEMBERS-1:0]),
      .i_poison       (ecmp_poison[ECMP_MEMBERS-1:0]),
      .o_rdata        (member_rdata),
      .o_corrected    (member_corrected),
      .o_uncorrectable(member_uncorrectable)
  );

  kl_ram #(
      .DEPTH (ECMP_GROUPS),
      .WORDS (ECMP_BOUNDARY_WORDS),
      .WORD_W(ECMP_BOUNDARY_WORD_W)
  ) u_ecmp_boundary_ram (
      .i_clk          (i_clk),
      .i_en           (boundary_en),
      .i_we           (ecmp_we),
      .i_addr         (ecmp_addr),
      .i_wdata        (boundary_wdata),
      .i_wmask        (ecmp_wmask[ECMP_WORDS-1:ECMP_MEMBERS]),
      .i_poison       (ecmp_poison[ECMP_WORDS-1:ECMP_MEMBERS]),
      .o_rdata        (boundary_rdata),
      .o_corrected    (boundary_corrected),
      .o_uncorrectable(boundary_uncorrectable)
  );

  // lookup fields while the ecmp line is read
  logic read_valid_r;
  logic read_ecmp_r;
  logic [CB_INDEX_W-1:0] read_cb_index_r;
  epoch_t read_epoch_r;
  action_e read_miss_action_r;
  best_match_t read_best_r;
  logic read_ecc_error_r;
  logic [HASH_W/2-1:0] read_fold_r;

  // lookup fields while the member is selected
  logic select_valid_r;
  logic select_ecmp_r;
  logic [CB_INDEX_W-1:0] select_cb_index_r;
  epoch_t select_epoch_r;
  action_e select_miss_action_r;
  best_match_t select_best_r;
  logic select_ecc_error_r;
  logic [HASH_W/2-1:0] select_fold_r;

  // ecmp read tracking for events and slot data
  logic ecmp_read_r;
  logic ecmp_data_r;
  logic ecmp_slot_read_r;
  logic ecmp_slot_data_r;
  logic [ECMP_ADDR_W-1:0] ecmp_read_addr_r;
  logic [ECMP_ADDR_W-1:0] ecmp_data_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      read_ecmp_r <= 1'b0;
      select_valid_r <= 1'b0;
      select_ecmp_r <= 1'b0;
      ecmp_read_r <= 1'b0;
      ecmp_data_r <= 1'b0;
      ecmp_slot_read_r <= 1'b0;
      ecmp_slot_data_r <= 1'b0;
    end else begin
      read_valid_r <= i_token.lookup.valid;
      read_ecmp_r <= ecmp_lookup;
      select_valid_r <= read_valid_r;
      select_ecmp_r <= read_ecmp_r;
      ecmp_read_r <= ecmp_en && !ecmp_we;
      ecmp_data_r <= ecmp_read_r;
      ecmp_slot_read_r <= ecmp_slot_read;
      ecmp_slot_data_r <= ecmp_slot_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_cb_index_r <= i_token.lookup.cb_index;
    read_epoch_r <= i_token.lookup.epoch;
    read_miss_action_r <= i_token.miss_action;
    read_best_r <= i_token.best;
    read_ecc_error_r <= i_token.ecc_error;
    read_fold_r <= fold;

    select_cb_index_r <= read_cb_index_r;
    select_epoch_r <= read_epoch_r;
    select_miss_action_r <= read_miss_action_r;
    select_best_r <= read_best_r;
    select_ecc_error_r <= read_ecc_error_r;
    select_fold_r <= read_fold_r;

    ecmp_read_addr_r <= ecmp_addr;
    ecmp_data_addr_r <= ecmp_read_addr_r;
  end

  // member select
  ecmp_line_t ecmp_line;
  logic [ECMP_BOUNDARIES-1:0] below;
  logic [ECMP_MEMBERS-1:0] member_edge;
  logic [NEXT_HOP_W-1:0] member_next_hop;
  logic member_error;
  logic boundary_error;
  logic ecmp_error;

  assign ecmp_line = {member_rdata, boundary_rdata};

  always_comb begin
    for (int unsigned i = 0; i < ECMP_BOUNDARIES; i++) begin
      below[i] = (6'(i) < ecmp_line.last_member) && (ecmp_line.boundary[i] <= select_fold_r);
    end
  end

  // edge of the thermometer code, so the select is an and-or instead of a count and a mux
  always_comb begin
    member_edge[0] = !below[0];
    for (int unsigned m = 1; m < ECMP_MEMBERS - 1; m++) begin
      member_edge[m] = below[m-1] && !below[m];
    end
    member_edge[ECMP_MEMBERS-1] = below[ECMP_BOUNDARIES-1];
  end

  always_comb begin
    member_next_hop = '0;
    member_error = 1'b0;
    for (int unsigned m = 0; m < ECMP_MEMBERS; m++) begin
      member_next_hop |= ecmp_line.next_hop[m] & {NEXT_HOP_W{member_edge[m]}};
      member_error |= member_edge[m] && member_uncorrectable[m];
    end
  end

  assign boundary_error = |boundary_uncorrectable;
  assign ecmp_error = select_ecmp_r && (member_error || boundary_error);

  // next-hop request, presented for edge n+41
  logic hop_lookup;
  logic [NEXT_HOP_W-1:0] hop_index;
  logic hop_ecc_error;

  assign hop_ecc_error = select_ecc_error_r || ecmp_error;
  assign hop_lookup = select_valid_r && select_best_r.valid && !hop_ecc_error;
  assign hop_index = select_ecmp_r ? member_next_hop : select_best_r.result.index;

  // next-hop port
  logic hop_en;
  logic hop_we;
  logic [HOP_ADDR_W-1:0] hop_addr;
  next_hop_entry_t hop_wdata;
  logic hop_wmask;
  logic hop_poison;
  logic hop_slot_read;

  always_comb begin
    hop_en = 1'b0;
    hop_we = 1'b0;
    hop_addr = HOP_ADDR_W'(hop_index);
    hop_wdata = i_next_hop_slot_wdata;
    hop_wmask = i_next_hop_slot_wmask;
    hop_poison = i_next_hop_slot_poison;
    if (i_init_active) begin
      hop_en = 32'(i_init_index) < NEXT_HOPS;
      hop_we = 1'b1;
      hop_addr = HOP_ADDR_W'(i_init_index);
      hop_wdata = NEXT_HOP_EMPTY;
      hop_wmask = 1'b1;
      hop_poison = 1'b0;
    end else if (i_next_hop_slot_valid) begin
      hop_en   = 1'b1;
      hop_we   = i_next_hop_slot_write;
      hop_addr = HOP_ADDR_W'(i_next_hop_slot_addr);
    end else begin
      hop_en = hop_lookup;
    end
    hop_en = hop_en && i_rst_n && (!hop_we || hop_wmask);
  end

  assign hop_slot_read = i_rst_n && !i_init_active && i_next_hop_slot_valid &&
      !i_next_hop_slot_write;

  next_hop_entry_t hop_rdata;
  logic hop_corrected;
  logic hop_uncorrectable;

  kl_ram #(
      .DEPTH (NEXT_HOPS),
      .WORDS (1),
      .WORD_W(NEXT_HOP_ENTRY_W)
  ) u_next_hop_ram (
      .i_clk          (i_clk),
      .i_en           (hop_en),
      .i_we           (hop_we),
      .i_addr         (hop_addr),
      .i_wdata        (hop_wdata),
      .i_wmask        (hop_wmask),
      .i_poison       (hop_poison),
      .o_rdata        (hop_rdata),
      .o_corrected    (hop_corrected),
      .o_uncorrectable(hop_uncorrectable)
  );

  // lookup fields while the next hop is read
  logic hop_valid_r;
  logic hop_read_r;
  logic [CB_INDEX_W-1:0] hop_cb_index_r;
  epoch_t hop_epoch_r;
  action_e hop_miss_action_r;
  logic hop_match_r;
  logic [LENGTH_W-1:0] hop_length_r;
  logic [NEXT_HOP_W-1:0] hop_index_r;
  logic hop_ecc_error_r;

  // lookup fields while the response is formed
  logic respond_valid_r;
  logic respond_read_r;
  logic [CB_INDEX_W-1:0] respond_cb_index_r;
  epoch_t respond_epoch_r;
  action_e respond_miss_action_r;
  logic respond_match_r;
  logic [LENGTH_W-1:0] respond_length_r;
  logic [NEXT_HOP_W-1:0] respond_index_r;
  logic respond_ecc_error_r;

  // next-hop read tracking for events and slot data
  logic hop_read_any_r;
  logic hop_data_r;
  logic hop_slot_read_r;
  logic hop_slot_data_r;
  logic [HOP_ADDR_W-1:0] hop_read_addr_r;
  logic [HOP_ADDR_W-1:0] hop_data_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hop_valid_r <= 1'b0;
      hop_read_r <= 1'b0;
      respond_valid_r <= 1'b0;
      respond_read_r <= 1'b0;
      hop_read_any_r <= 1'b0;
      hop_data_r <= 1'b0;
      hop_slot_read_r <= 1'b0;
      hop_slot_data_r <= 1'b0;
    end else begin
      hop_valid_r <= select_valid_r;
      hop_read_r <= hop_lookup;
      respond_valid_r <= hop_valid_r;
      respond_read_r <= hop_read_r;
      hop_read_any_r <= hop_en && !hop_we;
      hop_data_r <= hop_read_any_r;
      hop_slot_read_r <= hop_slot_read;
      hop_slot_data_r <= hop_slot_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hop_cb_index_r <= select_cb_index_r;
    hop_epoch_r <= select_epoch_r;
    hop_miss_action_r <= select_miss_action_r;
    hop_match_r <= select_best_r.valid;
    hop_length_r <= select_best_r.length;
    hop_index_r <= hop_index;
    hop_ecc_error_r <= hop_ecc_error;

    respond_cb_index_r <= hop_cb_index_r;
    respond_epoch_r <= hop_epoch_r;
    respond_miss_action_r <= hop_miss_action_r;
    respond_match_r <= hop_match_r;
    respond_length_r <= hop_length_r;
    respond_index_r <= hop_index_r;
    respond_ecc_error_r <= hop_ecc_error_r;

    hop_read_addr_r <= hop_addr;
    hop_data_addr_r <= hop_read_addr_r;
  end

  // response, presented for edge n+43
  action_e hop_action;
  logic respond_error;

  assign hop_action = (hop_rdata.action == ACTION_RSVD) ? ACTION_PUNT : hop_rdata.action;
  assign respond_error = respond_ecc_error_r || (respond_read_r && hop_uncorrectable);

  always_comb begin
    o_cb_write_response = '0;
    if (respond_error) begin
      o_cb_write_response.action = ACTION_PUNT;
      o_cb_write_response.ecc_error = 1'b1;
    end else if (!respond_match_r) begin
      o_cb_write_response.action = respond_miss_action_r;
    end else begin
      o_cb_write_response.action = hop_action;
      o_cb_write_response.next_hop = respond_index_r;
      o_cb_write_response.match = 1'b1;
      o_cb_write_response.length = respond_length_r;
    end
  end

  assign o_cb_write_valid = respond_valid_r;
  assign o_cb_write_index = respond_cb_index_r;
  assign o_release = respond_valid_r;
  assign o_release_epoch = respond_epoch_r;

  // slot read data
  assign o_ecmp_slot_rvalid = ecmp_slot_data_r;
  assign o_ecmp_slot_rdata = ecmp_line;
  assign o_ecmp_slot_rerror = {boundary_uncorrectable, member_uncorrectable};
  assign o_ecmp_slot_rcorrected = {boundary_corrected, member_corrected};
  assign o_next_hop_slot_rvalid = hop_slot_data_r;
  assign o_next_hop_slot_rdata = hop_rdata;
  assign o_next_hop_slot_rerror = hop_uncorrectable;
  assign o_next_hop_slot_rcorrected = hop_corrected;

  // ecc events: a lookup counts the chosen member only, and none behind a bad boundary word
  logic [ECMP_MEMBERS-1:0] member_counted;

  assign member_counted = ecmp_slot_data_r ? '1 : boundary_error ? '0 : member_edge;

  always_comb begin
    o_ecc[ECC_MEMBER] = '{
        lookup: !ecmp_slot_data_r,
        corrected: ecmp_data_r && |(member_corrected & member_counted),
        uncorrectable: ecmp_data_r && |(member_uncorrectable & member_counted),
        memory: MEM_ECMP_MEMBER,
        line: 24'(ecmp_data_addr_r)
    };
    o_ecc[ECC_BOUNDARY] = '{
        lookup: !ecmp_slot_data_r,
        corrected: ecmp_data_r && |boundary_corrected,
        uncorrectable: ecmp_data_r && |boundary_uncorrectable,
        memory: MEM_ECMP_BOUNDARY,
        line: 24'(ecmp_data_addr_r)
    };
    o_ecc[ECC_NEXT_HOP] = '{
        lookup: !hop_slot_data_r,
        corrected: hop_data_r && hop_corrected,
        uncorrectable: hop_data_r && hop_uncorrectable,
        memory: MEM_NEXT_HOP,
        line: 24'(hop_data_addr_r)
    };
  end

  // the walk fields end at stage 8
  logic unused_token;
  assign unused_token = ^{
      i_token.lookup.vrf,
      i_token.lookup.family,
      i_token.lookup.pass,
      i_token.lookup.key,
      i_token.walk_active,
      i_token.node
  };

  // assertions
`ifndef SYNTHESIS
  localparam logic [SLOT_W-1:0] ECMP_SLOT = write_slot(OFFSET_ECMP);
  localparam logic [SLOT_W-1:0] HOP_SLOT = write_slot(OFFSET_NEXT_HOP);

  logic boundaries_ordered;
  logic token_valid;
  epoch_t token_epoch;
  logic [CB_INDEX_W-1:0] token_cb_index;
  logic [CB_INDEX_W+$bits(response_t)+EPOCH_W-1:0] response_fields;
  logic [ECMP_WORDS:0] slot_errors;

  always_comb begin
    boundaries_ordered = 1'b1;
    for (int unsigned i = 1; i < ECMP_BOUNDARIES; i++) begin
      if (6'(i) < ecmp_line.last_member && ecmp_line.boundary[i] < ecmp_line.boundary[i-1]) begin
        boundaries_ordered = 1'b0;
      end
    end
  end

  assign token_valid = i_token.lookup.valid;
  assign token_epoch = i_token.lookup.epoch;
  assign token_cb_index = i_token.lookup.cb_index;
  assign response_fields = {o_cb_write_index, o_cb_write_response, o_release_epoch};
  assign slot_errors = {o_ecmp_slot_rerror, o_next_hop_slot_rerror};

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // slot rules
  a_ecmp_slot_in_write_slot :
  assert property (i_ecmp_slot_valid |-> i_slot == ECMP_SLOT && !i_init_active);

  a_next_hop_slot_in_write_slot :
  assert property (i_next_hop_slot_valid |-> i_slot == HOP_SLOT && !i_init_active);

  a_lookup_absent_in_write_slot :
  assert property (i_slot == ECMP_SLOT |-> !token_valid);

  a_lookup_absent_in_init :
  assert property (i_init_active |-> !token_valid);

  a_ecmp_slot_meets_no_lookup :
  assert property (!(i_ecmp_slot_valid && ecmp_lookup));

  a_next_hop_slot_meets_no_lookup :
  assert property (!(i_next_hop_slot_valid && hop_lookup));

  // one release per token
  a_release_follows_token :
  assert property (token_valid |-> ##4 o_release);

  a_release_has_token :
  assert property (o_release |-> $past(token_valid, 4));

  a_release_epoch :
  assert property (o_release |-> o_release_epoch == $past(token_epoch, 4));

  a_write_index :
  assert property (o_cb_write_valid |-> o_cb_write_index == $past(token_cb_index, 4));

  a_write_with_release :
  assert property (o_cb_write_valid == o_release);

  // outputs
  a_response_known :
  assert property (o_cb_write_valid |-> !$isunknown(response_fields));

  a_slot_errors_known :
  assert property (o_ecmp_slot_rvalid || o_next_hop_slot_rvalid |-> !$isunknown(slot_errors));

  a_member_edge_one_hot :
  assert property (select_ecmp_r && boundaries_ordered |-> $onehot(member_edge));

  a_ecc_error_punts :
  assert property (o_cb_write_valid && o_cb_write_response.ecc_error |->
      o_cb_write_response.action == ACTION_PUNT && !o_cb_write_response.match);
`endif

endmodule
