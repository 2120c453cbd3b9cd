module kl_front_end
  import kl_pkg::*;
#(
    parameter int unsigned INIT_DEPTH = 98304
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookup request
    input  logic              i_req_valid,
    output logic              o_req_ready,
    input  logic [ VRF_W-1:0] i_req_vrf,
    input  logic              i_req_family,
    input  logic [ADDR_W-1:0] i_req_addr,
    input  logic [HASH_W-1:0] i_req_hash,

    // completion buffer and epoch
    input  logic                    i_cb_free,
    input  logic   [CB_INDEX_W-1:0] i_cb_alloc_index,
    output logic                    o_admit,
    input  epoch_t                  i_epoch,

    // admission register
    output lookup_t o_lookup,

    // recirculation
    input  walk_token_t i_last_token,
    output logic        o_recirculate,
    output walk_token_t o_reentry_token,

    // slots and initialization
    output logic [      SLOT_W-1:0] o_slot,
    output logic                    o_init_active,
    output logic [INIT_INDEX_W-1:0] o_init_index,
    output logic                    o_init_done
);

  localparam int unsigned IPV4_ADDR_W = 32;
  localparam logic [INIT_INDEX_W-1:0] INIT_LAST = INIT_INDEX_W'(INIT_DEPTH - 1);

  if (INIT_DEPTH < 1 || INIT_DEPTH > (1 << INIT_INDEX_W)) begin : g_init_depth_check
    $error("INIT_DEPTH must be between 1 and 2**INIT_INDEX_W");
  end

  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  logic init_active_r;
  logic init_active_nxt;
  logic [INIT_INDEX_W-1:0] init_index_r;
  logic [INIT_INDEX_W-1:0] init_index_nxt;
  logic init_done_r;
  logic init_done_nxt;
  logic slot_open;
  logic reentry_due;
  logic [ADDR_W-1:0] request_key;
  lookup_t request_lookup;
  lookup_t lookup_r;
  lookup_t lookup_nxt;

  // slot counter
  assign slot_nxt = slot_r + 1'b1;

  // initialization pass
  always_comb begin
    init_active_nxt = init_active_r;
    init_index_nxt  = init_index_r;
    init_done_nxt   = init_done_r;
    if (init_active_r) begin
      if (init_index_r == INIT_LAST) begin
        init_active_nxt = 1'b0;
        init_done_nxt   = 1'b1;
      end else begin
        init_index_nxt = init_index_r + 1'b1;
      end
    end
  end

  // recirculation
  kl_recirculation u_recirculation (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_slot(slot_r),
      .i_token(i_last_token),
      .o_capture(o_recirculate),
      .o_due(reentry_due),
      .o_token(o_reentry_token)
  );

  // admission
  assign slot_open = init_done_r && (slot_r != ADMISSION_BUBBLE);

  // Gate with the reset so that no request transfers in the first cycle of a reset, before the
  // registers have cleared. A re-entering lookup takes the slot and leaves the admission register
  // empty, so the root stage reads nothing for it.
  assign o_req_ready = i_rst_n && slot_open && i_cb_free && !reentry_due;
  assign o_admit = i_req_valid && o_req_ready;

  // key formation
  assign request_key = (i_req_family == FAMILY_IPV6) ?
      i_req_addr : {i_req_addr[ADDR_W-1-:IPV4_ADDR_W], {(ADDR_W - IPV4_ADDR_W) {1'b0}}};

  // new request
  always_comb begin
    request_lookup.valid = 1'b1;
    request_lookup.cb_index = i_cb_alloc_index;
    request_lookup.epoch = i_epoch;
    request_lookup.vrf = i_req_vrf;
    request_lookup.family = i_req_family;
    request_lookup.pass = 1'b0;
    request_lookup.key = request_key;
    request_lookup.hash = i_req_hash;
  end

  // admission source
  always_comb begin
    lookup_nxt = lookup_r;
    lookup_nxt.valid = 1'b0;
    if (o_admit) begin
      lookup_nxt = request_lookup;
    end
  end

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
      init_active_r <= 1'b1;
      init_index_r <= '0;
      init_done_r <= 1'b0;
      lookup_r <= '0;
    end else begin
      slot_r <= slot_nxt;
      init_active_r <= init_active_nxt;
      init_index_r <= init_index_nxt;
      init_done_r <= init_done_nxt;
      lookup_r <= lookup_nxt;
    end
  end

  assign o_lookup = lookup_r;
  assign o_slot = slot_r;
  assign o_init_active = init_active_r;
  assign o_init_index = init_index_r;
  assign o_init_done = init_done_r;

  // assertions
`ifndef SYNTHESIS
  logic [VRF_W+ADDR_W+HASH_W:0] request_payload;
  logic [VRF_W+ADDR_W+HASH_W:0] request_payload_r;
  logic [CB_INDEX_W-1:0] alloc_index_r;

  assign request_payload = {i_req_vrf, i_req_family, i_req_addr, i_req_hash};

  always_ff @(posedge i_clk) begin
    request_payload_r <= request_payload;
    alloc_index_r <= i_cb_alloc_index;
  end

  a_ready_low_in_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_r == ADMISSION_BUBBLE) |-> !o_req_ready);

  a_ready_low_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (init_active_r || !init_done_r) |-> !o_req_ready);

  a_ready_low_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cb_free |-> !o_req_ready);

  a_init_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(init_active_r && init_done_r));

  a_init_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_active_r |-> (init_index_r <= INIT_LAST));

  a_init_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r);

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req_valid && !o_req_ready) |=> (!i_req_valid || (request_payload == request_payload_r)));

  a_lookup_on_admission :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_admit |=> o_lookup.valid);

  a_lookup_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_admit |=> (o_lookup.cb_index == alloc_index_r));

  a_lookup_valid_only_on_admission :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_admit |=> !o_lookup.valid);

  a_reentry_takes_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reentry_due |-> slot_open && !o_req_ready);

  // the root stage holds a lookup for six cycles, so stage 1 never gets two tokens at once
  a_reentry_meets_no_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reentry_token.lookup.valid |-> !$past(
      lookup_r.valid, 6
  ));
`endif

endmodule
