// Burst addresses and lengths of one pass's writes, in write order.
module gv_ntt_store_plan
  import gv_ntt_pkg::*;
#(
    parameter  int SUB_LOG_MAX = 12,
    localparam int BURST_BITS  = $clog2(BURST_ELEMS + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  pass_cfg_t                             cfg_i,
    input  logic                                  flush_i,
    output logic                                  idle_o,
    output logic                                  burst_valid_o,
    input  logic                                  burst_ready_i,
    output logic      [gv_pkg::AXI_ADDR_BITS-1:0] burst_addr_o,
    output logic      [           BURST_BITS-1:0] burst_beats_o
);

  `include "gv_assert.svh"

  localparam int ADDR_BITS = gv_pkg::AXI_ADDR_BITS;
  localparam int HALF_BITS = ADDR_BITS / 2;
  localparam int LOG_MAX = log_max(SUB_LOG_MAX);
  localparam int ELEM_COUNT_BITS = LOG_MAX + 1;
  localparam int BEAT_SHIFT = $clog2(ELEM_BITS / 8);  // bytes per element, log2
  localparam int TILE_LOG = $clog2(TILE_SIDE);
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);

  if (ELEM_COUNT_BITS + BEAT_SHIFT > HALF_BITS) begin : g_offset_check
    $error(
        "gv_ntt_store_plan: byte offsets of %0d elements overflow the low address half",
        1 << LOG_MAX
    );
  end

  typedef logic [ELEM_COUNT_BITS-1:0] elem_count_t;
  typedef logic [BURST_BITS-1:0] beats_t;

  logic clear;

  assign clear = flush_i || start_i;

  // PASS SHAPE
  // A transpose writes each tile column as one burst of TH beats. Its
  // columns j = 0 .. Y-1 of one tile row lie X elements apart, its tile rows
  // TH elements apart and its polynomials N elements apart.
  logic transpose_q;
  logic [ADDR_BITS-1:0] dst_q;
  logic [HALF_BITS-1:0] dst_high_next_q;  // upper half of dst plus one
  elem_count_t column_step_q, row_step_q, poly_step_q;
  elem_count_t column_last_q, row_last_q;
  beats_t tile_beats_q;

  function automatic int tile_side_log(input logic [LOG_BITS-1:0] matrix_log);
    return (int'(matrix_log) > TILE_LOG) ? TILE_LOG : int'(matrix_log);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transpose_q <= 1'b0;
      dst_q <= '0;
      column_step_q <= '0;
      row_step_q <= '0;
      poly_step_q <= '0;
      column_last_q <= '0;
      row_last_q <= '0;
      tile_beats_q <= '0;
    end else if (start_i) begin
      transpose_q <= cfg_i.transpose;
      dst_q <= cfg_i.dst;
      column_step_q <= elem_count_t'(1) << cfg_i.log_x;
      row_step_q <= elem_count_t'(1) << tile_side_log(cfg_i.log_x);
      poly_step_q <= elem_count_t'(1) << (int'(cfg_i.log_x) + int'(cfg_i.log_y));
      column_last_q <= (elem_count_t'(1) << cfg_i.log_y) - 1'b1;
      row_last_q <= (elem_count_t'(1) << (int'(cfg_i.log_x) - tile_side_log(cfg_i.log_x))) - 1'b1;
      tile_beats_q <= beats_t'(1 << tile_side_log(cfg_i.log_x));
    end
  end

  always_ff @(posedge clk_i) begin
    dst_high_next_q <= dst_q[ADDR_BITS-1:HALF_BITS] + 1'b1;
  end

  // BURST WALK
  // remaining_q counts the elements not yet planned. The walk runs ahead of
  // the bursts by at most the queue depth.
  logic active_q;
  elem_count_t remaining_q;
  elem_count_t index_q, row_index_q, poly_index_q;
  elem_count_t column_q, tile_row_q;
  logic pending_q;
  elem_count_t pending_index_q;
  beats_t pending_beats_q;
  logic [QUEUE_COUNT_BITS-1:0] queue_count;
  beats_t beats;
  logic step;

  always_comb begin
    if (transpose_q) begin
      beats = tile_beats_q;
    end else if (remaining_q < elem_count_t'(BURST_ELEMS)) begin
      beats = beats_t'(remaining_q);
    end else begin
      beats = beats_t'(BURST_ELEMS);
    end
  end

  assign step = active_q && (remaining_q != '0) &&
      (int'(queue_count) + int'(pending_q) < QUEUE_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      remaining_q <= '0;
      index_q <= '0;
      row_index_q <= '0;
      poly_index_q <= '0;
      column_q <= '0;
      tile_row_q <= '0;
      pending_q <= 1'b0;
    end else if (clear) begin
      active_q <= start_i;
      remaining_q <= elem_count_t'(cfg_i.count);
      index_q <= '0;
      row_index_q <= '0;
      poly_index_q <= '0;
      column_q <= '0;
      tile_row_q <= '0;
      pending_q <= 1'b0;
    end else begin
      pending_q <= step;

      if (step) begin
        remaining_q <= remaining_q - elem_count_t'(beats);
        if (!transpose_q) begin
          index_q <= index_q + elem_count_t'(beats);
        end else if (column_q != column_last_q) begin
          column_q <= column_q + 1'b1;
          index_q  <= index_q + column_step_q;
        end else if (tile_row_q != row_last_q) begin
          column_q <= '0;
          tile_row_q <= tile_row_q + 1'b1;
          row_index_q <= row_index_q + row_step_q;
          index_q <= row_index_q + row_step_q;
        end else begin
          column_q <= '0;
          tile_row_q <= '0;
          poly_index_q <= poly_index_q + poly_step_q;
          row_index_q <= poly_index_q + poly_step_q;
          index_q <= poly_index_q + poly_step_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      pending_index_q <= index_q;
      pending_beats_q <= beats;
    end
  end

  // ADDRESS
  // The byte offset fits in the lower half, so the upper half of dst takes
  // only the carry, from a value incremented ahead of time.
  logic [HALF_BITS-1:0] offset;
  logic [  HALF_BITS:0] low_sum;
  logic [ADDR_BITS-1:0] address;

  assign offset = HALF_BITS'(pending_index_q) << BEAT_SHIFT;
  assign low_sum = {1'b0, dst_q[HALF_BITS-1:0]} + {1'b0, offset};
  assign address = {
    low_sum[HALF_BITS] ? dst_high_next_q : dst_q[ADDR_BITS-1:HALF_BITS], low_sum[HALF_BITS-1:0]
  };

  // QUEUE
  logic queue_ready;

  gv_fifo #(
      .WIDTH(ADDR_BITS + BURST_BITS),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (pending_q && !clear),
      .in_ready_o (queue_ready),
      .in_data_i  ({address, pending_beats_q}),
      .out_valid_o(burst_valid_o),
      .out_ready_i(burst_ready_i),
      .out_data_o ({burst_addr_o, burst_beats_o}),
      .count_o    (queue_count)
  );

  assign idle_o = !pending_q && !burst_valid_o;

  // UNUSED INPUTS
  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.id,
    cfg_i.first,
    cfg_i.src,
    cfg_i.log_n,
    cfg_i.log_m,
    cfg_i.inverse,
    cfg_i.weight_region,
    cfg_i.base,
    cfg_i.scale_output,
    cfg_i.exp_mode,
    cfg_i.exp_shift,
    cfg_i.w_shift,
    cfg_i.w_negate
  };

  if (COUNT_BITS > ELEM_COUNT_BITS) begin : g_count_top
    logic unused_count;
    assign unused_count = ^cfg_i.count[COUNT_BITS-1:ELEM_COUNT_BITS];
  end

  // ASSERTIONS
  `GV_ASSERT(plan_dst_aligned, start_i |-> (cfg_i.dst[BEAT_SHIFT+TILE_LOG-1:0] == '0))
  `GV_ASSERT(plan_queue_room, pending_q |-> queue_ready)
  `GV_ASSERT(plan_beats_range, step |-> ((beats != '0) && (int'(beats) <= BURST_ELEMS)))
  `GV_ASSERT(plan_transpose_whole, (step && transpose_q) |-> (remaining_q >= elem_count_t'(beats)))

endmodule
