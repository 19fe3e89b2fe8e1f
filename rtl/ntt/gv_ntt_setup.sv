// Table setup of the NTT engine, which picks the next table to build and keeps the table keys.
module gv_ntt_setup
  import gv_ntt_pkg::*;
  import gv_ntt_setup_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // HOST
    input  logic                              prepare_i,
    input  logic [              LOG_BITS-1:0] log_n_i,
    input  logic                              inverse_i,
    input  logic                              coset_i,
    input  logic [            FIELD_BITS-1:0] shift_i,
    input  logic [            FIELD_BITS-1:0] shift_inv_i,
    input  logic                              rebuild_i,
    input  logic                              abort_i,
    output logic                              shift_done_o,
    output logic                              shift_ok_o,
    output logic                              ready_o,
    output logic                              tables_ready_o,
    output logic                              fault_o,
    output logic                              table_miss_o,
    output logic [gv_pkg::AXIL_DATA_BITS-1:0] setup_cycles_o,
    input  logic                              pass_active_i,
    input  logic                              hold_i,             // permanent fault held
    input  logic                              scrub_enable_i,
    input  logic [gv_pkg::AXIL_DATA_BITS-1:0] scrub_interval_i,
    output logic                              scrub_corrected_o,
    output logic                              scrub_lost_o,

    // SCALE BUILD PORT
    output logic                      build_valid_o,
    output logic [    FIELD_BITS-1:0] build_a_o,
    output logic [    FIELD_BITS-1:0] build_b_o,
    output logic [BUILD_TAG_BITS-1:0] build_tag_o,
    input  logic                      build_valid_i,
    input  logic [    FIELD_BITS-1:0] build_result_a_i,
    input  logic [    FIELD_BITS-1:0] build_result_b_i,
    input  logic [BUILD_TAG_BITS-1:0] build_tag_i,

    // TABLE BUS
    output logic                        tbl_we_o,
    output table_ref_t                  tbl_wref_o,
    output logic       [FIELD_BITS-1:0] tbl_wdata_o,
    output logic                        tbl_re_o,
    output table_ref_t                  tbl_rref_o,
    input  logic                        tbl_rvalid_i,
    input  logic       [FIELD_BITS-1:0] tbl_rdata_i,
    input  logic                        tbl_rcorrected_i,
    input  logic                        tbl_rlost_i,

    // CORE DRIVE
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
    input  logic                       core_idle_i,
    input  logic                       core_ecc_lost_i
);

  `include "gv_assert.svh"

  localparam int LOG_MAX = log_max(SUB_LOG_MAX);
  localparam int M_MAX = 1 << SUB_LOG_MAX;
  localparam int SCRUB_BANKS = SUB_LOG_MAX + FACTOR_BANKS + 2;
  localparam int SCRUB_BANK_BITS = $clog2(SCRUB_BANKS);
  localparam int EVAL_CYCLES = 3;

  // JOB
  logic job_valid_q, job_inverse_q, job_coset_q;
  logic [LOG_BITS-1:0] job_log_n_q;
  logic [FIELD_BITS-1:0] job_shift_q, job_hinv_q;
  logic check_pending_q, eval_pending_q;

  // Region 0 takes the size of pass ONE or pass B, region 1 the size C of
  // pass D when the split is uneven.
  logic [LOG_BITS-1:0] size0, size1;
  logic need_region1, need_h, need_hinv;

  always_comb begin
    if (int'(job_log_n_q) <= SUB_LOG_MAX) begin
      size0 = job_log_n_q;
      size1 = job_log_n_q;
      need_region1 = 1'b0;
    end else begin
      size0 = (job_log_n_q + 1'b1) >> 1;
      size1 = job_log_n_q >> 1;
      need_region1 = job_log_n_q[0];
    end
  end

  assign need_h = job_coset_q && !job_inverse_q;
  assign need_hinv = job_inverse_q;

  // TABLE STATE
  logic twiddle_valid_q;
  logic [FACTOR_BANKS-1:0] factor_valid_q;
  logic [FIELD_BITS-1:0] h_key_q, hinv_key_q;
  logic [LOG_BITS-1:0] hinv_n_q;
  logic h_match_q, hinv_match_q;
  logic [1:0] weight_valid_q, weight_inv_q;
  logic [1:0][LOG_BITS-1:0] weight_log_q;

  logic h_equal, hinv_equal;

  gv_ntt_setup_equal #(
      .WIDTH(FIELD_BITS)
  ) u_h_key_equal (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (h_key_q),
      .b_i    (job_shift_q),
      .equal_o(h_equal)
  );

  gv_ntt_setup_equal #(
      .WIDTH(FIELD_BITS)
  ) u_hinv_key_equal (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (hinv_key_q),
      .b_i    (job_hinv_q),
      .equal_o(hinv_equal)
  );

  logic reset_ok, h_ok, hinv_high_ok, hinv_low_ok, hinv_ok, region0_ok, region1_ok, job_ok;

  assign reset_ok = twiddle_valid_q && (&factor_valid_q[2:0]);
  assign h_ok = !need_h || ((&factor_valid_q[5:3]) && h_match_q);
  assign hinv_high_ok = (&factor_valid_q[8:7]) && hinv_match_q;
  assign hinv_low_ok = factor_valid_q[6] && hinv_match_q && (hinv_n_q == job_log_n_q);
  assign hinv_ok = !need_hinv || (hinv_high_ok && hinv_low_ok);
  assign region0_ok = weight_valid_q[0] && (weight_log_q[0] == size0) &&
      (weight_inv_q[0] == job_inverse_q);
  assign region1_ok = !need_region1 || (weight_valid_q[1] && (weight_log_q[1] == size1) &&
      (weight_inv_q[1] == job_inverse_q));
  assign job_ok = h_ok && hinv_ok && region0_ok && region1_ok;

  // NEXT BUILD
  typedef enum logic [1:0] {
    T_IDLE,
    T_EVAL,
    T_LAUNCH,
    T_BUILD
  } top_state_e;

  top_state_e state_q;
  setup_cmd_t cmd_q, next_cmd;
  logic cmd_valid_q, fault_q, hold_q, blocked, fault_cleared;
  logic job_turn, job_pending, need_build, need_any, nothing_to_build;
  logic [1:0] eval_count_q;

  // Nothing is built from a table fault, or from the end of a job with a
  // permanent fault, until the host has cleared STATUS.PFAULT, so a fault
  // that persists cannot rebuild without end. The clear starts a new pair of
  // attempts. A build that is running when the hold starts is cancelled, and
  // its table stays invalid.
  assign blocked = fault_q || hold_i;
  assign fault_cleared = hold_q && !hold_i;
  assign job_turn = job_valid_q && !blocked;
  assign job_pending = job_valid_q && (check_pending_q || eval_pending_q);

  always_comb begin
    next_cmd = '0;
    next_cmd.inverse = job_inverse_q;
    need_build = 1'b1;
    if (job_turn && check_pending_q) begin
      next_cmd.kind = CMD_CHECK;
    end else if (job_turn && eval_pending_q) begin
      need_build = 1'b0;
    end else if (blocked) begin
      need_build = 1'b0;
    end else if (!twiddle_valid_q) begin
      next_cmd.kind = CMD_TWIDDLE;
    end else if (!(&factor_valid_q[2:0])) begin
      next_cmd.kind = CMD_FACTOR;
      next_cmd.group = GROUP_W;
      next_cmd.all_digits = 1'b1;
    end else if (job_turn && !h_ok) begin
      next_cmd.kind = CMD_FACTOR;
      next_cmd.group = GROUP_H;
      next_cmd.all_digits = 1'b1;
    end else if (job_turn && !hinv_ok) begin
      next_cmd.kind = CMD_FACTOR;
      next_cmd.group = GROUP_HINV;
      next_cmd.all_digits = !hinv_high_ok;
    end else if (job_turn && !region0_ok) begin
      next_cmd.kind   = CMD_WEIGHT;
      next_cmd.log_m  = size0;
      next_cmd.region = 1'b0;
    end else if (job_turn && !region1_ok) begin
      next_cmd.kind   = CMD_WEIGHT;
      next_cmd.log_m  = size1;
      next_cmd.region = 1'b1;
    end else begin
      need_build = 1'b0;
    end
  end

  assign need_any = need_build || job_pending;
  assign nothing_to_build = blocked || !need_any;

  // BUILDER
  logic build_busy, build_done, build_check_ok, build_miss, build_fault;
  logic build_corrected, build_lost, build_cancel, job_cmd, host_event, build_core_fail;
  logic build_we, build_re;
  table_ref_t build_wref, build_rref;
  logic [FIELD_BITS-1:0] build_wdata;

  assign job_cmd = (cmd_q.kind != CMD_TWIDDLE) &&
      !((cmd_q.kind == CMD_FACTOR) && (cmd_q.group == GROUP_W));
  assign host_event = prepare_i || rebuild_i || abort_i;
  assign build_cancel = (state_q inside {T_LAUNCH, T_BUILD}) &&
      (abort_i || rebuild_i || hold_i || (prepare_i && job_cmd));

  gv_ntt_setup_build #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_build (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_valid_i     (cmd_valid_q),
      .cmd_i           (cmd_q),
      .cancel_i        (build_cancel),
      .log_n_i         (job_log_n_q),
      .shift_i         (job_shift_q),
      .hinv_i          (job_hinv_q),
      .busy_o          (build_busy),
      .done_o          (build_done),
      .check_ok_o      (build_check_ok),
      .miss_o          (build_miss),
      .fault_o         (build_fault),
      .ecc_corrected_o (build_corrected),
      .ecc_lost_o      (build_lost),
      .core_ecc_lost_i (core_ecc_lost_i),
      .core_fail_o     (build_core_fail),
      .build_valid_o   (build_valid_o),
      .build_a_o       (build_a_o),
      .build_b_o       (build_b_o),
      .build_tag_o     (build_tag_o),
      .build_valid_i   (build_valid_i),
      .build_result_a_i(build_result_a_i),
      .build_result_b_i(build_result_b_i),
      .build_tag_i     (build_tag_i),
      .tbl_we_o        (build_we),
      .tbl_wref_o      (build_wref),
      .tbl_wdata_o     (build_wdata),
      .tbl_re_o        (build_re),
      .tbl_rref_o      (build_rref),
      .tbl_rvalid_i    (tbl_rvalid_i),
      .tbl_rdata_i     (tbl_rdata_i),
      .tbl_rcorrected_i(tbl_rcorrected_i),
      .tbl_rlost_i     (tbl_rlost_i),
      .core_own_o      (core_own_o),
      .core_start_o    (core_start_o),
      .core_cfg_o      (core_cfg_o),
      .core_in_valid_o (core_in_valid_o),
      .core_in_empty_o (core_in_empty_o),
      .core_in_data_o  (core_in_data_o),
      .core_out_valid_i(core_out_valid_i),
      .core_out_empty_i(core_out_empty_i),
      .core_out_data_i (core_out_data_i),
      .core_flush_o    (core_flush_o),
      .core_idle_i     (core_idle_i)
  );

  // SCRUBBER
  logic scrub_allow, scrub_busy, scrub_we, scrub_re, scrub_fix, scrub_loss;
  logic [SCRUB_BANK_BITS-1:0] scrub_lost_bank;
  logic [SCRUB_BANKS-1:0] scrub_valid;
  table_ref_t scrub_wref, scrub_rref;
  logic [FIELD_BITS-1:0] scrub_wdata;

  assign scrub_allow = scrub_enable_i && !pass_active_i && (state_q == T_IDLE) && !build_busy &&
      nothing_to_build && !host_event;
  assign scrub_valid = {weight_valid_q, factor_valid_q, {SUB_LOG_MAX{twiddle_valid_q}}};

  gv_ntt_setup_scrub #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .allow_i         (scrub_allow),
      .interval_i      (scrub_interval_i),
      .bank_valid_i    (scrub_valid),
      .weight_log_i    (weight_log_q),
      .busy_o          (scrub_busy),
      .tbl_we_o        (scrub_we),
      .tbl_wref_o      (scrub_wref),
      .tbl_wdata_o     (scrub_wdata),
      .tbl_re_o        (scrub_re),
      .tbl_rref_o      (scrub_rref),
      .tbl_rvalid_i    (tbl_rvalid_i && !build_busy),
      .tbl_rdata_i     (tbl_rdata_i),
      .tbl_rcorrected_i(tbl_rcorrected_i),
      .tbl_rlost_i     (tbl_rlost_i),
      .corrected_o     (scrub_fix),
      .lost_o          (scrub_loss),
      .lost_bank_o     (scrub_lost_bank)
  );

  // TABLE BUS
  // The builder drains its reads before it goes idle, and the scrubber only
  // starts while the builder is idle, so the two never share a cycle.
  assign tbl_we_o = build_we || scrub_we;
  assign tbl_wref_o = build_busy ? build_wref : scrub_wref;
  assign tbl_wdata_o = build_busy ? build_wdata : scrub_wdata;
  assign tbl_re_o = build_re || scrub_re;
  assign tbl_rref_o = build_busy ? build_rref : scrub_rref;

  // CONTROL
  logic miss_q, shift_done_q, shift_ok_q, corrected_q, lost_q;
  logic session_q, core_failed_q;
  logic [gv_pkg::AXIL_DATA_BITS-1:0] session_cycles_q, setup_cycles_q;
  logic done_taken;

  assign done_taken = build_done && !abort_i && !rebuild_i && !hold_i && !(prepare_i && job_cmd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= T_IDLE;
      cmd_q <= '0;
      cmd_valid_q <= 1'b0;
      eval_count_q <= '0;
      job_valid_q <= 1'b0;
      job_inverse_q <= 1'b0;
      job_coset_q <= 1'b0;
      job_log_n_q <= '0;
      job_shift_q <= '0;
      job_hinv_q <= '0;
      check_pending_q <= 1'b0;
      eval_pending_q <= 1'b0;
      twiddle_valid_q <= 1'b0;
      factor_valid_q <= '0;
      h_key_q <= '0;
      hinv_key_q <= '0;
      hinv_n_q <= '0;
      h_match_q <= 1'b0;
      hinv_match_q <= 1'b0;
      weight_valid_q <= '0;
      weight_inv_q <= '0;
      weight_log_q <= '0;
      fault_q <= 1'b0;
      hold_q <= 1'b0;
      miss_q <= 1'b0;
      shift_done_q <= 1'b0;
      shift_ok_q <= 1'b0;
      corrected_q <= 1'b0;
      lost_q <= 1'b0;
      session_q <= 1'b1;
      session_cycles_q <= '0;
      setup_cycles_q <= '0;
      core_failed_q <= 1'b0;
    end else begin
      cmd_valid_q <= 1'b0;
      shift_done_q <= 1'b0;
      hold_q <= hold_i;
      miss_q <= build_miss;
      corrected_q <= build_corrected || scrub_fix;
      lost_q <= build_lost || scrub_loss;

      // setup time, from reset, prepare or rebuild to the last table built
      if (session_q && (session_cycles_q != '1)) session_cycles_q <= session_cycles_q + 1'b1;
      if (session_q && (state_q == T_IDLE) && !build_busy && nothing_to_build && !host_event) begin
        session_q <= 1'b0;
        setup_cycles_q <= session_cycles_q;
      end

      // words found lost by the scrubber
      if (scrub_loss) begin
        if (int'(scrub_lost_bank) < SUB_LOG_MAX) begin
          twiddle_valid_q <= 1'b0;
        end else if (int'(scrub_lost_bank) < SUB_LOG_MAX + FACTOR_BANKS) begin
          factor_valid_q[int'(scrub_lost_bank)-SUB_LOG_MAX] <= 1'b0;
        end else begin
          weight_valid_q[int'(scrub_lost_bank)-SUB_LOG_MAX-FACTOR_BANKS] <= 1'b0;
        end
      end

      unique case (state_q)
        T_IDLE: begin
          if (!build_busy && !scrub_busy && !pass_active_i && !host_event) begin
            if (job_turn && !check_pending_q && eval_pending_q) begin
              eval_count_q <= '0;
              state_q <= T_EVAL;
            end else if (need_build) begin
              cmd_q <= next_cmd;
              cmd_valid_q <= 1'b1;
              if (!session_q) begin
                session_q <= 1'b1;
                session_cycles_q <= '0;
              end
              state_q <= T_LAUNCH;

              // a table is invalid from the start of its build
              unique case (next_cmd.kind)
                CMD_TWIDDLE: twiddle_valid_q <= 1'b0;
                CMD_FACTOR: begin
                  if (next_cmd.group == GROUP_W) begin
                    factor_valid_q[2:0] <= '0;
                  end else if (next_cmd.group == GROUP_H) begin
                    factor_valid_q[5:3] <= '0;
                  end else if (next_cmd.all_digits) begin
                    factor_valid_q[8:6] <= '0;
                  end else begin
                    factor_valid_q[6] <= 1'b0;
                  end
                end
                CMD_WEIGHT: weight_valid_q[next_cmd.region] <= 1'b0;
                default: ;
              endcase
            end
          end
        end

        // key compares take two cycles
        T_EVAL: begin
          eval_count_q <= eval_count_q + 1'b1;
          if (int'(eval_count_q) == EVAL_CYCLES - 1) begin
            h_match_q <= h_equal;
            hinv_match_q <= hinv_equal;
            eval_pending_q <= 1'b0;
            state_q <= T_IDLE;
          end
        end

        T_LAUNCH: state_q <= T_BUILD;

        T_BUILD: begin
          if (!build_busy) begin
            state_q <= T_IDLE;
            if (build_fault) fault_q <= 1'b1;

            // A weights attempt that lost a core word is retried once, after
            // the stage twiddles are rebuilt.
            if (build_core_fail) begin
              if (core_failed_q) begin
                fault_q <= 1'b1;
              end else begin
                core_failed_q   <= 1'b1;
                twiddle_valid_q <= 1'b0;
              end
            end
            if (done_taken) begin
              unique case (cmd_q.kind)
                CMD_CHECK: begin
                  shift_done_q <= 1'b1;
                  shift_ok_q <= build_check_ok;
                  check_pending_q <= 1'b0;
                  if (!build_check_ok) begin
                    job_valid_q <= 1'b0;
                    eval_pending_q <= 1'b0;
                  end
                end
                CMD_TWIDDLE: twiddle_valid_q <= 1'b1;
                CMD_FACTOR: begin
                  if (cmd_q.group == GROUP_W) begin
                    factor_valid_q[2:0] <= '1;
                  end else if (cmd_q.group == GROUP_H) begin
                    factor_valid_q[5:3] <= '1;
                    h_key_q <= job_shift_q;
                    h_match_q <= 1'b1;
                  end else begin
                    factor_valid_q[6] <= 1'b1;
                    hinv_n_q <= job_log_n_q;
                    if (cmd_q.all_digits) begin
                      factor_valid_q[8:7] <= '1;
                      hinv_key_q <= job_hinv_q;
                      hinv_match_q <= 1'b1;
                    end
                  end
                end
                default: begin
                  core_failed_q <= 1'b0;
                  weight_valid_q[cmd_q.region] <= 1'b1;
                  weight_log_q[cmd_q.region] <= cmd_q.log_m;
                  weight_inv_q[cmd_q.region] <= cmd_q.inverse;
                end
              endcase
            end
          end
        end

        default: state_q <= T_IDLE;
      endcase

      // HOST REQUESTS
      if (rebuild_i) begin
        twiddle_valid_q <= 1'b0;
        factor_valid_q[2:0] <= '0;
        if (job_valid_q && need_h) factor_valid_q[5:3] <= '0;
        if (job_valid_q && need_hinv) factor_valid_q[8:6] <= '0;
        if (job_valid_q) begin
          weight_valid_q[0] <= 1'b0;
          if (need_region1) weight_valid_q[1] <= 1'b0;
        end
        session_q <= 1'b1;
        session_cycles_q <= '0;
      end
      if (abort_i) begin
        job_valid_q <= 1'b0;
        check_pending_q <= 1'b0;
        eval_pending_q <= 1'b0;
      end

      // The job that met the fault has ended, so only the stage twiddles and
      // the tables of w are rebuilt after the clear.
      if (fault_cleared) begin
        fault_q <= 1'b0;
        core_failed_q <= 1'b0;
        job_valid_q <= 1'b0;
        check_pending_q <= 1'b0;
        eval_pending_q <= 1'b0;
      end
      if (prepare_i) begin
        job_valid_q <= 1'b1;
        job_log_n_q <= log_n_i;
        job_inverse_q <= inverse_i;
        job_coset_q <= coset_i;
        job_shift_q <= shift_i;
        job_hinv_q <= coset_i ? shift_inv_i : FIELD_BITS'(1);
        check_pending_q <= coset_i;
        eval_pending_q <= 1'b1;
        core_failed_q <= 1'b0;
        session_q <= 1'b1;
        session_cycles_q <= '0;
        if (state_q == T_EVAL) state_q <= T_IDLE;
      end
    end
  end

  // OUTPUTS
  // ready_o is a function of registers alone, so it falls in the first
  // cycle of a scrub read or a build.
  assign ready_o = job_valid_q && !job_pending && reset_ok && job_ok && (state_q == T_IDLE) &&
      !build_busy && !scrub_busy && !blocked;
  assign tables_ready_o = reset_ok;
  assign fault_o = fault_q;
  assign table_miss_o = miss_q;
  assign shift_done_o = shift_done_q;
  assign shift_ok_o = shift_ok_q;
  assign setup_cycles_o = setup_cycles_q;
  assign scrub_corrected_o = corrected_q;
  assign scrub_lost_o = lost_q;

  // ASSERTIONS
  `GV_ASSERT_KNOWN(setup_prepare_known, prepare_i)
  `GV_ASSERT_KNOWN(setup_pass_active_known, pass_active_i)
  `GV_ASSERT_KNOWN(setup_ready_known, ready_o)
  `GV_ASSERT(setup_build_starts_outside_pass, cmd_valid_q |-> !$past(pass_active_i))
  `GV_ASSERT(setup_scrub_starts_outside_pass, scrub_re |-> !$past(pass_active_i))
  `GV_ASSERT(setup_quiet_when_ready,
             ready_o |-> !build_busy && !tbl_re_o && !tbl_we_o && !build_valid_o)
  `GV_ASSERT(setup_one_core_owner, core_own_o |-> !pass_active_i)
  `GV_ASSERT(setup_one_bus_master, !(build_busy && scrub_busy))
  `GV_ASSERT(setup_size_in_range,
             job_valid_q |-> (job_log_n_q != '0) && (int'(job_log_n_q) <= LOG_MAX))
  `GV_ASSERT(
      setup_twiddle_write_range,
      tbl_we_o && (tbl_wref_o.table_id == TBL_TWIDDLE) |-> (int'(tbl_wref_o.bank) < SUB_LOG_MAX) && ((tbl_wref_o.addr >> tbl_wref_o.bank) == '0))
  `GV_ASSERT(
      setup_twiddle_read_range,
      tbl_re_o && (tbl_rref_o.table_id == TBL_TWIDDLE) |-> (int'(tbl_rref_o.bank) < SUB_LOG_MAX) && ((tbl_rref_o.addr >> tbl_rref_o.bank) == '0))
  `GV_ASSERT(
      setup_factor_range,
      tbl_we_o && tbl_wref_o.table_id == TBL_FACTOR |-> (int'(tbl_wref_o.bank) < FACTOR_BANKS) && (int'(tbl_wref_o.addr) < FACTOR_DEPTH))
  `GV_ASSERT(
      setup_weight_range,
      tbl_we_o && tbl_wref_o.table_id == TBL_WEIGHT |-> (tbl_wref_o.bank < 2) && (int'(tbl_wref_o.addr) < (M_MAX >> tbl_wref_o.bank)))
  `GV_ASSERT(setup_ready_tables, ready_o |-> tables_ready_o)
  `GV_ASSERT(setup_nothing_while_blocked, cmd_valid_q |-> !$past(blocked))
  `GV_ASSERT(
      setup_check_before_build,
      (state_q == T_LAUNCH) && job_valid_q && job_coset_q && (cmd_q.kind != CMD_CHECK) && job_cmd |-> !check_pending_q)

endmodule
