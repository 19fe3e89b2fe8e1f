// Queue held in a RAM, with a two-entry output buffer for one pop per cycle.
module gv_sched_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_BITS = $clog2(DEPTH + 3)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  push_i,
    input  logic [     WIDTH-1:0] push_data_i,
    output logic                  out_valid_o,
    input  logic                  pop_i,
    output logic [     WIDTH-1:0] out_data_o,
    output logic [COUNT_BITS-1:0] count_o
);

  `include "gv_assert.svh"

  localparam int BUFFER_DEPTH = 2;
  localparam int BUFFER_COUNT_BITS = $clog2(BUFFER_DEPTH + 1);

  logic [ADDR_BITS-1:0] wr_ptr_q, rd_ptr_q;
  logic [COUNT_BITS-1:0] ram_count_q;
  logic read_q;
  logic read;
  logic [WIDTH-1:0] read_data;
  logic [BUFFER_COUNT_BITS-1:0] buffer_count;
  logic buffer_ready;

  function automatic logic [ADDR_BITS-1:0] next_ptr(input logic [ADDR_BITS-1:0] ptr);
    return (ptr == ADDR_BITS'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // READ AHEAD
  // A read is issued only when its word will find room in the buffer the
  // next cycle, counting the pop of this cycle.
  assign read = (ram_count_q != '0) &&
      ((COUNT_BITS'(buffer_count) + COUNT_BITS'(read_q)) < (COUNT_BITS'(BUFFER_DEPTH) + COUNT_BITS'(pop_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_q <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_q <= 1'b0;
    end else begin
      if (push_i) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (read) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push_i && !read) ram_count_q <= ram_count_q + 1'b1;
      else if (read && !push_i) ram_count_q <= ram_count_q - 1'b1;
      read_q <= read;
    end
  end

  gv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(read_data)
  );

  // OUTPUT BUFFER
  gv_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (read_q),
      .in_ready_o (buffer_ready),
      .in_data_i  (read_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (out_data_o),
      .count_o    (buffer_count)
  );

  assign count_o = ram_count_q + COUNT_BITS'(buffer_count) + COUNT_BITS'(read_q);

  `GV_ASSERT(queue_no_overflow, push_i |-> (ram_count_q < COUNT_BITS'(DEPTH)))
  `GV_ASSERT(queue_read_range, read |-> (32'(rd_ptr_q) < DEPTH))
  `GV_ASSERT(queue_write_range, push_i |-> (32'(wr_ptr_q) < DEPTH))
  `GV_ASSERT(queue_pop_valid, pop_i |-> out_valid_o)
  `GV_ASSERT(queue_buffer_room, (read_q && !clear_i) |-> buffer_ready)

endmodule
