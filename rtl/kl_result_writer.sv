module kl_result_writer
  import kl_pkg::*;
  import kl_slot_pkg::*;
  import kl_update_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic            i_result_valid,
    output logic            o_result_ready,
    input  result_command_t i_result,
    output logic            o_result_done,
    output status_e         o_result_status,

    // write-slot scheduler port SLOT_PORT_RESULT
    output logic           o_slot_valid,
    input  logic           i_slot_ready,
    output slot_request_t  o_slot_req,
    input  logic           i_slot_rsp_valid,
    input  slot_response_t i_slot_rsp
);

  localparam int unsigned CHUNK_BOUNDARIES = 16;
  localparam int unsigned CHUNKS = 4;
  localparam logic [SLOT_TAG_W-1:0] TAG_LINE = SLOT_TAG_W'(1);
  localparam logic [SLOT_TAG_W-1:0] TAG_FENCE = SLOT_TAG_W'(2);

  typedef enum logic [2:0] {
    WRITER_IDLE       = 3'd0,
    WRITER_CHECK      = 3'd1,
    WRITER_READ       = 3'd2,
    WRITER_READ_WAIT  = 3'd3,
    WRITER_WRITE      = 3'd4,
    WRITER_FENCE      = 3'd5,
    WRITER_FENCE_WAIT = 3'd6
  } writer_state_e;

  writer_state_e state_r;
  writer_state_e state_nxt;
  logic accept;
  logic slot_take;
  logic rsp_line;
  logic rsp_fence;

  // command fields
  opcode_e opcode_r;
  logic [NEXT_HOP_W-1:0] index_r;
  logic [5:0] member_r;
  logic [NEXT_HOP_W-1:0] next_hop_r;
  action_e action_r;
  logic [5:0] last_member_r;
  logic ecmp_r;

  // weight staging line
  logic [ECMP_BOUNDARIES-1:0][7:0] staging_r;
  logic [ECMP_BOUNDARIES-1:0][7:0] staging_nxt;
  logic [CHUNKS-1:0] chunk_onehot;
  logic weights_fault;

  // group line between read and write
  ecmp_line_t line_r;
  ecmp_line_t line_nxt;
  logic [SLOT_WORDS-1:0] poison_r;
  logic [SLOT_WORDS-1:0] poison_nxt;

  logic done_nxt;
  status_e status_nxt;
  logic done_r;
  status_e status_r;

  assign o_result_ready = i_rst_n && (state_r == WRITER_IDLE);
  assign accept = i_result_valid && o_result_ready;
  assign slot_take = o_slot_valid && i_slot_ready;
  assign rsp_line = i_slot_rsp_valid && (state_r == WRITER_READ_WAIT);
  assign rsp_fence = i_slot_rsp_valid && (state_r == WRITER_FENCE_WAIT);

  // staging, every chunk of a weight write, the applying one included
  always_comb begin
    chunk_onehot = CHUNKS'(1) << i_result.operand_lo[19:18];
    staging_nxt  = staging_r;
    if (accept && (i_result.opcode == OP_ECMP_WEIGHT_WRITE)) begin
      for (int unsigned k = 0; k < CHUNKS; k++) begin
        for (int unsigned i = 0; i < CHUNK_BOUNDARIES; i++) begin
          if (chunk_onehot[k] && (CHUNK_BOUNDARIES * k + i < ECMP_BOUNDARIES)) begin
            staging_nxt[CHUNK_BOUNDARIES*k+i] = i_result.address[8*i+:8];
          end
        end
      end
    end
  end

  // boundaries below the last member must not decrease
  always_comb begin
    weights_fault = 1'b0;
    for (int unsigned i = 1; i < ECMP_BOUNDARIES; i++) begin
      if ((6'(i) < last_member_r) && (staging_r[i] < staging_r[i-1])) weights_fault = 1'b1;
    end
  end

  // line edit on the read response; an uncorrectable word that is not replaced is written poisoned
  always_comb begin
    line_nxt   = line_r;
    poison_nxt = poison_r;
    if (rsp_line) begin
      line_nxt   = ecmp_line_t'(i_slot_rsp.rdata);
      poison_nxt = i_slot_rsp.rerror;
      if (opcode_r == OP_ECMP_MEMBER_REPLACE) begin
        line_nxt.next_hop[member_r] = next_hop_r;
        poison_nxt[7'(member_r)] = 1'b0;
      end else begin
        line_nxt.reserved = '0;
        line_nxt.last_member = last_member_r;
        line_nxt.boundary = staging_r;
        poison_nxt[SLOT_WORDS-1:ECMP_MEMBERS] = '0;
      end
    end
  end

  // sequence: weight check, line read, line write, then a read of the same line, which the
  // scheduler issues after the write because every memory queue is first in, first out
  always_comb begin
    state_nxt  = state_r;
    done_nxt   = 1'b0;
    status_nxt = STATUS_OK;
    case (state_r)
      WRITER_IDLE: begin
        if (accept) begin
          case (i_result.opcode)
            OP_NEXT_HOP_WRITE: state_nxt = WRITER_WRITE;
            OP_ECMP_MEMBER_REPLACE: state_nxt = WRITER_READ;
            default: begin
              if (i_result.operand_lo[20]) begin
                state_nxt = WRITER_CHECK;
              end else begin
                done_nxt = 1'b1;
              end
            end
          endcase
        end
      end
      WRITER_CHECK: begin
        if (weights_fault) begin
          done_nxt   = 1'b1;
          status_nxt = STATUS_BAD_COMMAND;
          state_nxt  = WRITER_IDLE;
        end else begin
          state_nxt = WRITER_READ;
        end
      end
      WRITER_READ: if (slot_take) state_nxt = WRITER_READ_WAIT;
      WRITER_READ_WAIT: if (rsp_line) state_nxt = WRITER_WRITE;
      WRITER_WRITE: if (slot_take) state_nxt = WRITER_FENCE;
      WRITER_FENCE: if (slot_take) state_nxt = WRITER_FENCE_WAIT;
      WRITER_FENCE_WAIT: begin
        if (rsp_fence) begin
          done_nxt  = 1'b1;
          state_nxt = WRITER_IDLE;
        end
      end
      default: state_nxt = WRITER_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WRITER_IDLE;
      done_r <= 1'b0;
      status_r <= STATUS_OK;
      staging_r <= '0;
    end else begin
      state_r <= state_nxt;
      done_r <= done_nxt;
      status_r <= status_nxt;
      staging_r <= staging_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      opcode_r <= i_result.opcode;
      ecmp_r <= (i_result.opcode != OP_NEXT_HOP_WRITE);
      index_r <= (i_result.opcode == OP_NEXT_HOP_WRITE) ? i_result.operand_lo[15:0] :
          NEXT_HOP_W'(i_result.operand_lo[11:0]);
      member_r <= i_result.operand_lo[17:12];
      last_member_r <= i_result.operand_lo[17:12];
      next_hop_r <= i_result.operand_hi[15:0];
      action_r <= action_e'(i_result.operand_lo[17:16]);
    end
    line_r   <= line_nxt;
    poison_r <= poison_nxt;
  end

  // slot requests
  assign o_slot_valid = i_rst_n && ((state_r == WRITER_READ) || (state_r == WRITER_WRITE) ||
      (state_r == WRITER_FENCE));

  always_comb begin
    o_slot_req = '0;
    o_slot_req.memory = ecmp_r ? SLOT_MEM_ECMP : SLOT_MEM_NEXT_HOP;
    o_slot_req.addr = SLOT_ADDR_W'(index_r);
    o_slot_req.tag = (state_r == WRITER_READ) ? TAG_LINE : TAG_FENCE;
    if (state_r == WRITER_WRITE) begin
      o_slot_req.write = 1'b1;
      if (ecmp_r) begin
        o_slot_req.wmask  = '1;
        o_slot_req.poison = poison_r;
        o_slot_req.wdata  = line_r;
      end else begin
        o_slot_req.wmask = SLOT_WORDS'(1);
        o_slot_req.wdata = SLOT_DATA_W'(next_hop_entry_t'{reserved: '0, action: action_r});
      end
    end
  end

  assign o_result_done   = done_r;
  assign o_result_status = status_r;

  // assertions
`ifndef SYNTHESIS
  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_slot_valid && !i_slot_ready) |=> (o_slot_valid && $stable(
      o_slot_req
  )));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_rsp_valid |->
      ((state_r == WRITER_READ_WAIT) || (state_r == WRITER_FENCE_WAIT)));

  a_response_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_rsp_valid |->
      (i_slot_rsp.tag == ((state_r == WRITER_READ_WAIT) ? TAG_LINE : TAG_FENCE)));

  a_opcode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> ((i_result.opcode == OP_NEXT_HOP_WRITE) ||
                (i_result.opcode == OP_ECMP_MEMBER_REPLACE) ||
                (i_result.opcode == OP_ECMP_WEIGHT_WRITE)));

  a_action_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (accept && (i_result.opcode == OP_NEXT_HOP_WRITE)) |->
      (action_e'(i_result.operand_lo[17:16]) != ACTION_RSVD));

  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_done |-> (state_r == WRITER_IDLE));
`endif

endmodule
