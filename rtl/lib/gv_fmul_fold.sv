// Reduces a two-row sum below three moduli to a value below the modulus, latency 2.
module gv_fmul_fold #(
    parameter int WIDTH = 381,
    parameter logic [WIDTH-1:0] MODULUS = '1,
    parameter int CHUNK_BITS = 64,
    localparam int EXT_BITS = WIDTH + 3
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  logic [EXT_BITS-1:0] x_i,
    input  logic [EXT_BITS-1:0] y_i,
    input  logic                offset_i,     // add one modulus, for differences
    input  logic                cin_i,
    output logic                mid_valid_o,
    output logic                out_valid_o,
    output logic [   WIDTH-1:0] sum_o
);

  `include "gv_assert.svh"

  // The sum x + y + cin (+ p) must lie in [0, 3p). Candidates j = 0, 1, 2
  // subtract j moduli, and the top bit of each is its sign.
  localparam int CANDIDATES = 3;
  localparam int CHUNKS = (EXT_BITS + CHUNK_BITS - 1) / CHUNK_BITS;
  localparam int PAD_BITS = CHUNKS * CHUNK_BITS;

  typedef logic [EXT_BITS-1:0] ext_t;
  typedef logic [PAD_BITS-1:0] pad_t;
  typedef logic [CHUNKS-1:0] chunk_bits_t;

  localparam ext_t MOD_EXT = ext_t'(MODULUS);

  function automatic ext_t candidate_term(input logic offset, input int j);
    ext_t term;
    term = offset ? MOD_EXT : '0;
    for (int k = 0; k < j; k++) begin
      term = term - MOD_EXT;
    end
    return term;
  endfunction

  // STAGE 1: CANDIDATE ROWS AND CHUNK SUMS
  pad_t [CANDIDATES-1:0] chunk_sum_q;
  chunk_bits_t [CANDIDATES-1:0] chunk_gen_q, chunk_prop_q;
  logic mid_valid_q;

  for (genvar j = 0; j < CANDIDATES; j++) begin : g_candidate
    localparam ext_t TERM_PLAIN = candidate_term(1'b0, j);
    localparam ext_t TERM_OFFSET = candidate_term(1'b1, j);

    ext_t term, row_sum, row_carry;
    pad_t row_sum_pad, row_carry_pad;

    assign term = offset_i ? TERM_OFFSET : TERM_PLAIN;
    assign row_sum = x_i ^ y_i ^ term;
    assign row_carry = {
      (x_i[EXT_BITS-2:0] & y_i[EXT_BITS-2:0]) |
      (x_i[EXT_BITS-2:0] & term[EXT_BITS-2:0]) |
      (y_i[EXT_BITS-2:0] & term[EXT_BITS-2:0]),
      cin_i
    };
    assign row_sum_pad = PAD_BITS'(row_sum);
    assign row_carry_pad = PAD_BITS'(row_carry);

    for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
      logic [CHUNK_BITS:0] partial;
      assign partial = {1'b0, row_sum_pad[chunk*CHUNK_BITS+:CHUNK_BITS]} +
                       {1'b0, row_carry_pad[chunk*CHUNK_BITS+:CHUNK_BITS]};

      always_ff @(posedge clk_i) begin
        chunk_sum_q[j][chunk*CHUNK_BITS+:CHUNK_BITS] <= partial[CHUNK_BITS-1:0];
        chunk_gen_q[j][chunk] <= partial[CHUNK_BITS];
        chunk_prop_q[j][chunk] <= &partial[CHUNK_BITS-1:0];
      end
    end
  end

  // STAGE 2: CARRY SELECT AND PICK
  // A chunk whose sum is all ones cannot also carry out, so the carry into
  // the next chunk is gen | (prop & carry) and the chunk only increments.
  function automatic pad_t resolve(input pad_t sum, input chunk_bits_t gen,
                                   input chunk_bits_t prop);
    pad_t result;
    logic carry;
    carry = 1'b0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      result[chunk*CHUNK_BITS+:CHUNK_BITS] = sum[chunk*CHUNK_BITS+:CHUNK_BITS] + CHUNK_BITS'(carry);
      carry = gen[chunk] | (prop[chunk] & carry);
    end
    return result;
  endfunction

  pad_t [CANDIDATES-1:0] full;
  logic [CANDIDATES-1:0] negative;
  logic [WIDTH-1:0] picked;

  for (genvar j = 0; j < CANDIDATES; j++) begin : g_resolve
    assign full[j] = resolve(chunk_sum_q[j], chunk_gen_q[j], chunk_prop_q[j]);
    assign negative[j] = full[j][EXT_BITS-1];
  end

  always_comb begin
    if (!negative[2]) begin
      picked = full[2][WIDTH-1:0];
    end else if (!negative[1]) begin
      picked = full[1][WIDTH-1:0];
    end else begin
      picked = full[0][WIDTH-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_valid_q <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      mid_valid_q <= in_valid_i;
      out_valid_o <= mid_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_o <= picked;
  end

  assign mid_valid_o = mid_valid_q;

  `GV_ASSERT_KNOWN(fold_valid_known, in_valid_i)
  `GV_ASSERT(fold_input_known, in_valid_i |-> !$isunknown({x_i, y_i, offset_i, cin_i}))
  `GV_ASSERT(fold_sum_nonnegative, mid_valid_q |-> !negative[0])
  `GV_ASSERT(fold_sum_reduced, out_valid_o |-> (sum_o < MODULUS))

endmodule
