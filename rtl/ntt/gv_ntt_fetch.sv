// Read side of an NTT pass, from burst requests to the admission of elements.
module gv_ntt_fetch
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS  = 255,
    parameter  int SUB_LOG_MAX = 12,
    localparam int INDEX_WIDTH = gv_ntt_pkg::INDEX_BITS
) (
    input logic clk_i,
    input logic rst_ni,

    // PASS CONTROL
    input  logic                                    start_i,
    input  gv_ntt_pkg::pass_cfg_t                   cfg_i,
    input  logic                                    flush_i,
    output logic                                    idle_o,
    input  logic                                    stop_i,
    input  logic                                    drain_check_i,  // stopped pass still checks
    output logic                                    drain_busy_o,   // landed elements unchecked
    output logic                                    done_o,
    output logic                                    bad_o,
    output ntt_reason_e                             bad_reason_o,
    output logic                  [INDEX_WIDTH-1:0] bad_index_o,

    // READ MASTER
    output logic     rd_req_valid_o,
    input  logic     rd_req_ready_i,
    output rd_req_t  rd_req_o,
    input  logic     rd_beat_valid_i,
    input  rd_beat_t rd_beat_i,

    // ADMISSION
    input  logic                  room_i,
    input  logic                  all_in_i,
    output logic                  out_valid_o,
    output logic                  out_empty_o,
    output logic [FIELD_BITS-1:0] out_data_o,

    // ERRORS
    output pass_err_t err_o,
    output logic      ecc_corrected_o
);

  `include "gv_assert.svh"

  localparam int COUNT_WIDTH = gv_ntt_pkg::COUNT_BITS;
  localparam int LEN_BITS = $clog2(BURST_ELEMS + 1);
  localparam int PENDING_BITS = $clog2(LANDING_BURSTS + 1);

  // PASS STATE
  logic active_q, stopped_q, halt, sift;

  assign halt = stop_i || stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      stopped_q <= 1'b0;
    end else if (flush_i) begin
      active_q  <= 1'b0;
      stopped_q <= 1'b0;
    end else if (start_i) begin
      active_q  <= 1'b1;
      stopped_q <= 1'b0;
    end else if (stop_i) begin
      stopped_q <= 1'b1;
    end
  end

  // REQUESTS
  logic alloc_valid, alloc_ready;
  logic [LEN_BITS-1:0] alloc_beats;
  logic [INDEX_WIDTH-1:0] alloc_index;
  logic [PENDING_BITS-1:0] outstanding;
  logic found;

  gv_ntt_fetch_req #(
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_req (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .cfg_i          (cfg_i),
      .flush_i        (flush_i),
      .stop_i         (halt || found),
      .alloc_ready_i  (alloc_ready),
      .alloc_valid_o  (alloc_valid),
      .alloc_beats_o  (alloc_beats),
      .alloc_index_o  (alloc_index),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_beat_valid_i(rd_beat_valid_i),
      .rd_beat_i      (rd_beat_i),
      .outstanding_o  (outstanding)
  );

  // LANDING BUFFER
  // Beats that come back after a flush belong to an abandoned pass and are
  // only counted off.
  logic head_valid, head_bad, head_bus_error, head_last, pop;
  logic [FIELD_BITS-1:0] head_data;
  logic [INDEX_WIDTH-1:0] land_bad_index, take_index;
  logic take, ecc_lost, ecc_corrected, reading, land_busy;

  gv_ntt_fetch_land #(
      .FIELD_BITS(FIELD_BITS)
  ) u_land (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .count_i         (cfg_i.count),
      .flush_i         (flush_i),
      .drain_enable_i  ((active_q && !halt) || sift),
      .alloc_valid_i   (alloc_valid),
      .alloc_ready_o   (alloc_ready),
      .alloc_beats_i   (alloc_beats),
      .alloc_index_i   (alloc_index),
      .beat_valid_i    (rd_beat_valid_i && active_q && !flush_i),
      .beat_i          (rd_beat_i),
      .head_valid_o    (head_valid),
      .head_data_o     (head_data),
      .head_bad_o      (head_bad),
      .head_bus_error_o(head_bus_error),
      .head_last_o     (head_last),
      .pop_i           (pop),
      .found_o         (found),
      .bad_index_o     (land_bad_index),
      .take_o          (take),
      .take_index_o    (take_index),
      .ecc_lost_o      (ecc_lost),
      .ecc_corrected_o (ecc_corrected),
      .reading_o       (reading),
      .busy_o          (land_busy)
  );

  // ADMISSION
  // The store's room decides each admission, and the admitted slot appears
  // on the output one cycle later. The bad element needs no room, because
  // it is refused.
  logic done_q, bad_q, bad_bus_error_q;
  logic [INDEX_WIDTH-1:0] bad_index_q;
  logic open, admit_element, admit_empty, refuse, discard;

  assign open = active_q && !halt && !bad_q;
  assign admit_element = open && !done_q && head_valid && !head_bad && room_i;
  assign refuse = (open || sift) && head_valid && head_bad;
  assign admit_empty = open && done_q && room_i && !all_in_i;
  assign pop = admit_element || refuse || discard;

  // DRAIN CHECK
  // A stop that leads to a retry still drains the landed elements in read
  // order and drops them, so a bad one that lands in the drain is refused
  // and ends the job. The controller holds the flush until this is over.
  assign sift = active_q && halt && drain_check_i && !bad_q;
  assign discard = sift && head_valid && !head_bad;
  assign drain_busy_o = sift && ((outstanding != '0) || land_busy);

  logic out_valid_q, out_empty_q;
  logic [FIELD_BITS-1:0] out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_empty_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
      out_empty_q <= 1'b0;
    end else begin
      out_valid_q <= admit_element || admit_empty;
      out_empty_q <= admit_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_element) begin
      out_data_q <= head_data;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_empty_o = out_empty_q;
  assign out_data_o  = out_data_q;

  // PASS RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      bad_q <= 1'b0;
      bad_bus_error_q <= 1'b0;
      bad_index_q <= '0;
    end else if (flush_i || start_i) begin
      done_q <= 1'b0;
      bad_q <= 1'b0;
      bad_bus_error_q <= 1'b0;
      bad_index_q <= '0;
    end else begin
      if (admit_element && head_last) begin
        done_q <= 1'b1;
      end
      if (refuse) begin
        bad_q <= 1'b1;
        bad_bus_error_q <= head_bus_error;
        bad_index_q <= land_bad_index;
      end
    end
  end

  assign done_o = done_q;
  assign bad_o = bad_q;
  assign bad_reason_o = !bad_q ? NRSN_NONE : bad_bus_error_q ? NRSN_BUS_ERROR : NRSN_RANGE;
  assign bad_index_o = bad_index_q;

  // ERRORS
  // A word decoded while the pass is stopping belongs to an element that is
  // never admitted, so neither its loss nor its correction is reported.
  logic ecc_lost_q, ecc_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_lost_q <= 1'b0;
      ecc_corrected_q <= 1'b0;
    end else begin
      ecc_lost_q <= ecc_lost && !halt && !flush_i;
      ecc_corrected_q <= ecc_corrected && !halt && !flush_i;
    end
  end

  always_comb begin
    err_o = '0;
    err_o.ecc = ecc_lost_q;
  end

  assign ecc_corrected_o = ecc_corrected_q;

  // IDLE
  assign idle_o = !active_q && (outstanding == '0) && !reading && !out_valid_q;

  // ASSERTIONS
  `GV_ASSERT(fetch_start_idle, start_i |-> idle_o)
  `GV_ASSERT(fetch_admit_room, (admit_element || admit_empty) |-> room_i)
  `GV_ASSERT(fetch_no_admit_stopped, halt |=> !out_valid_o)
  `GV_ASSERT(fetch_no_admit_after_bad, bad_q |-> !(admit_element || admit_empty))
  `GV_ASSERT(fetch_drain_only_checked, (halt && !drain_check_i) |-> !pop)
  `GV_ASSERT(fetch_empty_after_done, admit_empty |-> done_q && !bad_q)
  `GV_ASSERT(fetch_no_element_after_done, done_q |-> !admit_element)
  `GV_ASSERT(fetch_done_or_bad, !(done_q && bad_q))
  `GV_ASSERT(fetch_bad_held, (bad_q && !start_i && !flush_i) |=> bad_q)
  `GV_ASSERT(fetch_bad_index_stable, (bad_q && !start_i && !flush_i) |=> $stable(bad_index_q))
  `GV_ASSERT(fetch_bad_reason_stable, (bad_q && !start_i && !flush_i) |=> $stable(bad_reason_o))
  `GV_ASSERT(fetch_done_held, (done_q && !start_i && !flush_i) |=> done_q)
  `GV_ASSERT(fetch_outstanding_bound, int'(outstanding) <= LANDING_BURSTS)
  `GV_ASSERT(fetch_idle_quiet, idle_o |-> !rd_req_valid_o)
  `GV_ASSERT_KNOWN(fetch_out_valid_known, out_valid_o)
  `GV_ASSERT_KNOWN(fetch_result_known, {done_o, bad_o, bad_reason_o, bad_index_o, idle_o, err_o})
  `GV_ASSERT_KNOWN(fetch_control_known, {start_i, flush_i, stop_i, drain_check_i, room_i, all_in_i})
  `GV_ASSERT(fetch_out_data_known, (out_valid_o && !out_empty_o) |-> !$isunknown(out_data_o))

`ifdef GV_ASSERT_ON
  // READ ORDER
  // The source index of every element the drain takes is recomputed here
  // from its position in the pass, independently of the burst sequencer's
  // running sums.
  logic [COUNT_WIDTH-1:0] position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (flush_i || start_i) begin
      position_q <= '0;
    end else if (take) begin
      position_q <= position_q + 1'b1;
    end
  end

  function automatic longint source_index(input longint position, input longint transpose,
                                          input longint log_x, input longint log_y);
    longint log_cols, log_rows, column, row, tile_column, band;
    if (transpose == 0) return position;
    log_cols = (log_y < 4) ? log_y : 4;
    log_rows = (log_x < 4) ? log_x : 4;
    column = position & ((64'd1 << log_cols) - 1);
    row = (position >> log_cols) & ((64'd1 << log_rows) - 1);
    tile_column = (position >> (log_cols + log_rows)) & ((64'd1 << (log_y - log_cols)) - 1);
    band = position >> (log_rows + log_y);
    return (band << (log_rows + log_y)) | (row << log_y) | (tile_column << log_cols) | column;
  endfunction

  longint expected_index;

  assign expected_index = source_index(
      longint'(position_q), longint'(cfg_i.transpose), longint'(cfg_i.log_x), longint'(cfg_i.log_y)
  );

  `GV_ASSERT(fetch_read_order, take |-> (longint'(take_index) == expected_index))
  `GV_ASSERT(fetch_take_in_pass, take |-> (position_q < cfg_i.count))
`endif

endmodule
