typedef class kl_tb_change_unit;

// one host command, its completion and what the reference model expects of it
class kl_tb_command;

  opcode_e opcode;
  bit [15:0] tag;
  int unsigned length;
  int unsigned vrf;
  bit family;
  kl_tb_result_t result;
  bit [31:0] operand_lo;
  bit [31:0] operand_hi;
  bit [ADDR_W-1:0] address;

  // words as pushed; a test may alter them after encode to build a malformed command
  bit [31:0] words[COMMAND_WORDS];
  bit raw;

  // model bookkeeping
  int unsigned seq;
  bit [15:0] allowed;
  status_e expected;
  bit barrier;
  bit ordered;
  int key;
  longint queued;
  longint pushed;
  kl_tb_change_unit unit;
  kl_tb_change_unit txn;
  kl_tb_result_change change;

  // completion
  bit done;
  status_e status;
  bit [31:0] detail;
  longint completed;

  static function string status_name(status_e status);
    case (status)
      STATUS_OK: return "OK";
      STATUS_BAD_COMMAND: return "BAD_COMMAND";
      STATUS_EXISTS: return "EXISTS";
      STATUS_NOT_FOUND: return "NOT_FOUND";
      STATUS_CAPACITY: return "CAPACITY";
      STATUS_TXN_ORDER: return "TXN_ORDER";
      STATUS_HOST_MEMORY: return "HOST_MEMORY";
      STATUS_BUSY: return "BUSY";
      STATUS_FATAL: return "FATAL";
      STATUS_ECC: return "ECC";
      default: return $sformatf("status_%0d", status);
    endcase
  endfunction

  static function string opcode_name(opcode_e opcode);
    case (opcode)
      OP_ROUTE_ADD: return "ROUTE_ADD";
      OP_ROUTE_MODIFY: return "ROUTE_MODIFY";
      OP_ROUTE_DELETE: return "ROUTE_DELETE";
      OP_NEXT_HOP_WRITE: return "NEXT_HOP_WRITE";
      OP_ECMP_MEMBER_REPLACE: return "ECMP_MEMBER_REPLACE";
      OP_ECMP_WEIGHT_WRITE: return "ECMP_WEIGHT_WRITE";
      OP_VRF_CONFIGURE: return "VRF_CONFIGURE";
      OP_TXN_BEGIN: return "TXN_BEGIN";
      OP_TXN_COMMIT: return "TXN_COMMIT";
      default: return $sformatf("opcode_%0h", opcode);
    endcase
  endfunction

  function bit is_route();
    return opcode inside {OP_ROUTE_ADD, OP_ROUTE_MODIFY, OP_ROUTE_DELETE};
  endfunction

  function bit is_result();
    return opcode inside {OP_NEXT_HOP_WRITE, OP_ECMP_MEMBER_REPLACE, OP_ECMP_WEIGHT_WRITE};
  endfunction

  // fields the opcode does not use are staged as zero
  function void encode();
    if (raw) return;
    foreach (words[w]) words[w] = '0;
    words[0][3:0] = opcode;
    words[0][31:16] = tag;
    case (opcode)
      OP_ROUTE_ADD, OP_ROUTE_MODIFY, OP_ROUTE_DELETE: begin
        words[0][15:8] = 8'(length);
        words[1][9:0] = 10'(vrf);
        words[1][10] = family;
        if (opcode != OP_ROUTE_DELETE) words[1][28:12] = result;
        for (int unsigned w = 0; w < 4; w++) words[4+w] = address[32*w+:32];
      end
      OP_NEXT_HOP_WRITE, OP_ECMP_MEMBER_REPLACE: begin
        words[2] = operand_lo;
        words[3] = operand_hi;
      end
      OP_ECMP_WEIGHT_WRITE: begin
        words[2] = operand_lo;
        for (int unsigned w = 0; w < 4; w++) words[4+w] = address[32*w+:32];
      end
      OP_VRF_CONFIGURE: begin
        words[1][9:0] = 10'(vrf);
        words[1][10] = family;
        words[2] = operand_lo;
      end
      OP_TXN_BEGIN, OP_TXN_COMMIT: words[1][9:0] = 10'(vrf);
      default: ;
    endcase
  endfunction

  // the tag is rewritten when the command is pushed
  function void retag(bit [15:0] value);
    tag = value;
    words[0][31:16] = value;
  endfunction

  function bit allows(status_e value);
    return allowed[value];
  endfunction

  function string allowed_names();
    string text;
    text = "";
    for (int unsigned s = 0; s < 16; s++) begin
      if (!allowed[s]) continue;
      text = {text, text == "" ? "" : " or ", status_name(status_e'(s))};
    end
    return text;
  endfunction

  function string show();
    string text;
    text = $sformatf("%s tag=%0d", opcode_name(opcode), tag);
    if (is_route()) begin
      if (family == FAMILY_IPV4)
        text = {
          text,
          $sformatf(
              " vrf=%0d %0d.%0d.%0d.%0d/%0d",
              vrf,
              address[127:120],
              address[119:112],
              address[111:104],
              address[103:96],
              length
          )
        };
      else text = {text, $sformatf(" vrf=%0d %032h/%0d", vrf, address, length)};
      if (opcode != OP_ROUTE_DELETE)
        text = {text, $sformatf(" %s %0d", result[RESULT_W-1] ? "ecmp" : "nh", result[15:0])};
    end else if (opcode inside {OP_VRF_CONFIGURE, OP_TXN_BEGIN, OP_TXN_COMMIT}) begin
      text = {text, $sformatf(" vrf=%0d", vrf)};
      if (opcode == OP_VRF_CONFIGURE)
        text = {text, $sformatf(" family=%0d operand=%0h", family, operand_lo)};
    end else begin
      text = {text, $sformatf(" operand=%08h_%08h", operand_hi, operand_lo)};
    end
    return text;
  endfunction

endclass
