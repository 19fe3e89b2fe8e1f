// Encoding, range, bus-error and parity checks on assembled elements, in index order.
module gv_ingest_check
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int POINT_BEATS = 3,
    parameter logic [FIELD_BITS-1:0] P_MOD = gv_curve_pkg::BLS12_381_P[FIELD_BITS-1:0],
    parameter logic [SCALAR_FIELD_BITS-1:0] R_ORDER = gv_curve_pkg::BLS12_381_ORDER
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    input  logic                                       pass_start_i,
    input  logic                                       advance_i,
    input  logic                                       in_valid_i,
    input  logic       [               INDEX_BITS-1:0] in_index_i,
    input  logic                                       in_last_i,
    input  logic       [POINT_BEATS*AXI_DATA_BITS-1:0] in_point_i,
    input  logic       [            AXI_DATA_BITS-1:0] in_scalar_i,
    input  logic                                       in_bus_error_i,
    input  logic                                       in_parity_error_i,
    output logic                                       out_valid_o,
    output elem_meta_t                                 out_meta_o,
    output logic       [               FIELD_BITS-1:0] out_x_o,
    output logic       [               FIELD_BITS-1:0] out_y_o,
    output logic       [        SCALAR_FIELD_BITS-1:0] out_scalar_o,
    output logic                                       out_bad_o,
    output reason_e                                    out_reason_o,
    output logic                                       parity_fail_o,
    output logic                                       busy_o,
    output logic                                       stopped_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int CB = container_bits(FIELD_BITS);
  localparam int POINT_BITS = POINT_BEATS * AXI_DATA_BITS;
  localparam int PAD_BITS = POINT_BITS - 2 * CB;
  localparam int CHUNK = 64;
  localparam int FIELD_CHUNKS = CB / CHUNK;
  localparam int SCALAR_CHUNKS = SCALAR_FIELD_BITS / CHUNK;
  localparam logic [CB-1:0] P_WIDE = CB'(P_MOD);

  // CONTAINER FIELDS
  logic [CB-1:0] x_container, y_container, x_value, y_value;
  logic flag_c, flag_i, flag_s, y_flags, pad_nonzero;

  assign x_container = in_point_i[CB-1:0];
  assign y_container = in_point_i[2*CB-1:CB];
  assign flag_c = x_container[CB-1];
  assign flag_i = x_container[CB-2];
  assign flag_s = x_container[CB-3];
  assign y_flags = |y_container[CB-1:CB-3];
  assign x_value = {3'b000, x_container[CB-4:0]};
  assign y_value = {3'b000, y_container[CB-4:0]};

  if (PAD_BITS > 0) begin : g_pad
    assign pad_nonzero = |in_point_i[POINT_BITS-1:2*CB];
  end else begin : g_no_pad
    assign pad_nonzero = 1'b0;
  end

  // STAGE 2: CHUNK COMPARES AND ENCODING
  logic stage2_valid_q;
  logic [INDEX_BITS-1:0] index2_q;
  logic last2_q, infinity2_q, bus_error2_q, encoding2_q, parity2_q;
  logic [FE-1:0] x2_q, y2_q;
  logic [SCALAR_FIELD_BITS-1:0] scalar2_q;
  logic [FIELD_CHUNKS-1:0] x_lt2_q, x_eq2_q, y_lt2_q, y_eq2_q;
  logic [SCALAR_CHUNKS-1:0] k_lt2_q, k_eq2_q;
  logic stopped_q, suspect_q;
  logic found_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else if (flush_i || stopped_q || found_bad) begin
      stage2_valid_q <= 1'b0;
    end else if (advance_i) begin
      stage2_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && in_valid_i) begin
      index2_q <= in_index_i;
      last2_q <= in_last_i;
      infinity2_q <= flag_i;
      bus_error2_q <= in_bus_error_i;
      parity2_q <= in_parity_error_i;
      encoding2_q <= flag_c || flag_s || y_flags || pad_nonzero ||
          (flag_i && ((x_value != '0) || (y_value != '0)));
      x2_q <= x_container[FE-1:0];
      y2_q <= y_container[FE-1:0];
      scalar2_q <= in_scalar_i;
      for (int chunk = 0; chunk < FIELD_CHUNKS; chunk++) begin
        x_lt2_q[chunk] <= x_value[chunk*CHUNK+:CHUNK] < P_WIDE[chunk*CHUNK+:CHUNK];
        x_eq2_q[chunk] <= x_value[chunk*CHUNK+:CHUNK] == P_WIDE[chunk*CHUNK+:CHUNK];
        y_lt2_q[chunk] <= y_value[chunk*CHUNK+:CHUNK] < P_WIDE[chunk*CHUNK+:CHUNK];
        y_eq2_q[chunk] <= y_value[chunk*CHUNK+:CHUNK] == P_WIDE[chunk*CHUNK+:CHUNK];
      end
      for (int chunk = 0; chunk < SCALAR_CHUNKS; chunk++) begin
        k_lt2_q[chunk] <= in_scalar_i[chunk*CHUNK+:CHUNK] < R_ORDER[chunk*CHUNK+:CHUNK];
        k_eq2_q[chunk] <= in_scalar_i[chunk*CHUNK+:CHUNK] == R_ORDER[chunk*CHUNK+:CHUNK];
      end
    end
  end

  // STAGE 3: VERDICT AND OUTPUT REGISTER
  function automatic logic below(input logic [7:0] lt, input logic [7:0] eq, input int chunks);
    logic result;
    result = 1'b0;
    for (int chunk = 0; chunk < chunks; chunk++) begin
      result = lt[chunk] || (eq[chunk] && result);
    end
    return result;
  endfunction

  logic x_bad, y_bad, k_bad, bad2;
  reason_e reason2;

  assign x_bad = !below(8'(x_lt2_q), 8'(x_eq2_q), FIELD_CHUNKS);
  assign y_bad = !below(8'(y_lt2_q), 8'(y_eq2_q), FIELD_CHUNKS);
  assign k_bad = !below(8'(k_lt2_q), 8'(k_eq2_q), SCALAR_CHUNKS);
  assign bad2  = bus_error2_q || encoding2_q || x_bad || y_bad || k_bad;

  always_comb begin
    if (bus_error2_q) reason2 = RSN_BUS_ERROR;
    else if (encoding2_q) reason2 = RSN_ENCODING;
    else if (x_bad) reason2 = RSN_X_RANGE;
    else if (y_bad) reason2 = RSN_Y_RANGE;
    else if (k_bad) reason2 = RSN_SCALAR_RANGE;
    else reason2 = RSN_NONE;
  end

  // SUSPECT ELEMENTS
  // From an element with a landing parity error to the end of the pass,
  // every element goes on as the point at infinity with no verdict. Its
  // data cannot be trusted, and a later bad element may hide a lower one, so
  // the window is failed and the retry reads and checks them all again.
  logic quiet2, parity_take;

  assign quiet2 = parity2_q || suspect_q;
  assign parity_take = advance_i && stage2_valid_q && parity2_q && !stopped_q && !flush_i;

  logic stage3_valid_q;

  assign found_bad = advance_i && stage2_valid_q && bad2 && !quiet2 && !stopped_q && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid_q <= 1'b0;
    end else if (flush_i) begin
      stage3_valid_q <= 1'b0;
    end else if (advance_i) begin
      stage3_valid_q <= stage2_valid_q && !stopped_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && stage2_valid_q) begin
      out_bad_o <= bad2 && !quiet2;
      out_reason_o <= quiet2 ? RSN_NONE : reason2;
      out_meta_o.index <= index2_q;
      out_meta_o.infinity <= infinity2_q || quiet2;
      out_meta_o.last <= last2_q;
      out_x_o <= x2_q;
      out_y_o <= y2_q;
      out_scalar_o <= scalar2_q;
    end
  end

  assign out_valid_o = stage3_valid_q;

  // STOP AT A BAD ELEMENT
  // The bad element goes on with its reason, so that the hold buffer can
  // report it once every lower element has passed the on-curve check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (flush_i || pass_start_i) begin
      stopped_q <= 1'b0;
    end else if (found_bad) begin
      stopped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      suspect_q <= 1'b0;
      parity_fail_o <= 1'b0;
    end else if (flush_i || pass_start_i) begin
      suspect_q <= 1'b0;
      parity_fail_o <= 1'b0;
    end else begin
      if (parity_take) suspect_q <= 1'b1;
      parity_fail_o <= parity_take;
    end
  end

  assign stopped_o = stopped_q;
  assign busy_o = stage2_valid_q || stage3_valid_q;

  // ASSERTIONS
  `GV_ASSERT(check_nothing_after_stop, stopped_q |-> !stage2_valid_q)
  `GV_ASSERT(check_bad_last, (stopped_q && out_valid_o) |-> out_bad_o)
  `GV_ASSERT(check_stop_on_bad, (out_valid_o && out_bad_o) |-> stopped_q)
  `GV_ASSERT(check_reason_known, out_valid_o |-> !$isunknown(out_reason_o))
  `GV_ASSERT(check_suspect_quiet, (out_valid_o && suspect_q) |-> !out_bad_o)
  `GV_ASSERT(check_suspect_no_stop, suspect_q |-> !found_bad)

endmodule
