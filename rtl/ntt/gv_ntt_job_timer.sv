// Settle and pass time-out counts of the NTT job controller.
module gv_ntt_job_timer #(
    parameter int SETTLE = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        moved_i,        // the controller changed state
    input logic        timed_i,        // a state that the time-out covers
    input logic        progress_i,
    input logic [31:0] pass_timeout_i,

    output logic settled_o,
    output logic fire_o
);

  `include "gv_assert.svh"

  localparam int SETTLE_BITS = $clog2(SETTLE + 1);

  // COUNTS
  // The stall count restarts with every state, so a count left from the
  // state before can never end the one after it.
  logic [SETTLE_BITS-1:0] settle_q;
  logic [31:0] stall_q;
  logic hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
      stall_q <= '0;
      hit_q <= 1'b0;
    end else begin
      if (moved_i) settle_q <= '0;
      else if (settle_q != SETTLE_BITS'(SETTLE)) settle_q <= settle_q + 1'b1;
      if (!timed_i || moved_i || progress_i) stall_q <= '0;
      else if (stall_q != '1) stall_q <= stall_q + 1'b1;
      hit_q <= timed_i && !moved_i && !progress_i && (pass_timeout_i != '0) &&
          (stall_q >= pass_timeout_i);
    end
  end

  assign settled_o = !moved_i && (settle_q == SETTLE_BITS'(SETTLE));
  assign fire_o = hit_q && timed_i && !moved_i;

  // ASSERTIONS
  `GV_ASSERT(fire_when_timed, fire_o |-> timed_i)
  `GV_ASSERT(fire_off_at_zero, $past(pass_timeout_i == '0) |-> !fire_o)
  `GV_ASSERT(stall_restarts, $past(moved_i || progress_i) |-> (stall_q == '0))
  `GV_ASSERT_KNOWN(fire_known, fire_o)
  `GV_COVER(timer_pass_timeout, fire_o)

endmodule
