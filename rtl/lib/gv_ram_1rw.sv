// Single-port RAM wrapper with one-cycle read latency.
module gv_ram_1rw #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // BEHAVIORAL ARRAY
  // Macro mapping for the layout build replaces this array; simulation
  // models of the macros keep the same mem layout so that the testbench
  // can reach every word.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_o <= mem[addr_i];
    end
  end

`ifndef SYNTHESIS
  always_ff @(posedge clk_i) begin
    if (req_i && !$isunknown(addr_i)) begin
      assert (int'(addr_i) < DEPTH)
      else $error("%m: address %0d out of range", addr_i);
    end
  end
`endif

endmodule
