module kl_axil_slave #(
    parameter  int unsigned AXIL_ADDR_W = 12,
    parameter  int unsigned AXIL_DATA_W = 32,
    localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite slave
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [            2:0] i_s_axil_awprot,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] i_s_axil_wstrb,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    output logic [            1:0] o_s_axil_bresp,
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [            2:0] i_s_axil_arprot,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,

    // register write, performed at the edge that ends the cycle
    output logic                   o_write_valid,
    output logic [AXIL_ADDR_W-1:0] o_write_addr,
    output logic [AXIL_DATA_W-1:0] o_write_data,
    input  logic                   i_write_stall,
    input  logic                   i_write_error,

    // register read
    output logic [AXIL_ADDR_W-1:0] o_read_addr,
    input  logic [AXIL_DATA_W-1:0] i_read_data,
    input  logic                   i_read_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                   awready_r;
  logic                   awready_nxt;
  logic                   aw_full_r;
  logic                   aw_full_nxt;
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  logic [AXIL_ADDR_W-1:0] aw_addr_nxt;
  logic                   wready_r;
  logic                   wready_nxt;
  logic                   w_full_r;
  logic                   w_full_nxt;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [AXIL_DATA_W-1:0] w_data_nxt;
  logic [AXIL_STRB_W-1:0] w_strb_r;
  logic [AXIL_STRB_W-1:0] w_strb_nxt;
  logic                   bvalid_r;
  logic                   bvalid_nxt;
  logic [            1:0] bresp_r;
  logic [            1:0] bresp_nxt;
  logic                   arready_r;
  logic                   arready_nxt;
  logic                   ar_full_r;
  logic                   ar_full_nxt;
  logic [AXIL_ADDR_W-1:0] ar_addr_r;
  logic [AXIL_ADDR_W-1:0] ar_addr_nxt;
  logic                   rvalid_r;
  logic                   rvalid_nxt;
  logic [AXIL_DATA_W-1:0] rdata_r;
  logic [AXIL_DATA_W-1:0] rdata_nxt;
  logic [            1:0] rresp_r;
  logic [            1:0] rresp_nxt;
  logic                   aw_take;
  logic                   w_take;
  logic                   b_take;
  logic                   write_fire;
  logic                   strobe_full;
  logic                   ar_take;
  logic                   r_take;
  logic                   read_fire;
  logic                   unused_prot;

  assign unused_prot = ^{i_s_axil_awprot, i_s_axil_arprot};

  // write channel
  assign aw_take = i_s_axil_awvalid && awready_r;
  assign w_take = i_s_axil_wvalid && wready_r;
  assign b_take = bvalid_r && i_s_axil_bready;
  assign write_fire = aw_full_r && w_full_r && !bvalid_r && !i_write_stall;
  assign strobe_full = &w_strb_r;

  always_comb begin
    aw_full_nxt = (aw_full_r || aw_take) && !write_fire;
    w_full_nxt  = (w_full_r || w_take) && !write_fire;
    aw_addr_nxt = aw_take ? i_s_axil_awaddr : aw_addr_r;
    w_data_nxt  = w_take ? i_s_axil_wdata : w_data_r;
    w_strb_nxt  = w_take ? i_s_axil_wstrb : w_strb_r;
    bvalid_nxt  = write_fire || (bvalid_r && !b_take);
    bresp_nxt   = bresp_r;
    if (write_fire) begin
      bresp_nxt = (!strobe_full || i_write_error) ? RESP_SLVERR : RESP_OKAY;
    end

    // one write at a time, so both readies wait for the response to leave
    awready_nxt = !aw_full_nxt && !bvalid_nxt;
    wready_nxt  = !w_full_nxt && !bvalid_nxt;
  end

  // a write with a partial strobe is answered but never reaches the registers
  assign o_write_valid = write_fire && strobe_full;
  assign o_write_addr = aw_addr_r;
  assign o_write_data = w_data_r;

  // read channel
  assign ar_take = i_s_axil_arvalid && arready_r;
  assign r_take = rvalid_r && i_s_axil_rready;
  assign read_fire = ar_full_r && !rvalid_r;

  always_comb begin
    ar_full_nxt = (ar_full_r || ar_take) && !read_fire;
    ar_addr_nxt = ar_take ? i_s_axil_araddr : ar_addr_r;
    rvalid_nxt  = read_fire || (rvalid_r && !r_take);
    rdata_nxt   = rdata_r;
    rresp_nxt   = rresp_r;
    if (read_fire) begin
      rdata_nxt = i_read_error ? '0 : i_read_data;
      rresp_nxt = i_read_error ? RESP_SLVERR : RESP_OKAY;
    end
    arready_nxt = !ar_full_nxt && !rvalid_nxt;
  end

  assign o_read_addr = ar_addr_r;

  // registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b0;
      aw_full_r <= 1'b0;
      wready_r  <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
      arready_r <= 1'b0;
      ar_full_r <= 1'b0;
      rvalid_r  <= 1'b0;
      rdata_r   <= '0;
      rresp_r   <= RESP_OKAY;
    end else begin
      awready_r <= awready_nxt;
      aw_full_r <= aw_full_nxt;
      wready_r  <= wready_nxt;
      w_full_r  <= w_full_nxt;
      bvalid_r  <= bvalid_nxt;
      bresp_r   <= bresp_nxt;
      arready_r <= arready_nxt;
      ar_full_r <= ar_full_nxt;
      rvalid_r  <= rvalid_nxt;
      rdata_r   <= rdata_nxt;
      rresp_r   <= rresp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    aw_addr_r <= aw_addr_nxt;
    w_data_r  <= w_data_nxt;
    w_strb_r  <= w_strb_nxt;
    ar_addr_r <= ar_addr_nxt;
  end

  // Gate the handshake outputs with the reset so that nothing transfers in the first cycle of a
  // reset, before the registers have cleared.
  assign o_s_axil_awready = awready_r && i_rst_n;
  assign o_s_axil_wready  = wready_r && i_rst_n;
  assign o_s_axil_bvalid  = bvalid_r && i_rst_n;
  assign o_s_axil_bresp   = bresp_r;
  assign o_s_axil_arready = arready_r && i_rst_n;
  assign o_s_axil_rvalid  = rvalid_r && i_rst_n;
  assign o_s_axil_rdata   = rdata_r;
  assign o_s_axil_rresp   = rresp_r;

  // assertions
`ifndef SYNTHESIS
  m_aw_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_s_axil_awvalid && !o_s_axil_awready) |=>
      (i_s_axil_awvalid && $stable(
      {i_s_axil_awaddr, i_s_axil_awprot}
  )));

  m_w_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_s_axil_wvalid && !o_s_axil_wready) |=>
      (i_s_axil_wvalid && $stable(
      {i_s_axil_wdata, i_s_axil_wstrb}
  )));

  m_ar_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_s_axil_arvalid && !o_s_axil_arready) |=>
      (i_s_axil_arvalid && $stable(
      {i_s_axil_araddr, i_s_axil_arprot}
  )));

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_s_axil_bvalid && !i_s_axil_bready) |=> (o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  )));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_s_axil_rvalid && !i_s_axil_rready) |=>
      (o_s_axil_rvalid && $stable(
      {o_s_axil_rdata, o_s_axil_rresp}
  )));

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_s_axil_awready || o_s_axil_wready || o_s_axil_arready ||
                   o_s_axil_bvalid || o_s_axil_rvalid));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid_r |-> !(aw_full_r || w_full_r));

  a_write_waits_for_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bvalid_r |-> !(awready_r || wready_r));

  a_read_waits_for_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rvalid_r |-> !(arready_r || ar_full_r));

  a_write_holds_until_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_fire |=> (bvalid_r && !aw_full_r && !w_full_r));
`endif

endmodule
