// Hsiao encoder and decoder back to back, with up to two flipped bits between them.
module gv_secded_formal
  import gv_reduce_pkg::*;
#(
    localparam int POS_BITS = $clog2(ECC_WORD_BITS)
) (
    input logic                     clk_i,
    input logic [ECC_DATA_BITS-1:0] data_i,
    input logic [              1:0] errors_i,  // flipped bits, 0 to 2
    input logic [     POS_BITS-1:0] first_i,
    input logic [     POS_BITS-1:0] second_i
);

  localparam int LATENCY = 3;  // encoder one stage, decoder two

  // ERROR CHOICE
  logic [ECC_WORD_BITS-1:0] flip_mask;

  always_comb begin
    flip_mask = '0;
    if (errors_i >= 2'd1) flip_mask[first_i] = 1'b1;
    if (errors_i == 2'd2) flip_mask[second_i] = 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    assume (errors_i <= 2'd2);
    assume (int'(first_i) < ECC_WORD_BITS);
    assume (int'(second_i) < ECC_WORD_BITS);
    assume (errors_i != 2'd2 || first_i != second_i);
  end
`endif

  // CODE PATH
  logic [ECC_WORD_BITS-1:0] word, flip_q;
  logic [ECC_DATA_BITS-1:0] data_out;
  logic corrected, uncorrectable;

  gv_secded_enc u_enc (
      .clk_i (clk_i),
      .data_i(data_i),
      .word_o(word)
  );

  always_ff @(posedge clk_i) flip_q <= flip_mask;

  gv_secded_dec u_dec (
      .clk_i          (clk_i),
      .word_i         (word ^ flip_q),
      .data_o         (data_out),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  // EXPECTED RESULT
  logic [LATENCY-1:0][ECC_DATA_BITS-1:0] data_q;
  logic [LATENCY-1:0][1:0] errors_q;
  logic [ECC_DATA_BITS-1:0] expected;
  logic [1:0] expected_errors;

  always_ff @(posedge clk_i) begin
    data_q   <= {data_q[LATENCY-2:0], data_i};
    errors_q <= {errors_q[LATENCY-2:0], errors_i};
  end

  assign expected = data_q[LATENCY-1];
  assign expected_errors = errors_q[LATENCY-1];

  // The pipeline holds no chosen word until it has filled once.
  logic [1:0] filled_q;

`ifdef FORMAL
  initial filled_q = '0;
`endif

  always_ff @(posedge clk_i) begin
    if (filled_q != 2'(LATENCY)) filled_q <= filled_q + 1'b1;
  end

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (filled_q == 2'(LATENCY)) begin
      if (expected_errors == 2'd0) assert (data_out == expected && !corrected && !uncorrectable);
      if (expected_errors == 2'd1) assert (data_out == expected && corrected && !uncorrectable);
      if (expected_errors == 2'd2) assert (uncorrectable && !corrected);
    end
  end
`endif

endmodule
