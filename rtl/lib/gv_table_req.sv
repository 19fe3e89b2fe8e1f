// Request registers of one table on a shared table bus.
module gv_table_req #(
    parameter int                 ID_BITS       = 2,
    parameter logic [ID_BITS-1:0] OWN_ID        = '0,
    parameter int                 REF_BANK_BITS = 4,
    parameter int                 REF_ADDR_BITS = 12,
    parameter int                 BANK_BITS     = REF_BANK_BITS,
    parameter int                 ADDR_BITS     = REF_ADDR_BITS,
    parameter int                 DATA_BITS     = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // SHARED BUS
    input logic                     we_i,
    input logic [      ID_BITS-1:0] wid_i,
    input logic [REF_BANK_BITS-1:0] wbank_i,
    input logic [REF_ADDR_BITS-1:0] waddr_i,
    input logic [    DATA_BITS-1:0] wdata_i,
    input logic                     re_i,
    input logic [      ID_BITS-1:0] rid_i,
    input logic [REF_BANK_BITS-1:0] rbank_i,
    input logic [REF_ADDR_BITS-1:0] raddr_i,

    // OWN REQUESTS, ONE CYCLE LATER
    output logic                 we_o,
    output logic [BANK_BITS-1:0] wbank_o,
    output logic [ADDR_BITS-1:0] waddr_o,
    output logic [DATA_BITS-1:0] wdata_o,
    output logic                 re_o,
    output logic [BANK_BITS-1:0] rbank_o,
    output logic [ADDR_BITS-1:0] raddr_o
);

  `include "gv_assert.svh"

  // DECODE
  logic write_own, read_own;

  assign write_own = we_i && (wid_i == OWN_ID);
  assign read_own  = re_i && (rid_i == OWN_ID);

  // STROBES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_o <= 1'b0;
      re_o <= 1'b0;
    end else begin
      we_o <= write_own;
      re_o <= read_own;
    end
  end

  // FIELDS
  // Fields load only with a request of this table, so the wide write data
  // does not toggle with the traffic of the other tables.
  always_ff @(posedge clk_i) begin
    if (write_own) begin
      wbank_o <= BANK_BITS'(wbank_i);
      waddr_o <= ADDR_BITS'(waddr_i);
      wdata_o <= wdata_i;
    end
    if (read_own) begin
      rbank_o <= BANK_BITS'(rbank_i);
      raddr_o <= ADDR_BITS'(raddr_i);
    end
  end

  // ASSERTIONS
  `GV_ASSERT_KNOWN(table_strobes_known, {we_i, re_i})
  // The compares are 32 bits wide, because the own fields can be as wide as the bus.
  `GV_ASSERT(table_write_fits,
             write_own |-> ((32'(wbank_i) >> BANK_BITS) == 0) && ((32'(waddr_i) >> ADDR_BITS) == 0))
  `GV_ASSERT(table_read_fits,
             read_own |-> ((32'(rbank_i) >> BANK_BITS) == 0) && ((32'(raddr_i) >> ADDR_BITS) == 0))
  `GV_ASSERT(table_write_known, write_own |-> !$isunknown({wbank_i, waddr_i, wdata_i}))
  `GV_ASSERT(table_read_known, read_own |-> !$isunknown({rbank_i, raddr_i}))

endmodule
