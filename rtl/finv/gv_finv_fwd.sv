// Forward pass: running prefix product per lane, one denominator per cycle.
module gv_finv_fwd
  import gv_pkg::*;
  import gv_finv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BATCH_MAX = 256,
    parameter int LANES = 40,
    parameter logic [FIELD_BITS-1:0] MONT_ONE = '0,
    localparam int LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int DEN_ADDR_BITS = (BATCH_MAX > 1) ? $clog2(BATCH_MAX) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Denominators
    input  logic                       den_valid_i,
    output logic                       den_ready_o,
    input  den_meta_t                  den_meta_i,
    input  logic      [FIELD_BITS-1:0] den_value_i,

    // Context that takes the slots
    input  logic [  BATCH_ID_BITS-1:0] ctx_i,
    input  logic                       ctx_open_i,
    output logic                       slot_taken_o,
    output logic                       close_taken_o,
    output logic [SLOT_COUNT_BITS-1:0] close_count_o,
    output logic [      LANE_BITS-1:0] close_lane_o,

    // Context RAMs
    output logic                                     den_we_o,
    output logic [BATCH_ID_BITS-1:0]                 den_ctx_o,
    output logic [DEN_ADDR_BITS-1:0]                 den_addr_o,
    output logic [   FIELD_BITS-1:0]                 den_wdata_o,
    output logic                                     pre_re_o,
    output logic [BATCH_ID_BITS-1:0]                 pre_ctx_o,
    output logic [TAG_ADDR_BITS-1:0]                 pre_addr_o,
    input  logic [    BATCH_CTX-1:0][FIELD_BITS-1:0] pre_rdata_i,

    // Multiplier client
    output logic                           mul_req_valid_o,
    input  logic                           mul_req_ready_i,
    output fmul_ctrl_t                     mul_req_ctrl_o,
    output logic       [   FIELD_BITS-1:0] mul_req_a_o,
    output logic       [   FIELD_BITS-1:0] mul_req_b_o,
    input  logic                           mul_res_valid_i,
    input  logic       [TAG_LANE_BITS-1:0] res_lane_i,

    output logic zero_o,
    output logic busy_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_WIDTH = 2 * FE + $bits(fwd_tag_t);
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int CHUNK_BITS = 64;
  localparam int ZERO_CHUNKS = (FE + CHUNK_BITS - 1) / CHUNK_BITS;

  logic [SLOT_COUNT_BITS-1:0] slot_q;
  logic [LANE_BITS-1:0] lane_q;
  logic [LANES-1:0] lane_ready_q;

  logic take, take_slot, take_close;
  logic [QUEUE_COUNT_BITS-1:0] queue_count;
  logic queue_room;

  // F1: registered denominator
  logic f1_valid_q, f1_first_q;
  logic [FE-1:0] f1_value_q;
  logic [ZERO_CHUNKS-1:0] f1_chunk_zero_q;
  fwd_tag_t f1_tag_q;

  // F2: prefix read in flight
  logic f2_valid_q, f2_first_q;
  logic [FE-1:0] f2_den_q;
  fwd_tag_t f2_tag_q;

  // ACCEPT
  // The credit counts both pipeline stages, so the queue never refuses a push.
  assign queue_room = (32'(queue_count) + 32'(f1_valid_q) + 32'(f2_valid_q)) < QUEUE_DEPTH;
  assign den_ready_o = !flush_i && ctx_open_i && lane_ready_q[lane_q] && queue_room;
  assign take = den_valid_i && den_ready_o;
  assign take_slot = take && (den_meta_i.kind == DEN_SLOT);
  assign take_close = take && (den_meta_i.kind == DEN_CLOSE);

  assign slot_taken_o = take_slot;
  assign close_taken_o = take_close && (den_meta_i.count != '0);
  assign close_count_o = slot_q;
  assign close_lane_o = lane_q;

  logic [ZERO_CHUNKS*CHUNK_BITS-1:0] value_pad;
  logic [ZERO_CHUNKS-1:0] chunk_zero;

  assign value_pad = (ZERO_CHUNKS * CHUNK_BITS)'(den_value_i);

  for (genvar chunk = 0; chunk < ZERO_CHUNKS; chunk++) begin : g_zero
    assign chunk_zero[chunk] = (value_pad[chunk*CHUNK_BITS+:CHUNK_BITS] == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      lane_q <= '0;
      lane_ready_q <= '1;
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else if (flush_i) begin
      slot_q <= '0;
      lane_q <= '0;
      lane_ready_q <= '1;
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= take_slot;
      f2_valid_q <= f1_valid_q;

      if (take_slot) begin
        slot_q <= slot_q + 1'b1;
        lane_q <= (lane_q == LANE_BITS'(LANES - 1)) ? '0 : lane_q + 1'b1;
      end else if (take_close) begin
        slot_q <= '0;
        lane_q <= '0;
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (take_slot && lane_q == LANE_BITS'(lane)) begin
          lane_ready_q[lane] <= 1'b0;
        end else if (mul_res_valid_i && res_lane_i == TAG_LANE_BITS'(lane)) begin
          lane_ready_q[lane] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_slot) begin
      f1_value_q <= den_value_i;
      f1_chunk_zero_q <= chunk_zero;
      f1_first_q <= (slot_q < SLOT_COUNT_BITS'(LANES));
      f1_tag_q.ctx <= ctx_i;
      f1_tag_q.slot <= SLOT_BITS'(slot_q);
      f1_tag_q.lane <= TAG_LANE_BITS'(lane_q);
    end
  end

  // F1: ZERO SUBSTITUTION, DENOMINATOR WRITE, PREFIX READ
  // A zero denominator is replaced by one, so the batch still inverts and
  // the window is marked failed.
  logic f1_zero;
  logic [FE-1:0] f1_den;

  assign f1_zero = &f1_chunk_zero_q;
  assign f1_den = f1_zero ? MONT_ONE : f1_value_q;

  assign den_we_o = f1_valid_q;
  assign den_ctx_o = f1_tag_q.ctx;
  assign den_addr_o = DEN_ADDR_BITS'(f1_tag_q.slot);
  assign den_wdata_o = f1_den;

  assign pre_re_o = f1_valid_q && !f1_first_q;
  assign pre_ctx_o = f1_tag_q.ctx;
  assign pre_addr_o = TAG_ADDR_BITS'(f1_tag_q.slot);

  assign zero_o = f1_valid_q && f1_zero;

  always_ff @(posedge clk_i) begin
    if (f1_valid_q) begin
      f2_den_q   <= f1_den;
      f2_first_q <= f1_first_q;
      f2_tag_q   <= f1_tag_q;
    end
  end

  // F2: PRODUCT REQUEST
  logic [FE-1:0] f2_prefix;
  logic [QUEUE_WIDTH-1:0] queue_in, queue_out;
  logic queue_in_ready, queue_out_valid;

  assign f2_prefix = f2_first_q ? MONT_ONE : pre_rdata_i[f2_tag_q.ctx];
  assign queue_in  = {f2_prefix, f2_den_q, f2_tag_q};

  // A request already offered stays until the multiplier takes it, also in
  // a flush, because the multiplier has no flush and checks the hold rule.
  gv_fifo #(
      .WIDTH(QUEUE_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (f2_valid_q && !flush_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_out_valid),
      .out_ready_i(mul_req_ready_i),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  always_comb begin
    mul_req_ctrl_o = '0;
    mul_req_ctrl_o.pre = PRE_PASS;
    mul_req_ctrl_o.post = POST_PASS;
    mul_req_ctrl_o.tag = FMUL_TAG_BITS'(queue_out[$bits(fwd_tag_t)-1:0]);
  end

  assign mul_req_valid_o = queue_out_valid;
  assign mul_req_a_o = queue_out[QUEUE_WIDTH-1-:FE];
  assign mul_req_b_o = queue_out[$bits(fwd_tag_t)+:FE];

  assign busy_o = f1_valid_q || f2_valid_q || queue_out_valid;

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE(fwd_den, den_valid_i, den_ready_o, {den_meta_i, den_value_i}, clk_i,
                       rst_ni && !flush_i)
  `GV_ASSERT_HANDSHAKE(fwd_mul, mul_req_valid_o, mul_req_ready_i, {mul_req_ctrl_o, mul_req_a_o,
                                                                   mul_req_b_o}, clk_i, rst_ni)
  `GV_ASSERT(fwd_slot_order, take_slot |-> (SLOT_COUNT_BITS'(den_meta_i.slot) == slot_q))
  `GV_ASSERT(fwd_slot_limit, take_slot |-> (slot_q < SLOT_COUNT_BITS'(BATCH_MAX)))
  `GV_ASSERT(fwd_close_count, take_close |-> (den_meta_i.count == slot_q))
  `GV_ASSERT(fwd_close_nonempty, take_close |-> (den_meta_i.count != '0))
  `GV_ASSERT(fwd_no_zero_product, f1_valid_q |-> (f1_den != '0))
  `GV_ASSERT(fwd_queue_push, (f2_valid_q && !flush_i) |-> queue_in_ready)

endmodule
