// Streaming NTT core: radix-2 decimation-in-frequency stages and the bit-reversal reorder.
module gv_ntt_core
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // PASS CONTROL
    input  logic      start_i,
    input  pass_cfg_t cfg_i,
    input  logic      flush_i,
    output logic      idle_o,

    // SLOT STREAM
    input  logic                  in_valid_i,
    input  logic                  in_empty_i,
    input  logic [FIELD_BITS-1:0] in_data_i,
    output logic                  out_valid_o,
    output logic                  out_empty_o,
    output logic [FIELD_BITS-1:0] out_data_o,

    // TWIDDLE TABLES
    input  logic                        tbl_we_i,
    input  table_ref_t                  tbl_wref_i,
    input  logic       [FIELD_BITS-1:0] tbl_wdata_i,
    input  logic                        tbl_re_i,
    input  table_ref_t                  tbl_rref_i,
    output logic                        tbl_rvalid_o,
    output logic       [FIELD_BITS-1:0] tbl_rdata_o,
    output logic                        tbl_rcorrected_o,
    output logic                        tbl_rlost_o,

    output pass_err_t err_o,
    output logic      ecc_corrected_o
);

  `include "gv_assert.svh"

  localparam int STAGES = SUB_LOG_MAX;
  localparam logic [FIELD_BITS-1:0] P_MOD = FIELD_BITS'(gv_ntt_field_pkg::field_p(FIELD_BITS));
  localparam logic [FIELD_BITS-1:0] MONT_ONE = FIELD_BITS'(gv_ntt_field_pkg::field_mont_one(
      FIELD_BITS
  ));

  // LATENCY
  // Every slot leaves CYCLE_LATENCY cycles after it came in, whatever the
  // size and the bubbles. The element at position k of input row r leaves
  // in the output slot of input slot r * M + k + 2 * M - 1.
  // These mirror the stage and reorder pipelines, and core_fixed_latency
  // below holds them to it.
  localparam int RAM_LATENCY = 3;
  localparam int SHARED_MIN_SPAN = RAM_LATENCY + 1 + gv_pkg::MODADD_LATENCY + 2;
  localparam int SHARED_STAGE_CYCLES = 1 + RAM_LATENCY + 1 + gv_pkg::MODADD_LATENCY;
  localparam int SPLIT_STAGE_CYCLES = SHARED_STAGE_CYCLES + 1 + 1 + RAM_LATENCY + 1;
  localparam int REORDER_CYCLES = 1 + RAM_LATENCY + 1;

  function automatic int stage_cycles(input int stage);
    int cycles;
    cycles = ((1 << stage) >= SHARED_MIN_SPAN) ? SHARED_STAGE_CYCLES : SPLIT_STAGE_CYCLES;
    return cycles + ((stage > 0) ? mont_latency(FIELD_BITS) : 0);
  endfunction

  function automatic int core_cycles();
    int cycles;
    cycles = REORDER_CYCLES;
    for (int d = 0; d < STAGES; d++) cycles += stage_cycles(d);
    return cycles;
  endfunction

  localparam int CYCLE_LATENCY = core_cycles();

  // TABLE READ LATENCY
  // tbl_rvalid_o follows tbl_re_i by this many cycles.
  localparam int TABLE_READ_LATENCY = 1 + RAM_LATENCY + 1;

  // PASS CONFIGURATION
  logic [LOG_BITS-1:0] log_m_q;
  logic inverse_q;
  logic [STAGES-1:0] active_q;
  logic pass_q;  // between a start and the next flush
  logic counted_q;  // a slot came in since the last start or flush
  logic clear, take;

  assign clear = start_i || flush_i;
  assign take  = in_valid_i && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_m_q <= LOG_BITS'(1);
      inverse_q <= 1'b0;
      active_q <= '0;
      pass_q <= 1'b0;
      counted_q <= 1'b0;
    end else begin
      if (start_i) begin
        log_m_q   <= cfg_i.log_m;
        inverse_q <= cfg_i.inverse;
        for (int d = 0; d < STAGES; d++) active_q[d] <= (d < int'(cfg_i.log_m));
      end
      if (flush_i) begin
        pass_q <= 1'b0;
      end else if (start_i) begin
        pass_q <= 1'b1;
      end
      if (clear) begin
        counted_q <= 1'b0;
      end else if (take) begin
        counted_q <= 1'b1;
      end
    end
  end

  assign idle_o = !counted_q;

  // TABLE PORT
  // Requests are registered once, then go to the stage that owns the bank.
  // Bank 0 belongs to the span-1 stage, whose only factor is one, so it has
  // no storage, and a read of it returns the Montgomery one.
  localparam int TWIDDLE_ADDR_BITS = STAGES - 1;  // span of the top stage

  logic table_we_q, table_re_q;
  logic [TABLE_BANK_BITS-1:0] table_wbank_q, table_rbank_q;
  logic [TWIDDLE_ADDR_BITS-1:0] table_waddr_q, table_raddr_q;
  logic [ FIELD_BITS-1:0] table_wdata_q;
  logic [RAM_LATENCY-1:0] one_read_q;

  gv_table_req #(
      .ID_BITS      ($bits(table_e)),
      .OWN_ID       (TBL_TWIDDLE),
      .REF_BANK_BITS(TABLE_BANK_BITS),
      .REF_ADDR_BITS(TABLE_ADDR_BITS),
      .BANK_BITS    (TABLE_BANK_BITS),
      .ADDR_BITS    (TWIDDLE_ADDR_BITS),
      .DATA_BITS    (FIELD_BITS)
  ) u_table_req (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (tbl_we_i),
      .wid_i  (tbl_wref_i.table_id),
      .wbank_i(tbl_wref_i.bank),
      .waddr_i(tbl_wref_i.addr),
      .wdata_i(tbl_wdata_i),
      .re_i   (tbl_re_i),
      .rid_i  (tbl_rref_i.table_id),
      .rbank_i(tbl_rref_i.bank),
      .raddr_i(tbl_rref_i.addr),
      .we_o   (table_we_q),
      .wbank_o(table_wbank_q),
      .waddr_o(table_waddr_q),
      .wdata_o(table_wdata_q),
      .re_o   (table_re_q),
      .rbank_o(table_rbank_q),
      .raddr_o(table_raddr_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_read_q <= '0;
    end else begin
      one_read_q <= {one_read_q[RAM_LATENCY-2:0], table_re_q && (table_rbank_q == '0)};
    end
  end

  // STAGES
  // Stage d has span 2^d. The chain runs from the widest span down, and a
  // stage at or above log_m passes its slots through unchanged.
  logic [STAGES:0] chain_valid;
  logic [STAGES:0] chain_empty;
  logic [FIELD_BITS-1:0] chain_data[STAGES+1];
  logic [STAGES-1:0] stage_busy, stage_corrected, stage_lost;
  logic [STAGES-1:0] stage_rvalid, stage_rcorrected, stage_rlost;
  logic [FIELD_BITS-1:0] stage_rdata[STAGES];

  // Element data of an empty slot is a don't care, so it is replaced by
  // zero to keep every stored word known and reduced.
  assign chain_valid[STAGES] = take;
  assign chain_empty[STAGES] = in_empty_i;
  assign chain_data[STAGES]  = in_empty_i ? '0 : in_data_i;

  for (genvar d = 0; d < STAGES; d++) begin : g_stage
    localparam int SPAN_BITS = (d > 0) ? d : 1;
    logic stage_we, stage_re;

    assign stage_we = table_we_q && (int'(table_wbank_q) == d);
    assign stage_re = table_re_q && (int'(table_rbank_q) == d);

    gv_ntt_core_stage #(
        .FIELD_BITS(FIELD_BITS),
        .STAGE     (d)
    ) u_stage (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .clear_i           (clear),
        .flush_i           (flush_i),
        .active_i          (active_q[d]),
        .inverse_i         (inverse_q),
        .in_valid_i        (chain_valid[d+1]),
        .in_empty_i        (chain_empty[d+1]),
        .in_data_i         (chain_data[d+1]),
        .out_valid_o       (chain_valid[d]),
        .out_empty_o       (chain_empty[d]),
        .out_data_o        (chain_data[d]),
        .table_we_i        (stage_we),
        .table_waddr_i     (SPAN_BITS'(table_waddr_q)),
        .table_wdata_i     (table_wdata_q),
        .table_re_i        (stage_re),
        .table_raddr_i     (SPAN_BITS'(table_raddr_q)),
        .table_rvalid_o    (stage_rvalid[d]),
        .table_rdata_o     (stage_rdata[d]),
        .table_rcorrected_o(stage_rcorrected[d]),
        .table_rlost_o     (stage_rlost[d]),
        .busy_o            (stage_busy[d]),
        .ecc_corrected_o   (stage_corrected[d]),
        .ecc_lost_o        (stage_lost[d])
    );
  end

  // REORDER
  logic reorder_busy, reorder_corrected, reorder_lost;

  gv_ntt_core_reorder #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_reorder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .flush_i        (flush_i),
      .log_m_i        (log_m_q),
      .in_valid_i     (chain_valid[0]),
      .in_empty_i     (chain_empty[0]),
      .in_data_i      (chain_data[0]),
      .out_valid_o    (out_valid_o),
      .out_empty_o    (out_empty_o),
      .out_data_o     (out_data_o),
      .busy_o         (reorder_busy),
      .ecc_corrected_o(reorder_corrected),
      .ecc_lost_o     (reorder_lost)
  );

  // TABLE READ RESPONSE
  logic table_rvalid_q, table_rcorrected_q, table_rlost_q;
  logic [FIELD_BITS-1:0] table_rdata_q;
  logic [FIELD_BITS-1:0] stage_rdata_any;

  always_comb begin
    stage_rdata_any = one_read_q[RAM_LATENCY-1] ? MONT_ONE : '0;
    for (int d = 0; d < STAGES; d++) begin
      stage_rdata_any |= stage_rvalid[d] ? stage_rdata[d] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_rvalid_q <= 1'b0;
      table_rcorrected_q <= 1'b0;
      table_rlost_q <= 1'b0;
      table_rdata_q <= '0;
    end else begin
      table_rvalid_q <= (|stage_rvalid) || one_read_q[RAM_LATENCY-1];
      table_rcorrected_q <= |stage_rcorrected;
      table_rlost_q <= |stage_rlost;
      table_rdata_q <= stage_rdata_any;
    end
  end

  assign tbl_rvalid_o = table_rvalid_q;
  assign tbl_rdata_o = table_rdata_q;
  assign tbl_rcorrected_o = table_rcorrected_q;
  assign tbl_rlost_o = table_rlost_q;

  // ERRORS
  pass_err_t err_q;
  logic corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
      corrected_q <= 1'b0;
    end else begin
      err_q <= '0;
      err_q.ecc <= (|stage_lost) || reorder_lost;
      corrected_q <= (|stage_corrected) || reorder_corrected;
    end
  end

  assign err_o = err_q;
  assign ecc_corrected_o = corrected_q;

  // UNUSED CONFIGURATION
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // ASSERTIONS
  logic twiddle_write, twiddle_read;

  assign twiddle_write = tbl_we_i && (tbl_wref_i.table_id == TBL_TWIDDLE);
  assign twiddle_read  = tbl_re_i && (tbl_rref_i.table_id == TBL_TWIDDLE);

  function automatic logic twiddle_ref_fits(input logic [TABLE_BANK_BITS-1:0] bank,
                                            input logic [TABLE_ADDR_BITS-1:0] addr);
    return (int'(bank) < STAGES) && ((32'(addr) >> bank) == 0);
  endfunction

  `GV_ASSERT_KNOWN(core_control_known, {start_i, flush_i, in_valid_i, tbl_we_i, tbl_re_i})
  `GV_ASSERT_KNOWN(core_out_known, {out_valid_o, idle_o, err_o, ecc_corrected_o, tbl_rvalid_o})
  `GV_ASSERT_KNOWN(core_out_empty_known, out_valid_o ? out_empty_o : 1'b0)
  `GV_ASSERT(core_log_m_range,
             start_i |-> ((cfg_i.log_m >= 1) && (int'(cfg_i.log_m) <= SUB_LOG_MAX)))
  `GV_ASSERT(core_start_empty, start_i |-> idle_o)
  `GV_ASSERT(core_slot_in_pass, take |-> pass_q)
  `GV_ASSERT(core_element_reduced, (take && !in_empty_i) |-> (in_data_i < P_MOD))
  `GV_ASSERT(core_idle_empty, idle_o |-> !((|stage_busy) || reorder_busy))
  `GV_ASSERT(core_twiddle_write_idle, twiddle_write |-> (idle_o && !start_i))
  `GV_ASSERT(core_twiddle_write_range, twiddle_write |-> twiddle_ref_fits(tbl_wref_i.bank,
                                                                          tbl_wref_i.addr))
  `GV_ASSERT(core_twiddle_read_range, twiddle_read |-> twiddle_ref_fits(tbl_rref_i.bank,
                                                                        tbl_rref_i.addr))
  `GV_ASSERT(core_table_read_answered, twiddle_read |-> ##TABLE_READ_LATENCY tbl_rvalid_o)
  `GV_ASSERT(core_table_read_asked, tbl_rvalid_o |-> $past(twiddle_read, TABLE_READ_LATENCY))

`ifdef GV_ASSERT_ON
  // ONE OUTPUT PER INPUT
  // Outside the CYCLE_LATENCY cycles after a flush, every output slot is an
  // input slot delayed by CYCLE_LATENCY, and the slots in flight never
  // exceed that latency.
  logic [CYCLE_LATENCY-1:0] take_history_q;
  int unsigned since_flush_q;
  int unsigned in_flight_q;
  int unsigned row_position_q;  // input slots of the pass, modulo M
  logic last_in_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_history_q <= '0;
      since_flush_q <= 0;
      in_flight_q <= 0;
      row_position_q <= 0;
      last_in_empty_q <= 1'b0;
    end else begin
      take_history_q <= {take_history_q[CYCLE_LATENCY-2:0], take};
      if (flush_i) begin
        since_flush_q <= 0;
        in_flight_q   <= 0;
      end else begin
        if (since_flush_q <= CYCLE_LATENCY) since_flush_q <= since_flush_q + 1;
        in_flight_q <= in_flight_q + 32'(take) - 32'(out_valid_o);
      end
      if (clear) begin
        row_position_q <= 0;
      end else if (take) begin
        row_position_q  <= (row_position_q + 1) & ((1 << log_m_q) - 1);
        last_in_empty_q <= in_empty_i;
      end
    end
  end

  `GV_ASSERT(core_fixed_latency,
             (since_flush_q > CYCLE_LATENCY) |-> (out_valid_o == take_history_q[CYCLE_LATENCY-1]))
  `GV_ASSERT(core_in_flight, (since_flush_q > CYCLE_LATENCY) |-> (in_flight_q <= CYCLE_LATENCY))
  `GV_ASSERT(core_idle_nothing_in_flight, (idle_o && (since_flush_q > 0)) |-> (in_flight_q == 0))
  // Empty slots come as whole rows, so every block of every stage is either
  // all elements or all empty.
  `GV_ASSERT(core_rows_whole, (take && (row_position_q != 0)) |-> (in_empty_i == last_in_empty_q))
`endif

endmodule
