// Two-port RAM with Hsiao SEC-DED on every 64-bit word of an entry.
module gv_ecc_ram #(
    parameter  int DATA_BITS = 256,
    parameter  int DEPTH     = 256,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CHUNKS    = (DATA_BITS + gv_secded_pkg::ECC_DATA_BITS - 1) / gv_secded_pkg::ECC_DATA_BITS
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] waddr_i,
    input  logic [DATA_BITS-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [ADDR_BITS-1:0] raddr_i,
    output logic                 rvalid_o,         // READ_LATENCY cycles after re_i
    output logic [DATA_BITS-1:0] rdata_o,
    output logic                 corrected_o,      // one or more words corrected
    output logic                 uncorrectable_o   // one or more words lost
);

  import gv_secded_pkg::*;

  `include "gv_assert.svh"

  localparam int WORD_BITS = CHUNKS * ECC_WORD_BITS;
  localparam int PAD_BITS = CHUNKS * ECC_DATA_BITS;

  // ENCODE
  // The encoder is registered, so the write reaches the array one cycle
  // after we_i. A read must come at least two cycles after the write of its
  // address.
  logic [PAD_BITS-1:0] wdata_pad;
  logic [WORD_BITS-1:0] wword;
  logic we_q;
  logic [ADDR_BITS-1:0] waddr_q;

  assign wdata_pad = PAD_BITS'(wdata_i);

  for (genvar c = 0; c < CHUNKS; c++) begin : g_enc
    gv_secded_enc u_enc (
        .clk_i (clk_i),
        .data_i(wdata_pad[c*ECC_DATA_BITS+:ECC_DATA_BITS]),
        .word_o(wword[c*ECC_WORD_BITS+:ECC_WORD_BITS])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
    end else begin
      we_q <= we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    waddr_q <= waddr_i;
  end

  // ARRAY
  logic [WORD_BITS-1:0] rword;

  gv_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_q),
      .waddr_i(waddr_q),
      .wdata_i(wword),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rword)
  );

  // DECODE
  logic [PAD_BITS-1:0] rdata_pad;
  logic [CHUNKS-1:0] chunk_corrected, chunk_lost;

  for (genvar c = 0; c < CHUNKS; c++) begin : g_dec
    gv_secded_dec u_dec (
        .clk_i          (clk_i),
        .word_i         (rword[c*ECC_WORD_BITS+:ECC_WORD_BITS]),
        .data_o         (rdata_pad[c*ECC_DATA_BITS+:ECC_DATA_BITS]),
        .corrected_o    (chunk_corrected[c]),
        .uncorrectable_o(chunk_lost[c])
    );
  end

  logic [2:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], re_i};
    end
  end

  assign rvalid_o = valid_q[2];
  assign rdata_o = rdata_pad[DATA_BITS-1:0];
  assign corrected_o = rvalid_o && (|chunk_corrected);
  assign uncorrectable_o = rvalid_o && (|chunk_lost);

  // UNUSED PAD
  if (PAD_BITS > DATA_BITS) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata_pad[PAD_BITS-1:DATA_BITS];
  end

  // ASSERTIONS
  `GV_ASSERT_KNOWN(ecc_ram_we_known, we_i)
  `GV_ASSERT_KNOWN(ecc_ram_re_known, re_i)
  `GV_ASSERT(ecc_ram_waddr_range, we_i |-> (int'(waddr_i) < DEPTH))
  `GV_ASSERT(ecc_ram_raddr_range, re_i |-> (int'(raddr_i) < DEPTH))
  `GV_ASSERT(ecc_ram_read_after_write, (re_i && we_q) |-> (raddr_i != waddr_q))

endmodule
