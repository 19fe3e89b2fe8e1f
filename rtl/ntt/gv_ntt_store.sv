// Write buffer and write bursts of the NTT engine's passes.
module gv_ntt_store
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  pass_cfg_t                             cfg_i,
    input  logic                                  flush_i,
    output logic                                  idle_o,
    input  logic                                  stop_i,
    input  logic                                  reserve_i,
    output logic                                  room_o,
    input  logic                                  in_valid_i,
    input  logic                                  in_empty_i,
    input  logic      [           FIELD_BITS-1:0] in_data_i,
    output logic                                  all_in_o,
    output logic                                  written_o,
    output logic                                  werr_o,
    output logic                                  aw_valid_o,
    input  logic                                  aw_ready_i,
    output logic      [gv_pkg::AXI_ADDR_BITS-1:0] aw_addr_o,
    output logic      [ gv_pkg::AXI_LEN_BITS-1:0] aw_len_o,
    output logic                                  w_valid_o,
    input  logic                                  w_ready_i,
    output logic      [gv_pkg::AXI_DATA_BITS-1:0] w_data_o,
    output logic                                  w_last_o,
    input  logic                                  b_valid_i,
    input  logic      [                      1:0] b_resp_i,
    output pass_err_t                             err_o,
    output logic                                  ecc_corrected_o
);

  `include "gv_assert.svh"

  localparam int ADDR_BITS = gv_pkg::AXI_ADDR_BITS;
  localparam int LOG_MAX = log_max(SUB_LOG_MAX);
  localparam int ELEM_COUNT_BITS = LOG_MAX + 1;
  localparam int BUF_BITS = $clog2(WBUF_DEPTH);
  localparam int BUF_COUNT_BITS = BUF_BITS + 1;
  localparam int BURST_BITS = $clog2(BURST_ELEMS + 1);
  localparam int RAM_LATENCY = 3;
  localparam int LATENCY_BITS = $clog2(RAM_LATENCY + 1);
  localparam int ROOM_MARGIN = 4;
  localparam int AHEAD_DEPTH = 4;
  localparam int SKID_DEPTH = RAM_LATENCY + 2;
  localparam int SKID_COUNT_BITS = $clog2(SKID_DEPTH + 1);
  localparam int BURST_BYTES = BURST_ELEMS * gv_pkg::BEAT_BYTES;
  localparam int BURST_OFFSET_BITS = $clog2(BURST_BYTES);
  localparam int BEAT_OFFSET_BITS = $clog2(gv_pkg::BEAT_BYTES);

  // Entry pointers wrap by overflow.
  if ((1 << BUF_BITS) != WBUF_DEPTH) begin : g_depth_check
    $error("gv_ntt_store: WBUF_DEPTH must be a power of two");
  end

  typedef logic [BUF_BITS-1:0] buf_ptr_t;
  typedef logic [BUF_COUNT_BITS-1:0] buf_count_t;
  typedef logic [ELEM_COUNT_BITS-1:0] elem_count_t;
  typedef logic [BURST_BITS-1:0] beats_t;
  typedef logic [BURST_OFFSET_BITS:0] burst_offset_t;

  logic clear;

  assign clear = flush_i || start_i;

  // PASS STATE
  logic active_q, stop_q, blocked;
  elem_count_t total_q;

  assign blocked = flush_i || stop_i || stop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      stop_q   <= 1'b0;
      total_q  <= '0;
    end else begin
      if (clear) active_q <= start_i;
      if (clear) stop_q <= 1'b0;
      else if (stop_i) stop_q <= 1'b1;
      if (start_i) total_q <= elem_count_t'(cfg_i.count);
    end
  end

  // INPUT REGISTERS
  logic in_valid_q, in_empty_q, reserve_q;
  logic [FIELD_BITS-1:0] in_data_q;
  logic b_valid_q;
  gv_pkg::axi_resp_e b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_empty_q <= 1'b1;
      reserve_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= gv_pkg::RESP_OKAY;
    end else begin
      in_valid_q <= in_valid_i && !flush_i;
      in_empty_q <= in_empty_i;
      reserve_q  <= reserve_i && !flush_i;
      b_valid_q  <= b_valid_i;
      b_resp_q   <= gv_pkg::axi_resp_e'(b_resp_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && !in_empty_i) in_data_q <= in_data_i;
  end

  // BURST PLAN
  logic plan_idle, burst_valid, burst_take;
  logic [ADDR_BITS-1:0] burst_addr;
  beats_t burst_beats;

  gv_ntt_store_plan #(
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_plan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .cfg_i        (cfg_i),
      .flush_i      (flush_i),
      .idle_o       (plan_idle),
      .burst_valid_o(burst_valid),
      .burst_ready_i(burst_take),
      .burst_addr_o (burst_addr),
      .burst_beats_o(burst_beats)
  );

  // BUFFER ACCOUNTING
  // An element takes the next entry, and its entry is freed when its W beat
  // is sent. ready_q counts the entries that no issued burst has claimed
  // yet. A flush drops exactly those, so that every issued burst still
  // finds its beats and completes.
  logic arrive, elem_write, w_fire, aw_fire;
  logic ahead_ready;
  logic [$clog2(AHEAD_DEPTH+1)-1:0] ahead_count;
  buf_ptr_t write_ptr_q;
  buf_count_t used_q, reserved_q, ready_q;
  elem_count_t received_q;
  logic room_q;

  assign arrive = in_valid_q && !flush_i;
  assign elem_write = arrive && !in_empty_q;
  assign burst_take = burst_valid && !blocked && !aw_valid_o &&
      (int'(ahead_count) < AHEAD_DEPTH) && (ready_q >= buf_count_t'(burst_beats));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      used_q <= '0;
      reserved_q <= '0;
      ready_q <= '0;
      received_q <= '0;
      room_q <= 1'b0;
    end else begin
      if (flush_i) begin
        write_ptr_q <= write_ptr_q - buf_ptr_t'(ready_q);
        used_q <= used_q - ready_q - buf_count_t'(w_fire);
        reserved_q <= '0;
        ready_q <= '0;
      end else begin
        write_ptr_q <= write_ptr_q + buf_ptr_t'(elem_write);
        used_q <= used_q + buf_count_t'(elem_write) - buf_count_t'(w_fire);
        reserved_q <= reserved_q + buf_count_t'(reserve_q) - buf_count_t'(arrive);
        ready_q <= ready_q + buf_count_t'(elem_write) -
            (burst_take ? buf_count_t'(burst_beats) : '0);
      end

      if (clear) received_q <= '0;
      else if (elem_write) received_q <= received_q + 1'b1;

      // The margin covers the cycle of this register, the input register of
      // reserve_i and up to two cycles from a sample of room_o to reserve_i.
      room_q <= (int'(used_q) + int'(reserved_q) + ROOM_MARGIN < WBUF_DEPTH);
    end
  end

  // WRITE BUFFER
  logic ram_re, ram_rvalid, ram_corrected, ram_lost;
  buf_ptr_t read_ptr_q;
  logic [FIELD_BITS-1:0] ram_rdata;

  gv_ecc_ram #(
      .DATA_BITS(FIELD_BITS),
      .DEPTH    (WBUF_DEPTH)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .we_i           (elem_write),
      .waddr_i        (write_ptr_q),
      .wdata_i        (in_data_q),
      .re_i           (ram_re),
      .raddr_i        (read_ptr_q),
      .rvalid_o       (ram_rvalid),
      .rdata_o        (ram_rdata),
      .corrected_o    (ram_corrected),
      .uncorrectable_o(ram_lost)
  );

  // ADDRESS CHANNEL
  // A burst is issued once all its beats are in the buffer. Its W beats are
  // read only after its address has been accepted, and up to AHEAD_DEPTH
  // accepted bursts wait for their W beats.
  logic aw_valid_q;
  logic [ADDR_BITS-1:0] aw_addr_q;
  beats_t aw_beats_q;

  assign aw_fire = aw_valid_q && aw_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (burst_take) begin
      aw_valid_q <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_take) begin
      aw_addr_q  <= burst_addr;
      aw_beats_q <= burst_beats;
    end
  end

  logic ahead_valid, ahead_in_ready, ahead_take;
  beats_t ahead_beats;

  gv_fifo #(
      .WIDTH(BURST_BITS),
      .DEPTH(AHEAD_DEPTH)
  ) u_ahead (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_fire),
      .in_ready_o (ahead_in_ready),
      .in_data_i  (aw_beats_q),
      .out_valid_o(ahead_valid),
      .out_ready_i(ahead_take),
      .out_data_o (ahead_beats),
      .count_o    (ahead_count)
  );

  assign ahead_ready = ahead_in_ready;

  // BEAT READS
  // Reads run ahead of the W channel by the skid buffer's depth, which
  // covers the read latency, so the beats of a burst leave back to back.
  logic [SKID_COUNT_BITS-1:0] skid_count;
  logic [LATENCY_BITS-1:0] inflight_q;
  logic [RAM_LATENCY-1:0] last_pipe_q;
  beats_t beats_left_q, beats_now;
  logic read_last;

  assign beats_now = (beats_left_q != '0) ? beats_left_q : ahead_beats;
  assign ram_re = ((beats_left_q != '0) || ahead_valid) &&
      (int'(skid_count) + int'(inflight_q) < SKID_DEPTH);
  assign ahead_take = ram_re && (beats_left_q == '0);
  assign read_last = (beats_now == beats_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_left_q <= '0;
      read_ptr_q   <= '0;
      inflight_q   <= '0;
      last_pipe_q  <= '0;
    end else begin
      if (ram_re) begin
        beats_left_q <= beats_now - 1'b1;
        read_ptr_q   <= read_ptr_q + 1'b1;
      end
      inflight_q  <= inflight_q + LATENCY_BITS'(ram_re) - LATENCY_BITS'(ram_rvalid);
      last_pipe_q <= {last_pipe_q[RAM_LATENCY-2:0], ram_re && read_last};
    end
  end

  // DATA CHANNEL
  logic skid_in_ready, skid_valid, skid_last;
  logic [FIELD_BITS-1:0] skid_data;

  gv_fifo #(
      .WIDTH(FIELD_BITS + 1),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ram_rvalid),
      .in_ready_o (skid_in_ready),
      .in_data_i  ({last_pipe_q[RAM_LATENCY-1], ram_rdata}),
      .out_valid_o(skid_valid),
      .out_ready_i(w_ready_i),
      .out_data_o ({skid_last, skid_data}),
      .count_o    (skid_count)
  );

  assign w_fire = skid_valid && w_ready_i;

  // READ ERRORS
  logic ecc_lost_q, ecc_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_lost_q <= 1'b0;
      ecc_corrected_q <= 1'b0;
    end else begin
      ecc_lost_q <= ram_lost;
      ecc_corrected_q <= ram_corrected;
    end
  end

  // WRITE RESPONSES
  // open_q counts bursts from address to response, closed_q those whose
  // last beat has been sent and whose response is still due.
  logic [ELEM_COUNT_BITS-1:0] open_q, closed_q;
  logic werr_q, all_in_q, written_q;
  logic w_last_fire;

  assign w_last_fire = w_fire && skid_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      closed_q <= '0;
      werr_q <= 1'b0;
      all_in_q <= 1'b0;
      written_q <= 1'b0;
    end else begin
      open_q   <= open_q + ELEM_COUNT_BITS'(aw_fire) - ELEM_COUNT_BITS'(b_valid_q);
      closed_q <= closed_q + ELEM_COUNT_BITS'(w_last_fire) - ELEM_COUNT_BITS'(b_valid_q);

      if (clear) begin
        werr_q <= 1'b0;
        all_in_q <= 1'b0;
        written_q <= 1'b0;
      end else begin
        if (b_valid_q && (b_resp_q inside {gv_pkg::RESP_SLVERR, gv_pkg::RESP_DECERR}))
          werr_q <= 1'b1;
        all_in_q <= active_q && (received_q == total_q);
        if (all_in_q && (used_q == '0) && (open_q == '0) && !b_valid_q) written_q <= 1'b1;
      end
    end
  end

  // IDLE
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !in_valid_q && !reserve_q && plan_idle && !aw_valid_q && !ahead_valid &&
          (beats_left_q == '0) && (inflight_q == '0) && !skid_valid && (used_q == '0) &&
          (reserved_q == '0) && (ready_q == '0) && (received_q == '0) && (open_q == '0) &&
          !b_valid_q;
    end
  end

  // OUTPUTS
  assign idle_o = idle_q;
  assign room_o = room_q;
  assign all_in_o = all_in_q;
  assign written_o = written_q;
  assign werr_o = werr_q;
  assign aw_valid_o = aw_valid_q;

  // The burst fields come from flops without reset, so they are held at zero
  // while their valid is low.
  assign aw_addr_o = aw_valid_q ? aw_addr_q : '0;
  assign aw_len_o = aw_valid_q ? gv_pkg::AXI_LEN_BITS'(aw_beats_q - 1'b1) : '0;
  assign w_valid_o = skid_valid;
  assign w_data_o = gv_pkg::AXI_DATA_BITS'(skid_data);
  assign w_last_o = skid_valid && skid_last;
  assign ecc_corrected_o = ecc_corrected_q;

  always_comb begin
    err_o = '0;
    err_o.ecc = ecc_lost_q;
  end

  // ASSERTIONS
  burst_offset_t aw_end;  // first byte past the burst within its 512-byte block

  assign aw_end = burst_offset_t'(aw_addr_q[BURST_OFFSET_BITS-1:0]) +
      (burst_offset_t'(aw_beats_q) << BEAT_OFFSET_BITS);

  `GV_ASSERT_KNOWN(store_control_known, {start_i, flush_i, stop_i, reserve_i, in_valid_i, b_valid_i
                   })
  `GV_ASSERT_KNOWN(store_fields_known, {aw_valid_o, aw_addr_o, aw_len_o, w_valid_o, w_last_o})
  `GV_ASSERT_HANDSHAKE(store_aw, aw_valid_o, aw_ready_i, {aw_addr_o, aw_len_o})
  `GV_ASSERT_HANDSHAKE(store_w, w_valid_o, w_ready_i, {w_data_o, w_last_o})
  `GV_ASSERT(store_burst_length,
             aw_valid_o |-> ((aw_beats_q != '0) && (int'(aw_beats_q) <= BURST_ELEMS)))
  `GV_ASSERT(store_burst_boundary, aw_valid_o |-> (aw_end <= burst_offset_t'(BURST_BYTES)))
  `GV_ASSERT(store_beat_aligned, aw_valid_o |-> (aw_addr_o[BEAT_OFFSET_BITS-1:0] == '0))
  `GV_ASSERT(store_w_back_to_back, (w_fire && !w_last_o) |=> w_valid_o)
  `GV_ASSERT(store_w_after_aw, w_valid_o |-> (open_q > closed_q))
  `GV_ASSERT(store_buffer_bounds, int'(used_q) <= WBUF_DEPTH)
  `GV_ASSERT(store_no_full_arrival, elem_write |-> (int'(used_q) < WBUF_DEPTH))
  `GV_ASSERT(store_reservation_bounds,
             int'(used_q) + int'(reserved_q) + int'(reserve_q) <= WBUF_DEPTH)
  `GV_ASSERT(store_reserved_arrival, arrive |-> ((reserved_q != '0) || reserve_q))
  `GV_ASSERT(store_arrival_in_pass, elem_write |-> (active_q && (received_q < total_q)))
  `GV_ASSERT(store_ready_bounds, ready_q <= used_q)
  `GV_ASSERT(store_ahead_room, aw_fire |-> ahead_ready)
  `GV_ASSERT(store_skid_room, ram_rvalid |-> skid_in_ready)
  `GV_ASSERT(store_response_expected, b_valid_q |-> (closed_q != '0))
  `GV_ASSERT(store_response_open, aw_fire |-> (open_q != '1))
  // The controller flushes only after the last write response, so no burst is open.
  `GV_ASSERT(store_flush_closed, flush_i |-> (open_q == '0))
  `GV_COVER(store_room_low, !room_o && active_q)
  `GV_COVER(store_buffer_full, int'(used_q) + ROOM_MARGIN >= WBUF_DEPTH)
  `GV_COVER(store_word_corrected, ram_corrected)
  `GV_COVER(store_word_lost, ram_lost)

endmodule
