module tb_gv_modadd;
  import gv_pkg::*;

  `include "tb_curve.svh"

  localparam logic [FIELD_BITS-1:0] P_MOD = CURVE_P[FIELD_BITS-1:0];
  localparam int TAG_BITS = 16;
  localparam int EDGES = 6;
  localparam int RANDOM_CYCLES = 20000;

  typedef logic [FIELD_BITS-1:0] elem_t;
  typedef logic [FIELD_BITS+1:0] wide_t;

  typedef struct {
    elem_t sum;
    logic [TAG_BITS-1:0] tag;
    bit sub;
    elem_t a;
    elem_t b;
  } expect_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid, sub, out_valid;
  elem_t a, b, sum;
  logic [TAG_BITS-1:0] tag_in, tag_out;

  always #5 clk = ~clk;

  gv_modadd #(
      .WIDTH   (FIELD_BITS),
      .MODULUS (P_MOD),
      .TAG_BITS(TAG_BITS)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .sub_i      (sub),
      .a_i        (a),
      .b_i        (b),
      .tag_i      (tag_in),
      .out_valid_o(out_valid),
      .sum_o      (sum),
      .tag_o      (tag_out)
  );

  // REFERENCE
  function automatic elem_t reference(input bit subtract, input elem_t x, input elem_t y);
    wide_t value;
    if (subtract) value = wide_t'(x) + wide_t'(P_MOD) - wide_t'(y);
    else value = wide_t'(x) + wide_t'(y);
    if (value >= wide_t'(P_MOD)) value = value - wide_t'(P_MOD);
    return elem_t'(value);
  endfunction

  elem_t edge_value[EDGES];

  function automatic elem_t random_element();
    logic [FIELD_BITS+63:0] value;
    value = '0;
    for (int i = 0; i < (FIELD_BITS + 95) / 32; i++) begin
      value = (value << 32) | ($bits(value))'($urandom);
    end
    return elem_t'(value % ($bits(value))'(P_MOD));
  endfunction

  function automatic elem_t pick(input int edge_percent);
    int index;
    index = $urandom % EDGES;
    if (($urandom % 100) < edge_percent) return edge_value[index];
    return random_element();
  endfunction

  // SCOREBOARD
  expect_t expected[int];
  int cycle, errors, checked, add_count, sub_count;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check_output();
    if (expected.exists(cycle)) begin
      expect_t e;
      e = expected[cycle];
      if (out_valid !== 1'b1) fail("missing result");
      if (tag_out !== e.tag) fail($sformatf("tag %h, expected %h", tag_out, e.tag));
      if (sum !== e.sum) begin
        fail($sformatf(
             "%s a %h b %h: sum %h, expected %h", e.sub ? "sub" : "add", e.a, e.b, sum, e.sum));
      end
      expected.delete(cycle);
      checked++;
    end else if (out_valid !== 1'b0) begin
      fail("unexpected result");
    end
  endtask

  task automatic issue(input bit valid, input bit subtract, input elem_t x, input elem_t y);
    @(negedge clk);
    cycle++;
    check_output();
    in_valid = valid;
    sub = subtract;
    a = x;
    b = y;
    tag_in = TAG_BITS'($urandom);
    if (valid) begin
      expect_t e;
      e.sum = reference(subtract, x, y);
      e.tag = tag_in;
      e.sub = subtract;
      e.a = x;
      e.b = y;
      expected[cycle+MODADD_LATENCY] = e;
      if (subtract) sub_count++;
      else add_count++;
    end
  endtask

  initial begin
    $display("tb_gv_modadd: %s, FIELD_BITS %0d", CURVE_NAME, FIELD_BITS);
    edge_value[0] = '0;
    edge_value[1] = elem_t'(1);
    edge_value[2] = P_MOD - elem_t'(1);
    edge_value[3] = P_MOD - elem_t'(2);
    edge_value[4] = P_MOD >> 1;
    edge_value[5] = (P_MOD >> 1) + elem_t'(1);

    in_valid = 1'b0;
    sub = 1'b0;
    a = '0;
    b = '0;
    tag_in = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // every edge pair both ways
    for (int i = 0; i < EDGES; i++) begin
      for (int j = 0; j < EDGES; j++) begin
        issue(1'b1, 1'b0, edge_value[i], edge_value[j]);
        issue(1'b1, 1'b1, edge_value[i], edge_value[j]);
      end
    end

    // random operands and gaps
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      issue(($urandom % 4) != 0, 1'($urandom % 2), pick(20), pick(20));
    end

    repeat (MODADD_LATENCY + 2) issue(1'b0, 1'b0, '0, '0);
    if (expected.num() != 0) fail($sformatf("%0d results never returned", expected.num()));

    $display("results checked %0d (%0d add, %0d sub)", checked, add_count, sub_count);
    if (errors == 0 && checked > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
