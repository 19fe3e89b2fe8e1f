// Batch inversion by Montgomery's trick for three batches in flight, plus single inversions.
module gv_finv
  import gv_pkg::*;
  import gv_finv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BATCH_MAX = 256,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1,
    parameter logic [FIELD_BITS-1:0] MONT_ONE = '0,
    parameter logic [FIELD_BITS-1:0] MONT_R3 = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic pass_start_i,

    // Denominators from the scheduler
    input  logic                       den_valid_i,
    output logic                       den_ready_o,
    input  den_meta_t                  den_meta_i,
    input  logic      [FIELD_BITS-1:0] den_value_i,

    // Inverses to the adder
    output logic                       inv_valid_o,
    input  logic                       inv_ready_i,
    output inv_meta_t                  inv_meta_o,
    output logic      [FIELD_BITS-1:0] inv_value_o,
    output logic                       inv_idle_o,

    // Single inversions for the reduction
    input  logic                  sinv_req_valid_i,
    output logic                  sinv_req_ready_o,
    input  logic [FIELD_BITS-1:0] sinv_req_value_i,
    output logic                  sinv_rsp_valid_o,
    output logic [FIELD_BITS-1:0] sinv_rsp_value_o,
    output logic                  sinv_rsp_zero_o,

    // Multiplier, tree and back pass
    output logic                        mulb_req_valid_o,
    input  logic                        mulb_req_ready_i,
    output fmul_ctrl_t                  mulb_req_ctrl_o,
    output logic       [FIELD_BITS-1:0] mulb_req_a_o,
    output logic       [FIELD_BITS-1:0] mulb_req_b_o,
    output logic       [FIELD_BITS-1:0] mulb_req_c_o,
    output logic       [FIELD_BITS-1:0] mulb_req_d_o,
    input  logic                        mulb_res_valid_i,

    // Multiplier, forward lanes
    output logic                        mulf_req_valid_o,
    input  logic                        mulf_req_ready_i,
    output fmul_ctrl_t                  mulf_req_ctrl_o,
    output logic       [FIELD_BITS-1:0] mulf_req_a_o,
    output logic       [FIELD_BITS-1:0] mulf_req_b_o,
    output logic       [FIELD_BITS-1:0] mulf_req_c_o,
    output logic       [FIELD_BITS-1:0] mulf_req_d_o,
    input  logic                        mulf_res_valid_i,

    input logic [FMUL_TAG_BITS-1:0] mul_res_tag_i,
    input logic [   FIELD_BITS-1:0] mul_res_data_i,

    output logic win_fail_o,
    output logic idle_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int LANES = lane_count(FIELD_BITS, BATCH_MAX);
  localparam int LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int PRE_DEPTH = prefix_depth(BATCH_MAX, LANES);
  localparam int PRE_ADDR_BITS = $clog2(PRE_DEPTH);
  localparam int DEN_ADDR_BITS = (BATCH_MAX > 1) ? $clog2(BATCH_MAX) : 1;
  localparam int OUT_DEPTH = 16;
  localparam int OUT_COUNT_BITS = $clog2(OUT_DEPTH + 1);
  localparam int OUT_WIDTH = 1 + $bits(inv_meta_t) + FE;
  localparam int PENDING_BITS = 8;

  typedef enum logic [2:0] {
    CTX_FREE,
    CTX_FWD,     // taking denominators
    CTX_CLOSED,  // waiting for its forward products and the tree
    CTX_UP,      // tree and root inversion
    CTX_HELD,    // root inverted, waiting for the back pass
    CTX_DOWN     // inverse tree and back pass
  } ctx_state_e;

  // Tag fields and every address must fit the fixed tag layout.
  if (PRE_DEPTH > (1 << TAG_ADDR_BITS) || 2 * LANES > (1 << TAG_POS_BITS) || LANES > MAX_LANES ||
      $bits(
          back_tag_t
      ) > FMUL_TAG_BITS || $bits(
          fwd_tag_t
      ) > FMUL_TAG_BITS || BATCH_MAX > MAX_BATCH) begin : g_tag_check
    $error(
        "gv_finv: tag fields too narrow for FIELD_BITS %0d, BATCH_MAX %0d", FIELD_BITS, BATCH_MAX
    );
  end

  // CONTEXTS
  ctx_state_e [BATCH_CTX-1:0] ctx_state_q;
  logic [BATCH_CTX-1:0][BATCH_ID_BITS-1:0] ctx_batch_q;
  logic [BATCH_CTX-1:0][SLOT_COUNT_BITS-1:0] ctx_count_q;
  logic [BATCH_CTX-1:0][LANE_BITS-1:0] ctx_lane_q;
  logic [BATCH_CTX-1:0] ctx_batch_parity_q;  // even over the batch id
  logic [BATCH_CTX-1:0] ctx_count_parity_q;  // even over count and lane
  logic [BATCH_CTX-1:0][SLOT_COUNT_BITS-1:0] fwd_pending_q;  // slots taken whose prefix has not landed
  logic [BATCH_ID_BITS-1:0] fwd_ptr_q, up_ptr_q, down_ptr_q;

  function automatic logic [BATCH_ID_BITS-1:0] next_ctx(input logic [BATCH_ID_BITS-1:0] ctx);
    return (ctx == BATCH_ID_BITS'(BATCH_CTX - 1)) ? '0 : ctx + 1'b1;
  endfunction

  // Indexed reads go through views with an entry for every code of a batch
  // id, so that none passes the end. The padding is never selected.
  ctx_state_e [CTX_ROWS-1:0]                      state_view;
  logic       [CTX_ROWS-1:0][  BATCH_ID_BITS-1:0] batch_view;
  logic       [CTX_ROWS-1:0]                      batch_parity_view;
  logic       [CTX_ROWS-1:0][SLOT_COUNT_BITS-1:0] count_view;
  logic       [CTX_ROWS-1:0][      LANE_BITS-1:0] lane_view;
  logic       [CTX_ROWS-1:0][SLOT_COUNT_BITS-1:0] pending_view;

  always_comb begin
    state_view = {CTX_ROWS{CTX_FREE}};
    batch_view = '0;
    batch_parity_view = '0;
    count_view = '0;
    lane_view = '0;
    pending_view = '0;
    state_view[BATCH_CTX-1:0] = ctx_state_q;
    batch_view[BATCH_CTX-1:0] = ctx_batch_q;
    batch_parity_view[BATCH_CTX-1:0] = ctx_batch_parity_q;
    count_view[BATCH_CTX-1:0] = ctx_count_q;
    lane_view[BATCH_CTX-1:0] = ctx_lane_q;
    pending_view[BATCH_CTX-1:0] = fwd_pending_q;
  end

  // Stage handshakes
  logic fwd_slot, fwd_close, fwd_zero, fwd_busy, fwd_parity_error;
  logic [BATCH_ID_BITS-1:0] fwd_seq_ctx;
  logic [BATCH_CTX-1:0] ctx_closed;
  logic [SLOT_COUNT_BITS-1:0] fwd_close_count;
  logic [LANE_BITS-1:0] fwd_close_lane;
  logic up_start, up_busy, up_done, up_zero;
  logic [BATCH_ID_BITS-1:0] up_ctx;
  logic down_start, down_busy, down_done;
  logic [BATCH_ID_BITS-1:0] down_ctx;
  logic sinv_active_q;
  logic fwd_res;
  fwd_tag_t fwd_res_tag;

  // Batch ids restart at 0 in every pass, so the context pointers do too.
  logic clear;
  assign clear = flush_i || pass_start_i;

  logic fwd_ctx_open;
  assign fwd_ctx_open = (state_view[fwd_ptr_q] == CTX_FREE) || (state_view[fwd_ptr_q] == CTX_FWD);

  for (genvar ctx = 0; ctx < BATCH_CTX; ctx++) begin : g_closed
    assign ctx_closed[ctx] = (ctx_state_q[ctx] == CTX_CLOSED);
  end

  // A closed batch takes the tree once the sequencer has moved on and its
  // forward products have landed, and the inverter is free. Batches go
  // ahead of a waiting single inversion.
  assign up_start = !flush_i && (state_view[up_ptr_q] == CTX_CLOSED) &&
                    (fwd_seq_ctx != up_ptr_q) && (pending_view[up_ptr_q] == '0) && !up_busy &&
                    !sinv_active_q;
  assign down_start = !flush_i && (state_view[down_ptr_q] == CTX_HELD) && !down_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_state_q <= {BATCH_CTX{CTX_FREE}};
      ctx_batch_q <= '0;
      ctx_count_q <= '0;
      ctx_lane_q <= '0;
      ctx_batch_parity_q <= '0;
      ctx_count_parity_q <= '0;
      fwd_pending_q <= '0;
      fwd_ptr_q <= '0;
      up_ptr_q <= '0;
      down_ptr_q <= '0;
    end else if (clear) begin
      ctx_state_q <= {BATCH_CTX{CTX_FREE}};
      fwd_pending_q <= '0;
      fwd_ptr_q <= '0;
      up_ptr_q <= '0;
      down_ptr_q <= '0;
    end else begin
      for (int ctx = 0; ctx < BATCH_CTX; ctx++) begin
        fwd_pending_q[ctx] <= fwd_pending_q[ctx] +
            SLOT_COUNT_BITS'(fwd_slot && fwd_ptr_q == BATCH_ID_BITS'(ctx)) -
            SLOT_COUNT_BITS'(fwd_res && fwd_res_tag.ctx == BATCH_ID_BITS'(ctx));
      end

      if (fwd_slot && state_view[fwd_ptr_q] == CTX_FREE) begin
        ctx_state_q[fwd_ptr_q] <= CTX_FWD;
        ctx_batch_q[fwd_ptr_q] <= den_meta_i.batch;
        ctx_batch_parity_q[fwd_ptr_q] <= ^den_meta_i.batch;
      end
      if (fwd_close) begin
        ctx_state_q[fwd_ptr_q] <= CTX_CLOSED;
        ctx_count_q[fwd_ptr_q] <= fwd_close_count;
        ctx_lane_q[fwd_ptr_q] <= fwd_close_lane;
        ctx_count_parity_q[fwd_ptr_q] <= ^{fwd_close_count, fwd_close_lane};
        fwd_ptr_q <= next_ctx(fwd_ptr_q);
      end

      if (up_start) begin
        ctx_state_q[up_ptr_q] <= CTX_UP;
        up_ptr_q <= next_ctx(up_ptr_q);
      end
      if (up_done) begin
        ctx_state_q[up_ctx] <= CTX_HELD;
      end

      if (down_start) begin
        ctx_state_q[down_ptr_q] <= CTX_DOWN;
        down_ptr_q <= next_ctx(down_ptr_q);
      end
      if (down_done) begin
        ctx_state_q[down_ctx] <= CTX_FREE;
      end
    end
  end

  // CONTEXT RAMS
  // Per context: one prefix RAM (slot prefixes, lane products, tree nodes,
  // running inverses) and one denominator RAM. Every stage owns a
  // different context, so each port has one user at a time.
  logic fwd_den_we, fwd_den_re, fwd_pre_re, up_pre_re, up_pre_we, down_pre_re, down_den_re;
  logic [BATCH_ID_BITS-1:0] fwd_den_wctx, fwd_den_rctx, fwd_pre_ctx;
  logic [DEN_ADDR_BITS-1:0] fwd_den_waddr, fwd_den_raddr, down_den_addr;
  logic [FE-1:0] fwd_den_wdata, up_pre_wdata;
  logic [TAG_ADDR_BITS-1:0] fwd_pre_addr, up_pre_raddr, up_pre_waddr, down_pre_raddr;
  logic [BATCH_CTX-1:0][FE-1:0] pre_rdata, den_rdata;

  // Result writes
  logic res_we;
  logic [BATCH_ID_BITS-1:0] res_ctx;
  logic [TAG_ADDR_BITS-1:0] res_addr;
  back_tag_t back_tag;
  logic back_res;

  for (genvar ctx = 0; ctx < BATCH_CTX; ctx++) begin : g_ctx
    logic pre_re, pre_we, den_re, den_we;
    logic [TAG_ADDR_BITS-1:0] pre_raddr, pre_waddr;
    logic [DEN_ADDR_BITS-1:0] den_raddr;
    logic [FE-1:0] pre_wdata;

    always_comb begin
      pre_re = 1'b0;
      pre_raddr = '0;
      if (fwd_pre_re && fwd_pre_ctx == BATCH_ID_BITS'(ctx)) begin
        pre_re = 1'b1;
        pre_raddr = fwd_pre_addr;
      end else if (up_pre_re && up_ctx == BATCH_ID_BITS'(ctx)) begin
        pre_re = 1'b1;
        pre_raddr = up_pre_raddr;
      end else if (down_pre_re && down_ctx == BATCH_ID_BITS'(ctx)) begin
        pre_re = 1'b1;
        pre_raddr = down_pre_raddr;
      end

      pre_we = 1'b0;
      pre_waddr = res_addr;
      pre_wdata = mul_res_data_i;
      if (res_we && res_ctx == BATCH_ID_BITS'(ctx)) begin
        pre_we = 1'b1;
      end else if (up_pre_we && up_ctx == BATCH_ID_BITS'(ctx)) begin
        pre_we = 1'b1;
        pre_waddr = up_pre_waddr;
        pre_wdata = up_pre_wdata;
      end
    end

    assign den_we = fwd_den_we && fwd_den_wctx == BATCH_ID_BITS'(ctx);
    assign den_re = (fwd_den_re && fwd_den_rctx == BATCH_ID_BITS'(ctx)) ||
                    (down_den_re && down_ctx == BATCH_ID_BITS'(ctx));
    assign den_raddr = (fwd_den_re && fwd_den_rctx == BATCH_ID_BITS'(ctx)) ? fwd_den_raddr
                                                                           : down_den_addr;

    gv_ram_1r1w #(
        .WIDTH(FE),
        .DEPTH(PRE_DEPTH)
    ) u_prefix_ram (
        .clk_i  (clk_i),
        .we_i   (pre_we),
        .waddr_i(PRE_ADDR_BITS'(pre_waddr)),
        .wdata_i(pre_wdata),
        .re_i   (pre_re),
        .raddr_i(PRE_ADDR_BITS'(pre_raddr)),
        .rdata_o(pre_rdata[ctx])
    );

    gv_ram_1r1w #(
        .WIDTH(FE),
        .DEPTH(BATCH_MAX)
    ) u_den_ram (
        .clk_i  (clk_i),
        .we_i   (den_we),
        .waddr_i(fwd_den_waddr),
        .wdata_i(fwd_den_wdata),
        .re_i   (den_re),
        .raddr_i(den_raddr),
        .rdata_o(den_rdata[ctx])
    );

    `GV_ASSERT(ctx_one_reader, $onehot0(
               {
                 fwd_pre_re && fwd_pre_ctx == BATCH_ID_BITS'(ctx),
                 up_pre_re && up_ctx == BATCH_ID_BITS'(ctx),
                 down_pre_re && down_ctx == BATCH_ID_BITS'(ctx)
               }
               ))
    `GV_ASSERT(ctx_one_den_reader,
               !(fwd_den_re && fwd_den_rctx == BATCH_ID_BITS'(ctx) &&
                 down_den_re && down_ctx == BATCH_ID_BITS'(ctx)))
    `GV_ASSERT(
        ctx_one_writer,
        !(res_we && res_ctx == BATCH_ID_BITS'(ctx) && up_pre_we && up_ctx == BATCH_ID_BITS'(ctx)))
  end

  // FORWARD LANES
  gv_finv_fwd #(
      .FIELD_BITS(FIELD_BITS),
      .BATCH_MAX (BATCH_MAX),
      .LANES     (LANES),
      .MONT_ONE  (MONT_ONE)
  ) u_fwd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .den_valid_i    (den_valid_i),
      .den_ready_o    (den_ready_o),
      .den_meta_i     (den_meta_i),
      .den_value_i    (den_value_i),
      .ctx_i          (fwd_ptr_q),
      .ctx_open_i     (fwd_ctx_open),
      .slot_taken_o   (fwd_slot),
      .close_taken_o  (fwd_close),
      .close_count_o  (fwd_close_count),
      .close_lane_o   (fwd_close_lane),
      .ctx_closed_i   (ctx_closed),
      .ctx_count_i    (ctx_count_q),
      .den_we_o       (fwd_den_we),
      .den_wctx_o     (fwd_den_wctx),
      .den_waddr_o    (fwd_den_waddr),
      .den_wdata_o    (fwd_den_wdata),
      .den_re_o       (fwd_den_re),
      .den_rctx_o     (fwd_den_rctx),
      .den_raddr_o    (fwd_den_raddr),
      .den_rdata_i    (den_rdata),
      .pre_re_o       (fwd_pre_re),
      .pre_ctx_o      (fwd_pre_ctx),
      .pre_addr_o     (fwd_pre_addr),
      .pre_rdata_i    (pre_rdata),
      .mul_req_valid_o(mulf_req_valid_o),
      .mul_req_ready_i(mulf_req_ready_i),
      .mul_req_ctrl_o (mulf_req_ctrl_o),
      .mul_req_a_o    (mulf_req_a_o),
      .mul_req_b_o    (mulf_req_b_o),
      .mul_res_valid_i(fwd_res),
      .res_lane_i     (fwd_res_tag.lane),
      .seq_ctx_o      (fwd_seq_ctx),
      .parity_error_o (fwd_parity_error),
      .zero_o         (fwd_zero),
      .busy_o         (fwd_busy)
  );

  assign mulf_req_c_o = '0;
  assign mulf_req_d_o = '0;

  // TREE AND ROOT INVERSION
  logic up_cand_valid, up_cand_pop;
  logic [FE-1:0] up_cand_a, up_cand_b;
  logic [FMUL_TAG_BITS-1:0] up_cand_tag;
  logic up_res;
  logic up_inv_start;
  logic [FE-1:0] up_inv_value;

  logic inv_start, inv_busy, inv_done, inv_zero;
  logic [FE-1:0] inv_value, inv_result;

  gv_finv_up #(
      .FIELD_BITS(FIELD_BITS),
      .BATCH_MAX (BATCH_MAX),
      .LANES     (LANES)
  ) u_up (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (up_start),
      .ctx_i       (up_ptr_q),
      .count_i     (count_view[up_ptr_q]),
      .ctx_o       (up_ctx),
      .busy_o      (up_busy),
      .done_o      (up_done),
      .zero_o      (up_zero),
      .pre_re_o    (up_pre_re),
      .pre_raddr_o (up_pre_raddr),
      .pre_rdata_i (pre_rdata),
      .pre_we_o    (up_pre_we),
      .pre_waddr_o (up_pre_waddr),
      .pre_wdata_o (up_pre_wdata),
      .cand_valid_o(up_cand_valid),
      .cand_pop_i  (up_cand_pop),
      .cand_a_o    (up_cand_a),
      .cand_b_o    (up_cand_b),
      .cand_tag_o  (up_cand_tag),
      .res_valid_i (up_res),
      .res_pos_i   (back_tag.pos),
      .inv_start_o (up_inv_start),
      .inv_value_o (up_inv_value),
      .inv_done_i  (inv_done && !sinv_active_q),
      .inv_result_i(inv_result),
      .inv_zero_i  (inv_zero)
  );

  // SINGLE INVERSIONS
  // Served only while no batch holds or waits for the inverter.
  logic sinv_take;
  logic sinv_fix_valid_q;
  logic [FE-1:0] sinv_fix_value_q;
  logic sinv_fix_pop;
  logic sinv_res;

  assign sinv_req_ready_o = !flush_i && !sinv_active_q && !up_busy && !inv_busy &&
                            (state_view[up_ptr_q] != CTX_CLOSED);
  assign sinv_take = sinv_req_valid_i && sinv_req_ready_o;

  assign inv_start = up_inv_start || sinv_take;
  assign inv_value = sinv_take ? sinv_req_value_i : up_inv_value;

  gv_finv_inv #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD)
  ) u_inv (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .start_i (inv_start),
      .value_i (inv_value),
      .busy_o  (inv_busy),
      .done_o  (inv_done),
      .result_o(inv_result),
      .zero_o  (inv_zero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sinv_active_q <= 1'b0;
      sinv_fix_valid_q <= 1'b0;
      sinv_rsp_valid_o <= 1'b0;
      sinv_rsp_zero_o <= 1'b0;
    end else if (flush_i) begin
      sinv_active_q <= 1'b0;
      sinv_rsp_valid_o <= 1'b0;
      sinv_rsp_zero_o <= 1'b0;
      if (sinv_fix_pop) begin
        sinv_fix_valid_q <= 1'b0;
      end
    end else begin
      sinv_rsp_valid_o <= 1'b0;
      sinv_rsp_zero_o  <= 1'b0;
      if (sinv_take) begin
        sinv_active_q <= 1'b1;
      end
      if (sinv_active_q && inv_done) begin
        if (inv_zero) begin
          sinv_active_q <= 1'b0;
          sinv_rsp_valid_o <= 1'b1;
          sinv_rsp_zero_o <= 1'b1;
        end else begin
          sinv_fix_valid_q <= 1'b1;
        end
      end
      if (sinv_fix_pop) begin
        sinv_fix_valid_q <= 1'b0;
      end
      if (sinv_res) begin
        sinv_active_q <= 1'b0;
        sinv_rsp_valid_o <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sinv_active_q && inv_done) begin
      sinv_fix_value_q <= inv_result;
    end
    if (sinv_res) begin
      sinv_rsp_value_o <= mul_res_data_i;
    end else if (sinv_active_q && inv_done && inv_zero) begin
      sinv_rsp_value_o <= '0;
    end
  end

  // INVERSE TREE AND BACK PASS
  logic down_cand_valid, down_cand_pop;
  logic [FE-1:0] down_cand_a, down_cand_b;
  logic [FMUL_TAG_BITS-1:0] down_cand_tag;
  logic down_res;
  logic [OUT_COUNT_BITS-1:0] out_count;
  logic out_push;

  gv_finv_down #(
      .FIELD_BITS(FIELD_BITS),
      .BATCH_MAX (BATCH_MAX),
      .LANES     (LANES),
      .OUT_DEPTH (OUT_DEPTH),
      .MONT_ONE  (MONT_ONE),
      .MONT_R3   (MONT_R3)
  ) u_down (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (down_start),
      .ctx_i       (down_ptr_q),
      .count_i     (count_view[down_ptr_q]),
      .count_lane_i(lane_view[down_ptr_q]),
      .ctx_o       (down_ctx),
      .busy_o      (down_busy),
      .done_o      (down_done),
      .pre_re_o    (down_pre_re),
      .pre_raddr_o (down_pre_raddr),
      .pre_rdata_i (pre_rdata),
      .den_re_o    (down_den_re),
      .den_raddr_o (down_den_addr),
      .den_rdata_i (den_rdata),
      .cand_valid_o(down_cand_valid),
      .cand_pop_i  (down_cand_pop),
      .cand_a_o    (down_cand_a),
      .cand_b_o    (down_cand_b),
      .cand_tag_o  (down_cand_tag),
      .res_valid_i (down_res),
      .res_kind_i  (back_tag.kind),
      .res_pos_i   (back_tag.pos),
      .out_count_i (out_count),
      .out_push_i  (out_push)
  );

  // BACK-PASS CLIENT ARBITER
  // Tree first, because the inverter waits on it, then the single-inversion
  // fix-up, then the back pass. The grant holds while the multiplier stalls,
  // so the request never changes under valid.
  typedef enum logic [1:0] {
    GRANT_UP,
    GRANT_SINV,
    GRANT_DOWN
  } grant_e;

  grant_e grant, grant_q;
  logic grant_hold_q;
  logic mulb_take;

  always_comb begin
    if (grant_hold_q) begin
      grant = grant_q;
    end else if (up_cand_valid) begin
      grant = GRANT_UP;
    end else if (sinv_fix_valid_q) begin
      grant = GRANT_SINV;
    end else begin
      grant = GRANT_DOWN;
    end
  end

  always_comb begin
    mulb_req_ctrl_o = '0;
    mulb_req_ctrl_o.pre = PRE_PASS;
    mulb_req_ctrl_o.post = POST_PASS;
    unique case (grant)
      GRANT_UP: begin
        mulb_req_valid_o = up_cand_valid;
        mulb_req_a_o = up_cand_a;
        mulb_req_b_o = up_cand_b;
        mulb_req_ctrl_o.tag = up_cand_tag;
      end
      GRANT_SINV: begin
        mulb_req_valid_o = sinv_fix_valid_q;
        mulb_req_a_o = sinv_fix_value_q;
        mulb_req_b_o = MONT_R3;
        mulb_req_ctrl_o.tag = FMUL_TAG_BITS'(back_tag_t'{kind: TAG_SINV, addr: '0, pos: '0});
      end
      default: begin
        mulb_req_valid_o = down_cand_valid;
        mulb_req_a_o = down_cand_a;
        mulb_req_b_o = down_cand_b;
        mulb_req_ctrl_o.tag = down_cand_tag;
      end
    endcase
  end

  assign mulb_req_c_o = '0;
  assign mulb_req_d_o = '0;
  assign mulb_take = mulb_req_valid_o && mulb_req_ready_i;
  assign up_cand_pop = mulb_take && (grant == GRANT_UP);
  assign sinv_fix_pop = mulb_take && (grant == GRANT_SINV);
  assign down_cand_pop = mulb_take && (grant == GRANT_DOWN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= GRANT_UP;
      grant_hold_q <= 1'b0;
    end else begin
      grant_q <= grant;
      grant_hold_q <= mulb_req_valid_o && !mulb_req_ready_i;
    end
  end

  // RESULT ROUTING
  // Results come at fixed latency and are never held back. Those of a
  // flushed pass are dropped, and so are requests still queued at a flush,
  // which drain through the multiplier.
  assign back_tag = back_tag_t'(mul_res_tag_i[$bits(back_tag_t)-1:0]);
  assign fwd_res_tag = fwd_tag_t'(mul_res_tag_i[$bits(fwd_tag_t)-1:0]);
  assign fwd_res = mulf_res_valid_i && !flush_i;
  assign back_res = mulb_res_valid_i && !flush_i;

  assign up_res = back_res && (back_tag.kind == TAG_UP);
  assign down_res = back_res && (back_tag.kind inside {TAG_DOWN, TAG_QUPD, TAG_INV});
  assign sinv_res = back_res && (back_tag.kind == TAG_SINV);
  assign out_push = back_res && (back_tag.kind == TAG_INV);

  always_comb begin
    res_we   = 1'b0;
    res_ctx  = fwd_res_tag.ctx;
    res_addr = TAG_ADDR_BITS'(fwd_res_tag.slot) + TAG_ADDR_BITS'(LANES);
    if (fwd_res) begin
      res_we = 1'b1;
    end else if (up_res) begin
      res_we   = 1'b1;
      res_ctx  = up_ctx;
      res_addr = back_tag.addr;
    end else if (back_res && (back_tag.kind inside {TAG_DOWN, TAG_QUPD})) begin
      res_we   = 1'b1;
      res_ctx  = down_ctx;
      res_addr = back_tag.addr;
    end
  end

  // INVERSE QUEUE
  // The batch id keeps the parity it was stored with, and the slot and the
  // last flag from the tag are added to it.
  inv_meta_t out_meta;
  logic [OUT_WIDTH-1:0] out_in, out_out;
  logic out_in_ready, out_valid, out_in_parity, out_parity, out_error;

  assign out_meta.batch = batch_view[down_ctx];
  assign out_meta.slot = back_tag.addr[SLOT_BITS-1:0];
  assign out_meta.last = back_tag.pos[0];
  assign out_in_parity = batch_parity_view[down_ctx] ^ (^{out_meta.slot, out_meta.last});
  assign out_in = {out_in_parity, out_meta, mul_res_data_i};

  // A flush drains the queue instead of clearing it, and idle_o waits for it.
  gv_fifo #(
      .WIDTH(OUT_WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(inv_ready_i || flush_i),
      .out_data_o (out_out),
      .count_o    (out_count)
  );

  assign inv_valid_o = out_valid && !flush_i;
  assign out_parity  = out_out[OUT_WIDTH-1];
  assign inv_meta_o  = out_out[OUT_WIDTH-2-:$bits(inv_meta_t)];
  assign inv_value_o = out_out[FE-1:0];
  assign out_error   = inv_valid_o && inv_ready_i && (^{out_parity, inv_meta_o});

  // CONTEXT PARITY
  // Stored fields are checked every cycle while they are in use, so an
  // upset fails the window even if no later step reads the field.
  logic [BATCH_CTX-1:0] ctx_error;

  for (genvar ctx = 0; ctx < BATCH_CTX; ctx++) begin : g_ctx_parity
    logic batch_live, count_live;

    assign batch_live = (ctx_state_q[ctx] != CTX_FREE);
    assign count_live = batch_live && (ctx_state_q[ctx] != CTX_FWD);
    assign ctx_error[ctx] = (batch_live && (^{ctx_batch_parity_q[ctx], ctx_batch_q[ctx]})) ||
        (count_live && (^{ctx_count_parity_q[ctx], ctx_count_q[ctx], ctx_lane_q[ctx]}));
  end

  // STATUS
  logic [PENDING_BITS-1:0] mulb_pending_q, mulf_pending_q;
  logic fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mulb_pending_q <= '0;
      mulf_pending_q <= '0;
      fail_q <= 1'b0;
    end else begin
      mulb_pending_q <= mulb_pending_q + PENDING_BITS'(mulb_take) - PENDING_BITS'(mulb_res_valid_i);
      mulf_pending_q <= mulf_pending_q + PENDING_BITS'(mulf_req_valid_o && mulf_req_ready_i) -
                        PENDING_BITS'(mulf_res_valid_i);
      fail_q <= !flush_i && (fwd_zero || up_zero || fwd_parity_error || (ctx_error != '0) ||
                             out_error);
    end
  end

  logic ctx_all_free;
  always_comb begin
    ctx_all_free = 1'b1;
    for (int ctx = 0; ctx < BATCH_CTX; ctx++) begin
      if (ctx_state_q[ctx] != CTX_FREE) ctx_all_free = 1'b0;
    end
  end

  assign win_fail_o = fail_q;
  assign inv_idle_o = !up_busy && !sinv_active_q && (state_view[up_ptr_q] != CTX_CLOSED);
  assign idle_o = ctx_all_free && !fwd_busy && !up_busy && !down_busy && !inv_busy &&
                  !sinv_active_q && !sinv_fix_valid_q && !out_valid && (mulb_pending_q == '0) &&
                  (mulf_pending_q == '0);

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE_WITHDRAW(finv_inv, inv_valid_o, inv_ready_i, {inv_meta_o, inv_value_o},
                                flush_i)
  `GV_ASSERT_HANDSHAKE_WITHDRAW(finv_sinv_req, sinv_req_valid_i, sinv_req_ready_o,
                                sinv_req_value_i, flush_i)
  `GV_ASSERT_HANDSHAKE(finv_mulb, mulb_req_valid_o, mulb_req_ready_i, {
                       mulb_req_ctrl_o, mulb_req_a_o, mulb_req_b_o}, clk_i, rst_ni)
  `GV_ASSERT(finv_out_room, out_push |-> out_in_ready)
  `GV_ASSERT(finv_ctx_parity, ctx_error == '0)
  `GV_ASSERT(finv_out_parity, !out_error)
  `GV_ASSERT(finv_pass_idle, pass_start_i |-> idle_o)
  `GV_ASSERT(finv_res_expected_b, mulb_res_valid_i |-> (mulb_pending_q != '0))
  `GV_ASSERT(finv_res_expected_f, mulf_res_valid_i |-> (mulf_pending_q != '0))
  `GV_ASSERT(finv_one_result, !(mulb_res_valid_i && mulf_res_valid_i))
  `GV_ASSERT(finv_inv_owner, inv_start |-> !(up_inv_start && sinv_take))
  `GV_ASSERT(finv_sinv_one, sinv_take |-> !sinv_active_q)
  `GV_ASSERT(finv_zero_root_flag, (inv_done && !sinv_active_q && inv_zero) |-> up_zero)
  `GV_ASSERT_KNOWN(finv_ctl_known, {den_ready_o, inv_valid_o, sinv_req_ready_o, sinv_rsp_valid_o,
                                    mulb_req_valid_o, mulf_req_valid_o, idle_o, win_fail_o})

endmodule
