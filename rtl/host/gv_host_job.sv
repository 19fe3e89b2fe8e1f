// Job controller for the descriptor ring.
module gv_host_job
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int SCALAR_BITS = 255,
    parameter int WINDOW_BITS = 13,
    parameter int OUTSTANDING_BITS = 7,
    localparam int RING_BITS = 16,
    localparam int RECORD_BITS = RECORD_BYTES * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // REGISTERS
    input  logic                     enable_i,
    input  logic                     abort_i,
    input  logic                     halted_i,
    input  logic [AXI_ADDR_BITS-1:0] dring_base_i,
    input  logic [AXI_ADDR_BITS-1:0] cring_base_i,
    input  logic [    RING_BITS-1:0] ring_mask_i,
    input  logic [    RING_BITS-1:0] ring_tail_i,
    output logic [    RING_BITS-1:0] ring_head_o,
    output logic                     busy_o,
    output logic                     done_ok_o,
    output logic                     done_error_o,
    output logic                     werr_o,
    output logic                     pfault_o,
    output logic                     retry_o,
    output logic                     timeout_o,

    // PASS CONTROL
    output logic             pass_start_o,
    output pass_cfg_t        pass_cfg_o,
    output logic             flush_o,
    input  logic             units_idle_i,
    input  logic      [31:0] pass_timeout_i,
    input  logic             progress_i,
    input  logic             total_changed_i,
    input  logic             unit_fail_i,

    // DESCRIPTOR READS
    output logic     desc_req_valid_o,
    input  logic     desc_req_ready_i,
    output rd_req_t  desc_req_o,
    input  logic     desc_beat_valid_i,
    input  rd_beat_t desc_beat_i,

    // INGEST READ DRAIN
    output logic                        ing_block_o,
    input  logic [OUTSTANDING_BITS-1:0] ing_outstanding_i,

    // BAD INPUT
    input logic                     bad_valid_i,
    input reason_e                  bad_reason_i,
    input logic    [INDEX_BITS-1:0] bad_index_i,

    // WINDOW RESULTS
    input logic                         win_done_i,
    input win_status_e                  win_status_i,
    input logic        [FIELD_BITS-1:0] result_x_i,
    input logic        [FIELD_BITS-1:0] result_y_i,
    input logic                         result_inf_i,

    // COMPLETION RECORD
    output logic                          record_valid_o,
    input  logic                          record_ready_i,
    output logic      [AXI_ADDR_BITS-1:0] record_addr_o,
    output logic      [  RECORD_BITS-1:0] record_data_o,
    input  logic                          record_done_i,
    input  axi_resp_e                     record_resp_i
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int CB = container_bits(FIELD_BITS);
  localparam int NW = num_windows(SCALAR_BITS, WINDOW_BITS);
  localparam int RETRY_BITS = 8;

  // RECORD LAYOUT (bit offsets)
  localparam int REC_STATUS = 0;
  localparam int REC_REASON = 4;
  localparam int REC_INDEX = 32;
  localparam int REC_TAG = 64;
  localparam int REC_RETRIES = 128;
  localparam int REC_RESULT = 256;

  typedef struct packed {
    logic [255:0] reserved;
    logic [63:0]  tag;
    logic [15:0]  flags;
    logic [7:0]   window_count;
    logic [7:0]   first_window;
    logic [31:0]  count;
    logic [63:0]  scalar_base;
    logic [63:0]  point_base;
  } desc_t;

  typedef enum logic [3:0] {
    JOB_IDLE,
    JOB_DESC_ADDR,
    JOB_DESC_REQ,
    JOB_DESC_BEATS,
    JOB_DESC_CHECK,
    JOB_DESC_DECIDE,
    JOB_PASS_WAIT,
    JOB_PASS_RUN,
    JOB_DRAIN,
    JOB_FLUSH,
    JOB_RECORD_REQ,
    JOB_RECORD_WAIT
  } job_state_e;

  job_state_e state_q;
  desc_t desc_q;

  // RING STATE
  logic [RING_BITS-1:0] head_q, active_mask_q;
  logic [AXI_ADDR_BITS-1:0] active_dring_q, active_cring_q;
  logic [AXI_ADDR_BITS-1:0] desc_addr_q, record_addr_q;

  // DESCRIPTOR CHECKS
  logic desc_error_q, count_bad_q, align_bad_q, window_bad_q, reserved_bad_q, count_zero_q;
  logic [WINDOW_IDX_BITS-1:0] top_window_q, first_window;
  logic [8:0] window_end;
  logic [7:0] top_window;

  assign first_window = desc_q.first_window[WINDOW_IDX_BITS-1:0];
  assign window_end   = {1'b0, desc_q.first_window} + {1'b0, desc_q.window_count};
  assign top_window   = (desc_q.window_count == '0) ? 8'(NW - 1) : window_end[7:0] - 1'b1;

  // WINDOW LOOP
  logic [WINDOW_IDX_BITS-1:0] window_q, window_next;
  logic check_curve_q, total_init_q, convert_q, retry_q, restore_q;
  logic [RETRY_BITS-1:0] retries_q;
  logic abort_q, pass_start_q, flush_q;
  logic rerun_q, run_stop_q;  // stop that returns to PASS_WAIT for a retry
  logic preflush_q, unclean_q;  // flush before the first pass, left busy by a flush time-out

  assign window_next = window_q - 1'b1;

  // JOB OUTCOME
  job_status_e status_q;
  reason_e reason_q;
  logic [INDEX_BITS-1:0] index_q;
  logic done_ok_q, done_error_q, werr_q, pfault_q, retry_evt_q, timeout_evt_q;
  logic [FE-1:0] result_x_q, result_y_q;
  logic result_inf_q;

  // PASS TIME-OUT
  // The count restarts on every move between PASS_WAIT, PASS_RUN and FLUSH,
  // and the first cycle in the new state never times out, so that a count
  // left from the other state cannot end it. A flush counts every cycle,
  // because products still leave the multiplier while it runs.
  job_state_e stall_state_q;
  logic [31:0] stall_q;
  logic stalling, timeout_fire;

  assign stalling = (state_q inside {JOB_PASS_WAIT, JOB_PASS_RUN, JOB_FLUSH}) &&
      (state_q == stall_state_q);
  assign timeout_fire = stalling && (pass_timeout_i != '0) && (stall_q >= pass_timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
      stall_state_q <= JOB_IDLE;
    end else begin
      stall_state_q <= state_q;
      if (!stalling || (progress_i && (state_q != JOB_FLUSH))) stall_q <= '0;
      else if (stall_q != '1) stall_q <= stall_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= JOB_IDLE;
      head_q <= '0;
      active_mask_q <= '0;
      active_dring_q <= '0;
      active_cring_q <= '0;
      desc_addr_q <= '0;
      record_addr_q <= '0;
      desc_error_q <= 1'b0;
      count_bad_q <= 1'b0;
      align_bad_q <= 1'b0;
      window_bad_q <= 1'b0;
      reserved_bad_q <= 1'b0;
      count_zero_q <= 1'b0;
      top_window_q <= '0;
      window_q <= '0;
      check_curve_q <= 1'b0;
      total_init_q <= 1'b0;
      convert_q <= 1'b0;
      retry_q <= 1'b0;
      restore_q <= 1'b0;
      retries_q <= '0;
      abort_q <= 1'b0;
      pass_start_q <= 1'b0;
      flush_q <= 1'b0;
      rerun_q <= 1'b0;
      run_stop_q <= 1'b0;
      preflush_q <= 1'b0;
      unclean_q <= 1'b0;
      status_q <= ST_OK;
      reason_q <= RSN_NONE;
      index_q <= '0;
      done_ok_q <= 1'b0;
      done_error_q <= 1'b0;
      werr_q <= 1'b0;
      pfault_q <= 1'b0;
      retry_evt_q <= 1'b0;
      timeout_evt_q <= 1'b0;
    end else begin
      pass_start_q <= 1'b0;
      done_ok_q <= 1'b0;
      done_error_q <= 1'b0;
      werr_q <= 1'b0;
      pfault_q <= 1'b0;
      retry_evt_q <= 1'b0;
      timeout_evt_q <= 1'b0;

      // An abort is held for the job that is running when it is written.
      if (abort_i) abort_q <= 1'b1;

      unique case (state_q)
        // RING FETCH
        JOB_IDLE: begin
          abort_q <= 1'b0;
          active_mask_q <= ring_mask_i;
          active_dring_q <= dring_base_i;
          active_cring_q <= cring_base_i;
          head_q <= head_q & ring_mask_i;
          // The halt reaches halted_i a cycle after the job ends, so the job's
          // own fault pulses also hold the fetch.
          if (enable_i && !halted_i && !pfault_q && !werr_q &&
              ((head_q & ring_mask_i) != (ring_tail_i & ring_mask_i))) begin
            state_q <= JOB_DESC_ADDR;
          end
        end

        JOB_DESC_ADDR: begin
          desc_addr_q <= active_dring_q + (AXI_ADDR_BITS'(head_q) << $clog2(DESC_BYTES));
          record_addr_q <= active_cring_q + (AXI_ADDR_BITS'(head_q) << $clog2(RECORD_BYTES));
          desc_error_q <= 1'b0;
          retries_q <= '0;
          status_q <= ST_OK;
          reason_q <= RSN_NONE;
          index_q <= '0;
          state_q <= JOB_DESC_REQ;
        end

        JOB_DESC_REQ: begin
          if (desc_req_ready_i) state_q <= JOB_DESC_BEATS;
        end

        JOB_DESC_BEATS: begin
          if (desc_beat_valid_i) begin
            if (desc_beat_i.resp inside {RESP_SLVERR, RESP_DECERR}) desc_error_q <= 1'b1;
            if (desc_beat_i.last) state_q <= JOB_DESC_CHECK;
          end
        end

        // DESCRIPTOR CHECKS
        JOB_DESC_CHECK: begin
          count_bad_q <= desc_q.count > 32'(MAX_COUNT);
          align_bad_q <= (desc_q.point_base[ARRAY_ALIGN_BITS-1:0] != '0) ||
              (desc_q.scalar_base[ARRAY_ALIGN_BITS-1:0] != '0);
          window_bad_q <= (desc_q.first_window >= 8'(NW)) || (window_end > 9'(NW));
          reserved_bad_q <= (desc_q.flags != '0) || (desc_q.reserved != '0);
          count_zero_q <= desc_q.count == '0;
          top_window_q <= top_window[WINDOW_IDX_BITS-1:0];
          state_q <= JOB_DESC_DECIDE;
        end

        JOB_DESC_DECIDE: begin
          window_q <= top_window_q;
          check_curve_q <= 1'b1;
          total_init_q <= 1'b1;
          convert_q <= (top_window_q == first_window);
          retry_q <= 1'b0;
          restore_q <= 1'b0;
          rerun_q <= 1'b0;
          preflush_q <= 1'b0;
          if (desc_error_q) begin
            status_q <= ST_DESC_ERROR;
            state_q  <= JOB_RECORD_REQ;
          end else if (count_bad_q) begin
            status_q <= ST_BAD_DESC;
            reason_q <= RSN_DESC_COUNT;
            state_q  <= JOB_RECORD_REQ;
          end else if (align_bad_q) begin
            status_q <= ST_BAD_DESC;
            reason_q <= RSN_DESC_ALIGN;
            state_q  <= JOB_RECORD_REQ;
          end else if (window_bad_q) begin
            status_q <= ST_BAD_DESC;
            reason_q <= RSN_DESC_WINDOW;
            state_q  <= JOB_RECORD_REQ;
          end else if (reserved_bad_q) begin
            status_q <= ST_BAD_DESC;
            reason_q <= RSN_DESC_RSVD;
            state_q  <= JOB_RECORD_REQ;
          end else if (count_zero_q) begin
            state_q <= JOB_RECORD_REQ;
          end else if (abort_q) begin
            status_q <= ST_ABORTED;
            state_q  <= JOB_DRAIN;
          end else if (unclean_q) begin
            preflush_q <= 1'b1;
            state_q <= JOB_DRAIN;
          end else begin
            state_q <= JOB_PASS_WAIT;
          end
        end

        // WINDOW LOOP
        JOB_PASS_WAIT: begin
          if (bad_valid_i) begin
            status_q <= ST_BAD_INPUT;
            reason_q <= bad_reason_i;
            index_q  <= bad_index_i;
            state_q  <= JOB_DRAIN;
          end else if (timeout_fire && retry_q && !units_idle_i) begin
            timeout_evt_q <= 1'b1;
            status_q <= ST_PERM_FAULT;
            state_q <= JOB_DRAIN;
          end else if (abort_q) begin
            status_q <= ST_ABORTED;
            state_q  <= JOB_DRAIN;
          end else if (units_idle_i) begin
            pass_start_q <= 1'b1;
            state_q <= JOB_PASS_RUN;
          end else if (timeout_fire) begin
            timeout_evt_q <= 1'b1;
            rerun_q <= 1'b1;
            run_stop_q <= 1'b0;
            retries_q <= retries_q + 1'b1;
            retry_evt_q <= 1'b1;
            state_q <= JOB_DRAIN;
          end
        end

        JOB_PASS_RUN: begin
          if (bad_valid_i) begin
            status_q <= ST_BAD_INPUT;
            reason_q <= bad_reason_i;
            index_q  <= bad_index_i;
            state_q  <= JOB_DRAIN;
          end else if (win_done_i) begin
            unique case (win_status_i)
              WIN_OK: begin
                if (convert_q) begin
                  state_q <= JOB_RECORD_REQ;
                end else begin
                  window_q <= window_next;
                  convert_q <= (window_next == first_window);
                  check_curve_q <= 1'b0;
                  total_init_q <= 1'b0;
                  retry_q <= 1'b0;
                  restore_q <= 1'b0;
                  state_q <= JOB_PASS_WAIT;
                end
              end
              WIN_FAILED: begin
                if (retry_q) begin
                  status_q <= ST_PERM_FAULT;
                  state_q  <= JOB_DRAIN;
                end else begin
                  // A retried first pass checks the curve again, because a
                  // landing parity error leaves later elements unchecked.
                  // The units are flushed before the retry, because a result
                  // sent to the wrong slot context leaves the adder's free
                  // list wrong even when the pass ends.
                  retry_q <= 1'b1;
                  restore_q <= 1'b1;
                  retries_q <= retries_q + 1'b1;
                  retry_evt_q <= 1'b1;
                  rerun_q <= 1'b1;
                  run_stop_q <= 1'b0;
                  state_q <= JOB_DRAIN;
                end
              end
              default: begin
                status_q <= ST_PERM_FAULT;
                state_q  <= JOB_DRAIN;
              end
            endcase
          end else if (unit_fail_i) begin
            // A wrong handle, batch or slot can keep the pass from ending, so
            // a failure seen by a unit stops it at once.
            state_q <= JOB_DRAIN;
            if (retry_q) begin
              status_q <= ST_PERM_FAULT;
            end else begin
              rerun_q <= 1'b1;
              run_stop_q <= 1'b1;
              retries_q <= retries_q + 1'b1;
              retry_evt_q <= 1'b1;
            end
          end else if (timeout_fire && retry_q) begin
            timeout_evt_q <= 1'b1;
            status_q <= ST_PERM_FAULT;
            state_q <= JOB_DRAIN;
          end else if (abort_q) begin
            status_q <= ST_ABORTED;
            state_q  <= JOB_DRAIN;
          end else if (timeout_fire) begin
            timeout_evt_q <= 1'b1;
            rerun_q <= 1'b1;
            run_stop_q <= 1'b1;
            retries_q <= retries_q + 1'b1;
            retry_evt_q <= 1'b1;
            state_q <= JOB_DRAIN;
          end
        end

        // STOP
        JOB_DRAIN: begin
          if (ing_outstanding_i == '0) begin
            flush_q <= 1'b1;
            state_q <= JOB_FLUSH;
          end
        end

        // The reduction holds total_changed_i through the flush. A pass
        // stopped after it had begun to change the total reruns from the
        // checkpoint, and one stopped before that keeps the total it started
        // with.
        JOB_FLUSH: begin
          if (units_idle_i) begin
            flush_q   <= 1'b0;
            unclean_q <= 1'b0;
            if (rerun_q) begin
              rerun_q   <= 1'b0;
              retry_q   <= 1'b1;
              restore_q <= restore_q || (run_stop_q && total_changed_i);
              state_q   <= JOB_PASS_WAIT;
            end else if (preflush_q) begin
              preflush_q <= 1'b0;
              state_q <= JOB_PASS_WAIT;
            end else begin
              state_q <= JOB_RECORD_REQ;
            end
          end else if (timeout_fire) begin
            // The units keep their state, so the next job flushes again
            // before its first pass.
            flush_q <= 1'b0;
            unclean_q <= 1'b1;
            rerun_q <= 1'b0;
            preflush_q <= 1'b0;
            timeout_evt_q <= 1'b1;
            status_q <= ST_PERM_FAULT;
            state_q <= JOB_RECORD_REQ;
          end
        end

        // COMPLETION RECORD
        JOB_RECORD_REQ: begin
          if (record_ready_i) state_q <= JOB_RECORD_WAIT;
        end

        JOB_RECORD_WAIT: begin
          if (record_done_i) begin
            if (record_resp_i inside {RESP_SLVERR, RESP_DECERR}) begin
              werr_q <= 1'b1;
            end else begin
              head_q <= (head_q + 1'b1) & active_mask_q;
              done_ok_q <= (status_q == ST_OK);
              done_error_q <= (status_q != ST_OK);
            end
            pfault_q <= (status_q == ST_PERM_FAULT);
            state_q  <= JOB_IDLE;
          end
        end

        default: state_q <= JOB_IDLE;
      endcase
    end
  end

  // DESCRIPTOR AND RESULT DATA
  always_ff @(posedge clk_i) begin
    if (state_q == JOB_DESC_BEATS && desc_beat_valid_i) begin
      desc_q <= {desc_beat_i.data, desc_q[$bits(desc_t)-1:AXI_DATA_BITS]};
    end

    // Every job starts from the identity, so a count of zero needs no pass.
    if (state_q == JOB_DESC_DECIDE) begin
      result_x_q   <= '0;
      result_y_q   <= '0;
      result_inf_q <= 1'b1;
    end else if (state_q == JOB_PASS_RUN && win_done_i && convert_q) begin
      result_x_q   <= result_inf_i ? '0 : result_x_i;
      result_y_q   <= result_inf_i ? '0 : result_y_i;
      result_inf_q <= result_inf_i;
    end
  end

  // RECORD BUILD
  logic [RECORD_BITS-1:0] record;

  always_comb begin
    record = '0;
    record[REC_STATUS+:4] = status_q;
    record[REC_REASON+:4] = reason_q;
    record[REC_INDEX+:INDEX_BITS] = index_q;
    if (status_q != ST_DESC_ERROR) record[REC_TAG+:TAG_BITS] = desc_q.tag;
    record[REC_RETRIES+:RETRY_BITS] = retries_q;
    if (status_q == ST_OK) begin
      record[REC_RESULT+:FE] = result_x_q;
      record[REC_RESULT+CB-2] = result_inf_q;
      record[REC_RESULT+CB+:FE] = result_y_q;
    end
  end

  assign record_valid_o = (state_q == JOB_RECORD_REQ);
  assign record_addr_o = record_addr_q;
  assign record_data_o = record;

  // OUTPUTS
  assign desc_req_valid_o = (state_q == JOB_DESC_REQ);
  assign desc_req_o.id = ID_DESC;
  assign desc_req_o.addr = desc_addr_q;
  assign desc_req_o.len = AXI_LEN_BITS'(DESC_BEATS - 1);

  assign ing_block_o = (state_q != JOB_PASS_RUN);

  assign pass_start_o = pass_start_q;
  assign flush_o = flush_q;
  assign pass_cfg_o.point_base = desc_q.point_base;
  assign pass_cfg_o.scalar_base = desc_q.scalar_base;
  assign pass_cfg_o.count = desc_q.count[COUNT_BITS-1:0];
  assign pass_cfg_o.window = window_q;
  assign pass_cfg_o.check_curve = check_curve_q;
  assign pass_cfg_o.total_init = total_init_q;
  assign pass_cfg_o.convert = convert_q;
  assign pass_cfg_o.retry = retry_q;
  assign pass_cfg_o.restore = restore_q;

  assign ring_head_o = head_q;
  assign busy_o = (state_q != JOB_IDLE);
  assign done_ok_o = done_ok_q;
  assign done_error_o = done_error_q;
  assign werr_o = werr_q;
  assign pfault_o = pfault_q;
  assign retry_o = retry_evt_q;
  assign timeout_o = timeout_evt_q;

  // UNUSED FIELDS
  logic unused_beat;
  assign unused_beat = ^{desc_beat_i.id, desc_q.first_window[7], top_window[7]};

  // ASSERTIONS

  `GV_ASSERT_HANDSHAKE(desc_req, desc_req_valid_o, desc_req_ready_i, desc_req_o)
  `GV_ASSERT_HANDSHAKE(record_req, record_valid_o, record_ready_i, record_addr_o)
  `GV_ASSERT(pass_start_when_idle, pass_start_o |-> units_idle_i)
  `GV_ASSERT(pass_cfg_stable, (state_q == JOB_PASS_RUN) |-> $stable(pass_cfg_o))
  `GV_ASSERT(flush_after_drain, flush_o |-> (ing_outstanding_i == '0))
  `GV_ASSERT(no_read_in_stop, (state_q inside {JOB_DRAIN, JOB_FLUSH}) |-> ing_block_o)
  `GV_ASSERT(desc_beat_expected, desc_beat_valid_i |-> (state_q == JOB_DESC_BEATS))
  `GV_ASSERT(record_done_expected, record_done_i |-> (state_q == JOB_RECORD_WAIT))
  `GV_ASSERT(win_done_in_pass, win_done_i |-> (state_q inside {JOB_PASS_RUN, JOB_DRAIN, JOB_FLUSH}))
  `GV_ASSERT(
      window_in_range,
      (state_q == JOB_PASS_RUN) |-> ((window_q < WINDOW_IDX_BITS'(NW)) && (window_q >= first_window)))
  `GV_ASSERT(head_in_ring, busy_o |-> ((head_q & ~active_mask_q) == '0))
  `GV_ASSERT(timeout_in_pass,
             timeout_o |-> (stall_state_q inside {JOB_PASS_WAIT, JOB_PASS_RUN, JOB_FLUSH}))
  `GV_ASSERT(timeout_off_at_zero, (pass_timeout_i == '0) |-> !timeout_fire)
  `GV_ASSERT(rerun_in_stop, rerun_q |-> (state_q inside {JOB_DRAIN, JOB_FLUSH}))
  `GV_ASSERT(rerun_ok, rerun_q |-> (status_q == ST_OK))
  `GV_ASSERT(rerun_after_failure, $rose(rerun_q) |-> (retry_q || timeout_o || $past(unit_fail_i)))
  `GV_ASSERT(rerun_once, $rose(rerun_q) |-> !$past(retry_q))
  `GV_ASSERT(preflush_alone, preflush_q |-> (!rerun_q && (state_q inside {JOB_DRAIN, JOB_FLUSH})))
  `GV_ASSERT(
      rerun_returns,
      (rerun_q && (state_q == JOB_FLUSH) && units_idle_i) |=> ((state_q == JOB_PASS_WAIT) && retry_q))
  `GV_ASSERT(restore_only_with_retry, pass_cfg_o.restore |-> pass_cfg_o.retry)
  `GV_ASSERT_KNOWN(state_known, state_q)

`ifdef GV_ASSERT_ON
  // Stops that end the job
  logic flush_timed_out, retry_stopped;

  assign flush_timed_out = (state_q == JOB_FLUSH) && !units_idle_i && timeout_fire;
  assign retry_stopped = (state_q == JOB_PASS_RUN) && retry_q && !bad_valid_i && !win_done_i &&
      (unit_fail_i || timeout_fire);

  `GV_ASSERT(flush_timeout_faults,
             flush_timed_out |=> ((state_q == JOB_RECORD_REQ) && (status_q == ST_PERM_FAULT)))
  `GV_ASSERT(retry_stop_faults, retry_stopped |=> (status_q == ST_PERM_FAULT))
`endif

endmodule
