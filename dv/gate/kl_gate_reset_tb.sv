`timescale 1ns / 1ps

module kl_gate_reset_tb;

  // The interface specification asks for one rising edge with i_rst_n low. Every register and
  // macro starts at X, and nothing is initialized.
  localparam int unsigned RESET_CYCLES = 1;
  localparam int unsigned DEFAULT_CHECK_CYCLES = 64;

  logic i_clk;
  logic i_rst_n;

  // inputs
  logic i_req_valid;
  logic [9:0] i_req_vrf;
  logic i_req_family;
  logic [127:0] i_req_addr;
  logic [15:0] i_req_hash;
  logic i_rsp_ready;
  logic i_s_axil_awvalid;
  logic [11:0] i_s_axil_awaddr;
  logic [2:0] i_s_axil_awprot;
  logic i_s_axil_wvalid;
  logic [31:0] i_s_axil_wdata;
  logic [3:0] i_s_axil_wstrb;
  logic i_s_axil_bready;
  logic i_s_axil_arvalid;
  logic [11:0] i_s_axil_araddr;
  logic [2:0] i_s_axil_arprot;
  logic i_s_axil_rready;
  logic i_m_axi_arready;
  logic i_m_axi_rvalid;
  logic [2:0] i_m_axi_rid;
  logic [127:0] i_m_axi_rdata;
  logic [1:0] i_m_axi_rresp;
  logic i_m_axi_rlast;
  logic i_m_axi_awready;
  logic i_m_axi_wready;
  logic i_m_axi_bvalid;
  logic [2:0] i_m_axi_bid;
  logic [1:0] i_m_axi_bresp;

  // control outputs
  wire o_req_ready;
  wire o_rsp_valid;
  wire o_s_axil_awready;
  wire o_s_axil_wready;
  wire o_s_axil_bvalid;
  wire o_s_axil_arready;
  wire o_s_axil_rvalid;
  wire o_irq;
  wire o_m_axi_arvalid;
  wire o_m_axi_rready;
  wire o_m_axi_awvalid;
  wire o_m_axi_wvalid;
  wire o_m_axi_bready;

  // data outputs
  wire [1:0] o_rsp_action;
  wire [15:0] o_rsp_next_hop;
  wire o_rsp_match;
  wire [7:0] o_rsp_length;
  wire o_rsp_ecc_error;
  wire [1:0] o_s_axil_bresp;
  wire [31:0] o_s_axil_rdata;
  wire [1:0] o_s_axil_rresp;
  wire [2:0] o_m_axi_arid;
  wire [63:0] o_m_axi_araddr;
  wire [7:0] o_m_axi_arlen;
  wire [2:0] o_m_axi_arsize;
  wire [1:0] o_m_axi_arburst;
  wire [3:0] o_m_axi_arcache;
  wire [2:0] o_m_axi_arprot;
  wire [3:0] o_m_axi_arqos;
  wire o_m_axi_arlock;
  wire [2:0] o_m_axi_awid;
  wire [63:0] o_m_axi_awaddr;
  wire [7:0] o_m_axi_awlen;
  wire [2:0] o_m_axi_awsize;
  wire [1:0] o_m_axi_awburst;
  wire [3:0] o_m_axi_awcache;
  wire [2:0] o_m_axi_awprot;
  wire [3:0] o_m_axi_awqos;
  wire o_m_axi_awlock;
  wire [127:0] o_m_axi_wdata;
  wire [15:0] o_m_axi_wstrb;
  wire o_m_axi_wlast;

  kl_lpm u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req_vrf       (i_req_vrf),
      .i_req_family    (i_req_family),
      .i_req_addr      (i_req_addr),
      .i_req_hash      (i_req_hash),
      .o_rsp_valid     (o_rsp_valid),
      .i_rsp_ready     (i_rsp_ready),
      .o_rsp_action    (o_rsp_action),
      .o_rsp_next_hop  (o_rsp_next_hop),
      .o_rsp_match     (o_rsp_match),
      .o_rsp_length    (o_rsp_length),
      .o_rsp_ecc_error (o_rsp_ecc_error),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awprot (i_s_axil_awprot),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arprot (i_s_axil_arprot),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_irq           (o_irq),
      .o_m_axi_arvalid (o_m_axi_arvalid),
      .i_m_axi_arready (i_m_axi_arready),
      .o_m_axi_arid    (o_m_axi_arid),
      .o_m_axi_araddr  (o_m_axi_araddr),
      .o_m_axi_arlen   (o_m_axi_arlen),
      .o_m_axi_arsize  (o_m_axi_arsize),
      .o_m_axi_arburst (o_m_axi_arburst),
      .o_m_axi_arcache (o_m_axi_arcache),
      .o_m_axi_arprot  (o_m_axi_arprot),
      .o_m_axi_arqos   (o_m_axi_arqos),
      .o_m_axi_arlock  (o_m_axi_arlock),
      .i_m_axi_rvalid  (i_m_axi_rvalid),
      .o_m_axi_rready  (o_m_axi_rready),
      .i_m_axi_rid     (i_m_axi_rid),
      .i_m_axi_rdata   (i_m_axi_rdata),
      .i_m_axi_rresp   (i_m_axi_rresp),
      .i_m_axi_rlast   (i_m_axi_rlast),
      .o_m_axi_awvalid (o_m_axi_awvalid),
      .i_m_axi_awready (i_m_axi_awready),
      .o_m_axi_awid    (o_m_axi_awid),
      .o_m_axi_awaddr  (o_m_axi_awaddr),
      .o_m_axi_awlen   (o_m_axi_awlen),
      .o_m_axi_awsize  (o_m_axi_awsize),
      .o_m_axi_awburst (o_m_axi_awburst),
      .o_m_axi_awcache (o_m_axi_awcache),
      .o_m_axi_awprot  (o_m_axi_awprot),
      .o_m_axi_awqos   (o_m_axi_awqos),
      .o_m_axi_awlock  (o_m_axi_awlock),
      .o_m_axi_wvalid  (o_m_axi_wvalid),
      .i_m_axi_wready  (i_m_axi_wready),
      .o_m_axi_wdata   (o_m_axi_wdata),
      .o_m_axi_wstrb   (o_m_axi_wstrb),
      .o_m_axi_wlast   (o_m_axi_wlast),
      .i_m_axi_bvalid  (i_m_axi_bvalid),
      .o_m_axi_bready  (o_m_axi_bready),
      .i_m_axi_bid     (i_m_axi_bid),
      .i_m_axi_bresp   (i_m_axi_bresp)
  );

  // Control outputs, from the interface specification: handshakes, valids and the interrupt.
  // They must be known in every cycle after reset, and the ones that the specification holds low
  // in reset must be low in the cycle after the reset edge.
  localparam int unsigned CONTROLS = 13;

  function automatic logic [CONTROLS-1:0] controls();
    return {o_req_ready, o_rsp_valid, o_s_axil_awready, o_s_axil_wready, o_s_axil_bvalid,
            o_s_axil_arready, o_s_axil_rvalid, o_irq, o_m_axi_arvalid, o_m_axi_rready,
            o_m_axi_awvalid, o_m_axi_wvalid, o_m_axi_bready};
  endfunction

  function automatic string control_name(int unsigned index);
    case (index)
      12: return "o_req_ready";
      11: return "o_rsp_valid";
      10: return "o_s_axil_awready";
      9: return "o_s_axil_wready";
      8: return "o_s_axil_bvalid";
      7: return "o_s_axil_arready";
      6: return "o_s_axil_rvalid";
      5: return "o_irq";
      4: return "o_m_axi_arvalid";
      3: return "o_m_axi_rready";
      2: return "o_m_axi_awvalid";
      1: return "o_m_axi_wvalid";
      default: return "o_m_axi_bready";
    endcase
  endfunction

  // every control output but the two master readies, which may be high in reset
  localparam logic [CONTROLS-1:0] LOW_IN_RESET = 13'b1_1111_1111_0110;

  // Data outputs. The interface specification leaves none of them free while its valid is low,
  // so they are checked like the control outputs.
  localparam int unsigned DATA = 29;

  function automatic logic data_unknown(int unsigned index);
    case (index)
      0: return ^o_rsp_action === 1'bx;
      1: return ^o_rsp_next_hop === 1'bx;
      2: return ^o_rsp_match === 1'bx;
      3: return ^o_rsp_length === 1'bx;
      4: return ^o_rsp_ecc_error === 1'bx;
      5: return ^o_s_axil_bresp === 1'bx;
      6: return ^o_s_axil_rdata === 1'bx;
      7: return ^o_s_axil_rresp === 1'bx;
      8: return ^o_m_axi_arid === 1'bx;
      9: return ^o_m_axi_araddr === 1'bx;
      10: return ^o_m_axi_arlen === 1'bx;
      11: return ^o_m_axi_arsize === 1'bx;
      12: return ^o_m_axi_arburst === 1'bx;
      13: return ^o_m_axi_arcache === 1'bx;
      14: return ^o_m_axi_arprot === 1'bx;
      15: return ^o_m_axi_arqos === 1'bx;
      16: return ^o_m_axi_arlock === 1'bx;
      17: return ^o_m_axi_awid === 1'bx;
      18: return ^o_m_axi_awaddr === 1'bx;
      19: return ^o_m_axi_awlen === 1'bx;
      20: return ^o_m_axi_awsize === 1'bx;
      21: return ^o_m_axi_awburst === 1'bx;
      22: return ^o_m_axi_awcache === 1'bx;
      23: return ^o_m_axi_awprot === 1'bx;
      24: return ^o_m_axi_awqos === 1'bx;
      25: return ^o_m_axi_awlock === 1'bx;
      26: return ^o_m_axi_wdata === 1'bx;
      27: return ^o_m_axi_wstrb === 1'bx;
      default: return ^o_m_axi_wlast === 1'bx;
    endcase
  endfunction

  function automatic string data_name(int unsigned index);
    case (index)
      0: return "o_rsp_action";
      1: return "o_rsp_next_hop";
      2: return "o_rsp_match";
      3: return "o_rsp_length";
      4: return "o_rsp_ecc_error";
      5: return "o_s_axil_bresp";
      6: return "o_s_axil_rdata";
      7: return "o_s_axil_rresp";
      8: return "o_m_axi_arid";
      9: return "o_m_axi_araddr";
      10: return "o_m_axi_arlen";
      11: return "o_m_axi_arsize";
      12: return "o_m_axi_arburst";
      13: return "o_m_axi_arcache";
      14: return "o_m_axi_arprot";
      15: return "o_m_axi_arqos";
      16: return "o_m_axi_arlock";
      17: return "o_m_axi_awid";
      18: return "o_m_axi_awaddr";
      19: return "o_m_axi_awlen";
      20: return "o_m_axi_awsize";
      21: return "o_m_axi_awburst";
      22: return "o_m_axi_awcache";
      23: return "o_m_axi_awprot";
      24: return "o_m_axi_awqos";
      25: return "o_m_axi_awlock";
      26: return "o_m_axi_wdata";
      27: return "o_m_axi_wstrb";
      default: return "o_m_axi_wlast";
    endcase
  endfunction

  int unsigned failures;
  int unsigned check_cycles;

  // one line per output and cycle that fails, up to a limit
  task automatic check(string when, bit in_reset);
    logic [CONTROLS-1:0] value;
    value = controls();
    for (int unsigned i = 0; i < CONTROLS; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        failures++;
        if (failures <= 40) $display("X: %s is %b %s", control_name(i), value[i], when);
      end else if (in_reset && LOW_IN_RESET[i] && value[i]) begin
        failures++;
        if (failures <= 40) $display("HIGH: %s is high %s", control_name(i), when);
      end
    end
    for (int unsigned i = 0; i < DATA; i++) begin
      if (data_unknown(i)) begin
        failures++;
        if (failures <= 40) $display("X: %s is unknown %s", data_name(i), when);
      end
    end
  endtask

  // idle inputs, every slave ready
  initial begin
    i_clk = 1'b0;
    i_rst_n = 1'b0;
    i_req_valid = 1'b0;
    i_req_vrf = '0;
    i_req_family = 1'b0;
    i_req_addr = '0;
    i_req_hash = '0;
    i_rsp_ready = 1'b1;
    i_s_axil_awvalid = 1'b0;
    i_s_axil_awaddr = '0;
    i_s_axil_awprot = '0;
    i_s_axil_wvalid = 1'b0;
    i_s_axil_wdata = '0;
    i_s_axil_wstrb = '0;
    i_s_axil_bready = 1'b1;
    i_s_axil_arvalid = 1'b0;
    i_s_axil_araddr = '0;
    i_s_axil_arprot = '0;
    i_s_axil_rready = 1'b1;
    i_m_axi_arready = 1'b1;
    i_m_axi_rvalid = 1'b0;
    i_m_axi_rid = '0;
    i_m_axi_rdata = '0;
    i_m_axi_rresp = '0;
    i_m_axi_rlast = 1'b0;
    i_m_axi_awready = 1'b1;
    i_m_axi_wready = 1'b1;
    i_m_axi_bvalid = 1'b0;
    i_m_axi_bid = '0;
    i_m_axi_bresp = '0;
  end

  always #5 i_clk = ~i_clk;

  initial begin
    failures = 0;
    if (!$value$plusargs("CYCLES=%d", check_cycles)) check_cycles = DEFAULT_CHECK_CYCLES;

    // inputs change 1 ns after an edge, outputs are read just before the next one
    repeat (RESET_CYCLES) @(posedge i_clk);
    #1;
    check("after the reset edge, i_rst_n still low", 1'b1);
    i_rst_n = 1'b1;

    for (int unsigned cycle = 1; cycle <= check_cycles; cycle++) begin
      @(posedge i_clk);
      #8;
      check($sformatf("in cycle %0d after reset", cycle), 1'b0);
    end

    if (failures == 0)
      $display("PASS gate-level reset: %0d control and %0d data outputs known, %0d cycle(s) in reset, %0d cycles checked after it",
               CONTROLS, DATA, RESET_CYCLES, check_cycles);
    else
      $display("FAIL gate-level reset: %0d unknown or wrong output values in %0d cycles after %0d cycle(s) of reset",
               failures, check_cycles, RESET_CYCLES);
    $finish;
  end

endmodule
