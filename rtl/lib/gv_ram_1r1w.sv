// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
module gv_ram_1r1w #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [ADDR_BITS-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // BEHAVIORAL ARRAY
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

`ifndef SYNTHESIS
  // A read of the address written in the same cycle is not defined for the
  // macros, so callers forward the write data themselves.
  always_ff @(posedge clk_i) begin
    if (re_i && we_i && !$isunknown({raddr_i, waddr_i})) begin
      assert (raddr_i != waddr_i)
      else $error("%m: read and write of address %0d in one cycle", raddr_i);
    end
    if (we_i && !$isunknown(waddr_i)) begin
      assert (int'(waddr_i) < DEPTH)
      else $error("%m: write address %0d out of range", waddr_i);
    end
    if (re_i && !$isunknown(raddr_i)) begin
      assert (int'(raddr_i) < DEPTH)
      else $error("%m: read address %0d out of range", raddr_i);
    end
  end
`endif

endmodule
