// Host side of the engine, with its registers and AXI4 masters.
module gv_host
  import gv_pkg::*;
#(
    parameter int FIELD_BITS  = 381,
    parameter int SCALAR_BITS = 255,
    parameter int WINDOW_BITS = 13,
    parameter int BATCH_MAX   = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // REGISTER SLAVE
    input  logic                      s_axil_awvalid_i,
    output logic                      s_axil_awready_o,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr_i,
    input  logic [               2:0] s_axil_awprot_i,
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
    input  logic [               2:0] s_axil_arprot_i,
    output logic                      s_axil_rvalid_o,
    input  logic                      s_axil_rready_i,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata_o,
    output logic [               1:0] s_axil_rresp_o,

    // MEMORY MASTER
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output logic [  AXI_ID_BITS-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_BITS-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_BITS-1:0] m_axi_awlen_o,
    output logic [              2:0] m_axi_awsize_o,
    output logic [              1:0] m_axi_awburst_o,
    output logic [              3:0] m_axi_awcache_o,
    output logic [              2:0] m_axi_awprot_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    input  logic [  AXI_ID_BITS-1:0] m_axi_bid_i,
    input  logic [              1:0] m_axi_bresp_i,
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    output logic [  AXI_ID_BITS-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_BITS-1:0] m_axi_arlen_o,
    output logic [              2:0] m_axi_arsize_o,
    output logic [              1:0] m_axi_arburst_o,
    output logic [              3:0] m_axi_arcache_o,
    output logic [              2:0] m_axi_arprot_o,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata_i,
    input  logic [              1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,

    output logic irq_o,

    // PASS CONTROL
    output logic      pass_start_o,
    output pass_cfg_t pass_cfg_o,
    output logic      flush_o,
    input  logic      ingest_idle_i,
    input  logic      recode_idle_i,
    input  logic      sched_idle_i,
    input  logic      fmul_idle_i,
    input  logic      finv_idle_i,
    input  logic      padd_idle_i,
    input  logic      reduce_idle_i,

    // INGEST READS
    input  logic     ing_rd_req_valid_i,
    output logic     ing_rd_req_ready_o,
    input  rd_req_t  ing_rd_req_i,
    output logic     ing_rd_beat_valid_o,
    output rd_beat_t ing_rd_beat_o,

    // BAD INPUT
    input logic                     bad_valid_i,
    input reason_e                  bad_reason_i,
    input logic    [INDEX_BITS-1:0] bad_index_i,

    // WINDOW RESULTS
    input logic                         win_done_i,
    input win_status_e                  win_status_i,
    input logic        [FIELD_BITS-1:0] result_x_i,
    input logic        [FIELD_BITS-1:0] result_y_i,
    input logic                         result_inf_i,
    input logic                         total_changed_i,

    // UNIT FAILURES
    input logic sched_fail_i,
    input logic finv_fail_i,
    input logic padd_fail_i,

    // COUNTERS AND SCRUBBING
    input  stat_evt_t        stat_evt_i,
    output logic             scrub_enable_o,
    output logic      [31:0] scrub_interval_o
);

  `include "gv_assert.svh"

  localparam int RING_BITS = 16;
  localparam int MAX_OUTSTANDING = 64;
  localparam int OUTSTANDING_BITS = $clog2(MAX_OUTSTANDING + 1);
  localparam int RECORD_BITS = RECORD_BYTES * 8;

  // REGISTERS TO JOB CONTROLLER
  logic enable, abort, halted;
  logic [AXI_ADDR_BITS-1:0] dring_base, cring_base;
  logic [RING_BITS-1:0] ring_mask, ring_tail, ring_head;
  logic busy, done_ok, done_error, werr, pfault, retry, timeout, progress;
  logic [31:0] pass_timeout;

  // READ AND WRITE MASTERS
  logic desc_req_valid, desc_req_ready, desc_beat_valid;
  rd_req_t desc_req;
  rd_beat_t beat;
  logic ing_block;
  logic [OUTSTANDING_BITS-1:0] ing_outstanding;
  logic record_valid, record_ready, record_done;
  logic [AXI_ADDR_BITS-1:0] record_addr;
  logic [RECORD_BITS-1:0] record_data;
  axi_resp_e record_resp;
  logic units_idle, unit_fail_q;

  assign units_idle = ingest_idle_i && recode_idle_i && sched_idle_i && fmul_idle_i &&
      finv_idle_i && padd_idle_i && reduce_idle_i;
  assign progress = stat_evt_i.mul_slot || ing_rd_beat_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unit_fail_q <= 1'b0;
    else unit_fail_q <= sched_fail_i || finv_fail_i || padd_fail_i;
  end

  // REGISTER BLOCK
  gv_host_regs #(
      .FIELD_BITS (FIELD_BITS),
      .SCALAR_BITS(SCALAR_BITS),
      .WINDOW_BITS(WINDOW_BITS),
      .BATCH_MAX  (BATCH_MAX)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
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
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .enable_o        (enable),
      .abort_o         (abort),
      .halted_o        (halted),
      .dring_base_o    (dring_base),
      .cring_base_o    (cring_base),
      .ring_mask_o     (ring_mask),
      .ring_tail_o     (ring_tail),
      .ring_head_i     (ring_head),
      .busy_i          (busy),
      .done_ok_i       (done_ok),
      .done_error_i    (done_error),
      .werr_i          (werr),
      .pfault_i        (pfault),
      .retry_i         (retry),
      .timeout_i       (timeout),
      .stat_evt_i      (stat_evt_i),
      .pass_timeout_o  (pass_timeout),
      .scrub_enable_o  (scrub_enable_o),
      .scrub_interval_o(scrub_interval_o),
      .irq_o           (irq_o)
  );

  // JOB CONTROLLER
  gv_host_job #(
      .FIELD_BITS      (FIELD_BITS),
      .SCALAR_BITS     (SCALAR_BITS),
      .WINDOW_BITS     (WINDOW_BITS),
      .OUTSTANDING_BITS(OUTSTANDING_BITS)
  ) u_job (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable),
      .abort_i          (abort),
      .halted_i         (halted),
      .dring_base_i     (dring_base),
      .cring_base_i     (cring_base),
      .ring_mask_i      (ring_mask),
      .ring_tail_i      (ring_tail),
      .ring_head_o      (ring_head),
      .busy_o           (busy),
      .done_ok_o        (done_ok),
      .done_error_o     (done_error),
      .werr_o           (werr),
      .pfault_o         (pfault),
      .retry_o          (retry),
      .timeout_o        (timeout),
      .pass_timeout_i   (pass_timeout),
      .progress_i       (progress),
      .total_changed_i  (total_changed_i),
      .unit_fail_i      (unit_fail_q),
      .pass_start_o     (pass_start_o),
      .pass_cfg_o       (pass_cfg_o),
      .flush_o          (flush_o),
      .units_idle_i     (units_idle),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready),
      .desc_req_o       (desc_req),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_i      (beat),
      .ing_block_o      (ing_block),
      .ing_outstanding_i(ing_outstanding),
      .bad_valid_i      (bad_valid_i),
      .bad_reason_i     (bad_reason_i),
      .bad_index_i      (bad_index_i),
      .win_done_i       (win_done_i),
      .win_status_i     (win_status_i),
      .result_x_i       (result_x_i),
      .result_y_i       (result_y_i),
      .result_inf_i     (result_inf_i),
      .record_valid_o   (record_valid),
      .record_ready_i   (record_ready),
      .record_addr_o    (record_addr),
      .record_data_o    (record_data),
      .record_done_i    (record_done),
      .record_resp_i    (record_resp)
  );

  // READ MASTER
  gv_axi_rd #(
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_axi_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .desc_req_valid_i (desc_req_valid),
      .desc_req_ready_o (desc_req_ready),
      .desc_req_i       (desc_req),
      .desc_beat_valid_o(desc_beat_valid),
      .ing_block_i      (ing_block),
      .ing_req_valid_i  (ing_rd_req_valid_i),
      .ing_req_ready_o  (ing_rd_req_ready_o),
      .ing_req_i        (ing_rd_req_i),
      .ing_beat_valid_o (ing_rd_beat_valid_o),
      .ing_outstanding_o(ing_outstanding),
      .beat_o           (beat),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arcache_o  (m_axi_arcache_o),
      .m_axi_arprot_o   (m_axi_arprot_o),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i)
  );

  assign ing_rd_beat_o = beat;

  // WRITE MASTER
  gv_axi_wr #(
      .BEATS(RECORD_BEATS)
  ) u_axi_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (record_valid),
      .req_ready_o    (record_ready),
      .req_addr_i     (record_addr),
      .req_data_i     (record_data),
      .done_o         (record_done),
      .done_resp_o    (record_resp),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // ASSERTIONS
  // Ingest drops a waiting request when the flush starts, so the hold rules
  // give way to flush_o.
  `GV_ASSERT(ing_rd_req_hold,
             (ing_rd_req_valid_i && !ing_rd_req_ready_o) |=> (ing_rd_req_valid_i || flush_o))
  `GV_ASSERT(ing_rd_req_stable, (ing_rd_req_valid_i && !ing_rd_req_ready_o) |=> ($stable
                                (ing_rd_req_i) || flush_o))
  `GV_ASSERT(ing_rd_req_known, !$isunknown(ing_rd_req_valid_i)
             && (!ing_rd_req_valid_i || !$isunknown(ing_rd_req_i)))
  `GV_ASSERT(no_ar_in_flush, flush_o |-> !m_axi_arvalid_o)
  `GV_ASSERT(no_pass_start_in_flush, flush_o |-> !pass_start_o)
  `GV_ASSERT(bad_input_in_pass, bad_valid_i |-> busy)
  `GV_ASSERT_KNOWN(idle_known, units_idle)

endmodule
