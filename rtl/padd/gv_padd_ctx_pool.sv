// Free list of slot contexts, full after reset and after a flush.
module gv_padd_ctx_pool #(
    parameter  int CONTEXTS   = 64,
    localparam int CTX_BITS   = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int COUNT_BITS = $clog2(CONTEXTS + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    input  logic                take_i,
    output logic                available_o,
    output logic [CTX_BITS-1:0] take_ctx_o,
    input  logic                give_i,
    input  logic [CTX_BITS-1:0] give_ctx_i,
    output logic                full_o
);

  `include "gv_assert.svh"

  logic [  CTX_BITS-1:0] free_q  [CONTEXTS];
  logic [  CTX_BITS-1:0] head_q;
  logic [  CTX_BITS-1:0] tail_q;
  logic [COUNT_BITS-1:0] count_q;

  function automatic logic [CTX_BITS-1:0] next_ptr(input logic [CTX_BITS-1:0] ptr);
    return (ptr == CTX_BITS'(CONTEXTS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign available_o = (count_q != '0);
  assign full_o = (count_q == COUNT_BITS'(CONTEXTS));

  // The head reads through a view with an entry for every pointer code, so
  // that it never passes the end. The padding is never selected.
  localparam int ROWS = 1 << CTX_BITS;

  logic [CTX_BITS-1:0] free_view[ROWS];

  always_comb begin
    for (int i = 0; i < ROWS; i++) free_view[i] = (i < CONTEXTS) ? free_q[i] : '0;
  end

  assign take_ctx_o = free_view[head_q];

  // LIST AND POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < CONTEXTS; i++) free_q[i] <= CTX_BITS'(i);
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= COUNT_BITS'(CONTEXTS);
    end else if (flush_i) begin
      for (int i = 0; i < CONTEXTS; i++) free_q[i] <= CTX_BITS'(i);
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= COUNT_BITS'(CONTEXTS);
    end else begin
      if (take_i) head_q <= next_ptr(head_q);
      if (give_i) begin
        free_q[tail_q] <= give_ctx_i;
        tail_q <= next_ptr(tail_q);
      end
      if (take_i && !give_i) count_q <= count_q - 1'b1;
      else if (give_i && !take_i) count_q <= count_q + 1'b1;
    end
  end

  // CHECKS
  `GV_ASSERT(pool_take_empty, take_i |-> available_o)
  `GV_ASSERT(pool_give_full, (give_i && !flush_i) |-> !full_o)
  `GV_ASSERT(pool_head_range, int'(head_q) < CONTEXTS)
  `GV_ASSERT(pool_tail_range, int'(tail_q) < CONTEXTS)

`ifdef GV_ASSERT_ON
  logic [CONTEXTS-1:0] is_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_free_q <= '1;
    end else if (flush_i) begin
      is_free_q <= '1;
    end else begin
      if (take_i) is_free_q[take_ctx_o] <= 1'b0;
      if (give_i) is_free_q[give_ctx_i] <= 1'b1;
    end
  end

  `GV_ASSERT(pool_take_busy, (take_i && !flush_i) |-> is_free_q[take_ctx_o])
  `GV_ASSERT(pool_give_twice, (give_i && !flush_i) |-> !is_free_q[give_ctx_i])
  `GV_ASSERT(pool_give_range, give_i |-> (int'(give_ctx_i) < CONTEXTS))
`endif

endmodule
