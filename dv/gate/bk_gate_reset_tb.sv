// Reset from unknown state, whole design

`timescale 1ns / 1ps

module tb;

  localparam real CorePeriod = 1.739;
  localparam real MacPeriod = 2.560;
  localparam int ResetCycles = 64;
  localparam int Outputs = 10;
  localparam logic [Outputs-1:0] MacOutputs = 10'b10_0000_0000;

  int check_cycles = 1200;

  logic         clk = 1'b0;
  logic         rst_n;
  logic         mac_clk = 1'b0;
  logic         mac_rst_n;

  logic [255:0] s_ord_tdata = 'x;
  logic [ 31:0] s_ord_tkeep = 'x;
  logic         s_ord_tlast = 'x;
  logic         s_ord_tvalid = 1'b0;
  wire          s_ord_tready;
  logic [  1:0] s_ord_tuser = 'x;
  logic [  5:0] s_ord_tdest = 'x;

  wire  [255:0] m_rsp_tdata;
  wire  [ 31:0] m_rsp_tkeep;
  wire          m_rsp_tlast;
  wire          m_rsp_tvalid;
  logic         m_rsp_tready = 1'b1;
  wire  [  1:0] m_rsp_tuser;
  wire  [ 13:0] m_rsp_tdest;

  logic [ 15:0] s_axil_awaddr = 'x;
  logic         s_axil_awvalid = 1'b0;
  wire          s_axil_awready;
  logic [ 31:0] s_axil_wdata = 'x;
  logic [  3:0] s_axil_wstrb = 'x;
  logic         s_axil_wvalid = 1'b0;
  wire          s_axil_wready;
  wire  [  1:0] s_axil_bresp;
  wire          s_axil_bvalid;
  logic         s_axil_bready = 1'b1;
  logic [ 15:0] s_axil_araddr = 'x;
  logic         s_axil_arvalid = 1'b0;
  wire          s_axil_arready;
  wire  [ 31:0] s_axil_rdata;
  wire  [  1:0] s_axil_rresp;
  wire          s_axil_rvalid;
  logic         s_axil_rready = 1'b1;
  wire          irq;

  wire  [ 63:0] xgmii_txd;
  wire  [  7:0] xgmii_txc;
  logic [ 63:0] xgmii_rxd = {8{8'h07}};
  logic [  7:0] xgmii_rxc = 8'hff;

  bk_toe dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .mac_clk       (mac_clk),
      .mac_rst_n     (mac_rst_n),
      .s_ord_tdata   (s_ord_tdata),
      .s_ord_tkeep   (s_ord_tkeep),
      .s_ord_tlast   (s_ord_tlast),
      .s_ord_tvalid  (s_ord_tvalid),
      .s_ord_tready  (s_ord_tready),
      .s_ord_tuser   (s_ord_tuser),
      .s_ord_tdest   (s_ord_tdest),
      .m_rsp_tdata   (m_rsp_tdata),
      .m_rsp_tkeep   (m_rsp_tkeep),
      .m_rsp_tlast   (m_rsp_tlast),
      .m_rsp_tvalid  (m_rsp_tvalid),
      .m_rsp_tready  (m_rsp_tready),
      .m_rsp_tuser   (m_rsp_tuser),
      .m_rsp_tdest   (m_rsp_tdest),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc)
  );

  // Drive both clocks
  always #(CorePeriod / 2) clk = ~clk;
  always #(MacPeriod / 2) mac_clk = ~mac_clk;

  // Name and sample each control output
  string names[Outputs] = '{
      "s_ord_tready",
      "m_rsp_tvalid",
      "m_rsp_tlast",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "irq",
      "xgmii_txc"
  };

  function automatic logic [Outputs-1:0] unknown_outputs();
    return {
      $isunknown(xgmii_txc),
      $isunknown(irq),
      $isunknown(s_axil_rvalid),
      $isunknown(s_axil_arready),
      $isunknown(s_axil_bvalid),
      $isunknown(s_axil_wready),
      $isunknown(s_axil_awready),
      $isunknown(m_rsp_tlast),
      $isunknown(m_rsp_tvalid),
      $isunknown(s_ord_tready)
    };
  endfunction

  `include "bk_gate_reset_check.svh"

endmodule
