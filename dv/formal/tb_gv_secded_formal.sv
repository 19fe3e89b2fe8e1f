module tb_gv_secded_formal;
  import gv_reduce_pkg::*;

  localparam int LATENCY = 3;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic filled = 1'b0;

  always #5 clk = !clk;

  // RANDOM WORDS AND ERRORS
  logic [ECC_DATA_BITS-1:0] data;
  logic [ECC_WORD_BITS-1:0] first_mask, second_mask, applied, flip_q;
  logic [1:0] errors;

  always @(posedge clk) begin
    int first, second;
    data <= {$urandom, $urandom};
    errors <= 2'($urandom_range(0, 2));
    first = $urandom_range(0, ECC_WORD_BITS - 1);
    do second = $urandom_range(0, ECC_WORD_BITS - 1); while (second == first);
    first_mask <= ECC_WORD_BITS'(1) << first;
    second_mask <= ECC_WORD_BITS'(1) << second;
  end

  always_comb begin
    applied = '0;
    if (errors >= 2'd1) applied = first_mask;
    if (errors == 2'd2) applied = first_mask | second_mask;
  end

  // CODE PATH
  logic [ECC_WORD_BITS-1:0] word;
  logic [ECC_DATA_BITS-1:0] data_out;
  logic corrected, uncorrectable;

  gv_secded_enc u_enc (
      .clk_i (clk),
      .data_i(data),
      .word_o(word)
  );

  always @(posedge clk) flip_q <= applied;

  gv_secded_dec u_dec (
      .clk_i          (clk),
      .word_i         (word ^ flip_q),
      .data_o         (data_out),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  // PROPERTIES
  int failures = 0;

  secded_clean :
  assert property (@(posedge clk) disable iff (!filled)
                   $past(errors, LATENCY) == 2'd0 |->
                   data_out == $past(data, LATENCY) && !corrected && !uncorrectable)
  else failures++;

  secded_single :
  assert property (@(posedge clk) disable iff (!filled)
                   $past(errors, LATENCY) == 2'd1 |->
                   data_out == $past(data, LATENCY) && corrected && !uncorrectable)
  else failures++;

  secded_double :
  assert property (@(posedge clk) disable iff (!filled)
                   $past(errors, LATENCY) == 2'd2 |-> uncorrectable && !corrected)
  else failures++;

  // RESULTS
  int seen[3] = '{default: 0};
  logic [LATENCY-1:0][1:0] errors_q;

  always @(posedge clk) begin
    errors_q <= {errors_q[LATENCY-2:0], errors};
    if (filled) seen[errors_q[LATENCY-1]]++;
  end

  initial begin
    repeat (LATENCY + 2) @(posedge clk);
    filled = 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("NOTE words with 0, 1 and 2 errors: %0d %0d %0d", seen[0], seen[1], seen[2]);
    if (failures == 0 && seen[0] > 0 && seen[1] > 0 && seen[2] > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d property failures", failures);
    $finish;
  end

endmodule
