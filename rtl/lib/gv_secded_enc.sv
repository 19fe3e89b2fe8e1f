// Hsiao (72,64) encoder with a registered output.
module gv_secded_enc
  import gv_secded_pkg::*;
(
    input  logic                     clk_i,
    input  logic [ECC_DATA_BITS-1:0] data_i,
    output logic [ECC_WORD_BITS-1:0] word_o
);

  `include "gv_assert.svh"

  logic [ECC_CHECK_BITS-1:0] check;

  always_comb begin
    for (int i = 0; i < ECC_CHECK_BITS; i++) check[i] = ^(data_i & HSIAO_ROWS[i]);
  end

  always_ff @(posedge clk_i) begin
    word_o <= {check, data_i};
  end

endmodule
