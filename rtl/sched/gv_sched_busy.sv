// Busy bit of every bucket in flops, read through a three-stage mux tree, with bank parity.
module gv_sched_busy #(
    parameter  int ADDR_BITS = 12,
    localparam int BUCKETS   = 1 << ADDR_BITS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // one read in flight per stage, each stage with the bucket of its own op
    input  logic [ADDR_BITS-1:0] first_bucket_i,
    input  logic [ADDR_BITS-1:0] second_bucket_i,
    input  logic [ADDR_BITS-1:0] third_bucket_i,
    output logic                 busy_o,           // as it was two cycles before

    input logic                 we_i,
    input logic [ADDR_BITS-1:0] waddr_i,
    input logic                 wdata_i,

    output logic parity_error_o
);

  `include "gv_assert.svh"

  // Each level selects among at most 32 inputs.
  localparam int LEVEL_BITS = 5;
  localparam int FIRST_BITS = (ADDR_BITS < LEVEL_BITS) ? ADDR_BITS : LEVEL_BITS;
  localparam int REST_BITS = ADDR_BITS - FIRST_BITS;
  localparam int SECOND_BITS = (REST_BITS < LEVEL_BITS) ? REST_BITS : LEVEL_BITS;
  localparam int THIRD_BITS = REST_BITS - SECOND_BITS;
  localparam int FIRST_GROUPS = BUCKETS >> FIRST_BITS;
  localparam int SECOND_GROUPS = FIRST_GROUPS >> SECOND_BITS;
  localparam int FIRST_SPAN = 1 << FIRST_BITS;

  logic [FIRST_SPAN-1:0] busy_q[FIRST_GROUPS];  // banks of one first-level mux each
  logic [FIRST_GROUPS-1:0] parity_q;  // of each bank
  logic [FIRST_GROUPS-1:0] first_q;
  logic [SECOND_GROUPS-1:0] second_q;

  // BUSY BITS
  // The write is registered before it fans out to the banks, so a write is
  // seen by reads two cycles after it is made.
  logic write_q, wdata_q;
  logic [ADDR_BITS-1:0] waddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      waddr_q <= '0;
      wdata_q <= 1'b0;
    end else begin
      write_q <= we_i && !clear_i;
      waddr_q <= waddr_i;
      wdata_q <= wdata_i;
    end
  end

  // A write flips its bank's parity exactly when it changes the bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int group = 0; group < FIRST_GROUPS; group++) busy_q[group] <= '0;
      parity_q <= '0;
    end else if (clear_i) begin
      for (int group = 0; group < FIRST_GROUPS; group++) busy_q[group] <= '0;
      parity_q <= '0;
    end else begin
      for (int group = 0; group < FIRST_GROUPS; group++) begin
        if (write_q && ((int'(waddr_q) >> FIRST_BITS) == group)) begin
          busy_q[group][waddr_q[FIRST_BITS-1:0]] <= wdata_q;
          parity_q[group] <= parity_q[group] ^ busy_q[group][waddr_q[FIRST_BITS-1:0]] ^ wdata_q;
        end
      end
    end
  end

  // BANK CHECK
  // Every bank is checked in every cycle, one register stage for the bank
  // parities and one for their OR.
  logic [FIRST_GROUPS-1:0] bank_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_error_q   <= '0;
      parity_error_o <= 1'b0;
    end else if (clear_i) begin
      bank_error_q   <= '0;
      parity_error_o <= 1'b0;
    end else begin
      for (int group = 0; group < FIRST_GROUPS; group++) begin
        bank_error_q[group] <= ^{busy_q[group], parity_q[group]};
      end
      parity_error_o <= |bank_error_q;
    end
  end

  // FIRST LEVEL
  logic [FIRST_BITS-1:0] first_sel;
  assign first_sel = first_bucket_i[FIRST_BITS-1:0];

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < FIRST_GROUPS; group++) first_q[group] <= busy_q[group][first_sel];
  end

  // SECOND LEVEL
  if (SECOND_BITS > 0) begin : g_second_mux
    logic [SECOND_BITS-1:0] second_sel;
    assign second_sel = second_bucket_i[FIRST_BITS+:SECOND_BITS];
    for (genvar group = 0; group < SECOND_GROUPS; group++) begin : g_group
      logic [(1<<SECOND_BITS)-1:0] leaves;
      assign leaves = first_q[group*(1<<SECOND_BITS)+:(1<<SECOND_BITS)];
      always_ff @(posedge clk_i) second_q[group] <= leaves[second_sel];
    end
  end else begin : g_second_pass
    always_ff @(posedge clk_i) second_q <= first_q;
  end

  // THIRD LEVEL
  if (THIRD_BITS > 0) begin : g_third_mux
    logic [THIRD_BITS-1:0] third_sel;
    assign third_sel = third_bucket_i[FIRST_BITS+SECOND_BITS+:THIRD_BITS];
    assign busy_o = second_q[third_sel];
  end else begin : g_third_pass
    assign busy_o = second_q[0];
  end

  // Index bits that a level does not use are left to the other stages.
  logic unused_bits;
  assign unused_bits = ^{first_bucket_i, second_bucket_i, third_bucket_i};

  `GV_ASSERT_KNOWN(busy_write_known, we_i)
  `GV_ASSERT(busy_no_parity_error, !parity_error_o)

endmodule
