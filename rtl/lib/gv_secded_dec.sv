// Hsiao (72,64) decoder in two stages: syndrome, then correction.
module gv_secded_dec
  import gv_secded_pkg::*;
(
    input  logic                     clk_i,
    input  logic [ECC_WORD_BITS-1:0] word_i,
    output logic [ECC_DATA_BITS-1:0] data_o,
    output logic                     corrected_o,
    output logic                     uncorrectable_o
);

  `include "gv_assert.svh"

  // SYNDROME
  logic [ECC_CHECK_BITS-1:0] syndrome, syndrome_q;
  logic [ECC_DATA_BITS-1:0] data_q;

  always_comb begin
    for (int i = 0; i < ECC_CHECK_BITS; i++) begin
      syndrome[i] = word_i[ECC_DATA_BITS+i] ^ (^(word_i[ECC_DATA_BITS-1:0] & HSIAO_ROWS[i]));
    end
  end

  always_ff @(posedge clk_i) begin
    syndrome_q <= syndrome;
    data_q <= word_i[ECC_DATA_BITS-1:0];
  end

  // CORRECTION
  // A syndrome of weight one is a flipped check bit, so the data is kept.
  // Even weights and odd patterns outside the code are uncorrectable.
  logic [ECC_DATA_BITS-1:0] flip;
  logic data_error, check_error;

  always_comb begin
    for (int j = 0; j < ECC_DATA_BITS; j++) flip[j] = (syndrome_q == HSIAO_COLUMNS[j]);
    data_error  = |flip;
    check_error = ($countones(syndrome_q) == 1);
  end

  always_ff @(posedge clk_i) begin
    data_o <= data_q ^ flip;
    corrected_o <= data_error || check_error;
    uncorrectable_o <= (syndrome_q != '0) && !data_error && !check_error;
  end

endmodule
