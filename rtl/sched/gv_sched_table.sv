// Bucket table with its lookup contexts, collision store and re-entry queue.
module gv_sched_table
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BUCKET_ADDR_BITS = 12,
    parameter int STORE_DEPTH = 800,
    parameter int CONTEXTS = 8,
    parameter int READ_QUEUE_DEPTH = 4,
    localparam int FE = FIELD_BITS,
    localparam int STORE_ADDR_BITS = $clog2(STORE_DEPTH),
    localparam int READ_QUEUE_COUNT_BITS = $clog2(READ_QUEUE_DEPTH + 1),
    localparam int HELD_BITS = STORE_ADDR_BITS + 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // FRESH POINTS
    input  logic                        pt_valid_i,
    output logic                        pt_ready_o,
    input  logic [BUCKET_ADDR_BITS-1:0] pt_bucket_i,
    input  logic [              FE-1:0] pt_x_i,
    input  logic [              FE-1:0] pt_y_i,

    // PAIR RESULTS
    input  logic                        pair_valid_i,
    output logic                        pair_ready_o,
    input  logic [BUCKET_ADDR_BITS-1:0] pair_bucket_i,
    input  logic [ STORE_ADDR_BITS-1:0] pair_entry_i,
    input  logic [              FE-1:0] pair_x_i,
    input  logic [              FE-1:0] pair_y_i,

    // BUCKET RELEASES
    input logic                        landed_valid_i,
    input logic [BUCKET_ADDR_BITS-1:0] landed_bucket_i,

    // TAKEN BUCKETS, room reserved through the read queue count
    output logic                             take_valid_o,
    output logic [     BUCKET_ADDR_BITS-1:0] take_bucket_o,
    output logic [                   FE-1:0] take_x_o,
    output logic [                   FE-1:0] take_y_o,
    input  logic [READ_QUEUE_COUNT_BITS-1:0] read_queue_count_i,

    output logic                 lookup_pending_o,
    output logic [HELD_BITS-1:0] held_o,
    output logic                 idle_o
);

  `include "gv_assert.svh"

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int CTX_COUNT_BITS = $clog2(CONTEXTS + 1);
  localparam int FIFO_DEPTH = 2;
  localparam int FIFO_COUNT_BITS = $clog2(FIFO_DEPTH + 1);
  localparam int QUEUE_COUNT_BITS = $clog2(STORE_DEPTH + 3);
  localparam int PIPE_COUNT_BITS = 2;

  // Free contexts that a lookup of each source must leave behind. A re-entry
  // keeps one for pair results and a fresh point keeps one more for
  // re-entries, so that stored points can always come back in.
  localparam int FRESH_RESERVE = 2;
  localparam int REENTRY_RESERVE = 1;

  typedef enum logic [1:0] {
    CTX_FLIGHT,
    CTX_WAIT_BUCKET,
    CTX_WAIT_ENTRY,
    CTX_READY
  } ctx_state_e;

  typedef struct packed {
    logic                        valid;
    logic                        landed;  // a release, else a lookup
    logic [BUCKET_ADDR_BITS-1:0] bucket;
    logic [CTX_BITS-1:0]         ctx;
  } table_op_t;

  typedef struct packed {
    logic                       parked;
    logic [STORE_ADDR_BITS-1:0] entry;
  } park_t;

  typedef struct packed {
    logic                        valid;
    logic [BUCKET_ADDR_BITS-1:0] bucket;
    logic                        busy;
    park_t                       park;
  } table_write_t;

  typedef struct packed {
    logic [BUCKET_ADDR_BITS-1:0] bucket;
    logic [STORE_ADDR_BITS-1:0]  entry;
  } reentry_t;

  // INPUT BUFFERS
  logic pt_fifo_ready, pt_fifo_valid, pt_pop;
  logic [BUCKET_ADDR_BITS-1:0] pt_fifo_bucket;
  logic [FE-1:0] pt_fifo_x, pt_fifo_y;
  logic [FIFO_COUNT_BITS-1:0] pt_fifo_count;

  gv_fifo #(
      .WIDTH(BUCKET_ADDR_BITS + 2 * FE),
      .DEPTH(FIFO_DEPTH)
  ) u_pt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (pt_valid_i && !clear_i),
      .in_ready_o (pt_fifo_ready),
      .in_data_i  ({pt_bucket_i, pt_y_i, pt_x_i}),
      .out_valid_o(pt_fifo_valid),
      .out_ready_i(pt_pop),
      .out_data_o ({pt_fifo_bucket, pt_fifo_y, pt_fifo_x}),
      .count_o    (pt_fifo_count)
  );

  assign pt_ready_o = pt_fifo_ready && !clear_i;

  logic pair_fifo_ready, pair_fifo_valid, pair_pop;
  logic [BUCKET_ADDR_BITS-1:0] pair_fifo_bucket;
  logic [ STORE_ADDR_BITS-1:0] pair_fifo_entry;
  logic [FE-1:0] pair_fifo_x, pair_fifo_y;
  logic [FIFO_COUNT_BITS-1:0] pair_fifo_count;

  gv_fifo #(
      .WIDTH(BUCKET_ADDR_BITS + STORE_ADDR_BITS + 2 * FE),
      .DEPTH(FIFO_DEPTH)
  ) u_pair_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (pair_valid_i && !clear_i),
      .in_ready_o (pair_fifo_ready),
      .in_data_i  ({pair_bucket_i, pair_entry_i, pair_y_i, pair_x_i}),
      .out_valid_o(pair_fifo_valid),
      .out_ready_i(pair_pop),
      .out_data_o ({pair_fifo_bucket, pair_fifo_entry, pair_fifo_y, pair_fifo_x}),
      .count_o    (pair_fifo_count)
  );

  assign pair_ready_o = pair_fifo_ready && !clear_i;

  // LOOKUP CONTEXTS
  logic [CONTEXTS-1:0] ctx_valid_q, ctx_fresh_q;
  ctx_state_e ctx_state_q[CONTEXTS];
  logic [BUCKET_ADDR_BITS-1:0] ctx_bucket_q[CONTEXTS];
  logic [STORE_ADDR_BITS-1:0] ctx_entry_q[CONTEXTS];
  logic [FE-1:0] ctx_x_q[CONTEXTS];
  logic [FE-1:0] ctx_y_q[CONTEXTS];

  logic [CONTEXTS-1:0] ready_mask, wait_entry_mask;
  logic [CTX_COUNT_BITS-1:0] free_count;
  logic [CTX_BITS-1:0] ready_pick, free_pick;

  always_comb begin
    free_count = '0;
    ready_pick = '0;
    free_pick  = '0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      ready_mask[i] = ctx_valid_q[i] && (ctx_state_q[i] == CTX_READY);
      wait_entry_mask[i] = ctx_valid_q[i] && (ctx_state_q[i] == CTX_WAIT_ENTRY);
      if (ready_mask[i]) ready_pick = CTX_BITS'(i);
      if (!ctx_valid_q[i]) free_pick = CTX_BITS'(i);
      free_count = free_count + CTX_COUNT_BITS'(!ctx_valid_q[i]);
    end
  end

  // PIPELINE REGISTERS
  table_op_t first_q, second_q, third_q;
  logic first_load_q;  // re-entry data arrives from the store
  table_write_t history0_q, history1_q, history2_q;  // table writes of the last three cycles

  logic [PIPE_COUNT_BITS-1:0] lookups_in_pipe;
  assign lookups_in_pipe = PIPE_COUNT_BITS'(first_q.valid && !first_q.landed) +
      PIPE_COUNT_BITS'(second_q.valid && !second_q.landed) +
      PIPE_COUNT_BITS'(third_q.valid && !third_q.landed);

  // RE-ENTRY QUEUE AND FREE ENTRIES
  logic reentry_valid, reentry_pop, reentry_push;
  reentry_t reentry_head, reentry_in;
  logic [QUEUE_COUNT_BITS-1:0] reentry_count;

  gv_sched_queue #(
      .WIDTH($bits(reentry_t)),
      .DEPTH(STORE_DEPTH)
  ) u_reentry (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (reentry_push),
      .push_data_i(reentry_in),
      .out_valid_o(reentry_valid),
      .pop_i      (reentry_pop),
      .out_data_o (reentry_head),
      .count_o    (reentry_count)
  );

  // Entries come from a never-used counter until it runs out and then from
  // the queue of freed entries, so nothing is initialized at pass start.
  logic free_valid, free_pop, free_push;
  logic [STORE_ADDR_BITS-1:0] free_head, free_in;
  logic [QUEUE_COUNT_BITS-1:0] unused_free_count;
  logic [STORE_ADDR_BITS:0] never_used_q;
  logic entry_available;
  logic [STORE_ADDR_BITS-1:0] alloc_entry;

  gv_sched_queue #(
      .WIDTH(STORE_ADDR_BITS),
      .DEPTH(STORE_DEPTH)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (free_push),
      .push_data_i(free_in),
      .out_valid_o(free_valid),
      .pop_i      (free_pop),
      .out_data_o (free_head),
      .count_o    (unused_free_count)
  );

  assign entry_available = free_valid || (never_used_q < (STORE_ADDR_BITS + 1)'(STORE_DEPTH));
  assign alloc_entry = free_valid ? free_head : never_used_q[STORE_ADDR_BITS-1:0];

  // ISSUE
  logic lookup_credit;
  logic issue_landed, issue_ready, issue_reentry, issue_pair, issue_fresh, issue_load;

  assign lookup_credit = (int'(read_queue_count_i) + int'(lookups_in_pipe)) < READ_QUEUE_DEPTH;

  always_comb begin
    issue_landed = landed_valid_i && !clear_i;
    issue_ready = !clear_i && !issue_landed && (|ready_mask) && lookup_credit;
    issue_reentry = !clear_i && !issue_landed && !(|ready_mask) && lookup_credit && reentry_valid &&
        (free_count > CTX_COUNT_BITS'(REENTRY_RESERVE));
    issue_pair = !clear_i && !issue_landed && !(|ready_mask) && lookup_credit && !issue_reentry &&
        pair_fifo_valid && (free_count != '0);
    issue_fresh = !clear_i && !issue_landed && !(|ready_mask) && lookup_credit && !issue_reentry &&
        !issue_pair && pt_fifo_valid && (free_count > CTX_COUNT_BITS'(FRESH_RESERVE));
  end

  assign issue_load = issue_reentry || issue_pair || issue_fresh;
  assign reentry_pop = issue_reentry;
  assign pair_pop = issue_pair;
  assign pt_pop = issue_fresh;

  table_op_t issue_op;
  always_comb begin
    issue_op.valid = issue_landed || issue_ready || issue_load;
    issue_op.landed = issue_landed;
    issue_op.ctx = issue_ready ? ready_pick : free_pick;
    if (issue_landed) issue_op.bucket = landed_bucket_i;
    else if (issue_ready) issue_op.bucket = ctx_bucket_q[ready_pick];
    else if (issue_reentry) issue_op.bucket = reentry_head.bucket;
    else if (issue_pair) issue_op.bucket = pair_fifo_bucket;
    else issue_op.bucket = pt_fifo_bucket;
  end

  // COLLISION STORE
  logic store_we;
  logic [STORE_ADDR_BITS-1:0] store_waddr;
  logic [FE-1:0] store_x, store_y;

  gv_ram_1r1w #(
      .WIDTH(2 * FE),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i({ctx_y_q[third_q.ctx], ctx_x_q[third_q.ctx]}),
      .re_i   (issue_reentry),
      .raddr_i(reentry_head.entry),
      .rdata_o({store_y, store_x})
  );

  // STAGES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      second_q <= '0;
      third_q <= '0;
      first_load_q <= 1'b0;
    end else if (clear_i) begin
      first_q <= '0;
      second_q <= '0;
      third_q <= '0;
      first_load_q <= 1'b0;
    end else begin
      first_q <= issue_op;
      second_q <= first_q;
      third_q <= second_q;
      first_load_q <= issue_reentry;
    end
  end

  // BUSY BITS
  logic busy_read;
  logic busy_we, busy_wdata;

  gv_sched_busy #(
      .ADDR_BITS(BUCKET_ADDR_BITS)
  ) u_busy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .first_bucket_i (first_q.bucket),
      .second_bucket_i(second_q.bucket),
      .third_bucket_i (third_q.bucket),
      .busy_o         (busy_read),
      .we_i           (busy_we),
      .waddr_i        (third_q.bucket),
      .wdata_i        (busy_wdata)
  );

  // PARKING SLOTS
  // Every take rewrites the bucket's slot as empty, so slots left over from
  // a flushed pass are never seen and the RAM needs no clear.
  logic table_we, table_re;
  park_t table_read, table_wdata;

  assign table_re = second_q.valid && !(table_we && (third_q.bucket == second_q.bucket));

  gv_ram_1r1w #(
      .WIDTH($bits(park_t)),
      .DEPTH(1 << BUCKET_ADDR_BITS)
  ) u_parking (
      .clk_i  (clk_i),
      .we_i   (table_we),
      .waddr_i(third_q.bucket),
      .wdata_i(table_wdata),
      .re_i   (table_re),
      .raddr_i(second_q.bucket),
      .rdata_o(table_read)
  );

  // TABLE STAGE
  // The busy bits miss the table writes of the last three cycles and the
  // parking RAM misses the last one, so the newest matching write wins.
  logic  state_busy;
  park_t state_park;

  always_comb begin
    state_busy = busy_read;
    state_park = table_read;
    if (history2_q.valid && (history2_q.bucket == third_q.bucket)) begin
      state_busy = history2_q.busy;
      state_park = history2_q.park;
    end
    if (history1_q.valid && (history1_q.bucket == third_q.bucket)) begin
      state_busy = history1_q.busy;
      state_park = history1_q.park;
    end
    if (history0_q.valid && (history0_q.bucket == third_q.bucket)) begin
      state_busy = history0_q.busy;
      state_park = history0_q.park;
    end
  end

  logic third_lookup, third_release, third_fresh;
  logic do_take, do_park, do_block, do_wait_entry, release_parked;
  logic [STORE_ADDR_BITS-1:0] park_entry;

  always_comb begin
    third_lookup = third_q.valid && !third_q.landed;
    third_release = third_q.valid && third_q.landed;
    third_fresh = ctx_fresh_q[third_q.ctx];
    do_take = third_lookup && !state_busy;
    do_park = third_lookup && state_busy && !state_park.parked && (!third_fresh || entry_available);
    do_wait_entry = third_lookup && state_busy && !state_park.parked && third_fresh &&
        !entry_available;
    do_block = third_lookup && state_busy && state_park.parked;
    release_parked = third_release && state_park.parked;
    park_entry = third_fresh ? alloc_entry : ctx_entry_q[third_q.ctx];
  end

  always_comb begin
    table_we = do_take || do_park || third_release;
    table_wdata.parked = do_park;
    table_wdata.entry = park_entry;
    busy_we = do_take || third_release;
    busy_wdata = do_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history0_q <= '0;
      history1_q <= '0;
      history2_q <= '0;
    end else if (clear_i) begin
      history0_q <= '0;
      history1_q <= '0;
      history2_q <= '0;
    end else begin
      history0_q.valid <= table_we;
      history0_q.bucket <= third_q.bucket;
      history0_q.busy <= !third_release;
      history0_q.park <= table_wdata;
      history1_q <= history0_q;
      history2_q <= history1_q;
    end
  end

  // STORE, ENTRY AND QUEUE TRAFFIC
  assign store_we = do_park;
  assign store_waddr = park_entry;
  assign free_push = do_take && !third_fresh;
  assign free_in = ctx_entry_q[third_q.ctx];
  assign free_pop = do_park && third_fresh && free_valid;
  assign reentry_push = release_parked;
  assign reentry_in = '{bucket: third_q.bucket, entry: state_park.entry};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_used_q <= '0;
    end else if (clear_i) begin
      never_used_q <= '0;
    end else if (do_park && third_fresh && !free_valid) begin
      never_used_q <= never_used_q + 1'b1;
    end
  end

  assign take_valid_o = do_take;
  assign take_bucket_o = third_q.bucket;
  assign take_x_o = ctx_x_q[third_q.ctx];
  assign take_y_o = ctx_y_q[third_q.ctx];

  // CONTEXT STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      ctx_fresh_q <= '0;
      for (int i = 0; i < CONTEXTS; i++) begin
        ctx_state_q[i]  <= CTX_FLIGHT;
        ctx_bucket_q[i] <= '0;
        ctx_entry_q[i]  <= '0;
      end
    end else if (clear_i) begin
      ctx_valid_q <= '0;
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        // load from a source
        if (issue_load && (free_pick == CTX_BITS'(i))) begin
          ctx_valid_q[i]  <= 1'b1;
          ctx_state_q[i]  <= CTX_FLIGHT;
          ctx_fresh_q[i]  <= issue_fresh;
          ctx_bucket_q[i] <= issue_op.bucket;
          ctx_entry_q[i]  <= issue_reentry ? reentry_head.entry : pair_fifo_entry;
        end

        // reissue
        if (issue_ready && (ready_pick == CTX_BITS'(i))) begin
          ctx_state_q[i] <= CTX_FLIGHT;
        end

        // outcome at the table stage
        if (third_lookup && (third_q.ctx == CTX_BITS'(i))) begin
          if (do_take || do_park) ctx_valid_q[i] <= 1'b0;
          if (do_block) ctx_state_q[i] <= CTX_WAIT_BUCKET;
          if (do_wait_entry) ctx_state_q[i] <= CTX_WAIT_ENTRY;
        end

        // wake-up
        if (ctx_valid_q[i] && (ctx_state_q[i] == CTX_WAIT_BUCKET) && third_release &&
            (ctx_bucket_q[i] == third_q.bucket)) begin
          ctx_state_q[i] <= CTX_READY;
        end
        if (wait_entry_mask[i] && entry_available) begin
          ctx_state_q[i] <= CTX_READY;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CONTEXTS; i++) begin
      if (issue_load && (free_pick == CTX_BITS'(i))) begin
        ctx_x_q[i] <= issue_pair ? pair_fifo_x : pt_fifo_x;
        ctx_y_q[i] <= issue_pair ? pair_fifo_y : pt_fifo_y;
      end
      if (first_load_q && (first_q.ctx == CTX_BITS'(i))) begin
        ctx_x_q[i] <= store_x;
        ctx_y_q[i] <= store_y;
      end
    end
  end

  // COUNTS
  logic [BUCKET_ADDR_BITS:0] busy_count_q;
  logic [ STORE_ADDR_BITS:0] parked_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_count_q   <= '0;
      parked_count_q <= '0;
    end else if (clear_i) begin
      busy_count_q   <= '0;
      parked_count_q <= '0;
    end else begin
      if (do_take) busy_count_q <= busy_count_q + 1'b1;
      else if (third_release) busy_count_q <= busy_count_q - 1'b1;
      if (do_park) parked_count_q <= parked_count_q + 1'b1;
      else if (release_parked) parked_count_q <= parked_count_q - 1'b1;
    end
  end

  logic [CTX_COUNT_BITS-1:0] used_contexts;
  assign used_contexts = CTX_COUNT_BITS'(CONTEXTS) - free_count;

  assign held_o = HELD_BITS'(pt_fifo_count) + HELD_BITS'(pair_fifo_count) +
      HELD_BITS'(used_contexts) + HELD_BITS'(reentry_count) + HELD_BITS'(parked_count_q);

  // A context that waits on a bucket or an entry cannot add work until the
  // event that wakes it, so it does not hold a batch open.
  assign lookup_pending_o = first_q.valid || second_q.valid || third_q.valid || (|ready_mask) ||
      ((|wait_entry_mask) && entry_available) ||
      (reentry_valid && (free_count > CTX_COUNT_BITS'(REENTRY_RESERVE))) ||
      (pair_fifo_valid && (free_count != '0)) ||
      (pt_fifo_valid && (free_count > CTX_COUNT_BITS'(FRESH_RESERVE)));

  assign idle_o = !pt_fifo_valid && !pair_fifo_valid && (ctx_valid_q == '0) && !first_q.valid &&
      !second_q.valid && !third_q.valid && (reentry_count == '0) && (busy_count_q == '0);

  // ASSERTIONS
  `GV_ASSERT(table_release_busy, third_release |-> state_busy)
  `GV_ASSERT(table_busy_count, third_release |-> (busy_count_q != '0))
  `GV_ASSERT(table_parked_within_busy, (32'(parked_count_q) <= 32'(busy_count_q)))
  `GV_ASSERT(table_pop_free, free_pop |-> free_valid)
  `GV_ASSERT(table_reentry_room, reentry_push |-> (reentry_count < QUEUE_COUNT_BITS'(STORE_DEPTH)))
  `GV_ASSERT(table_free_room, free_push |-> (never_used_q != '0))
  `GV_ASSERT(
      table_lookup_owned,
      third_lookup |-> (ctx_valid_q[third_q.ctx] && (ctx_state_q[third_q.ctx] == CTX_FLIGHT)))
  `GV_ASSERT(table_load_free, issue_load |-> !ctx_valid_q[free_pick])
  `GV_ASSERT(table_store_disjoint,
             (store_we && issue_reentry) |-> (store_waddr != reentry_head.entry))

endmodule
