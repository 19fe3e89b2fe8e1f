// Collision store with its free entries and re-entry queue, each word with a parity bit.
module gv_sched_store #(
    parameter int FIELD_BITS = 381,
    parameter int BUCKET_ADDR_BITS = 12,
    parameter int STORE_DEPTH = 800,
    localparam int FE = FIELD_BITS,
    localparam int STORE_ADDR_BITS = $clog2(STORE_DEPTH),
    localparam int QUEUE_COUNT_BITS = $clog2(STORE_DEPTH + 3)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // POINT WORDS
    input  logic                       write_i,
    input  logic [STORE_ADDR_BITS-1:0] write_entry_i,
    input  logic [             FE-1:0] write_x_i,
    input  logic [             FE-1:0] write_y_i,
    input  logic                       write_parity_i,
    input  logic                       read_i,
    input  logic [STORE_ADDR_BITS-1:0] read_entry_i,
    output logic [             FE-1:0] read_x_o,
    output logic [             FE-1:0] read_y_o,
    output logic                       read_parity_o,   // valid the cycle after read_i

    // FREE ENTRIES
    output logic                       available_o,
    output logic [STORE_ADDR_BITS-1:0] alloc_entry_o,
    output logic                       alloc_parity_o,
    input  logic                       alloc_i,
    input  logic                       free_i,
    input  logic [STORE_ADDR_BITS-1:0] free_entry_i,
    input  logic                       free_parity_i,
    output logic                       empty_o,         // every entry is free

    // RE-ENTRY QUEUE
    input  logic                        reentry_push_i,
    input  logic [BUCKET_ADDR_BITS-1:0] reentry_bucket_i,
    input  logic                        reentry_bucket_parity_i,
    input  logic [ STORE_ADDR_BITS-1:0] reentry_entry_i,
    input  logic                        reentry_entry_parity_i,
    output logic                        reentry_valid_o,
    input  logic                        reentry_pop_i,
    output logic [BUCKET_ADDR_BITS-1:0] reentry_bucket_o,
    output logic                        reentry_bucket_parity_o,
    output logic [ STORE_ADDR_BITS-1:0] reentry_entry_o,
    output logic                        reentry_entry_parity_o,
    output logic [QUEUE_COUNT_BITS-1:0] reentry_count_o,

    output logic parity_error_o
);

  `include "gv_assert.svh"

  typedef struct packed {
    logic [BUCKET_ADDR_BITS-1:0] bucket;
    logic                        bucket_parity;
    logic [STORE_ADDR_BITS-1:0]  entry;
    logic                        entry_parity;
  } reentry_t;

  typedef struct packed {
    logic [STORE_ADDR_BITS-1:0] entry;
    logic                       parity;
  } free_t;

  // POINT WORDS
  logic read_q;

  gv_ram_1r1w #(
      .WIDTH(2 * FE + 1),
      .DEPTH(STORE_DEPTH)
  ) u_words (
      .clk_i  (clk_i),
      .we_i   (write_i),
      .waddr_i(write_entry_i),
      .wdata_i({write_parity_i, write_y_i, write_x_i}),
      .re_i   (read_i),
      .raddr_i(read_entry_i),
      .rdata_o({read_parity_o, read_y_o, read_x_o})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= read_i && !clear_i;
  end

  // RE-ENTRY QUEUE
  reentry_t reentry_in, reentry_head;

  assign reentry_in = '{
          bucket: reentry_bucket_i,
          bucket_parity: reentry_bucket_parity_i,
          entry: reentry_entry_i,
          entry_parity: reentry_entry_parity_i
      };

  gv_sched_queue #(
      .WIDTH($bits(reentry_t)),
      .DEPTH(STORE_DEPTH)
  ) u_reentry (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (reentry_push_i),
      .push_data_i(reentry_in),
      .out_valid_o(reentry_valid_o),
      .pop_i      (reentry_pop_i),
      .out_data_o (reentry_head),
      .count_o    (reentry_count_o)
  );

  assign reentry_bucket_o = reentry_head.bucket;
  assign reentry_bucket_parity_o = reentry_head.bucket_parity;
  assign reentry_entry_o = reentry_head.entry;
  assign reentry_entry_parity_o = reentry_head.entry_parity;

  // FREE ENTRIES
  // Entries come from a never-used counter until it runs out and then from
  // the queue of freed entries, so nothing is initialized at pass start.
  logic free_valid, free_pop;
  free_t free_head, free_in;
  logic [QUEUE_COUNT_BITS-1:0] free_count;
  logic [STORE_ADDR_BITS:0] never_used_q;

  assign free_in = '{entry: free_entry_i, parity: free_parity_i};

  gv_sched_queue #(
      .WIDTH($bits(free_t)),
      .DEPTH(STORE_DEPTH)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (free_i),
      .push_data_i(free_in),
      .out_valid_o(free_valid),
      .pop_i      (free_pop),
      .out_data_o (free_head),
      .count_o    (free_count)
  );

  assign free_pop = alloc_i && free_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      never_used_q <= '0;
    end else if (clear_i) begin
      never_used_q <= '0;
    end else if (alloc_i && !free_valid) begin
      never_used_q <= never_used_q + 1'b1;
    end
  end

  assign available_o = free_valid || (never_used_q < (STORE_ADDR_BITS + 1)'(STORE_DEPTH));
  assign alloc_entry_o = free_valid ? free_head.entry : never_used_q[STORE_ADDR_BITS-1:0];
  assign alloc_parity_o = free_valid ? free_head.parity : ^never_used_q[STORE_ADDR_BITS-1:0];
  assign empty_o = (32'(never_used_q) == 32'(free_count));

  // PARITY CHECKS
  // Point words are checked when read, and queue words when popped.
  logic word_error, free_error, reentry_error;

  assign word_error = read_q && (^{read_parity_o, read_y_o, read_x_o});
  assign free_error = free_pop && (^free_head);
  assign reentry_error = reentry_pop_i && (^{reentry_head.bucket, reentry_head.bucket_parity}
      || ^{reentry_head.entry, reentry_head.entry_parity});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_error_o <= 1'b0;
    else parity_error_o <= (word_error || free_error || reentry_error) && !clear_i;
  end

  // ASSERTIONS
  `GV_ASSERT(store_alloc_available, alloc_i |-> available_o)
  `GV_ASSERT(store_free_room, free_i |-> (never_used_q != '0))
  `GV_ASSERT(store_reentry_room,
             reentry_push_i |-> (reentry_count_o < QUEUE_COUNT_BITS'(STORE_DEPTH)))
  `GV_ASSERT(store_write_range, write_i |-> (32'(write_entry_i) < STORE_DEPTH))
  `GV_ASSERT(store_read_range, read_i |-> (32'(read_entry_i) < STORE_DEPTH))
  `GV_ASSERT(store_disjoint, (write_i && read_i) |-> (write_entry_i != read_entry_i))

endmodule
