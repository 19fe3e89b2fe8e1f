// Bucket scheduler in a free environment, with its conservation and ownership properties.
module gv_sched_formal
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 4,
    parameter int WINDOW_BITS = 3,
    parameter int BATCH_MAX = 4,
    parameter logic [FIELD_BITS-1:0] P_MOD = 4'd13,
    parameter int STORE_DEPTH = 4,
    parameter int GROUP_BITS = 3,
    // Buckets 0 and 1 only, and the four ready inputs held high
    parameter bit NARROW = 1'b0,
    // Every owed response, landing, retirement and batch release within
    // ENV_WAIT cycles, and the inverter idle at least once in ENV_WAIT + 1
    parameter bit FAIR = 1'b0,
    parameter int ENV_WAIT = 2,
    parameter int LOOKUP_BOUND = 16,
    parameter int FULL_BOUND = 48,
    // Property groups proved: 1 progress, 2 conservation, 4 conflict freedom,
    // ownership and parking
    parameter int CHECKS = 7,
    localparam int FE = FIELD_BITS,
    localparam int BUCKET_ADDR_BITS = WINDOW_BITS - 1,
    localparam int SLOT_IDX_BITS = $clog2(BATCH_MAX)
) (
    input logic clk_i,
    input logic rst_ni,

    // ENVIRONMENT CHOICES
    input logic                        new_go_i,
    input logic [BUCKET_ADDR_BITS-1:0] new_bucket_i,
    input logic [      GROUP_BITS-1:0] new_k_i,
    input logic                        done_go_i,
    input logic                        brd_ready_i,
    input logic                        rsp_go_i,
    input logic                        bwr_ready_i,
    input logic                        landed_go_i,
    input logic [BUCKET_ADDR_BITS-1:0] landed_pick_i,
    input logic                        den_ready_i,
    input logic                        inv_idle_i,
    input logic                        op_ready_i,
    input logic                        retire_go_i,
    input logic [   BATCH_ID_BITS-1:0] retire_batch_i,
    input logic [   SLOT_IDX_BITS-1:0] retire_slot_i,
    input logic                        free_go_i,
    input logic [   BATCH_ID_BITS-1:0] free_pick_i
);

`ifdef FORMAL
  // Reset is applied in the first cycle only.
  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @(*) assume (rst_ni == !init_q);
`endif

  localparam int BUCKETS = 1 << BUCKET_ADDR_BITS;
  localparam int STORE_ADDR_BITS = $clog2(STORE_DEPTH);
  localparam int READS = BUCKETS;
  localparam int READ_PTR_BITS = $clog2(READS);
  localparam int READ_COUNT_BITS = READ_PTR_BITS + 1;
  localparam int TOKEN_BITS = 7;

  typedef logic [GROUP_BITS-1:0] elem_t;

  // ABSTRACT POINTS
  // A point is k * G in a cyclic group of order 2^GROUP_BITS. Its encoding
  // gives k and -k the same x and opposite y, and the element of order two
  // a y of zero, so classification always meets a consistent pair and every
  // sum can be followed through the data.
  localparam int HALF = 1 << (GROUP_BITS - 1);

  function automatic logic [FE-1:0] point_x(input elem_t k);
    elem_t negated;
    negated = elem_t'(0) - k;
    return (k <= elem_t'(HALF)) ? FE'(k) : FE'(negated);
  endfunction

  function automatic logic [FE-1:0] point_y(input elem_t k);
    elem_t negated;
    logic [FE-1:0] magnitude;
    negated   = elem_t'(0) - k;
    magnitude = FE'(negated);
    if (k == elem_t'(HALF)) return '0;
    if (k < elem_t'(HALF)) return FE'(k);
    return P_MOD - magnitude;
  endfunction

  function automatic elem_t point_k(input logic [FE-1:0] y);
    logic [FE-1:0] magnitude;
    elem_t negated;
    magnitude = P_MOD - y;
    negated   = elem_t'(0) - elem_t'(magnitude);
    if (y == '0) return elem_t'(HALF);
    if (y < FE'(HALF)) return elem_t'(y);
    return negated;
  endfunction

  function automatic logic point_ok(input logic [FE-1:0] x, input logic [FE-1:0] y);
    logic y_in_set;
    y_in_set = (y < FE'(HALF)) || ((y < P_MOD) && (y > P_MOD - FE'(HALF)));
    return y_in_set && (point_k(y) != '0) && (x == point_x(point_k(y)));
  endfunction

  // SCHEDULER
  logic brd_ready, bwr_ready, den_ready, op_ready;
  logic started_q, pt_valid_q, input_done_q;
  logic [BUCKET_ADDR_BITS-1:0] pt_bucket_q;
  elem_t pt_k_q;
  logic pt_fire, pt_finish, pt_load;
  logic pass_start, pt_ready, input_done;
  point_meta_t pt_meta;
  logic [FE-1:0] pt_x, pt_y;
  logic brd_valid, brd_rsp_valid;
  logic [BUCKET_BITS-1:0] brd_bucket_wide, bwr_bucket_wide, landed_bucket_wide;
  bkt_rd_status_t brd_rsp_status;
  logic [FE-1:0] brd_rsp_x, brd_rsp_y;
  logic bwr_valid;
  bkt_wr_op_e bwr_op;
  logic [FE-1:0] bwr_x, bwr_y;
  logic landed_valid;
  logic den_valid;
  den_meta_t den_meta;
  logic [FE-1:0] den_value;
  logic op_valid;
  slot_op_t op_meta;
  logic [FE-1:0] op_x1, op_y1, op_x2, op_y2;
  logic pair_valid, pair_ready;
  pair_meta_t pair_meta;
  logic [FE-1:0] pair_x, pair_y;
  logic batch_free_valid, inv_idle;
  logic [BATCH_ID_BITS-1:0] batch_free_id;
  logic accum_done, win_fail, sched_idle;
  logic force_rsp, force_landed, force_retire, force_free, force_inv;
  logic can_retire, can_free, retire_any, free_any, landing_any;
  logic [BUCKET_ADDR_BITS-1:0] landed_pick, first_landing;
  logic [BATCH_ID_BITS-1:0] retire_batch, free_pick, first_retire_batch, first_free_batch;
  logic [SLOT_IDX_BITS-1:0] retire_slot, first_retire_slot;
  logic [2:0] rsp_wait_q, landed_wait_q, retire_wait_q, free_wait_q, inv_wait_q;

  gv_sched #(
      .FIELD_BITS (FIELD_BITS),
      .WINDOW_BITS(WINDOW_BITS),
      .BATCH_MAX  (BATCH_MAX),
      .P_MOD      (P_MOD),
      .STORE_DEPTH(STORE_DEPTH)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (1'b0),
      .pass_start_i      (pass_start),
      .pt_valid_i        (pt_valid_q),
      .pt_ready_o        (pt_ready),
      .pt_meta_i         (pt_meta),
      .pt_x_i            (pt_x),
      .pt_y_i            (pt_y),
      .input_done_i      (input_done),
      .brd_valid_o       (brd_valid),
      .brd_ready_i       (brd_ready),
      .brd_bucket_o      (brd_bucket_wide),
      .brd_rsp_valid_i   (brd_rsp_valid),
      .brd_rsp_status_i  (brd_rsp_status),
      .brd_rsp_x_i       (brd_rsp_x),
      .brd_rsp_y_i       (brd_rsp_y),
      .bwr_valid_o       (bwr_valid),
      .bwr_ready_i       (bwr_ready),
      .bwr_op_o          (bwr_op),
      .bwr_bucket_o      (bwr_bucket_wide),
      .bwr_x_o           (bwr_x),
      .bwr_y_o           (bwr_y),
      .landed_valid_i    (landed_valid),
      .landed_bucket_i   (landed_bucket_wide),
      .den_valid_o       (den_valid),
      .den_ready_i       (den_ready),
      .den_meta_o        (den_meta),
      .den_value_o       (den_value),
      .inv_idle_i        (inv_idle),
      .op_valid_o        (op_valid),
      .op_ready_i        (op_ready),
      .op_meta_o         (op_meta),
      .op_x1_o           (op_x1),
      .op_y1_o           (op_y1),
      .op_x2_o           (op_x2),
      .op_y2_o           (op_y2),
      .pair_valid_i      (pair_valid),
      .pair_ready_o      (pair_ready),
      .pair_meta_i       (pair_meta),
      .pair_x_i          (pair_x),
      .pair_y_i          (pair_y),
      .batch_free_valid_i(batch_free_valid),
      .batch_free_id_i   (batch_free_id),
      .accum_done_o      (accum_done),
      .win_fail_o        (win_fail),
      .idle_o            (sched_idle)
  );

  assign brd_ready = brd_ready_i || NARROW;
  assign bwr_ready = bwr_ready_i || NARROW;
  assign den_ready = den_ready_i || NARROW;
  assign op_ready = op_ready_i || NARROW;
  assign inv_idle = inv_idle_i || force_inv;

  // PASS AND FRESH POINTS
  // One pass starts in the first cycle out of reset. A point is offered
  // until taken, and input_done rises only with no point on offer.

  assign pass_start = !started_q;
  assign pt_fire = pt_valid_q && pt_ready;
  assign pt_finish = started_q && !input_done_q && !pt_valid_q && done_go_i;
  assign pt_load = started_q && !input_done_q && !pt_finish && (!pt_valid_q || pt_fire) &&
      new_go_i && (new_k_i != '0);
  assign input_done = input_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      pt_valid_q <= 1'b0;
      pt_bucket_q <= '0;
      pt_k_q <= '0;
      input_done_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (pt_finish) input_done_q <= 1'b1;
      if (!pt_valid_q || pt_fire) pt_valid_q <= pt_load;
      if (pt_load) begin
        pt_bucket_q <= NARROW ? BUCKET_ADDR_BITS'(new_bucket_i[0]) : new_bucket_i;
        pt_k_q <= new_k_i;
      end
    end
  end

  always_comb begin
    pt_meta = '0;
    pt_meta.bucket = BUCKET_BITS'(pt_bucket_q);
  end
  assign pt_x = point_x(pt_k_q);
  assign pt_y = point_y(pt_k_q);

  // BUCKET MEMORY
  // A bucket is owned from its read to the landing of the write that the
  // read leads to. Contents change when a write is accepted, which is
  // exact as long as no read meets a write in flight.
  logic [BUCKET_ADDR_BITS-1:0] brd_bucket, bwr_bucket;
  logic read_fire, rsp_fire, bwr_fire, landed_fire;
  logic [BUCKET_ADDR_BITS-1:0] read_queue_q[READS];
  logic [READ_PTR_BITS-1:0] read_head_q, read_tail_q;
  logic [ READ_COUNT_BITS-1:0] read_count_q;
  logic [BUCKET_ADDR_BITS-1:0] rsp_bucket;
  logic [BUCKETS-1:0] occupied_q, owned_q, answered_q, write_q, landing_q;
  elem_t content_q[BUCKETS];
  elem_t expect_q [BUCKETS];

  assign brd_bucket = brd_bucket_wide[BUCKET_ADDR_BITS-1:0];
  assign bwr_bucket = bwr_bucket_wide[BUCKET_ADDR_BITS-1:0];
  assign read_fire = brd_valid && brd_ready;
  assign rsp_fire = (rsp_go_i || force_rsp) && (read_count_q != '0);
  assign rsp_bucket = read_queue_q[read_head_q];
  assign bwr_fire = bwr_valid && bwr_ready;
  assign landed_fire = (landed_go_i && landing_q[landed_pick_i]) || force_landed;

  assign brd_rsp_valid = rsp_fire;
  assign brd_rsp_status = '{occupied: occupied_q[rsp_bucket], uncorrectable: 1'b0};
  assign brd_rsp_x = occupied_q[rsp_bucket] ? point_x(content_q[rsp_bucket]) : '0;
  assign brd_rsp_y = occupied_q[rsp_bucket] ? point_y(content_q[rsp_bucket]) : '0;
  assign landed_valid = landed_fire;
  assign landed_bucket_wide = BUCKET_BITS'(landed_pick);

  // BATCHES AND PAIR RESULTS
  // Slots are kept by batch and slot number. A slot retires only once its
  // batch has closed, since its inverse cannot exist before then.
  localparam int CONTEXTS = BATCH_CTX;
  logic op_fire, den_fire, bucket_op, is_double, pair_fire, free_fire;
  logic [BUCKET_ADDR_BITS-1:0] op_bucket;
  logic [BATCH_ID_BITS-1:0] op_batch;
  logic [SLOT_IDX_BITS-1:0] op_slot;
  elem_t op_k1, op_k2, op_sum;
  logic [FE-1:0] op_den;

  logic [BATCH_MAX-1:0] slot_valid_q[CONTEXTS];
  logic [BATCH_MAX-1:0] slot_pair_q[CONTEXTS];
  logic [BATCH_MAX-1:0] den_seen_q[CONTEXTS];
  logic [BUCKET_ADDR_BITS-1:0] slot_bucket_q[CONTEXTS][BATCH_MAX];
  logic [STORE_ADDR_BITS-1:0] slot_entry_q[CONTEXTS][BATCH_MAX];
  elem_t slot_sum_q[CONTEXTS][BATCH_MAX];
  logic [FE-1:0] slot_den_q[CONTEXTS][BATCH_MAX];
  logic [SLOT_COUNT_BITS-1:0] placed_q[CONTEXTS];
  logic [SLOT_COUNT_BITS-1:0] retired_q[CONTEXTS];
  logic [SLOT_COUNT_BITS-1:0] close_count_q[CONTEXTS];
  logic [CONTEXTS-1:0] closed_q;
  logic [BUCKETS-1:0] batch_bucket_q[CONTEXTS];

  logic pair_pend_q;
  logic [BATCH_ID_BITS-1:0] pair_batch_q;
  logic [BUCKET_ADDR_BITS-1:0] pair_bucket_q;
  logic [STORE_ADDR_BITS-1:0] pair_entry_q;
  elem_t pair_sum_q;

  assign op_fire = op_valid && op_ready;
  assign den_fire = den_valid && den_ready;
  assign bucket_op = (op_meta.kind == OP_ADD_BUCKET) || (op_meta.kind == OP_DBL_BUCKET);
  assign is_double = (op_meta.kind == OP_DBL_BUCKET) || (op_meta.kind == OP_DBL_PAIR);
  assign op_bucket = op_meta.bucket[BUCKET_ADDR_BITS-1:0];
  assign op_batch = op_meta.batch;
  assign op_slot = op_meta.slot[SLOT_IDX_BITS-1:0];
  assign op_k1 = point_k(op_y1);
  assign op_k2 = point_k(op_y2);
  assign op_sum = op_k1 + op_k2;
  assign op_den = is_double ? ((op_y1 < P_MOD - op_y1) ? op_y1 + op_y1 : op_y1 - (P_MOD - op_y1)) :
      ((op_x2 >= op_x1) ? op_x2 - op_x1 : op_x2 + (P_MOD - op_x1));

  logic retire_ok, retire_fire, retire_pair;
  logic [BUCKET_ADDR_BITS-1:0] retire_bucket;

  assign retire_ok = (retire_go_i || force_retire) && (retire_batch < BATCH_ID_BITS'(CONTEXTS)) &&
      closed_q[retire_batch] && slot_valid_q[retire_batch][retire_slot];
  assign retire_pair = slot_pair_q[retire_batch][retire_slot];
  assign retire_fire = retire_ok && (!retire_pair || !pair_pend_q);
  assign retire_bucket = slot_bucket_q[retire_batch][retire_slot];

  assign pair_valid = pair_pend_q;
  always_comb begin
    pair_meta = '0;
    pair_meta.bucket = BUCKET_BITS'(pair_bucket_q);
    pair_meta.entry = ENTRY_BITS'(pair_entry_q);
  end
  assign pair_x = point_x(pair_sum_q);
  assign pair_y = point_y(pair_sum_q);
  assign pair_fire = pair_pend_q && pair_ready;

  assign free_fire = (free_go_i || force_free) && (free_pick < BATCH_ID_BITS'(CONTEXTS)) &&
      closed_q[free_pick] && (retired_q[free_pick] == close_count_q[free_pick]);
  assign batch_free_valid = free_fire;
  assign batch_free_id = free_pick;

  // A pair that cancels leaves the scheduler without crossing a port.
  logic pair_cancel;
  assign pair_cancel = u_sched.u_classify.free_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      read_count_q <= '0;
      occupied_q <= '0;
      owned_q <= '0;
      answered_q <= '0;
      write_q <= '0;
      landing_q <= '0;
      for (int b = 0; b < BUCKETS; b++) begin
        read_queue_q[b] <= '0;
        content_q[b] <= '0;
        expect_q[b] <= '0;
      end
    end else begin
      if (read_fire) begin
        read_queue_q[read_tail_q] <= brd_bucket;
        read_tail_q <= read_tail_q + 1'b1;
        owned_q[brd_bucket] <= 1'b1;
      end
      if (rsp_fire) begin
        read_head_q <= read_head_q + 1'b1;
        answered_q[rsp_bucket] <= 1'b1;
      end
      read_count_q <= read_count_q + READ_COUNT_BITS'(read_fire) - READ_COUNT_BITS'(rsp_fire);

      if (pt_fire) expect_q[pt_bucket_q] <= expect_q[pt_bucket_q] + pt_k_q;

      if (landed_fire) begin
        owned_q[landed_pick] <= 1'b0;
        answered_q[landed_pick] <= 1'b0;
        write_q[landed_pick] <= 1'b0;
        landing_q[landed_pick] <= 1'b0;
      end
      if (bwr_fire) begin
        write_q[bwr_bucket] <= 1'b1;
        landing_q[bwr_bucket] <= 1'b1;
        occupied_q[bwr_bucket] <= (bwr_op == BW_SET);
        content_q[bwr_bucket] <= (bwr_op == BW_SET) ? point_k(bwr_y) : '0;
      end
      if (op_fire && bucket_op) write_q[op_bucket] <= 1'b1;
      if (retire_fire && !retire_pair) begin
        landing_q[retire_bucket]  <= 1'b1;
        occupied_q[retire_bucket] <= 1'b1;
        content_q[retire_bucket]  <= slot_sum_q[retire_batch][retire_slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      pair_pend_q <= 1'b0;
      pair_batch_q <= '0;
      pair_bucket_q <= '0;
      pair_entry_q <= '0;
      pair_sum_q <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        slot_valid_q[c] <= '0;
        slot_pair_q[c] <= '0;
        den_seen_q[c] <= '0;
        placed_q[c] <= '0;
        retired_q[c] <= '0;
        close_count_q[c] <= '0;
        batch_bucket_q[c] <= '0;
        for (int s = 0; s < BATCH_MAX; s++) begin
          slot_bucket_q[c][s] <= '0;
          slot_entry_q[c][s] <= '0;
          slot_sum_q[c][s] <= '0;
          slot_den_q[c][s] <= '0;
        end
      end
    end else begin
      if (op_fire) begin
        slot_valid_q[op_batch][op_slot] <= 1'b1;
        slot_pair_q[op_batch][op_slot] <= !bucket_op;
        slot_bucket_q[op_batch][op_slot] <= op_bucket;
        slot_entry_q[op_batch][op_slot] <= op_meta.entry[STORE_ADDR_BITS-1:0];
        slot_sum_q[op_batch][op_slot] <= op_sum;
        slot_den_q[op_batch][op_slot] <= op_den;
        placed_q[op_batch] <= placed_q[op_batch] + 1'b1;
        if (bucket_op) batch_bucket_q[op_batch][op_bucket] <= 1'b1;
      end
      if (den_fire && (den_meta.kind == DEN_SLOT)) begin
        den_seen_q[den_meta.batch][den_meta.slot[SLOT_IDX_BITS-1:0]] <= 1'b1;
      end
      if (den_fire && (den_meta.kind == DEN_CLOSE)) begin
        closed_q[den_meta.batch] <= 1'b1;
        close_count_q[den_meta.batch] <= den_meta.count;
      end

      // retirement
      if (retire_fire) slot_valid_q[retire_batch][retire_slot] <= 1'b0;
      if (retire_fire && retire_pair) begin
        pair_pend_q <= 1'b1;
        pair_batch_q <= retire_batch;
        pair_bucket_q <= retire_bucket;
        pair_entry_q <= slot_entry_q[retire_batch][retire_slot];
        pair_sum_q <= slot_sum_q[retire_batch][retire_slot];
      end else if (pair_fire) begin
        pair_pend_q <= 1'b0;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        retired_q[c] <= retired_q[c] +
            SLOT_COUNT_BITS'(retire_fire && !retire_pair && (retire_batch == BATCH_ID_BITS'(c))) +
            SLOT_COUNT_BITS'(pair_fire && (pair_batch_q == BATCH_ID_BITS'(c)));
      end

      if (free_fire) begin
        closed_q[free_pick] <= 1'b0;
        placed_q[free_pick] <= '0;
        retired_q[free_pick] <= '0;
        den_seen_q[free_pick] <= '0;
        batch_bucket_q[free_pick] <= '0;
      end
    end
  end

  // FAIR ENVIRONMENT
  // Under FAIR an action that has been possible for ENV_WAIT cycles is
  // taken, on the lowest bucket, batch or slot that allows it.

  always_comb begin
    landing_any   = 1'b0;
    first_landing = '0;
    for (int b = BUCKETS - 1; b >= 0; b--) begin
      if (landing_q[b]) begin
        landing_any   = 1'b1;
        first_landing = BUCKET_ADDR_BITS'(b);
      end
    end
    retire_any = 1'b0;
    first_retire_batch = '0;
    first_retire_slot = '0;
    free_any = 1'b0;
    first_free_batch = '0;
    for (int c = BATCH_CTX - 1; c >= 0; c--) begin
      for (int k = BATCH_MAX - 1; k >= 0; k--) begin
        if (closed_q[c] && slot_valid_q[c][k] && (!slot_pair_q[c][k] || !pair_pend_q)) begin
          retire_any = 1'b1;
          first_retire_batch = BATCH_ID_BITS'(c);
          first_retire_slot = SLOT_IDX_BITS'(k);
        end
      end
      if (closed_q[c] && (retired_q[c] == close_count_q[c])) begin
        free_any = 1'b1;
        first_free_batch = BATCH_ID_BITS'(c);
      end
    end
  end

  assign can_retire = retire_any;
  assign can_free = free_any;
  assign force_rsp = FAIR && (rsp_wait_q >= 3'(ENV_WAIT));
  assign force_landed = FAIR && landing_any && (landed_wait_q >= 3'(ENV_WAIT));
  assign force_retire = FAIR && can_retire && (retire_wait_q >= 3'(ENV_WAIT));
  assign force_free = FAIR && can_free && (free_wait_q >= 3'(ENV_WAIT));
  assign force_inv = FAIR && (inv_wait_q >= 3'(ENV_WAIT));
  assign landed_pick = force_landed ? first_landing : landed_pick_i;
  assign retire_batch = force_retire ? first_retire_batch : retire_batch_i;
  assign retire_slot = force_retire ? first_retire_slot : retire_slot_i;
  assign free_pick = force_free ? first_free_batch : free_pick_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wait_q <= '0;
      landed_wait_q <= '0;
      retire_wait_q <= '0;
      free_wait_q <= '0;
      inv_wait_q <= '0;
    end else begin
      rsp_wait_q <= ((read_count_q != '0) && !rsp_fire) ? rsp_wait_q + 1'b1 : '0;
      landed_wait_q <= (landing_any && !landed_fire) ? landed_wait_q + 1'b1 : '0;
      retire_wait_q <= (can_retire && !retire_fire) ? retire_wait_q + 1'b1 : '0;
      free_wait_q <= (can_free && !free_fire) ? free_wait_q + 1'b1 : '0;
      inv_wait_q <= !inv_idle ? inv_wait_q + 1'b1 : '0;
    end
  end

  // POINT BALANCE
  // Points taken in against points that left through a bucket write, a
  // slot or a cancelled pair, which count two each for a pair.
  logic signed [TOKEN_BITS-1:0] in_flight_q;
  logic signed [TOKEN_BITS-1:0] in_flight_step;

  assign in_flight_step = TOKEN_BITS'(pt_fire) + TOKEN_BITS'(pair_fire) - TOKEN_BITS'(bwr_fire) -
      (op_fire ? (bucket_op ? TOKEN_BITS'(1) : TOKEN_BITS'(2)) : TOKEN_BITS'(0)) -
      (pair_cancel ? TOKEN_BITS'(2) : TOKEN_BITS'(0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_flight_q <= '0;
    else in_flight_q <= in_flight_q + in_flight_step;
  end

  // TABLE STATE
  // Busy bits and parking slots as last written by the table stage.
  logic [BUCKETS-1:0] table_busy_q, table_parked_q;
  logic [BUCKET_ADDR_BITS-1:0] table_bucket;
  logic table_clear, table_busy_we, table_busy_wdata, table_park_we, table_park_wdata;

  assign table_clear = u_sched.u_table.clear_i;
  assign table_bucket = u_sched.u_table.third_q.bucket;
  assign table_busy_we = u_sched.u_table.busy_we;
  assign table_busy_wdata = u_sched.u_table.busy_wdata;
  assign table_park_we = u_sched.u_table.table_we;
  assign table_park_wdata = u_sched.u_table.table_wdata.parked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_busy_q   <= '0;
      table_parked_q <= '0;
    end else if (table_clear) begin
      table_busy_q   <= '0;
      table_parked_q <= '0;
    end else begin
      if (table_busy_we) table_busy_q[table_bucket] <= table_busy_wdata;
      if (table_park_we) table_parked_q[table_bucket] <= table_park_wdata;
    end
  end

  // CHECKS
  logic read_clean, write_owed, clear_genuine, set_empty, op_from_bucket, op_shape, op_slot_new;
  logic den_matches, close_complete, parked_busy, owned_busy, sums_match, env_quiet;

  assign read_clean = !owned_q[brd_bucket] && ((brd_bucket_wide >> BUCKET_ADDR_BITS) == '0);
  assign write_owed = answered_q[bwr_bucket] && !write_q[bwr_bucket] &&
      ((bwr_bucket_wide >> BUCKET_ADDR_BITS) == '0);
  assign set_empty = (bwr_op != BW_SET) || (!occupied_q[bwr_bucket] && point_ok(bwr_x, bwr_y));
  elem_t clear_sum;
  assign clear_sum = point_k(bwr_y) + content_q[bwr_bucket];
  assign clear_genuine = (bwr_op != BW_CLEAR) || (occupied_q[bwr_bucket] && point_ok(
      bwr_x, bwr_y
  ) && (clear_sum == '0));
  assign op_from_bucket = !bucket_op || (answered_q[op_bucket] && !write_q[op_bucket] &&
      occupied_q[op_bucket] && (op_k1 == content_q[op_bucket]));
  assign op_shape = point_ok(
      op_x1, op_y1
  ) && point_ok(
      op_x2, op_y2
  ) && (is_double ? ((op_x1 == op_x2) && (op_y1 == op_y2) && (op_y1 != '0)) : (op_x1 != op_x2));
  assign op_slot_new = (op_batch < BATCH_ID_BITS'(CONTEXTS)) && !closed_q[op_batch] &&
      (op_meta.slot == SLOT_BITS'(placed_q[op_batch])) && (placed_q[op_batch] <
                                                            SLOT_COUNT_BITS'(BATCH_MAX));
  // The op of a slot may be accepted in the cycle of its denominator.
  logic [SLOT_IDX_BITS-1:0] den_slot;
  logic den_same_cycle;
  assign den_slot = den_meta.slot[SLOT_IDX_BITS-1:0];
  assign den_same_cycle = op_fire && (op_batch == den_meta.batch) && (op_meta.slot == den_meta.slot);
  assign den_matches = (den_meta.kind != DEN_SLOT) || ((den_value != '0) &&
      (den_meta.batch < BATCH_ID_BITS'(CONTEXTS)) && !den_seen_q[den_meta.batch][den_slot] &&
      (den_same_cycle ? (den_value == op_den) : (slot_valid_q[den_meta.batch][den_slot] &&
      (den_value == slot_den_q[den_meta.batch][den_slot]))));
  assign close_complete = (den_meta.kind != DEN_CLOSE) || ((den_meta.batch < BATCH_ID_BITS'(CONTEXTS))
      && !closed_q[den_meta.batch] && (den_meta.count != '0) &&
      (den_meta.count == placed_q[den_meta.batch]) &&
      (den_seen_q[den_meta.batch] == BATCH_MAX'((1 << den_meta.count) - 1)));
  assign parked_busy = ((table_parked_q & ~table_busy_q) == '0);
  assign owned_busy = ((owned_q & ~table_busy_q) == '0);

  always_comb begin
    sums_match = 1'b1;
    for (int b = 0; b < BUCKETS; b++) begin
      if ((occupied_q[b] ? content_q[b] : elem_t'(0)) != expect_q[b]) sums_match = 1'b0;
    end
  end

  assign env_quiet = (read_count_q == '0) && (owned_q == '0) && (landing_q == '0) &&
      (closed_q == '0) && !pair_pend_q && (in_flight_q == '0) && input_done_q && sched_idle;

  // PROGRESS
  // A release is issued in the cycle it arrives, every lookup at the table
  // stage has exactly one outcome, and fresh points leave a context for
  // stored points. Under FAIR, no lookup stays out of the entry wait for
  // LOOKUP_BOUND cycles, and the store is never full for FULL_BOUND cycles
  // without an entry coming back.
  localparam int TABLE_CONTEXTS = 8;

  logic release_at_once, one_outcome, fresh_within_reserve, lookup_in_bound, full_in_bound;
  logic [3:0] fresh_contexts;
  logic [5:0] lookup_age_q[TABLE_CONTEXTS];
  logic [5:0] full_age_q;
  logic [TABLE_CONTEXTS-1:0] ctx_valid, ctx_fresh, ctx_waiting;
  logic table_landed, table_issue_landed, table_lookup, store_full, entry_freed, full_stuck;
  logic [2:0] outcomes;

  assign ctx_valid = u_sched.u_table.ctx_valid;
  assign ctx_fresh = u_sched.u_table.u_contexts.fresh_q;
  assign ctx_waiting = u_sched.u_table.wait_entry_mask;
  assign table_landed = landed_valid && !table_clear;
  assign table_issue_landed = u_sched.u_table.issue_landed;
  assign table_lookup = u_sched.u_table.third_lookup;
  assign store_full = u_sched.u_table.store_full_o;
  assign entry_freed = u_sched.u_table.free_push;
  assign full_stuck = store_full && !entry_freed;
  assign outcomes = 3'(u_sched.u_table.do_take) + 3'(u_sched.u_table.do_park) +
      3'(u_sched.u_table.do_pair) + 3'(u_sched.u_table.do_wait_entry);

  always_comb begin
    fresh_contexts  = '0;
    lookup_in_bound = 1'b1;
    for (int i = 0; i < TABLE_CONTEXTS; i++) begin
      fresh_contexts = fresh_contexts + 4'(ctx_valid[i] && ctx_fresh[i]);
      if (lookup_age_q[i] >= 6'(LOOKUP_BOUND)) lookup_in_bound = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < TABLE_CONTEXTS; i++) lookup_age_q[i] <= '0;
      full_age_q <= '0;
    end else begin
      for (int i = 0; i < TABLE_CONTEXTS; i++) begin
        if (ctx_valid[i] && !ctx_waiting[i] && (lookup_age_q[i] != '1))
          lookup_age_q[i] <= lookup_age_q[i] + 1'b1;
        else if (!ctx_valid[i] || ctx_waiting[i]) lookup_age_q[i] <= '0;
      end
      if (full_stuck && (full_age_q != '1)) full_age_q <= full_age_q + 1'b1;
      else if (!full_stuck) full_age_q <= '0;
    end
  end

  assign release_at_once = !table_landed || table_issue_landed;
  assign one_outcome = !table_lookup || (outcomes == 3'd1);
  assign fresh_within_reserve = (fresh_contexts < 4'(TABLE_CONTEXTS));
  assign full_in_bound = (full_age_q < 6'(FULL_BOUND));

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // progress
      if (CHECKS[0]) begin
        progress_release_at_once : assert (release_at_once);
        progress_one_outcome : assert (one_outcome);
        progress_fresh_reserve : assert (fresh_within_reserve);
        progress_lookup_bound : assert (!FAIR || lookup_in_bound);
        progress_full_bound : assert (!FAIR || full_in_bound);
      end

      // conservation
      if (CHECKS[1]) begin
        conserve_sum : assert (!accum_done || sums_match);
        conserve_done : assert (!accum_done || env_quiet);
        conserve_no_duplicate : assert (!in_flight_q[TOKEN_BITS-1]);
        conserve_set_empty : assert (!bwr_fire || set_empty);
        conserve_clear_genuine : assert (!bwr_fire || clear_genuine);
        conserve_op_operands : assert (!op_fire || (op_from_bucket && op_shape));
        conserve_no_failure : assert (!win_fail);
      end

      // conflict freedom
      if (CHECKS[2]) begin
        batch_distinct : assert (!(op_fire && bucket_op) || !batch_bucket_q[op_batch][op_bucket]);
        batch_slot_order : assert (!op_fire || op_slot_new);
        batch_den : assert (!den_fire || den_matches);
        batch_close : assert (!den_fire || close_complete);

        // bucket ownership
        read_no_write_in_flight : assert (!read_fire || read_clean);
        read_queue_room : assert (!read_fire || (read_count_q < READ_COUNT_BITS'(READS)));
        write_after_read : assert (!bwr_fire || write_owed);

        // parking slots
        park_within_busy : assert (parked_busy);
        owned_within_busy : assert (owned_busy);
      end
    end
  end

  // REACHABILITY
  logic [2:0] taken_q;
  logic pair_seen_q, park_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      pair_seen_q <= 1'b0;
      park_seen_q <= 1'b0;
    end else begin
      if (pt_fire && (taken_q != '1)) taken_q <= taken_q + 1'b1;
      if (op_fire && !bucket_op) pair_seen_q <= 1'b1;
      if (u_sched.u_table.release_parked) park_seen_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover_park : cover (u_sched.u_table.do_park);
      cover_release_parked : cover (u_sched.u_table.release_parked);
      cover_pair_add : cover (op_fire && (op_meta.kind == OP_ADD_PAIR));
      cover_pair_double : cover (op_fire && (op_meta.kind == OP_DBL_PAIR));
      cover_pair_cancel : cover (pair_cancel);
      cover_pair_result : cover (pair_fire);
      cover_bucket_cancel : cover (bwr_fire && (bwr_op == BW_CLEAR));
      cover_entry_wait : cover (u_sched.u_table.do_wait_entry);
      cover_done_two_points : cover (accum_done && (taken_q >= 3'd2));
`ifndef FORMAL
      // too deep for the bounded search, reached in simulation
      cover_bucket_double : cover (op_fire && (op_meta.kind == OP_DBL_BUCKET));
      cover_full_batch :
      cover (den_fire && (den_meta.kind == DEN_CLOSE) &&
                                (den_meta.count == SLOT_COUNT_BITS'(BATCH_MAX)));
      cover_done_after_pair : cover (accum_done && pair_seen_q && park_seen_q);
`endif
    end
  end

`ifndef FORMAL
  // CONCURRENT TWINS
  property sva_conserve_sum;
    @(posedge clk_i) disable iff (!rst_ni) accum_done |-> sums_match;
  endproperty
  property sva_conserve_done;
    @(posedge clk_i) disable iff (!rst_ni) accum_done |-> env_quiet;
  endproperty
  property sva_conserve_no_duplicate;
    @(posedge clk_i) disable iff (!rst_ni) in_flight_q >= 0;
  endproperty
  property sva_conserve_writes;
    @(posedge clk_i) disable iff (!rst_ni) bwr_fire |-> (set_empty && clear_genuine);
  endproperty
  property sva_conserve_op_operands;
    @(posedge clk_i) disable iff (!rst_ni) op_fire |-> (op_from_bucket && op_shape);
  endproperty
  property sva_conserve_no_failure;
    @(posedge clk_i) disable iff (!rst_ni) !win_fail;
  endproperty
  property sva_batch_distinct;
    @(posedge clk_i) disable iff (!rst_ni)
        (op_fire && bucket_op) |-> !batch_bucket_q[op_batch][op_bucket];
  endproperty
  property sva_batch_slot_order;
    @(posedge clk_i) disable iff (!rst_ni) op_fire |-> op_slot_new;
  endproperty
  property sva_batch_den;
    @(posedge clk_i) disable iff (!rst_ni) den_fire |-> (den_matches && close_complete);
  endproperty
  property sva_read_no_write_in_flight;
    @(posedge clk_i) disable iff (!rst_ni)
        read_fire |-> (read_clean && (read_count_q < READ_COUNT_BITS'(READS)));
  endproperty
  property sva_write_after_read;
    @(posedge clk_i) disable iff (!rst_ni) bwr_fire |-> write_owed;
  endproperty
  property sva_progress_release;
    @(posedge clk_i) disable iff (!rst_ni) table_landed |-> table_issue_landed;
  endproperty
  property sva_progress_outcome;
    @(posedge clk_i) disable iff (!rst_ni) table_lookup |-> (outcomes == 3'd1);
  endproperty
  property sva_progress_reserve;
    @(posedge clk_i) disable iff (!rst_ni) fresh_contexts < 4'(TABLE_CONTEXTS);
  endproperty
  property sva_progress_full;
    @(posedge clk_i) disable iff (!rst_ni || !FAIR) not (full_stuck [* FULL_BOUND]);
  endproperty
  property sva_park_within_busy;
    @(posedge clk_i) disable iff (!rst_ni) parked_busy && owned_busy;
  endproperty

  a_conserve_sum :
  assert property (sva_conserve_sum);
  a_conserve_done :
  assert property (sva_conserve_done);
  a_conserve_no_duplicate :
  assert property (sva_conserve_no_duplicate);
  a_conserve_writes :
  assert property (sva_conserve_writes);
  a_conserve_op_operands :
  assert property (sva_conserve_op_operands);
  a_conserve_no_failure :
  assert property (sva_conserve_no_failure);
  a_batch_distinct :
  assert property (sva_batch_distinct);
  a_batch_slot_order :
  assert property (sva_batch_slot_order);
  a_batch_den :
  assert property (sva_batch_den);
  a_read_no_write_in_flight :
  assert property (sva_read_no_write_in_flight);
  a_write_after_read :
  assert property (sva_write_after_read);
  a_park_within_busy :
  assert property (sva_park_within_busy);
  a_progress_release :
  assert property (sva_progress_release);
  a_progress_outcome :
  assert property (sva_progress_outcome);
  a_progress_reserve :
  assert property (sva_progress_reserve);
  for (genvar i = 0; i < TABLE_CONTEXTS; i++) begin : g_lookup_twin
    a_progress_lookup :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !FAIR)
        not ((ctx_valid[i] && !ctx_waiting[i]) [* LOOKUP_BOUND]));
  end
  a_progress_full :
  assert property (sva_progress_full);
`endif

endmodule
