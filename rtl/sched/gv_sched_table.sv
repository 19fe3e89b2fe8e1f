// Bucket table with its lookup contexts, collision store and re-entry queue.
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

    // PAIRS, room reserved through the pair queue count
    output logic                             pair_out_valid_o,
    output logic [     BUCKET_ADDR_BITS-1:0] pair_out_bucket_o,
    output logic [      STORE_ADDR_BITS-1:0] pair_out_entry_o,
    output logic [                   FE-1:0] pair_out_x1_o,
    output logic [                   FE-1:0] pair_out_y1_o,
    output logic [                   FE-1:0] pair_out_x2_o,
    output logic [                   FE-1:0] pair_out_y2_o,
    input  logic [PAIR_QUEUE_COUNT_BITS-1:0] pair_queue_count_i,

    // ENTRIES OF CANCELLED PAIRS
    input  logic                       cancel_valid_i,
    output logic                       cancel_ready_o,
    input  logic [STORE_ADDR_BITS-1:0] cancel_entry_i,

    output logic                 store_empty_o,     // every entry is free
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

  // A fresh point leaves one context free, so that a stored point can
  // always come back in while fresh points wait for an entry.
  localparam int FRESH_RESERVE = 1;

  typedef enum logic [1:0] {
    CTX_FLIGHT,
    CTX_PAIR,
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

  typedef struct packed {
    logic                        valid;
    logic [BUCKET_ADDR_BITS-1:0] bucket;
    logic [STORE_ADDR_BITS-1:0]  entry;
    logic [CTX_BITS-1:0]         ctx;
  } pair_stage_t;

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

  // A pair result already owns its entry, so it goes straight to the store
  // and the re-entry queue and never waits on a lookup.
  logic result_ready, result_valid, result_pop;
  logic [BUCKET_ADDR_BITS-1:0] result_bucket;
  logic [ STORE_ADDR_BITS-1:0] result_entry;
  logic [FE-1:0] result_x, result_y;
  logic [FIFO_COUNT_BITS-1:0] result_count;

  gv_fifo #(
      .WIDTH(BUCKET_ADDR_BITS + STORE_ADDR_BITS + 2 * FE),
      .DEPTH(FIFO_DEPTH)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (pair_valid_i && !clear_i),
      .in_ready_o (result_ready),
      .in_data_i  ({pair_bucket_i, pair_entry_i, pair_y_i, pair_x_i}),
      .out_valid_o(result_valid),
      .out_ready_i(result_pop),
      .out_data_o ({result_bucket, result_entry, result_y, result_x}),
      .count_o    (result_count)
  );

  assign pair_ready_o = result_ready && !clear_i;

  // LOOKUP CONTEXTS
  logic [CONTEXTS-1:0] ctx_valid_q, ctx_fresh_q;
  ctx_state_e ctx_state_q[CONTEXTS];
  logic [BUCKET_ADDR_BITS-1:0] ctx_bucket_q[CONTEXTS];
  logic [STORE_ADDR_BITS-1:0] ctx_entry_q[CONTEXTS];
  logic [FE-1:0] ctx_x_q[CONTEXTS];
  logic [FE-1:0] ctx_y_q[CONTEXTS];

  logic [CONTEXTS-1:0] ready_mask, wait_entry_mask, pair_mask;
  logic [CTX_COUNT_BITS-1:0] free_count, pair_contexts;
  logic [CTX_BITS-1:0] ready_pick, free_pick;

  always_comb begin
    free_count = '0;
    pair_contexts = '0;
    ready_pick = '0;
    free_pick = '0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      ready_mask[i] = ctx_valid_q[i] && (ctx_state_q[i] == CTX_READY);
      wait_entry_mask[i] = ctx_valid_q[i] && (ctx_state_q[i] == CTX_WAIT_ENTRY);
      pair_mask[i] = ctx_valid_q[i] && (ctx_state_q[i] == CTX_PAIR);
      if (ready_mask[i]) ready_pick = CTX_BITS'(i);
      if (!ctx_valid_q[i]) free_pick = CTX_BITS'(i);
      free_count = free_count + CTX_COUNT_BITS'(!ctx_valid_q[i]);
      pair_contexts = pair_contexts + CTX_COUNT_BITS'(pair_mask[i]);
    end
  end

  // PIPELINE REGISTERS
  table_op_t first_q, second_q, third_q;
  logic first_load_q;  // re-entry data arrives from the store
  table_write_t history0_q, history1_q, history2_q;  // table writes of the last three cycles
  pair_stage_t pair_read_q, pair_load_q;  // store read of the parked point, then its data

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
  logic [QUEUE_COUNT_BITS-1:0] free_queue_count;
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
      .count_o    (free_queue_count)
  );

  assign entry_available = free_valid || (never_used_q < (STORE_ADDR_BITS + 1)'(STORE_DEPTH));
  assign alloc_entry = free_valid ? free_head : never_used_q[STORE_ADDR_BITS-1:0];
  assign store_empty_o = (32'(never_used_q) == 32'(free_queue_count));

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
    issue_ready = !clear_i && !issue_landed && (|ready_mask) && lookup_credit;
    issue_reentry = !clear_i && !issue_landed && !(|ready_mask) && lookup_credit && reentry_valid &&
        !store_read_busy && (free_count != '0);
    issue_fresh = !clear_i && !issue_landed && !(|ready_mask) && lookup_credit && !issue_reentry &&
        pt_fifo_valid && (free_count > CTX_COUNT_BITS'(FRESH_RESERVE));
  end

  assign issue_load = issue_reentry || issue_fresh;
  assign reentry_pop = issue_reentry;
  assign pt_pop = issue_fresh;

  table_op_t issue_op;
  always_comb begin
    issue_op.valid = issue_landed || issue_ready || issue_load;
    issue_op.landed = issue_landed;
    issue_op.ctx = issue_ready ? ready_pick : free_pick;
    if (issue_landed) issue_op.bucket = landed_bucket_i;
    else if (issue_ready) issue_op.bucket = ctx_bucket_q[ready_pick];
    else if (issue_reentry) issue_op.bucket = reentry_head.bucket;
    else issue_op.bucket = pt_fifo_bucket;
  end

  // COLLISION STORE
  // One read port serves re-entries and pairs, one write port serves parks
  // and pair results.
  logic store_we, store_re;
  logic [STORE_ADDR_BITS-1:0] store_waddr, store_raddr;
  logic [2*FE-1:0] store_wdata;
  logic [FE-1:0] store_x, store_y;

  gv_ram_1r1w #(
      .WIDTH(2 * FE),
      .DEPTH(STORE_DEPTH)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o({store_y, store_x})
  );

  assign store_re = issue_reentry || pair_read_q.valid;
  assign store_raddr = pair_read_q.valid ? pair_read_q.entry : reentry_head.entry;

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

  // A point for a busy bucket with a parked point pairs with it and empties
  // the slot, and the pair's result comes back in the parked point's entry.
  logic third_lookup, third_release, third_fresh;
  logic do_take, do_park, do_pair, do_wait_entry, release_parked;
  logic [STORE_ADDR_BITS-1:0] park_entry;

  always_comb begin
    third_lookup = third_q.valid && !third_q.landed;
    third_release = third_q.valid && third_q.landed;
    third_fresh = ctx_fresh_q[third_q.ctx];
    do_take = third_lookup && !state_busy;
    do_park = third_lookup && state_busy && !state_park.parked && (!third_fresh || entry_available);
    do_wait_entry = third_lookup && state_busy && !state_park.parked && third_fresh &&
        !entry_available;
    do_pair = third_lookup && state_busy && state_park.parked;
    release_parked = third_release && state_park.parked;
    park_entry = third_fresh ? alloc_entry : ctx_entry_q[third_q.ctx];
  end

  always_comb begin
    table_we = do_take || do_park || do_pair || third_release;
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
  // The table stage has the store write port and the re-entry queue first.
  // A stored point that leaves through a take or a pair frees its entry,
  // and a cancelled pair's entry is freed in a cycle without one.
  logic table_free;

  assign result_pop = result_valid && !do_park && !release_parked && !clear_i;
  assign store_we = do_park || result_pop;
  assign store_waddr = do_park ? park_entry : result_entry;
  assign store_wdata = do_park ? {ctx_y_q[third_q.ctx], ctx_x_q[third_q.ctx]} : {result_y, result_x};

  assign table_free = (do_take || do_pair) && !third_fresh;
  assign cancel_ready_o = !table_free && !clear_i;
  assign free_push = table_free || (cancel_valid_i && cancel_ready_o);
  assign free_in = table_free ? ctx_entry_q[third_q.ctx] : cancel_entry_i;
  assign free_pop = do_park && third_fresh && free_valid;

  assign reentry_push = release_parked || result_pop;
  assign reentry_in = release_parked ?
      '{bucket: third_q.bucket, entry: state_park.entry} :
      '{bucket: result_bucket, entry: result_entry};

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
          entry: state_park.entry,
          ctx: third_q.ctx
      };
      pair_load_q <= pair_read_q;
    end
  end

  assign pair_out_valid_o = pair_load_q.valid && !clear_i;
  assign pair_out_bucket_o = pair_load_q.bucket;
  assign pair_out_entry_o = pair_load_q.entry;
  assign pair_out_x1_o = store_x;
  assign pair_out_y1_o = store_y;
  assign pair_out_x2_o = ctx_x_q[pair_load_q.ctx];
  assign pair_out_y2_o = ctx_y_q[pair_load_q.ctx];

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
          ctx_entry_q[i]  <= issue_reentry ? reentry_head.entry : '0;
        end

        // reissue
        if (issue_ready && (ready_pick == CTX_BITS'(i))) begin
          ctx_state_q[i] <= CTX_FLIGHT;
        end

        // outcome at the table stage
        if (third_lookup && (third_q.ctx == CTX_BITS'(i))) begin
          if (do_take || do_park) ctx_valid_q[i] <= 1'b0;
          if (do_pair) ctx_state_q[i] <= CTX_PAIR;
          if (do_wait_entry) ctx_state_q[i] <= CTX_WAIT_ENTRY;
        end

        // handed to classification with its partner
        if (pair_load_q.valid && (pair_load_q.ctx == CTX_BITS'(i))) begin
          ctx_valid_q[i] <= 1'b0;
        end

        // wake-up
        if (wait_entry_mask[i] && entry_available) begin
          ctx_state_q[i] <= CTX_READY;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CONTEXTS; i++) begin
      if (issue_fresh && (free_pick == CTX_BITS'(i))) begin
        ctx_x_q[i] <= pt_fifo_x;
        ctx_y_q[i] <= pt_fifo_y;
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
  assign lookup_pending_o = first_q.valid || second_q.valid || third_q.valid || (|ready_mask) ||
      ((|wait_entry_mask) && entry_available) || (|pair_mask) || result_valid ||
      (reentry_valid && (free_count != '0)) ||
      (pt_fifo_valid && (free_count > CTX_COUNT_BITS'(FRESH_RESERVE)));

  assign idle_o = !pt_fifo_valid && !result_valid && (ctx_valid_q == '0) && !first_q.valid &&
      !second_q.valid && !third_q.valid && !pair_read_q.valid && !pair_load_q.valid &&
      (reentry_count == '0) && (busy_count_q == '0);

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
  `GV_ASSERT(table_store_disjoint, (store_we && store_re) |-> (store_waddr != store_raddr))
  `GV_ASSERT(table_pair_read_alone, pair_read_q.valid |-> !issue_reentry)
  `GV_ASSERT(table_pair_context, pair_load_q.valid |-> pair_mask[pair_load_q.ctx])
  `GV_ASSERT(table_result_room, (pair_valid_i && !clear_i && pair_ready_o) |-> result_ready)
  `GV_ASSERT(table_one_free, !(table_free && cancel_valid_i && cancel_ready_o))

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
