// Range check of a whole read beat against the field modulus, compared in chunks.
module gv_ntt_fetch_range #(
    parameter int FIELD_BITS = 255,
    parameter int TAG_BITS   = 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  logic                             in_valid_i,
    input  logic [gv_pkg::AXI_DATA_BITS-1:0] in_data_i,
    input  logic [             TAG_BITS-1:0] in_tag_i,
    output logic                             out_valid_o,  // cycle after in_valid_i
    output logic                             out_over_o,   // beat at or above p
    output logic [             TAG_BITS-1:0] out_tag_o
);

  `include "gv_assert.svh"

  localparam int BEAT_BITS = gv_pkg::AXI_DATA_BITS;
  localparam int CHUNK_BITS = 64;
  localparam int CHUNKS = BEAT_BITS / CHUNK_BITS;
  localparam logic [BEAT_BITS-1:0] MODULUS = gv_ntt_field_pkg::field_p(FIELD_BITS);

  // CHUNK COMPARES
  // p is below 2^FIELD_BITS, so a beat below p also has every bit from
  // FIELD_BITS up clear, and one compare of all 256 bits covers both rules.
  logic [CHUNKS-1:0] below_q, equal_q;
  logic valid_q;
  logic [TAG_BITS-1:0] tag_q;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam logic [CHUNK_BITS-1:0] PART = MODULUS[chunk*CHUNK_BITS+:CHUNK_BITS];
    logic [CHUNK_BITS-1:0] part;

    assign part = in_data_i[chunk*CHUNK_BITS+:CHUNK_BITS];

    // Chunks above a narrow field must be zero, and nothing is below zero.
    if (PART == '0) begin : g_high
      always_ff @(posedge clk_i) begin
        below_q[chunk] <= 1'b0;
        equal_q[chunk] <= (part == '0);
      end
    end else begin : g_compare
      always_ff @(posedge clk_i) begin
        below_q[chunk] <= part < PART;
        equal_q[chunk] <= part == PART;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= in_tag_i;
  end

  // COMBINE, LOW CHUNK FIRST
  logic below;

  always_comb begin
    below = 1'b0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      below = below_q[chunk] || (equal_q[chunk] && below);
    end
  end

  assign out_valid_o = valid_q;
  assign out_over_o  = !below;
  assign out_tag_o   = tag_q;

  // ASSERTIONS
  `GV_ASSERT_KNOWN(range_valid_known, in_valid_i)
  `GV_ASSERT(range_modulus_set, MODULUS != '0)

endmodule
