// Lookup contexts of the bucket table: one point each from its load to its outcome.
module gv_sched_context #(
    parameter int FIELD_BITS = 381,
    parameter int BUCKET_ADDR_BITS = 12,
    parameter int STORE_ADDR_BITS = 10,
    parameter int CONTEXTS = 8,
    localparam int FE = FIELD_BITS,
    localparam int CTX_BITS = $clog2(CONTEXTS),
    localparam int CTX_COUNT_BITS = $clog2(CONTEXTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // LOAD INTO THE FREE PICK
    input logic                        load_i,
    input logic                        load_fresh_i,
    input logic [BUCKET_ADDR_BITS-1:0] load_bucket_i,
    input logic                        load_bucket_parity_i,
    input logic [ STORE_ADDR_BITS-1:0] load_entry_i,
    input logic                        load_entry_parity_i,
    input logic [              FE-1:0] load_x_i,              // fresh points only
    input logic [              FE-1:0] load_y_i,
    input logic                        load_data_parity_i,

    // STORED POINT DATA, the cycle after the load of a re-entry
    input logic                data_i,
    input logic [CTX_BITS-1:0] data_ctx_i,
    input logic [      FE-1:0] data_x_i,
    input logic [      FE-1:0] data_y_i,
    input logic                data_parity_i,

    // REISSUE OF THE READY PICK
    input logic reissue_i,

    // OUTCOME AT THE TABLE STAGE
    input logic                outcome_i,
    input logic [CTX_BITS-1:0] outcome_ctx_i,
    input logic                outcome_done_i,    // taken or parked
    input logic                outcome_pair_i,
    input logic                outcome_wait_i,    // no entry for a park
    input logic                pair_done_i,       // handed on with its partner
    input logic [CTX_BITS-1:0] pair_done_ctx_i,
    input logic                entry_available_i,

    // STATUS
    output logic [      CONTEXTS-1:0] valid_o,
    output logic [      CONTEXTS-1:0] pair_o,
    output logic [      CONTEXTS-1:0] waiting_o,
    output logic                      ready_any_o,
    output logic [      CTX_BITS-1:0] ready_pick_o,
    output logic [      CTX_BITS-1:0] free_pick_o,
    output logic [CTX_COUNT_BITS-1:0] free_count_o,
    output logic [CTX_COUNT_BITS-1:0] pair_count_o,

    // READS
    output logic [BUCKET_ADDR_BITS-1:0] ready_bucket_o,
    output logic                        ready_bucket_parity_o,
    output logic                        outcome_fresh_o,
    output logic                        outcome_flight_o,
    output logic [ STORE_ADDR_BITS-1:0] outcome_entry_o,
    output logic                        outcome_entry_parity_o,
    output logic [              FE-1:0] outcome_x_o,
    output logic [              FE-1:0] outcome_y_o,
    output logic                        outcome_data_parity_o,
    output logic [              FE-1:0] pair_x_o,
    output logic [              FE-1:0] pair_y_o
);

  `include "gv_assert.svh"

  typedef enum logic [1:0] {
    CTX_FLIGHT,
    CTX_PAIR,
    CTX_WAIT_ENTRY,
    CTX_READY
  } ctx_state_e;

  logic [CONTEXTS-1:0] valid_q, fresh_q, bucket_parity_q, entry_parity_q, data_parity_q;
  ctx_state_e state_q[CONTEXTS];
  logic [BUCKET_ADDR_BITS-1:0] bucket_q[CONTEXTS];
  logic [STORE_ADDR_BITS-1:0] entry_q[CONTEXTS];
  logic [FE-1:0] x_q[CONTEXTS];
  logic [FE-1:0] y_q[CONTEXTS];

  // PICKS AND COUNTS
  logic [CONTEXTS-1:0] ready_mask;

  always_comb begin
    free_count_o = '0;
    pair_count_o = '0;
    ready_pick_o = '0;
    free_pick_o  = '0;
    for (int i = CONTEXTS - 1; i >= 0; i--) begin
      ready_mask[i] = valid_q[i] && (state_q[i] == CTX_READY);
      waiting_o[i]  = valid_q[i] && (state_q[i] == CTX_WAIT_ENTRY);
      pair_o[i]     = valid_q[i] && (state_q[i] == CTX_PAIR);
      if (ready_mask[i]) ready_pick_o = CTX_BITS'(i);
      if (!valid_q[i]) free_pick_o = CTX_BITS'(i);
      free_count_o = free_count_o + CTX_COUNT_BITS'(!valid_q[i]);
      pair_count_o = pair_count_o + CTX_COUNT_BITS'(pair_o[i]);
    end
  end

  assign valid_o = valid_q;
  assign ready_any_o = |ready_mask;

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      fresh_q <= '0;
      bucket_parity_q <= '0;
      entry_parity_q <= '0;
      for (int i = 0; i < CONTEXTS; i++) begin
        state_q[i]  <= CTX_FLIGHT;
        bucket_q[i] <= '0;
        entry_q[i]  <= '0;
      end
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        // load from a source
        if (load_i && (free_pick_o == CTX_BITS'(i))) begin
          valid_q[i] <= 1'b1;
          state_q[i] <= CTX_FLIGHT;
          fresh_q[i] <= load_fresh_i;
          bucket_q[i] <= load_bucket_i;
          bucket_parity_q[i] <= load_bucket_parity_i;
          entry_q[i] <= load_entry_i;
          entry_parity_q[i] <= load_entry_parity_i;
        end

        // reissue
        if (reissue_i && (ready_pick_o == CTX_BITS'(i))) begin
          state_q[i] <= CTX_FLIGHT;
        end

        // outcome at the table stage
        if (outcome_i && (outcome_ctx_i == CTX_BITS'(i))) begin
          if (outcome_done_i) valid_q[i] <= 1'b0;
          if (outcome_pair_i) state_q[i] <= CTX_PAIR;
          if (outcome_wait_i) state_q[i] <= CTX_WAIT_ENTRY;
        end

        // handed to classification with its partner
        if (pair_done_i && (pair_done_ctx_i == CTX_BITS'(i))) begin
          valid_q[i] <= 1'b0;
        end

        // wake-up
        if (waiting_o[i] && entry_available_i) begin
          state_q[i] <= CTX_READY;
        end
      end
    end
  end

  // POINT DATA
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CONTEXTS; i++) begin
      if (load_i && load_fresh_i && (free_pick_o == CTX_BITS'(i))) begin
        x_q[i] <= load_x_i;
        y_q[i] <= load_y_i;
        data_parity_q[i] <= load_data_parity_i;
      end
      if (data_i && (data_ctx_i == CTX_BITS'(i))) begin
        x_q[i] <= data_x_i;
        y_q[i] <= data_y_i;
        data_parity_q[i] <= data_parity_i;
      end
    end
  end

  // READS
  assign ready_bucket_o = bucket_q[ready_pick_o];
  assign ready_bucket_parity_o = bucket_parity_q[ready_pick_o];
  assign outcome_fresh_o = fresh_q[outcome_ctx_i];
  assign outcome_flight_o = valid_q[outcome_ctx_i] && (state_q[outcome_ctx_i] == CTX_FLIGHT);
  assign outcome_entry_o = entry_q[outcome_ctx_i];
  assign outcome_entry_parity_o = entry_parity_q[outcome_ctx_i];
  assign outcome_x_o = x_q[outcome_ctx_i];
  assign outcome_y_o = y_q[outcome_ctx_i];
  assign outcome_data_parity_o = data_parity_q[outcome_ctx_i];
  assign pair_x_o = x_q[pair_done_ctx_i];
  assign pair_y_o = y_q[pair_done_ctx_i];

  // ASSERTIONS
  `GV_ASSERT(context_load_free, load_i |-> !valid_q[free_pick_o])
  `GV_ASSERT(context_outcome_owned, outcome_i |-> outcome_flight_o)
  `GV_ASSERT(context_pair_owned, pair_done_i |-> pair_o[pair_done_ctx_i])
  `GV_ASSERT(context_one_outcome,
             outcome_i |-> ((32'(outcome_done_i) + 32'(outcome_pair_i) + 32'(outcome_wait_i)) <= 1))

endmodule
