// Per-batch slot accounting for the affine addition unit.
module gv_padd_batch
  import gv_pkg::*;
#(
    parameter int SLOT_ADDR_BITS = SLOT_BITS
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic                      op_fire_i,
    input  logic [ BATCH_ID_BITS-1:0] op_batch_i,
    input  logic [SLOT_ADDR_BITS-1:0] op_slot_i,
    input  logic                      inv_fire_i,
    input  logic [ BATCH_ID_BITS-1:0] inv_batch_i,
    input  logic [SLOT_ADDR_BITS-1:0] inv_slot_i,
    input  logic                      inv_last_i,
    input  logic                      retire_i,
    input  logic [ BATCH_ID_BITS-1:0] retire_batch_i,
    input  logic [SLOT_ADDR_BITS-1:0] retire_slot_i,
    output logic                      free_valid_o,
    output logic [ BATCH_ID_BITS-1:0] free_id_o,
    output logic                      idle_o
);

  `include "gv_assert.svh"

  logic [SLOT_COUNT_BITS-1:0] open_q[BATCH_CTX];  // inverses taken, not yet retired
  logic [BATCH_CTX-1:0] last_q;  // final inverse seen
  logic [BATCH_CTX-1:0] done;
  logic [BATCH_CTX-1:0] release_sel;
  logic [BATCH_ID_BITS-1:0] release_id;
  logic [BATCH_CTX-1:0] counts_clear;
  logic [BATCH_CTX-1:0] taken;
  logic [BATCH_CTX-1:0] retired;

  // RELEASE PICK
  always_comb begin
    release_sel = '0;
    release_id  = '0;
    for (int b = BATCH_CTX - 1; b >= 0; b--) begin
      taken[b] = inv_fire_i && (inv_batch_i == BATCH_ID_BITS'(b));
      retired[b] = retire_i && (retire_batch_i == BATCH_ID_BITS'(b));
      done[b] = last_q[b] && (open_q[b] == '0);
      counts_clear[b] = (open_q[b] == '0);
      if (done[b]) begin
        release_sel = '0;
        release_sel[b] = 1'b1;
        release_id = BATCH_ID_BITS'(b);
      end
    end
  end

  // COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < BATCH_CTX; b++) open_q[b] <= '0;
      last_q <= '0;
      free_valid_o <= 1'b0;
      free_id_o <= '0;
    end else if (flush_i) begin
      for (int b = 0; b < BATCH_CTX; b++) open_q[b] <= '0;
      last_q <= '0;
      free_valid_o <= 1'b0;
      free_id_o <= '0;
    end else begin
      for (int b = 0; b < BATCH_CTX; b++) begin
        if (taken[b] && !retired[b]) open_q[b] <= open_q[b] + 1'b1;
        else if (retired[b] && !taken[b]) open_q[b] <= open_q[b] - 1'b1;
        if (taken[b] && inv_last_i) last_q[b] <= 1'b1;
        else if (release_sel[b]) last_q[b] <= 1'b0;
      end
      free_valid_o <= |done;
      free_id_o <= release_id;
    end
  end

  assign idle_o = !(|last_q) && (&counts_clear) && !free_valid_o;

  // Slot numbers and ops are read only by the checks below
  logic unused_checked;
  assign unused_checked = ^{op_fire_i, op_batch_i, op_slot_i, inv_slot_i, retire_slot_i};

  // CHECKS
  `GV_ASSERT(batch_op_id, op_fire_i |-> (int'(op_batch_i) < BATCH_CTX))
  `GV_ASSERT(batch_inv_id, inv_fire_i |-> (int'(inv_batch_i) < BATCH_CTX))
  `GV_ASSERT(batch_retire_id, retire_i |-> (int'(retire_batch_i) < BATCH_CTX))
  `GV_ASSERT(batch_free_known, !$isunknown(free_valid_o) && (!free_valid_o || !$isunknown
             (free_id_o)))

`ifdef GV_ASSERT_ON
  // Slot-level shadow of the counts above, for the protocol checks only.
  localparam int SLOTS = 1 << SLOT_ADDR_BITS;

  logic [SLOTS-1:0] op_seen_q [BATCH_CTX];
  logic [SLOTS-1:0] inv_seen_q[BATCH_CTX];
  logic [SLOTS-1:0] retired_q [BATCH_CTX];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < BATCH_CTX; b++) begin
        op_seen_q[b]  <= '0;
        inv_seen_q[b] <= '0;
        retired_q[b]  <= '0;
      end
    end else if (flush_i) begin
      for (int b = 0; b < BATCH_CTX; b++) begin
        op_seen_q[b]  <= '0;
        inv_seen_q[b] <= '0;
        retired_q[b]  <= '0;
      end
    end else begin
      for (int b = 0; b < BATCH_CTX; b++) begin
        if (release_sel[b]) begin
          op_seen_q[b]  <= '0;
          inv_seen_q[b] <= '0;
          retired_q[b]  <= '0;
        end
      end
      if (op_fire_i) op_seen_q[op_batch_i][op_slot_i] <= 1'b1;
      if (inv_fire_i) inv_seen_q[inv_batch_i][inv_slot_i] <= 1'b1;
      if (retire_i) retired_q[retire_batch_i][retire_slot_i] <= 1'b1;
    end
  end

  logic op_twice, op_late, inv_without_op, inv_twice, inv_after_last;
  logic retire_unstarted, retire_twice, release_open;

  always_comb begin
    op_twice = op_fire_i && op_seen_q[op_batch_i][op_slot_i];
    op_late = op_fire_i && ((inv_seen_q[op_batch_i] != '0) || last_q[op_batch_i]);
    inv_without_op = inv_fire_i && !op_seen_q[inv_batch_i][inv_slot_i];
    inv_twice = inv_fire_i && inv_seen_q[inv_batch_i][inv_slot_i];
    inv_after_last = inv_fire_i && last_q[inv_batch_i];
    retire_unstarted = retire_i && !inv_seen_q[retire_batch_i][retire_slot_i];
    retire_twice = retire_i && retired_q[retire_batch_i][retire_slot_i];
    release_open = (|done) && (inv_seen_q[release_id] != retired_q[release_id]);
  end

  `GV_ASSERT(batch_op_twice, !(op_twice && !flush_i))
  `GV_ASSERT(batch_op_after_inverse, !(op_late && !flush_i))
  `GV_ASSERT(batch_inv_without_op, !(inv_without_op && !flush_i))
  `GV_ASSERT(batch_inv_twice, !(inv_twice && !flush_i))
  `GV_ASSERT(batch_inv_after_last, !(inv_after_last && !flush_i))
  `GV_ASSERT(batch_retire_unstarted, !(retire_unstarted && !flush_i))
  `GV_ASSERT(batch_retire_twice, !(retire_twice && !flush_i))
  `GV_ASSERT(batch_release_open, !(release_open && !flush_i))
`endif

endmodule
