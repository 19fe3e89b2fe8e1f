// Engine and host memory model shared by the top-level testbenches.
`timescale 1ns / 1ps
module tb_gv_harness
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = gv_curve_pkg::BLS12_381_FIELD_BITS,
    parameter int SCALAR_BITS = gv_curve_pkg::BLS12_381_SCALAR_BITS,
    parameter int WINDOW_BITS = 13,
    parameter int BATCH_MAX = 256,
    parameter logic [FIELD_BITS-1:0] P_MOD = gv_curve_pkg::BLS12_381_P[FIELD_BITS-1:0],
    parameter logic [63:0] P_NINV = gv_curve_pkg::BLS12_381_P_NINV,
    parameter logic [FIELD_BITS-1:0] MONT_ONE = gv_curve_pkg::BLS12_381_MONT_ONE[FIELD_BITS-1:0],
    parameter logic [FIELD_BITS-1:0] MONT_R3 = gv_curve_pkg::BLS12_381_MONT_R3[FIELD_BITS-1:0],
    parameter logic [FIELD_BITS-1:0] B_MONT = gv_curve_pkg::BLS12_381_B_MONT[FIELD_BITS-1:0],
    parameter logic [FIELD_BITS-1:0] B3_MONT = gv_curve_pkg::BLS12_381_B3_MONT[FIELD_BITS-1:0],
    parameter logic [SCALAR_FIELD_BITS-1:0] R_ORDER = gv_curve_pkg::BLS12_381_ORDER,
    parameter int SCHED_STORE_DEPTH = gv_pkg::BATCH_CTX * BATCH_MAX + 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      s_axil_awvalid_i,
    output logic                      s_axil_awready_o,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr_i,
    input  logic                      s_axil_wvalid_i,
    output logic                      s_axil_wready_o,
    input  logic [AXIL_DATA_BITS-1:0] s_axil_wdata_i,
    input  logic [               3:0] s_axil_wstrb_i,
    output logic                      s_axil_bvalid_o,
    input  logic                      s_axil_bready_i,
    output logic [               1:0] s_axil_bresp_o,
    input  logic                      s_axil_arvalid_i,
    output logic                      s_axil_arready_o,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr_i,
    output logic                      s_axil_rvalid_o,
    input  logic                      s_axil_rready_i,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata_o,
    output logic [               1:0] s_axil_rresp_o,

    output logic irq_o
);

  // MEMORY PORT
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [AXI_ID_BITS-1:0] m_awid, m_bid, m_arid, m_rid;
  logic [AXI_ADDR_BITS-1:0] m_awaddr, m_araddr;
  logic [AXI_LEN_BITS-1:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [3:0] m_awcache, m_arcache;
  logic [AXI_DATA_BITS-1:0] m_wdata, m_rdata;
  logic [AXI_STRB_BITS-1:0] m_wstrb;

  gv_msm #(
      .FIELD_BITS       (FIELD_BITS),
      .SCALAR_BITS      (SCALAR_BITS),
      .WINDOW_BITS      (WINDOW_BITS),
      .BATCH_MAX        (BATCH_MAX),
      .P_MOD            (P_MOD),
      .P_NINV           (P_NINV),
      .MONT_ONE         (MONT_ONE),
      .MONT_R3          (MONT_R3),
      .B_MONT           (B_MONT),
      .B3_MONT          (B3_MONT),
      .R_ORDER          (R_ORDER),
      .SCHED_STORE_DEPTH(SCHED_STORE_DEPTH)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (3'b000),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (3'b000),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .m_axi_awvalid_o (m_awvalid),
      .m_axi_awready_i (m_awready),
      .m_axi_awid_o    (m_awid),
      .m_axi_awaddr_o  (m_awaddr),
      .m_axi_awlen_o   (m_awlen),
      .m_axi_awsize_o  (m_awsize),
      .m_axi_awburst_o (m_awburst),
      .m_axi_awcache_o (m_awcache),
      .m_axi_awprot_o  (m_awprot),
      .m_axi_wvalid_o  (m_wvalid),
      .m_axi_wready_i  (m_wready),
      .m_axi_wdata_o   (m_wdata),
      .m_axi_wstrb_o   (m_wstrb),
      .m_axi_wlast_o   (m_wlast),
      .m_axi_bvalid_i  (m_bvalid),
      .m_axi_bready_o  (m_bready),
      .m_axi_bid_i     (m_bid),
      .m_axi_bresp_i   (m_bresp),
      .m_axi_arvalid_o (m_arvalid),
      .m_axi_arready_i (m_arready),
      .m_axi_arid_o    (m_arid),
      .m_axi_araddr_o  (m_araddr),
      .m_axi_arlen_o   (m_arlen),
      .m_axi_arsize_o  (m_arsize),
      .m_axi_arburst_o (m_arburst),
      .m_axi_arcache_o (m_arcache),
      .m_axi_arprot_o  (m_arprot),
      .m_axi_rvalid_i  (m_rvalid),
      .m_axi_rready_o  (m_rready),
      .m_axi_rid_i     (m_rid),
      .m_axi_rdata_i   (m_rdata),
      .m_axi_rresp_i   (m_rresp),
      .m_axi_rlast_i   (m_rlast),
      .irq_o           (irq_o)
  );

  tb_axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awvalid_i(m_awvalid),
      .awready_o(m_awready),
      .awid_i   (m_awid),
      .awaddr_i (m_awaddr),
      .awlen_i  (m_awlen),
      .awsize_i (m_awsize),
      .awburst_i(m_awburst),
      .awcache_i(m_awcache),
      .awprot_i (m_awprot),
      .wvalid_i (m_wvalid),
      .wready_o (m_wready),
      .wdata_i  (m_wdata),
      .wstrb_i  (m_wstrb),
      .wlast_i  (m_wlast),
      .bvalid_o (m_bvalid),
      .bready_i (m_bready),
      .bid_o    (m_bid),
      .bresp_o  (m_bresp),
      .arvalid_i(m_arvalid),
      .arready_o(m_arready),
      .arid_i   (m_arid),
      .araddr_i (m_araddr),
      .arlen_i  (m_arlen),
      .arsize_i (m_arsize),
      .arburst_i(m_arburst),
      .arcache_i(m_arcache),
      .arprot_i (m_arprot),
      .rvalid_o (m_rvalid),
      .rready_i (m_rready),
      .rid_o    (m_rid),
      .rdata_o  (m_rdata),
      .rresp_o  (m_rresp),
      .rlast_o  (m_rlast)
  );

endmodule
