// Montgomery product a * b / 2^CB mod p, one per cycle, fixed latency, reduced output.
module gv_mont_mul #(
    parameter  int                    FIELD_BITS = 255,
    parameter  logic [FIELD_BITS-1:0] P_MOD      = '1,
    parameter  logic [          63:0] P_NINV     = '1,
    parameter  int                    TAG_BITS   = 1,
    parameter  bit                    BIT_ROWS   = 1'b0,
    parameter  int                    FOLD_CHUNK = 64,
    localparam int                    LATENCY    = gv_pkg::container_bits(FIELD_BITS) / 16 + 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    input  logic [FIELD_BITS-1:0] a_i,
    input  logic [FIELD_BITS-1:0] b_i,
    input  logic [  TAG_BITS-1:0] tag_i,
    output logic                  out_valid_o,
    output logic [FIELD_BITS-1:0] product_o,
    output logic [  TAG_BITS-1:0] tag_o
);

  `include "gv_assert.svh"

  localparam int EXT_BITS = FIELD_BITS + 3;

  // PRODUCT
  logic core_valid, core_cin;
  logic [FIELD_BITS+1:0] core_sum, core_carry;
  logic fold_mid_valid;

  gv_fmul_core #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (P_NINV),
      .BIT_ROWS  (BIT_ROWS)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .a_i        (a_i),
      .b_i        (b_i),
      .out_valid_o(core_valid),
      .sum_o      (core_sum),
      .carry_o    (core_carry),
      .cin_o      (core_cin)
  );

  gv_fmul_fold #(
      .WIDTH     (FIELD_BITS),
      .MODULUS   (P_MOD),
      .CHUNK_BITS(FOLD_CHUNK)
  ) u_fold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (core_valid),
      .x_i        (EXT_BITS'(core_sum)),
      .y_i        (EXT_BITS'(core_carry)),
      .offset_i   (1'b0),
      .cin_i      (core_cin),
      .mid_valid_o(fold_mid_valid),
      .out_valid_o(out_valid_o),
      .sum_o      (product_o)
  );

  // TAG DELAY
  logic [LATENCY-1:0][TAG_BITS-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[LATENCY-2:0], tag_i};
  end

  assign tag_o = tag_q[LATENCY-1];

  logic unused_mid;
  assign unused_mid = fold_mid_valid;

  // ASSERTIONS
  `GV_ASSERT_KNOWN(mont_in_valid_known, in_valid_i)
  `GV_ASSERT(mont_a_reduced, in_valid_i |-> (a_i < P_MOD))
  `GV_ASSERT(mont_b_reduced, in_valid_i |-> (b_i < P_MOD))
  `GV_ASSERT(mont_latency, in_valid_i |-> ##LATENCY out_valid_o)
  `GV_ASSERT(mont_reduced, out_valid_o |-> (product_o < P_MOD))

endmodule
