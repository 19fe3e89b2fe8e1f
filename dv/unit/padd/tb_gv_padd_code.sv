// Single and double bit errors of the adder's metadata code.
module tb_gv_padd_code;
  import gv_pkg::*;
  import gv_padd_pkg::*;

  localparam int WORDS = 300;

  int errors = 0;
  int checked = 0;

  function automatic void expect_clean(input info_word_t word, input slot_info_t info);
    info_read_t result;
    result = info_decode(word);
    checked++;
    if (result.error || result.uncorrectable || result.info != info || info_error(word)) begin
      errors++;
      $display("FAIL clean word %h read as error %b uncorrectable %b", word, result.error,
               result.uncorrectable);
    end
  endfunction

  function automatic void expect_corrected(input info_word_t word, input slot_info_t info,
                                           input int position);
    info_read_t result;
    result = info_decode(word);
    checked++;
    if (!result.error || result.uncorrectable || result.info != info || !info_error(word)) begin
      errors++;
      $display("FAIL bit %0d of %h: info %h, error %b, uncorrectable %b", position, word,
               result.info, result.error, result.uncorrectable);
    end
  endfunction

  function automatic void expect_flagged(input info_word_t word, input int first, input int second);
    info_read_t result;
    result = info_decode(word);
    checked++;
    if (!result.error || !result.uncorrectable || !info_error(word)) begin
      errors++;
      $display("FAIL bits %0d and %0d of %h not flagged uncorrectable", first, second, word);
    end
  endfunction

  initial begin
    slot_info_t info;
    info_word_t word;
    info_word_t flipped;

    // Every single and double flip of random words, all zeros and all ones
    for (int n = 0; n < WORDS; n++) begin
      if (n == 0) info = '0;
      else if (n == 1) info = '1;
      else info = slot_info_t'($urandom());
      word = info_encode(info);
      expect_clean(word, info);
      for (int i = 0; i < INFO_WORD_BITS; i++) begin
        flipped = word;
        flipped[i] = !flipped[i];
        expect_corrected(flipped, info, i);
        for (int j = i + 1; j < INFO_WORD_BITS; j++) begin
          flipped = word;
          flipped[i] = !flipped[i];
          flipped[j] = !flipped[j];
          expect_flagged(flipped, i, j);
        end
      end
    end

    $display("words checked %0d, errors %0d", checked, errors);
    if (errors == 0 && checked > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
