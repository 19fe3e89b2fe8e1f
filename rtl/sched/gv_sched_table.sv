// Bucket table with its lookup contexts, in front of the collision store.
module gv_sched_table
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BUCKET_ADDR_BITS = 12,
    parameter int STORE_DEPTH = 800,
    parameter int CONTEXTS = 8,
    parameter int READ_QUEUE_DEPTH = 4,
    parameter int PAIR_QUEUE_DEPTH = 4,
    localparam int FE = FIELD_BITS,
    localparam int STORE_ADDR_BITS = $clog2(STORE_DEPTH),
    localparam int READ_QUEUE_COUNT_BITS = $clog2(READ_QUEUE_DEPTH + 1),
    localparam int PAIR_QUEUE_COUNT_BITS = $clog2(PAIR_QUEUE_DEPTH + 1),
    localparam int HELD_BITS = STORE_ADDR_BITS + 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic abandon_i, // drop every point until the next clear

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
    output logic                             take_parity_o,
    output logic [                   FE-1:0] take_x_o,
    output logic [                   FE-1:0] take_y_o,
    input  logic [READ_QUEUE_COUNT_BITS-1:0] read_queue_count_i,

    // PAIRS, room reserved through the pair queue count
    output logic                             pair_out_valid_o,
    output logic [     BUCKET_ADDR_BITS-1:0] pair_out_bucket_o,
    output logic                             pair_out_bucket_parity_o,
    output logic [      STORE_ADDR_BITS-1:0] pair_out_entry_o,
    output logic                             pair_out_entry_parity_o,
    output logic [                   FE-1:0] pair_out_x1_o,
    output logic [                   FE-1:0] pair_out_y1_o,
    output logic [                   FE-1:0] pair_out_x2_o,
    output logic [                   FE-1:0] pair_out_y2_o,
    input  logic [PAIR_QUEUE_COUNT_BITS-1:0] pair_queue_count_i,

    // ENTRIES OF CANCELLED PAIRS
    input  logic                       cancel_valid_i,
    output logic                       cancel_ready_o,
    input  logic [STORE_ADDR_BITS-1:0] cancel_entry_i,
    input  logic                       cancel_parity_i,

    output logic                 store_empty_o,     // every entry is free
    output logic                 store_full_o,      // a fresh point waits for an entry
    output logic                 lookup_pending_o,
    output logic [HELD_BITS-1:0] held_o,
    output logic                 parity_error_o,
    output logic                 idle_o
);

  `include "gv_assert.svh"

  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int CTX_COUNT_BITS = $clog2(CONTEXTS + 1);
  localparam int FIFO_DEPTH = 2;
  localparam int FIFO_COUNT_BITS = $clog2(FIFO_DEPTH + 1);
  localparam int QUEUE_COUNT_BITS = $clog2(STORE_DEPTH + 3);
  localparam int PIPE_COUNT_BITS = 2;

  // A fresh point leaves one context free, so that a stored point can
  // always come back in while fresh points wait for an entry.
  localparam int FRESH_RESERVE = 1;

  typedef struct packed {
    logic                        valid;
    logic                        landed;  // a release, else a lookup
    logic [BUCKET_ADDR_BITS-1:0] bucket;
    logic                        parity;  // of the bucket
    logic [CTX_BITS-1:0]         ctx;
  } table_op_t;

  typedef struct packed {
    logic                       parked;
    logic [STORE_ADDR_BITS-1:0] entry;
    logic                       parity;  // of parked and entry
  } park_t;

  typedef struct packed {
    logic                        valid;
    logic [BUCKET_ADDR_BITS-1:0] bucket;
    logic                        busy;
    park_t                       park;
  } table_write_t;

  typedef struct packed {
    logic                        valid;
    logic [BUCKET_ADDR_BITS-1:0] bucket;
    logic                        bucket_parity;
    logic [STORE_ADDR_BITS-1:0]  entry;
    logic                        entry_parity;
    logic [CTX_BITS-1:0]         ctx;
  } pair_stage_t;

  // INPUT BUFFERS
  // Parity is added where the values enter: one bit for the bucket and one
  // for the coordinates, which go with the point into the collision store.
  logic pt_fifo_ready, pt_fifo_valid, pt_pop;
  logic [BUCKET_ADDR_BITS-1:0] pt_fifo_bucket;
  logic pt_fifo_bucket_parity, pt_fifo_data_parity;
  logic [FE-1:0] pt_fifo_x, pt_fifo_y;
  logic [FIFO_COUNT_BITS-1:0] pt_fifo_count;

  gv_fifo #(
      .WIDTH(BUCKET_ADDR_BITS + 2 + 2 * FE),
      .DEPTH(FIFO_DEPTH)
  ) u_pt_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_i),
      .in_valid_i(pt_valid_i && !clear_i && !abandon_i),
      .in_ready_o(pt_fifo_ready),
      .in_data_i({pt_bucket_i, ^pt_bucket_i, ^{pt_y_i, pt_x_i}, pt_y_i, pt_x_i}),
      .out_valid_o(pt_fifo_valid),
      .out_ready_i(pt_pop),
      .out_data_o({
        pt_fifo_bucket, pt_fifo_bucket_parity, pt_fifo_data_parity, pt_fifo_y, pt_fifo_x
      }),
      .count_o(pt_fifo_count)
  );

  assign pt_ready_o = (pt_fifo_ready || abandon_i) && !clear_i;

  // A pair result already owns its entry, so it goes straight to the store
  // and the re-entry queue and never waits on a lookup.
  logic result_ready, result_valid, result_pop, result_store;
  logic [BUCKET_ADDR_BITS-1:0] result_bucket;
  logic [ STORE_ADDR_BITS-1:0] result_entry;
  logic result_bucket_parity, result_entry_parity, result_data_parity;
  logic [FE-1:0] result_x, result_y;
  logic [FIFO_COUNT_BITS-1:0] result_count;

  gv_fifo #(
      .WIDTH(BUCKET_ADDR_BITS + STORE_ADDR_BITS + 3 + 2 * FE),
      .DEPTH(FIFO_DEPTH)
  ) u_result_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flush_i(clear_i),
      .in_valid_i(pair_valid_i && !clear_i),
      .in_ready_o(result_ready),
      .in_data_i({
        pair_bucket_i,
        ^pair_bucket_i,
        pair_entry_i,
        ^pair_entry_i,
        ^{pair_y_i, pair_x_i},
        pair_y_i,
        pair_x_i
      }),
      .out_valid_o(result_valid),
      .out_ready_i(result_pop),
      .out_data_o({
        result_bucket,
        result_bucket_parity,
        result_entry,
        result_entry_parity,
        result_data_parity,
        result_y,
        result_x
      }),
      .count_o(result_count)
  );

  assign pair_ready_o = result_ready && !clear_i;

  // LOOKUP CONTEXTS
  logic [CONTEXTS-1:0] ctx_valid, pair_mask, wait_entry_mask;
  logic ready_any, third_fresh, third_flight, ctx_entry_parity, ctx_data_parity;
  logic [CTX_COUNT_BITS-1:0] free_count, pair_contexts;
  logic [CTX_BITS-1:0] ready_pick, free_pick;
  logic [BUCKET_ADDR_BITS-1:0] ready_bucket;
  logic ready_bucket_parity;
  logic [STORE_ADDR_BITS-1:0] ctx_entry;
  logic [FE-1:0] ctx_x, ctx_y, pair_ctx_x, pair_ctx_y;

  // PIPELINE REGISTERS
  table_op_t first_q, second_q, third_q;
  logic first_load_q;  // re-entry data arrives from the store
  table_write_t history0_q, history1_q, history2_q;  // table writes of the last three cycles
  pair_stage_t pair_read_q, pair_load_q;  // store read of the parked point, then its data

  logic [PIPE_COUNT_BITS-1:0] lookups_in_pipe;
  assign lookups_in_pipe = PIPE_COUNT_BITS'(first_q.valid && !first_q.landed) +
      PIPE_COUNT_BITS'(second_q.valid && !second_q.landed) +
      PIPE_COUNT_BITS'(third_q.valid && !third_q.landed);

  // COLLISION STORE
  // One read port serves re-entries and pairs, one write port serves parks
  // and pair results.
  logic store_we, store_re;
  logic [STORE_ADDR_BITS-1:0] store_waddr, store_raddr;
  logic [FE-1:0] store_wx, store_wy, store_x, store_y;
  logic store_wparity, store_parity;
  logic entry_available, alloc, alloc_parity;
  logic [STORE_ADDR_BITS-1:0] alloc_entry;
  logic free_push, free_parity;
  logic [STORE_ADDR_BITS-1:0] free_in;
  logic reentry_valid, reentry_pop, reentry_push;
  logic [BUCKET_ADDR_BITS-1:0] reentry_bucket, reentry_in_bucket;
  logic [STORE_ADDR_BITS-1:0] reentry_entry, reentry_in_entry;
  logic reentry_bucket_parity, reentry_entry_parity, reentry_in_bucket_parity;
  logic reentry_in_entry_parity;
  logic [QUEUE_COUNT_BITS-1:0] reentry_count;
  logic store_error;

  gv_sched_store #(
      .FIELD_BITS      (FIELD_BITS),
      .BUCKET_ADDR_BITS(BUCKET_ADDR_BITS),
      .STORE_DEPTH     (STORE_DEPTH)
  ) u_store (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .clear_i                (clear_i),
      .write_i                (store_we),
      .write_entry_i          (store_waddr),
      .write_x_i              (store_wx),
      .write_y_i              (store_wy),
      .write_parity_i         (store_wparity),
      .read_i                 (store_re),
      .read_entry_i           (store_raddr),
      .read_x_o               (store_x),
      .read_y_o               (store_y),
      .read_parity_o          (store_parity),
      .available_o            (entry_available),
      .alloc_entry_o          (alloc_entry),
      .alloc_parity_o         (alloc_parity),
      .alloc_i                (alloc),
      .free_i                 (free_push),
      .free_entry_i           (free_in),
      .free_parity_i          (free_parity),
      .empty_o                (store_empty_o),
      .reentry_push_i         (reentry_push),
      .reentry_bucket_i       (reentry_in_bucket),
      .reentry_bucket_parity_i(reentry_in_bucket_parity),
      .reentry_entry_i        (reentry_in_entry),
      .reentry_entry_parity_i (reentry_in_entry_parity),
      .reentry_valid_o        (reentry_valid),
      .reentry_pop_i          (reentry_pop),
      .reentry_bucket_o       (reentry_bucket),
      .reentry_bucket_parity_o(reentry_bucket_parity),
      .reentry_entry_o        (reentry_entry),
      .reentry_entry_parity_o (reentry_entry_parity),
      .reentry_count_o        (reentry_count),
      .parity_error_o         (store_error)
  );

  // ISSUE
  // Every lookup in flight may still become a take or a pair, so it holds
  // room in both classification queues. Lookups also stop while the result
  // buffer is full, which bounds the wait of a pair result for the store.
  logic lookup_credit, store_read_busy;
  logic issue_landed, issue_ready, issue_reentry, issue_fresh, issue_load;

  assign lookup_credit =
      ((int'(read_queue_count_i) + int'(lookups_in_pipe)) < READ_QUEUE_DEPTH) &&
      ((int'(pair_queue_count_i) + int'(lookups_in_pipe) + int'(pair_read_q.valid) +
        int'(pair_load_q.valid)) < PAIR_QUEUE_DEPTH) &&
      result_ready;
  assign store_read_busy = pair_read_q.valid;

  always_comb begin
    issue_landed = landed_valid_i && !clear_i;
    issue_ready = !clear_i && !abandon_i && !issue_landed && ready_any && lookup_credit;
    issue_reentry = !clear_i && !abandon_i && !issue_landed && !ready_any && lookup_credit &&
        reentry_valid && !store_read_busy && (free_count != '0);
    issue_fresh = !clear_i && !abandon_i && !issue_landed && !ready_any && lookup_credit &&
        !issue_reentry && pt_fifo_valid && (free_count > CTX_COUNT_BITS'(FRESH_RESERVE));
  end

  // An abandoned pass drops what is queued, so that it can end.
  assign issue_load = issue_reentry || issue_fresh;
  assign reentry_pop = issue_reentry || (abandon_i && reentry_valid && !clear_i);
  assign pt_pop = issue_fresh || (abandon_i && pt_fifo_valid && !clear_i);

  table_op_t issue_op;
  always_comb begin
    issue_op.valid = issue_landed || issue_ready || issue_load;
    issue_op.landed = issue_landed;
    issue_op.ctx = issue_ready ? ready_pick : free_pick;
    if (issue_landed) begin
      issue_op.bucket = landed_bucket_i;
      issue_op.parity = ^landed_bucket_i;
    end else if (issue_ready) begin
      issue_op.bucket = ready_bucket;
      issue_op.parity = ready_bucket_parity;
    end else if (issue_reentry) begin
      issue_op.bucket = reentry_bucket;
      issue_op.parity = reentry_bucket_parity;
    end else begin
      issue_op.bucket = pt_fifo_bucket;
      issue_op.parity = pt_fifo_bucket_parity;
    end
  end

  assign store_re = issue_reentry || pair_read_q.valid;
  assign store_raddr = pair_read_q.valid ? pair_read_q.entry : reentry_entry;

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
  logic busy_we, busy_wdata, busy_error;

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
      .wdata_i        (busy_wdata),
      .parity_error_o (busy_error)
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

  // A point for a busy bucket with a parked point pairs with it and empties
  // the slot, and the pair's result comes back in the parked point's entry.
  logic third_lookup, third_release;
  logic do_take, do_park, do_pair, do_wait_entry, release_parked;
  logic [STORE_ADDR_BITS-1:0] park_entry;
  logic park_entry_parity;

  always_comb begin
    third_lookup = third_q.valid && !third_q.landed;
    third_release = third_q.valid && third_q.landed;
    do_take = third_lookup && !state_busy;
    do_park = third_lookup && state_busy && !state_park.parked && (!third_fresh || entry_available);
    do_wait_entry = third_lookup && state_busy && !state_park.parked && third_fresh &&
        !entry_available;
    do_pair = third_lookup && state_busy && state_park.parked;
    release_parked = third_release && state_park.parked;
    park_entry = third_fresh ? alloc_entry : ctx_entry;
    park_entry_parity = third_fresh ? alloc_parity : ctx_entry_parity;
  end

  always_comb begin
    table_we = do_take || do_park || do_pair || third_release;
    table_wdata.parked = do_park;
    table_wdata.entry = park_entry;
    table_wdata.parity = do_park ^ park_entry_parity;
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
  // The table stage has the store write port and the re-entry queue first.
  // A stored point that leaves through a take or a pair frees its entry,
  // and a cancelled pair's entry is freed in a cycle without one.
  logic table_free;

  assign result_pop = result_valid && !do_park && !release_parked && !clear_i;
  assign result_store = result_pop && !abandon_i;
  assign store_we = do_park || result_store;
  assign store_waddr = do_park ? park_entry : result_entry;
  assign store_wx = do_park ? ctx_x : result_x;
  assign store_wy = do_park ? ctx_y : result_y;
  assign store_wparity = do_park ? ctx_data_parity : result_data_parity;
  assign alloc = do_park && third_fresh;

  assign table_free = (do_take || do_pair) && !third_fresh;
  assign cancel_ready_o = !table_free && !clear_i;
  assign free_push = table_free || (cancel_valid_i && cancel_ready_o);
  assign free_in = table_free ? ctx_entry : cancel_entry_i;
  assign free_parity = table_free ? ctx_entry_parity : cancel_parity_i;

  assign reentry_push = (release_parked || result_pop) && !abandon_i;
  assign reentry_in_bucket = release_parked ? third_q.bucket : result_bucket;
  assign reentry_in_bucket_parity = release_parked ? third_q.parity : result_bucket_parity;
  assign reentry_in_entry = release_parked ? state_park.entry : result_entry;
  assign reentry_in_entry_parity = release_parked ? (state_park.parity ^ state_park.parked) :
      result_entry_parity;

  // PAIR READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_read_q <= '0;
      pair_load_q <= '0;
    end else if (clear_i) begin
      pair_read_q <= '0;
      pair_load_q <= '0;
    end else begin
      pair_read_q <= '{
          valid: do_pair,
          bucket: third_q.bucket,
          bucket_parity: third_q.parity,
          entry: state_park.entry,
          entry_parity: state_park.parity ^ state_park.parked,
          ctx: third_q.ctx
      };
      pair_load_q <= pair_read_q;
    end
  end

  assign pair_out_valid_o = pair_load_q.valid && !clear_i;
  assign pair_out_bucket_o = pair_load_q.bucket;
  assign pair_out_bucket_parity_o = pair_load_q.bucket_parity;
  assign pair_out_entry_o = pair_load_q.entry;
  assign pair_out_entry_parity_o = pair_load_q.entry_parity;
  assign pair_out_x1_o = store_x;
  assign pair_out_y1_o = store_y;
  assign pair_out_x2_o = pair_ctx_x;
  assign pair_out_y2_o = pair_ctx_y;

  assign take_valid_o = do_take;
  assign take_bucket_o = third_q.bucket;
  assign take_parity_o = third_q.parity;
  assign take_x_o = ctx_x;
  assign take_y_o = ctx_y;

  // CONTEXT STATE
  gv_sched_context #(
      .FIELD_BITS      (FIELD_BITS),
      .BUCKET_ADDR_BITS(BUCKET_ADDR_BITS),
      .STORE_ADDR_BITS (STORE_ADDR_BITS),
      .CONTEXTS        (CONTEXTS)
  ) u_contexts (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (clear_i),
      .load_i                (issue_load),
      .load_fresh_i          (issue_fresh),
      .load_bucket_i         (issue_op.bucket),
      .load_bucket_parity_i  (issue_op.parity),
      .load_entry_i          (issue_reentry ? reentry_entry : '0),
      .load_entry_parity_i   (issue_reentry && reentry_entry_parity),
      .load_x_i              (pt_fifo_x),
      .load_y_i              (pt_fifo_y),
      .load_data_parity_i    (pt_fifo_data_parity),
      .data_i                (first_load_q),
      .data_ctx_i            (first_q.ctx),
      .data_x_i              (store_x),
      .data_y_i              (store_y),
      .data_parity_i         (store_parity),
      .reissue_i             (issue_ready),
      .outcome_i             (third_lookup),
      .outcome_ctx_i         (third_q.ctx),
      .outcome_done_i        (do_take || do_park),
      .outcome_pair_i        (do_pair),
      .outcome_wait_i        (do_wait_entry),
      .pair_done_i           (pair_load_q.valid),
      .pair_done_ctx_i       (pair_load_q.ctx),
      .entry_available_i     (entry_available),
      .valid_o               (ctx_valid),
      .pair_o                (pair_mask),
      .waiting_o             (wait_entry_mask),
      .ready_any_o           (ready_any),
      .ready_pick_o          (ready_pick),
      .free_pick_o           (free_pick),
      .free_count_o          (free_count),
      .pair_count_o          (pair_contexts),
      .ready_bucket_o        (ready_bucket),
      .ready_bucket_parity_o (ready_bucket_parity),
      .outcome_fresh_o       (third_fresh),
      .outcome_flight_o      (third_flight),
      .outcome_entry_o       (ctx_entry),
      .outcome_entry_parity_o(ctx_entry_parity),
      .outcome_x_o           (ctx_x),
      .outcome_y_o           (ctx_y),
      .outcome_data_parity_o (ctx_data_parity),
      .pair_x_o              (pair_ctx_x),
      .pair_y_o              (pair_ctx_y)
  );

  // PARITY CHECKS
  // A bucket is checked at the table stage, which covers its buffer, its
  // context and the queue it came from. A parking slot is checked only when
  // its bucket is busy, because only then has this pass written it.
  logic bucket_error, park_error, entry_error, table_error;

  assign bucket_error = third_q.valid && (^{third_q.bucket, third_q.parity});
  assign park_error   = third_q.valid && state_busy && (^state_park);
  assign entry_error  = third_lookup && !third_fresh && (^{ctx_entry, ctx_entry_parity});
  assign table_error  = bucket_error || park_error || entry_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_error_o <= 1'b0;
    else parity_error_o <= (table_error && !clear_i) || store_error || busy_error;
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
      else if (release_parked || do_pair) parked_count_q <= parked_count_q - 1'b1;
    end
  end

  logic [CTX_COUNT_BITS-1:0] used_contexts;
  assign used_contexts = CTX_COUNT_BITS'(CONTEXTS) - free_count;

  // A pair context holds its parked partner as well.
  assign held_o = HELD_BITS'(pt_fifo_count) + HELD_BITS'(result_count) +
      HELD_BITS'(used_contexts) + HELD_BITS'(pair_contexts) + HELD_BITS'(reentry_count) +
      HELD_BITS'(parked_count_q);

  // A context that waits for an entry cannot add work until one is freed,
  // so it does not hold a batch open.
  logic pipe_busy;
  assign pipe_busy = first_q.valid || second_q.valid || third_q.valid || pair_read_q.valid ||
      pair_load_q.valid;
  assign store_full_o = (|wait_entry_mask) && !entry_available;
  assign lookup_pending_o = pipe_busy || (!abandon_i && (ready_any ||
      ((|wait_entry_mask) && entry_available) || (|pair_mask) || result_valid ||
      (reentry_valid && (free_count != '0)) ||
      (pt_fifo_valid && (free_count > CTX_COUNT_BITS'(FRESH_RESERVE)))));

  // An abandoned pass ends once the stages have drained, whatever the
  // contexts and the busy count still hold.
  assign idle_o = !pipe_busy && !pt_fifo_valid && !result_valid && (abandon_i ||
      ((ctx_valid == '0) && (reentry_count == '0) && (busy_count_q == '0)));

  // ASSERTIONS
  `GV_ASSERT(table_release_busy, third_release |-> state_busy)
  `GV_ASSERT(table_busy_count, third_release |-> (busy_count_q != '0))
  `GV_ASSERT(table_parked_within_busy, (32'(parked_count_q) <= 32'(busy_count_q)))
  `GV_ASSERT(table_lookup_owned, third_lookup |-> third_flight)
  `GV_ASSERT(table_pair_read_alone, pair_read_q.valid |-> !issue_reentry)
  `GV_ASSERT(table_pair_context, pair_load_q.valid |-> pair_mask[pair_load_q.ctx])
  `GV_ASSERT(table_result_room, (pair_valid_i && !clear_i && pair_ready_o) |-> result_ready)
  `GV_ASSERT(table_one_free, !(table_free && cancel_valid_i && cancel_ready_o))
  `GV_ASSERT(table_no_parity_error, !table_error)

`ifdef GV_ASSERT_ON
  // RELEASE AND PARK ORDER
  // A bucket is claimed from its take to its landed write. A park or a pair
  // must meet a claim that is still open at the table stage, which includes
  // a landed write that has not yet reached the stage.
  localparam int BUCKETS = 1 << BUCKET_ADDR_BITS;

  typedef struct packed {
    logic                        valid;
    logic [BUCKET_ADDR_BITS-1:0] bucket;
  } landed_t;

  logic claim_q[BUCKETS];
  landed_t landed1_q, landed2_q;
  logic claim_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < BUCKETS; b++) claim_q[b] <= 1'b0;
      landed1_q <= '0;
      landed2_q <= '0;
    end else if (clear_i) begin
      for (int b = 0; b < BUCKETS; b++) claim_q[b] <= 1'b0;
      landed1_q <= '0;
      landed2_q <= '0;
    end else begin
      if (landed_valid_i) claim_q[landed_bucket_i] <= 1'b0;
      if (do_take) claim_q[third_q.bucket] <= 1'b1;
      landed1_q <= '{valid: landed_valid_i, bucket: landed_bucket_i};
      landed2_q <= landed1_q;
    end
  end

  assign claim_open = claim_q[third_q.bucket] ||
      (landed1_q.valid && (landed1_q.bucket == third_q.bucket)) ||
      (landed2_q.valid && (landed2_q.bucket == third_q.bucket));

  `GV_ASSERT(table_park_claimed, (do_park || do_pair) |-> claim_open)
  `GV_ASSERT(table_take_unclaimed, do_take |-> !claim_q[third_q.bucket])
  `GV_ASSERT(table_release_claimed, (landed_valid_i && !clear_i) |-> claim_q[landed_bucket_i])
`endif

endmodule
