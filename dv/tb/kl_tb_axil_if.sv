interface kl_tb_axil_if (
    input logic i_clk,
    input logic i_rst_n
);

  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;

  // the testbench as master keeps every request stable until taken
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awprot
  ))
  else kl_tb_pkg::kl_tb_report::fail("testbench changed AW before awready");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else kl_tb_pkg::kl_tb_report::fail("testbench changed W before wready");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arprot
  ))
  else kl_tb_pkg::kl_tb_report::fail("testbench changed AR before arready");

  // slave responses hold until taken
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else kl_tb_pkg::kl_tb_report::fail("AXI4-Lite B channel changed before transfer");

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else kl_tb_pkg::kl_tb_report::fail("AXI4-Lite R channel changed before transfer");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {awready, wready, bvalid, arready, rvalid, irq}
  ))
  else kl_tb_pkg::kl_tb_report::fail("AXI4-Lite slave handshake or o_irq unknown");

endinterface
