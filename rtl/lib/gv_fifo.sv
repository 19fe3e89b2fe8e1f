// Flop FIFO with valid/ready on both sides and first-word fall-through.
module gv_fifo
#(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     WIDTH-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     WIDTH-1:0] out_data_o,
    output logic [CNT_BITS-1:0] count_o
);

`include "gv_assert.svh"

  // Entries are a register bank, not a memory, because FIFOs stay shallow.
  // The bank has a row for every pointer value, so the read never passes its
  // end. Rows from DEPTH up are never written, and synthesis drops them.
  localparam int ROWS = 1 << PTR_BITS;

  logic [ROWS-1:0][WIDTH-1:0] store_q;
  logic [PTR_BITS-1:0] rd_ptr_q, wr_ptr_q;
  logic [CNT_BITS-1:0] count_q;
  logic push, pop;

  assign in_ready_o = (count_q != CNT_BITS'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = store_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (ptr == PTR_BITS'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push && (int'(wr_ptr_q) < DEPTH)) store_q[wr_ptr_q] <= in_data_i;
  end

  `GV_ASSERT_HANDSHAKE(fifo_out, out_valid_o, out_ready_i || flush_i, out_data_o)
  `GV_ASSERT(fifo_read_range, int'(rd_ptr_q) < DEPTH)
  `GV_ASSERT(fifo_write_range, int'(wr_ptr_q) < DEPTH)
  `GV_ASSERT(fifo_count_range, int'(count_q) <= DEPTH)

endmodule
