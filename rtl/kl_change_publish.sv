module kl_change_publish
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_update_pkg::*;
  import kl_change_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    // change and the level in progress
    input logic           [      VRF_W-1:0] i_vrf,
    input logic                             i_family,
    input logic                             i_staged,
    input logic           [   LENGTH_W-1:0] i_length,
    input logic           [  ROOT_BITS-1:0] i_prefix,
    input logic                             i_root_level,
    input logic           [    LEVEL_W-1:0] i_target_level,
    input position_word_t                   i_changed_word,
    input logic           [    LEVEL_W-1:0] i_level,
    input logic           [STRIDE_BITS-1:0] i_address,
    input logic           [            1:0] i_write_step,

    // walk results and built nodes
    input logic      [  LEVEL_SLOTS-1:0][RECORD_W-1:0] i_record,
    input logic      [  LEVEL_SLOTS-1:0]               i_record_new,
    input logic      [              8:0]               i_target_position,
    input logic      [      LEVEL_W-1:0]               i_deepest,
    input logic                                        i_leaf_valid,
    input result_t                                     i_leaf_result,
    input logic      [ROOT_LENGTH_W-1:0]               i_leaf_length,
    input node_ptr_t [  LEVEL_SLOTS-1:0]               i_new_node,
    input logic      [  LEVEL_SLOTS-1:0]               i_empty,

    // record write of the current step
    output logic                   o_write_item,
    output logic [   RECORD_W-1:0] o_write_record,
    output logic [     BEAT_W-1:0] o_write_beat,
    output logic [            1:0] o_write_lane,
    output logic [BEAT_WORD_W-1:0] o_write_word,
    output logic                   o_write_last,

    // root edit
    output root_edit_t o_edit
);

  localparam logic [BEAT_W-1:0] CHILD_NODE_BEAT = BEAT_W'(128);
  localparam logic [BEAT_W-1:0] CHILD_RECORD_BEAT = BEAT_W'(192);

  logic [RECORD_W-1:0] top_record;
  logic [ LEVEL_W-1:0] level_up;

  assign top_record = RECORD_W'({i_vrf, i_family}) + RECORD_W'(TOP_RECORD_BASE);
  assign level_up   = i_level + 1'b1;

  // node pointer, position word, child node, child record
  always_comb begin
    node_word_t   node_word;
    record_word_t child_record;
    o_write_item = 1'b0;
    o_write_record = i_record[i_level];
    o_write_beat = '0;
    o_write_lane = '0;
    o_write_word = '0;
    node_word = '0;
    child_record = '0;
    if (i_root_level) begin
      o_write_item   = (i_write_step == 2'd1);
      o_write_record = (i_length <= LENGTH_W'(STRIDE_BITS)) ? top_record : i_record[0];
      o_write_beat   = BEAT_W'(i_target_position >> 2);
      o_write_lane   = i_target_position[1:0];
      o_write_word   = i_changed_word;
    end else begin
      case (i_write_step)
        2'd0: begin
          node_word.present = 1'b1;
          node_word.node = i_new_node[i_level];
          o_write_item = (i_level != '0) && !i_empty[i_level];
          o_write_word = node_word;
        end
        2'd1: begin
          o_write_item = (i_level == i_target_level) && !i_empty[i_level];
          o_write_beat = BEAT_W'(i_target_position >> 2);
          o_write_lane = i_target_position[1:0];
          o_write_word = i_changed_word;
        end
        2'd2: begin
          node_word.present = !i_empty[level_up];
          node_word.node = i_empty[level_up] ? '0 : i_new_node[level_up];
          o_write_item = (i_level < i_deepest) && !i_empty[i_level];
          o_write_beat = CHILD_NODE_BEAT + BEAT_W'(i_address >> 2);
          o_write_lane = i_address[1:0];
          o_write_word = node_word;
        end
        default: begin
          child_record.present = !i_empty[level_up];
          child_record.record = i_empty[level_up] ? '0 : i_record[level_up];
          o_write_item = (i_level < i_deepest) && !i_empty[i_level] &&
              (i_record_new[level_up] || i_empty[level_up]);
          o_write_beat = CHILD_RECORD_BEAT + BEAT_W'(i_address >> 2);
          o_write_lane = i_address[1:0];
          o_write_word = child_record;
        end
      endcase
    end
  end

  assign o_write_last = (i_write_step == 2'd3) && (i_root_level || (i_level == '0));

  // root edit handed to the publisher
  always_comb begin
    o_edit = '0;
    o_edit.context_index = CONTEXT_W'(INDEX);
    o_edit.vrf = i_vrf;
    o_edit.family = i_family;
    o_edit.staged = i_staged;
    o_edit.removal = !i_changed_word.present;
    o_edit.prefix = i_prefix;
    if (i_root_level) begin
      o_edit.kind = (i_length == '0) ? EDIT_DEFAULT : EDIT_RUNS;
      o_edit.length = ROOT_LENGTH_W'(i_length);
      o_edit.scope = ROOT_LENGTH_W'(i_length);
      o_edit.leaf_valid = i_leaf_valid;
      o_edit.leaf_result = i_leaf_result;
      o_edit.leaf_length = i_leaf_length;
      o_edit.child_mode = CHILD_PASS;
    end else begin
      o_edit.kind = EDIT_RUNS;
      o_edit.length = ROOT_LENGTH_W'(ROOT_BITS);
      o_edit.scope = '0;
      o_edit.child_mode = i_empty[1] ? CHILD_CLEAR : CHILD_REPLACE;
      o_edit.child = i_empty[1] ? '0 : i_new_node[1];
    end
  end

  // assertions
`ifndef SYNTHESIS
  always_comb begin
    a_root_one_write : assert (!(i_root_level && o_write_item) || (i_write_step == 2'd1));
  end
`endif

endmodule
