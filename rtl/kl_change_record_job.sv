module kl_change_record_job
  import kl_pkg::*;
  import kl_record_pkg::*;
  import kl_update_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one job: open, one read span or one beat write, close
    input  logic                             i_job_valid,
    output logic                             o_job_idle,
    input  record_op_e                       i_job_op,
    input  logic           [   RECORD_W-1:0] i_job_record,
    input  logic                             i_job_new,
    input  logic           [     BEAT_W-1:0] i_job_beat,
    input  logic           [     BEAT_W-1:0] i_job_last,
    input  logic           [BEAT_DATA_W-1:0] i_job_data,
    input  logic           [ BEAT_WORDS-1:0] i_job_strobe,
    input  logic                             i_job_use_open,
    input  logic                             i_job_keep_open,
    output logic                             o_job_done,
    output record_status_e                   o_job_status,

    // read beats as they arrive
    output logic                   o_beat_valid,
    output logic [     BEAT_W-1:0] o_beat,
    output logic [BEAT_DATA_W-1:0] o_beat_data,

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
    input  logic           [       BEAT_W-1:0] i_record_rsp_beat,
    input  logic           [  BEAT_DATA_W-1:0] i_record_rsp_data,
    input  logic                               i_record_rsp_last
);

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_OPEN,
    JOB_OPEN_WAIT,
    JOB_ACCESS,
    JOB_ACCESS_WAIT,
    JOB_CLOSE,
    JOB_CLOSE_WAIT
  } job_state_e;

  job_state_e state_r;
  job_state_e state_nxt;
  record_op_e op_r;
  logic [RECORD_W-1:0] record_r;
  logic new_r;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] last_r;
  logic [BEAT_DATA_W-1:0] data_r;
  logic [BEAT_WORDS-1:0] strobe_r;
  logic keep_open_r;
  logic [RECORD_SLOT_W-1:0] slot_r;
  logic [RECORD_SLOT_W-1:0] slot_nxt;
  record_status_e status_r;
  record_status_e status_nxt;
  logic done_r;
  logic done_nxt;
  logic take;
  logic failed;

  assign take   = (state_r == JOB_IDLE) && i_job_valid;
  assign failed = i_record_rsp_valid && (i_record_rsp_status != RECORD_OK);

  always_comb begin
    state_nxt  = state_r;
    slot_nxt   = slot_r;
    status_nxt = status_r;
    done_nxt   = 1'b0;
    case (state_r)
      JOB_IDLE: begin
        if (i_job_valid) begin
          status_nxt = RECORD_OK;
          state_nxt  = i_job_use_open ? JOB_ACCESS : JOB_OPEN;
        end
      end
      JOB_OPEN: if (i_record_ready) state_nxt = JOB_OPEN_WAIT;
      JOB_OPEN_WAIT: begin
        if (i_record_rsp_valid) begin
          if (failed) begin
            // a failed open holds no slot
            status_nxt = i_record_rsp_status;
            done_nxt   = 1'b1;
            state_nxt  = JOB_IDLE;
          end else begin
            slot_nxt  = i_record_rsp_slot;
            state_nxt = JOB_ACCESS;
          end
        end
      end
      JOB_ACCESS: if (i_record_ready) state_nxt = JOB_ACCESS_WAIT;
      JOB_ACCESS_WAIT: begin
        if (i_record_rsp_valid && i_record_rsp_last) begin
          if (failed) status_nxt = i_record_rsp_status;
          if (keep_open_r && !failed) begin
            done_nxt  = 1'b1;
            state_nxt = JOB_IDLE;
          end else begin
            state_nxt = JOB_CLOSE;
          end
        end
      end
      JOB_CLOSE: if (i_record_ready) state_nxt = JOB_CLOSE_WAIT;
      JOB_CLOSE_WAIT: begin
        if (i_record_rsp_valid) begin
          done_nxt  = 1'b1;
          state_nxt = JOB_IDLE;
        end
      end
      default: state_nxt = JOB_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= JOB_IDLE;
      slot_r   <= '0;
      status_r <= RECORD_OK;
      done_r   <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      slot_r   <= slot_nxt;
      status_r <= status_nxt;
      done_r   <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      op_r        <= i_job_op;
      record_r    <= i_job_record;
      new_r       <= i_job_new;
      beat_r      <= i_job_beat;
      last_r      <= i_job_last;
      data_r      <= i_job_data;
      strobe_r    <= i_job_strobe;
      keep_open_r <= i_job_keep_open;
    end
  end

  // client requests
  always_comb begin
    o_record_valid = 1'b0;
    o_record_op = RECORD_OPEN;
    case (state_r)
      JOB_OPEN: begin
        o_record_valid = 1'b1;
        o_record_op = RECORD_OPEN;
      end
      JOB_ACCESS: begin
        o_record_valid = 1'b1;
        o_record_op = op_r;
      end
      JOB_CLOSE: begin
        o_record_valid = 1'b1;
        o_record_op = RECORD_CLOSE;
      end
      default: ;
    endcase
  end

  assign o_record_number = record_r;
  assign o_record_new = new_r;
  assign o_record_slot = slot_r;
  assign o_record_beat = beat_r;
  assign o_record_last = (op_r == RECORD_READ) ? last_r : beat_r;
  assign o_record_data = data_r;
  assign o_record_strobe = strobe_r;

  assign o_job_idle = (state_r == JOB_IDLE);
  assign o_job_done = done_r;
  assign o_job_status = status_r;

  assign o_beat_valid = (state_r == JOB_ACCESS_WAIT) && (op_r == RECORD_READ) &&
      i_record_rsp_valid && !failed;
  assign o_beat = i_record_rsp_beat;
  assign o_beat_data = i_record_rsp_data;

  // assertions
`ifndef SYNTHESIS
  a_job_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> o_job_idle);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_record_rsp_valid |-> (state_r == JOB_OPEN_WAIT) || (state_r == JOB_ACCESS_WAIT) ||
        (state_r == JOB_CLOSE_WAIT));

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_record_valid |-> !$isunknown(
      {o_record_op, o_record_number, o_record_slot, o_record_beat, o_record_last}
  ));

  a_read_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_record_valid && (o_record_op == RECORD_READ) |-> o_record_beat <= o_record_last);
`endif

endmodule
