// Point and scalar fetch, landing storage, input checks and in-order element release.
module gv_ingest
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int SCALAR_BITS = 255,
    parameter logic [FIELD_BITS-1:0] P_MOD = gv_curve_pkg::BLS12_381_P[FIELD_BITS-1:0],
    parameter logic [FIELD_BITS-1:0] B_MONT = gv_curve_pkg::BLS12_381_B_MONT[FIELD_BITS-1:0],
    parameter logic [SCALAR_FIELD_BITS-1:0] R_ORDER = gv_curve_pkg::BLS12_381_ORDER
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  logic                               pass_start_i,
    input  pass_cfg_t                          pass_cfg_i,
    output logic                               rd_req_valid_o,
    input  logic                               rd_req_ready_i,
    output rd_req_t                            rd_req_o,
    input  logic                               rd_beat_valid_i,
    input  rd_beat_t                           rd_beat_i,
    output logic                               elem_valid_o,
    input  logic                               elem_ready_i,
    output elem_meta_t                         elem_meta_o,
    output logic       [       FIELD_BITS-1:0] elem_x_o,
    output logic       [       FIELD_BITS-1:0] elem_y_o,
    output logic       [SCALAR_FIELD_BITS-1:0] elem_scalar_o,
    output logic                               bad_valid_o,
    output reason_e                            bad_reason_o,
    output logic       [       INDEX_BITS-1:0] bad_index_o,
    output logic                               mul_req_valid_o,
    input  logic                               mul_req_ready_i,
    output fmul_ctrl_t                         mul_req_ctrl_o,
    output logic       [       FIELD_BITS-1:0] mul_req_a_o,
    output logic       [       FIELD_BITS-1:0] mul_req_b_o,
    output logic       [       FIELD_BITS-1:0] mul_req_c_o,
    output logic       [       FIELD_BITS-1:0] mul_req_d_o,
    input  logic                               mul_res_valid_i,
    input  logic       [    FMUL_TAG_BITS-1:0] mul_res_tag_i,
    input  logic       [       FIELD_BITS-1:0] mul_res_data_i,
    output logic                               curve_recheck_o,
    output logic                               win_fail_o,
    output logic                               idle_o
);

  `include "gv_assert.svh"

  localparam int PB = point_beats(FIELD_BITS);
  localparam int LANDING_BURSTS = 24;
  // A slot holds the scalar beat and every point beat of one element, and
  // the slot count is a whole number of groups (96 slots, 12 KB at 381 bits).
  localparam int SLOTS = GROUP_ELEMS * (LANDING_BURSTS / (1 + PB));
  localparam int LAND_COUNT_BITS = $clog2(SLOTS + 1);
  localparam int GROUP_BITS = $clog2(GROUP_ELEMS + 1);

  // FETCH
  logic [LAND_COUNT_BITS-1:0] free_slots;
  logic reserve_valid;
  logic [GROUP_BITS-1:0] reserve_count;
  logic stopped, check_stopped, curve_stop, fetch_idle;

  gv_ingest_fetch #(
      .POINT_BEATS(PB),
      .SLOTS      (SLOTS)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .stop_i         (stopped),
      .pass_start_i   (pass_start_i),
      .pass_cfg_i     (pass_cfg_i),
      .free_slots_i   (free_slots),
      .reserve_valid_o(reserve_valid),
      .reserve_count_o(reserve_count),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .burst_done_i   (rd_beat_valid_i && rd_beat_i.last),
      .idle_o         (fetch_idle)
  );

  // LANDING
  logic available, read_element, land_empty;
  logic [PB*AXI_DATA_BITS-1:0] land_point;
  logic [AXI_DATA_BITS-1:0] land_scalar;
  logic land_bus_error, land_parity_error;

  gv_ingest_land #(
      .POINT_BEATS(PB),
      .SLOTS      (SLOTS)
  ) u_land (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .reserve_valid_i(reserve_valid),
      .reserve_count_i(reserve_count),
      .free_slots_o   (free_slots),
      .beat_valid_i   (rd_beat_valid_i),
      .beat_i         (rd_beat_i),
      .available_o    (available),
      .read_i         (read_element),
      .point_o        (land_point),
      .scalar_o       (land_scalar),
      .bus_error_o    (land_bus_error),
      .parity_error_o (land_parity_error),
      .empty_o        (land_empty)
  );

  // READ-OUT
  // The read-out pipeline stalls as a whole while its output waits, and the
  // landing RAMs hold their read data while no read is issued.
  logic advance;
  logic read_valid_q;
  logic [INDEX_BITS-1:0] read_index_q, last_index_q;
  logic read_last_q;
  logic check_busy;

  logic check_valid, curve_ready;

  assign stopped = check_stopped || curve_stop;
  assign advance = !check_valid || curve_ready;
  assign read_element = advance && available && !stopped && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      read_last_q  <= 1'b0;
      last_index_q <= '0;
    end else if (flush_i) begin
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      read_last_q  <= 1'b0;
    end else begin
      if (pass_start_i) begin
        read_index_q <= '0;
        last_index_q <= INDEX_BITS'(pass_cfg_i.count - 1'b1);
      end else if (read_element) begin
        read_index_q <= read_index_q + 1'b1;
      end
      if (stopped) begin
        read_valid_q <= 1'b0;
      end else if (advance) begin
        read_valid_q <= read_element;
        read_last_q  <= (read_index_q == last_index_q);
      end
    end
  end

  logic [INDEX_BITS-1:0] stage1_index_q;

  always_ff @(posedge clk_i) begin
    if (read_element) stage1_index_q <= read_index_q;
  end

  // CHECKS
  elem_meta_t check_meta;
  logic [FIELD_BITS-1:0] check_x, check_y;
  logic [SCALAR_FIELD_BITS-1:0] check_scalar;
  logic check_bad;
  reason_e check_reason;
  logic curve_busy;
  logic check_parity_fail, curve_parity_fail;

  gv_ingest_check #(
      .FIELD_BITS (FIELD_BITS),
      .POINT_BEATS(PB),
      .P_MOD      (P_MOD),
      .R_ORDER    (R_ORDER)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .pass_start_i     (pass_start_i),
      .advance_i        (advance),
      .in_valid_i       (read_valid_q),
      .in_index_i       (stage1_index_q),
      .in_last_i        (read_last_q),
      .in_point_i       (land_point),
      .in_scalar_i      (land_scalar),
      .in_bus_error_i   (land_bus_error),
      .in_parity_error_i(land_parity_error),
      .out_valid_o      (check_valid),
      .out_meta_o       (check_meta),
      .out_x_o          (check_x),
      .out_y_o          (check_y),
      .out_scalar_o     (check_scalar),
      .out_bad_o        (check_bad),
      .out_reason_o     (check_reason),
      .parity_fail_o    (check_parity_fail),
      .busy_o           (check_busy),
      .stopped_o        (check_stopped)
  );

  // ON-CURVE CHECK AND IN-ORDER RELEASE
  gv_ingest_curve #(
      .FIELD_BITS(FIELD_BITS),
      .B_MONT    (B_MONT)
  ) u_curve (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .pass_start_i   (pass_start_i),
      .check_curve_i  (pass_cfg_i.check_curve),
      .in_valid_i     (check_valid),
      .in_ready_o     (curve_ready),
      .in_meta_i      (check_meta),
      .in_x_i         (check_x),
      .in_y_i         (check_y),
      .in_scalar_i    (check_scalar),
      .in_bad_i       (check_bad),
      .in_reason_i    (check_reason),
      .out_valid_o    (elem_valid_o),
      .out_ready_i    (elem_ready_i),
      .out_meta_o     (elem_meta_o),
      .out_x_o        (elem_x_o),
      .out_y_o        (elem_y_o),
      .out_scalar_o   (elem_scalar_o),
      .bad_valid_o    (bad_valid_o),
      .bad_reason_o   (bad_reason_o),
      .bad_index_o    (bad_index_o),
      .stop_o         (curve_stop),
      .recheck_o      (curve_recheck_o),
      .parity_fail_o  (curve_parity_fail),
      .mul_req_valid_o(mul_req_valid_o),
      .mul_req_ready_i(mul_req_ready_i),
      .mul_req_ctrl_o (mul_req_ctrl_o),
      .mul_req_a_o    (mul_req_a_o),
      .mul_req_b_o    (mul_req_b_o),
      .mul_req_c_o    (mul_req_c_o),
      .mul_req_d_o    (mul_req_d_o),
      .mul_res_valid_i(mul_res_valid_i),
      .mul_res_tag_i  (mul_res_tag_i),
      .mul_res_data_i (mul_res_data_i),
      .busy_o         (curve_busy)
  );

  logic unused_scalar_bits;
  assign unused_scalar_bits = ^SCALAR_BITS;

  // A parity error fails the window, and the retry reads the group again
  assign win_fail_o = check_parity_fail || curve_parity_fail;
  assign idle_o = fetch_idle && land_empty && !read_valid_q && !check_busy && !curve_busy;

  // ASSERTIONS
  logic [INDEX_BITS-1:0] next_out_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_out_index_q <= '0;
    end else if (flush_i || pass_start_i) begin
      next_out_index_q <= '0;
    end else if (elem_valid_o && elem_ready_i) begin
      next_out_index_q <= next_out_index_q + 1'b1;
    end
  end

  `GV_ASSERT_HANDSHAKE_WITHDRAW(ingest_elem_out, elem_valid_o, elem_ready_i, {
                                elem_meta_o, elem_x_o, elem_y_o, elem_scalar_o}, flush_i)
  `GV_ASSERT(ingest_index_order, elem_valid_o |-> (elem_meta_o.index == next_out_index_q))
  `GV_ASSERT(ingest_last_index,
             (elem_valid_o && elem_meta_o.last) |-> (elem_meta_o.index == last_index_q))
  `GV_ASSERT(ingest_count_range, pass_start_i |-> (pass_cfg_i.count <= COUNT_BITS'(MAX_COUNT)))
  `GV_ASSERT(ingest_start_idle, pass_start_i |-> idle_o)

endmodule
