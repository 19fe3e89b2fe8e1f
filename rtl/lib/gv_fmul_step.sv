// One digit step of the Montgomery core in carry-save form.
module gv_fmul_step #(
    parameter int FIELD_BITS = 381,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1,
    parameter logic [63:0] P_NINV = '1,
    parameter bit BIT_ROWS = 1'b0,  // A as one row per digit bit, else limb products
    localparam int SUM_BITS = FIELD_BITS + 18,
    localparam int RADIX_BITS = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic [  SUM_BITS-1:0] sum_i,
    input  logic [  SUM_BITS-1:0] carry_i,
    input  logic [FIELD_BITS-1:0] a_i,
    input  logic [RADIX_BITS-1:0] digit_i,
    output logic                  valid_o,
    output logic [  SUM_BITS-1:0] sum_o,
    output logic [  SUM_BITS-1:0] carry_o
);

  `include "gv_assert.svh"

  // next T = floor(T / 2^16) + q * STEP_MOD + A * digit, with q = T mod 2^16
  localparam int PART_BITS = 2 * RADIX_BITS;
  localparam int LIMBS = (FIELD_BITS + RADIX_BITS - 1) / RADIX_BITS;
  localparam int PROD_BITS = FIELD_BITS + RADIX_BITS;
  localparam int TOP_LSB = (LIMBS - 1) * RADIX_BITS;  // top limb of A, narrower than a digit
  localparam int TOP_PART_BITS = PROD_BITS - TOP_LSB;
  localparam bit TOP_EVEN = ((LIMBS - 1) % 2) == 0;
  localparam int NIBBLES = RADIX_BITS / 4;

  typedef logic [SUM_BITS-1:0] sum_t;
  typedef sum_t [15:0] table_t;

  typedef struct packed {
    sum_t sum_row;
    sum_t carry_row;
  } rows_t;

  // QUOTIENT MULTIPLES
  // With Orup's modulus m * p, where m = -1/p mod 2^16, the quotient is the
  // low digit itself and the step adds q * (m * p + 1) / 2^16.
  localparam sum_t STEP_MOD =
      (sum_t'(P_MOD) * sum_t'(P_NINV[RADIX_BITS-1:0]) + sum_t'(1)) >> RADIX_BITS;

  function automatic table_t multiples(input sum_t base);
    table_t result;
    for (int j = 0; j < 16; j++) begin
      result[j] = base * sum_t'(j);
    end
    return result;
  endfunction

  localparam table_t STEP_TABLE = multiples(STEP_MOD);

  function automatic rows_t compress(input sum_t x, input sum_t y, input sum_t z);
    rows_t result;
    result.sum_row   = x ^ y ^ z;
    result.carry_row = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  // Rows left after some levels of 3:2 compressors, and the levels down to two
  function automatic int tree_rows(input int rows, input int levels);
    int count;
    count = rows;
    for (int l = 0; l < levels; l++) count = count - count / 3;
    return count;
  endfunction

  function automatic int tree_levels(input int rows);
    int levels;
    levels = 0;
    while (tree_rows(rows, levels) > 2) levels++;
    return levels;
  endfunction

  // LOW DIGIT
  logic [  RADIX_BITS:0] low;
  logic [RADIX_BITS-1:0] quot;

  assign low  = {1'b0, sum_i[RADIX_BITS-1:0]} + {1'b0, carry_i[RADIX_BITS-1:0]};
  assign quot = low[RADIX_BITS-1:0];

  // QUOTIENT ROWS
  sum_t [NIBBLES-1:0] quot_row;

  always_comb begin
    for (int n = 0; n < NIBBLES; n++) begin
      quot_row[n] = STEP_TABLE[quot[4*n+:4]] << (4 * n);
    end
    // the top row is shifted by 12, so its bit 0 takes the low digit's carry
    quot_row[NIBBLES-1][0] = low[RADIX_BITS];
  end

  rows_t next;

  if (BIT_ROWS) begin : g_bit_rows
    // BIT ROWS
    // Every row enters one carry-save tree, so no carry runs across a limb
    // product. The quotient rows come last, as they arrive last.
    localparam int TREE_ROWS = 2 + RADIX_BITS + NIBBLES;
    localparam int TREE_LEVELS = tree_levels(TREE_ROWS);

    for (genvar l = 0; l <= TREE_LEVELS; l++) begin : g_level
      localparam int COUNT = tree_rows(TREE_ROWS, l);

      sum_t [COUNT-1:0] row;

      if (l == 0) begin : g_leaves
        assign row[0] = sum_i >> RADIX_BITS;
        assign row[1] = carry_i >> RADIX_BITS;
        for (genvar i = 0; i < RADIX_BITS; i++) begin : g_digit_bit
          assign row[2+i] = (sum_t'(a_i) & {SUM_BITS{digit_i[i]}}) << i;
        end
        for (genvar n = 0; n < NIBBLES; n++) begin : g_quot
          assign row[2+RADIX_BITS+n] = quot_row[n];
        end
      end else begin : g_compress
        localparam int PREV = tree_rows(TREE_ROWS, l - 1);
        localparam int GROUPS = PREV / 3;

        for (genvar g = 0; g < GROUPS; g++) begin : g_group
          rows_t pair;
          assign pair = compress(
              g_level[l-1].row[3*g], g_level[l-1].row[3*g+1], g_level[l-1].row[3*g+2]
          );
          assign row[2*g] = pair.sum_row;
          assign row[2*g+1] = pair.carry_row;
        end
        for (genvar k = 3 * GROUPS; k < PREV; k++) begin : g_pass
          assign row[k-GROUPS] = g_level[l-1].row[k];
        end
      end
    end

    assign next.sum_row   = g_level[TREE_LEVELS].row[0];
    assign next.carry_row = g_level[TREE_LEVELS].row[1];
  end else begin : g_limb_products
    rows_t quot_first, quot_part;

    assign quot_first = compress(quot_row[0], quot_row[1], quot_row[2]);
    assign quot_part  = compress(quot_first.sum_row, quot_first.carry_row, quot_row[3]);

    // LIMB PRODUCTS
    // Even and odd limb products do not overlap within their own row.
    logic [PROD_BITS-1:0] even_row, odd_row;

    always_comb begin
      even_row = '0;
      odd_row  = '0;
      for (int j = 0; j < LIMBS - 1; j++) begin
        if (j % 2 == 0) begin
          even_row[j*RADIX_BITS+:PART_BITS] =
              PART_BITS'(a_i[j*RADIX_BITS+:RADIX_BITS]) * PART_BITS'(digit_i);
        end else begin
          odd_row[j*RADIX_BITS+:PART_BITS] =
              PART_BITS'(a_i[j*RADIX_BITS+:RADIX_BITS]) * PART_BITS'(digit_i);
        end
      end
      if (TOP_EVEN) begin
        even_row[TOP_LSB+:TOP_PART_BITS] =
            TOP_PART_BITS'(a_i[FIELD_BITS-1:TOP_LSB]) * TOP_PART_BITS'(digit_i);
      end else begin
        odd_row[TOP_LSB+:TOP_PART_BITS] =
            TOP_PART_BITS'(a_i[FIELD_BITS-1:TOP_LSB]) * TOP_PART_BITS'(digit_i);
      end
    end

    // COMPRESSION
    // The products come last, two levels before the register.
    rows_t merged, join_quot, join_even;

    assign merged = compress(sum_i >> RADIX_BITS, carry_i >> RADIX_BITS, quot_part.sum_row);
    assign join_quot = compress(merged.sum_row, merged.carry_row, quot_part.carry_row);
    assign join_even = compress(join_quot.sum_row, join_quot.carry_row, sum_t'(even_row));
    assign next = compress(join_even.sum_row, join_even.carry_row, sum_t'(odd_row));
  end

  always_ff @(posedge clk_i) begin
    sum_o   <= next.sum_row;
    carry_o <= next.carry_row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  `GV_ASSERT_KNOWN(step_valid_known, valid_i)
  `GV_ASSERT(step_input_known, valid_i |-> !$isunknown({sum_i, carry_i, a_i, digit_i}))

endmodule
