module kl_cmd_check
  import kl_pkg::*;
  import kl_update_pkg::*;
#(
    parameter bit BUILD_B = 1'b0
) (
    input  command_t      i_cmd,
    input  logic          i_ecc_error,
    output command_kind_e o_kind,
    output logic          o_host
);

  localparam int unsigned IPV4_MAX_LENGTH = 32;
  localparam int unsigned IPV6_MAX_LENGTH = 128;

  logic field_fault;

  // field checks of the interface specification
  function automatic logic route_fault(opcode_e opcode, logic family, logic [LENGTH_W-1:0] length,
                                       logic [ADDR_W-1:0] address, result_t result);
    logic [ADDR_W-1:0] prefix_mask;
    logic [LENGTH_W:0] max_length;
    logic fault;
    max_length = family ? (LENGTH_W + 1)'(IPV6_MAX_LENGTH) : (LENGTH_W + 1)'(IPV4_MAX_LENGTH);
    prefix_mask = ~({ADDR_W{1'b1}} >> length);
    fault = ({1'b0, length} > max_length) || ((address & ~prefix_mask) != '0);
    if ((opcode != OP_ROUTE_DELETE) && result.ecmp &&
        (result.index >= NEXT_HOP_W'(NUM_ECMP_GROUPS))) begin
      fault = 1'b1;
    end
    return fault;
  endfunction

  always_comb begin
    field_fault = (i_cmd.reserved_op != '0) || (i_cmd.reserved_0 != '0) || (i_cmd.reserved_1 != '0);
    o_kind = KIND_RESULT;
    case (i_cmd.opcode)
      OP_ROUTE_ADD, OP_ROUTE_MODIFY, OP_ROUTE_DELETE: begin
        o_kind = KIND_ROUTE;
        if (route_fault(
                i_cmd.opcode, i_cmd.family, i_cmd.length, i_cmd.address, i_cmd.result
            )) begin
          field_fault = 1'b1;
        end
      end
      OP_NEXT_HOP_WRITE: begin
        if ((i_cmd.operand_lo[31:18] != '0) ||
            (action_e'(i_cmd.operand_lo[17:16]) == ACTION_RSVD)) begin
          field_fault = 1'b1;
        end
      end
      OP_ECMP_MEMBER_REPLACE: begin
        if ((i_cmd.operand_lo[31:18] != '0) || (i_cmd.operand_hi[31:16] != '0)) field_fault = 1'b1;
      end
      OP_ECMP_WEIGHT_WRITE: if (i_cmd.operand_lo[31:21] != '0) field_fault = 1'b1;
      OP_VRF_CONFIGURE: begin
        o_kind = KIND_CONTROL;
        if ((i_cmd.operand_lo[31:6] != '0) ||
            ((action_e'(i_cmd.operand_lo[5:4]) != ACTION_DROP) &&
             (action_e'(i_cmd.operand_lo[5:4]) != ACTION_PUNT)) ||
            (!i_cmd.operand_lo[1] && (i_cmd.operand_lo[3:2] != '0))) begin
          field_fault = 1'b1;
        end
      end
      OP_TXN_BEGIN, OP_TXN_COMMIT: o_kind = KIND_FENCE;
      default: field_fault = 1'b1;
    endcase
    if (field_fault || i_ecc_error) o_kind = KIND_FAULT;
    o_host = BUILD_B && (o_kind == KIND_ROUTE) &&
        (i_cmd.length == (i_cmd.family ? LENGTH_W'(IPV6_MAX_LENGTH) : LENGTH_W'(IPV4_MAX_LENGTH)));
  end

endmodule
