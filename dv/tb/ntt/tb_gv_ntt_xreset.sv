// Netlist testbench that starts the NTT layout build from unknown state and checks its control outputs.
`timescale 1ns / 1ps

module tb_gv_ntt_xreset;
  import gv_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 64;
  localparam int CLOSED_EDGES = 2;  // edges after release with every port still closed

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // DUT PORTS
  logic s_awready, s_wready, s_bvalid, s_arready, s_rvalid;
  logic [1:0] s_bresp, s_rresp;
  logic [AXIL_DATA_BITS-1:0] s_rdata;

  logic m_awvalid, m_wvalid, m_wlast, m_bready, m_arvalid, m_rready;
  logic [AXI_ID_BITS-1:0] m_awid, m_arid;
  logic [AXI_ADDR_BITS-1:0] m_awaddr, m_araddr;
  logic [AXI_LEN_BITS-1:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  logic [1:0] m_awburst, m_arburst;
  logic [3:0] m_awcache, m_arcache;
  logic [AXI_DATA_BITS-1:0] m_wdata;
  logic [AXI_STRB_BITS-1:0] m_wstrb;
  logic irq;

  // Every input is held idle at a known value, so that only the state starts unknown.
  gv_ntt_f64 dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(s_awready),
      .s_axil_awaddr_i ('0),
      .s_axil_awprot_i (3'b000),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (s_wready),
      .s_axil_wdata_i  ('0),
      .s_axil_wstrb_i  (4'h0),
      .s_axil_bvalid_o (s_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_bresp_o  (s_bresp),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(s_arready),
      .s_axil_araddr_i ('0),
      .s_axil_arprot_i (3'b000),
      .s_axil_rvalid_o (s_rvalid),
      .s_axil_rready_i (1'b1),
      .s_axil_rdata_o  (s_rdata),
      .s_axil_rresp_o  (s_rresp),
      .m_axi_awvalid_o (m_awvalid),
      .m_axi_awready_i (1'b1),
      .m_axi_awid_o    (m_awid),
      .m_axi_awaddr_o  (m_awaddr),
      .m_axi_awlen_o   (m_awlen),
      .m_axi_awsize_o  (m_awsize),
      .m_axi_awburst_o (m_awburst),
      .m_axi_awcache_o (m_awcache),
      .m_axi_awprot_o  (m_awprot),
      .m_axi_wvalid_o  (m_wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_wdata_o   (m_wdata),
      .m_axi_wstrb_o   (m_wstrb),
      .m_axi_wlast_o   (m_wlast),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (m_bready),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   (2'b00),
      .m_axi_arvalid_o (m_arvalid),
      .m_axi_arready_i (1'b1),
      .m_axi_arid_o    (m_arid),
      .m_axi_araddr_o  (m_araddr),
      .m_axi_arlen_o   (m_arlen),
      .m_axi_arsize_o  (m_arsize),
      .m_axi_arburst_o (m_arburst),
      .m_axi_arcache_o (m_arcache),
      .m_axi_arprot_o  (m_arprot),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (m_rready),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   (2'b00),
      .m_axi_rlast_i   (1'b0),
      .irq_o           (irq)
  );

  // CONTROL OUTPUTS
  // Addresses, data and strobes may stay unknown while their valid is low.
  int errors = 0;

  task automatic report(input string when, input string what);
    errors++;
    if (errors <= 5) $error("%s: %s", when, what);
  endtask

  task automatic check_known(input string when);
    string unknown = "";
    if ($isunknown(s_awready)) unknown = {unknown, " s_axil_awready_o"};
    if ($isunknown(s_wready)) unknown = {unknown, " s_axil_wready_o"};
    if ($isunknown(s_bvalid)) unknown = {unknown, " s_axil_bvalid_o"};
    if ($isunknown(s_bresp)) unknown = {unknown, " s_axil_bresp_o"};
    if ($isunknown(s_arready)) unknown = {unknown, " s_axil_arready_o"};
    if ($isunknown(s_rvalid)) unknown = {unknown, " s_axil_rvalid_o"};
    if ($isunknown(s_rresp)) unknown = {unknown, " s_axil_rresp_o"};
    if ($isunknown(m_awvalid)) unknown = {unknown, " m_axi_awvalid_o"};
    if ($isunknown(m_awid)) unknown = {unknown, " m_axi_awid_o"};
    if ($isunknown(m_awlen)) unknown = {unknown, " m_axi_awlen_o"};
    if ($isunknown(m_awsize)) unknown = {unknown, " m_axi_awsize_o"};
    if ($isunknown(m_awburst)) unknown = {unknown, " m_axi_awburst_o"};
    if ($isunknown(m_awcache)) unknown = {unknown, " m_axi_awcache_o"};
    if ($isunknown(m_awprot)) unknown = {unknown, " m_axi_awprot_o"};
    if ($isunknown(m_wvalid)) unknown = {unknown, " m_axi_wvalid_o"};
    if ($isunknown(m_wlast)) unknown = {unknown, " m_axi_wlast_o"};
    if ($isunknown(m_bready)) unknown = {unknown, " m_axi_bready_o"};
    if ($isunknown(m_arvalid)) unknown = {unknown, " m_axi_arvalid_o"};
    if ($isunknown(m_arid)) unknown = {unknown, " m_axi_arid_o"};
    if ($isunknown(m_arlen)) unknown = {unknown, " m_axi_arlen_o"};
    if ($isunknown(m_arsize)) unknown = {unknown, " m_axi_arsize_o"};
    if ($isunknown(m_arburst)) unknown = {unknown, " m_axi_arburst_o"};
    if ($isunknown(m_arcache)) unknown = {unknown, " m_axi_arcache_o"};
    if ($isunknown(m_arprot)) unknown = {unknown, " m_axi_arprot_o"};
    if ($isunknown(m_rready)) unknown = {unknown, " m_axi_rready_o"};
    if ($isunknown(irq)) unknown = {unknown, " irq_o"};
    if (unknown != "") report(when, {"unknown", unknown});
  endtask

  // No port accepts a transfer and no valid is driven in reset and up to the third rising edge
  // after its release.
  task automatic check_closed(input string when);
    string open = "";
    if (s_awready !== 1'b0) open = {open, " s_axil_awready_o"};
    if (s_wready !== 1'b0) open = {open, " s_axil_wready_o"};
    if (s_arready !== 1'b0) open = {open, " s_axil_arready_o"};
    if (s_bvalid !== 1'b0) open = {open, " s_axil_bvalid_o"};
    if (s_rvalid !== 1'b0) open = {open, " s_axil_rvalid_o"};
    if (m_awvalid !== 1'b0) open = {open, " m_axi_awvalid_o"};
    if (m_wvalid !== 1'b0) open = {open, " m_axi_wvalid_o"};
    if (m_arvalid !== 1'b0) open = {open, " m_axi_arvalid_o"};
    if (m_rready !== 1'b0) open = {open, " m_axi_rready_o"};
    if (m_bready !== 1'b0) open = {open, " m_axi_bready_o"};
    if (open != "") report(when, {"not low", open});
  endtask

  // SEQUENCE
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 check_known("in reset");
    check_closed("in reset");
    rst_n = 1'b1;
    for (int i = 0; i < IDLE_CYCLES; i++) begin
      @(posedge clk);
      #0.5 check_known($sformatf("cycle %0d after reset", i + 1));
      if (i < CLOSED_EDGES) check_closed($sformatf("cycle %0d after reset", i + 1));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks with unknown or open control outputs", errors);
    $finish;
  end

endmodule
