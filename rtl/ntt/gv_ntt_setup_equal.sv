// Equality of two wide words in two register stages, compared in 64-bit chunks.
module gv_ntt_setup_equal #(
    parameter  int WIDTH      = 255,
    parameter  int CHUNK_BITS = 64,
    localparam int CHUNKS     = (WIDTH + CHUNK_BITS - 1) / CHUNK_BITS
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    output logic             equal_o  // two cycles after the operands
);

  `include "gv_assert.svh"

  localparam int PAD_BITS = CHUNKS * CHUNK_BITS;

  logic [PAD_BITS-1:0] a_pad, b_pad;
  logic [CHUNKS-1:0] chunk_equal_q;

  assign a_pad = PAD_BITS'(a_i);
  assign b_pad = PAD_BITS'(b_i);

  // CHUNK COMPARE
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_equal_q[c] <= (a_pad[c*CHUNK_BITS+:CHUNK_BITS] == b_pad[c*CHUNK_BITS+:CHUNK_BITS]);
    end
  end

  // COMBINE
  always_ff @(posedge clk_i) begin
    equal_o <= &chunk_equal_q;
  end

  // ASSERTIONS
  `GV_ASSERT(equal_matches_operands, !$isunknown({$past(a_i, 2), $past(b_i, 2)})
                                     |-> (equal_o == ($past(a_i, 2) == $past(b_i, 2))))

endmodule
