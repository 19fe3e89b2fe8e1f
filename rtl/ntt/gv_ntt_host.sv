// Host side of the NTT engine, with its registers and AXI4 masters.
module gv_ntt_host
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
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
    output logic                  pass_start_o,
    output gv_ntt_pkg::pass_cfg_t pass_cfg_o,
    output logic                  flush_o,
    output logic                  stop_o,
    output logic                  drain_check_o,
    input  logic                  fetch_drain_busy_i,
    input  logic                  fetch_idle_i,
    input  logic                  xpose_idle_i,
    input  logic                  scale_idle_i,
    input  logic                  core_idle_i,
    input  logic                  check_idle_i,
    input  logic                  store_idle_i,

    // PASS RESULTS
    input logic                                     fetch_done_i,
    input logic                                     fetch_slot_i,        // a slot admitted
    input logic                                     fetch_bad_i,
    input ntt_reason_e                              fetch_bad_reason_i,
    input logic        [gv_ntt_pkg::INDEX_BITS-1:0] fetch_bad_index_i,
    input logic                                     xpose_done_i,
    input logic                                     check_done_i,
    input logic                                     store_written_i,
    input logic                                     store_werr_i,

    // UNIT ERRORS
    input pass_err_t fetch_err_i,
    input pass_err_t xpose_err_i,
    input pass_err_t scale_err_i,
    input pass_err_t core_err_i,
    input pass_err_t check_err_i,
    input pass_err_t store_err_i,
    input logic      fetch_ecc_corrected_i,
    input logic      xpose_ecc_corrected_i,
    input logic      scale_ecc_corrected_i,
    input logic      core_ecc_corrected_i,
    input logic      check_ecc_corrected_i,
    input logic      store_ecc_corrected_i,

    // FETCH READS
    input  logic     fetch_rd_req_valid_i,
    output logic     fetch_rd_req_ready_o,
    input  rd_req_t  fetch_rd_req_i,
    output logic     fetch_rd_beat_valid_o,
    output rd_beat_t fetch_rd_beat_o,

    // STORE WRITES
    input  logic                     store_aw_valid_i,
    output logic                     store_aw_ready_o,
    input  logic [AXI_ADDR_BITS-1:0] store_aw_addr_i,
    input  logic [ AXI_LEN_BITS-1:0] store_aw_len_i,
    input  logic                     store_w_valid_i,
    output logic                     store_w_ready_o,
    input  logic [AXI_DATA_BITS-1:0] store_w_data_i,
    input  logic                     store_w_last_i,
    output logic                     store_b_valid_o,
    output logic [              1:0] store_b_resp_o,

    // SETUP
    output logic                  setup_prepare_o,
    output logic [  LOG_BITS-1:0] setup_log_n_o,
    output logic                  setup_inverse_o,
    output logic                  setup_coset_o,
    output logic [FIELD_BITS-1:0] setup_shift_o,
    output logic [FIELD_BITS-1:0] setup_shift_inv_o,
    output logic                  setup_rebuild_o,
    output logic                  setup_abort_o,
    input  logic                  setup_shift_done_i,
    input  logic                  setup_shift_ok_i,
    input  logic                  setup_ready_i,
    input  logic                  setup_tables_ready_i,
    input  logic                  setup_fault_i,
    input  logic                  setup_table_miss_i,
    input  logic [          31:0] setup_cycles_i,
    output logic                  setup_pass_active_o,
    output logic                  setup_hold_o,
    output logic                  scrub_enable_o,
    output logic [          31:0] scrub_interval_o,
    input  logic                  scrub_corrected_i,
    input  logic                  scrub_lost_i
);

  `include "gv_assert.svh"

  localparam int RING_BITS = 16;
  localparam int MAX_OUTSTANDING = LANDING_BURSTS;
  localparam int OUTSTANDING_BITS = $clog2(MAX_OUTSTANDING + 1);
  localparam int RECORD_BITS = NTT_RECORD_BEATS * AXI_DATA_BITS;
  localparam int ECC_SOURCES = 7;
  localparam int EVENT_BITS = $clog2(ECC_SOURCES + 1);
  localparam int OPEN_BITS = 8;  // write bursts without their response

  // UNIT STATUS REGISTERS
  // Every unit output that steers the job controller is registered here, so
  // no path runs from a unit's logic into the controller's next state.
  logic units_idle_q, fetch_done_q, xpose_done_q, check_done_q, store_written_q, store_werr_q;
  logic bad_q, drain_busy_q, progress_q;
  ntt_reason_e bad_reason_q;
  logic [gv_ntt_pkg::INDEX_BITS-1:0] bad_index_q;
  pass_err_t unit_err_q;
  logic [ECC_SOURCES-1:0] corrected_q, uncorrected_q;
  logic setup_ready_q, tables_ready_q, shift_done_q, shift_ok_q, setup_fault_q;
  logic rd_beat_valid, store_w_fire, store_b_fire, ring_progress;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_idle_q <= 1'b0;
      fetch_done_q <= 1'b0;
      xpose_done_q <= 1'b0;
      check_done_q <= 1'b0;
      store_written_q <= 1'b0;
      store_werr_q <= 1'b0;
      bad_q <= 1'b0;
      drain_busy_q <= 1'b0;
      bad_reason_q <= NRSN_NONE;
      bad_index_q <= '0;
      progress_q <= 1'b0;
      unit_err_q <= '0;
      corrected_q <= '0;
      uncorrected_q <= '0;
      setup_ready_q <= 1'b0;
      tables_ready_q <= 1'b0;
      shift_done_q <= 1'b0;
      shift_ok_q <= 1'b0;
      setup_fault_q <= 1'b0;
    end else begin
      units_idle_q <= fetch_idle_i && xpose_idle_i && scale_idle_i && core_idle_i &&
          check_idle_i && store_idle_i;
      fetch_done_q <= fetch_done_i;
      xpose_done_q <= xpose_done_i;
      check_done_q <= check_done_i;
      store_written_q <= store_written_i;
      store_werr_q <= store_werr_i;
      bad_q <= fetch_bad_i;
      drain_busy_q <= fetch_drain_busy_i;
      bad_reason_q <= fetch_bad_reason_i;
      bad_index_q <= fetch_bad_index_i;
      progress_q <= fetch_slot_i || rd_beat_valid || store_w_fire || store_b_fire;
      unit_err_q <= fetch_err_i | xpose_err_i | scale_err_i | core_err_i | check_err_i |
          store_err_i;
      corrected_q <= {
        scrub_corrected_i,
        store_ecc_corrected_i,
        check_ecc_corrected_i,
        core_ecc_corrected_i,
        scale_ecc_corrected_i,
        xpose_ecc_corrected_i,
        fetch_ecc_corrected_i
      };
      uncorrected_q <= {
        scrub_lost_i,
        store_err_i.ecc,
        check_err_i.ecc,
        core_err_i.ecc,
        scale_err_i.ecc,
        xpose_err_i.ecc,
        fetch_err_i.ecc
      };
      setup_ready_q <= setup_ready_i;
      tables_ready_q <= setup_tables_ready_i;
      shift_done_q <= setup_shift_done_i;
      shift_ok_q <= setup_shift_ok_i;
      setup_fault_q <= setup_fault_i;
    end
  end

  // Several RAMs can report in one cycle, and every word counts.
  logic [EVENT_BITS-1:0] corrected_count, uncorrected_count;

  always_comb begin
    corrected_count   = '0;
    uncorrected_count = '0;
    for (int i = 0; i < ECC_SOURCES; i++) begin
      corrected_count   = corrected_count + EVENT_BITS'(corrected_q[i]);
      uncorrected_count = uncorrected_count + EVENT_BITS'(uncorrected_q[i]);
    end
  end

  // REGISTERS TO JOB CONTROLLER
  logic enable, abort, halted;
  logic [AXI_ADDR_BITS-1:0] dring_base, cring_base;
  logic [RING_BITS-1:0] ring_mask, ring_tail, ring_head;
  logic busy, done_ok, done_error, werr, pfault, retry, timeout, rtimeout, pass_event;
  logic [31:0] pass_timeout;
  logic pfault_flag, fault_hold, drain_check, drain_check_q;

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

  // WRITE CHANNEL OWNER
  logic store_owner_q, store_channel, write_quiet, channel_free;

  gv_ntt_regs #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX),
      .EVENT_BITS (EVENT_BITS)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_awprot_i  (s_axil_awprot_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_arprot_i  (s_axil_arprot_i),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .enable_o         (enable),
      .abort_o          (abort),
      .halted_o         (halted),
      .pfault_o         (pfault_flag),
      .dring_base_o     (dring_base),
      .cring_base_o     (cring_base),
      .ring_mask_o      (ring_mask),
      .ring_tail_o      (ring_tail),
      .ring_head_i      (ring_head),
      .busy_i           (busy),
      .done_ok_i        (done_ok),
      .done_error_i     (done_error),
      .werr_i           (werr),
      .pfault_i         (pfault),
      .retry_i          (retry),
      .timeout_i        (timeout),
      .rtimeout_i       (rtimeout),
      .pass_i           (pass_event),
      .tables_ready_i   (tables_ready_q),
      .ecc_corrected_i  (corrected_count),
      .ecc_uncorrected_i(uncorrected_count),
      .table_miss_i     (setup_table_miss_i),
      .elem_i           (store_w_fire),
      .setup_cycles_i   (setup_cycles_i),
      .pass_timeout_o   (pass_timeout),
      .scrub_enable_o   (scrub_enable_o),
      .scrub_interval_o (scrub_interval_o),
      .irq_o            (irq_o)
  );

  // JOB CONTROLLER
  gv_ntt_job #(
      .FIELD_BITS      (FIELD_BITS),
      .SUB_LOG_MAX     (SUB_LOG_MAX),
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
      .rtimeout_o       (rtimeout),
      .pass_o           (pass_event),
      .pass_timeout_i   (pass_timeout),
      .desc_req_valid_o (desc_req_valid),
      .desc_req_ready_i (desc_req_ready),
      .desc_req_o       (desc_req),
      .desc_beat_valid_i(desc_beat_valid),
      .desc_beat_i      (beat),
      .ing_block_o      (ing_block),
      .ing_outstanding_i(ing_outstanding),
      .pass_start_o     (pass_start_o),
      .pass_cfg_o       (pass_cfg_o),
      .flush_o          (flush_o),
      .stop_o           (stop_o),
      .drain_check_o    (drain_check),
      .pass_active_o    (setup_pass_active_o),
      .store_channel_o  (store_channel),
      .record_channel_i (!store_owner_q),
      .units_idle_i     (units_idle_q),
      .progress_i       (progress_q),
      .ring_progress_i  (ring_progress),
      .fetch_done_i     (fetch_done_q),
      .xpose_done_i     (xpose_done_q),
      .check_done_i     (check_done_q),
      .store_written_i  (store_written_q),
      .store_werr_i     (store_werr_q),
      .write_quiet_i    (write_quiet),
      .drain_busy_i     (drain_busy_q),
      .bad_i            (bad_q),
      .bad_reason_i     (bad_reason_q),
      .bad_index_i      (bad_index_q),
      .unit_err_i       (unit_err_q),
      .prepare_o        (setup_prepare_o),
      .log_n_o          (setup_log_n_o),
      .inverse_o        (setup_inverse_o),
      .coset_o          (setup_coset_o),
      .shift_o          (setup_shift_o),
      .shift_inv_o      (setup_shift_inv_o),
      .rebuild_o        (setup_rebuild_o),
      .setup_abort_o    (setup_abort_o),
      .shift_done_i     (shift_done_q),
      .shift_ok_i       (shift_ok_q),
      .setup_ready_i    (setup_ready_q),
      .tables_ready_i   (tables_ready_q),
      .setup_fault_i    (setup_fault_q),
      .fault_hold_o     (fault_hold),
      .record_valid_o   (record_valid),
      .record_ready_i   (record_ready),
      .record_addr_o    (record_addr),
      .record_data_o    (record_data),
      .record_done_i    (record_done),
      .record_resp_i    (record_resp)
  );

  // The hold of setup starts when a job ends with PERM_FAULT and lasts while
  // STATUS.PFAULT is held.
  assign setup_hold_o = pfault_flag || fault_hold;

  // DRAIN CHECK TO FETCH
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drain_check_q <= 1'b0;
    else drain_check_q <= drain_check;
  end

  assign drain_check_o = drain_check_q;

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
      .ing_req_valid_i  (fetch_rd_req_valid_i),
      .ing_req_ready_o  (fetch_rd_req_ready_o),
      .ing_req_i        (fetch_rd_req_i),
      .ing_beat_valid_o (rd_beat_valid),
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

  assign fetch_rd_beat_valid_o = rd_beat_valid;
  assign fetch_rd_beat_o = beat;

  // RECORD WRITER
  logic rec_awvalid, rec_awready, rec_wvalid, rec_wready, rec_wlast, rec_bvalid;
  logic [AXI_ADDR_BITS-1:0] rec_awaddr;
  logic [ AXI_LEN_BITS-1:0] rec_awlen;
  logic [AXI_DATA_BITS-1:0] rec_wdata;
  logic [  AXI_ID_BITS-1:0] rec_awid;
  logic [AXI_STRB_BITS-1:0] rec_wstrb;
  logic [2:0] rec_awsize, rec_awprot;
  logic [1:0] rec_awburst;
  logic [3:0] rec_awcache;
  logic rec_bready;

  gv_axi_wr #(
      .BEATS(NTT_RECORD_BEATS)
  ) u_axi_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (record_valid),
      .req_ready_o    (record_ready),
      .req_addr_i     (record_addr),
      .req_data_i     (record_data),
      .done_o         (record_done),
      .done_resp_o    (record_resp),
      .m_axi_awvalid_o(rec_awvalid),
      .m_axi_awready_i(rec_awready),
      .m_axi_awid_o   (rec_awid),
      .m_axi_awaddr_o (rec_awaddr),
      .m_axi_awlen_o  (rec_awlen),
      .m_axi_awsize_o (rec_awsize),
      .m_axi_awburst_o(rec_awburst),
      .m_axi_awcache_o(rec_awcache),
      .m_axi_awprot_o (rec_awprot),
      .m_axi_wvalid_o (rec_wvalid),
      .m_axi_wready_i (rec_wready),
      .m_axi_wdata_o  (rec_wdata),
      .m_axi_wstrb_o  (rec_wstrb),
      .m_axi_wlast_o  (rec_wlast),
      .m_axi_bvalid_i (rec_bvalid),
      .m_axi_bready_o (rec_bready),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // WRITE CHANNEL MUX
  // The store owns AW and W from the arming of a pass until it has no burst
  // left in the middle, and the record writer owns them otherwise. The owner
  // changes only between bursts, and every output is a flop or a mux of
  // flops under the owner flop.
  logic bready_q, mid_burst_q;
  logic [OPEN_BITS-1:0] store_open_q;
  logic [OPEN_BITS-1:0] w_owed_q;  // bursts less last beats, mod 2^OPEN_BITS, as W may lead AW
  logic store_aw_fire, store_w_last_fire;

  assign store_aw_fire = store_owner_q && store_aw_valid_i && m_axi_awready_i;
  assign store_w_fire = store_owner_q && store_w_valid_i && m_axi_wready_i;
  assign store_w_last_fire = store_w_fire && store_w_last_i;
  assign store_b_fire = store_b_valid_o;

  assign channel_free = !store_aw_valid_i && !store_w_valid_i && !mid_burst_q && (w_owed_q == '0);
  assign write_quiet = channel_free && (store_open_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
      store_owner_q <= 1'b0;
      mid_burst_q <= 1'b0;
      store_open_q <= '0;
      w_owed_q <= '0;
    end else begin
      bready_q <= 1'b1;
      if (store_channel) store_owner_q <= 1'b1;
      else if (channel_free) store_owner_q <= 1'b0;
      if (store_w_fire) mid_burst_q <= !store_w_last_i;
      store_open_q <= store_open_q + OPEN_BITS'(store_aw_fire) - OPEN_BITS'(store_b_fire);
      w_owed_q <= w_owed_q + OPEN_BITS'(store_aw_fire) - OPEN_BITS'(store_w_last_fire);
    end
  end

  assign m_axi_awvalid_o = store_owner_q ? store_aw_valid_i : rec_awvalid;
  assign m_axi_awid_o = store_owner_q ? NTT_ID_STORE : NTT_ID_RECORD;
  assign m_axi_awaddr_o = store_owner_q ? store_aw_addr_i : rec_awaddr;
  assign m_axi_awlen_o = store_owner_q ? store_aw_len_i : rec_awlen;
  assign m_axi_awsize_o = 3'd5;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_wvalid_o = store_owner_q ? store_w_valid_i : rec_wvalid;
  assign m_axi_wdata_o = store_owner_q ? store_w_data_i : rec_wdata;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = store_owner_q ? store_w_last_i : rec_wlast;

  assign store_aw_ready_o = store_owner_q && m_axi_awready_i;
  assign store_w_ready_o = store_owner_q && m_axi_wready_i;
  assign rec_awready = !store_owner_q && m_axi_awready_i;
  assign rec_wready = !store_owner_q && m_axi_wready_i;

  // WRITE RESPONSES BY ID
  assign m_axi_bready_o = bready_q;
  assign store_b_valid_o = m_axi_bvalid_i && bready_q && (m_axi_bid_i == NTT_ID_STORE);
  assign store_b_resp_o = m_axi_bresp_i;
  assign rec_bvalid = m_axi_bvalid_i && bready_q && (m_axi_bid_i == NTT_ID_RECORD);

  // RING TRANSFER PROGRESS
  // Handshakes of the descriptor fetch and of the record burst, for the
  // time-out of those waits. Array traffic left over from a drain that timed
  // out is not progress of the ring. These go to the stall count unregistered,
  // so that STATUS.RTIMEOUT is set within three cycles of the count reaching
  // PASS_TIMEOUT, and the paths are short.
  assign ring_progress = (m_axi_arvalid_o && m_axi_arready_i && (m_axi_arid_o == NTT_ID_DESC)) ||
      (m_axi_rvalid_i && m_axi_rready_o && (m_axi_rid_i == NTT_ID_DESC)) ||
      (rec_awvalid && rec_awready) || (rec_wvalid && rec_wready) || rec_bvalid;

  // UNUSED OUTPUTS
  logic unused_record;
  assign unused_record = ^{
    rec_awid, rec_wstrb, rec_awsize, rec_awprot, rec_awburst, rec_awcache, rec_bready
  };

  // ASSERTIONS
  `GV_ASSERT(
      one_write_owner,
      store_owner_q ? (!rec_awvalid && !rec_wvalid) : (!store_aw_valid_i && !store_w_valid_i))
  `GV_ASSERT(record_writer_idle_at_arm, $rose(store_owner_q) |-> (!rec_awvalid && !rec_wvalid))
  `GV_ASSERT(barrier_at_start, pass_start_o |-> ((store_open_q == '0) && write_quiet))
  `GV_ASSERT(reads_after_barrier,
             (fetch_rd_req_valid_i && fetch_rd_req_ready_o) |-> (store_owner_q && !ing_block))
  `GV_ASSERT(b_id_known, m_axi_bvalid_i |-> (m_axi_bid_i inside {NTT_ID_STORE, NTT_ID_RECORD}))
  `GV_ASSERT(store_b_expected, store_b_valid_o |-> (store_open_q != '0))
  `GV_ASSERT(open_no_wrap, store_aw_fire |-> (store_open_q != '1))
  `GV_ASSERT_HANDSHAKE(store_aw, store_aw_valid_i, store_aw_ready_o, {store_aw_addr_i,
                                                                      store_aw_len_i})
  `GV_ASSERT_HANDSHAKE(store_w, store_w_valid_i, store_w_ready_o, {store_w_data_i, store_w_last_i})
  `GV_ASSERT(stop_holds_reads, stop_o |-> ing_block)
  `GV_ASSERT_KNOWN(idle_known, units_idle_q)
  `GV_ASSERT_KNOWN(err_known, unit_err_q)

endmodule
