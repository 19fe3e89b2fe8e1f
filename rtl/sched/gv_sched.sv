// Bucket scheduler: bucket table, classification, collision pairing and batch assembly.
module gv_sched
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int WINDOW_BITS = 13,
    parameter int BATCH_MAX = 256,
    parameter logic [FIELD_BITS-1:0] P_MOD = gv_curve_pkg::BLS12_381_P[FIELD_BITS-1:0],
    // Three batches of busy buckets, plus room for buckets that are being
    // read, classified or written directly. A fresh point waits for an entry
    // if the store is ever short, so this sets only the rate. Smaller stores
    // are for tests of the full store.
    parameter int STORE_DEPTH = BATCH_CTX * BATCH_MAX + 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic pass_start_i,

    // RECODED POINTS
    input  logic                         pt_valid_i,
    output logic                         pt_ready_o,
    input  point_meta_t                  pt_meta_i,
    input  logic        [FIELD_BITS-1:0] pt_x_i,
    input  logic        [FIELD_BITS-1:0] pt_y_i,
    input  logic                         input_done_i,

    // BUCKET MEMORY
    output logic                             brd_valid_o,
    input  logic                             brd_ready_i,
    output logic           [BUCKET_BITS-1:0] brd_bucket_o,
    input  logic                             brd_rsp_valid_i,
    input  bkt_rd_status_t                   brd_rsp_status_i,
    input  logic           [ FIELD_BITS-1:0] brd_rsp_x_i,
    input  logic           [ FIELD_BITS-1:0] brd_rsp_y_i,
    output logic                             bwr_valid_o,
    input  logic                             bwr_ready_i,
    output bkt_wr_op_e                       bwr_op_o,
    output logic           [BUCKET_BITS-1:0] bwr_bucket_o,
    output logic           [ FIELD_BITS-1:0] bwr_x_o,
    output logic           [ FIELD_BITS-1:0] bwr_y_o,
    input  logic                             landed_valid_i,
    input  logic           [BUCKET_BITS-1:0] landed_bucket_i,

    // BATCHES
    output logic                           den_valid_o,
    input  logic                           den_ready_i,
    output den_meta_t                      den_meta_o,
    output logic       [   FIELD_BITS-1:0] den_value_o,
    input  logic                           inv_idle_i,
    output logic                           op_valid_o,
    input  logic                           op_ready_i,
    output slot_op_t                       op_meta_o,
    output logic       [   FIELD_BITS-1:0] op_x1_o,
    output logic       [   FIELD_BITS-1:0] op_y1_o,
    output logic       [   FIELD_BITS-1:0] op_x2_o,
    output logic       [   FIELD_BITS-1:0] op_y2_o,
    input  logic                           pair_valid_i,
    output logic                           pair_ready_o,
    input  pair_meta_t                     pair_meta_i,
    input  logic       [   FIELD_BITS-1:0] pair_x_i,
    input  logic       [   FIELD_BITS-1:0] pair_y_i,
    input  logic                           batch_free_valid_i,
    input  logic       [BATCH_ID_BITS-1:0] batch_free_id_i,

    output logic accum_done_o,
    output logic win_fail_o,
    output logic idle_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int BUCKET_ADDR_BITS = WINDOW_BITS - 1;
  localparam int BUCKETS = 1 << BUCKET_ADDR_BITS;

  localparam int STORE_ADDR_BITS = $clog2(STORE_DEPTH);
  localparam int CONTEXTS = 8;
  localparam int READ_QUEUE_DEPTH = 4;
  localparam int READ_QUEUE_COUNT_BITS = $clog2(READ_QUEUE_DEPTH + 1);
  localparam int PAIR_QUEUE_DEPTH = 4;
  localparam int PAIR_QUEUE_COUNT_BITS = $clog2(PAIR_QUEUE_DEPTH + 1);
  localparam int HELD_BITS = STORE_ADDR_BITS + 4;

  logic clear;
  assign clear = flush_i || pass_start_i;

  // PARITY ERRORS
  // A parity error marks the window failed, and the rest of the pass is
  // abandoned. A bad index may already have sent a point to the wrong
  // bucket or lost a release, so the pass could otherwise never end.
  logic table_error, classify_error, batch_error, parity_error, abandon_q;

  assign parity_error = table_error || classify_error || batch_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abandon_q <= 1'b0;
    else if (clear) abandon_q <= 1'b0;
    else if (parity_error) abandon_q <= 1'b1;
  end

  // BUCKET TABLE
  logic take_valid, take_parity;
  logic [BUCKET_ADDR_BITS-1:0] take_bucket;
  logic [FE-1:0] take_x, take_y;
  logic [READ_QUEUE_COUNT_BITS-1:0] read_queue_count;
  logic pair_out_valid;
  logic [BUCKET_ADDR_BITS-1:0] pair_out_bucket;
  logic [STORE_ADDR_BITS-1:0] pair_out_entry, cancel_entry;
  logic pair_out_bucket_parity, pair_out_entry_parity, cancel_parity;
  logic [FE-1:0] pair_out_x1, pair_out_y1, pair_out_x2, pair_out_y2;
  logic [PAIR_QUEUE_COUNT_BITS-1:0] pair_queue_count;
  logic cancel_valid, cancel_ready;
  logic lookup_pending, table_idle, store_empty, store_full;
  logic [HELD_BITS-1:0] table_held;

  gv_sched_table #(
      .FIELD_BITS (FIELD_BITS),
      .BUCKET_ADDR_BITS (BUCKET_ADDR_BITS),
      .STORE_DEPTH(STORE_DEPTH),
      .CONTEXTS   (CONTEXTS),
      .READ_QUEUE_DEPTH   (READ_QUEUE_DEPTH),
      .PAIR_QUEUE_DEPTH   (PAIR_QUEUE_DEPTH)
  ) u_table (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .clear_i                 (clear),
      .abandon_i               (abandon_q),
      .pt_valid_i              (pt_valid_i),
      .pt_ready_o              (pt_ready_o),
      .pt_bucket_i             (pt_meta_i.bucket[BUCKET_ADDR_BITS-1:0]),
      .pt_x_i                  (pt_x_i),
      .pt_y_i                  (pt_y_i),
      .pair_valid_i            (pair_valid_i),
      .pair_ready_o            (pair_ready_o),
      .pair_bucket_i           (pair_meta_i.bucket[BUCKET_ADDR_BITS-1:0]),
      .pair_entry_i            (pair_meta_i.entry[STORE_ADDR_BITS-1:0]),
      .pair_x_i                (pair_x_i),
      .pair_y_i                (pair_y_i),
      .landed_valid_i          (landed_valid_i),
      .landed_bucket_i         (landed_bucket_i[BUCKET_ADDR_BITS-1:0]),
      .take_valid_o            (take_valid),
      .take_bucket_o           (take_bucket),
      .take_parity_o           (take_parity),
      .take_x_o                (take_x),
      .take_y_o                (take_y),
      .read_queue_count_i      (read_queue_count),
      .pair_out_valid_o        (pair_out_valid),
      .pair_out_bucket_o       (pair_out_bucket),
      .pair_out_bucket_parity_o(pair_out_bucket_parity),
      .pair_out_entry_o        (pair_out_entry),
      .pair_out_entry_parity_o (pair_out_entry_parity),
      .pair_out_x1_o           (pair_out_x1),
      .pair_out_y1_o           (pair_out_y1),
      .pair_out_x2_o           (pair_out_x2),
      .pair_out_y2_o           (pair_out_y2),
      .pair_queue_count_i      (pair_queue_count),
      .cancel_valid_i          (cancel_valid),
      .cancel_ready_o          (cancel_ready),
      .cancel_entry_i          (cancel_entry),
      .cancel_parity_i         (cancel_parity),
      .store_empty_o           (store_empty),
      .store_full_o            (store_full),
      .lookup_pending_o        (lookup_pending),
      .held_o                  (table_held),
      .parity_error_o          (table_error),
      .idle_o                  (table_idle)
  );

  // READS AND CLASSIFICATION
  logic [BUCKET_ADDR_BITS-1:0] brd_index, bwr_index;
  logic slot_valid, slot_ready;
  slot_kind_e slot_kind;
  logic [BUCKET_ADDR_BITS-1:0] slot_bucket;
  logic [STORE_ADDR_BITS-1:0] slot_entry;
  logic slot_parity, classify_fail;
  logic [FE-1:0] slot_x1, slot_y1, slot_x2, slot_y2, slot_den;
  logic classify_quiet, classify_idle;
  logic [1:0] absorb;
  logic [5:0] classify_held;

  gv_sched_classify #(
      .FIELD_BITS      (FIELD_BITS),
      .BUCKET_ADDR_BITS(BUCKET_ADDR_BITS),
      .P_MOD           (P_MOD),
      .READ_QUEUE_DEPTH(READ_QUEUE_DEPTH),
      .PAIR_QUEUE_DEPTH(PAIR_QUEUE_DEPTH),
      .STORE_ADDR_BITS (STORE_ADDR_BITS)
  ) u_classify (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear),
      .take_valid_i        (take_valid),
      .take_bucket_i       (take_bucket),
      .take_parity_i       (take_parity),
      .take_x_i            (take_x),
      .take_y_i            (take_y),
      .read_queue_count_o  (read_queue_count),
      .pair_valid_i        (pair_out_valid),
      .pair_bucket_i       (pair_out_bucket),
      .pair_bucket_parity_i(pair_out_bucket_parity),
      .pair_entry_i        (pair_out_entry),
      .pair_entry_parity_i (pair_out_entry_parity),
      .pair_x1_i           (pair_out_x1),
      .pair_y1_i           (pair_out_y1),
      .pair_x2_i           (pair_out_x2),
      .pair_y2_i           (pair_out_y2),
      .pair_queue_count_o  (pair_queue_count),
      .brd_valid_o         (brd_valid_o),
      .brd_ready_i         (brd_ready_i),
      .brd_bucket_o        (brd_index),
      .brd_rsp_valid_i     (brd_rsp_valid_i),
      .brd_rsp_status_i    (brd_rsp_status_i),
      .brd_rsp_x_i         (brd_rsp_x_i),
      .brd_rsp_y_i         (brd_rsp_y_i),
      .bwr_valid_o         (bwr_valid_o),
      .bwr_ready_i         (bwr_ready_i),
      .bwr_op_o            (bwr_op_o),
      .bwr_bucket_o        (bwr_index),
      .bwr_x_o             (bwr_x_o),
      .bwr_y_o             (bwr_y_o),
      .slot_valid_o        (slot_valid),
      .slot_ready_i        (slot_ready),
      .slot_kind_o         (slot_kind),
      .slot_bucket_o       (slot_bucket),
      .slot_entry_o        (slot_entry),
      .slot_parity_o       (slot_parity),
      .slot_x1_o           (slot_x1),
      .slot_y1_o           (slot_y1),
      .slot_x2_o           (slot_x2),
      .slot_y2_o           (slot_y2),
      .slot_den_o          (slot_den),
      .free_valid_o        (cancel_valid),
      .free_ready_i        (cancel_ready),
      .free_entry_o        (cancel_entry),
      .free_parity_o       (cancel_parity),
      .win_fail_o          (classify_fail),
      .parity_error_o      (classify_error),
      .absorb_o            (absorb),
      .held_o              (classify_held),
      .quiet_o             (classify_quiet),
      .idle_o              (classify_idle)
  );

  assign brd_bucket_o = BUCKET_BITS'(brd_index);
  assign bwr_bucket_o = BUCKET_BITS'(bwr_index);

  // BATCH ASSEMBLY
  logic batch_idle;

  gv_sched_batch #(
      .FIELD_BITS(FIELD_BITS),
      .BUCKET_ADDR_BITS(BUCKET_ADDR_BITS),
      .BATCH_MAX(BATCH_MAX)
  ) u_batch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear),
      .slot_valid_i      (slot_valid),
      .slot_ready_o      (slot_ready),
      .slot_kind_i       (slot_kind),
      .slot_bucket_i     (slot_bucket),
      .slot_entry_i      (ENTRY_BITS'(slot_entry)),
      .slot_parity_i     (slot_parity),
      .slot_x1_i         (slot_x1),
      .slot_y1_i         (slot_y1),
      .slot_x2_i         (slot_x2),
      .slot_y2_i         (slot_y2),
      .slot_den_i        (slot_den),
      .quiet_i           (!lookup_pending && classify_quiet),
      .den_valid_o       (den_valid_o),
      .den_ready_i       (den_ready_i),
      .den_meta_o        (den_meta_o),
      .den_value_o       (den_value_o),
      .inv_idle_i        (inv_idle_i),
      .op_valid_o        (op_valid_o),
      .op_ready_i        (op_ready_i),
      .op_meta_o         (op_meta_o),
      .op_x1_o           (op_x1_o),
      .op_y1_o           (op_y1_o),
      .op_x2_o           (op_x2_o),
      .op_y2_o           (op_y2_o),
      .batch_free_valid_i(batch_free_valid_i && !clear),
      .batch_free_id_i   (batch_free_id_i),
      .parity_error_o    (batch_error),
      .idle_o            (batch_idle)
  );

  // END OF ACCUMULATION
  logic pass_open_q, accum_done_q, all_idle, done_now;

  assign all_idle = table_idle && classify_idle && batch_idle;
  assign done_now = pass_open_q && input_done_i && all_idle && !clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q  <= 1'b0;
      accum_done_q <= 1'b0;
    end else begin
      accum_done_q <= done_now;
      if (pass_start_i) pass_open_q <= 1'b1;
      else if (flush_i || done_now) pass_open_q <= 1'b0;
    end
  end

  assign accum_done_o = accum_done_q;
  assign win_fail_o = classify_fail || parity_error;
  assign idle_o = all_idle;

  // The point's index and sign are not needed once y has been negated, and
  // bucket and entry fields are wider than this build uses.
  logic unused_fields;
  assign unused_fields = ^{
    pt_meta_i.index,
    pt_meta_i.negative,
    pt_meta_i.bucket,
    pair_meta_i.bucket,
    pair_meta_i.entry,
    landed_bucket_i
  };

  // ASSERTIONS
  // The recoder and the adder withdraw a waiting point or pair result on a flush.
  `GV_ASSERT_HANDSHAKE_WITHDRAW(sched_pt, pt_valid_i, pt_ready_o, {pt_meta_i, pt_x_i, pt_y_i},
                                flush_i)
  `GV_ASSERT_HANDSHAKE_WITHDRAW(sched_pair, pair_valid_i, pair_ready_o, {pair_meta_i, pair_x_i,
                                                                         pair_y_i}, flush_i)
  `GV_ASSERT_HANDSHAKE_WITHDRAW(sched_bwr, bwr_valid_o, bwr_ready_i, {bwr_op_o, bwr_bucket_o,
                                                                      bwr_x_o, bwr_y_o}, clear)
  `GV_ASSERT(sched_pt_reduced, pt_valid_i |-> ((pt_x_i < P_MOD) && (pt_y_i < P_MOD)))
  `GV_ASSERT(sched_pt_bucket_range,
             pt_valid_i |-> ((32'(pt_meta_i.bucket) >> BUCKET_ADDR_BITS) == 0))
  `GV_ASSERT(sched_landed_range,
             landed_valid_i |-> ((32'(landed_bucket_i) >> BUCKET_ADDR_BITS) == 0))
  `GV_ASSERT(sched_pair_entry_range,
             pair_valid_i |-> (pair_meta_i.entry < ENTRY_BITS'(STORE_DEPTH)))
  `GV_ASSERT(sched_done_idle, accum_done_o |-> idle_o)
  `GV_COVER(sched_store_full, store_full)
  `GV_ASSERT(sched_store_returned, (all_idle && !abandon_q) |-> store_empty)

`ifdef GV_ASSERT_ON
  // SHADOW BOOKKEEPING
  // Per bucket, a read that has been issued and not yet answered by a
  // landed write, a write that has been handed on and not yet landed, and
  // the balance of points that came in for it against points that left
  // through a take or a pair. Per batch, the buckets that hold a slot in it.
  logic read_open_q[BUCKETS];
  logic write_flight_q[BUCKETS];
  logic batch_bucket_q[BATCH_CTX][BUCKETS];
  int balance_q[BUCKETS];
  logic [31:0] points_in_q, points_out_q;
  logic read_fire, write_fire, op_fire, bucket_op, pt_fire, result_fire;

  assign read_fire = brd_valid_o && brd_ready_i;
  assign write_fire = bwr_valid_o && bwr_ready_i;
  assign op_fire = op_valid_o && op_ready_i;
  assign pt_fire = pt_valid_i && pt_ready_o;
  assign result_fire = pair_valid_i && pair_ready_o;
  assign bucket_op = (op_meta_o.kind == OP_ADD_BUCKET) || (op_meta_o.kind == OP_DBL_BUCKET);

  // Up to four balance events land in one cycle, and each write carries the
  // sum of every event on its bucket, so writes to one bucket agree.
  localparam int BALANCE_EVENTS = 4;
  logic event_valid[BALANCE_EVENTS];
  logic [BUCKET_ADDR_BITS-1:0] event_bucket[BALANCE_EVENTS];
  int event_step[BALANCE_EVENTS];
  int event_sum[BALANCE_EVENTS];

  always_comb begin
    event_valid[0]  = pt_fire;
    event_bucket[0] = pt_meta_i.bucket[BUCKET_ADDR_BITS-1:0];
    event_step[0]   = 1;
    event_valid[1]  = result_fire;
    event_bucket[1] = pair_meta_i.bucket[BUCKET_ADDR_BITS-1:0];
    event_step[1]   = 1;
    event_valid[2]  = take_valid;
    event_bucket[2] = take_bucket;
    event_step[2]   = -1;
    event_valid[3]  = pair_out_valid;
    event_bucket[3] = pair_out_bucket;
    event_step[3]   = -2;
    for (int e = 0; e < BALANCE_EVENTS; e++) begin
      event_sum[e] = 0;
      for (int f = 0; f < BALANCE_EVENTS; f++) begin
        if (event_valid[f] && (event_bucket[f] == event_bucket[e])) event_sum[e] += event_step[f];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < BUCKETS; b++) begin
        read_open_q[b] <= 1'b0;
        write_flight_q[b] <= 1'b0;
        balance_q[b] <= 0;
        for (int k = 0; k < BATCH_CTX; k++) batch_bucket_q[k][b] <= 1'b0;
      end
      points_in_q  <= '0;
      points_out_q <= '0;
    end else if (clear) begin
      for (int b = 0; b < BUCKETS; b++) begin
        read_open_q[b] <= 1'b0;
        write_flight_q[b] <= 1'b0;
        balance_q[b] <= 0;
        for (int k = 0; k < BATCH_CTX; k++) batch_bucket_q[k][b] <= 1'b0;
      end
      points_in_q  <= '0;
      points_out_q <= '0;
    end else begin
      if (landed_valid_i) begin
        read_open_q[landed_bucket_i[BUCKET_ADDR_BITS-1:0]] <= 1'b0;
        write_flight_q[landed_bucket_i[BUCKET_ADDR_BITS-1:0]] <= 1'b0;
      end
      if (read_fire) read_open_q[brd_index] <= 1'b1;
      if (write_fire) write_flight_q[bwr_index] <= 1'b1;
      if (op_fire && bucket_op) write_flight_q[op_meta_o.bucket[BUCKET_ADDR_BITS-1:0]] <= 1'b1;
      if (batch_free_valid_i) begin
        for (int b = 0; b < BUCKETS; b++) batch_bucket_q[batch_free_id_i][b] <= 1'b0;
      end
      if (op_fire && bucket_op)
        batch_bucket_q[op_meta_o.batch][op_meta_o.bucket[BUCKET_ADDR_BITS-1:0]] <= 1'b1;
      for (int e = 0; e < BALANCE_EVENTS; e++) begin
        if (event_valid[e]) balance_q[event_bucket[e]] <= balance_q[event_bucket[e]] + event_sum[e];
      end
      points_in_q  <= points_in_q + 32'(pt_fire) + 32'(result_fire);
      points_out_q <= points_out_q + 32'(absorb);
    end
  end

  logic read_clean, write_owed, op_owed, op_conflict, landed_owed, conserved, op_not_identity;
  logic same_point;
  assign read_clean = !read_open_q[brd_index] && !write_flight_q[brd_index];
  assign write_owed = read_open_q[bwr_index] && !write_flight_q[bwr_index];
  assign op_owed = read_open_q[op_meta_o.bucket[BUCKET_ADDR_BITS-1:0]] &&
      !write_flight_q[op_meta_o.bucket[BUCKET_ADDR_BITS-1:0]];
  assign op_conflict = batch_bucket_q[op_meta_o.batch][op_meta_o.bucket[BUCKET_ADDR_BITS-1:0]];
  assign landed_owed = write_flight_q[landed_bucket_i[BUCKET_ADDR_BITS-1:0]];
  assign conserved = (points_in_q == (points_out_q + 32'(table_held) + 32'(classify_held)));
  assign same_point = (op_x1_o == op_x2_o) && (op_y1_o == op_y2_o) && (op_y1_o != '0);
  assign op_not_identity = ((op_meta_o.kind == OP_DBL_BUCKET) || (op_meta_o.kind == OP_DBL_PAIR)) ?
      same_point : (op_x1_o != op_x2_o);

  // A fresh point and a pair result each count as one point until they
  // are classified, and a pair counts as two.
  `GV_ASSERT(sched_conservation, abandon_q || conserved)
  `GV_ASSERT(sched_read_no_write_in_flight, read_fire |-> read_clean)
  `GV_ASSERT(sched_write_after_read, write_fire |-> write_owed)
  `GV_ASSERT(sched_op_after_read, (op_fire && bucket_op) |-> op_owed)
  `GV_ASSERT(sched_batch_distinct, (op_fire && bucket_op) |-> !op_conflict)
  `GV_ASSERT(sched_batch_no_identity, op_fire |-> op_not_identity)
  `GV_ASSERT(sched_landed_owed, (landed_valid_i && !clear) |-> landed_owed)

  // Every point that came in for a bucket has left through a take or a
  // pair by the end of the accumulation.
  always_ff @(posedge clk_i) begin
    if (rst_ni && done_now && !abandon_q) begin
      for (int b = 0; b < BUCKETS; b++) begin
        sched_bucket_balance :
        assert (balance_q[b] == 0)
        else $error("%m: bucket %0d has a balance of %0d points", b, balance_q[b]);
      end
    end
  end
`endif

endmodule
