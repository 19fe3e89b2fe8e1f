// Product path of the table builds, with the results of both scaling copies compared.
module gv_ntt_setup_prod
  import gv_ntt_pkg::*;
  import gv_ntt_setup_pkg::*;
#(
    parameter int FIELD_BITS = 255
) (
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input logic entry_valid_i,  // read-back word times the block power, never waits
    input logic [FIELD_BITS-1:0] entry_a_i,
    input logic [FIELD_BITS-1:0] entry_b_i,
    input logic direct_valid_i,  // held until taken
    input logic [FIELD_BITS-1:0] direct_a_i,
    input logic [FIELD_BITS-1:0] direct_b_i,
    input prod_kind_e direct_kind_i,
    output logic direct_take_o,
    input logic quiet_i,
    input logic epoch_step_i,  // products in flight become stale
    output logic idle_o,
    output logic waiting_o,  // products of this epoch in flight
    output logic arrival_o,  // a result of this epoch came back

    // SCALE BUILD PORT
    output logic                      build_valid_o,
    output logic [    FIELD_BITS-1:0] build_a_o,
    output logic [    FIELD_BITS-1:0] build_b_o,
    output logic [BUILD_TAG_BITS-1:0] build_tag_o,
    input  logic                      build_valid_i,
    input  logic [    FIELD_BITS-1:0] build_result_a_i,
    input  logic [    FIELD_BITS-1:0] build_result_b_i,
    input  logic [BUILD_TAG_BITS-1:0] build_tag_i,

    // RESULT
    output logic                        result_valid_o,
    output prod_kind_e                  result_kind_o,
    output logic       [FIELD_BITS-1:0] result_data_o,   // copy a
    output logic                        result_equal_o,  // both copies agree
    output logic                        result_one_o     // copy a is the plain integer one
);

  `include "gv_assert.svh"

  localparam logic [FIELD_BITS-1:0] P_MOD = FIELD_BITS'(gv_ntt_field_pkg::field_p(FIELD_BITS));
  localparam logic [FIELD_BITS-1:0] PLAIN_ONE = FIELD_BITS'(1);
  localparam int COUNT_BITS_PROD = 7;

  // EPOCH
  // A product comes back with the epoch it was issued in. The scaling stage
  // drops build products on its own flush, so after a failed or cancelled
  // attempt nothing waits for the old ones, and a late one is ignored.
  logic [EPOCH_BITS-1:0] epoch_q;
  logic arrival;

  assign arrival = build_valid_i && (build_tag_i[BUILD_TAG_BITS-1-:EPOCH_BITS] == epoch_q);

  // ISSUE
  logic build_valid_q;
  logic [FIELD_BITS-1:0] build_a_q, build_b_q;
  prod_kind_e build_kind_q;
  logic [COUNT_BITS_PROD-1:0] outstanding_q;

  assign direct_take_o = direct_valid_i && !entry_valid_i && !quiet_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_valid_q <= 1'b0;
      outstanding_q <= '0;
      epoch_q <= '0;
    end else begin
      build_valid_q <= (entry_valid_i || direct_take_o) && !epoch_step_i;
      if (epoch_step_i) begin
        epoch_q <= epoch_q + 1'b1;
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + COUNT_BITS_PROD'(build_valid_q) -
            COUNT_BITS_PROD'(arrival);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_i) begin
      build_a_q <= entry_a_i;
      build_b_q <= entry_b_i;
      build_kind_q <= PROD_ENTRY;
    end else begin
      build_a_q <= direct_a_i;
      build_b_q <= direct_b_i;
      build_kind_q <= direct_kind_i;
    end
  end

  assign build_valid_o = build_valid_q;
  assign build_a_o = build_a_q;
  assign build_b_o = build_b_q;
  assign build_tag_o = {epoch_q, build_kind_q};

  // RESULTS
  logic result1_valid_q, result2_valid_q, result3_valid_q;
  prod_kind_e result1_kind_q, result2_kind_q, result3_kind_q;
  logic [FIELD_BITS-1:0] result1_a_q, result1_b_q, result2_a_q, result3_a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result1_valid_q <= 1'b0;
      result2_valid_q <= 1'b0;
      result3_valid_q <= 1'b0;
    end else begin
      result1_valid_q <= arrival && !epoch_step_i;
      result2_valid_q <= result1_valid_q && !epoch_step_i;
      result3_valid_q <= result2_valid_q && !epoch_step_i;
    end
  end

  always_ff @(posedge clk_i) begin
    result1_a_q <= build_result_a_i;
    result1_b_q <= build_result_b_i;
    result1_kind_q <= prod_kind_e'(build_tag_i[1:0]);
    result2_a_q <= result1_a_q;
    result2_kind_q <= result1_kind_q;
    result3_a_q <= result2_a_q;
    result3_kind_q <= result2_kind_q;
  end

  gv_ntt_setup_equal #(
      .WIDTH(FIELD_BITS)
  ) u_copies_equal (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (result1_a_q),
      .b_i    (result1_b_q),
      .equal_o(result_equal_o)
  );

  gv_ntt_setup_equal #(
      .WIDTH(FIELD_BITS)
  ) u_one_equal (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (result1_a_q),
      .b_i    (PLAIN_ONE),
      .equal_o(result_one_o)
  );

  assign result_valid_o = result3_valid_q;
  assign result_kind_o = result3_kind_q;
  assign result_data_o = result3_a_q;
  assign idle_o = !build_valid_q && (outstanding_q == '0) && !result1_valid_q && !result2_valid_q &&
      !result3_valid_q;
  assign waiting_o = build_valid_q || (outstanding_q != '0);
  assign arrival_o = arrival;

  // ASSERTIONS
  `GV_ASSERT_KNOWN(prod_valid_known, build_valid_o)
  `GV_ASSERT(prod_operands_reduced, build_valid_o |-> (build_a_o < P_MOD) && (build_b_o < P_MOD))
  `GV_ASSERT(prod_result_expected, arrival |-> (outstanding_q != '0) || build_valid_q)
  `GV_ASSERT(prod_outstanding_bounded, outstanding_q < COUNT_BITS_PROD'(64))
  `GV_ASSERT(prod_direct_held,
             direct_valid_i && !direct_take_o && !quiet_i && !epoch_step_i |=> direct_valid_i)

endmodule
