// Number-theoretic transform engine, top level.
module gv_ntt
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

    output logic irq_o
);

  `include "gv_assert.svh"

  // BUILD PARAMETERS
  if ((FIELD_BITS != 64) && (FIELD_BITS != 96) && (FIELD_BITS != 128) && (FIELD_BITS != 255))
  begin : g_bad_field_bits
    $error("gv_ntt: FIELD_BITS must be 64, 96, 128 or 255");
  end

  if ((SUB_LOG_MAX < 6) || (SUB_LOG_MAX > 12)) begin : g_bad_sub_log_max
    $error("gv_ntt: SUB_LOG_MAX must be 6 to 12");
  end

  localparam int FE = FIELD_BITS;

  // RESET
  logic rst_n;

  gv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // PASS CONTROL
  logic pass_start, flush, stop, drain_check, fetch_drain_busy;
  gv_ntt_pkg::pass_cfg_t pass_cfg;
  logic fetch_idle, xpose_idle, scale_idle, core_idle, check_idle, store_idle;
  logic transform_start, transpose_start;

  assign transform_start = pass_start && !pass_cfg.transpose;
  assign transpose_start = pass_start && pass_cfg.transpose;

  // PASS RESULTS
  logic fetch_done, fetch_bad, xpose_done, check_done, store_written, store_werr;
  ntt_reason_e fetch_bad_reason;
  logic [gv_ntt_pkg::INDEX_BITS-1:0] fetch_bad_index;

  // UNIT ERRORS
  pass_err_t fetch_err, xpose_err, scale_err, core_err, check_err, store_err;
  logic fetch_corrected, xpose_corrected, scale_corrected, core_corrected, check_corrected;
  logic store_corrected;

  // READS AND WRITES
  logic rd_req_valid, rd_req_ready, rd_beat_valid;
  rd_req_t  rd_req;
  rd_beat_t rd_beat;
  logic store_aw_valid, store_aw_ready, store_w_valid, store_w_ready, store_w_last;
  logic [AXI_ADDR_BITS-1:0] store_aw_addr;
  logic [AXI_LEN_BITS-1:0] store_aw_len;
  logic [AXI_DATA_BITS-1:0] store_w_data;
  logic store_b_valid;
  logic [1:0] store_b_resp;

  // ADMISSION
  logic store_room, store_all_in;

  // STREAMS
  logic fetch_out_valid, fetch_out_empty;
  logic [FE-1:0] fetch_out_data;
  logic xpose_in_valid, xpose_out_valid, xpose_out_empty;
  logic [FE-1:0] xpose_out_data;
  logic scale_in_valid, scale_in_empty, scale_out_valid, scale_out_empty;
  logic [FE-1:0] scale_in_data, scale_out_data;
  logic core_in_valid, core_in_empty, core_out_valid, core_out_empty;
  logic [FE-1:0] core_in_data, core_out_data;
  logic check_in_valid, check_out_valid;
  logic store_in_valid, store_in_empty;
  logic [FE-1:0] store_in_data;

  // SETUP
  logic setup_prepare, setup_inverse, setup_coset, setup_rebuild, setup_abort;
  logic [LOG_BITS-1:0] setup_log_n;
  logic [FE-1:0] setup_shift, setup_shift_inv;
  logic setup_shift_done, setup_shift_ok, setup_ready, setup_tables_ready, setup_fault;
  logic setup_table_miss, setup_pass_active, setup_hold, scrub_enable, scrub_corrected, scrub_lost;
  logic [AXIL_DATA_BITS-1:0] setup_cycles, scrub_interval;

  // SCALE BUILD PORT
  logic build_valid, build_result_valid;
  logic [FE-1:0] build_a, build_b, build_result_a, build_result_b;
  logic [gv_ntt_setup_pkg::BUILD_TAG_BITS-1:0] build_tag, build_result_tag;

  // TABLE BUS
  logic tbl_we, tbl_re;
  table_ref_t tbl_wref, tbl_rref;
  logic [FE-1:0] tbl_wdata;
  logic core_tbl_rvalid, scale_tbl_rvalid, check_tbl_rvalid;
  logic [FE-1:0] core_tbl_rdata, scale_tbl_rdata, check_tbl_rdata;
  logic core_tbl_rcorrected, scale_tbl_rcorrected, check_tbl_rcorrected;
  logic core_tbl_rlost, scale_tbl_rlost, check_tbl_rlost;

  // CORE DRIVE
  logic core_own, setup_core_start, setup_core_flush;
  gv_ntt_pkg::pass_cfg_t setup_core_cfg;
  logic setup_core_in_valid, setup_core_in_empty;
  logic [FE-1:0] setup_core_in_data;
  logic core_start, core_flush;
  gv_ntt_pkg::pass_cfg_t core_cfg;

  // HOST INTERFACE
  gv_ntt_host #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_host (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .s_axil_awvalid_i     (s_axil_awvalid_i),
      .s_axil_awready_o     (s_axil_awready_o),
      .s_axil_awaddr_i      (s_axil_awaddr_i),
      .s_axil_awprot_i      (s_axil_awprot_i),
      .s_axil_wvalid_i      (s_axil_wvalid_i),
      .s_axil_wready_o      (s_axil_wready_o),
      .s_axil_wdata_i       (s_axil_wdata_i),
      .s_axil_wstrb_i       (s_axil_wstrb_i),
      .s_axil_bvalid_o      (s_axil_bvalid_o),
      .s_axil_bready_i      (s_axil_bready_i),
      .s_axil_bresp_o       (s_axil_bresp_o),
      .s_axil_arvalid_i     (s_axil_arvalid_i),
      .s_axil_arready_o     (s_axil_arready_o),
      .s_axil_araddr_i      (s_axil_araddr_i),
      .s_axil_arprot_i      (s_axil_arprot_i),
      .s_axil_rvalid_o      (s_axil_rvalid_o),
      .s_axil_rready_i      (s_axil_rready_i),
      .s_axil_rdata_o       (s_axil_rdata_o),
      .s_axil_rresp_o       (s_axil_rresp_o),
      .m_axi_awvalid_o      (m_axi_awvalid_o),
      .m_axi_awready_i      (m_axi_awready_i),
      .m_axi_awid_o         (m_axi_awid_o),
      .m_axi_awaddr_o       (m_axi_awaddr_o),
      .m_axi_awlen_o        (m_axi_awlen_o),
      .m_axi_awsize_o       (m_axi_awsize_o),
      .m_axi_awburst_o      (m_axi_awburst_o),
      .m_axi_awcache_o      (m_axi_awcache_o),
      .m_axi_awprot_o       (m_axi_awprot_o),
      .m_axi_wvalid_o       (m_axi_wvalid_o),
      .m_axi_wready_i       (m_axi_wready_i),
      .m_axi_wdata_o        (m_axi_wdata_o),
      .m_axi_wstrb_o        (m_axi_wstrb_o),
      .m_axi_wlast_o        (m_axi_wlast_o),
      .m_axi_bvalid_i       (m_axi_bvalid_i),
      .m_axi_bready_o       (m_axi_bready_o),
      .m_axi_bid_i          (m_axi_bid_i),
      .m_axi_bresp_i        (m_axi_bresp_i),
      .m_axi_arvalid_o      (m_axi_arvalid_o),
      .m_axi_arready_i      (m_axi_arready_i),
      .m_axi_arid_o         (m_axi_arid_o),
      .m_axi_araddr_o       (m_axi_araddr_o),
      .m_axi_arlen_o        (m_axi_arlen_o),
      .m_axi_arsize_o       (m_axi_arsize_o),
      .m_axi_arburst_o      (m_axi_arburst_o),
      .m_axi_arcache_o      (m_axi_arcache_o),
      .m_axi_arprot_o       (m_axi_arprot_o),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .m_axi_rid_i          (m_axi_rid_i),
      .m_axi_rdata_i        (m_axi_rdata_i),
      .m_axi_rresp_i        (m_axi_rresp_i),
      .m_axi_rlast_i        (m_axi_rlast_i),
      .irq_o                (irq_o),
      .pass_start_o         (pass_start),
      .pass_cfg_o           (pass_cfg),
      .flush_o              (flush),
      .stop_o               (stop),
      .drain_check_o        (drain_check),
      .fetch_drain_busy_i   (fetch_drain_busy),
      .fetch_idle_i         (fetch_idle),
      .xpose_idle_i         (xpose_idle),
      .scale_idle_i         (scale_idle),
      .core_idle_i          (core_idle),
      .check_idle_i         (check_idle),
      .store_idle_i         (store_idle),
      .fetch_done_i         (fetch_done),
      .fetch_slot_i         (fetch_out_valid),
      .fetch_bad_i          (fetch_bad),
      .fetch_bad_reason_i   (fetch_bad_reason),
      .fetch_bad_index_i    (fetch_bad_index),
      .xpose_done_i         (xpose_done),
      .check_done_i         (check_done),
      .store_written_i      (store_written),
      .store_werr_i         (store_werr),
      .fetch_err_i          (fetch_err),
      .xpose_err_i          (xpose_err),
      .scale_err_i          (scale_err),
      .core_err_i           (core_err),
      .check_err_i          (check_err),
      .store_err_i          (store_err),
      .fetch_ecc_corrected_i(fetch_corrected),
      .xpose_ecc_corrected_i(xpose_corrected),
      .scale_ecc_corrected_i(scale_corrected),
      .core_ecc_corrected_i (core_corrected),
      .check_ecc_corrected_i(check_corrected),
      .store_ecc_corrected_i(store_corrected),
      .fetch_rd_req_valid_i (rd_req_valid),
      .fetch_rd_req_ready_o (rd_req_ready),
      .fetch_rd_req_i       (rd_req),
      .fetch_rd_beat_valid_o(rd_beat_valid),
      .fetch_rd_beat_o      (rd_beat),
      .store_aw_valid_i     (store_aw_valid),
      .store_aw_ready_o     (store_aw_ready),
      .store_aw_addr_i      (store_aw_addr),
      .store_aw_len_i       (store_aw_len),
      .store_w_valid_i      (store_w_valid),
      .store_w_ready_o      (store_w_ready),
      .store_w_data_i       (store_w_data),
      .store_w_last_i       (store_w_last),
      .store_b_valid_o      (store_b_valid),
      .store_b_resp_o       (store_b_resp),
      .setup_prepare_o      (setup_prepare),
      .setup_log_n_o        (setup_log_n),
      .setup_inverse_o      (setup_inverse),
      .setup_coset_o        (setup_coset),
      .setup_shift_o        (setup_shift),
      .setup_shift_inv_o    (setup_shift_inv),
      .setup_rebuild_o      (setup_rebuild),
      .setup_abort_o        (setup_abort),
      .setup_shift_done_i   (setup_shift_done),
      .setup_shift_ok_i     (setup_shift_ok),
      .setup_ready_i        (setup_ready),
      .setup_tables_ready_i (setup_tables_ready),
      .setup_fault_i        (setup_fault),
      .setup_table_miss_i   (setup_table_miss),
      .setup_cycles_i       (setup_cycles),
      .setup_pass_active_o  (setup_pass_active),
      .setup_hold_o         (setup_hold),
      .scrub_enable_o       (scrub_enable),
      .scrub_interval_o     (scrub_interval),
      .scrub_corrected_i    (scrub_corrected),
      .scrub_lost_i         (scrub_lost)
  );

  // FETCH
  gv_ntt_fetch #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (pass_start),
      .cfg_i          (pass_cfg),
      .flush_i        (flush),
      .idle_o         (fetch_idle),
      .stop_i         (stop),
      .drain_check_i  (drain_check),
      .drain_busy_o   (fetch_drain_busy),
      .done_o         (fetch_done),
      .bad_o          (fetch_bad),
      .bad_reason_o   (fetch_bad_reason),
      .bad_index_o    (fetch_bad_index),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_beat_valid_i(rd_beat_valid),
      .rd_beat_i      (rd_beat),
      .room_i         (store_room),
      .all_in_i       (store_all_in),
      .out_valid_o    (fetch_out_valid),
      .out_empty_o    (fetch_out_empty),
      .out_data_o     (fetch_out_data),
      .err_o          (fetch_err),
      .ecc_corrected_o(fetch_corrected)
  );

  // STREAM MUXES
  // Each stream carries slots only in the passes that use it, and the core's
  // output reaches the pass only while setup does not own the core. Every
  // source is a unit's output register, and every sink registers its input.
  logic core_out_pass_valid;

  assign core_out_pass_valid = core_out_valid && !core_own;

  assign xpose_in_valid = fetch_out_valid && pass_cfg.transpose;

  assign scale_in_valid = !pass_cfg.transpose &&
      (pass_cfg.scale_output ? core_out_pass_valid : fetch_out_valid);
  assign scale_in_empty = pass_cfg.scale_output ? core_out_empty : fetch_out_empty;
  assign scale_in_data = pass_cfg.scale_output ? core_out_data : fetch_out_data;

  always_comb begin
    if (core_own) begin
      core_in_valid = setup_core_in_valid;
      core_in_empty = setup_core_in_empty;
      core_in_data  = setup_core_in_data;
    end else if (pass_cfg.scale_output) begin
      core_in_valid = fetch_out_valid && !pass_cfg.transpose;
      core_in_empty = fetch_out_empty;
      core_in_data  = fetch_out_data;
    end else begin
      core_in_valid = scale_out_valid && !pass_cfg.transpose;
      core_in_empty = scale_out_empty;
      core_in_data  = scale_out_data;
    end
  end

  always_comb begin
    if (pass_cfg.transpose) begin
      store_in_valid = xpose_out_valid;
      store_in_empty = xpose_out_empty;
      store_in_data  = xpose_out_data;
    end else if (pass_cfg.scale_output) begin
      store_in_valid = scale_out_valid;
      store_in_empty = scale_out_empty;
      store_in_data  = scale_out_data;
    end else begin
      store_in_valid = core_out_pass_valid;
      store_in_empty = core_out_empty;
      store_in_data  = core_out_data;
    end
  end

  assign check_in_valid = core_in_valid && !core_own && !pass_cfg.transpose;
  assign check_out_valid = core_out_pass_valid && !pass_cfg.transpose;

  assign core_start = core_own ? setup_core_start : transform_start;
  assign core_cfg = core_own ? setup_core_cfg : pass_cfg;
  assign core_flush = core_own ? setup_core_flush : flush;

  // TRANSPOSER
  gv_ntt_xpose #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_xpose (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (transpose_start),
      .cfg_i          (pass_cfg),
      .flush_i        (flush),
      .idle_o         (xpose_idle),
      .in_valid_i     (xpose_in_valid),
      .in_empty_i     (fetch_out_empty),
      .in_data_i      (fetch_out_data),
      .out_valid_o    (xpose_out_valid),
      .out_empty_o    (xpose_out_empty),
      .out_data_o     (xpose_out_data),
      .done_o         (xpose_done),
      .err_o          (xpose_err),
      .ecc_corrected_o(xpose_corrected)
  );

  // SCALING STAGE
  gv_ntt_scale #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_scale (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (transform_start),
      .cfg_i           (pass_cfg),
      .flush_i         (flush),
      .idle_o          (scale_idle),
      .in_valid_i      (scale_in_valid),
      .in_empty_i      (scale_in_empty),
      .in_data_i       (scale_in_data),
      .out_valid_o     (scale_out_valid),
      .out_empty_o     (scale_out_empty),
      .out_data_o      (scale_out_data),
      .build_valid_i   (build_valid),
      .build_a_i       (build_a),
      .build_b_i       (build_b),
      .build_tag_i     (build_tag),
      .build_valid_o   (build_result_valid),
      .build_result_a_o(build_result_a),
      .build_result_b_o(build_result_b),
      .build_tag_o     (build_result_tag),
      .tbl_we_i        (tbl_we),
      .tbl_wref_i      (tbl_wref),
      .tbl_wdata_i     (tbl_wdata),
      .tbl_re_i        (tbl_re),
      .tbl_rref_i      (tbl_rref),
      .tbl_rvalid_o    (scale_tbl_rvalid),
      .tbl_rdata_o     (scale_tbl_rdata),
      .tbl_rcorrected_o(scale_tbl_rcorrected),
      .tbl_rlost_o     (scale_tbl_rlost),
      .err_o           (scale_err),
      .ecc_corrected_o (scale_corrected)
  );

  // TRANSFORM CORE
  gv_ntt_core #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (core_start),
      .cfg_i           (core_cfg),
      .flush_i         (core_flush),
      .idle_o          (core_idle),
      .in_valid_i      (core_in_valid),
      .in_empty_i      (core_in_empty),
      .in_data_i       (core_in_data),
      .out_valid_o     (core_out_valid),
      .out_empty_o     (core_out_empty),
      .out_data_o      (core_out_data),
      .tbl_we_i        (tbl_we),
      .tbl_wref_i      (tbl_wref),
      .tbl_wdata_i     (tbl_wdata),
      .tbl_re_i        (tbl_re),
      .tbl_rref_i      (tbl_rref),
      .tbl_rvalid_o    (core_tbl_rvalid),
      .tbl_rdata_o     (core_tbl_rdata),
      .tbl_rcorrected_o(core_tbl_rcorrected),
      .tbl_rlost_o     (core_tbl_rlost),
      .err_o           (core_err),
      .ecc_corrected_o (core_corrected)
  );

  // CHECKSUMS
  gv_ntt_check #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (transform_start),
      .cfg_i           (pass_cfg),
      .flush_i         (flush),
      .idle_o          (check_idle),
      .in_valid_i      (check_in_valid),
      .in_empty_i      (core_in_empty),
      .in_data_i       (core_in_data),
      .out_valid_i     (check_out_valid),
      .out_empty_i     (core_out_empty),
      .out_data_i      (core_out_data),
      .done_o          (check_done),
      .tbl_we_i        (tbl_we),
      .tbl_wref_i      (tbl_wref),
      .tbl_wdata_i     (tbl_wdata),
      .tbl_re_i        (tbl_re),
      .tbl_rref_i      (tbl_rref),
      .tbl_rvalid_o    (check_tbl_rvalid),
      .tbl_rdata_o     (check_tbl_rdata),
      .tbl_rcorrected_o(check_tbl_rcorrected),
      .tbl_rlost_o     (check_tbl_rlost),
      .err_o           (check_err),
      .ecc_corrected_o (check_corrected)
  );

  // STORE
  gv_ntt_store #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (pass_start),
      .cfg_i          (pass_cfg),
      .flush_i        (flush),
      .idle_o         (store_idle),
      .stop_i         (stop),
      .reserve_i      (fetch_out_valid),
      .room_o         (store_room),
      .in_valid_i     (store_in_valid),
      .in_empty_i     (store_in_empty),
      .in_data_i      (store_in_data),
      .all_in_o       (store_all_in),
      .written_o      (store_written),
      .werr_o         (store_werr),
      .aw_valid_o     (store_aw_valid),
      .aw_ready_i     (store_aw_ready),
      .aw_addr_o      (store_aw_addr),
      .aw_len_o       (store_aw_len),
      .w_valid_o      (store_w_valid),
      .w_ready_i      (store_w_ready),
      .w_data_o       (store_w_data),
      .w_last_o       (store_w_last),
      .b_valid_i      (store_b_valid),
      .b_resp_i       (store_b_resp),
      .err_o          (store_err),
      .ecc_corrected_o(store_corrected)
  );

  // TABLE SETUP
  gv_ntt_setup #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_setup (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .prepare_i        (setup_prepare),
      .log_n_i          (setup_log_n),
      .inverse_i        (setup_inverse),
      .coset_i          (setup_coset),
      .shift_i          (setup_shift),
      .shift_inv_i      (setup_shift_inv),
      .rebuild_i        (setup_rebuild),
      .abort_i          (setup_abort),
      .shift_done_o     (setup_shift_done),
      .shift_ok_o       (setup_shift_ok),
      .ready_o          (setup_ready),
      .tables_ready_o   (setup_tables_ready),
      .fault_o          (setup_fault),
      .table_miss_o     (setup_table_miss),
      .setup_cycles_o   (setup_cycles),
      .pass_active_i    (setup_pass_active),
      .hold_i           (setup_hold),
      .scrub_enable_i   (scrub_enable),
      .scrub_interval_i (scrub_interval),
      .scrub_corrected_o(scrub_corrected),
      .scrub_lost_o     (scrub_lost),
      .build_valid_o    (build_valid),
      .build_a_o        (build_a),
      .build_b_o        (build_b),
      .build_tag_o      (build_tag),
      .build_valid_i    (build_result_valid),
      .build_result_a_i (build_result_a),
      .build_result_b_i (build_result_b),
      .build_tag_i      (build_result_tag),
      .tbl_we_o         (tbl_we),
      .tbl_wref_o       (tbl_wref),
      .tbl_wdata_o      (tbl_wdata),
      .tbl_re_o         (tbl_re),
      .tbl_rref_o       (tbl_rref),
      .tbl_rvalid_i     (core_tbl_rvalid || scale_tbl_rvalid || check_tbl_rvalid),
      .tbl_rdata_i      (core_tbl_rdata | scale_tbl_rdata | check_tbl_rdata),
      .tbl_rcorrected_i (core_tbl_rcorrected || scale_tbl_rcorrected || check_tbl_rcorrected),
      .tbl_rlost_i      (core_tbl_rlost || scale_tbl_rlost || check_tbl_rlost),
      .core_own_o       (core_own),
      .core_start_o     (setup_core_start),
      .core_cfg_o       (setup_core_cfg),
      .core_in_valid_o  (setup_core_in_valid),
      .core_in_empty_o  (setup_core_in_empty),
      .core_in_data_o   (setup_core_in_data),
      .core_out_valid_i (core_out_valid && core_own),
      .core_out_empty_i (core_out_empty),
      .core_out_data_i  (core_out_data),
      .core_flush_o     (setup_core_flush),
      .core_idle_i      (core_idle),
      .core_ecc_lost_i  (core_own && core_err.ecc)
  );

  // ASSERTIONS
  `GV_ASSERT(one_table_reader, $onehot0({core_tbl_rvalid, scale_tbl_rvalid, check_tbl_rvalid}),
             clk_i, rst_n)
  `GV_ASSERT(core_owned_outside_pass, core_own |-> !setup_pass_active, clk_i, rst_n)
  `GV_ASSERT(no_fetch_slot_to_owned_core, core_own |-> !fetch_out_valid, clk_i, rst_n)
  `GV_ASSERT(start_one_kind, pass_start |-> !(transform_start && transpose_start), clk_i, rst_n)
  `GV_ASSERT_KNOWN(core_own_known, core_own, clk_i, rst_n)

`ifdef GV_ASSERT_ON
  // ELEMENT CONSERVATION
  // Elements admitted by the fetch and elements taken by the store are
  // counted from each pass start and dropped by a flush. The store never
  // takes more than was admitted, and once it has every element of the pass
  // the two counts and the pass size agree. Order within the pass is checked
  // by the fetch's read order and the core's reorder.
  int admitted_q, stored_q, pass_count_q;
  logic admit_element, store_element, fetch_last_slot, all_stored;

  assign admit_element = fetch_out_valid && !fetch_out_empty;
  assign store_element = store_in_valid && !store_in_empty && !flush;
  assign fetch_last_slot = fetch_done && !admit_element && !pass_start;
  assign all_stored = (stored_q == admitted_q) && (stored_q == pass_count_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= 0;
      stored_q <= 0;
      pass_count_q <= 0;
    end else if (pass_start || flush) begin
      admitted_q <= 0;
      stored_q   <= 0;
      if (pass_start) pass_count_q <= int'(pass_cfg.count);
    end else begin
      admitted_q <= admitted_q + int'(admit_element);
      stored_q   <= stored_q + int'(store_element);
    end
  end

  `GV_ASSERT(pass_store_behind_fetch, store_element |-> (stored_q < admitted_q), clk_i, rst_n)
  `GV_ASSERT(pass_admit_bound, admitted_q <= pass_count_q, clk_i, rst_n)
  `GV_ASSERT(pass_admit_all, fetch_last_slot |-> (admitted_q == pass_count_q), clk_i, rst_n)
  `GV_ASSERT(pass_store_all, (store_all_in && !pass_start && !flush) |-> all_stored, clk_i, rst_n)
  `GV_ASSERT(pass_written_all, (store_written && !pass_start && !flush) |-> all_stored, clk_i,
             rst_n)
`endif

endmodule
