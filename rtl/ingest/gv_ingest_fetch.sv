// Read sequencer for the scalar and point bursts of each 16-element group.
module gv_ingest_fetch
  import gv_pkg::*;
#(
    parameter int POINT_BEATS = 3,
    parameter int SLOTS = 96,
    localparam int LAND_COUNT_BITS = $clog2(SLOTS + 1),
    localparam int GROUP_BITS = $clog2(GROUP_ELEMS + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            stop_i,
    input  logic                            pass_start_i,
    input  pass_cfg_t                       pass_cfg_i,
    input  logic      [LAND_COUNT_BITS-1:0] free_slots_i,
    output logic                            reserve_valid_o,
    output logic      [     GROUP_BITS-1:0] reserve_count_o,
    output logic                            rd_req_valid_o,
    input  logic                            rd_req_ready_i,
    output rd_req_t                         rd_req_o,
    input  logic                            burst_done_i,
    output logic                            idle_o
);

  `include "gv_assert.svh"

  localparam int GROUP_POINT_BEATS = GROUP_ELEMS * POINT_BEATS;
  localparam int POINT_LEFT_BITS = $clog2(GROUP_POINT_BEATS + 1);
  localparam int BURST_BYTES = BURST_BEATS * BEAT_BYTES;
  localparam int OUTSTANDING_BITS = 6;

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_SCALAR,
    FETCH_POINT
  } fetch_state_e;

  fetch_state_e state_q, state_d;
  logic [COUNT_BITS-1:0] left_q, left_d;  // elements not yet requested
  logic [AXI_ADDR_BITS-1:0] scalar_addr_q, scalar_addr_d;
  logic [AXI_ADDR_BITS-1:0] point_addr_q, point_addr_d;
  logic [POINT_LEFT_BITS-1:0] point_left_q, point_left_d;  // beats of the group
  logic req_valid_q, req_valid_d;
  rd_req_t req_q, req_d;
  logic [OUTSTANDING_BITS-1:0] outstanding_q;

  logic [GROUP_BITS-1:0] group_elems;
  logic [POINT_LEFT_BITS-1:0] point_burst;
  logic req_slot_free, req_accept;

  assign group_elems = (left_q >= COUNT_BITS'(GROUP_ELEMS)) ? GROUP_BITS'(GROUP_ELEMS)
                                                             : left_q[GROUP_BITS-1:0];
  assign point_burst = (point_left_q >= POINT_LEFT_BITS'(BURST_BEATS)) ?
      POINT_LEFT_BITS'(BURST_BEATS) : point_left_q;
  assign req_slot_free = !req_valid_q || rd_req_ready_i;

  // SEQUENCER
  always_comb begin
    state_d = state_q;
    left_d = left_q;
    scalar_addr_d = scalar_addr_q;
    point_addr_d = point_addr_q;
    point_left_d = point_left_q;
    req_valid_d = req_valid_q && !rd_req_ready_i;
    req_d = req_q;
    reserve_valid_o = 1'b0;
    reserve_count_o = group_elems;

    unique case (state_q)
      FETCH_SCALAR: begin
        if (req_slot_free && !stop_i && (free_slots_i >= LAND_COUNT_BITS'(group_elems))) begin
          reserve_valid_o = 1'b1;
          req_valid_d = 1'b1;
          req_d.id = ID_SCALAR;
          req_d.addr = scalar_addr_q;
          req_d.len = AXI_LEN_BITS'(group_elems - 1'b1);
          scalar_addr_d = scalar_addr_q + AXI_ADDR_BITS'(BURST_BYTES);
          left_d = left_q - COUNT_BITS'(group_elems);
          point_left_d = POINT_LEFT_BITS'(group_elems * POINT_BEATS);
          state_d = FETCH_POINT;
        end
      end
      FETCH_POINT: begin
        if (req_slot_free && !stop_i) begin
          req_valid_d = 1'b1;
          req_d.id = ID_POINT;
          req_d.addr = point_addr_q;
          req_d.len = AXI_LEN_BITS'(point_burst - 1'b1);
          point_addr_d = point_addr_q + AXI_ADDR_BITS'(BURST_BYTES);
          point_left_d = point_left_q - point_burst;
          if (point_left_q == point_burst) begin
            state_d = (left_q == '0) ? FETCH_IDLE : FETCH_SCALAR;
          end
        end
      end
      default: ;
    endcase

    if (pass_start_i) begin
      state_d = (pass_cfg_i.count == '0) ? FETCH_IDLE : FETCH_SCALAR;
      left_d = pass_cfg_i.count;
      scalar_addr_d = pass_cfg_i.scalar_base;
      point_addr_d = pass_cfg_i.point_base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FETCH_IDLE;
      left_q <= '0;
      point_left_q <= '0;
      req_valid_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= FETCH_IDLE;
      left_q <= '0;
      point_left_q <= '0;
      req_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      left_q <= left_d;
      point_left_q <= point_left_d;
      req_valid_q <= req_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    scalar_addr_q <= scalar_addr_d;
    point_addr_q <= point_addr_d;
    req_q <= req_d;
  end

  assign rd_req_valid_o = req_valid_q && !flush_i;
  assign rd_req_o = req_q;
  assign req_accept = rd_req_valid_o && rd_req_ready_i;

  // OUTSTANDING BURSTS
  // Counting continues through a flush, so idle tells when the last burst
  // of an abandoned pass has returned.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_BITS'(req_accept)
                       - OUTSTANDING_BITS'(burst_done_i);
    end
  end

  assign idle_o = (state_q == FETCH_IDLE) && !req_valid_q && (outstanding_q == '0);

  logic unused_pass_cfg;
  assign unused_pass_cfg = ^{pass_cfg_i.window, pass_cfg_i.check_curve, pass_cfg_i.total_init,
                             pass_cfg_i.convert, pass_cfg_i.retry, pass_cfg_i.restore};

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE_WITHDRAW(fetch_rd_req, rd_req_valid_o, rd_req_ready_i, rd_req_o, flush_i)
  `GV_ASSERT(fetch_outstanding_bound, outstanding_q <= OUTSTANDING_BITS'(2 * BURST_BEATS + 4))
  `GV_ASSERT(fetch_no_stray_last, burst_done_i |-> (outstanding_q != '0) || req_accept)
  `GV_ASSERT(
      fetch_aligned_bases,
      pass_start_i |-> ((pass_cfg_i.point_base[ARRAY_ALIGN_BITS-1:0] == '0) && (pass_cfg_i.scalar_base[ARRAY_ALIGN_BITS-1:0] == '0)))
  `GV_ASSERT(fetch_start_idle, pass_start_i |-> (state_q == FETCH_IDLE))
  `GV_ASSERT(
      fetch_no_4k_cross,
      rd_req_valid_o |-> ((12'(rd_req_o.addr[11:0]) + 12'((int'(rd_req_o.len) + 1) * BEAT_BYTES - 1)) >= rd_req_o.addr[11:0]))

endmodule
