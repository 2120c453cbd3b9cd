module kl_root_rebuild
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
  import kl_root_pkg::*;
#(
    parameter  int unsigned REBUILDS  = 4,
    localparam int unsigned REBUILD_W = (REBUILDS > 1) ? $clog2(REBUILDS) : 1,
    localparam int unsigned COUNT_W   = $clog2(REBUILDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // entries that the drain read uncorrectable, with the run over each
    input  logic                            i_clear,
    input  logic                            i_push_valid,
    input  logic        [    ROOT_BITS-1:0] i_push_entry,
    input  root_entry_t                     i_push_run,
    input  logic                            i_start,
    output logic                            o_busy,
    output logic                            o_full,
    input  logic        [        VRF_W-1:0] i_vrf,
    input  logic                            i_family,
    input  logic        [DIRECT_ROOT_W-1:0] i_root,

    // record agent client
    output logic                               o_record_valid,
    input  logic                               i_record_ready,
    output record_op_e                         o_record_op,
    output logic           [     RECORD_W-1:0] o_record_number,
    output logic                               o_record_new,
    output logic           [RECORD_SLOT_W-1:0] o_record_slot,
    output logic           [       BEAT_W-1:0] o_record_beat,
    output logic           [       BEAT_W-1:0] o_record_last,
    output logic           [  BEAT_DATA_W-1:0] o_record_data,
    output logic           [   BEAT_WORDS-1:0] o_record_strobe,
    input  logic                               i_record_rsp_valid,
    input  record_status_e                     i_record_rsp_status,
    input  logic           [RECORD_SLOT_W-1:0] i_record_rsp_slot,
    input  logic           [  BEAT_DATA_W-1:0] i_record_rsp_data,
    input  logic                               i_record_rsp_last,

    // rebuilt entries, written on the drain port
    output logic          o_drain_valid,
    input  logic          i_drain_ready,
    output slot_request_t o_drain_req
);

  localparam int unsigned WORD_W = 10;
  localparam int unsigned LAST_READ = 8;
  localparam int unsigned READ_W = $clog2(LAST_READ + 1);
  localparam logic [WORD_W-1:0] CHILD_NODE_WORDS = WORD_W'(512);
  localparam logic [WORD_W-1:0] CHILD_RECORD_WORDS = WORD_W'(768);
  localparam logic [ROOT_LENGTH_W-1:0] SUB_RECORD_LENGTH = ROOT_LENGTH_W'(8);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_OPEN,
    STEP_OPEN_WAIT,
    STEP_READ,
    STEP_READ_WAIT,
    STEP_CLOSE,
    STEP_CLOSE_WAIT,
    STEP_WRITE
  } step_e;

  // rebuild list
  logic [REBUILDS-1:0][ROOT_BITS-1:0] list_entry_r;
  root_entry_t [REBUILDS-1:0] list_run_r;
  logic [REBUILD_W-1:0] head_r;
  logic [REBUILD_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  // entry being rebuilt
  step_e step_r;
  logic sub_r;
  logic failed_r;
  logic sub_present_r;
  logic [RECORD_W-1:0] sub_record_r;
  logic [RECORD_SLOT_W-1:0] slot_r;
  logic [READ_W-1:0] read_r;
  direct_entry_t entry_r;
  logic [ROOT_BITS-1:0] entry_index;
  logic [7:0] key_byte;
  logic [3:0] length;
  logic [WORD_W-1:0] word;
  logic [31:0] response_word;
  // verilator lint_off UNUSEDSIGNAL
  // the reserved bits of a record word are not read
  position_word_t position;
  record_word_t child_record;
  node_word_t child_node;
  // verilator lint_on UNUSEDSIGNAL
  logic response_end;
  logic record_take;
  logic drain_take;

  function automatic logic [REBUILD_W-1:0] next_index(logic [REBUILD_W-1:0] index);
    return (index == REBUILD_W'(REBUILDS - 1)) ? '0 : index + REBUILD_W'(1);
  endfunction

  // list
  assign push = i_push_valid && (count_r != COUNT_W'(REBUILDS));
  assign pop = ((step_r == STEP_OPEN_WAIT) && response_end && (i_record_rsp_status != RECORD_OK)) ||
      ((step_r == STEP_CLOSE_WAIT) && response_end &&
      (failed_r || (i_record_rsp_status != RECORD_OK))) ||
      drain_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        list_entry_r[tail_r] <= i_push_entry;
        list_run_r[tail_r] <= i_push_run;
        tail_r <= next_index(tail_r);
      end
      if (pop) head_r <= next_index(head_r);
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // words read: the prefixes over the entry's byte, shortest first, then the child word
  assign entry_index = list_entry_r[head_r];
  assign key_byte = sub_r ? entry_index[7:0] : entry_index[15:8];
  assign length = 4'(read_r) + 4'd1;

  always_comb begin
    word = WORD_W'(record_position(length, key_byte));
    if (read_r == READ_W'(LAST_READ)) begin
      word = (sub_r ? CHILD_NODE_WORDS : CHILD_RECORD_WORDS) + WORD_W'(key_byte);
    end
  end

  assign response_word = i_record_rsp_data[32*word[1:0]+:32];
  assign position = response_word;
  assign child_record = response_word;
  assign child_node = response_word;
  assign response_end = i_record_rsp_valid && i_record_rsp_last;

  // requests
  assign o_record_valid = i_rst_n &&
      ((step_r == STEP_OPEN) || (step_r == STEP_READ) || (step_r == STEP_CLOSE));
  assign o_record_number = sub_r ? sub_record_r :
      RECORD_W'(TOP_RECORD_BASE) + RECORD_W'({i_vrf, i_family});
  assign o_record_new = 1'b0;
  assign o_record_slot = slot_r;
  assign o_record_beat = BEAT_W'(word >> 2);
  assign o_record_last = BEAT_W'(word >> 2);
  assign o_record_data = '0;
  assign o_record_strobe = '1;
  assign record_take = o_record_valid && i_record_ready;

  always_comb begin
    case (step_r)
      STEP_OPEN: o_record_op = RECORD_OPEN;
      STEP_READ: o_record_op = RECORD_READ;
      default:   o_record_op = RECORD_CLOSE;
    endcase
  end

  always_comb begin
    o_drain_req = '0;
    o_drain_req.memory = SLOT_MEM_DIRECT;
    o_drain_req.write = 1'b1;
    o_drain_req.addr = SLOT_ADDR_W'({i_root, entry_index});
    o_drain_req.wmask = SLOT_WORDS'(1);
    o_drain_req.wdata = SLOT_DATA_W'(apply_run(entry_r, list_run_r[head_r]));
  end

  assign o_drain_valid = i_rst_n && (step_r == STEP_WRITE);
  assign drain_take = o_drain_valid && i_drain_ready;
  assign o_busy = (count_r != '0) || (step_r != STEP_IDLE);
  assign o_full = count_r == COUNT_W'(REBUILDS);

  // one entry at a time, top record first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
    end else begin
      case (step_r)
        STEP_IDLE: begin
          sub_r <= 1'b0;
          failed_r <= 1'b0;
          sub_present_r <= 1'b0;
          entry_r <= '0;
          read_r <= '0;
          if (i_start && (count_r != '0)) step_r <= STEP_OPEN;
        end

        STEP_OPEN: begin
          if (record_take) step_r <= STEP_OPEN_WAIT;
        end

        STEP_OPEN_WAIT: begin
          if (response_end) begin
            slot_r <= i_record_rsp_slot;
            step_r <= (i_record_rsp_status == RECORD_OK) ? STEP_READ : STEP_IDLE;
          end
        end

        STEP_READ: begin
          if (record_take) step_r <= STEP_READ_WAIT;
        end

        STEP_READ_WAIT: begin
          if (response_end) begin
            if (i_record_rsp_status != RECORD_OK) begin
              failed_r <= 1'b1;
              step_r   <= STEP_CLOSE;
            end else begin
              if (read_r != READ_W'(LAST_READ)) begin
                if (position.present) begin
                  entry_r.leaf_valid  <= 1'b1;
                  entry_r.leaf_result <= position.result;
                  entry_r.leaf_length <= ROOT_LENGTH_W'(length) + (sub_r ? SUB_RECORD_LENGTH : '0);
                end
              end else if (sub_r) begin
                entry_r.child_valid <= child_node.present;
                entry_r.child <= child_node.present ? child_node.node : '0;
              end else begin
                sub_present_r <= child_record.present;
                sub_record_r  <= child_record.record;
              end
              read_r <= read_r + READ_W'(1);
              step_r <= (read_r == READ_W'(LAST_READ)) ? STEP_CLOSE : STEP_READ;
            end
          end
        end

        STEP_CLOSE: begin
          if (record_take) step_r <= STEP_CLOSE_WAIT;
        end

        STEP_CLOSE_WAIT: begin
          if (response_end) begin
            if (failed_r || (i_record_rsp_status != RECORD_OK)) begin
              step_r <= STEP_IDLE;
            end else if (!sub_r && sub_present_r) begin
              sub_r  <= 1'b1;
              read_r <= '0;
              step_r <= STEP_OPEN;
            end else begin
              step_r <= STEP_WRITE;
            end
          end
        end

        STEP_WRITE: begin
          if (drain_take) step_r <= STEP_IDLE;
        end

        default: step_r <= STEP_IDLE;
      endcase
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid && !i_record_ready |=> o_record_valid && $stable(
      {o_record_op, o_record_number, o_record_slot, o_record_beat}
  ));

  a_drain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
      o_drain_req
  ));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_rsp_valid |-> (step_r == STEP_OPEN_WAIT) || (step_r == STEP_READ_WAIT) ||
      (step_r == STEP_CLOSE_WAIT));

  a_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_rsp_valid |-> i_record_rsp_last);

  a_no_push_while_rebuilding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> !i_start);

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0));
`endif

endmodule
