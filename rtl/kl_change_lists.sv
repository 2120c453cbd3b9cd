module kl_change_lists
  import kl_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // change in progress
    input  logic               i_clear,
    input  logic               i_staged,
    input  logic [  VRF_W-1:0] i_vrf,
    input  logic               i_created_push,
    input  logic [CLASS_W-1:0] i_created_class,
    input  logic [ UNIT_W-1:0] i_created_unit,
    input  logic               i_unlinked_push,
    input  logic [CLASS_W-1:0] i_unlinked_class,
    input  logic [ UNIT_W-1:0] i_unlinked_unit,
    output logic               o_created_empty,
    output logic               o_unlinked_empty,
    output logic [        1:0] o_dropped,

    // free sources, one at a time
    input logic               i_free_level,
    input logic               i_level_free_valid,
    input logic [CLASS_W-1:0] i_level_free_class,
    input logic [ UNIT_W-1:0] i_level_free_unit,
    input logic               i_free_unlinked,
    input logic               i_free_records,
    input logic               i_record_free,
    input logic [ UNIT_W-1:0] i_record_unit,
    input logic               i_free_created,

    // allocator frees and commit chain
    output logic                       o_free_valid,
    input  logic                       i_free_ready,
    output logic         [CLASS_W-1:0] o_free_class,
    output logic         [ UNIT_W-1:0] o_free_unit,
    output logic                       o_free_deferred,
    output logic                       o_chain_valid,
    input  logic                       i_chain_ready,
    output chain_entry_t               o_chain,

    // errors in the unit lists, held until taken
    output logic       o_ecc_valid,
    input  logic       i_ecc_ready,
    output ecc_event_t o_ecc
);

  // created and unlinked units
  logic created_pop;
  logic created_full;
  logic created_head_valid;
  logic [CLASS_W-1:0] created_class;
  logic [UNIT_W-1:0] created_unit;
  logic created_drop;
  logic created_ecc_valid;
  logic created_ecc_ready;
  logic created_ecc_corrected;
  logic created_ecc_uncorrectable;
  logic [$clog2(CREATED_DEPTH)-1:0] created_ecc_index;
  logic unlinked_pop;
  logic unlinked_full;
  logic unlinked_head_valid;
  logic [CLASS_W-1:0] unlinked_class;
  logic [UNIT_W-1:0] unlinked_unit;
  logic unlinked_drop;
  logic unlinked_ecc_valid;
  logic unlinked_ecc_ready;
  logic unlinked_ecc_corrected;
  logic unlinked_ecc_uncorrectable;
  logic [$clog2(UNLINKED_DEPTH)-1:0] unlinked_ecc_index;

  kl_change_unit_list #(
      .DEPTH(CREATED_DEPTH)
  ) u_created (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_push             (i_created_push),
      .i_push_class       (i_created_class),
      .i_push_unit        (i_created_unit),
      .i_fetch            (i_free_created),
      .i_pop              (created_pop),
      .o_empty            (o_created_empty),
      .o_full             (created_full),
      .o_head_valid       (created_head_valid),
      .o_head_class       (created_class),
      .o_head_unit        (created_unit),
      .o_drop             (created_drop),
      .o_ecc_valid        (created_ecc_valid),
      .i_ecc_ready        (created_ecc_ready),
      .o_ecc_corrected    (created_ecc_corrected),
      .o_ecc_uncorrectable(created_ecc_uncorrectable),
      .o_ecc_index        (created_ecc_index)
  );

  kl_change_unit_list #(
      .DEPTH(UNLINKED_DEPTH)
  ) u_unlinked (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (i_clear),
      .i_push             (i_unlinked_push),
      .i_push_class       (i_unlinked_class),
      .i_push_unit        (i_unlinked_unit),
      .i_fetch            (i_free_unlinked),
      .i_pop              (unlinked_pop),
      .o_empty            (o_unlinked_empty),
      .o_full             (unlinked_full),
      .o_head_valid       (unlinked_head_valid),
      .o_head_class       (unlinked_class),
      .o_head_unit        (unlinked_unit),
      .o_drop             (unlinked_drop),
      .o_ecc_valid        (unlinked_ecc_valid),
      .i_ecc_ready        (unlinked_ecc_ready),
      .o_ecc_corrected    (unlinked_ecc_corrected),
      .o_ecc_uncorrectable(unlinked_ecc_uncorrectable),
      .o_ecc_index        (unlinked_ecc_index)
  );

  // unlinked units wait for the grace period, or for the commit when staged
  assign created_pop = i_free_created && !o_created_empty && created_head_valid && i_free_ready;
  assign unlinked_pop = i_free_unlinked && !o_unlinked_empty && unlinked_head_valid &&
      (i_staged ? i_chain_ready : i_free_ready);

  // entries skipped as uncorrectable, whose units stay allocated
  assign o_dropped = {unlinked_drop, created_drop};

  // list error events, the unlinked list first
  assign o_ecc_valid = unlinked_ecc_valid || created_ecc_valid;
  assign unlinked_ecc_ready = i_ecc_ready && unlinked_ecc_valid;
  assign created_ecc_ready = i_ecc_ready && !unlinked_ecc_valid;

  always_comb begin
    o_ecc = '0;
    o_ecc.memory = MEM_CHANGE_LIST;
    if (unlinked_ecc_valid) begin
      o_ecc.corrected = unlinked_ecc_corrected;
      o_ecc.uncorrectable = unlinked_ecc_uncorrectable;
      o_ecc.line = {12'(INDEX), 4'd1, 8'(unlinked_ecc_index)};
    end else begin
      o_ecc.corrected = created_ecc_corrected;
      o_ecc.uncorrectable = created_ecc_uncorrectable;
      o_ecc.line = {12'(INDEX), 4'd0, 8'(created_ecc_index)};
    end
  end

  // free port
  always_comb begin
    o_free_valid = 1'b0;
    o_free_class = i_level_free_class;
    o_free_unit = i_level_free_unit;
    o_free_deferred = 1'b0;
    if (i_free_level) begin
      o_free_valid = i_level_free_valid;
    end else if (i_free_unlinked) begin
      o_free_valid = unlinked_head_valid && !i_staged;
      o_free_class = unlinked_class;
      o_free_unit = unlinked_unit;
      o_free_deferred = 1'b1;
    end else if (i_free_records) begin
      o_free_valid = i_record_free;
      o_free_class = CLASS_W'(CLASS_RECORD);
      o_free_unit  = i_record_unit;
    end else if (i_free_created) begin
      o_free_valid = created_head_valid;
      o_free_class = created_class;
      o_free_unit  = created_unit;
    end
  end

  // staged units go to the commit chain
  assign o_chain_valid = i_free_unlinked && unlinked_head_valid && i_staged;

  always_comb begin
    o_chain = '0;
    o_chain.vrf = i_vrf;
    o_chain.unit_class = unlinked_class;
    o_chain.unit = unlinked_unit;
  end

  // assertions
`ifndef SYNTHESIS
  a_free_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_free_level, i_free_unlinked, i_free_records, i_free_created}
  ));

  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      {o_free_class, o_free_unit, o_free_deferred}
  ));

  a_created_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_created_push |-> !created_full);

  a_unlinked_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unlinked_push |-> !unlinked_full);
`endif

endmodule
