// Bucket reads and the classification of a point against its bucket or its parked partner.
module gv_sched_classify
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BUCKET_ADDR_BITS = 12,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1,
    parameter int READ_QUEUE_DEPTH = 4,
    parameter int WRITE_DEPTH = 4,
    parameter int SLOT_DEPTH = 4,
    parameter int PAIR_QUEUE_DEPTH = 4,
    parameter int STORE_ADDR_BITS = 10,
    localparam int FE = FIELD_BITS,
    localparam int READ_QUEUE_COUNT_BITS = $clog2(READ_QUEUE_DEPTH + 1),
    localparam int PAIR_QUEUE_COUNT_BITS = $clog2(PAIR_QUEUE_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // TAKEN BUCKETS
    input  logic                             take_valid_i,
    input  logic [     BUCKET_ADDR_BITS-1:0] take_bucket_i,
    input  logic                             take_parity_i,
    input  logic [                   FE-1:0] take_x_i,
    input  logic [                   FE-1:0] take_y_i,
    output logic [READ_QUEUE_COUNT_BITS-1:0] read_queue_count_o,

    // PAIRS WITH A PARKED POINT, room reserved through the pair queue count
    input  logic                             pair_valid_i,
    input  logic [     BUCKET_ADDR_BITS-1:0] pair_bucket_i,
    input  logic                             pair_bucket_parity_i,
    input  logic [      STORE_ADDR_BITS-1:0] pair_entry_i,
    input  logic                             pair_entry_parity_i,
    input  logic [                   FE-1:0] pair_x1_i,
    input  logic [                   FE-1:0] pair_y1_i,
    input  logic [                   FE-1:0] pair_x2_i,
    input  logic [                   FE-1:0] pair_y2_i,
    output logic [PAIR_QUEUE_COUNT_BITS-1:0] pair_queue_count_o,

    // BUCKET READS
    output logic                                  brd_valid_o,
    input  logic                                  brd_ready_i,
    output logic           [BUCKET_ADDR_BITS-1:0] brd_bucket_o,
    input  logic                                  brd_rsp_valid_i,
    input  bkt_rd_status_t                        brd_rsp_status_i,
    input  logic           [              FE-1:0] brd_rsp_x_i,
    input  logic           [              FE-1:0] brd_rsp_y_i,

    // DIRECT BUCKET WRITES
    output logic                              bwr_valid_o,
    input  logic                              bwr_ready_i,
    output bkt_wr_op_e                        bwr_op_o,
    output logic       [BUCKET_ADDR_BITS-1:0] bwr_bucket_o,
    output logic       [              FE-1:0] bwr_x_o,
    output logic       [              FE-1:0] bwr_y_o,

    // SLOTS FOR A BATCH
    output logic                              slot_valid_o,
    input  logic                              slot_ready_i,
    output slot_kind_e                        slot_kind_o,
    output logic       [BUCKET_ADDR_BITS-1:0] slot_bucket_o,
    output logic       [ STORE_ADDR_BITS-1:0] slot_entry_o,
    output logic                              slot_parity_o,  // of kind, bucket and entry
    output logic       [              FE-1:0] slot_x1_o,
    output logic       [              FE-1:0] slot_y1_o,
    output logic       [              FE-1:0] slot_x2_o,
    output logic       [              FE-1:0] slot_y2_o,
    output logic       [              FE-1:0] slot_den_o,

    // ENTRIES OF CANCELLED PAIRS
    output logic                       free_valid_o,
    input  logic                       free_ready_i,
    output logic [STORE_ADDR_BITS-1:0] free_entry_o,
    output logic                       free_parity_o,

    output logic       win_fail_o,
    output logic       parity_error_o,
    output logic [1:0] absorb_o,        // points classified this cycle
    output logic [5:0] held_o,          // points between the table and the outputs
    output logic       quiet_o,         // nothing here can still add a slot
    output logic       idle_o
);

  `include "gv_assert.svh"

  localparam int QUEUE_PTR_BITS = (READ_QUEUE_DEPTH > 1) ? $clog2(READ_QUEUE_DEPTH) : 1;
  localparam int MAX_DEPTH = (WRITE_DEPTH > SLOT_DEPTH) ? WRITE_DEPTH : SLOT_DEPTH;
  localparam int FLIGHT_BITS = $clog2(MAX_DEPTH + 1) + 1;
  localparam int WRITE_COUNT_BITS = $clog2(WRITE_DEPTH + 1);
  localparam int SLOT_FIFO_COUNT_BITS = $clog2(SLOT_DEPTH + 1);
  localparam int FREE_DEPTH = 4;
  localparam int FREE_COUNT_BITS = $clog2(FREE_DEPTH + 1);
  localparam int CHUNK_BITS = 64;
  localparam int CHUNKS = (FE + CHUNK_BITS - 1) / CHUNK_BITS;
  localparam int PAD_BITS = CHUNKS * CHUNK_BITS;
  localparam int CTL_BITS = BUCKET_ADDR_BITS + STORE_ADDR_BITS + 5;

  function automatic logic [QUEUE_PTR_BITS-1:0] next_ptr(input logic [QUEUE_PTR_BITS-1:0] ptr);
    return (ptr == QUEUE_PTR_BITS'(READ_QUEUE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [CHUNKS-1:0] zero_chunks(input logic [FE-1:0] value);
    logic [PAD_BITS-1:0] padded;
    padded = PAD_BITS'(value);
    for (int c = 0; c < CHUNKS; c++) zero_chunks[c] = (padded[c*CHUNK_BITS+:CHUNK_BITS] == '0);
  endfunction

  // READ QUEUE
  // Points wait here from the lookup to the response of their bucket read.
  logic [BUCKET_ADDR_BITS-1:0] queue_bucket_q[READ_QUEUE_DEPTH];
  logic [READ_QUEUE_DEPTH-1:0] queue_parity_q;
  logic [FE-1:0] queue_x_q[READ_QUEUE_DEPTH];
  logic [FE-1:0] queue_y_q[READ_QUEUE_DEPTH];
  logic [QUEUE_PTR_BITS-1:0] queue_tail_q, queue_issue_q, queue_head_q;
  logic [READ_QUEUE_COUNT_BITS-1:0] queue_count_q, queue_unsent_q;
  logic [FLIGHT_BITS-1:0] flight_q;  // reads issued and not yet classified
  logic [WRITE_COUNT_BITS-1:0] write_count;
  logic [SLOT_FIFO_COUNT_BITS-1:0] slot_count;
  logic [FREE_COUNT_BITS-1:0] free_count;
  logic read_credit, pair_credit, read_fire, response, pair_admit;
  logic stage4_valid_q;

  function automatic logic room(input logic [FLIGHT_BITS-1:0] used, input int depth);
    return int'(used) < depth;
  endfunction

  // A read is issued only when every output queue has room for its
  // outcome, because the response cannot be held back. A pair leaves room
  // for a read that is waiting, so that brd_valid_o never drops.
  assign read_credit = room(
      FLIGHT_BITS'(write_count) + flight_q, WRITE_DEPTH
  ) && room(
      FLIGHT_BITS'(slot_count) + flight_q, SLOT_DEPTH
  ) && room(
      FLIGHT_BITS'(free_count) + flight_q, FREE_DEPTH
  );
  assign pair_credit = room(
      FLIGHT_BITS'(write_count) + flight_q + FLIGHT_BITS'(brd_valid_o), WRITE_DEPTH
  ) && room(
      FLIGHT_BITS'(slot_count) + flight_q + FLIGHT_BITS'(brd_valid_o), SLOT_DEPTH
  ) && room(
      FLIGHT_BITS'(free_count) + flight_q + FLIGHT_BITS'(brd_valid_o), FREE_DEPTH
  );

  assign brd_valid_o = (queue_unsent_q != '0) && read_credit && !clear_i;
  assign brd_bucket_o = queue_bucket_q[queue_issue_q];
  assign read_fire = brd_valid_o && brd_ready_i;
  assign response = brd_rsp_valid_i && !clear_i;
  assign read_queue_count_o = queue_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_tail_q <= '0;
      queue_issue_q <= '0;
      queue_head_q <= '0;
      queue_count_q <= '0;
      queue_unsent_q <= '0;
      flight_q <= '0;
    end else if (clear_i) begin
      queue_tail_q <= '0;
      queue_issue_q <= '0;
      queue_head_q <= '0;
      queue_count_q <= '0;
      queue_unsent_q <= '0;
      flight_q <= '0;
    end else begin
      if (take_valid_i) queue_tail_q <= next_ptr(queue_tail_q);
      if (read_fire) queue_issue_q <= next_ptr(queue_issue_q);
      if (response) queue_head_q <= next_ptr(queue_head_q);
      queue_count_q <= queue_count_q + READ_QUEUE_COUNT_BITS'(take_valid_i) - READ_QUEUE_COUNT_BITS'(response);
      queue_unsent_q <= queue_unsent_q + READ_QUEUE_COUNT_BITS'(take_valid_i) - READ_QUEUE_COUNT_BITS'(read_fire);
      flight_q <= flight_q + FLIGHT_BITS'(read_fire) + FLIGHT_BITS'(pair_admit) -
          FLIGHT_BITS'(stage4_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_valid_i) begin
      queue_bucket_q[queue_tail_q] <= take_bucket_i;
      queue_parity_q[queue_tail_q] <= take_parity_i;
      queue_x_q[queue_tail_q] <= take_x_i;
      queue_y_q[queue_tail_q] <= take_y_i;
    end
  end

  // PAIR QUEUE
  logic pair_queue_valid;
  logic [BUCKET_ADDR_BITS-1:0] pair_queue_bucket;
  logic [STORE_ADDR_BITS-1:0] pair_queue_entry;
  logic pair_queue_bucket_parity, pair_queue_entry_parity;
  logic [FE-1:0] pair_queue_x1, pair_queue_y1, pair_queue_x2, pair_queue_y2;
  logic pair_queue_ready;

  gv_fifo #(
      .WIDTH(BUCKET_ADDR_BITS + STORE_ADDR_BITS + 2 + 4 * FE),
      .DEPTH(PAIR_QUEUE_DEPTH)
  ) u_pair_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_i),
      .in_valid_i(pair_valid_i && !clear_i),
      .in_ready_o(pair_queue_ready),
      .in_data_i({
        pair_bucket_i,
        pair_bucket_parity_i,
        pair_entry_i,
        pair_entry_parity_i,
        pair_y2_i,
        pair_x2_i,
        pair_y1_i,
        pair_x1_i
      }),
      .out_valid_o(pair_queue_valid),
      .out_ready_i(pair_admit),
      .out_data_o({
        pair_queue_bucket,
        pair_queue_bucket_parity,
        pair_queue_entry,
        pair_queue_entry_parity,
        pair_queue_y2,
        pair_queue_x2,
        pair_queue_y1,
        pair_queue_x1
      }),
      .count_o(pair_queue_count_o)
  );

  // Bucket responses cannot wait, so a pair takes the lanes in a cycle
  // without one.
  assign pair_admit = pair_queue_valid && !response && pair_credit && !clear_i;

  // STAGE 1: RESPONSE OR PAIR
  // Coordinates of an empty or uncorrectable bucket are zeroed here, because
  // the lanes below take reduced operands only.
  logic stage1_valid_q, stage1_pair_q;
  logic [BUCKET_ADDR_BITS-1:0] stage1_bucket_q;
  logic [ STORE_ADDR_BITS-1:0] stage1_entry_q;
  logic stage1_occupied_q, stage1_uncorrectable_q;
  logic stage1_bucket_parity_q, stage1_entry_parity_q;
  logic [FE-1:0] stage1_x1_q, stage1_y1_q, stage1_x2_q, stage1_y2_q;
  logic bucket_usable;

  assign bucket_usable = brd_rsp_status_i.occupied && !brd_rsp_status_i.uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_pair_q  <= 1'b0;
    end else begin
      stage1_valid_q <= response || pair_admit;
      stage1_pair_q  <= pair_admit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (response) begin
      stage1_bucket_q <= queue_bucket_q[queue_head_q];
      stage1_bucket_parity_q <= queue_parity_q[queue_head_q];
      stage1_entry_q <= '0;
      stage1_entry_parity_q <= 1'b0;
      stage1_occupied_q <= bucket_usable;
      stage1_uncorrectable_q <= brd_rsp_status_i.uncorrectable;
      stage1_x1_q <= bucket_usable ? brd_rsp_x_i : '0;
      stage1_y1_q <= bucket_usable ? brd_rsp_y_i : '0;
      stage1_x2_q <= queue_x_q[queue_head_q];
      stage1_y2_q <= queue_y_q[queue_head_q];
    end else if (pair_admit) begin
      stage1_bucket_q <= pair_queue_bucket;
      stage1_bucket_parity_q <= pair_queue_bucket_parity;
      stage1_entry_q <= pair_queue_entry;
      stage1_entry_parity_q <= pair_queue_entry_parity;
      stage1_occupied_q <= 1'b1;
      stage1_uncorrectable_q <= 1'b0;
      stage1_x1_q <= pair_queue_x1;
      stage1_y1_q <= pair_queue_y1;
      stage1_x2_q <= pair_queue_x2;
      stage1_y2_q <= pair_queue_y2;
    end
  end

  // STAGES 2 AND 3: MODULAR LANES
  // The lanes carry the operands in their tags to keep them aligned with
  // x2 - x1, y1 + y2 and 2 * y1.
  logic stage2_live_q, stage3_live_q, stage2_pair_q, stage3_pair_q;
  logic dx_valid, sum_valid, double_valid, stage3_valid;
  logic [FE-1:0] stage3_dx, stage3_sum, stage3_double;
  logic [CTL_BITS-1:0] stage3_ctl;
  logic [2*FE-1:0] stage3_bucket_point, stage3_new_point;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_live_q <= 1'b0;
      stage3_live_q <= 1'b0;
      stage2_pair_q <= 1'b0;
      stage3_pair_q <= 1'b0;
    end else if (clear_i) begin
      stage2_live_q <= 1'b0;
      stage3_live_q <= 1'b0;
      stage2_pair_q <= 1'b0;
      stage3_pair_q <= 1'b0;
    end else begin
      stage2_live_q <= stage1_valid_q;
      stage3_live_q <= stage2_live_q;
      stage2_pair_q <= stage1_valid_q && stage1_pair_q;
      stage3_pair_q <= stage2_pair_q;
    end
  end

  gv_modadd #(
      .WIDTH   (FE),
      .MODULUS (P_MOD),
      .TAG_BITS(CTL_BITS)
  ) u_dx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(stage1_valid_q),
      .sub_i(1'b1),
      .a_i(stage1_x2_q),
      .b_i(stage1_x1_q),
      .tag_i({
        stage1_pair_q,
        stage1_entry_q,
        stage1_entry_parity_q,
        stage1_bucket_q,
        stage1_bucket_parity_q,
        stage1_occupied_q,
        stage1_uncorrectable_q
      }),
      .out_valid_o(dx_valid),
      .sum_o(stage3_dx),
      .tag_o(stage3_ctl)
  );

  gv_modadd #(
      .WIDTH   (FE),
      .MODULUS (P_MOD),
      .TAG_BITS(2 * FE)
  ) u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage1_valid_q),
      .sub_i      (1'b0),
      .a_i        (stage1_y1_q),
      .b_i        (stage1_y2_q),
      .tag_i      ({stage1_y1_q, stage1_x1_q}),
      .out_valid_o(sum_valid),
      .sum_o      (stage3_sum),
      .tag_o      (stage3_bucket_point)
  );

  gv_modadd #(
      .WIDTH   (FE),
      .MODULUS (P_MOD),
      .TAG_BITS(2 * FE)
  ) u_double (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage1_valid_q),
      .sub_i      (1'b0),
      .a_i        (stage1_y1_q),
      .b_i        (stage1_y1_q),
      .tag_i      ({stage1_y2_q, stage1_x2_q}),
      .out_valid_o(double_valid),
      .sum_o      (stage3_double),
      .tag_o      (stage3_new_point)
  );

  // Lane valids are cleared by reset only, so an op that was in the lanes
  // during a flush is dropped here.
  assign stage3_valid = stage3_live_q && dx_valid && sum_valid && double_valid && !clear_i;

  // STAGE 4: ZERO AND EQUALITY TESTS PER CHUNK
  logic [CHUNKS-1:0] stage4_dx_zero_q, stage4_sum_zero_q, stage4_y_equal_q;
  logic [BUCKET_ADDR_BITS-1:0] stage4_bucket_q;
  logic [ STORE_ADDR_BITS-1:0] stage4_entry_q;
  logic stage4_pair_q, stage4_occupied_q, stage4_uncorrectable_q;
  logic stage4_bucket_parity_q, stage4_entry_parity_q;
  logic [FE-1:0] stage4_x1_q, stage4_y1_q, stage4_x2_q, stage4_y2_q, stage4_dx_q, stage4_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage4_valid_q <= 1'b0;
    end else if (clear_i) begin
      stage4_valid_q <= 1'b0;
    end else begin
      stage4_valid_q <= stage3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage3_valid) begin
      stage4_dx_zero_q <= zero_chunks(stage3_dx);
      stage4_sum_zero_q <= zero_chunks(stage3_sum);
      stage4_y_equal_q <= zero_chunks(stage3_bucket_point[2*FE-1:FE] ^ stage3_new_point[2*FE-1:FE]);
      {
        stage4_pair_q,
        stage4_entry_q,
        stage4_entry_parity_q,
        stage4_bucket_q,
        stage4_bucket_parity_q,
        stage4_occupied_q,
        stage4_uncorrectable_q
      } <= stage3_ctl;
      {stage4_y1_q, stage4_x1_q} <= stage3_bucket_point;
      {stage4_y2_q, stage4_x2_q} <= stage3_new_point;
      stage4_dx_q <= stage3_dx;
      stage4_double_q <= stage3_double;
    end
  end

  // DECISION
  logic same_x, opposite_y, same_y;
  logic to_write, to_slot, to_free, failed;
  bkt_wr_op_e write_op;
  logic [FE-1:0] write_x, write_y;
  slot_kind_e kind;

  always_comb begin
    same_x = &stage4_dx_zero_q;
    opposite_y = &stage4_sum_zero_q;
    same_y = &stage4_y_equal_q;
    to_write = 1'b1;
    to_slot = 1'b0;
    to_free = 1'b0;
    failed = 1'b0;
    write_op = BW_SET;
    write_x = stage4_x2_q;
    write_y = stage4_y2_q;
    kind = OP_ADD_BUCKET;
    if (stage4_pair_q) begin
      // A cancelled pair frees the parked point's entry and nothing re-enters.
      to_write = 1'b0;
      if (!same_x) begin
        to_slot = 1'b1;
        kind = OP_ADD_PAIR;
      end else if (opposite_y) begin
        to_free = 1'b1;
      end else if (same_y) begin
        to_slot = 1'b1;
        kind = OP_DBL_PAIR;
      end else begin
        to_free = 1'b1;
        failed  = 1'b1;
      end
    end else if (!stage4_occupied_q) begin
      failed = stage4_uncorrectable_q;
    end else if (!same_x) begin
      to_write = 1'b0;
    end else if (opposite_y) begin
      write_op = BW_CLEAR;
    end else if (same_y) begin
      to_write = 1'b0;
      kind = OP_DBL_BUCKET;
    end else begin
      // Equal x with unrelated y values is not a curve case, so the bucket
      // is kept as it was and the window is retried.
      failed  = 1'b1;
      write_x = stage4_x1_q;
      write_y = stage4_y1_q;
    end
    if (!stage4_pair_q) to_slot = !to_write;
  end

  // OUTPUT QUEUES
  logic write_push, write_ready, write_valid, bwr_parity;
  logic slot_push, slot_fifo_ready, slot_fifo_valid;
  logic free_push, free_fifo_ready, free_fifo_valid;
  logic is_double;
  logic write_parity, slot_parity;

  assign write_push = stage4_valid_q && to_write && !clear_i;
  assign slot_push = stage4_valid_q && to_slot && !clear_i;
  assign free_push = stage4_valid_q && to_free && !clear_i;
  assign is_double = (kind == OP_DBL_BUCKET) || (kind == OP_DBL_PAIR);

  // The parities of the bucket and the entry came along with them, and the
  // op and the kind are added here.
  assign write_parity = stage4_bucket_parity_q ^ (^write_op);
  assign slot_parity = stage4_bucket_parity_q ^ stage4_entry_parity_q ^ (^kind);

  gv_fifo #(
      .WIDTH(2 + BUCKET_ADDR_BITS + 2 * FE),
      .DEPTH(WRITE_DEPTH)
  ) u_write_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (write_push),
      .in_ready_o (write_ready),
      .in_data_i  ({write_parity, write_op, stage4_bucket_q, write_y, write_x}),
      .out_valid_o(write_valid),
      .out_ready_i(bwr_ready_i && !clear_i),
      .out_data_o ({bwr_parity, bwr_op_o, bwr_bucket_o, bwr_y_o, bwr_x_o}),
      .count_o    (write_count)
  );

  assign bwr_valid_o = write_valid && !clear_i;

  gv_fifo #(
      .WIDTH(3 + BUCKET_ADDR_BITS + STORE_ADDR_BITS + 5 * FE),
      .DEPTH(SLOT_DEPTH)
  ) u_slot_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_i),
      .in_valid_i(slot_push),
      .in_ready_o(slot_fifo_ready),
      .in_data_i({
        slot_parity,
        kind,
        stage4_bucket_q,
        stage4_entry_q,
        is_double ? stage4_double_q : stage4_dx_q,
        stage4_y2_q,
        stage4_x2_q,
        stage4_y1_q,
        stage4_x1_q
      }),
      .out_valid_o(slot_fifo_valid),
      .out_ready_i(slot_ready_i && !clear_i),
      .out_data_o({
        slot_parity_o,
        slot_kind_o,
        slot_bucket_o,
        slot_entry_o,
        slot_den_o,
        slot_y2_o,
        slot_x2_o,
        slot_y1_o,
        slot_x1_o
      }),
      .count_o(slot_count)
  );

  assign slot_valid_o = slot_fifo_valid && !clear_i;

  gv_fifo #(
      .WIDTH(STORE_ADDR_BITS + 1),
      .DEPTH(FREE_DEPTH)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (free_push),
      .in_ready_o (free_fifo_ready),
      .in_data_i  ({stage4_entry_q, stage4_entry_parity_q}),
      .out_valid_o(free_fifo_valid),
      .out_ready_i(free_ready_i && !clear_i),
      .out_data_o ({free_entry_o, free_parity_o}),
      .count_o    (free_count)
  );

  assign free_valid_o = free_fifo_valid && !clear_i;

  // WINDOW FAILURE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_fail_o <= 1'b0;
    end else begin
      win_fail_o <= stage4_valid_q && failed && !clear_i;
    end
  end

  // PARITY CHECKS
  // A bucket read is checked as it is issued and a direct write as it
  // leaves. Slots and freed entries are checked where they are used.
  logic read_error, write_error;

  assign read_error  = read_fire && (^{brd_bucket_o, queue_parity_q[queue_issue_q]});
  assign write_error = bwr_valid_o && bwr_ready_i && (^{bwr_parity, bwr_op_o, bwr_bucket_o});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_error_o <= 1'b0;
    else parity_error_o <= (read_error || write_error) && !clear_i;
  end

  // STATUS
  // A pair holds two points until it is classified.
  assign absorb_o = (stage4_valid_q && !clear_i) ? (stage4_pair_q ? 2'd2 : 2'd1) : 2'd0;
  assign held_o = 6'(queue_count_q) + 6'(2 * pair_queue_count_o) +
      6'(stage1_valid_q) + 6'(stage1_valid_q && stage1_pair_q) +
      6'(stage2_live_q) + 6'(stage2_pair_q) + 6'(stage3_live_q) + 6'(stage3_pair_q) +
      6'(stage4_valid_q) + 6'(stage4_valid_q && stage4_pair_q);
  assign quiet_o = (queue_count_q == '0) && (flight_q == '0) && !slot_fifo_valid && !pair_queue_valid;
  assign idle_o = quiet_o && !write_valid && !free_fifo_valid;

  // ASSERTIONS
  `GV_ASSERT(classify_queue_room,
             take_valid_i |-> (queue_count_q < READ_QUEUE_COUNT_BITS'(READ_QUEUE_DEPTH)))
  `GV_ASSERT(classify_response_expected, response |-> (queue_count_q != queue_unsent_q))
  `GV_ASSERT(classify_write_room, write_push |-> write_ready)
  `GV_ASSERT(classify_slot_room, slot_push |-> slot_fifo_ready)
  `GV_ASSERT(classify_free_room, free_push |-> free_fifo_ready)
  `GV_ASSERT(classify_pair_room, (pair_valid_i && !clear_i) |-> pair_queue_ready)
  `GV_ASSERT(classify_pair_alone, !(stage1_valid_q && stage1_pair_q && stage1_uncorrectable_q))
  `GV_ASSERT(classify_lanes_aligned,
             (stage3_live_q && !clear_i) |-> (dx_valid && sum_valid && double_valid))
  `GV_ASSERT(classify_no_zero_den, slot_push |-> (is_double ? !(&zero_chunks(stage4_double_q
                                   )) : !same_x))
  `GV_ASSERT(classify_no_parity_error, !(read_error || write_error))
  `GV_ASSERT_HANDSHAKE_WITHDRAW(classify_brd, brd_valid_o, brd_ready_i, brd_bucket_o, clear_i)

endmodule
