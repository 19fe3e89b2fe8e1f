// Pipelined modular adder and subtractor for reduced operands, latency gv_pkg::MODADD_LATENCY.
module gv_modadd #(
    parameter int WIDTH = 381,
    parameter logic [WIDTH-1:0] MODULUS = '1,
    parameter int CHUNK_BITS = 64,
    parameter int TAG_BITS = 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  logic                sub_i,
    input  logic [   WIDTH-1:0] a_i,
    input  logic [   WIDTH-1:0] b_i,
    input  logic [TAG_BITS-1:0] tag_i,
    output logic                out_valid_o,
    output logic [   WIDTH-1:0] sum_o,
    output logic [TAG_BITS-1:0] tag_o
);

`include "gv_assert.svh"

  // Candidates are formed two bits wider than the operands, so the top bit
  // is the sign of the exact difference.
  localparam int EXT_BITS = WIDTH + 2;
  localparam int CHUNKS = (EXT_BITS + CHUNK_BITS - 1) / CHUNK_BITS;
  localparam int PAD_BITS = CHUNKS * CHUNK_BITS;
  localparam logic [EXT_BITS-1:0] MOD_EXT = EXT_BITS'(MODULUS);
  localparam logic [EXT_BITS-1:0] NEG_MOD_EXT = ~MOD_EXT + 1'b1;

  typedef logic [PAD_BITS-1:0] pad_t;

  // CARRY-SAVE FORM OF BOTH CANDIDATES
  // add: a + b and a + b - p, sub: a - b and a - b + p
  logic [EXT_BITS-1:0] a_ext, b_ext, b_term, k_term;
  logic [EXT_BITS-1:0] sum_direct, carry_direct, sum_fixed, carry_fixed;
  logic cin_direct, cin_fixed;

  assign a_ext = EXT_BITS'(a_i);
  assign b_ext = EXT_BITS'(b_i);
  assign b_term = sub_i ? ~b_ext : b_ext;
  assign k_term = sub_i ? MOD_EXT : NEG_MOD_EXT;

  assign sum_direct = a_ext ^ b_term;
  assign carry_direct = {(a_ext[EXT_BITS-2:0] & b_term[EXT_BITS-2:0]), 1'b0};
  assign cin_direct = sub_i;

  assign sum_fixed = a_ext ^ b_term ^ k_term;
  assign carry_fixed = {
    ((a_ext[EXT_BITS-2:0] & b_term[EXT_BITS-2:0]) |
     (a_ext[EXT_BITS-2:0] & k_term[EXT_BITS-2:0]) |
     (b_term[EXT_BITS-2:0] & k_term[EXT_BITS-2:0])),
    1'b0
  };
  assign cin_fixed = sub_i;

  // STAGE 1: CHUNK SUMS FOR BOTH CARRY-INS
  pad_t direct_sum0_q, direct_sum1_q, fixed_sum0_q, fixed_sum1_q;
  logic [CHUNKS-1:0] direct_co0_q, direct_co1_q, fixed_co0_q, fixed_co1_q;
  logic direct_cin_q, fixed_cin_q, sub_q;
  logic [TAG_BITS-1:0] tag_q;
  logic valid_q;

  pad_t sum_direct_pad, carry_direct_pad, sum_fixed_pad, carry_fixed_pad;
  assign sum_direct_pad = PAD_BITS'(sum_direct);
  assign carry_direct_pad = PAD_BITS'(carry_direct);
  assign sum_fixed_pad = PAD_BITS'(sum_fixed);
  assign carry_fixed_pad = PAD_BITS'(carry_fixed);

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    logic [CHUNK_BITS:0] direct0, direct1, fixed0, fixed1;
    assign direct0 = {1'b0, sum_direct_pad[chunk*CHUNK_BITS+:CHUNK_BITS]} +
                     {1'b0, carry_direct_pad[chunk*CHUNK_BITS+:CHUNK_BITS]};
    assign direct1 = direct0 + 1'b1;
    assign fixed0 = {1'b0, sum_fixed_pad[chunk*CHUNK_BITS+:CHUNK_BITS]} +
                    {1'b0, carry_fixed_pad[chunk*CHUNK_BITS+:CHUNK_BITS]};
    assign fixed1 = fixed0 + 1'b1;

    always_ff @(posedge clk_i) begin
      direct_sum0_q[chunk*CHUNK_BITS+:CHUNK_BITS] <= direct0[CHUNK_BITS-1:0];
      direct_sum1_q[chunk*CHUNK_BITS+:CHUNK_BITS] <= direct1[CHUNK_BITS-1:0];
      fixed_sum0_q[chunk*CHUNK_BITS+:CHUNK_BITS]  <= fixed0[CHUNK_BITS-1:0];
      fixed_sum1_q[chunk*CHUNK_BITS+:CHUNK_BITS]  <= fixed1[CHUNK_BITS-1:0];
      direct_co0_q[chunk] <= direct0[CHUNK_BITS];
      direct_co1_q[chunk] <= direct1[CHUNK_BITS];
      fixed_co0_q[chunk]  <= fixed0[CHUNK_BITS];
      fixed_co1_q[chunk]  <= fixed1[CHUNK_BITS];
    end
  end

  always_ff @(posedge clk_i) begin
    direct_cin_q <= cin_direct;
    fixed_cin_q <= cin_fixed;
    sub_q <= sub_i;
    tag_q <= tag_i;
  end

  // STAGE 2: CARRY SELECT AND CANDIDATE CHOICE
  function automatic pad_t resolve(input pad_t sum0, input pad_t sum1, input logic [CHUNKS-1:0] co0,
                                   input logic [CHUNKS-1:0] co1, input logic cin);
    pad_t result;
    logic carry;
    carry = cin;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      result[chunk*CHUNK_BITS+:CHUNK_BITS] = carry ? sum1[chunk*CHUNK_BITS+:CHUNK_BITS]
                                                   : sum0[chunk*CHUNK_BITS+:CHUNK_BITS];
      carry = carry ? co1[chunk] : co0[chunk];
    end
    return result;
  endfunction

  pad_t direct_full, fixed_full;
  logic use_fixed;

  assign direct_full = resolve(direct_sum0_q, direct_sum1_q, direct_co0_q, direct_co1_q, direct_cin_q);
  assign fixed_full = resolve(fixed_sum0_q, fixed_sum1_q, fixed_co0_q, fixed_co1_q, fixed_cin_q);
  assign use_fixed = sub_q ? direct_full[EXT_BITS-1] : !fixed_full[EXT_BITS-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      valid_q <= in_valid_i;
      out_valid_o <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_o <= use_fixed ? fixed_full[WIDTH-1:0] : direct_full[WIDTH-1:0];
    tag_o <= tag_q;
  end

  `GV_ASSERT(modadd_a_reduced, in_valid_i |-> (a_i < MODULUS))
  `GV_ASSERT(modadd_b_reduced, in_valid_i |-> (b_i < MODULUS))

endmodule
