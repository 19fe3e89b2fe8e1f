// Multi-scalar multiplication engine for G1, top level.
module gv_msm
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
    // Collision store of the scheduler, smaller only in tests of the full store
    parameter int SCHED_STORE_DEPTH = BATCH_CTX * BATCH_MAX + 32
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

  localparam int FE = FIELD_BITS;

  // RESET
  logic rst_n;

  gv_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // PASS CONTROL
  logic pass_start;
  pass_cfg_t pass_cfg;
  logic flush;
  logic ingest_idle, recode_idle, sched_idle, fmul_idle, finv_idle, padd_idle, reduce_idle;
  logic total_changed;

  // INGEST READS
  logic ing_rd_req_valid, ing_rd_req_ready;
  rd_req_t ing_rd_req;
  logic ing_rd_beat_valid;
  rd_beat_t ing_rd_beat;

  // BAD INPUT
  logic bad_valid;
  logic curve_recheck;
  reason_e bad_reason;
  logic [INDEX_BITS-1:0] bad_index;

  // ELEMENTS
  logic elem_valid, elem_ready;
  elem_meta_t elem_meta;
  logic [FE-1:0] elem_x, elem_y;
  logic [SCALAR_FIELD_BITS-1:0] elem_scalar;

  // RECODED POINTS
  logic pt_valid, pt_ready;
  point_meta_t pt_meta;
  logic [FE-1:0] pt_x, pt_y;
  logic input_done;

  // BUCKET READS AND WRITES
  logic brd_valid, brd_ready;
  logic [BUCKET_BITS-1:0] brd_bucket;
  logic brd_rsp_valid;
  bkt_rd_status_t brd_rsp_status;
  logic [FE-1:0] brd_rsp_x, brd_rsp_y;
  logic swr_valid, swr_ready;
  bkt_wr_op_e swr_op;
  logic [BUCKET_BITS-1:0] swr_bucket;
  logic [FE-1:0] swr_x, swr_y;
  logic pwr_valid, pwr_ready;
  logic [BUCKET_BITS-1:0] pwr_bucket;
  logic [FE-1:0] pwr_x, pwr_y;
  logic landed_valid;
  logic [BUCKET_BITS-1:0] landed_bucket;

  // BATCHES
  logic den_valid, den_ready;
  den_meta_t den_meta;
  logic [FE-1:0] den_value;
  logic inv_idle;
  logic op_valid, op_ready;
  slot_op_t op_meta;
  logic [FE-1:0] op_x1, op_y1, op_x2, op_y2;
  logic inv_valid, inv_ready;
  inv_meta_t inv_meta;
  logic [FE-1:0] inv_value;
  logic pair_valid, pair_ready;
  pair_meta_t pair_meta;
  logic [FE-1:0] pair_x, pair_y;
  logic batch_free_valid;
  logic [BATCH_ID_BITS-1:0] batch_free_id;

  // Observation point for the testbench: end of a pass's accumulation.
  logic accum_done;
  logic ingest_fail, sched_fail, finv_fail, padd_fail;

  // SINGLE INVERSIONS
  logic sinv_req_valid, sinv_req_ready;
  logic [FE-1:0] sinv_req_value;
  logic sinv_rsp_valid, sinv_rsp_zero;
  logic [FE-1:0] sinv_rsp_value;

  logic ecc_corrected, ecc_uncorrectable;

  // WINDOW RESULTS
  logic win_done;
  win_status_e win_status;
  logic [FE-1:0] result_x, result_y;
  logic result_inf;

  // COUNTERS AND SCRUB CONTROL
  stat_evt_t stat_evt;
  logic scrub_enable;
  logic [31:0] scrub_interval;

  // MULTIPLIER CLIENTS
  logic [FMUL_CLIENTS-1:0] mul_req_valid, mul_req_ready, mul_res_valid;
  fmul_ctrl_t [FMUL_CLIENTS-1:0] mul_req_ctrl;
  logic [FMUL_CLIENTS-1:0][FE-1:0] mul_req_a, mul_req_b, mul_req_c, mul_req_d;
  logic [FMUL_TAG_BITS-1:0] mul_res_tag;
  logic [FE-1:0] mul_res_data;

  // HOST INTERFACE
  gv_host #(
      .FIELD_BITS (FIELD_BITS),
      .SCALAR_BITS(SCALAR_BITS),
      .WINDOW_BITS(WINDOW_BITS),
      .BATCH_MAX  (BATCH_MAX)
  ) u_host (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .s_axil_awvalid_i   (s_axil_awvalid_i),
      .s_axil_awready_o   (s_axil_awready_o),
      .s_axil_awaddr_i    (s_axil_awaddr_i),
      .s_axil_awprot_i    (s_axil_awprot_i),
      .s_axil_wvalid_i    (s_axil_wvalid_i),
      .s_axil_wready_o    (s_axil_wready_o),
      .s_axil_wdata_i     (s_axil_wdata_i),
      .s_axil_wstrb_i     (s_axil_wstrb_i),
      .s_axil_bvalid_o    (s_axil_bvalid_o),
      .s_axil_bready_i    (s_axil_bready_i),
      .s_axil_bresp_o     (s_axil_bresp_o),
      .s_axil_arvalid_i   (s_axil_arvalid_i),
      .s_axil_arready_o   (s_axil_arready_o),
      .s_axil_araddr_i    (s_axil_araddr_i),
      .s_axil_arprot_i    (s_axil_arprot_i),
      .s_axil_rvalid_o    (s_axil_rvalid_o),
      .s_axil_rready_i    (s_axil_rready_i),
      .s_axil_rdata_o     (s_axil_rdata_o),
      .s_axil_rresp_o     (s_axil_rresp_o),
      .m_axi_awvalid_o    (m_axi_awvalid_o),
      .m_axi_awready_i    (m_axi_awready_i),
      .m_axi_awid_o       (m_axi_awid_o),
      .m_axi_awaddr_o     (m_axi_awaddr_o),
      .m_axi_awlen_o      (m_axi_awlen_o),
      .m_axi_awsize_o     (m_axi_awsize_o),
      .m_axi_awburst_o    (m_axi_awburst_o),
      .m_axi_awcache_o    (m_axi_awcache_o),
      .m_axi_awprot_o     (m_axi_awprot_o),
      .m_axi_wvalid_o     (m_axi_wvalid_o),
      .m_axi_wready_i     (m_axi_wready_i),
      .m_axi_wdata_o      (m_axi_wdata_o),
      .m_axi_wstrb_o      (m_axi_wstrb_o),
      .m_axi_wlast_o      (m_axi_wlast_o),
      .m_axi_bvalid_i     (m_axi_bvalid_i),
      .m_axi_bready_o     (m_axi_bready_o),
      .m_axi_bid_i        (m_axi_bid_i),
      .m_axi_bresp_i      (m_axi_bresp_i),
      .m_axi_arvalid_o    (m_axi_arvalid_o),
      .m_axi_arready_i    (m_axi_arready_i),
      .m_axi_arid_o       (m_axi_arid_o),
      .m_axi_araddr_o     (m_axi_araddr_o),
      .m_axi_arlen_o      (m_axi_arlen_o),
      .m_axi_arsize_o     (m_axi_arsize_o),
      .m_axi_arburst_o    (m_axi_arburst_o),
      .m_axi_arcache_o    (m_axi_arcache_o),
      .m_axi_arprot_o     (m_axi_arprot_o),
      .m_axi_rvalid_i     (m_axi_rvalid_i),
      .m_axi_rready_o     (m_axi_rready_o),
      .m_axi_rid_i        (m_axi_rid_i),
      .m_axi_rdata_i      (m_axi_rdata_i),
      .m_axi_rresp_i      (m_axi_rresp_i),
      .m_axi_rlast_i      (m_axi_rlast_i),
      .irq_o              (irq_o),
      .pass_start_o       (pass_start),
      .pass_cfg_o         (pass_cfg),
      .flush_o            (flush),
      .ingest_idle_i      (ingest_idle),
      .recode_idle_i      (recode_idle),
      .sched_idle_i       (sched_idle),
      .fmul_idle_i        (fmul_idle),
      .finv_idle_i        (finv_idle),
      .padd_idle_i        (padd_idle),
      .reduce_idle_i      (reduce_idle),
      .ing_rd_req_valid_i (ing_rd_req_valid),
      .ing_rd_req_ready_o (ing_rd_req_ready),
      .ing_rd_req_i       (ing_rd_req),
      .ing_rd_beat_valid_o(ing_rd_beat_valid),
      .ing_rd_beat_o      (ing_rd_beat),
      .bad_valid_i        (bad_valid),
      .bad_reason_i       (bad_reason),
      .bad_index_i        (bad_index),
      .win_done_i         (win_done),
      .win_status_i       (win_status),
      .result_x_i         (result_x),
      .result_y_i         (result_y),
      .result_inf_i       (result_inf),
      .total_changed_i    (total_changed),
      .sched_fail_i       (sched_fail),
      .finv_fail_i        (finv_fail),
      .padd_fail_i        (padd_fail),
      .stat_evt_i         (stat_evt),
      .scrub_enable_o     (scrub_enable),
      .scrub_interval_o   (scrub_interval)
  );

  // POINT AND SCALAR FETCH
  gv_ingest #(
      .FIELD_BITS (FIELD_BITS),
      .SCALAR_BITS(SCALAR_BITS),
      .P_MOD      (P_MOD),
      .B_MONT     (B_MONT),
      .R_ORDER    (R_ORDER)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .pass_start_i   (pass_start),
      .pass_cfg_i     (pass_cfg),
      .rd_req_valid_o (ing_rd_req_valid),
      .rd_req_ready_i (ing_rd_req_ready),
      .rd_req_o       (ing_rd_req),
      .rd_beat_valid_i(ing_rd_beat_valid),
      .rd_beat_i      (ing_rd_beat),
      .elem_valid_o   (elem_valid),
      .elem_ready_i   (elem_ready),
      .elem_meta_o    (elem_meta),
      .elem_x_o       (elem_x),
      .elem_y_o       (elem_y),
      .elem_scalar_o  (elem_scalar),
      .bad_valid_o    (bad_valid),
      .bad_reason_o   (bad_reason),
      .bad_index_o    (bad_index),
      .mul_req_valid_o(mul_req_valid[FC_INGEST]),
      .mul_req_ready_i(mul_req_ready[FC_INGEST]),
      .mul_req_ctrl_o (mul_req_ctrl[FC_INGEST]),
      .mul_req_a_o    (mul_req_a[FC_INGEST]),
      .mul_req_b_o    (mul_req_b[FC_INGEST]),
      .mul_req_c_o    (mul_req_c[FC_INGEST]),
      .mul_req_d_o    (mul_req_d[FC_INGEST]),
      .mul_res_valid_i(mul_res_valid[FC_INGEST]),
      .mul_res_tag_i  (mul_res_tag),
      .mul_res_data_i (mul_res_data),
      .curve_recheck_o(curve_recheck),
      .win_fail_o     (ingest_fail),
      .idle_o         (ingest_idle)
  );

  // SIGNED-DIGIT RECODING
  gv_recode #(
      .FIELD_BITS (FIELD_BITS),
      .SCALAR_BITS(SCALAR_BITS),
      .WINDOW_BITS(WINDOW_BITS),
      .P_MOD      (P_MOD)
  ) u_recode (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .flush_i      (flush),
      .pass_start_i (pass_start),
      .pass_cfg_i   (pass_cfg),
      .elem_valid_i (elem_valid),
      .elem_ready_o (elem_ready),
      .elem_meta_i  (elem_meta),
      .elem_x_i     (elem_x),
      .elem_y_i     (elem_y),
      .elem_scalar_i(elem_scalar),
      .pt_valid_o   (pt_valid),
      .pt_ready_i   (pt_ready),
      .pt_meta_o    (pt_meta),
      .pt_x_o       (pt_x),
      .pt_y_o       (pt_y),
      .input_done_o (input_done),
      .idle_o       (recode_idle)
  );

  // BUCKET SCHEDULER
  gv_sched #(
      .FIELD_BITS (FIELD_BITS),
      .WINDOW_BITS(WINDOW_BITS),
      .BATCH_MAX  (BATCH_MAX),
      .P_MOD      (P_MOD),
      .STORE_DEPTH(SCHED_STORE_DEPTH)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .pass_start_i      (pass_start),
      .pt_valid_i        (pt_valid),
      .pt_ready_o        (pt_ready),
      .pt_meta_i         (pt_meta),
      .pt_x_i            (pt_x),
      .pt_y_i            (pt_y),
      .input_done_i      (input_done),
      .brd_valid_o       (brd_valid),
      .brd_ready_i       (brd_ready),
      .brd_bucket_o      (brd_bucket),
      .brd_rsp_valid_i   (brd_rsp_valid),
      .brd_rsp_status_i  (brd_rsp_status),
      .brd_rsp_x_i       (brd_rsp_x),
      .brd_rsp_y_i       (brd_rsp_y),
      .bwr_valid_o       (swr_valid),
      .bwr_ready_i       (swr_ready),
      .bwr_op_o          (swr_op),
      .bwr_bucket_o      (swr_bucket),
      .bwr_x_o           (swr_x),
      .bwr_y_o           (swr_y),
      .landed_valid_i    (landed_valid),
      .landed_bucket_i   (landed_bucket),
      .den_valid_o       (den_valid),
      .den_ready_i       (den_ready),
      .den_meta_o        (den_meta),
      .den_value_o       (den_value),
      .inv_idle_i        (inv_idle),
      .op_valid_o        (op_valid),
      .op_ready_i        (op_ready),
      .op_meta_o         (op_meta),
      .op_x1_o           (op_x1),
      .op_y1_o           (op_y1),
      .op_x2_o           (op_x2),
      .op_y2_o           (op_y2),
      .pair_valid_i      (pair_valid),
      .pair_ready_o      (pair_ready),
      .pair_meta_i       (pair_meta),
      .pair_x_i          (pair_x),
      .pair_y_i          (pair_y),
      .batch_free_valid_i(batch_free_valid),
      .batch_free_id_i   (batch_free_id),
      .accum_done_o      (accum_done),
      .win_fail_o        (sched_fail),
      .idle_o            (sched_idle)
  );

  // SHARED MULTIPLIER
  gv_fmul #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (P_NINV)
  ) u_fmul (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .req_valid_i(mul_req_valid),
      .req_ready_o(mul_req_ready),
      .req_ctrl_i (mul_req_ctrl),
      .req_a_i    (mul_req_a),
      .req_b_i    (mul_req_b),
      .req_c_i    (mul_req_c),
      .req_d_i    (mul_req_d),
      .res_valid_o(mul_res_valid),
      .res_tag_o  (mul_res_tag),
      .res_data_o (mul_res_data),
      .idle_o     (fmul_idle)
  );

  // BATCH INVERSION
  gv_finv #(
      .FIELD_BITS(FIELD_BITS),
      .BATCH_MAX (BATCH_MAX),
      .P_MOD     (P_MOD),
      .MONT_ONE  (MONT_ONE),
      .MONT_R3   (MONT_R3)
  ) u_finv (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .pass_start_i    (pass_start),
      .den_valid_i     (den_valid),
      .den_ready_o     (den_ready),
      .den_meta_i      (den_meta),
      .den_value_i     (den_value),
      .inv_valid_o     (inv_valid),
      .inv_ready_i     (inv_ready),
      .inv_meta_o      (inv_meta),
      .inv_value_o     (inv_value),
      .inv_idle_o      (inv_idle),
      .sinv_req_valid_i(sinv_req_valid),
      .sinv_req_ready_o(sinv_req_ready),
      .sinv_req_value_i(sinv_req_value),
      .sinv_rsp_valid_o(sinv_rsp_valid),
      .sinv_rsp_value_o(sinv_rsp_value),
      .sinv_rsp_zero_o (sinv_rsp_zero),
      .mulb_req_valid_o(mul_req_valid[FC_FINV_BACK]),
      .mulb_req_ready_i(mul_req_ready[FC_FINV_BACK]),
      .mulb_req_ctrl_o (mul_req_ctrl[FC_FINV_BACK]),
      .mulb_req_a_o    (mul_req_a[FC_FINV_BACK]),
      .mulb_req_b_o    (mul_req_b[FC_FINV_BACK]),
      .mulb_req_c_o    (mul_req_c[FC_FINV_BACK]),
      .mulb_req_d_o    (mul_req_d[FC_FINV_BACK]),
      .mulb_res_valid_i(mul_res_valid[FC_FINV_BACK]),
      .mulf_req_valid_o(mul_req_valid[FC_FINV_FWD]),
      .mulf_req_ready_i(mul_req_ready[FC_FINV_FWD]),
      .mulf_req_ctrl_o (mul_req_ctrl[FC_FINV_FWD]),
      .mulf_req_a_o    (mul_req_a[FC_FINV_FWD]),
      .mulf_req_b_o    (mul_req_b[FC_FINV_FWD]),
      .mulf_req_c_o    (mul_req_c[FC_FINV_FWD]),
      .mulf_req_d_o    (mul_req_d[FC_FINV_FWD]),
      .mulf_res_valid_i(mul_res_valid[FC_FINV_FWD]),
      .mul_res_tag_i   (mul_res_tag),
      .mul_res_data_i  (mul_res_data),
      .win_fail_o      (finv_fail),
      .idle_o          (finv_idle)
  );

  // AFFINE ADDITIONS
  gv_padd #(
      .FIELD_BITS(FIELD_BITS),
      .BATCH_MAX (BATCH_MAX),
      .P_MOD     (P_MOD)
  ) u_padd (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .flush_i           (flush),
      .pass_start_i      (pass_start),
      .op_valid_i        (op_valid),
      .op_ready_o        (op_ready),
      .op_meta_i         (op_meta),
      .op_x1_i           (op_x1),
      .op_y1_i           (op_y1),
      .op_x2_i           (op_x2),
      .op_y2_i           (op_y2),
      .inv_valid_i       (inv_valid),
      .inv_ready_o       (inv_ready),
      .inv_meta_i        (inv_meta),
      .inv_value_i       (inv_value),
      .mul_req_valid_o   (mul_req_valid[FC_PADD]),
      .mul_req_ready_i   (mul_req_ready[FC_PADD]),
      .mul_req_ctrl_o    (mul_req_ctrl[FC_PADD]),
      .mul_req_a_o       (mul_req_a[FC_PADD]),
      .mul_req_b_o       (mul_req_b[FC_PADD]),
      .mul_req_c_o       (mul_req_c[FC_PADD]),
      .mul_req_d_o       (mul_req_d[FC_PADD]),
      .mul_res_valid_i   (mul_res_valid[FC_PADD]),
      .mul_res_tag_i     (mul_res_tag),
      .mul_res_data_i    (mul_res_data),
      .bwr_valid_o       (pwr_valid),
      .bwr_ready_i       (pwr_ready),
      .bwr_bucket_o      (pwr_bucket),
      .bwr_x_o           (pwr_x),
      .bwr_y_o           (pwr_y),
      .pair_valid_o      (pair_valid),
      .pair_ready_i      (pair_ready),
      .pair_meta_o       (pair_meta),
      .pair_x_o          (pair_x),
      .pair_y_o          (pair_y),
      .batch_free_valid_o(batch_free_valid),
      .batch_free_id_o   (batch_free_id),
      .win_fail_o        (padd_fail),
      .idle_o            (padd_idle)
  );

  // BUCKET MEMORY AND REDUCTION
  gv_reduce #(
      .FIELD_BITS (FIELD_BITS),
      .WINDOW_BITS(WINDOW_BITS),
      .P_MOD      (P_MOD),
      .MONT_ONE   (MONT_ONE),
      .B_MONT     (B_MONT),
      .B3_MONT    (B3_MONT)
  ) u_reduce (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .pass_start_i       (pass_start),
      .pass_cfg_i         (pass_cfg),
      .brd_valid_i        (brd_valid),
      .brd_ready_o        (brd_ready),
      .brd_bucket_i       (brd_bucket),
      .brd_rsp_valid_o    (brd_rsp_valid),
      .brd_rsp_status_o   (brd_rsp_status),
      .brd_rsp_x_o        (brd_rsp_x),
      .brd_rsp_y_o        (brd_rsp_y),
      .swr_valid_i        (swr_valid),
      .swr_ready_o        (swr_ready),
      .swr_op_i           (swr_op),
      .swr_bucket_i       (swr_bucket),
      .swr_x_i            (swr_x),
      .swr_y_i            (swr_y),
      .pwr_valid_i        (pwr_valid),
      .pwr_ready_o        (pwr_ready),
      .pwr_bucket_i       (pwr_bucket),
      .pwr_x_i            (pwr_x),
      .pwr_y_i            (pwr_y),
      .landed_valid_o     (landed_valid),
      .landed_bucket_o    (landed_bucket),
      .accum_done_i       (accum_done),
      .ingest_fail_i      (ingest_fail),
      .sched_fail_i       (sched_fail),
      .finv_fail_i        (finv_fail),
      .padd_fail_i        (padd_fail),
      .mul_req_valid_o    (mul_req_valid[FC_REDUCE]),
      .mul_req_ready_i    (mul_req_ready[FC_REDUCE]),
      .mul_req_ctrl_o     (mul_req_ctrl[FC_REDUCE]),
      .mul_req_a_o        (mul_req_a[FC_REDUCE]),
      .mul_req_b_o        (mul_req_b[FC_REDUCE]),
      .mul_req_c_o        (mul_req_c[FC_REDUCE]),
      .mul_req_d_o        (mul_req_d[FC_REDUCE]),
      .mul_res_valid_i    (mul_res_valid[FC_REDUCE]),
      .mul_res_tag_i      (mul_res_tag),
      .mul_res_data_i     (mul_res_data),
      .sinv_req_valid_o   (sinv_req_valid),
      .sinv_req_ready_i   (sinv_req_ready),
      .sinv_req_value_o   (sinv_req_value),
      .sinv_rsp_valid_i   (sinv_rsp_valid),
      .sinv_rsp_value_i   (sinv_rsp_value),
      .sinv_rsp_zero_i    (sinv_rsp_zero),
      .scrub_enable_i     (scrub_enable),
      .scrub_interval_i   (scrub_interval),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .win_done_o         (win_done),
      .win_status_o       (win_status),
      .result_x_o         (result_x),
      .result_y_o         (result_y),
      .result_inf_o       (result_inf),
      .total_changed_o    (total_changed),
      .idle_o             (reduce_idle)
  );

  // EVENT COUNTS
  always_comb begin
    stat_evt = '0;
    stat_evt.ecc_corrected = ecc_corrected;
    stat_evt.ecc_uncorrectable = ecc_uncorrectable;
    stat_evt.curve_recheck = curve_recheck;
    stat_evt.bucket_add = pt_valid && pt_ready;
    stat_evt.batch_inverted = den_valid && den_ready && (den_meta.kind == DEN_CLOSE);
    stat_evt.mul_slot = |(mul_req_valid & mul_req_ready);
  end

endmodule
