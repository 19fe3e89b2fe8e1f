// Forward pass: denominators stored as they arrive, lane prefix products issued as slots allow.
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
    input logic clear_i, // flush or pass start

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

    // Closed contexts and their slot counts
    input logic [BATCH_CTX-1:0]                      ctx_closed_i,
    input logic [BATCH_CTX-1:0][SLOT_COUNT_BITS-1:0] ctx_count_i,

    // Context RAMs
    output logic                                     den_we_o,
    output logic [BATCH_ID_BITS-1:0]                 den_wctx_o,
    output logic [DEN_ADDR_BITS-1:0]                 den_waddr_o,
    output logic [   FIELD_BITS-1:0]                 den_wdata_o,
    output logic                                     den_re_o,
    output logic [BATCH_ID_BITS-1:0]                 den_rctx_o,
    output logic [DEN_ADDR_BITS-1:0]                 den_raddr_o,
    input  logic [    BATCH_CTX-1:0][FIELD_BITS-1:0] den_rdata_i,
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

    output logic [BATCH_ID_BITS-1:0] seq_ctx_o,
    output logic                     parity_error_o,  // record taken with odd parity
    output logic                     zero_o,
    output logic                     busy_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_WIDTH = 2 * FE + $bits(fwd_tag_t);
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int CHUNK_BITS = 64;
  localparam int ZERO_CHUNKS = (FE + CHUNK_BITS - 1) / CHUNK_BITS;
  localparam int LANE_ROWS = 1 << LANE_BITS;

  function automatic logic [BATCH_ID_BITS-1:0] next_ctx(input logic [BATCH_ID_BITS-1:0] ctx);
    return (ctx == BATCH_ID_BITS'(BATCH_CTX - 1)) ? '0 : ctx + 1'b1;
  endfunction

  // ACCEPT
  // Denominators go straight into the context's RAM, so acceptance waits
  // only for an open context and never for the multiplier.
  logic [SLOT_COUNT_BITS-1:0] slot_q;
  logic [LANE_BITS-1:0] lane_q;
  logic take, take_slot, take_close;

  assign den_ready_o = !clear_i && ctx_open_i;
  assign take = den_valid_i && den_ready_o;
  assign take_slot = take && (den_meta_i.kind == DEN_SLOT);
  assign take_close = take && (den_meta_i.kind == DEN_CLOSE);

  assign slot_taken_o = take_slot;
  assign close_taken_o = take_close && (den_meta_i.count != '0);
  assign close_count_o = slot_q;
  assign close_lane_o = lane_q;

  // Parity is checked as the record is taken, and the error is registered
  // with the other failures.
  assign parity_error_o = take && (^den_meta_i);

  logic [ZERO_CHUNKS*CHUNK_BITS-1:0] value_pad;
  logic [ZERO_CHUNKS-1:0] chunk_zero;

  assign value_pad = (ZERO_CHUNKS * CHUNK_BITS)'(den_value_i);

  for (genvar chunk = 0; chunk < ZERO_CHUNKS; chunk++) begin : g_zero
    assign chunk_zero[chunk] = (value_pad[chunk*CHUNK_BITS+:CHUNK_BITS] == '0);
  end

  // W1: registered denominator
  logic w1_valid_q;
  logic [FE-1:0] w1_value_q;
  logic [ZERO_CHUNKS-1:0] w1_chunk_zero_q;
  logic [BATCH_ID_BITS-1:0] w1_ctx_q;
  logic [SLOT_BITS-1:0] w1_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      lane_q <= '0;
      w1_valid_q <= 1'b0;
    end else if (clear_i) begin
      slot_q <= '0;
      lane_q <= '0;
      w1_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= take_slot;
      if (take_slot) begin
        slot_q <= slot_q + 1'b1;
        lane_q <= (lane_q == LANE_BITS'(LANES - 1)) ? '0 : lane_q + 1'b1;
      end else if (take_close) begin
        slot_q <= '0;
        lane_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_slot) begin
      w1_value_q <= den_value_i;
      w1_chunk_zero_q <= chunk_zero;
      w1_ctx_q <= ctx_i;
      w1_slot_q <= SLOT_BITS'(slot_q);
    end
  end

  // W1: ZERO SUBSTITUTION AND DENOMINATOR WRITE
  // A zero denominator is stored as one, so the batch still inverts and
  // the window is marked failed.
  logic w1_zero;

  assign w1_zero = &w1_chunk_zero_q;

  assign den_we_o = w1_valid_q;
  assign den_wctx_o = w1_ctx_q;
  assign den_waddr_o = DEN_ADDR_BITS'(w1_slot_q);
  assign den_wdata_o = w1_zero ? MONT_ONE : w1_value_q;

  assign zero_o = w1_valid_q && w1_zero;

  // Slots written per context, cleared when the sequencer leaves it
  logic [BATCH_CTX-1:0][SLOT_COUNT_BITS-1:0] written_q;

  // SEQUENCER
  // Slots are issued in order, batch after batch, each once its denominator
  // is in the RAM and its lane's previous product has landed.
  logic [BATCH_ID_BITS-1:0] seq_ctx_q;
  logic [SLOT_COUNT_BITS-1:0] seq_slot_q;
  logic [LANE_BITS-1:0] seq_lane_q;
  logic [LANES-1:0] lane_ready_q;
  logic [QUEUE_COUNT_BITS-1:0] queue_count;
  logic queue_room, seq_go, seq_leave, seq_first;
  logic s1_valid_q, s1_first_q;
  fwd_tag_t                                      s1_tag_q;

  // Indexed reads go through views with an entry for every code of the
  // index, so that none passes the end. The padding reads zero.
  logic     [ CTX_ROWS-1:0][SLOT_COUNT_BITS-1:0] written_view;
  logic     [ CTX_ROWS-1:0]                      closed_view;
  logic     [ CTX_ROWS-1:0][SLOT_COUNT_BITS-1:0] count_view;
  logic     [LANE_ROWS-1:0]                      lane_ready_view;

  always_comb begin
    written_view = '0;
    closed_view = '0;
    count_view = '0;
    lane_ready_view = '0;
    written_view[BATCH_CTX-1:0] = written_q;
    closed_view[BATCH_CTX-1:0] = ctx_closed_i;
    count_view[BATCH_CTX-1:0] = ctx_count_i;
    lane_ready_view[LANES-1:0] = lane_ready_q;
  end

  assign queue_room = (32'(queue_count) + 32'(s1_valid_q)) < QUEUE_DEPTH;
  assign seq_first = (seq_slot_q < SLOT_COUNT_BITS'(LANES));
  assign seq_go = !clear_i && (seq_slot_q < written_view[seq_ctx_q]) &&
                  lane_ready_view[seq_lane_q] && queue_room;
  assign seq_leave = !clear_i && closed_view[seq_ctx_q] && (seq_slot_q == count_view[seq_ctx_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      seq_ctx_q <= '0;
      seq_slot_q <= '0;
      seq_lane_q <= '0;
      lane_ready_q <= '1;
    end else if (clear_i) begin
      written_q <= '0;
      seq_ctx_q <= '0;
      seq_slot_q <= '0;
      seq_lane_q <= '0;
      lane_ready_q <= '1;
    end else begin
      if (w1_valid_q) begin
        written_q[w1_ctx_q] <= SLOT_COUNT_BITS'(w1_slot_q) + 1'b1;
      end
      if (seq_leave) begin
        written_q[seq_ctx_q] <= '0;
        seq_ctx_q <= next_ctx(seq_ctx_q);
        seq_slot_q <= '0;
        seq_lane_q <= '0;
      end else if (seq_go) begin
        seq_slot_q <= seq_slot_q + 1'b1;
        seq_lane_q <= (seq_lane_q == LANE_BITS'(LANES - 1)) ? '0 : seq_lane_q + 1'b1;
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (seq_go && seq_lane_q == LANE_BITS'(lane)) begin
          lane_ready_q[lane] <= 1'b0;
        end else if (mul_res_valid_i && res_lane_i == TAG_LANE_BITS'(lane)) begin
          lane_ready_q[lane] <= 1'b1;
        end
      end
    end
  end

  // S0: DENOMINATOR AND PREFIX READS
  // The lane's last prefix sits at the slot's own address, LANES below the
  // address that the product will take.
  assign den_re_o = seq_go;
  assign den_rctx_o = seq_ctx_q;
  assign den_raddr_o = DEN_ADDR_BITS'(seq_slot_q);

  assign pre_re_o = seq_go && !seq_first;
  assign pre_ctx_o = seq_ctx_q;
  assign pre_addr_o = TAG_ADDR_BITS'(seq_slot_q);

  // S1: PRODUCT REQUEST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= seq_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_go) begin
      s1_first_q <= seq_first;
      s1_tag_q.ctx <= seq_ctx_q;
      s1_tag_q.slot <= SLOT_BITS'(seq_slot_q);
      s1_tag_q.lane <= TAG_LANE_BITS'(seq_lane_q);
    end
  end

  logic [FE-1:0] s1_prefix;
  logic [QUEUE_WIDTH-1:0] queue_in, queue_out;
  logic queue_in_ready, queue_out_valid;

  logic [CTX_ROWS-1:0][FE-1:0] pre_view;
  logic [CTX_ROWS-1:0][FE-1:0] den_view;

  always_comb begin
    pre_view = '0;
    den_view = '0;
    pre_view[BATCH_CTX-1:0] = pre_rdata_i;
    den_view[BATCH_CTX-1:0] = den_rdata_i;
  end

  assign s1_prefix = s1_first_q ? MONT_ONE : pre_view[s1_tag_q.ctx];
  assign queue_in  = {s1_prefix, den_view[s1_tag_q.ctx], s1_tag_q};

  // A request already offered stays until the multiplier takes it, also in
  // a flush, because the multiplier has no flush and checks the hold rule.
  gv_fifo #(
      .WIDTH(QUEUE_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s1_valid_q && !clear_i),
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

  assign seq_ctx_o = seq_ctx_q;
  assign busy_o = w1_valid_q || s1_valid_q || queue_out_valid;

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE_WITHDRAW(fwd_den, den_valid_i, den_ready_o, {den_meta_i, den_value_i},
                                clear_i)
  `GV_ASSERT_HANDSHAKE(fwd_mul, mul_req_valid_o, mul_req_ready_i, {mul_req_ctrl_o, mul_req_a_o,
                                                                   mul_req_b_o}, clk_i, rst_ni)
  `GV_ASSERT(fwd_den_parity, !parity_error_o)
  `GV_ASSERT(fwd_ctx_in_turn, take |-> (den_meta_i.batch == ctx_i))
  `GV_ASSERT(fwd_slot_order, take_slot |-> (SLOT_COUNT_BITS'(den_meta_i.slot) == slot_q))
  `GV_ASSERT(fwd_slot_limit, take_slot |-> (slot_q < SLOT_COUNT_BITS'(BATCH_MAX)))
  `GV_ASSERT(fwd_close_count, take_close |-> (den_meta_i.count == slot_q))
  `GV_ASSERT(fwd_close_nonempty, take_close |-> (den_meta_i.count != '0))
  `GV_ASSERT(fwd_no_zero_product, den_we_o |-> (den_wdata_o != '0))
  `GV_ASSERT(fwd_queue_push, (s1_valid_q && !clear_i) |-> queue_in_ready)
  `GV_ASSERT(fwd_seq_behind,
             (seq_ctx_q == ctx_i && !ctx_closed_i[seq_ctx_q]) |-> (seq_slot_q <= slot_q))
  `GV_ASSERT(fwd_written_once, w1_valid_q |-> !(seq_leave && seq_ctx_q == w1_ctx_q))
  `GV_ASSERT(fwd_seq_ctx_range, int'(seq_ctx_q) < BATCH_CTX)
  `GV_ASSERT(fwd_seq_lane_range, int'(seq_lane_q) < LANES)
  `GV_ASSERT(fwd_s1_ctx_range, s1_valid_q |-> (int'(s1_tag_q.ctx) < BATCH_CTX))

endmodule
