// Table builder that makes powers by doubling through the scaling products, reading earlier entries back.
module gv_ntt_setup_build
  import gv_ntt_pkg::*;
  import gv_ntt_field_pkg::*;
  import gv_ntt_setup_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // COMMAND
    input  logic                        cmd_valid_i,
    input  setup_cmd_t                  cmd_i,
    input  logic                        cancel_i,
    input  logic       [  LOG_BITS-1:0] log_n_i,
    input  logic       [FIELD_BITS-1:0] shift_i,
    input  logic       [FIELD_BITS-1:0] hinv_i,           // shift_inv, or one without coset
    output logic                        busy_o,
    output logic                        done_o,
    output logic                        check_ok_o,       // with done_o of a check
    output logic                        miss_o,
    output logic                        fault_o,
    output logic                        ecc_corrected_o,
    output logic                        ecc_lost_o,
    input  logic                        core_ecc_lost_i,  // word lost in the owned core
    output logic                        core_fail_o,      // attempt ended by a core word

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
    input  logic                       core_idle_i
);

  `include "gv_assert.svh"

  localparam int LOG_MAX = log_max(SUB_LOG_MAX);
  localparam int TOP_STAGE = SUB_LOG_MAX - 1;
  localparam int IDX_BITS = entry_index_bits(SUB_LOG_MAX);
  localparam int OUT_BITS = SUB_LOG_MAX + 1;
  localparam int STALL_BITS = 8;
  localparam int CORE_STALL_BITS = SUB_LOG_MAX + 4;

  localparam logic [FIELD_BITS-1:0] MONT_ONE = FIELD_BITS'(field_mont_one(FIELD_BITS));
  localparam logic [FIELD_BITS-1:0] MONT_R2 = FIELD_BITS'(field_mont_r2(FIELD_BITS));
  localparam logic [FIELD_BITS-1:0] SIGMA_MONT = FIELD_BITS'(field_sigma_mont(FIELD_BITS));
  localparam logic [FIELD_BITS-1:0] SIGMA_INV_MONT = FIELD_BITS'(field_sigma_inv_mont(FIELD_BITS));

  // The constant tables have an entry for every 5-bit index, and those past
  // LOG_MAX hold one and are never selected.
  localparam int CONST_ENTRIES = 1 << LOG_BITS;

  typedef logic [CONST_ENTRIES-1:0][FIELD_BITS-1:0] const_table_t;

  function automatic const_table_t root_table();
    const_table_t table_value;
    for (int k = 0; k < CONST_ENTRIES; k++) begin
      table_value[k] = (k <= LOG_MAX) ? FIELD_BITS'(field_root_mont(FIELD_BITS, k)) : MONT_ONE;
    end
    return table_value;
  endfunction

  function automatic const_table_t inv_pow2_table();
    const_table_t table_value;
    for (int k = 0; k < CONST_ENTRIES; k++) begin
      table_value[k] = (k <= LOG_MAX) ? FIELD_BITS'(field_inv_pow2_mont(FIELD_BITS, k)) : MONT_ONE;
    end
    return table_value;
  endfunction

  localparam const_table_t ROOT_MONT = root_table();
  localparam const_table_t INV_POW2_MONT = inv_pow2_table();

  typedef enum logic [3:0] {
    B_IDLE,
    B_START,
    B_SCALAR,
    B_OWN,
    B_TABLE,
    B_NEXT,
    B_BLOCK,
    B_READ,
    B_TAIL,
    B_COPY,
    B_COPY_END,
    B_FLUSH,
    B_DONE,
    B_FAIL,
    B_CANCEL
  } build_state_e;

  build_state_e state_q;
  setup_cmd_t cmd_q;
  logic quiet_q;  // results of a failed or cancelled attempt are dropped

  // COMMAND SHAPE
  logic is_factor, is_weight, is_twiddle, is_check, chained, checked;
  logic [BLOCK_BITS-1:0] table_blocks;
  logic [1:0] last_table;
  logic [OUT_BITS-1:0] weight_size;
  logic [BLOCK_BITS-1:0] first_block;

  assign is_check = (cmd_q.kind == CMD_CHECK);
  assign is_twiddle = (cmd_q.kind == CMD_TWIDDLE);
  assign is_factor = (cmd_q.kind == CMD_FACTOR);
  assign is_weight = (cmd_q.kind == CMD_WEIGHT);
  assign chained = is_weight || (is_factor && (cmd_q.group != GROUP_W));
  assign checked = is_check || is_factor;
  assign last_table = (is_factor && cmd_q.all_digits) ? 2'd2 : 2'd0;
  assign weight_size = OUT_BITS'(1) << cmd_q.log_m;

  always_comb begin
    unique case (cmd_q.kind)
      CMD_TWIDDLE: table_blocks = BLOCK_BITS'(TOP_STAGE);
      CMD_FACTOR:  table_blocks = BLOCK_BITS'(DIGIT_BITS);
      default:     table_blocks = BLOCK_BITS'(cmd_q.log_m);
    endcase
  end

  // ISSUE SIDE STATE
  logic [1:0] table_q;
  logic [BLOCK_BITS-1:0] issue_block_q, issue_m_q;
  logic [IDX_BITS-1:0] issue_j_q;
  logic [IDX_BITS-1:0] rd_index, block_mask;
  logic [3:0] fail_seen_q;  // per table of the command
  logic [1:0] fail_unit;
  logic [LOG_BITS:0] scalar_count_q;
  logic [LOG_BITS:0] scalar_done_q;
  logic scalar_wait_q;
  logic check_ok_q;
  logic [FIELD_BITS-1:0] c_q, restart_base_q;

  assign first_block = is_factor ? BLOCK_BITS'({table_q, 3'b000}) : '0;
  assign rd_index = is_factor ? IDX_BITS'({table_q, issue_j_q[DIGIT_BITS-1:0]}) : issue_j_q;
  assign block_mask = (IDX_BITS'(1) << issue_m_q) - 1'b1;
  assign fail_unit = is_factor ? table_q : 2'd0;

  // POWERS OF THE BASE
  // Block b of a table multiplies by G_b = base^(2^b). Two slots alternate by
  // block parity, each tagged with the block it holds.
  logic [1:0][FIELD_BITS-1:0] g_q;
  logic [1:0][BLOCK_BITS-1:0] g_block_q;
  logic [1:0] g_valid_q;
  logic [BLOCK_BITS-1:0] square_block_q;
  logic [FIELD_BITS-1:0] g_issue, g_const;
  logic [BLOCK_BITS-1:0] root_index;
  logic g_ready, has_next_block;

  always_comb begin
    if (is_twiddle) begin
      root_index = BLOCK_BITS'(SUB_LOG_MAX) - issue_block_q;
    end else if (issue_block_q >= BLOCK_BITS'(LOG_MAX)) begin
      root_index = '0;
    end else begin
      root_index = BLOCK_BITS'(LOG_MAX) - issue_block_q;
    end
  end

  assign g_const = ROOT_MONT[root_index];
  assign g_issue = g_q[issue_block_q[0]];
  assign g_ready = g_valid_q[issue_block_q[0]] && (g_block_q[issue_block_q[0]] == issue_block_q);
  assign has_next_block = (issue_m_q + 1'b1 != table_blocks) || (table_q != last_table);

  // OUTSTANDING WORK
  logic direct_valid_q, direct_take;
  logic [FIELD_BITS-1:0] direct_a_q, direct_b_q;
  prod_kind_e direct_kind_q;
  logic prod_idle, prod_waiting, prod_arrival, drained, reads_pending, reads_outstanding;
  logic fail_now, active, stalled, epoch_step, core_lost, core_word_lost;

  assign drained = !reads_pending && !direct_valid_q && prod_idle;

  // TABLE ACCESS
  logic attempt_start, read_issue, copy_read, copy_start, copy_last, response;
  logic back_product, back_lost;
  logic [FIELD_BITS-1:0] back_data;
  logic [BLOCK_BITS-1:0] back_block;
  logic [IDX_BITS-1:0] settled_index, written;
  logic result_entry, out_write;
  logic [FIELD_BITS-1:0] result_data, out_data;
  logic [TABLE_ADDR_BITS-1:0] out_addr, read_addr;

  assign attempt_start = (state_q == B_START);
  assign read_issue = (state_q == B_READ) && (rd_index < settled_index);
  assign read_addr = TABLE_ADDR_BITS'(issue_j_q);
  assign copy_read = (state_q == B_COPY);
  assign copy_start = (state_q == B_TAIL) && drained && is_twiddle;

  gv_ntt_setup_access #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_access (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (attempt_start),
      .cmd_i              (cmd_q),
      .table_i            (table_q),
      .table_blocks_i     (table_blocks),
      .quiet_i            (quiet_q),
      .copy_start_i       (copy_start),
      .read_i             (read_issue),
      .read_addr_i        (read_addr),
      .copy_read_i        (copy_read),
      .copy_last_o        (copy_last),
      .reads_pending_o    (reads_pending),
      .reads_outstanding_o(reads_outstanding),
      .response_o         (response),
      .back_product_o     (back_product),
      .back_data_o        (back_data),
      .back_block_o       (back_block),
      .back_lost_o        (back_lost),
      .settled_index_o    (settled_index),
      .entry_write_i      (result_entry),
      .entry_data_i       (result_data),
      .out_write_i        (out_write),
      .out_addr_i         (out_addr),
      .out_data_i         (out_data),
      .written_o          (written),
      .ecc_corrected_o    (ecc_corrected_o),
      .ecc_lost_o         (ecc_lost_o),
      .tbl_we_o           (tbl_we_o),
      .tbl_wref_o         (tbl_wref_o),
      .tbl_wdata_o        (tbl_wdata_o),
      .tbl_re_o           (tbl_re_o),
      .tbl_rref_o         (tbl_rref_o),
      .tbl_rvalid_i       (tbl_rvalid_i),
      .tbl_rdata_i        (tbl_rdata_i),
      .tbl_rcorrected_i   (tbl_rcorrected_i),
      .tbl_rlost_i        (tbl_rlost_i)
  );

  // PRODUCTS
  logic result_valid, result_equal, result_one;
  prod_kind_e result_kind;

  gv_ntt_setup_prod #(
      .FIELD_BITS(FIELD_BITS)
  ) u_prod (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entry_valid_i   (back_product),
      .entry_a_i       (back_data),
      .entry_b_i       (g_q[back_block[0]]),
      .direct_valid_i  (direct_valid_q),
      .direct_a_i      (direct_a_q),
      .direct_b_i      (direct_b_q),
      .direct_kind_i   (direct_kind_q),
      .direct_take_o   (direct_take),
      .quiet_i         (quiet_q),
      .epoch_step_i    (epoch_step),
      .idle_o          (prod_idle),
      .waiting_o       (prod_waiting),
      .arrival_o       (prod_arrival),
      .build_valid_o   (build_valid_o),
      .build_a_o       (build_a_o),
      .build_b_o       (build_b_o),
      .build_tag_o     (build_tag_o),
      .build_valid_i   (build_valid_i),
      .build_result_a_i(build_result_a_i),
      .build_result_b_i(build_result_b_i),
      .build_tag_i     (build_tag_i),
      .result_valid_o  (result_valid),
      .result_kind_o   (result_kind),
      .result_data_o   (result_data),
      .result_equal_o  (result_equal),
      .result_one_o    (result_one)
  );

  logic result_live, result_mismatch, result_square, result_scalar;

  assign result_live = result_valid && !quiet_q;
  assign result_mismatch = result_live && checked && !result_equal;
  assign result_entry = result_live && !result_mismatch && (result_kind == PROD_ENTRY);
  assign result_square = result_live && !result_mismatch && (result_kind == PROD_SQUARE);
  assign result_scalar = result_live && !result_mismatch && (result_kind == PROD_SCALAR);

  // FAILURES
  // A product that never comes back (the scaling stage was flushed) fails
  // the attempt after 255 cycles without progress. A core that gives no
  // output for 16 * M_MAX cycles, or goes idle while it holds slots, does
  // the same, so that the build starts again instead of hanging.
  logic [STALL_BITS-1:0] stall_q;
  logic [CORE_STALL_BITS-1:0] core_stall_q;
  logic stream_owned;

  assign active = !(state_q inside {B_IDLE, B_DONE, B_FAIL, B_CANCEL});
  assign stalled = (stall_q == '1) || (core_stall_q == '1) || core_lost;
  assign core_word_lost = stream_owned && core_ecc_lost_i;
  assign fail_now = active && (result_mismatch || back_lost || stalled || core_word_lost);
  assign epoch_step = fail_now || (cancel_i && (state_q != B_IDLE));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (!active || prod_arrival || response || !(prod_waiting || reads_outstanding)) begin
      stall_q <= '0;
    end else begin
      stall_q <= stall_q + 1'b1;
    end
  end

  // CORE STREAM
  logic elems_done;
  logic stream_take, stream_start, stream_pad, stream_release;
  logic stream_startable, outputs_done;

  assign stream_pad = is_weight && (state_q == B_TAIL);
  assign stream_release = state_q inside {B_FLUSH, B_FAIL, B_CANCEL};
  assign stream_start = (state_q == B_OWN) && stream_startable;

  gv_ntt_setup_stream #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_stream (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .take_i          (stream_take),
      .start_i         (stream_start),
      .log_m_i         (cmd_q.log_m),
      .inverse_i       (cmd_q.inverse),
      .push_i          (result_entry && is_weight),
      .push_data_i     (result_data),
      .pad_i           (stream_pad && elems_done),
      .release_i       (stream_release),
      .quiet_i         (quiet_q),
      .owned_o         (stream_owned),
      .startable_o     (stream_startable),
      .outputs_done_o  (outputs_done),
      .core_lost_o     (core_lost),
      .out_write_o     (out_write),
      .out_addr_o      (out_addr),
      .out_data_o      (out_data),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_stall_q <= '0;
    end else if (!(state_q inside {B_OWN, B_TAIL}) || !stream_owned || out_write) begin
      core_stall_q <= '0;
    end else begin
      core_stall_q <= core_stall_q + 1'b1;
    end
  end

  // WRITTEN ENTRIES
  assign elems_done = (written == IDX_BITS'(weight_size));

  // CONTROL
  logic done_q, miss_q, fault_q, core_fail_q, core_failed_q;
  logic [FIELD_BITS-1:0] scalar_a, scalar_b;
  logic scalar_last;

  // Operands of the short chains: the check h * R2 then times shift_inv,
  // the base conversion x * R2, and sigma^(M-1) by squarings of sigma and a
  // last product by sigma^-1.
  always_comb begin
    scalar_a = c_q;
    scalar_b = c_q;
    unique case (cmd_q.kind)
      CMD_CHECK: begin
        scalar_a = (scalar_done_q == '0) ? shift_i : c_q;
        scalar_b = (scalar_done_q == '0) ? MONT_R2 : hinv_i;
      end
      CMD_FACTOR: begin
        scalar_a = (cmd_q.group == GROUP_H) ? shift_i : hinv_i;
        scalar_b = MONT_R2;
      end
      default: begin
        if (scalar_done_q == '0) begin
          scalar_a = SIGMA_MONT;
          scalar_b = SIGMA_MONT;
        end else if (scalar_done_q == scalar_count_q - 1'b1) begin
          scalar_b = SIGMA_INV_MONT;
        end
      end
    endcase
  end

  assign scalar_last = (scalar_done_q + 1'b1 == scalar_count_q);
  assign stream_take = result_scalar && scalar_last && is_weight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= B_IDLE;
      cmd_q <= '0;
      quiet_q <= 1'b0;
      table_q <= '0;
      issue_block_q <= '0;
      issue_m_q <= '0;
      issue_j_q <= '0;
      fail_seen_q <= '0;
      scalar_count_q <= '0;
      scalar_done_q <= '0;
      scalar_wait_q <= 1'b0;
      check_ok_q <= 1'b0;
      c_q <= '0;
      restart_base_q <= '0;
      g_q <= '0;
      g_valid_q <= '0;
      g_block_q <= '0;
      square_block_q <= '0;
      direct_valid_q <= 1'b0;
      direct_a_q <= '0;
      direct_b_q <= '0;
      direct_kind_q <= PROD_ENTRY;
      done_q <= 1'b0;
      miss_q <= 1'b0;
      fault_q <= 1'b0;
      core_fail_q <= 1'b0;
      core_failed_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      miss_q <= 1'b0;
      fault_q <= 1'b0;
      core_fail_q <= 1'b0;
      // direct slot
      if (direct_take) direct_valid_q <= 1'b0;

      // powers of the base
      if (result_square) begin
        g_q[square_block_q[0]] <= result_data;
        g_block_q[square_block_q[0]] <= square_block_q;
        g_valid_q[square_block_q[0]] <= 1'b1;
      end

      // short chains
      if (result_scalar) begin
        scalar_wait_q <= 1'b0;
        scalar_done_q <= scalar_done_q + 1'b1;
        check_ok_q <= result_one;
        if (is_factor) begin
          restart_base_q <= result_data;
          g_q[0] <= result_data;
          g_block_q[0] <= '0;
          g_valid_q[0] <= 1'b1;
        end else begin
          c_q <= result_data;
        end
      end

      unique case (state_q)
        B_IDLE: begin
          quiet_q <= 1'b0;
          core_failed_q <= 1'b0;
          if (cmd_valid_i && !cancel_i) begin
            cmd_q <= cmd_i;
            fail_seen_q <= '0;
            table_q <= '0;
            state_q <= B_START;
          end
        end

        // every attempt starts here, at table_q
        B_START: begin
          quiet_q <= 1'b0;
          core_failed_q <= 1'b0;
          issue_block_q <= first_block;
          issue_m_q <= '0;
          issue_j_q <= '0;
          scalar_done_q <= '0;
          scalar_wait_q <= 1'b0;
          g_valid_q <= '0;
          c_q <= MONT_ONE;
          if (is_factor && cmd_q.group == GROUP_HINV) c_q <= INV_POW2_MONT[log_n_i];
          unique case (cmd_q.kind)
            CMD_CHECK: begin
              scalar_count_q <= (LOG_BITS + 1)'(2);
              state_q <= B_SCALAR;
            end
            CMD_TWIDDLE: state_q <= B_TABLE;
            CMD_FACTOR: begin
              if (cmd_q.group == GROUP_W) begin
                state_q <= B_TABLE;
              end else if (table_q == '0) begin
                scalar_count_q <= (LOG_BITS + 1)'(1);
                state_q <= B_SCALAR;
              end else begin
                g_q[0] <= restart_base_q;
                g_block_q[0] <= BLOCK_BITS'({table_q, 3'b000});
                g_valid_q[0] <= 1'b1;
                state_q <= B_TABLE;
              end
            end
            default: begin
              scalar_count_q <= (LOG_BITS + 1)'(cmd_q.log_m) + 1'b1;
              state_q <= B_SCALAR;
            end
          endcase
        end

        B_SCALAR: begin
          if (!scalar_wait_q && !result_scalar && !direct_valid_q &&
              (scalar_done_q != scalar_count_q)) begin
            direct_valid_q <= 1'b1;
            direct_a_q <= scalar_a;
            direct_b_q <= scalar_b;
            direct_kind_q <= PROD_SCALAR;
            scalar_wait_q <= 1'b1;
          end
          if (result_scalar && scalar_last) begin
            unique case (cmd_q.kind)
              CMD_CHECK: state_q <= B_DONE;
              CMD_WEIGHT: begin
                g_q[0] <= SIGMA_INV_MONT;
                g_block_q[0] <= '0;
                g_valid_q[0] <= 1'b1;
                state_q <= B_OWN;
              end
              default:   state_q <= B_TABLE;
            endcase
          end
        end

        B_OWN: begin
          if (stream_startable) state_q <= B_TABLE;
        end

        // first entry of a table, once the table before it is written
        B_TABLE: begin
          if (drained) begin
            direct_valid_q <= 1'b1;
            direct_a_q <= (table_q == '0) ? c_q : MONT_ONE;
            direct_b_q <= MONT_ONE;
            direct_kind_q <= PROD_ENTRY;
            issue_m_q <= '0;
            issue_j_q <= '0;
            state_q <= B_BLOCK;
          end
        end

        // A table is done only when its last entry is written, so that a
        // failure before then restarts this table and not the next one.
        B_NEXT: begin
          if (drained) begin
            table_q <= table_q + 1'b1;
            state_q <= B_TABLE;
          end
        end

        // one free read slot per block, for the square of the next base power
        B_BLOCK: begin
          if (!chained) begin
            g_q[issue_block_q[0]] <= g_const;
            g_block_q[issue_block_q[0]] <= issue_block_q;
            g_valid_q[issue_block_q[0]] <= 1'b1;
            state_q <= B_READ;
          end else if (g_ready && !direct_valid_q) begin
            if (issue_m_q == '0) restart_base_q <= g_issue;
            if (has_next_block) begin
              direct_valid_q <= 1'b1;
              direct_a_q <= g_issue;
              direct_b_q <= g_issue;
              direct_kind_q <= PROD_SQUARE;
              square_block_q <= issue_block_q + 1'b1;
            end
            state_q <= B_READ;
          end
        end

        B_READ: begin
          if (read_issue) begin
            if (issue_j_q == block_mask) begin
              issue_j_q <= '0;
              issue_block_q <= issue_block_q + 1'b1;
              if (issue_m_q + 1'b1 != table_blocks) begin
                issue_m_q <= issue_m_q + 1'b1;
                state_q   <= B_BLOCK;
              end else if (table_q != last_table) begin
                state_q <= B_NEXT;
              end else begin
                state_q <= B_TAIL;
              end
            end else begin
              issue_j_q <= issue_j_q + 1'b1;
            end
          end
        end

        B_TAIL: begin
          if (drained) begin
            unique case (cmd_q.kind)
              CMD_TWIDDLE: state_q <= B_COPY;
              CMD_WEIGHT: begin
                if (outputs_done) state_q <= B_FLUSH;
              end
              default: state_q <= B_DONE;
            endcase
          end
        end

        B_COPY: begin
          if (copy_last) state_q <= B_COPY_END;
        end

        B_COPY_END: begin
          if (drained) state_q <= B_DONE;
        end

        B_FLUSH: begin
          if (!stream_owned) state_q <= B_DONE;
        end

        B_DONE: begin
          done_q  <= 1'b1;
          state_q <= B_IDLE;
        end

        B_FAIL, B_CANCEL: begin
          direct_valid_q <= 1'b0;
          if (!stream_owned && drained) begin
            if (state_q == B_CANCEL) begin
              state_q <= B_IDLE;
            end else if (core_failed_q) begin
              // Setup retries this command after a twiddle build, because
              // the lost word can be a stage twiddle, which a weights
              // attempt does not rewrite.
              core_fail_q <= 1'b1;
              state_q <= B_IDLE;
            end else if (fail_seen_q[fail_unit]) begin
              fault_q <= 1'b1;
              state_q <= B_IDLE;
            end else begin
              fail_seen_q[fail_unit] <= 1'b1;
              state_q <= B_START;
            end
          end
        end

        default: state_q <= B_IDLE;
      endcase

      // A failed attempt drops what is in flight and starts again at its
      // table. A cancel stops the command.
      if (fail_now) begin
        quiet_q <= 1'b1;
        direct_valid_q <= 1'b0;
        miss_q <= result_mismatch && is_factor;
        core_failed_q <= core_word_lost;
        state_q <= B_FAIL;
      end
      if (cancel_i && (state_q != B_IDLE)) begin
        quiet_q <= 1'b1;
        direct_valid_q <= 1'b0;
        done_q <= 1'b0;
        core_fail_q <= 1'b0;
        state_q <= B_CANCEL;
      end
    end
  end

  assign busy_o = (state_q != B_IDLE);
  assign done_o = done_q;
  assign check_ok_o = check_ok_q;
  assign miss_o = miss_q;
  assign fault_o = fault_q;
  assign core_fail_o = core_fail_q;

  // ASSERTIONS
  `GV_ASSERT(build_power_of_block,
             back_product |-> g_valid_q[back_block[0]] && (g_block_q[back_block[0]] == back_block))
  `GV_ASSERT(build_copy_twiddle, copy_read || copy_start |-> is_twiddle)
  `GV_ASSERT(build_quiet_idle, (state_q == B_IDLE) |-> !tbl_re_o && !tbl_we_o && !build_valid_o)
  `GV_ASSERT(build_weight_size, is_weight && (state_q == B_SCALAR) |-> (cmd_q.log_m != '0))
  `GV_ASSERT(build_size_range, (state_q == B_START) |-> (int'(log_n_i) <= LOG_MAX))
  `GV_ASSERT(build_stream_weights, stream_owned |-> is_weight)
  `GV_ASSERT(build_core_fail_weights, core_fail_o |-> is_weight && !busy_o)
  `GV_ASSERT_KNOWN(build_core_lost_known, core_ecc_lost_i)

endmodule
