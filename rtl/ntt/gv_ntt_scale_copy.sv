// One copy of the scaling stage, from the element counters to the data product.
module gv_ntt_scale_copy
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      start_i,
    input  pass_cfg_t cfg_i,
    input  logic      flush_i,
    output logic      busy_o,

    // SLOTS
    input logic in_valid_i,
    input logic in_empty_i,

    // TABLE READ
    output logic                                                          rd_valid_o,
    output factor_base_e                                                  rd_base_o,
    output logic         [    DIGITS-1:0][DIGIT_BITS-1:0]                 rd_digit_o,
    input  logic         [     BASES-1:0][    DIGITS-1:0][FIELD_BITS-1:0] word_i,
    input  logic         [FIELD_BITS-1:0]                                 x_i,

    // BUILD PRODUCTS
    input  logic                  build_valid_i,
    input  logic [FIELD_BITS-1:0] build_a_i,
    input  logic [FIELD_BITS-1:0] build_b_i,
    input  logic [           7:0] build_tag_i,
    output logic                  build_valid_o,
    output logic [FIELD_BITS-1:0] build_result_o,
    output logic [           7:0] build_tag_o,

    // RESULT
    output logic                  out_valid_o,
    output logic                  out_empty_o,
    output logic [FIELD_BITS-1:0] out_data_o
);

  import gv_ntt_field_pkg::*;

  `include "gv_assert.svh"

  localparam int LOG_MAX = 2 * SUB_LOG_MAX;
  localparam int MUL_LATENCY = mont_latency(FIELD_BITS);
  localparam logic [FIELD_BITS-1:0] P_MOD = FIELD_BITS'(field_p(FIELD_BITS));
  localparam logic [63:0] P_NINV = field_p_ninv(FIELD_BITS);
  localparam logic [FIELD_BITS-1:0] MONT_ONE = FIELD_BITS'(field_mont_one(FIELD_BITS));

  // Stages, counted in cycles from the slot at the input
  localparam int DIGIT_STAGE = 4;  // digits registered, table read issued
  localparam int WORD_STAGE = DIGIT_STAGE + 3;  // table words and delayed data
  localparam int OPERAND_STAGE = WORD_STAGE + 1;
  localparam int FACTOR_STAGE = OPERAND_STAGE + MUL_LATENCY;
  localparam int OUT_STAGE = FACTOR_STAGE + MUL_LATENCY;

  // PASS SETTINGS
  factor_base_e base_q;
  exp_mode_e mode_q;
  logic [LOG_BITS-1:0] exp_shift_q, w_shift_q;
  logic negate_q;
  logic [SUB_LOG_MAX-1:0] k_last_q, r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q      <= BASE_NONE;
      mode_q      <= EXP_CONCAT;
      exp_shift_q <= '0;
      w_shift_q   <= '0;
      negate_q    <= 1'b0;
      k_last_q    <= '0;
      r_last_q    <= '0;
    end else if (start_i) begin
      base_q <= cfg_i.base;
      mode_q <= cfg_i.exp_mode;
      exp_shift_q <= cfg_i.exp_shift;
      w_shift_q <= cfg_i.w_shift;
      negate_q <= cfg_i.w_negate;
      k_last_q <= SUB_LOG_MAX'((32'd1 << cfg_i.log_m) - 32'd1);
      r_last_q    <= (cfg_i.log_n > cfg_i.log_m) ?
          SUB_LOG_MAX'((32'd1 << (cfg_i.log_n - cfg_i.log_m)) - 32'd1) : '0;
    end
  end

  // ELEMENT COUNTERS
  // k is the index in the row and r the row in its polynomial. Empty slots
  // leave both alone.
  logic [SUB_LOG_MAX-1:0] k_q, r_q;
  logic take;

  assign take = in_valid_i && !in_empty_i && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q <= '0;
      r_q <= '0;
    end else if (start_i || flush_i) begin
      k_q <= '0;
      r_q <= '0;
    end else if (take) begin
      if (k_q == k_last_q) begin
        k_q <= '0;
        r_q <= (r_q == r_last_q) ? '0 : r_q + 1'b1;
      end else begin
        k_q <= k_q + 1'b1;
      end
    end
  end

  // SLOT PIPELINE
  logic [OUT_STAGE:1] valid_q, elem_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      elem_q  <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
      elem_q  <= '0;
    end else begin
      valid_q <= {valid_q[OUT_STAGE-1:1], in_valid_i};
      elem_q  <= {elem_q[OUT_STAGE-1:1], in_valid_i && !in_empty_i};
    end
  end

  // EXPONENT
  logic [SUB_LOG_MAX-1:0] k1_q, r1_q;
  logic [LOG_MAX-1:0] exp2_q, exp3_q, exp4_q;
  logic [LOG_MAX-1:0] concat1, product1;

  assign concat1  = (LOG_MAX'(k1_q) << exp_shift_q) | LOG_MAX'(r1_q);
  assign product1 = LOG_MAX'(k1_q) * LOG_MAX'(r1_q);

  always_ff @(posedge clk_i) begin
    if (take) begin
      k1_q <= k_q;
      r1_q <= r_q;
    end
    if (elem_q[1]) begin
      exp2_q <= (mode_q == EXP_PRODUCT) ? product1 : concat1;
    end
    if (elem_q[2]) begin
      exp3_q <= (base_q == BASE_W) ? (exp2_q << w_shift_q) : exp2_q;
    end
    if (elem_q[3]) begin
      exp4_q <= (base_q == BASE_W && negate_q) ? (LOG_MAX'(0) - exp3_q) : exp3_q;
    end
  end

  // DIGITS
  logic [EXP_BITS-1:0] exp_full;

  assign exp_full = EXP_BITS'(exp4_q);

  for (genvar d = 0; d < DIGITS; d++) begin : g_digit
    assign rd_digit_o[d] = exp_full[d*DIGIT_BITS+:DIGIT_BITS];
  end

  assign rd_valid_o = elem_q[DIGIT_STAGE] && (base_q != BASE_NONE);
  assign rd_base_o  = base_q;

  // FACTOR OPERANDS
  // A build product takes the factor product's operands while no element
  // holds them.
  logic [DIGITS-1:0][FIELD_BITS-1:0] word_sel;
  logic [DIGITS-1:0][FIELD_BITS-1:0] t_q;
  logic [FIELD_BITS-1:0] x_q;
  logic [7:0] tag_q;

  always_comb begin
    case (base_q)
      BASE_W:    word_sel = word_i[0];
      BASE_H:    word_sel = word_i[1];
      BASE_HINV: word_sel = word_i[2];
      default:   word_sel = {DIGITS{MONT_ONE}};
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (elem_q[WORD_STAGE]) begin
      t_q <= word_sel;
      x_q <= x_i;
    end else if (build_valid_i) begin
      t_q[0] <= build_a_i;
      t_q[1] <= build_b_i;
      tag_q  <= build_tag_i;
    end
  end

  logic [MUL_LATENCY+1:1] build_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q <= '0;
    end else if (flush_i) begin
      build_q <= '0;
    end else begin
      build_q <= {build_q[MUL_LATENCY:1], build_valid_i && !elem_q[WORD_STAGE]};
    end
  end

  // PRODUCTS
  // f = T0 * T1 and g = x * T2 run side by side, then y = f * g. The
  // multipliers take A in bit rows and fold in 32-bit chunks, because with
  // limb products and 64-bit chunks the six of them missed the clock in
  // synthesis.
  logic factor_valid, data_valid, out_mul_valid;
  logic [FIELD_BITS-1:0] f_value, g_value, y_value;
  logic [7:0] f_tag;
  logic unused_data_tag, unused_out_tag;

  gv_mont_mul #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (P_NINV),
      .TAG_BITS  (8),
      .BIT_ROWS  (1'b1),
      .FOLD_CHUNK(32)
  ) u_mul_factor (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (elem_q[OPERAND_STAGE] || build_q[1]),
      .a_i        (t_q[0]),
      .b_i        (t_q[1]),
      .tag_i      (tag_q),
      .out_valid_o(factor_valid),
      .product_o  (f_value),
      .tag_o      (f_tag)
  );

  gv_mont_mul #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (P_NINV),
      .TAG_BITS  (1),
      .BIT_ROWS  (1'b1),
      .FOLD_CHUNK(32)
  ) u_mul_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (elem_q[OPERAND_STAGE]),
      .a_i        (x_q),
      .b_i        (t_q[2]),
      .tag_i      (1'b0),
      .out_valid_o(data_valid),
      .product_o  (g_value),
      .tag_o      (unused_data_tag)
  );

  gv_mont_mul #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (P_NINV),
      .TAG_BITS  (1),
      .BIT_ROWS  (1'b1),
      .FOLD_CHUNK(32)
  ) u_mul_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (elem_q[FACTOR_STAGE]),
      .a_i        (f_value),
      .b_i        (g_value),
      .tag_i      (1'b0),
      .out_valid_o(out_mul_valid),
      .product_o  (y_value),
      .tag_o      (unused_out_tag)
  );

  // RESULT
  assign out_valid_o = valid_q[OUT_STAGE];
  assign out_empty_o = !elem_q[OUT_STAGE];
  assign out_data_o  = y_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_valid_o <= 1'b0;
    end else begin
      build_valid_o <= build_q[MUL_LATENCY+1] && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (build_q[MUL_LATENCY+1]) begin
      build_result_o <= f_value;
      build_tag_o    <= f_tag;
    end
  end

  assign busy_o = (|valid_q) || (|build_q) || build_valid_o || (k_q != '0) || (r_q != '0);

  // UNUSED SETTINGS
  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.id,
    cfg_i.first,
    cfg_i.transpose,
    cfg_i.src,
    cfg_i.dst,
    cfg_i.count,
    cfg_i.inverse,
    cfg_i.weight_region,
    cfg_i.log_x,
    cfg_i.log_y,
    cfg_i.scale_output
  };

  // ASSERTIONS
  `GV_ASSERT_KNOWN(copy_in_valid_known, in_valid_i)
  `GV_ASSERT_KNOWN(copy_build_valid_known, build_valid_i)
  `GV_ASSERT(copy_no_slot_at_start, start_i |-> !in_valid_i)
  `GV_ASSERT(copy_cfg_w_shift,
             (start_i && (cfg_i.base == BASE_W)) |-> (int'(cfg_i.w_shift) < LOG_MAX))
  `GV_ASSERT(copy_k_range, k_q <= k_last_q)
  `GV_ASSERT(copy_r_range, r_q <= r_last_q)
  `GV_ASSERT(copy_concat_disjoint,
             (elem_q[1] && (mode_q == EXP_CONCAT)) |-> ((LOG_MAX'(r1_q) >> exp_shift_q) == '0))
  `GV_ASSERT(copy_digits_exponent, rd_valid_o |-> (EXP_BITS'(rd_digit_o) == exp_full))
  `GV_ASSERT(copy_build_outside_elements, build_valid_i |-> !elem_q[WORD_STAGE])
  `GV_ASSERT(copy_factor_product_valid,
             (elem_q[FACTOR_STAGE] || build_q[MUL_LATENCY+1]) |-> factor_valid)
  `GV_ASSERT(copy_data_product_valid, elem_q[FACTOR_STAGE] |-> data_valid)
  `GV_ASSERT(copy_out_product_valid, elem_q[OUT_STAGE] |-> out_mul_valid)

`ifdef GV_ASSERT_ON
  // PASS SETTINGS
  logic [LOG_BITS-1:0] log_n_q;
  logic transform_start, concat_start, power_exponent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_n_q <= '0;
    end else if (start_i) begin
      log_n_q <= cfg_i.log_n;
    end
  end

  assign transform_start = start_i && !cfg_i.transpose;
  assign concat_start = transform_start && (cfg_i.base != BASE_NONE) &&
      (cfg_i.exp_mode == EXP_CONCAT);
  assign power_exponent = elem_q[2] && (base_q inside {BASE_H, BASE_HINV});

  `GV_ASSERT(copy_cfg_row,
             transform_start |-> ((cfg_i.log_m >= 1) && (int'(cfg_i.log_m) <= SUB_LOG_MAX)))
  `GV_ASSERT(copy_cfg_rows,
             transform_start |-> (int'(cfg_i.log_n) - int'(cfg_i.log_m) inside {[0 : SUB_LOG_MAX]}))
  `GV_ASSERT(copy_cfg_concat_fits,
             concat_start |-> (int'(cfg_i.exp_shift) + int'(cfg_i.log_m) <= LOG_MAX))
  `GV_ASSERT(copy_exponent_below_size, power_exponent |-> ((EXP_BITS'(exp2_q) >> log_n_q) == '0))
`endif

endmodule
