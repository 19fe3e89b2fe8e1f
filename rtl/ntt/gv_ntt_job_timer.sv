// Settle and time-out counts of the NTT job controller.
module gv_ntt_job_timer #(
    parameter int SETTLE = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        moved_i,          // the controller changed state
    input logic        pass_timed_i,     // a pass runs, drains or flushes
    input logic        fetch_wait_i,     // the descriptor fetch is waited on
    input logic        record_wait_i,    // the record write is waited on
    input logic        new_job_i,        // a descriptor fetch is about to start
    input logic        progress_i,       // of the pass
    input logic        ring_progress_i,  // of the descriptor fetch or record write
    input logic [31:0] pass_timeout_i,

    output logic settled_o,
    output logic fire_o,       // pass time-out
    output logic ring_fire_o,  // ring transfer time-out
    output logic fetch_late_o  // the descriptor fetch timed out
);

  `include "gv_assert.svh"

  localparam int SETTLE_BITS = $clog2(SETTLE + 1);

  logic ring_wait, timed, progress;

  assign ring_wait = fetch_wait_i || record_wait_i;
  assign timed = ring_wait || pass_timed_i;
  assign progress = ring_wait ? ring_progress_i : progress_i;

  // COUNTS
  // The stall count restarts with every state, so a count left from the
  // state before can never end the one after it.
  logic [SETTLE_BITS-1:0] settle_q;
  logic [31:0] stall_q;
  logic hit_q, fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      stall_q <= '0;
      hit_q <= 1'b0;
    end else begin
      if (moved_i) settle_q <= '0;
      else if (settle_q != SETTLE_BITS'(SETTLE)) settle_q <= settle_q + 1'b1;
      if (!timed || moved_i || progress) stall_q <= '0;
      else if (stall_q != '1) stall_q <= stall_q + 1'b1;
      hit_q <= timed && !moved_i && !progress && (pass_timeout_i != '0) &&
          (stall_q >= pass_timeout_i);
    end
  end

  assign settled_o = !moved_i && (settle_q == SETTLE_BITS'(SETTLE));
  assign fire = hit_q && timed && !moved_i;
  assign fire_o = fire && pass_timed_i;

  // RING TRANSFER WAITS
  // Each transfer times out once at most, and the engine then goes on
  // waiting for its answer. The answer is a handshake, which keeps the count
  // from firing in the cycle after it, so a fire never meets the end.
  logic fetch_late_q, record_late_q;

  assign ring_fire_o = fire && ((fetch_wait_i && !fetch_late_q) ||
                                (record_wait_i && !record_late_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_late_q  <= 1'b0;
      record_late_q <= 1'b0;
    end else if (new_job_i) begin
      fetch_late_q  <= 1'b0;
      record_late_q <= 1'b0;
    end else if (ring_fire_o) begin
      if (fetch_wait_i) fetch_late_q <= 1'b1;
      else record_late_q <= 1'b1;
    end
  end

  assign fetch_late_o = fetch_late_q;

  // ASSERTIONS
  `GV_ASSERT(fire_when_timed, fire |-> timed)
  `GV_ASSERT(fire_off_at_zero, $past(pass_timeout_i == '0) |-> !fire)
  `GV_ASSERT(stall_restarts, $past(moved_i || progress) |-> (stall_q == '0))
  `GV_ASSERT(waits_apart, !(fetch_wait_i && record_wait_i) && !(ring_wait && pass_timed_i))
  `GV_ASSERT(ring_fire_single, ring_fire_o |=> !ring_fire_o)
  `GV_ASSERT(late_fetch_held, fetch_late_q && fetch_wait_i |=> fetch_late_q || !fetch_wait_i)
  `GV_ASSERT_KNOWN(fire_known, fire)
  `GV_COVER(timer_pass_timeout, fire)

endmodule
