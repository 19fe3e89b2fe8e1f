// Ring slots and completion record of the NTT job controller.
module gv_ntt_job_ring
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    localparam int RING_BITS = 16,
    localparam int RECORD_BITS = NTT_RECORD_BEATS * AXI_DATA_BITS
) (
    input logic clk_i,
    input logic rst_ni,

    // REGISTERS
    input  logic [AXI_ADDR_BITS-1:0] dring_base_i,
    input  logic [AXI_ADDR_BITS-1:0] cring_base_i,
    input  logic [    RING_BITS-1:0] ring_mask_i,
    input  logic [    RING_BITS-1:0] ring_tail_i,
    output logic [    RING_BITS-1:0] head_o,
    output logic                     pending_o,

    // SLOT ADDRESSES
    input  logic                     idle_i,        // takes the ring registers
    input  logic                     low_i,         // low halves of the slot addresses
    input  logic                     high_i,        // high halves
    input  logic                     advance_i,     // the record is written
    output logic [AXI_ADDR_BITS-1:0] desc_addr_o,
    output logic [AXI_ADDR_BITS-1:0] record_addr_o,

    // JOB OUTCOME
    input  ntt_status_e                              status_i,
    input  ntt_reason_e                              reason_i,
    input  pass_id_e                                 pass_i,
    input  logic        [gv_ntt_pkg::INDEX_BITS-1:0] index_i,
    input  logic        [                      63:0] tag_i,
    input  logic        [     RECORD_COUNT_BITS-1:0] retries_i,
    input  logic        [     RECORD_COUNT_BITS-1:0] passes_i,
    output logic        [           RECORD_BITS-1:0] record_o
);

  `include "gv_assert.svh"

  localparam int SLOT_SHIFT = $clog2(NTT_DESC_BYTES);
  localparam int HALF_BITS = AXI_ADDR_BITS / 2;

  // RECORD LAYOUT (bit offsets)
  localparam int REC_STATUS = 0;
  localparam int REC_REASON = 4;
  localparam int REC_PASS = 8;
  localparam int REC_INDEX = 32;
  localparam int REC_TAG = 64;
  localparam int REC_RETRIES = 128;
  localparam int REC_PASSES = 160;

  // RING STATE
  // A slot address is added in two halves, over two cycles, to keep the
  // 64-bit carry chain off the clock.
  logic [RING_BITS-1:0] head_q, active_mask_q;
  logic [AXI_ADDR_BITS-1:0] active_dring_q, active_cring_q;
  logic [HALF_BITS:0] desc_low_q, record_low_q;
  logic [AXI_ADDR_BITS-1:0] desc_addr_q, record_addr_q;
  logic [HALF_BITS-1:0] slot_offset;

  assign slot_offset = HALF_BITS'(head_q) << SLOT_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      active_mask_q <= '0;
      active_dring_q <= '0;
      active_cring_q <= '0;
      desc_low_q <= '0;
      record_low_q <= '0;
      desc_addr_q <= '0;
      record_addr_q <= '0;
    end else begin
      if (idle_i) begin
        active_mask_q <= ring_mask_i;
        active_dring_q <= dring_base_i;
        active_cring_q <= cring_base_i;
        head_q <= head_q & ring_mask_i;
      end
      if (low_i) begin
        desc_low_q   <= {1'b0, active_dring_q[HALF_BITS-1:0]} + {1'b0, slot_offset};
        record_low_q <= {1'b0, active_cring_q[HALF_BITS-1:0]} + {1'b0, slot_offset};
      end
      if (high_i) begin
        desc_addr_q <= {
          active_dring_q[AXI_ADDR_BITS-1:HALF_BITS] + HALF_BITS'(desc_low_q[HALF_BITS]),
          desc_low_q[HALF_BITS-1:0]
        };
        record_addr_q <= {
          active_cring_q[AXI_ADDR_BITS-1:HALF_BITS] + HALF_BITS'(record_low_q[HALF_BITS]),
          record_low_q[HALF_BITS-1:0]
        };
      end
      if (advance_i) head_q <= (head_q + 1'b1) & active_mask_q;
    end
  end

  assign head_o = head_q;
  assign pending_o = ((head_q & ring_mask_i) != (ring_tail_i & ring_mask_i));
  assign desc_addr_o = desc_addr_q;
  assign record_addr_o = record_addr_q;

  // RECORD BUILD
  always_comb begin
    record_o = '0;
    record_o[REC_STATUS+:4] = status_i;
    record_o[REC_REASON+:4] = reason_i;
    if (status_i inside {NST_BAD_INPUT, NST_BUFFER_ERROR, NST_WRITE_ERROR, NST_PERM_FAULT}) begin
      record_o[REC_PASS+:3] = pass_i;
    end
    if (status_i inside {NST_BAD_INPUT, NST_BUFFER_ERROR})
      record_o[REC_INDEX+:gv_ntt_pkg::INDEX_BITS] = index_i;
    if (status_i != NST_DESC_ERROR) record_o[REC_TAG+:64] = tag_i;
    record_o[REC_RETRIES+:RECORD_COUNT_BITS] = retries_i;
    record_o[REC_PASSES+:RECORD_COUNT_BITS]  = passes_i;
  end

  // ASSERTIONS
  `GV_ASSERT(head_in_ring, !idle_i |-> ((head_q & ~active_mask_q) == '0))
  `GV_ASSERT(one_slot_step, !(idle_i && (low_i || high_i || advance_i)))
  `GV_ASSERT(slot_in_ring_bases, high_i |=> (desc_addr_q[SLOT_SHIFT-1:0] == '0))
  `GV_ASSERT_KNOWN(head_known, head_q)

endmodule
