interface kl_tb_axi_if (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int unsigned MAX_OUTSTANDING = 8;

  logic                arvalid;
  logic                arready;
  logic        [  2:0] arid;
  logic        [ 63:0] araddr;
  logic        [  7:0] arlen;
  logic        [  2:0] arsize;
  logic        [  1:0] arburst;
  logic        [  3:0] arcache;
  logic        [  2:0] arprot;
  logic        [  3:0] arqos;
  logic                arlock;
  logic                rvalid;
  logic                rready;
  logic        [  2:0] rid;
  logic        [127:0] rdata;
  logic        [  1:0] rresp;
  logic                rlast;
  logic                awvalid;
  logic                awready;
  logic        [  2:0] awid;
  logic        [ 63:0] awaddr;
  logic        [  7:0] awlen;
  logic        [  2:0] awsize;
  logic        [  1:0] awburst;
  logic        [  3:0] awcache;
  logic        [  2:0] awprot;
  logic        [  3:0] awqos;
  logic                awlock;
  logic                wvalid;
  logic                wready;
  logic        [127:0] wdata;
  logic        [ 15:0] wstrb;
  logic                wlast;
  logic                bvalid;
  logic                bready;
  logic        [  2:0] bid;
  logic        [  1:0] bresp;

  int unsigned         reads_outstanding;
  int unsigned         writes_outstanding;

  // outstanding bursts
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_outstanding  <= 0;
      writes_outstanding <= 0;
    end else begin
      reads_outstanding <= reads_outstanding + 32'(arvalid && arready)
                           - 32'(rvalid && rready && rlast);
      writes_outstanding <= writes_outstanding + 32'(awvalid && awready) - 32'(bvalid && bready);
    end
  end

  function automatic logic crosses_page(logic [63:0] address, logic [7:0] length);
    return 32'(address[11:0]) + (32'(length) + 1) * 16 > 4096;
  endfunction

  // master valid held and payload stable until ready
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot, arqos, arlock}
  ))
  else kl_tb_pkg::kl_tb_report::fail("AXI4 AR channel changed before arready");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot, awqos, awlock}
  ))
  else kl_tb_pkg::kl_tb_report::fail("AXI4 AW channel changed before awready");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else kl_tb_pkg::kl_tb_report::fail("AXI4 W channel changed before wready");

  // burst shape and constant attributes
  a_ar_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arvalid |-> arburst == 2'b01 && arsize == 3'd4 && !crosses_page(
      araddr, arlen
  ) && arcache == 4'b0011 && arprot == 3'b000 && arqos == 4'b0000 && !arlock)
  else kl_tb_pkg::kl_tb_report::fail("AXI4 read burst not INCR, size 4, within 4 KB, constants");

  a_aw_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      awvalid |-> awburst == 2'b01 && awsize == 3'd4 && !crosses_page(
      awaddr, awlen
  ) && awcache == 4'b0011 && awprot == 3'b000 && awqos == 4'b0000 && !awlock)
  else kl_tb_pkg::kl_tb_report::fail("AXI4 write burst not INCR, size 4, within 4 KB, constants");

  a_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ) && (!arvalid || !$isunknown(
      arid
  )) && (!awvalid || !$isunknown(
      awid
  )))
  else kl_tb_pkg::kl_tb_report::fail("AXI4 master handshake or ID unknown");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reads_outstanding <= MAX_OUTSTANDING && writes_outstanding <= MAX_OUTSTANDING)
  else kl_tb_pkg::kl_tb_report::fail("AXI4 master has more than eight bursts outstanding");

endinterface
