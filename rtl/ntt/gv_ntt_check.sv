// Weighted checksums of a transform pass on both sides of the core, compared at its end.
module gv_ntt_check
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // PASS CONTROL
    input  logic      start_i,
    input  pass_cfg_t cfg_i,
    input  logic      flush_i,
    output logic      idle_o,
    output logic      done_o,

    // TAPS
    input logic                  in_valid_i,
    input logic                  in_empty_i,
    input logic [FIELD_BITS-1:0] in_data_i,
    input logic                  out_valid_i,
    input logic                  out_empty_i,
    input logic [FIELD_BITS-1:0] out_data_i,

    // TABLE PORT
    input  logic                        tbl_we_i,
    input  table_ref_t                  tbl_wref_i,
    input  logic       [FIELD_BITS-1:0] tbl_wdata_i,
    input  logic                        tbl_re_i,
    input  table_ref_t                  tbl_rref_i,
    output logic                        tbl_rvalid_o,
    output logic       [FIELD_BITS-1:0] tbl_rdata_o,
    output logic                        tbl_rcorrected_o,
    output logic                        tbl_rlost_o,

    // ERRORS
    output pass_err_t err_o,
    output logic      ecc_corrected_o
);

  import gv_ntt_field_pkg::*;

  `include "gv_assert.svh"

  localparam int MUL_LATENCY = mont_latency(FIELD_BITS);
  localparam int MONT_BITS = gv_pkg::container_bits(FIELD_BITS);
  localparam int CONST_BITS = 256;
  localparam logic [CONST_BITS-1:0] P_WIDE = field_p(FIELD_BITS);
  localparam logic [FIELD_BITS-1:0] P_MOD = FIELD_BITS'(P_WIDE);
  localparam logic [63:0] P_NINV = field_p_ninv(FIELD_BITS);
  localparam logic [CONST_BITS-1:0] MONT_ONE = field_mont_one(FIELD_BITS);
  localparam logic [CONST_BITS-1:0] SIGMA_MONT = field_sigma_mont(FIELD_BITS);
  localparam logic [CONST_BITS-1:0] SIGMA_INV_MONT = field_sigma_inv_mont(FIELD_BITS);
  localparam int CHUNK_BITS = 64;
  localparam int CHUNKS = (FIELD_BITS + CHUNK_BITS - 1) / CHUNK_BITS;
  localparam int PAD_BITS = CHUNKS * CHUNK_BITS;

  // Stages of the output side. A lane is read at the tap and written back
  // OUT_STAGES cycles later, and its next element comes LANES elements later,
  // so LANES must cover the loop and the RAM's read-after-write distance.
  localparam int OUT_ADD_STAGE = 4;
  localparam int OUT_MUL_STAGE = OUT_ADD_STAGE + 2;
  localparam int OUT_STAGES = OUT_MUL_STAGE + MUL_LATENCY;
  localparam int LANE_LOOP = OUT_STAGES + 2;
  localparam int LANE_BITS = $clog2(LANE_LOOP);
  localparam int LANES = 1 << LANE_BITS;

  // CHECK CONSTANTS
  // Powers of sigma in Montgomery form, made at elaboration by a word-serial
  // Montgomery product on the package constants.
  function automatic logic [CONST_BITS-1:0] const_mont(input logic [CONST_BITS-1:0] a,
                                                       input logic [CONST_BITS-1:0] b);
    logic [3*CONST_BITS-1:0] t;
    logic [63:0] m;
    t = (3 * CONST_BITS)'(a) * (3 * CONST_BITS)'(b);
    for (int word = 0; word < MONT_BITS / 64; word++) begin
      m = t[63:0] * P_NINV;
      t = (t + (3 * CONST_BITS)'(m) * (3 * CONST_BITS)'(P_WIDE)) >> 64;
    end
    if (t >= (3 * CONST_BITS)'(P_WIDE)) t = t - (3 * CONST_BITS)'(P_WIDE);
    return t[CONST_BITS-1:0];
  endfunction

  // Both tables have an entry for every index value, so no select passes
  // their end. Entries past the last used one are zero.
  localparam int POWER_ENTRIES = 2 * LANES;
  localparam int RESTART_ENTRIES = 1 << LOG_BITS;

  typedef logic [POWER_ENTRIES-1:0][FIELD_BITS-1:0] power_table_t;
  typedef logic [RESTART_ENTRIES-1:0][FIELD_BITS-1:0] restart_table_t;

  // sigma^j for j = 0 .. LANES
  function automatic power_table_t sigma_powers();
    power_table_t powers;
    logic [CONST_BITS-1:0] value;
    value = MONT_ONE;
    for (int j = 0; j < POWER_ENTRIES; j++) begin
      powers[j] = (j <= LANES) ? FIELD_BITS'(value) : '0;
      value = const_mont(value, SIGMA_MONT);
    end
    return powers;
  endfunction

  // sigma^(LANES - M) for rows of M > LANES, one otherwise
  function automatic restart_table_t restart_factors();
    restart_table_t factors;
    logic [CONST_BITS-1:0] inverse_power, lane_power;
    inverse_power = SIGMA_INV_MONT;
    lane_power = SIGMA_MONT;
    for (int j = 0; j < LANE_BITS; j++) lane_power = const_mont(lane_power, lane_power);
    for (int log_m = 0; log_m < RESTART_ENTRIES; log_m++) begin
      if (log_m > SUB_LOG_MAX) factors[log_m] = '0;
      else if ((1 << log_m) > LANES)
        factors[log_m] = FIELD_BITS'(const_mont(inverse_power, lane_power));
      else factors[log_m] = FIELD_BITS'(MONT_ONE);
      inverse_power = const_mont(inverse_power, inverse_power);
    end
    return factors;
  endfunction

  localparam power_table_t SIGMA_POW = sigma_powers();
  localparam restart_table_t RESTART = restart_factors();

  // PASS SETTINGS
  logic [COUNT_BITS-1:0] count_q;
  logic [SUB_LOG_MAX-1:0] k_mask_q, tail_mask_q;
  logic [LANE_BITS-1:0] end_mask_q;
  logic [FIELD_BITS-1:0] restart_q;
  logic region_q;
  logic transform_start;

  assign transform_start = start_i && !cfg_i.transpose;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      k_mask_q    <= '0;
      tail_mask_q <= '0;
      end_mask_q  <= '0;
      region_q    <= 1'b0;
    end else if (transform_start) begin
      count_q <= cfg_i.count;
      k_mask_q <= SUB_LOG_MAX'((32'd1 << cfg_i.log_m) - 32'd1);
      tail_mask_q <= SUB_LOG_MAX'(((32'd1 << cfg_i.log_m) - 32'd1) & ~(32'(LANES) - 32'd1));
      end_mask_q  <= (int'(cfg_i.log_m) < LANE_BITS) ?
          LANE_BITS'((32'd1 << cfg_i.log_m) - 32'd1) : '1;
      region_q <= cfg_i.weight_region;
    end
  end

  always_ff @(posedge clk_i) begin
    if (transform_start) begin
      restart_q <= RESTART[cfg_i.log_m];
    end
  end

  // CONTROL
  typedef enum logic [3:0] {
    CK_IDLE,
    CK_RUN,      // taking elements at both taps
    CK_DRAIN,    // last products on their way
    CK_COMBINE,  // lanes weighted into the total
    CK_SETTLE,
    CK_FOLD0,
    CK_FOLD1,
    CK_TOTAL,
    CK_VERDICT,
    CK_DONE
  } check_state_e;

  check_state_e state_q;
  logic [COUNT_BITS-1:0] in_count_q, out_count_q;
  logic [LANE_BITS-1:0] combine_lane_q;
  logic [ OUT_STAGES:1] out_elem_q;
  logic in_take, out_take, combine_issue, combine_last;
  logic in_busy;
  logic step_q;

  logic in_open_q, out_open_q;

  assign in_take = in_valid_i && !in_empty_i && in_open_q;
  assign out_take = out_valid_i && !out_empty_i && out_open_q;
  assign combine_issue = (state_q == CK_COMBINE);
  assign combine_last = (combine_lane_q == LANE_BITS'(LANES - 1)) ||
      (COUNT_BITS'(combine_lane_q) == count_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CK_IDLE;
      in_count_q     <= '0;
      out_count_q    <= '0;
      combine_lane_q <= '0;
      step_q         <= 1'b0;
    end else if (flush_i) begin
      state_q        <= CK_IDLE;
      in_count_q     <= '0;
      out_count_q    <= '0;
      combine_lane_q <= '0;
      step_q         <= 1'b0;
    end else if (start_i) begin
      state_q        <= cfg_i.transpose ? CK_IDLE : CK_RUN;
      in_count_q     <= '0;
      out_count_q    <= '0;
      combine_lane_q <= '0;
      step_q         <= 1'b0;
    end else begin
      if (in_take) in_count_q <= in_count_q + 1'b1;
      if (out_take) out_count_q <= out_count_q + 1'b1;
      case (state_q)
        CK_RUN: begin
          if (!in_open_q && !out_open_q) state_q <= CK_DRAIN;
        end
        CK_DRAIN: begin
          if (!in_busy && (out_elem_q == '0)) state_q <= CK_COMBINE;
        end
        CK_COMBINE: begin
          combine_lane_q <= combine_lane_q + 1'b1;
          if (combine_last) state_q <= CK_SETTLE;
        end
        CK_SETTLE: begin
          if (out_elem_q == '0) state_q <= CK_FOLD0;
        end
        CK_FOLD0: state_q <= CK_FOLD1;
        CK_FOLD1: state_q <= CK_TOTAL;
        CK_TOTAL: begin
          step_q <= !step_q;
          if (step_q) state_q <= CK_VERDICT;
        end
        CK_VERDICT: state_q <= CK_DONE;
        default: ;
      endcase
    end
  end

  // A side stays open until it has taken count elements, so the RAM enables
  // see a flag and not the count compare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q  <= 1'b0;
      out_open_q <= 1'b0;
    end else if (flush_i) begin
      in_open_q  <= 1'b0;
      out_open_q <= 1'b0;
    end else if (start_i) begin
      in_open_q  <= !cfg_i.transpose;
      out_open_q <= !cfg_i.transpose;
    end else begin
      if (in_take) in_open_q <= (in_count_q + 1'b1 != count_q);
      if (out_take) out_open_q <= (out_count_q + 1'b1 != count_q);
    end
  end

  assign done_o = (state_q == CK_DONE);

  // INPUT SIDE
  logic [SUB_LOG_MAX-1:0] in_index;
  logic in_product_valid, weight_corrected, weight_lost;
  logic [FIELD_BITS-1:0] in_product;

  assign in_index = in_count_q[SUB_LOG_MAX-1:0] & k_mask_q;

  gv_ntt_check_weight #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_weight (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .take_i          (in_take),
      .region_i        (region_q),
      .index_i         (in_index),
      .data_i          (in_data_i),
      .busy_o          (in_busy),
      .product_valid_o (in_product_valid),
      .product_o       (in_product),
      .tbl_we_i        (tbl_we_i),
      .tbl_wref_i      (tbl_wref_i),
      .tbl_wdata_i     (tbl_wdata_i),
      .tbl_re_i        (tbl_re_i),
      .tbl_rref_i      (tbl_rref_i),
      .tbl_rvalid_o    (tbl_rvalid_o),
      .tbl_rdata_o     (tbl_rdata_o),
      .tbl_rcorrected_o(tbl_rcorrected_o),
      .tbl_rlost_o     (tbl_rlost_o),
      .corrected_o     (weight_corrected),
      .lost_o          (weight_lost)
  );

  // OUTPUT SIDE
  // Element g joins lane g mod LANES: the lane is read, y is added and the
  // sum is multiplied by the ratio of the weight of g to that of the lane's
  // next element (sigma^LANES, or RESTART across a row end, or one after the
  // lane's last element), then written back. At the end each lane is
  // weighted by sigma^(~lane mod min(M, LANES)) and taken from the total.
  typedef struct packed {
    logic               restart;  // RESTART, else SIGMA_POW[power]
    logic [LANE_BITS:0] power;
  } factor_sel_t;

  logic [LANE_BITS-1:0] out_lane, lane_raddr;
  logic [SUB_LOG_MAX-1:0] out_index;
  logic out_first, out_last, out_tail;
  factor_sel_t loop_sel, combine_sel;
  logic [COUNT_BITS:0] out_reach;

  assign out_lane  = out_count_q[LANE_BITS-1:0];
  assign out_index = out_count_q[SUB_LOG_MAX-1:0];
  assign out_first = (out_count_q < COUNT_BITS'(LANES));
  assign out_reach = (COUNT_BITS + 1)'(out_count_q) + (COUNT_BITS + 1)'(LANES);
  assign out_last  = (out_reach >= (COUNT_BITS + 1)'(count_q));
  assign out_tail  = &(out_index | ~tail_mask_q);

  always_comb begin
    loop_sel.restart = !out_last && out_tail;
    loop_sel.power = out_last ? '0 : (LANE_BITS + 1)'(LANES);
    combine_sel.restart = 1'b0;
    combine_sel.power = {1'b0, ~combine_lane_q & end_mask_q};
  end

  logic [OUT_STAGES:1] out_combine_q;
  logic [OUT_STAGES:1][LANE_BITS-1:0] out_lane_q;
  logic [OUT_ADD_STAGE-1:1] out_first_q;
  factor_sel_t [OUT_MUL_STAGE-1:1] out_sel_q;
  logic [OUT_ADD_STAGE-1:1][FIELD_BITS-1:0] y_q;
  logic lane_rvalid, lane_corrected, lane_lost, lane_re;
  logic [FIELD_BITS-1:0] lane_rdata, lane_value_q, y_add_q;

  assign lane_re = (out_take && !out_first) || combine_issue;
  assign lane_raddr = combine_issue ? combine_lane_q : out_lane;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_elem_q    <= '0;
      out_combine_q <= '0;
    end else if (flush_i) begin
      out_elem_q    <= '0;
      out_combine_q <= '0;
    end else begin
      out_elem_q    <= {out_elem_q[OUT_STAGES-1:1], out_take || combine_issue};
      out_combine_q <= {out_combine_q[OUT_STAGES-1:1], combine_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    out_lane_q  <= {out_lane_q[OUT_STAGES-1:1], lane_raddr};
    out_first_q <= {out_first_q[OUT_ADD_STAGE-2:1], out_first && !combine_issue};
    out_sel_q   <= {out_sel_q[OUT_MUL_STAGE-2:1], combine_issue ? combine_sel : loop_sel};
    y_q         <= {y_q[OUT_ADD_STAGE-2:1], combine_issue ? '0 : out_data_i};
    if (out_elem_q[OUT_ADD_STAGE-1]) begin
      lane_value_q <= out_first_q[OUT_ADD_STAGE-1] ? '0 : lane_rdata;
      y_add_q      <= y_q[OUT_ADD_STAGE-1];
    end
  end

  // lane sum
  logic lane_sum_valid, unused_sum_tag;
  logic [FIELD_BITS-1:0] lane_sum, factor_q;

  gv_modadd #(
      .WIDTH  (FIELD_BITS),
      .MODULUS(P_MOD)
  ) u_add_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_elem_q[OUT_ADD_STAGE]),
      .sub_i      (1'b0),
      .a_i        (lane_value_q),
      .b_i        (y_add_q),
      .tag_i      (1'b0),
      .out_valid_o(lane_sum_valid),
      .sum_o      (lane_sum),
      .tag_o      (unused_sum_tag)
  );

  always_ff @(posedge clk_i) begin
    factor_q <= out_sel_q[OUT_MUL_STAGE-1].restart ? restart_q :
        SIGMA_POW[out_sel_q[OUT_MUL_STAGE-1].power];
  end

  // lane product
  logic lane_product_valid, unused_lane_tag;
  logic [FIELD_BITS-1:0] lane_product;

  gv_mont_mul #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (P_NINV),
      .TAG_BITS  (1)
  ) u_mul_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_elem_q[OUT_MUL_STAGE]),
      .a_i        (lane_sum),
      .b_i        (factor_q),
      .tag_i      (1'b0),
      .out_valid_o(lane_product_valid),
      .product_o  (lane_product),
      .tag_o      (unused_lane_tag)
  );

  logic lane_we, combine_product_valid;

  assign lane_we = out_elem_q[OUT_STAGES] && !out_combine_q[OUT_STAGES];
  assign combine_product_valid = out_elem_q[OUT_STAGES] && out_combine_q[OUT_STAGES];

  gv_ecc_ram #(
      .DATA_BITS(FIELD_BITS),
      .DEPTH    (LANES)
  ) u_ram_lane (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .we_i           (lane_we),
      .waddr_i        (out_lane_q[OUT_STAGES]),
      .wdata_i        (lane_product),
      .re_i           (lane_re),
      .raddr_i        (lane_raddr),
      .rvalid_o       (lane_rvalid),
      .rdata_o        (lane_rdata),
      .corrected_o    (lane_corrected),
      .uncorrectable_o(lane_lost)
  );

  // TOTAL
  // The input products are added and the weighted lanes subtracted in a ring
  // of two partial sums that circulate through one adder, so a correct pass
  // leaves zero. At the end one partial is folded into the other.
  logic ring_run, ring_fresh_q, ring_fresh2_q, ring_valid, unused_ring_tag;
  logic [FIELD_BITS-1:0] ring_sum, ring_current, ring_a, ring_b, fold_q;
  logic ring_sub;

  assign ring_run = (state_q inside {CK_RUN, CK_DRAIN, CK_COMBINE, CK_SETTLE, CK_FOLD0, CK_FOLD1});
  assign ring_current = (ring_fresh2_q || !ring_valid) ? '0 : ring_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_fresh_q  <= 1'b1;
      ring_fresh2_q <= 1'b1;
    end else begin
      ring_fresh_q  <= start_i || flush_i;
      ring_fresh2_q <= ring_fresh_q || start_i || flush_i;
    end
  end

  always_comb begin
    ring_a   = ring_current;
    ring_b   = '0;
    ring_sub = 1'b0;
    case (state_q)
      CK_FOLD0: ring_a = '0;
      CK_FOLD1: ring_b = fold_q;
      default: begin
        if (in_product_valid) begin
          ring_b = in_product;
        end else if (combine_product_valid) begin
          ring_b   = lane_product;
          ring_sub = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CK_FOLD0) begin
      fold_q <= ring_current;
    end
  end

  // Narrower chunks leave room for the operand select ahead of the adder,
  // which closes the ring in two cycles.
  gv_modadd #(
      .WIDTH     (FIELD_BITS),
      .MODULUS   (P_MOD),
      .CHUNK_BITS(32)
  ) u_add_total (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ring_run),
      .sub_i      (ring_sub),
      .a_i        (ring_a),
      .b_i        (ring_b),
      .tag_i      (1'b0),
      .out_valid_o(ring_valid),
      .sum_o      (ring_sum),
      .tag_o      (unused_ring_tag)
  );

  // VERDICT
  logic [PAD_BITS-1:0] total_pad;
  logic [CHUNKS-1:0] chunk_set_q;
  logic checksum_err_q;

  assign total_pad = PAD_BITS'(ring_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_set_q    <= '0;
      checksum_err_q <= 1'b0;
    end else begin
      if ((state_q == CK_TOTAL) && step_q) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          chunk_set_q[chunk] <= |total_pad[chunk*CHUNK_BITS+:CHUNK_BITS];
        end
      end
      checksum_err_q <= (state_q == CK_VERDICT) && !flush_i && (|chunk_set_q);
    end
  end

  // ERRORS
  logic pass_corrected, pass_lost;

  assign pass_corrected = weight_corrected || lane_corrected;
  assign pass_lost = weight_lost || lane_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o <= 1'b0;
      err_o.ecc       <= 1'b0;
    end else begin
      ecc_corrected_o <= pass_corrected;
      err_o.ecc       <= pass_lost;
    end
  end

  assign err_o.checksum = checksum_err_q;
  assign err_o.scale = 1'b0;
  assign err_o.sum = 1'b0;

  // IDLE
  assign idle_o = (state_q == CK_IDLE) && !in_busy && (out_elem_q == '0);

  // UNUSED
  logic unused_signals;
  assign unused_signals = ^{
    cfg_i.id,
    cfg_i.first,
    cfg_i.src,
    cfg_i.dst,
    cfg_i.log_n,
    cfg_i.inverse,
    cfg_i.log_x,
    cfg_i.log_y,
    cfg_i.base,
    cfg_i.scale_output,
    cfg_i.exp_mode,
    cfg_i.exp_shift,
    cfg_i.w_shift,
    cfg_i.w_negate,
    lane_rvalid,
    lane_product_valid,
    lane_sum_valid,
    unused_sum_tag,
    unused_lane_tag,
    unused_ring_tag
  };

  // ASSERTIONS
  `GV_ASSERT_KNOWN(check_start_known, start_i)
  `GV_ASSERT_KNOWN(check_flush_known, flush_i)
  `GV_ASSERT_KNOWN(check_in_valid_known, in_valid_i)
  `GV_ASSERT_KNOWN(check_out_valid_known, out_valid_i)
  `GV_ASSERT_KNOWN(check_tbl_we_known, tbl_we_i)
  `GV_ASSERT_KNOWN(check_tbl_re_known, tbl_re_i)
  `GV_ASSERT_KNOWN(check_state_known, state_q)
  `GV_ASSERT(check_in_data_known, in_take |-> !$isunknown(in_data_i))
  `GV_ASSERT(check_out_data_known, out_take |-> !$isunknown(out_data_i))
  `GV_ASSERT(check_cfg_row,
             transform_start |-> ((cfg_i.log_m >= 1) && (int'(cfg_i.log_m) <= SUB_LOG_MAX)))
  `GV_ASSERT(check_cfg_count, transform_start |-> (cfg_i.count != '0))
  `GV_ASSERT(check_cfg_whole_rows,
             transform_start |-> ((32'(cfg_i.count) & ((32'd1 << cfg_i.log_m) - 32'd1)) == '0))
  `GV_ASSERT(check_cfg_region,
             (transform_start && cfg_i.weight_region) |-> (int'(cfg_i.log_m) < SUB_LOG_MAX))
  `GV_ASSERT(check_in_count, in_count_q <= count_q)
  `GV_ASSERT(check_out_count, out_count_q <= count_q)
  `GV_ASSERT(check_in_open, (state_q == CK_RUN) |-> (in_open_q == (in_count_q != count_q)))
  `GV_ASSERT(check_out_open, (state_q == CK_RUN) |-> (out_open_q == (out_count_q != count_q)))
  `GV_ASSERT(check_open_in_run, (in_open_q || out_open_q) |-> (state_q == CK_RUN))
  `GV_ASSERT(check_no_extra_input,
             ((state_q != CK_IDLE) && !start_i && in_valid_i && !in_empty_i) |-> in_take)
  `GV_ASSERT(check_no_extra_output,
             ((state_q != CK_IDLE) && !start_i && out_valid_i && !out_empty_i) |-> out_take)
  `GV_ASSERT(check_lane_sum, out_elem_q[OUT_MUL_STAGE] |-> lane_sum_valid)
  `GV_ASSERT(check_lane_product, out_elem_q[OUT_STAGES] |-> lane_product_valid)
  `GV_ASSERT(check_lane_read_data, (lane_re ##3 1'b1) |-> lane_rvalid)
  `GV_ASSERT(check_ring_one_increment, !(in_product_valid && combine_product_valid))
  `GV_ASSERT(check_combine_after_drain,
             combine_issue |-> (!in_busy && (out_elem_q == out_combine_q)))
  `GV_ASSERT(check_done_held, (done_o && !start_i && !flush_i) |=> done_o)
  `GV_ASSERT(check_verdict_at_done, err_o.checksum |-> done_o)
  `GV_COVER(check_lane_corrected, lane_corrected)
  `GV_COVER(check_lane_lost, lane_lost)

`ifdef GV_ASSERT_ON
  // LANE HAZARD
  // A lane is read only after the write of its previous element.
  logic [LANES-1:0] lane_pending_q;
  int unsigned end_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_pending_q <= '0;
      end_cycles_q   <= 0;
    end else begin
      if (flush_i) begin
        lane_pending_q <= '0;
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_take && (out_lane == LANE_BITS'(lane))) lane_pending_q[lane] <= 1'b1;
          else if (lane_we && (out_lane_q[OUT_STAGES] == LANE_BITS'(lane)))
            lane_pending_q[lane] <= 1'b0;
        end
      end
      end_cycles_q <= (state_q inside {CK_IDLE, CK_RUN, CK_DONE}) ? 0 : end_cycles_q + 1;
    end
  end

  `GV_ASSERT(check_lane_written, lane_re |-> !lane_pending_q[lane_raddr])
  `GV_ASSERT(check_end_bound, end_cycles_q <= 3 * OUT_STAGES + LANES + 16)
`endif

endmodule
