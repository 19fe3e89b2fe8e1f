// Digit-serial Montgomery product core, one 16-bit digit of B per stage.
module gv_fmul_core #(
    parameter int FIELD_BITS = 381,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1,
    parameter logic [63:0] P_NINV = '1,
    parameter bit BIT_ROWS = 1'b0,  // step form, see gv_fmul_step
    localparam int OUT_BITS = FIELD_BITS + 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    input  logic [FIELD_BITS-1:0] a_i,
    input  logic [FIELD_BITS-1:0] b_i,
    output logic                  out_valid_o,
    output logic [  OUT_BITS-1:0] sum_o,
    output logic [  OUT_BITS-1:0] carry_o,
    output logic                  cin_o
);

  `include "gv_assert.svh"

  // STAGE BUDGET AT 400 MHZ
  // Step stage: 16-bit add for the quotient digit, 16-way constant select
  //   and four carry-save levels, in parallel with the 16x16 limb products,
  //   which then pass two more carry-save levels.
  // Quotient stage: 16-bit add and a 16x16 product by a constant.
  // Last stage: 16-way constant select and four carry-save levels.
  // With BIT_ROWS the step stage instead takes A as sixteen rows into one
  //   tree of seven carry-save levels, beside the quotient rows.
  // Every sum stays in carry-save form, so no carry runs past 16 bits.
  localparam int RADIX_BITS = 16;
  localparam int DIGITS = gv_pkg::container_bits(FIELD_BITS) / RADIX_BITS;
  localparam int LIMBS = (FIELD_BITS + RADIX_BITS - 1) / RADIX_BITS;
  localparam int LIMB_PAD_BITS = LIMBS * RADIX_BITS;
  localparam int NIBBLES = RADIX_BITS / 4;

  // The running sum stays below 2^17 * p, and the last stage adds q * p on
  // top, so two rows of this width never lose a carry.
  localparam int SUM_BITS = FIELD_BITS + RADIX_BITS + 2;

  typedef logic [SUM_BITS-1:0] sum_t;
  typedef sum_t [15:0] table_t;
  typedef logic [RADIX_BITS-1:0] digit_t;

  typedef struct packed {
    sum_t sum_row;
    sum_t carry_row;
  } rows_t;

  // LAST STAGE CONSTANTS
  // The last reduction uses p itself with q = t * m mod 2^16, where
  // m = -1/p mod 2^16, so the product ends below 3p at the plain scale 2^-CB.
  localparam digit_t NINV_DIGIT = P_NINV[RADIX_BITS-1:0];

  function automatic table_t multiples(input sum_t base);
    table_t result;
    for (int j = 0; j < 16; j++) begin
      result[j] = base * sum_t'(j);
    end
    return result;
  endfunction

  localparam table_t LAST_TABLE = multiples(sum_t'(P_MOD));

  function automatic rows_t compress(input sum_t x, input sum_t y, input sum_t z);
    rows_t result;
    result.sum_row   = x ^ y ^ z;
    result.carry_row = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  // DIGIT STEPS
  // Step s adds A times digit s-1 of B, starting from T = 0. Digits past the
  // last limb of B are zero, so those steps only reduce and A stops there.
  for (genvar s = 1; s <= DIGITS; s++) begin : g_step
    logic valid_in, valid_q;
    sum_t sum_in, carry_in, sum_q, carry_q;
    logic [FIELD_BITS-1:0] a_cur;
    digit_t digit;

    if (s == 1) begin : g_start
      assign valid_in = in_valid_i;
      assign sum_in   = '0;
      assign carry_in = '0;
    end else begin : g_chain
      assign valid_in = g_step[s-1].valid_q;
      assign sum_in   = g_step[s-1].sum_q;
      assign carry_in = g_step[s-1].carry_q;
    end

    if (s <= LIMBS) begin : g_operand
      logic [(LIMBS-s+1)*RADIX_BITS-1:0] b_cur;  // digits s-1 and up

      if (s == 1) begin : g_input
        assign a_cur = a_i;
        assign b_cur = LIMB_PAD_BITS'(b_i);
      end else begin : g_delay
        assign a_cur = g_step[s-1].g_operand.g_pass.a_q;
        assign b_cur = g_step[s-1].g_operand.g_pass.b_q;
      end

      if (s < LIMBS) begin : g_pass
        logic [FIELD_BITS-1:0] a_q;
        logic [(LIMBS-s)*RADIX_BITS-1:0] b_q;

        always_ff @(posedge clk_i) begin
          a_q <= a_cur;
          b_q <= b_cur[$bits(b_cur)-1:RADIX_BITS];
        end
      end

      assign digit = b_cur[RADIX_BITS-1:0];
    end else begin : g_no_operand
      assign a_cur = '0;
      assign digit = '0;
    end

    gv_fmul_step #(
        .FIELD_BITS(FIELD_BITS),
        .P_MOD     (P_MOD),
        .P_NINV    (P_NINV),
        .BIT_ROWS  (BIT_ROWS)
    ) u_step (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_in),
        .sum_i  (sum_in),
        .carry_i(carry_in),
        .a_i    (a_cur),
        .digit_i(digit),
        .valid_o(valid_q),
        .sum_o  (sum_q),
        .carry_o(carry_q)
    );
  end

  // QUOTIENT STAGE
  sum_t last_sum, last_carry;
  logic   last_valid;
  digit_t last_low;
  sum_t quot_sum_q, quot_carry_q;
  digit_t quot_q;
  logic   quot_valid_q;

  assign last_sum   = g_step[DIGITS].sum_q;
  assign last_carry = g_step[DIGITS].carry_q;
  assign last_valid = g_step[DIGITS].valid_q;
  assign last_low   = last_sum[RADIX_BITS-1:0] + last_carry[RADIX_BITS-1:0];

  always_ff @(posedge clk_i) begin
    quot_sum_q <= last_sum;
    quot_carry_q <= last_carry;
    quot_q <= last_low * NINV_DIGIT;
  end

  // LAST STAGE
  // T + q * p is a multiple of 2^16, so its two low rows sum to 0 or 2^16 and
  // the carry out of the low digit is set exactly when the sum row is nonzero.
  sum_t [NIBBLES-1:0] last_row;
  rows_t last_first, last_part, last_merged, last_rows;

  always_comb begin
    for (int n = 0; n < NIBBLES; n++) begin
      last_row[n] = LAST_TABLE[quot_q[4*n+:4]] << (4 * n);
    end
  end

  assign last_first  = compress(last_row[0], last_row[1], last_row[2]);
  assign last_part   = compress(last_first.sum_row, last_first.carry_row, last_row[3]);
  assign last_merged = compress(quot_sum_q, quot_carry_q, last_part.sum_row);
  assign last_rows   = compress(last_merged.sum_row, last_merged.carry_row, last_part.carry_row);

  always_ff @(posedge clk_i) begin
    sum_o   <= OUT_BITS'(last_rows.sum_row >> RADIX_BITS);
    carry_o <= OUT_BITS'(last_rows.carry_row >> RADIX_BITS);
    cin_o   <= (|last_rows.sum_row[RADIX_BITS-1:0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quot_valid_q <= 1'b0;
      out_valid_o  <= 1'b0;
    end else begin
      quot_valid_q <= last_valid;
      out_valid_o  <= quot_valid_q;
    end
  end

  `GV_ASSERT_KNOWN(core_valid_known, in_valid_i)
  `GV_ASSERT(core_input_known, in_valid_i |-> !$isunknown({a_i, b_i}))
  `GV_ASSERT(core_input_reduced, in_valid_i |-> (a_i < P_MOD) && (b_i < P_MOD))
  `GV_ASSERT(
      core_low_digit_cleared,
      quot_valid_q |-> (RADIX_BITS'(last_rows.sum_row[RADIX_BITS-1:0] + last_rows.carry_row[RADIX_BITS-1:0]) == '0))
  `GV_ASSERT(
      core_result_bound,
      out_valid_o |-> ((FIELD_BITS + 4)'(sum_o) + (FIELD_BITS + 4)'(carry_o) + (FIELD_BITS + 4)'(cin_o) < 3 * (FIELD_BITS + 4)'(P_MOD)))

endmodule
