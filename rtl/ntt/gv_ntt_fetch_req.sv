// Burst sequencer of a pass in read order, on alternating data IDs.
module gv_ntt_fetch_req
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter  int SUB_LOG_MAX  = 12,
    localparam int LEN_BITS     = $clog2(BURST_ELEMS + 1),
    localparam int PENDING_BITS = $clog2(LANDING_BURSTS + 1),
    localparam int INDEX_WIDTH  = gv_ntt_pkg::INDEX_BITS
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,
    input gv_ntt_pkg::pass_cfg_t cfg_i,
    input logic                  flush_i,
    input logic                  stop_i,

    // LANDING SLOTS
    input  logic                   alloc_ready_i,
    output logic                   alloc_valid_o,
    output logic [   LEN_BITS-1:0] alloc_beats_o,
    output logic [INDEX_WIDTH-1:0] alloc_index_o,

    // READ MASTER
    output logic                        rd_req_valid_o,
    input  logic                        rd_req_ready_i,
    output rd_req_t                     rd_req_o,
    input  logic                        rd_beat_valid_i,
    input  rd_beat_t                    rd_beat_i,
    output logic     [PENDING_BITS-1:0] outstanding_o
);

  `include "gv_assert.svh"

  localparam int COUNT_WIDTH = gv_ntt_pkg::COUNT_BITS;
  localparam int TILE_LOG = $clog2(TILE_SIDE);
  localparam int BURST_LOG = $clog2(BURST_ELEMS);
  localparam int ROW_BITS = TILE_LOG;
  localparam int COL_BITS = (SUB_LOG_MAX > TILE_LOG + 1) ? SUB_LOG_MAX - TILE_LOG : 1;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int HALF_BITS = AXI_ADDR_BITS / 2;
  localparam int BOUNDARY_BITS = $clog2(BURST_ELEMS * BEAT_BYTES);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  // PASS SHAPE
  // A transform pass reads like a transpose with one-row tiles of 16 beats
  // and rows of 16, so both kinds share the same counters.
  logic [LOG_BITS-1:0] log_row, log_tile_cols, log_tile_rows;

  always_comb begin
    if (cfg_i.transpose) begin
      log_row = cfg_i.log_y;
      log_tile_cols = (cfg_i.log_y < LOG_BITS'(TILE_LOG)) ? cfg_i.log_y : LOG_BITS'(TILE_LOG);
      log_tile_rows = (cfg_i.log_x < LOG_BITS'(TILE_LOG)) ? cfg_i.log_x : LOG_BITS'(TILE_LOG);
    end else begin
      log_row = LOG_BITS'(BURST_LOG);
      log_tile_cols = LOG_BITS'(BURST_LOG);
      log_tile_rows = '0;
    end
  end

  index_t row_step_q, tile_step_q, band_step_q;
  logic [ROW_BITS-1:0] row_last_q;
  logic [COL_BITS-1:0] col_last_q;
  logic [LEN_BITS-1:0] burst_beats_q;
  logic [AXI_ADDR_BITS-1:0] src_q;
  logic [HALF_BITS-1:0] src_high_next_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      row_step_q <= index_t'(1) << log_row;
      tile_step_q <= index_t'(1) << log_tile_cols;
      band_step_q <= index_t'(1) << (log_tile_rows + log_row);
      row_last_q <= ROW_BITS'((1 << log_tile_rows) - 1);
      col_last_q <= COL_BITS'((1 << (log_row - log_tile_cols)) - 1);
      burst_beats_q <= LEN_BITS'(1 << log_tile_cols);
      src_q <= cfg_i.src;
      src_high_next_q <= cfg_i.src[AXI_ADDR_BITS-1:HALF_BITS] + 1'b1;
    end
  end

  // ORDER COUNTERS
  // The band is one row of tiles. Its step also carries the last band of a
  // polynomial into the first band of the next one.
  logic [COUNT_WIDTH-1:0] remaining_q;  // elements not yet requested
  logic [ROW_BITS-1:0] row_q;
  logic [COL_BITS-1:0] col_q;
  index_t burst_index_q, tile_base_q, band_base_q;
  logic odd_q;

  logic [LEN_BITS-1:0] beats;
  logic req_valid_q;
  logic load;
  index_t burst_next, tile_next, band_next;

  assign beats = (remaining_q < COUNT_WIDTH'(burst_beats_q)) ? LEN_BITS'(remaining_q)
                                                            : burst_beats_q;
  assign load = (remaining_q != '0) && !stop_i && !flush_i && alloc_ready_i &&
      (!req_valid_q || rd_req_ready_i);

  assign burst_next = burst_index_q + row_step_q;
  assign tile_next = tile_base_q + tile_step_q;
  assign band_next = band_base_q + band_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      row_q <= '0;
      col_q <= '0;
      burst_index_q <= '0;
      tile_base_q <= '0;
      band_base_q <= '0;
      odd_q <= 1'b0;
    end else if (flush_i) begin
      remaining_q <= '0;
      row_q <= '0;
      col_q <= '0;
      burst_index_q <= '0;
      tile_base_q <= '0;
      band_base_q <= '0;
      odd_q <= 1'b0;
    end else if (start_i) begin
      remaining_q <= cfg_i.count;
      row_q <= '0;
      col_q <= '0;
      burst_index_q <= '0;
      tile_base_q <= '0;
      band_base_q <= '0;
      odd_q <= 1'b0;
    end else if (load) begin
      remaining_q <= remaining_q - COUNT_WIDTH'(beats);
      odd_q <= !odd_q;
      if (row_q != row_last_q) begin
        row_q <= row_q + 1'b1;
        burst_index_q <= burst_next;
      end else if (col_q != col_last_q) begin
        row_q <= '0;
        col_q <= col_q + 1'b1;
        tile_base_q <= tile_next;
        burst_index_q <= tile_next;
      end else begin
        row_q <= '0;
        col_q <= '0;
        band_base_q <= band_next;
        tile_base_q <= band_next;
        burst_index_q <= band_next;
      end
    end
  end

  // REQUEST REGISTER
  // The base is 512-byte aligned and an offset stays below 2^29, so the
  // upper half of the address only takes the carry of the lower half.
  logic [HALF_BITS:0] low_sum;
  logic [AXI_ADDR_BITS-1:0] burst_addr;
  rd_req_t req_q;

  assign low_sum = {1'b0, src_q[HALF_BITS-1:0]} + (HALF_BITS + 1)'({burst_index_q, BEAT_SHIFT'(0)});
  assign burst_addr = {
    low_sum[HALF_BITS] ? src_high_next_q : src_q[AXI_ADDR_BITS-1:HALF_BITS], low_sum[HALF_BITS-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (flush_i || stop_i) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q.id   <= odd_q ? NTT_ID_DATA_ODD : NTT_ID_DATA_EVEN;
      req_q.addr <= burst_addr;
      req_q.len  <= AXI_LEN_BITS'(beats - 1'b1);
    end
  end

  // A request still waiting is withdrawn at once by a stop or a flush, so it
  // never becomes a burst whose slot the flush has already released.
  assign rd_req_valid_o = req_valid_q && !stop_i && !flush_i;
  assign rd_req_o = req_q;

  assign alloc_valid_o = load;
  assign alloc_beats_o = beats;
  assign alloc_index_o = burst_index_q;

  // OUTSTANDING BURSTS PER ID
  // Counting goes on through a flush, so idle waits for the last burst of an
  // abandoned pass.
  logic [PENDING_BITS-1:0] even_pending_q, odd_pending_q;
  logic accept, even_accept, odd_accept, even_done, odd_done;

  assign accept = rd_req_valid_o && rd_req_ready_i;
  assign even_accept = accept && (rd_req_o.id == NTT_ID_DATA_EVEN);
  assign odd_accept = accept && (rd_req_o.id == NTT_ID_DATA_ODD);
  assign even_done = rd_beat_valid_i && rd_beat_i.last && (rd_beat_i.id == NTT_ID_DATA_EVEN);
  assign odd_done = rd_beat_valid_i && rd_beat_i.last && (rd_beat_i.id == NTT_ID_DATA_ODD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_pending_q <= '0;
      odd_pending_q  <= '0;
    end else begin
      even_pending_q <= even_pending_q + PENDING_BITS'(even_accept) - PENDING_BITS'(even_done);
      odd_pending_q  <= odd_pending_q + PENDING_BITS'(odd_accept) - PENDING_BITS'(odd_done);
    end
  end

  assign outstanding_o = even_pending_q + odd_pending_q;

  // UNUSED CONFIGURATION
  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.id,
    cfg_i.first,
    cfg_i.dst,
    cfg_i.log_n,
    cfg_i.log_m,
    cfg_i.inverse,
    cfg_i.weight_region,
    cfg_i.base,
    cfg_i.scale_output,
    cfg_i.exp_mode,
    cfg_i.exp_shift,
    cfg_i.w_shift,
    cfg_i.w_negate,
    rd_beat_i.data,
    rd_beat_i.resp
  };

  // ASSERTIONS
  logic burst_in_block, sides_in_range;

  assign burst_in_block = int'(rd_req_o.addr[BOUNDARY_BITS-1:0]) +
      (int'(rd_req_o.len) + 1) * BEAT_BYTES <= (1 << BOUNDARY_BITS);
  assign sides_in_range = (int'(cfg_i.log_x) <= SUB_LOG_MAX) && (int'(cfg_i.log_y) <= SUB_LOG_MAX);

  `GV_ASSERT_HANDSHAKE_WITHDRAW(req_rd, rd_req_valid_o, rd_req_ready_i, rd_req_o, stop_i || flush_i)
  `GV_ASSERT(req_rd_id, rd_req_valid_o |-> (rd_req_o.id inside {NTT_ID_DATA_EVEN, NTT_ID_DATA_ODD}))
  `GV_ASSERT(req_rd_len, rd_req_valid_o |-> (int'(rd_req_o.len) < BURST_ELEMS))
  `GV_ASSERT(req_rd_boundary, rd_req_valid_o |-> burst_in_block)
  `GV_ASSERT(req_alloc_ready, alloc_valid_o |-> alloc_ready_i)
  `GV_ASSERT(req_beat_even,
             (rd_beat_valid_i && (rd_beat_i.id == NTT_ID_DATA_EVEN)) |-> (even_pending_q != '0))
  `GV_ASSERT(req_beat_odd,
             (rd_beat_valid_i && (rd_beat_i.id == NTT_ID_DATA_ODD)) |-> (odd_pending_q != '0))
  `GV_ASSERT(req_beat_id,
             rd_beat_valid_i |-> (rd_beat_i.id inside {NTT_ID_DATA_EVEN, NTT_ID_DATA_ODD}))
  `GV_ASSERT(req_even_bound, int'(even_pending_q) <= LANDING_BURSTS / 2)
  `GV_ASSERT(req_odd_bound, int'(odd_pending_q) <= LANDING_BURSTS / 2)
  `GV_ASSERT(req_start_quiet,
             start_i |-> ((remaining_q == '0) && !req_valid_q && (outstanding_o == '0)))
  `GV_ASSERT(req_start_count,
             start_i |-> ((cfg_i.count != '0) && (int'(cfg_i.count) <= (1 << (2 * SUB_LOG_MAX)))))
  `GV_ASSERT(req_start_aligned, start_i |-> (cfg_i.src[BOUNDARY_BITS-1:0] == '0))
  `GV_ASSERT(req_start_sides, (start_i && cfg_i.transpose) |-> sides_in_range)
  `GV_ASSERT_KNOWN(req_beat_valid_known, rd_beat_valid_i)
  `GV_COVER(req_sixteen_in_flight, int'(outstanding_o) >= 16)

endmodule
