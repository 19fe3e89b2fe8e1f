// Core drive of a weights build, which streams s through the core and collects its outputs.
module gv_ntt_setup_stream
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS  = 255,
    parameter  int SUB_LOG_MAX = 12,
    localparam int OUT_BITS    = SUB_LOG_MAX + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic take_i,  // own the core from the next cycle
    input logic start_i,  // start the owned core
    input logic [LOG_BITS-1:0] log_m_i,
    input logic inverse_i,
    input logic push_i,  // one element of s
    input logic [FIELD_BITS-1:0] push_data_i,
    input logic pad_i,  // empty slots until every output is back
    input logic release_i,  // flush the core, then give it back
    input logic quiet_i,
    output logic owned_o,
    output logic startable_o,  // owned and idle
    output logic outputs_done_o,
    output logic core_lost_o,  // the fed core went idle, flushed by another master

    output logic                       out_write_o,
    output logic [TABLE_ADDR_BITS-1:0] out_addr_o,
    output logic [     FIELD_BITS-1:0] out_data_o,

    output logic                       core_own_o,
    output logic                       core_start_o,
    output pass_cfg_t                  core_cfg_o,
    output logic                       core_in_valid_o,
    output logic                       core_in_empty_o,
    output logic      [FIELD_BITS-1:0] core_in_data_o,
    input  logic                       core_out_valid_i,
    input  logic                       core_out_empty_i,
    input  logic      [FIELD_BITS-1:0] core_out_data_i,
    output logic                       core_flush_o,
    input  logic                       core_idle_i
);

  `include "gv_assert.svh"

  logic own_q, start_q, flush_q, in_valid_q, in_empty_q, out_valid_q, fed_q;
  logic [1:0] flush_age_q;
  logic [FIELD_BITS-1:0] in_data_q, out_data_q;
  logic [OUT_BITS-1:0] out_index_q, size;
  pass_cfg_t cfg;

  assign size = OUT_BITS'(1) << log_m_i;
  assign outputs_done_o = (out_index_q == size);
  assign out_write_o = out_valid_q && !quiet_i && !outputs_done_o;

  // OWNERSHIP AND FLUSH
  // The core's idle is trusted only after flush has been seen for a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q <= 1'b0;
      start_q <= 1'b0;
      flush_q <= 1'b0;
      flush_age_q <= '0;
      out_index_q <= '0;
    end else begin
      start_q <= start_i;
      if (take_i) begin
        own_q <= 1'b1;
        out_index_q <= '0;
      end
      if (out_write_o) out_index_q <= out_index_q + 1'b1;
      if (release_i && own_q) begin
        flush_q <= 1'b1;
        if (flush_age_q != 2'd3) flush_age_q <= flush_age_q + 1'b1;
        if (flush_q && (flush_age_q != '0) && core_idle_i) begin
          flush_q <= 1'b0;
          own_q <= 1'b0;
          flush_age_q <= '0;
        end
      end else begin
        flush_q <= 1'b0;
        flush_age_q <= '0;
      end
    end
  end

  // INPUT SLOTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_empty_q <= 1'b0;
      out_valid_q <= 1'b0;
      fed_q <= 1'b0;
    end else begin
      if (take_i || release_i) fed_q <= 1'b0;
      else if (in_valid_q) fed_q <= 1'b1;
      in_valid_q  <= own_q && !release_i && (push_i || (pad_i && !outputs_done_o && !quiet_i));
      in_empty_q  <= !push_i;
      out_valid_q <= own_q && core_out_valid_i && !core_out_empty_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q  <= push_data_i;
    out_data_q <= core_out_data_i;
  end

  always_comb begin
    cfg = '0;
    cfg.id = PASS_ONE;
    cfg.count = COUNT_BITS'(size);
    cfg.log_n = log_m_i;
    cfg.log_m = log_m_i;
    cfg.inverse = inverse_i;
    cfg.base = BASE_NONE;
  end

  assign owned_o = own_q;
  assign core_lost_o = own_q && fed_q && core_idle_i && !flush_q;
  assign startable_o = own_q && core_idle_i && !flush_q;
  assign out_addr_o = TABLE_ADDR_BITS'(out_index_q);
  assign out_data_o = out_data_q;
  assign core_own_o = own_q;
  assign core_start_o = start_q;
  assign core_cfg_o = cfg;
  assign core_in_valid_o = in_valid_q;
  assign core_in_empty_o = in_empty_q;
  assign core_in_data_o = in_data_q;
  assign core_flush_o = flush_q;

  // ASSERTIONS
  `GV_ASSERT_KNOWN(stream_own_known, core_own_o)
  `GV_ASSERT(stream_drive_owned, (core_start_o || core_in_valid_o || core_flush_o) |-> core_own_o)
  `GV_ASSERT(stream_start_idle, start_i |-> startable_o)
  `GV_ASSERT(stream_push_owned, push_i && !quiet_i |-> own_q && !release_i)
  `GV_ASSERT(stream_outputs_counted, out_valid_q && !quiet_i |-> !outputs_done_o)
  `GV_ASSERT(stream_size_range, own_q |-> int'(log_m_i) <= SUB_LOG_MAX)

endmodule
