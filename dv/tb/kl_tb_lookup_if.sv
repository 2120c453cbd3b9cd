interface kl_tb_lookup_if (
    input logic i_clk,
    input logic i_rst_n
);
  import kl_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [     VRF_W-1:0] req_vrf;
  logic                  req_family;
  logic [    ADDR_W-1:0] req_addr;
  logic [    HASH_W-1:0] req_hash;
  logic                  rsp_valid;
  logic                  rsp_ready;
  logic [           1:0] rsp_action;
  logic [NEXT_HOP_W-1:0] rsp_next_hop;
  logic                  rsp_match;
  logic [  LENGTH_W-1:0] rsp_length;
  logic                  rsp_ecc_error;

  // the testbench holds a request until it is admitted
  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_vrf
  ) && $stable(
      req_family
  ) && $stable(
      req_addr
  ) && $stable(
      req_hash
  ))
  else kl_tb_pkg::kl_tb_report::fail("testbench changed a request before admission");

  // response holds until taken
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp_action
  ) && $stable(
      rsp_next_hop
  ) && $stable(
      rsp_match
  ) && $stable(
      rsp_length
  ) && $stable(
      rsp_ecc_error
  ))
  else kl_tb_pkg::kl_tb_report::fail("o_rsp_valid or response payload changed before transfer");

  a_rsp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      rsp_valid
  ) && !$isunknown(
      req_ready
  ))
  else kl_tb_pkg::kl_tb_report::fail("o_rsp_valid or o_req_ready unknown");

endinterface
