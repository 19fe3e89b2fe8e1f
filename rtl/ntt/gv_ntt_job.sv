// Job controller of the NTT engine: ring, setup, passes, stops and records.
module gv_ntt_job
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS = 255,
    parameter int SUB_LOG_MAX = 12,
    parameter int OUTSTANDING_BITS = 5,
    localparam int RING_BITS = 16,
    localparam int RECORD_BITS = NTT_RECORD_BEATS * AXI_DATA_BITS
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
    output logic                     rtimeout_o,
    output logic                     pass_o,
    input  logic [             31:0] pass_timeout_i,

    // DESCRIPTOR READS
    output logic     desc_req_valid_o,
    input  logic     desc_req_ready_i,
    output rd_req_t  desc_req_o,
    input  logic     desc_beat_valid_i,
    input  rd_beat_t desc_beat_i,

    // DATA READS
    output logic                        ing_block_o,
    input  logic [OUTSTANDING_BITS-1:0] ing_outstanding_i,

    // PASS CONTROL
    output logic                  pass_start_o,
    output gv_ntt_pkg::pass_cfg_t pass_cfg_o,
    output logic                  flush_o,
    output logic                  stop_o,
    output logic                  drain_check_o,    // the stopped pass checks what lands
    output logic                  pass_active_o,
    output logic                  store_channel_o,  // the store may own the write channel
    input  logic                  record_channel_i, // the record writer owns it

    // UNIT STATUS, REGISTERED
    input logic                                     units_idle_i,
    input logic                                     progress_i,
    input logic                                     ring_progress_i,  // descriptor or record
    input logic                                     fetch_done_i,
    input logic                                     xpose_done_i,
    input logic                                     check_done_i,
    input logic                                     store_written_i,
    input logic                                     store_werr_i,
    input logic                                     write_quiet_i,
    input logic                                     drain_busy_i,
    input logic                                     bad_i,
    input ntt_reason_e                              bad_reason_i,
    input logic        [gv_ntt_pkg::INDEX_BITS-1:0] bad_index_i,
    input pass_err_t                                unit_err_i,

    // SETUP
    output logic                  prepare_o,
    output logic [  LOG_BITS-1:0] log_n_o,
    output logic                  inverse_o,
    output logic                  coset_o,
    output logic [FIELD_BITS-1:0] shift_o,
    output logic [FIELD_BITS-1:0] shift_inv_o,
    output logic                  rebuild_o,
    output logic                  setup_abort_o,
    input  logic                  shift_done_i,
    input  logic                  shift_ok_i,
    input  logic                  setup_ready_i,
    input  logic                  tables_ready_i,
    input  logic                  setup_fault_i,
    output logic                  fault_hold_o,    // PERM_FAULT ended the job, flag not yet set

    // COMPLETION RECORD
    output logic                          record_valid_o,
    input  logic                          record_ready_i,
    output logic      [AXI_ADDR_BITS-1:0] record_addr_o,
    output logic      [  RECORD_BITS-1:0] record_data_o,
    input  logic                          record_done_i,
    input  axi_resp_e                     record_resp_i
);

  `include "gv_assert.svh"

  // Setup and the units see a request one or more cycles after it is made,
  // so their level outputs are read only this many cycles after it.
  localparam int SETTLE = 4;

  typedef enum logic [4:0] {
    J_IDLE,
    J_ADDR_LOW,
    J_ADDR_HIGH,
    J_DESC_REQ,
    J_DESC_BEATS,
    J_CHECK,
    J_SHIFT_WAIT,
    J_SETUP_WAIT,
    J_ARM,
    J_RUN,
    J_STOP,
    J_FLUSH,
    J_REBUILD,
    J_RECORD_REQ,
    J_RECORD_WAIT
  } job_state_e;

  // What follows the flush of a pass
  typedef enum logic [1:0] {
    AFTER_END,    // write the record
    AFTER_NEXT,   // start the next pass
    AFTER_RETRY,  // rebuild the tables and run the pass again
    AFTER_CLEAN   // flush left over from a hung job, then the first pass
  } after_e;

  job_state_e state_q, last_state_q;
  logic moved;

  assign moved = (state_q != last_state_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_state_q <= J_IDLE;
    else last_state_q <= state_q;
  end

  // DESCRIPTOR
  logic check_start_q, check_done, check_busy;
  ntt_reason_e check_reason;
  logic [AXI_ADDR_BITS-1:0] src, dst, scratch;
  logic [LOG_BITS-1:0] log_n;
  logic inverse, coset, six_step;
  logic [gv_ntt_pkg::COUNT_BITS-1:0] count;
  logic [63:0] tag;

  gv_ntt_desc #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .capture_i  (desc_beat_valid_i && (state_q == J_DESC_BEATS)),
      .beat_data_i(desc_beat_i.data),
      .start_i    (check_start_q),
      .busy_o     (check_busy),
      .done_o     (check_done),
      .reason_o   (check_reason),
      .src_o      (src),
      .dst_o      (dst),
      .scratch_o  (scratch),
      .log_n_o    (log_n),
      .inverse_o  (inverse),
      .coset_o    (coset),
      .six_step_o (six_step),
      .count_o    (count),
      .tag_o      (tag),
      .shift_o    (shift_o),
      .shift_inv_o(shift_inv_o)
  );

  // RING STATE
  logic ring_pending, ring_advance, desc_error_q;
  logic [AXI_ADDR_BITS-1:0] desc_addr, record_addr;
  logic [RECORD_BITS-1:0] record;

  // PASS STATE
  pass_id_e pass_q;
  gv_ntt_pkg::pass_cfg_t pass_cfg_q;
  logic retry_q, unclean_q, abort_q, fault_told_q;
  logic start_q, flush_q, stop_q, prepare_q, rebuild_q, setup_abort_q;
  after_e after_q;
  logic last_pass, pass_done;
  pass_id_e next_pass;
  ntt_reason_e err_reason;

  assign last_pass = !six_step || (pass_q == PASS_E);
  assign next_pass = pass_id_e'(pass_q + 1'b1);
  assign pass_done = fetch_done_i && store_written_i &&
      (pass_cfg_q.transpose ? xpose_done_i : check_done_i);

  gv_ntt_job_plan #(
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_plan (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .load_i   (state_q == J_ARM),
      .pass_i   (pass_q),
      .src_i    (src),
      .dst_i    (dst),
      .scratch_i(scratch),
      .count_i  (count),
      .log_n_i  (log_n),
      .inverse_i(inverse),
      .coset_i  (coset),
      .cfg_o    (pass_cfg_q)
  );

  always_comb begin
    if (unit_err_i.ecc) err_reason = NRSN_ECC;
    else if (unit_err_i.scale) err_reason = NRSN_SCALE;
    else if (unit_err_i.sum) err_reason = NRSN_ELEMENT_SUM;
    else err_reason = NRSN_CHECKSUM;
  end

  // JOB OUTCOME
  ntt_status_e status_q;
  ntt_reason_e reason_q;
  pass_id_e fail_pass_q;
  logic [gv_ntt_pkg::INDEX_BITS-1:0] index_q;
  logic [RECORD_COUNT_BITS-1:0] retries_q, passes_q;
  logic done_ok_q, done_error_q, werr_q, pfault_q, retry_evt_q, timeout_evt_q, pass_evt_q;
  logic fetch_late, fault_drop_q, record_sent_q;

  gv_ntt_job_ring u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dring_base_i (dring_base_i),
      .cring_base_i (cring_base_i),
      .ring_mask_i  (ring_mask_i),
      .ring_tail_i  (ring_tail_i),
      .head_o       (ring_head_o),
      .pending_o    (ring_pending),
      .idle_i       (state_q == J_IDLE),
      .low_i        (state_q == J_ADDR_LOW),
      .high_i       (state_q == J_ADDR_HIGH),
      .advance_i    (ring_advance),
      .desc_addr_o  (desc_addr),
      .record_addr_o(record_addr),
      .status_i     (status_q),
      .reason_i     (reason_q),
      .pass_i       (fail_pass_q),
      .index_i      (index_q),
      .tag_i        (tag),
      .retries_i    (retries_q),
      .passes_i     (passes_q),
      .record_o     (record)
  );

  assign ring_advance = (state_q == J_RECORD_WAIT) && record_done_i &&
      !(record_resp_i inside {RESP_SLVERR, RESP_DECERR});

  // SETTLE AND TIME-OUT COUNTS
  // The descriptor fetch and the record write share the pass count, with
  // their own progress.
  logic settled, timeout_fire, pass_timed, fetch_wait, record_wait, ring_fire;

  assign pass_timed  = (state_q inside {J_RUN, J_STOP, J_FLUSH});
  assign fetch_wait  = (state_q inside {J_DESC_REQ, J_DESC_BEATS});
  assign record_wait = (state_q inside {J_RECORD_REQ, J_RECORD_WAIT});

  gv_ntt_job_timer #(
      .SETTLE(SETTLE)
  ) u_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .moved_i        (moved),
      .pass_timed_i   (pass_timed),
      .fetch_wait_i   (fetch_wait),
      .record_wait_i  (record_wait),
      .new_job_i      (state_q == J_ADDR_LOW),
      .progress_i     (progress_i),
      .ring_progress_i(ring_progress_i),
      .pass_timeout_i (pass_timeout_i),
      .settled_o      (settled),
      .fire_o         (timeout_fire),
      .ring_fire_o    (ring_fire),
      .fetch_late_o   (fetch_late)
  );

  // STOP EVENTS
  // Bad input and a write error end the job even while its pass drains for
  // a retry, so that no retry follows them. An abort held before either of
  // them fixes the outcome as ABORTED, and the fetch then checks no more.
  logic stop_end;

  assign drain_check_o = (state_q inside {J_STOP, J_FLUSH}) && (after_q == AFTER_RETRY) && !abort_q;
  assign stop_end = drain_check_o && (store_werr_i || bad_i);

  // TABLE FAULTS OUTSIDE A JOB
  // A job owns a table fault from the request of its tables to its record.
  // One seen while a descriptor is fetched or checked is reported at once,
  // and that descriptor is dropped and fetched again after the clear.
  logic fetching, outside_fault, fetch_dropped;

  assign fetching = (state_q inside {J_ADDR_LOW, J_ADDR_HIGH, J_DESC_REQ, J_DESC_BEATS, J_CHECK});
  assign outside_fault = setup_fault_i && !fault_told_q &&
      (fetching || (state_q inside {J_IDLE, J_RECORD_REQ, J_RECORD_WAIT}));
  assign fetch_dropped = fault_drop_q || (outside_fault && fetching);

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= J_IDLE;
      desc_error_q <= 1'b0;
      check_start_q <= 1'b0;
      pass_q <= PASS_ONE;
      retry_q <= 1'b0;
      unclean_q <= 1'b0;
      abort_q <= 1'b0;
      fault_told_q <= 1'b0;
      start_q <= 1'b0;
      flush_q <= 1'b0;
      stop_q <= 1'b0;
      prepare_q <= 1'b0;
      rebuild_q <= 1'b0;
      setup_abort_q <= 1'b0;
      after_q <= AFTER_END;
      status_q <= NST_OK;
      reason_q <= NRSN_NONE;
      fail_pass_q <= PASS_ONE;
      index_q <= '0;
      retries_q <= '0;
      passes_q <= '0;
      done_ok_q <= 1'b0;
      done_error_q <= 1'b0;
      werr_q <= 1'b0;
      pfault_q <= 1'b0;
      retry_evt_q <= 1'b0;
      timeout_evt_q <= 1'b0;
      pass_evt_q <= 1'b0;
      fault_drop_q <= 1'b0;
      record_sent_q <= 1'b0;
    end else begin
      check_start_q <= 1'b0;
      start_q <= 1'b0;
      prepare_q <= 1'b0;
      rebuild_q <= 1'b0;
      setup_abort_q <= 1'b0;
      done_ok_q <= 1'b0;
      done_error_q <= 1'b0;
      werr_q <= 1'b0;
      pfault_q <= 1'b0;
      retry_evt_q <= 1'b0;
      timeout_evt_q <= 1'b0;
      pass_evt_q <= 1'b0;

      if (ring_fire) timeout_evt_q <= 1'b1;

      // An abort is held for the job that is running when it is written.
      if (abort_i) abort_q <= 1'b1;
      // A held table fault is reported once, by a record or alone.
      if (!setup_fault_i) fault_told_q <= 1'b0;
      if (outside_fault) begin
        pfault_q <= 1'b1;
        fault_told_q <= 1'b1;
        if (fetching) fault_drop_q <= 1'b1;
      end

      if (stop_end) begin
        fail_pass_q <= pass_q;
        after_q <= AFTER_END;
        if (store_werr_i) begin
          status_q <= NST_WRITE_ERROR;
          reason_q <= NRSN_BUS_ERROR;
        end else begin
          status_q <= pass_cfg_q.first ? NST_BAD_INPUT : NST_BUFFER_ERROR;
          reason_q <= bad_reason_i;
          index_q  <= bad_index_i;
        end
      end

      unique case (state_q)
        // RING FETCH
        J_IDLE: begin
          abort_q <= 1'b0;
          fault_drop_q <= 1'b0;
          // The halt reaches halted_i a cycle after the job ends, so the
          // job's own fault pulses also hold the fetch.
          if (enable_i && !halted_i && !pfault_q && !werr_q && tables_ready_i &&
              !setup_fault_i && ring_pending) begin
            state_q <= J_ADDR_LOW;
          end
        end

        J_ADDR_LOW: begin
          desc_error_q <= 1'b0;
          retries_q <= '0;
          passes_q <= '0;
          status_q <= NST_OK;
          reason_q <= NRSN_NONE;
          fail_pass_q <= PASS_ONE;
          index_q <= '0;
          record_sent_q <= 1'b0;
          state_q <= J_ADDR_HIGH;
        end

        J_ADDR_HIGH: begin
          state_q <= J_DESC_REQ;
        end

        J_DESC_REQ: begin
          if (desc_req_ready_i) state_q <= J_DESC_BEATS;
        end

        J_DESC_BEATS: begin
          if (desc_beat_valid_i) begin
            if (desc_beat_i.resp inside {RESP_SLVERR, RESP_DECERR}) desc_error_q <= 1'b1;
            if (desc_beat_i.last) begin
              // A fetch that timed out or met a table fault is dropped and
              // fetched again once the host has cleared the halt.
              if (fetch_late || fetch_dropped) begin
                state_q <= J_IDLE;
              end else if (desc_error_q || (desc_beat_i.resp inside {RESP_SLVERR, RESP_DECERR})) begin
                status_q <= NST_DESC_ERROR;
                reason_q <= NRSN_BUS_ERROR;
                state_q  <= J_RECORD_REQ;
              end else begin
                check_start_q <= 1'b1;
                state_q <= J_CHECK;
              end
            end
          end
        end

        // DESCRIPTOR CHECKS AND SETUP
        // A refused descriptor is the job's own end, so an abort held during
        // the fetch and checks is dropped for it. The product check of a
        // coset job is one of those checks and is waited for.
        J_CHECK: begin
          if (check_done) begin
            if (fetch_dropped) begin
              state_q <= J_IDLE;
            end else if (check_reason != NRSN_NONE) begin
              status_q <= NST_BAD_DESC;
              reason_q <= check_reason;
              state_q  <= J_RECORD_REQ;
            end else if (abort_q && !coset) begin
              status_q <= NST_ABORTED;
              state_q  <= J_RECORD_REQ;
            end else begin
              prepare_q <= 1'b1;
              state_q   <= coset ? J_SHIFT_WAIT : J_SETUP_WAIT;
            end
          end
        end

        // Setup launches no build while its fault is held, so a fault
        // here would leave the product check unanswered.
        J_SHIFT_WAIT: begin
          if (settled && setup_fault_i && !shift_done_i) begin
            status_q <= NST_PERM_FAULT;
            reason_q <= NRSN_TABLE;
            fault_told_q <= 1'b1;
            state_q <= J_RECORD_REQ;
          end else if (shift_done_i) begin
            if (!shift_ok_i) begin
              status_q <= NST_BAD_DESC;
              reason_q <= NRSN_DESC_SHIFT;
              state_q  <= J_RECORD_REQ;
            end else if (abort_q) begin
              setup_abort_q <= 1'b1;
              status_q <= NST_ABORTED;
              state_q <= J_RECORD_REQ;
            end else begin
              state_q <= J_SETUP_WAIT;
            end
          end
        end

        J_SETUP_WAIT, J_REBUILD: begin
          if (settled && setup_fault_i) begin
            status_q <= NST_PERM_FAULT;
            reason_q <= NRSN_TABLE;
            fault_told_q <= 1'b1;
            fail_pass_q <= (state_q == J_REBUILD) ? pass_q : PASS_ONE;
            state_q <= J_RECORD_REQ;
          end else if (abort_q) begin
            setup_abort_q <= 1'b1;
            status_q <= NST_ABORTED;
            state_q <= J_RECORD_REQ;
          end else if (settled && setup_ready_i) begin
            if (state_q == J_SETUP_WAIT) begin
              pass_q  <= six_step ? PASS_A : PASS_ONE;
              retry_q <= 1'b0;
            end
            if ((state_q == J_SETUP_WAIT) && unclean_q) begin
              stop_q  <= 1'b1;
              after_q <= AFTER_CLEAN;
              state_q <= J_STOP;
            end else begin
              state_q <= J_ARM;
            end
          end
        end

        // PASSES
        // The flush before this state leaves no write without its response,
        // so the reads of the pass come after every write of the pass before.
        J_ARM: begin
          if (abort_q) begin
            status_q <= NST_ABORTED;
            state_q  <= J_RECORD_REQ;
          end else if (settled && !setup_ready_i) begin
            // A scrub read granted just before the arm can invalidate a table,
            // and setup rebuilds only outside a pass, so wait for it there.
            state_q <= J_REBUILD;
          end else if (settled && units_idle_i) begin
            start_q <= 1'b1;
            pass_evt_q <= 1'b1;
            passes_q <= passes_q + 1'b1;
            state_q <= J_RUN;
          end
        end

        J_RUN: begin
          if (store_werr_i) begin
            status_q <= NST_WRITE_ERROR;
            reason_q <= NRSN_BUS_ERROR;
            fail_pass_q <= pass_q;
            stop_q <= 1'b1;
            after_q <= AFTER_END;
            state_q <= J_STOP;
          end else if (bad_i) begin
            status_q <= pass_cfg_q.first ? NST_BAD_INPUT : NST_BUFFER_ERROR;
            reason_q <= bad_reason_i;
            index_q <= bad_index_i;
            fail_pass_q <= pass_q;
            stop_q <= 1'b1;
            after_q <= AFTER_END;
            state_q <= J_STOP;
          end else if (unit_err_i != '0) begin
            stop_q  <= 1'b1;
            state_q <= J_STOP;
            if (retry_q) begin
              status_q <= NST_PERM_FAULT;
              reason_q <= err_reason;
              fail_pass_q <= pass_q;
              after_q <= AFTER_END;
            end else begin
              after_q <= AFTER_RETRY;
            end
          end else if (pass_done) begin
            flush_q <= 1'b1;
            after_q <= last_pass ? AFTER_END : AFTER_NEXT;
            state_q <= J_FLUSH;
          end else if (timeout_fire && retry_q) begin
            timeout_evt_q <= 1'b1;
            status_q <= NST_PERM_FAULT;
            reason_q <= NRSN_TIMEOUT;
            fail_pass_q <= pass_q;
            stop_q <= 1'b1;
            after_q <= AFTER_END;
            state_q <= J_STOP;
          end else if (abort_q) begin
            status_q <= NST_ABORTED;
            stop_q   <= 1'b1;
            after_q  <= AFTER_END;
            state_q  <= J_STOP;
          end else if (timeout_fire) begin
            timeout_evt_q <= 1'b1;
            stop_q <= 1'b1;
            after_q <= AFTER_RETRY;
            state_q <= J_STOP;
          end
        end

        // STOP AND DRAIN
        // A drain or flush that times out leaves the units as they are, so
        // the next job flushes them again before its first pass.
        J_STOP: begin
          if (timeout_fire) begin
            timeout_evt_q <= 1'b1;
            status_q <= NST_PERM_FAULT;
            reason_q <= NRSN_TIMEOUT;
            fail_pass_q <= pass_q;
            unclean_q <= 1'b1;
            stop_q <= 1'b0;
            state_q <= J_RECORD_REQ;
          end else if (settled && (ing_outstanding_i == '0) && write_quiet_i && !drain_busy_i) begin
            flush_q <= 1'b1;
            state_q <= J_FLUSH;
          end
        end

        J_FLUSH: begin
          if (timeout_fire) begin
            timeout_evt_q <= 1'b1;
            status_q <= NST_PERM_FAULT;
            reason_q <= NRSN_TIMEOUT;
            fail_pass_q <= pass_q;
            unclean_q <= 1'b1;
            flush_q <= 1'b0;
            stop_q <= 1'b0;
            state_q <= J_RECORD_REQ;
          end else if (settled && units_idle_i) begin
            flush_q <= 1'b0;
            stop_q  <= 1'b0;
            unique case (after_q)
              AFTER_END: state_q <= J_RECORD_REQ;
              AFTER_NEXT: begin
                if (abort_q) begin
                  status_q <= NST_ABORTED;
                  state_q  <= J_RECORD_REQ;
                end else begin
                  pass_q  <= next_pass;
                  retry_q <= 1'b0;
                  state_q <= J_ARM;
                end
              end
              AFTER_RETRY: begin
                if (stop_end) begin
                  state_q <= J_RECORD_REQ;
                end else if (abort_q) begin
                  status_q <= NST_ABORTED;
                  state_q  <= J_RECORD_REQ;
                end else begin
                  rebuild_q <= 1'b1;
                  retry_q <= 1'b1;
                  retries_q <= retries_q + 1'b1;
                  retry_evt_q <= 1'b1;
                  state_q <= J_REBUILD;
                end
              end
              default: begin
                unclean_q <= 1'b0;
                if (abort_q) begin
                  status_q <= NST_ABORTED;
                  state_q  <= J_RECORD_REQ;
                end else begin
                  state_q <= J_ARM;
                end
              end
            endcase
          end
        end

        // COMPLETION RECORD
        J_RECORD_REQ: begin
          if (record_valid_o && record_ready_i) begin
            record_sent_q <= 1'b1;
            state_q <= J_RECORD_WAIT;
          end
        end

        J_RECORD_WAIT: begin
          if (record_done_i) begin
            if (record_resp_i inside {RESP_SLVERR, RESP_DECERR}) begin
              werr_q <= 1'b1;
            end else begin
              done_ok_q <= (status_q == NST_OK);
              done_error_q <= (status_q != NST_OK);
            end
            if (status_q == NST_PERM_FAULT) pfault_q <= 1'b1;
            state_q <= J_IDLE;
          end
        end

        default: state_q <= J_IDLE;
      endcase
    end
  end

  // RECORD
  assign record_valid_o = (state_q == J_RECORD_REQ) && record_channel_i;
  assign record_addr_o = record_addr;
  assign record_data_o = record;

  // OUTPUTS
  assign desc_req_valid_o = (state_q == J_DESC_REQ);
  assign desc_req_o.id = NTT_ID_DESC;
  assign desc_req_o.addr = desc_addr;
  assign desc_req_o.len = AXI_LEN_BITS'(NTT_DESC_BEATS - 1);

  assign ing_block_o = (state_q != J_RUN);

  assign pass_start_o = start_q;
  assign pass_cfg_o = pass_cfg_q;
  assign flush_o = flush_q;
  assign stop_o = stop_q;
  assign pass_active_o = (state_q inside {J_ARM, J_RUN, J_STOP, J_FLUSH});
  assign store_channel_o = pass_active_o;

  assign prepare_o = prepare_q;
  assign log_n_o = log_n;
  assign inverse_o = inverse;
  assign coset_o = coset;
  assign rebuild_o = rebuild_q;
  assign setup_abort_o = setup_abort_q;

  // Setup builds nothing from the end of a job with PERM_FAULT. The pulse
  // covers the cycle between the record's end and the flag.
  assign fault_hold_o = pfault_q ||
      ((state_q inside {J_RECORD_REQ, J_RECORD_WAIT}) && (status_q == NST_PERM_FAULT));

  assign busy_o = (state_q != J_IDLE);
  assign done_ok_o = done_ok_q;
  assign done_error_o = done_error_q;
  assign werr_o = werr_q;
  assign pfault_o = pfault_q;
  assign retry_o = retry_evt_q;
  assign timeout_o = timeout_evt_q;
  assign rtimeout_o = ring_fire;
  assign pass_o = pass_evt_q;

  // UNUSED FIELDS
  logic unused_bits;
  assign unused_bits = ^{desc_beat_i.id, check_busy};

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE(desc_req, desc_req_valid_o, desc_req_ready_i, desc_req_o)
  `GV_ASSERT_HANDSHAKE(record_req, record_valid_o, record_ready_i, record_addr_o)
  `GV_ASSERT(desc_beat_expected, desc_beat_valid_i |-> (state_q == J_DESC_BEATS))
  `GV_ASSERT(record_done_expected, record_done_i |-> (state_q == J_RECORD_WAIT))
  `GV_ASSERT(one_record_per_job, (record_valid_o && record_ready_i) |-> !record_sent_q)
  `GV_ASSERT(start_when_idle, pass_start_o |-> (units_idle_i && setup_ready_i && !flush_o))
  `GV_ASSERT(start_reads_other_buffer, pass_start_o |-> (pass_cfg_o.src != pass_cfg_o.dst))
  `GV_ASSERT(pass_cfg_stable, (state_q inside {J_RUN, J_STOP, J_FLUSH}) |-> $stable(pass_cfg_o))
  `GV_ASSERT(flush_after_drain, $rose(flush_o) && stop_o |-> (ing_outstanding_i == '0))
  `GV_ASSERT(flush_after_check, $rose(flush_o) && drain_check_o |-> !drain_busy_i)
  `GV_ASSERT(no_read_outside_run, (state_q != J_RUN) |-> ing_block_o)
  `GV_ASSERT(pass_in_plan,
             (state_q == J_RUN) |-> (six_step ? (pass_q != PASS_ONE) : (pass_q == PASS_ONE)))
  `GV_ASSERT(retry_once, retry_o |-> $past(!retry_q))
  `GV_ASSERT(timeout_in_pass, timeout_o |-> $past(fetch_wait || record_wait || pass_timed))
  `GV_ASSERT(timeout_off_at_zero, (pass_timeout_i == '0) |-> !timeout_fire)
  `GV_ASSERT(rtimeout_in_ring_wait, rtimeout_o |-> (fetch_wait || record_wait))
  `GV_ASSERT(rtimeout_single, rtimeout_o |=> !rtimeout_o)
  `GV_ASSERT(late_fetch_no_record,
             fetch_late && (state_q == J_DESC_BEATS) |=> (state_q inside {J_DESC_BEATS, J_IDLE}))
  `GV_ASSERT(prepare_after_check, prepare_o |-> $past(check_done && (check_reason == NRSN_NONE)))
  `GV_ASSERT(setup_requests_apart, !(prepare_o && rebuild_o))
  `GV_ASSERT(record_on_record_channel, (state_q == J_RECORD_WAIT) |-> record_channel_i)
  `GV_ASSERT(dropped_fetch_no_record, fault_drop_q |-> !record_valid_o)
  `GV_ASSERT(
      one_fault_report,
      !(outside_fault && (state_q == J_RECORD_WAIT) && record_done_i && (status_q == NST_PERM_FAULT)))
  `GV_ASSERT_KNOWN(state_known, state_q)

`ifdef GV_ASSERT_ON
  // COVER POINTS
  logic record_fire, job_ok, batch_full;

  assign record_fire = record_valid_o && record_ready_i;
  assign job_ok = record_fire && (status_q == NST_OK);
  assign batch_full = (count == gv_ntt_pkg::COUNT_BITS'(1 << (2 * SUB_LOG_MAX)));

  `GV_COVER(job_one_pass_done, job_ok && !six_step)
  `GV_COVER(job_five_pass_done, job_ok && six_step)
  `GV_COVER(job_forward_done, job_ok && !inverse)
  `GV_COVER(job_inverse_done, job_ok && inverse)
  `GV_COVER(job_plain_done, job_ok && !coset)
  `GV_COVER(job_coset_done, job_ok && coset)
  `GV_COVER(job_batch_limit_done, job_ok && batch_full)
  `GV_COVER(job_retry_passed, job_ok && (retries_q != '0))
  `GV_COVER(job_retry_failed, record_fire && (status_q == NST_PERM_FAULT) && (retries_q != '0))
  `GV_COVER(job_pass_one, pass_start_o && (pass_q == PASS_ONE))
  `GV_COVER(job_pass_a, pass_start_o && (pass_q == PASS_A))
  `GV_COVER(job_pass_b, pass_start_o && (pass_q == PASS_B))
  `GV_COVER(job_pass_c, pass_start_o && (pass_q == PASS_C))
  `GV_COVER(job_pass_d, pass_start_o && (pass_q == PASS_D))
  `GV_COVER(job_pass_e, pass_start_o && (pass_q == PASS_E))
  `GV_COVER(job_status_ok, record_fire && (status_q == NST_OK))
  `GV_COVER(job_status_bad_input, record_fire && (status_q == NST_BAD_INPUT))
  `GV_COVER(job_status_bad_desc, record_fire && (status_q == NST_BAD_DESC))
  `GV_COVER(job_status_desc_error, record_fire && (status_q == NST_DESC_ERROR))
  `GV_COVER(job_status_aborted, record_fire && (status_q == NST_ABORTED))
  `GV_COVER(job_status_perm_fault, record_fire && (status_q == NST_PERM_FAULT))
  `GV_COVER(job_status_buffer_error, record_fire && (status_q == NST_BUFFER_ERROR))
  `GV_COVER(job_status_write_error, record_fire && (status_q == NST_WRITE_ERROR))
  `GV_COVER(job_reason_none, record_fire && (reason_q == NRSN_NONE))
  `GV_COVER(job_reason_bus_error, record_fire && (reason_q == NRSN_BUS_ERROR))
  `GV_COVER(job_reason_range, record_fire && (reason_q == NRSN_RANGE))
  `GV_COVER(job_reason_checksum, record_fire && (reason_q == NRSN_CHECKSUM))
  `GV_COVER(job_reason_scale, record_fire && (reason_q == NRSN_SCALE))
  `GV_COVER(job_reason_ecc, record_fire && (reason_q == NRSN_ECC))
  `GV_COVER(job_reason_element_sum, record_fire && (reason_q == NRSN_ELEMENT_SUM))
  `GV_COVER(job_reason_timeout, record_fire && (reason_q == NRSN_TIMEOUT))
  `GV_COVER(job_reason_desc_size, record_fire && (reason_q == NRSN_DESC_SIZE))
  `GV_COVER(job_reason_desc_align, record_fire && (reason_q == NRSN_DESC_ALIGN))
  `GV_COVER(job_reason_desc_space, record_fire && (reason_q == NRSN_DESC_SPACE))
  `GV_COVER(job_reason_desc_overlap, record_fire && (reason_q == NRSN_DESC_OVERLAP))
  `GV_COVER(job_reason_desc_shift, record_fire && (reason_q == NRSN_DESC_SHIFT))
  `GV_COVER(job_reason_desc_rsvd, record_fire && (reason_q == NRSN_DESC_RSVD))
  `GV_COVER(job_reason_table, record_fire && (reason_q == NRSN_TABLE))
`endif

endmodule
