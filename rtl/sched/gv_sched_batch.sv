// Batch assembly into three contexts, with the closure rule.
module gv_sched_batch
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BUCKET_ADDR_BITS = 12,
    parameter int BATCH_MAX = 256,
    localparam int FE = FIELD_BITS
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // CLASSIFIED SLOTS
    input  logic                              slot_valid_i,
    output logic                              slot_ready_o,
    input  slot_kind_e                        slot_kind_i,
    input  logic       [BUCKET_ADDR_BITS-1:0] slot_bucket_i,
    input  logic       [      ENTRY_BITS-1:0] slot_entry_i,
    input  logic                              slot_parity_i,  // of kind, bucket and entry
    input  logic       [              FE-1:0] slot_x1_i,
    input  logic       [              FE-1:0] slot_y1_i,
    input  logic       [              FE-1:0] slot_x2_i,
    input  logic       [              FE-1:0] slot_y2_i,
    input  logic       [              FE-1:0] slot_den_i,

    // no lookup, read or classification can still add a slot
    input logic quiet_i,

    // DENOMINATORS
    output logic               den_valid_o,
    input  logic               den_ready_i,
    output den_meta_t          den_meta_o,
    output logic      [FE-1:0] den_value_o,
    input  logic               inv_idle_i,

    // OPERANDS
    output logic              op_valid_o,
    input  logic              op_ready_i,
    output slot_op_t          op_meta_o,
    output logic     [FE-1:0] op_x1_o,
    output logic     [FE-1:0] op_y1_o,
    output logic     [FE-1:0] op_x2_o,
    output logic     [FE-1:0] op_y2_o,

    input logic                     batch_free_valid_i,
    input logic [BATCH_ID_BITS-1:0] batch_free_id_i,

    output logic parity_error_o,
    output logic idle_o
);

  `include "gv_assert.svh"

  localparam int OP_DEPTH = 2;
  localparam int DEN_DEPTH = 4;
  localparam int CREDIT_BITS = $clog2(OP_DEPTH + DEN_DEPTH + 1) + 1;

  // CONTEXT STATE
  logic open_q;
  logic [BATCH_ID_BITS-1:0] open_id_q, next_id_q;
  logic [SLOT_COUNT_BITS-1:0] open_count_q;
  logic [BATCH_CTX-1:0] used_q;
  logic [CREDIT_BITS-1:0] op_credit_q;  // ops accepted whose denominator is still held

  logic op_fifo_ready, den_fifo_ready, op_fifo_valid, den_fifo_valid;
  logic [ $clog2(OP_DEPTH+1)-1:0] op_count;
  logic [$clog2(DEN_DEPTH+1)-1:0] den_count;
  logic open_full, can_open, close, place;
  logic [BATCH_ID_BITS-1:0] place_id;
  logic [SLOT_BITS-1:0] place_slot;

  assign open_full = (open_count_q == SLOT_COUNT_BITS'(BATCH_MAX));
  assign can_open = ((used_q >> next_id_q) & BATCH_CTX'(1)) == '0;

  // A batch closes when full, or when nothing can join it and the inverter
  // would start on it at once.
  assign close = open_q && den_fifo_ready && !clear_i &&
      (open_full || (!slot_valid_i && quiet_i && inv_idle_i));

  assign place = slot_valid_i && !close && !clear_i && op_fifo_ready && den_fifo_ready &&
      (open_q ? !open_full : can_open);
  assign slot_ready_o = place;
  assign place_id = open_q ? open_id_q : next_id_q;
  assign place_slot = open_q ? open_count_q[SLOT_BITS-1:0] : '0;

  function automatic logic [BATCH_ID_BITS-1:0] next_batch(input logic [BATCH_ID_BITS-1:0] id);
    return (id == BATCH_ID_BITS'(BATCH_CTX - 1)) ? '0 : id + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_id_q <= '0;
      next_id_q <= '0;
      open_count_q <= '0;
      used_q <= '0;
    end else if (clear_i) begin
      open_q <= 1'b0;
      open_id_q <= '0;
      next_id_q <= '0;
      open_count_q <= '0;
      used_q <= '0;
    end else begin
      if (batch_free_valid_i) used_q[batch_free_id_i] <= 1'b0;
      if (place && !open_q) begin
        open_q <= 1'b1;
        open_id_q <= next_id_q;
        next_id_q <= next_batch(next_id_q);
        used_q[next_id_q] <= 1'b1;
        open_count_q <= SLOT_COUNT_BITS'(1);
      end else if (place) begin
        open_count_q <= open_count_q + 1'b1;
      end
      if (close) begin
        open_q <= 1'b0;
        open_count_q <= '0;
      end
    end
  end

  // OPERAND QUEUE
  slot_op_t place_meta;
  logic op_accept, place_parity, op_parity;

  always_comb begin
    place_meta = '0;
    place_meta.batch = place_id;
    place_meta.slot = place_slot;
    place_meta.kind = slot_kind_i;
    place_meta.bucket = BUCKET_BITS'(slot_bucket_i);
    place_meta.entry = slot_entry_i;
  end

  // The batch and slot numbers are new here, and the rest keeps the parity
  // it arrived with.
  assign place_parity = slot_parity_i ^ (^place_id) ^ (^place_slot);

  gv_fifo #(
      .WIDTH(1 + $bits(slot_op_t) + 4 * FE),
      .DEPTH(OP_DEPTH)
  ) u_op_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (place),
      .in_ready_o (op_fifo_ready),
      .in_data_i  ({place_parity, place_meta, slot_y2_i, slot_x2_i, slot_y1_i, slot_x1_i}),
      .out_valid_o(op_fifo_valid),
      .out_ready_i(op_ready_i && !clear_i),
      .out_data_o ({op_parity, op_meta_o, op_y2_o, op_x2_o, op_y1_o, op_x1_o}),
      .count_o    (op_count)
  );

  assign op_valid_o = op_fifo_valid && !clear_i;
  assign op_accept  = op_valid_o && op_ready_i;

  // DENOMINATOR QUEUE
  // A slot's denominator leaves only after its op has been accepted.
  den_meta_t den_record, den_in_meta, den_head_meta;
  logic [FE-1:0] den_in_value;
  logic den_release, den_accept;

  always_comb begin
    den_record   = '0;
    den_in_value = '0;
    if (close) begin
      den_record.kind  = DEN_CLOSE;
      den_record.batch = open_id_q;
      den_record.count = open_count_q;
    end else begin
      den_record.kind = DEN_SLOT;
      den_record.batch = place_id;
      den_record.slot = place_slot;
      den_in_value = slot_den_i;
    end
  end

  // The record is sealed here and checked where the inverter takes it.
  assign den_in_meta = den_seal(den_record);

  gv_fifo #(
      .WIDTH($bits(den_meta_t) + FE),
      .DEPTH(DEN_DEPTH)
  ) u_den_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (place || close),
      .in_ready_o (den_fifo_ready),
      .in_data_i  ({den_in_meta, den_in_value}),
      .out_valid_o(den_fifo_valid),
      .out_ready_i(den_ready_i && den_release && !clear_i),
      .out_data_o ({den_head_meta, den_value_o}),
      .count_o    (den_count)
  );

  assign den_release = (den_head_meta.kind == DEN_CLOSE) || (op_credit_q != '0);
  assign den_valid_o = den_fifo_valid && den_release && !clear_i;
  assign den_meta_o  = den_head_meta;
  assign den_accept  = den_valid_o && den_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_credit_q <= '0;
    end else if (clear_i) begin
      op_credit_q <= '0;
    end else begin
      op_credit_q <= op_credit_q + CREDIT_BITS'(op_accept) -
          CREDIT_BITS'(den_accept && (den_head_meta.kind == DEN_SLOT));
    end
  end

  // PARITY CHECK
  // The op is checked as it leaves, which covers its slot record from the
  // classification on.
  logic op_error;
  assign op_error = op_accept && (^{op_parity, op_meta_o});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_error_o <= 1'b0;
    else parity_error_o <= op_error && !clear_i;
  end

  assign idle_o = !open_q && (used_q == '0) && (op_count == '0) && (den_count == '0);

  // ASSERTIONS
  `GV_ASSERT(batch_no_parity_error, !op_error)
  `GV_ASSERT(
      batch_free_closed,
      batch_free_valid_i |-> (used_q[batch_free_id_i] && !(open_q && (open_id_q == batch_free_id_i))))
  `GV_ASSERT(batch_free_id_range,
             batch_free_valid_i |-> (batch_free_id_i < BATCH_ID_BITS'(BATCH_CTX)))
  `GV_ASSERT(batch_open_count,
             open_q |-> ((open_count_q != '0) && (open_count_q <= SLOT_COUNT_BITS'(BATCH_MAX))))
  `GV_ASSERT(batch_den_sealed, den_valid_o |-> !(^den_meta_o))
  `GV_ASSERT(batch_no_zero_den,
             (den_valid_o && (den_meta_o.kind == DEN_SLOT)) |-> (den_value_o != '0))
  logic [$bits(slot_op_t)+4*FE-1:0] op_payload;
  logic [ $bits(den_meta_t)+FE-1:0] den_payload;
  assign op_payload  = {op_meta_o, op_x1_o, op_y1_o, op_x2_o, op_y2_o};
  assign den_payload = {den_meta_o, den_value_o};

  `GV_ASSERT_HANDSHAKE_WITHDRAW(batch_op, op_valid_o, op_ready_i, op_payload, clear_i)
  `GV_ASSERT_HANDSHAKE_WITHDRAW(batch_den, den_valid_o, den_ready_i, den_payload, clear_i)

endmodule
