// Multithreaded XYZZ engine that reduces the buckets and folds the window into the total.
module gv_reduce_engine
  import gv_pkg::*;
  import gv_reduce_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int WINDOW_BITS = 13,
    parameter int SEGMENTS = 16,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1,
    parameter logic [FIELD_BITS-1:0] MONT_ONE = '0,
    parameter logic [FIELD_BITS-1:0] B_MONT = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,
    input logic total_init_i,
    input logic convert_i,
    input logic restore_i,
    input logic reject_i,

    // BUCKET READS
    output logic                   fetch_valid_o,
    input  logic                   fetch_ready_i,
    output logic [BUCKET_BITS-1:0] fetch_bucket_o,
    output logic [THREAD_BITS-1:0] fetch_thread_o,
    input  logic                   fetch_rsp_valid_i,
    input  logic [THREAD_BITS-1:0] fetch_rsp_thread_i,
    input  logic                   fetch_rsp_occupied_i,
    input  logic                   fetch_rsp_uncorrectable_i,
    input  logic [ FIELD_BITS-1:0] fetch_rsp_x_i,
    input  logic [ FIELD_BITS-1:0] fetch_rsp_y_i,

    // MULTIPLIER CLIENT
    output logic                           mul_req_valid_o,
    input  logic                           mul_req_ready_i,
    output fmul_ctrl_t                     mul_req_ctrl_o,
    output logic       [   FIELD_BITS-1:0] mul_req_a_o,
    output logic       [   FIELD_BITS-1:0] mul_req_b_o,
    output logic       [   FIELD_BITS-1:0] mul_req_c_o,
    output logic       [   FIELD_BITS-1:0] mul_req_d_o,
    input  logic                           mul_res_valid_i,
    input  logic       [FMUL_TAG_BITS-1:0] mul_res_tag_i,
    input  logic       [   FIELD_BITS-1:0] mul_res_data_i,

    // SINGLE INVERSION
    output logic                  sinv_req_valid_o,
    input  logic                  sinv_req_ready_i,
    output logic [FIELD_BITS-1:0] sinv_req_value_o,
    input  logic                  sinv_rsp_valid_i,
    input  logic [FIELD_BITS-1:0] sinv_rsp_value_i,
    input  logic                  sinv_rsp_zero_i,

    output logic                  fail_o,
    output logic                  perm_o,
    output logic                  finish_o,
    output logic [FIELD_BITS-1:0] result_x_o,
    output logic [FIELD_BITS-1:0] result_y_o,
    output logic                  result_inf_o,
    output logic                  total_changed_o,
    output logic                  idle_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int BUCKETS = num_buckets(WINDOW_BITS);
  localparam int SEGMENT_BUCKETS = BUCKETS / SEGMENTS;
  localparam int CONTEXTS = SEGMENTS + 2;
  localparam int JOIN_ID = SEGMENTS;
  localparam int SUM_ID = SEGMENTS + 1;
  localparam int REGS = CONTEXTS * 16;
  localparam int RF_ADDR_BITS = $clog2(REGS);
  localparam int SEGMENT_REGS = SEGMENTS * 16;
  localparam int SEGMENT_RF_BITS = $clog2(SEGMENT_REGS);
  localparam int SHARED_REGS = 32;
  localparam int SHARED_RF_BITS = $clog2(SHARED_REGS);
  localparam int SEG_ADDR_BITS = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int FMUL_LATENCY = fmul_latency(FIELD_BITS);
  localparam int LANE_DELAY = FMUL_LATENCY - MODADD_LATENCY;
  localparam int LANE_DEPTH = 1 << $clog2(LANE_DELAY + 1);
  localparam int LANE_PTR_BITS = $clog2(LANE_DEPTH);
  localparam int TAG_W = $bits(res_tag_t);
  localparam int ZERO_CHUNKS = (FE + 63) / 64;
  localparam int OUTSTANDING_BITS = 8;

  function automatic logic [RF_ADDR_BITS-1:0] rf_index(input logic [ADDR_BITS-1:0] addr);
    return RF_ADDR_BITS'({addr[ADDR_BITS-1:REG_BITS], 4'b0000}) | RF_ADDR_BITS'(addr[REG_BITS-1:0]);
  endfunction

  // CONTEXTS
  logic [CONTEXTS-1:0] issue_req, issue_grant, pipe_busy, sent, sent_flag;
  issue_op_t issue_op[CONTEXTS];
  logic [CONTEXTS-1:0] thread_fetch_valid, thread_fetch_ready, thread_rsp_valid;
  logic [BUCKET_BITS-1:0] thread_fetch_bucket[CONTEXTS];
  logic [CONTEXTS-1:0] thread_done, thread_idle, thread_fail, thread_perm, thread_finish;
  logic [CONTEXTS-1:0] thread_total_changed;
  logic [CONTEXTS-1:0] thread_result_inf;
  logic [CONTEXTS-1:0] inf_we, inf_value;
  point_ref_t inf_ref[CONTEXTS];
  point_ref_t dst_ref[CONTEXTS];
  point_ref_t src_ref[CONTEXTS];
  logic [3:0] pending_dst[CONTEXTS];
  logic [3:0] pending_src[CONTEXTS];
  logic [7:0] pending_temp[CONTEXTS];
  logic [CONTEXTS*2-1:0] inf_q;
  logic [REGS-1:0] pending_q;
  logic sum_done;

  logic wb1_valid_q, wb1_zero;
  res_tag_t wb1_tag_q;
  logic inv_wait_q, inv_out_q, inv_zero_q;
  logic [FE-1:0] inv_q;

  assign sum_done = thread_done[SUM_ID];

  // PENDING BITS BY GROUP
  // Each context sees only the groups it can reach, a few inputs at most.
  logic [3:0] group_pending[CONTEXTS*2];

  always_comb begin
    for (int g = 0; g < CONTEXTS * 2; g++) group_pending[g] = pending_q[(g/2)*16+(g%2)*4+:4];
  end

  function automatic logic [3:0] reachable_pending(input int thread, input point_ref_t point,
                                                   input logic [3:0] pending[CONTEXTS*2]);
    logic [3:0] value;
    logic named;
    value = '0;
    for (int i = 0; i < CONTEXTS * 2; i++) begin
      named = {point.thread, point.group} == (THREAD_BITS + 1)'(i);
      if (named && group_reachable(thread, SEGMENTS, i)) value = pending[i];
    end
    return value;
  endfunction

  for (genvar t = 0; t < CONTEXTS; t++) begin : g_pending
    assign pending_temp[t] = pending_q[t*16+8+:8];
    assign pending_dst[t]  = reachable_pending(t, dst_ref[t], group_pending);
    assign pending_src[t]  = reachable_pending(t, src_ref[t], group_pending);
  end

  for (genvar t = 0; t < CONTEXTS; t++) begin : g_thread
    gv_reduce_thread #(
        .KIND           ((t < SEGMENTS) ? 0 : ((t == JOIN_ID) ? 1 : 2)),
        .THREAD_ID      (t),
        .SEGMENTS       (SEGMENTS),
        .SEGMENT_BUCKETS(SEGMENT_BUCKETS),
        .WINDOW_BITS    (WINDOW_BITS),
        .CONTEXTS       (CONTEXTS)
    ) u_thread (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .flush_i                  (flush_i),
        .start_i                  (start_i),
        .total_init_i             (total_init_i),
        .convert_i                (convert_i),
        .restore_i                (restore_i),
        .reject_i                 (reject_i),
        .issue_req_o              (issue_req[t]),
        .issue_op_o               (issue_op[t]),
        .issue_grant_i            (issue_grant[t]),
        .dst_ref_o                (dst_ref[t]),
        .src_ref_o                (src_ref[t]),
        .pending_dst_i            (pending_dst[t]),
        .pending_src_i            (pending_src[t]),
        .pending_temp_i           (pending_temp[t]),
        .pipe_busy_i              (pipe_busy[t]),
        .sent_i                   (sent[t]),
        .sent_flag_i              (sent_flag[t]),
        .wb_valid_i               (wb1_valid_q),
        .wb_thread_i              (wb1_tag_q.thread),
        .wb_zflag_i               (wb1_tag_q.zflag),
        .wb_zero_i                (wb1_zero),
        .inv_wait_i               (inv_wait_q),
        .inv_zero_i               (inv_zero_q),
        .fetch_valid_o            (thread_fetch_valid[t]),
        .fetch_ready_i            (thread_fetch_ready[t]),
        .fetch_bucket_o           (thread_fetch_bucket[t]),
        .fetch_rsp_valid_i        (thread_rsp_valid[t]),
        .fetch_rsp_occupied_i     (fetch_rsp_occupied_i),
        .fetch_rsp_uncorrectable_i(fetch_rsp_uncorrectable_i),
        .inf_i                    (inf_q),
        .inf_we_o                 (inf_we[t]),
        .inf_ref_o                (inf_ref[t]),
        .inf_value_o              (inf_value[t]),
        .segment_done_i           (thread_done[SEGMENTS-1:0]),
        .sum_done_i               (sum_done),
        .done_o                   (thread_done[t]),
        .idle_o                   (thread_idle[t]),
        .fail_o                   (thread_fail[t]),
        .perm_o                   (thread_perm[t]),
        .finish_o                 (thread_finish[t]),
        .result_inf_o             (thread_result_inf[t]),
        .total_changed_o          (thread_total_changed[t])
    );
  end

  // IDENTITY FLAGS
  // The total and its checkpoint keep their flags from pass to pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inf_q <= '1;
    end else begin
      if (start_i) inf_q[2*SUM_ID-1:0] <= '1;
      for (int t = 0; t < CONTEXTS; t++) begin
        if (inf_we[t]) inf_q[int'(inf_ref[t].thread)*2+int'(inf_ref[t].group)] <= inf_value[t];
      end
    end
  end

  // ISSUE ARBITER
  logic r_valid_q, o_valid_q, o_fire, r_advance, issue_fire;
  logic [CONTEXTS-1:0] above_last_q;  // contexts after the last winner
  logic [CONTEXTS-1:0] above_winner;
  logic [CONTEXTS-1:0] masked_req, winner_onehot;
  logic [THREAD_BITS-1:0] winner;
  logic winner_found;
  issue_op_t r_op_q;
  logic [THREAD_BITS-1:0] r_thread_q;

  assign r_advance  = !o_valid_q || o_fire;
  assign issue_fire = winner_found && (!r_valid_q || r_advance) && !flush_i;

  // Round robin: first request above the last winner, else the lowest. The
  // grant is one-hot from a registered mask, so that no decoder of a binary
  // winner sits in front of the op mux.
  function automatic logic [CONTEXTS-1:0] lowest_set(input logic [CONTEXTS-1:0] value);
    logic [CONTEXTS-1:0] lowest;
    logic below;
    below = 1'b0;
    for (int t = 0; t < CONTEXTS; t++) begin
      lowest[t] = value[t] && !below;
      below = below || value[t];
    end
    return lowest;
  endfunction

  assign masked_req = issue_req & above_last_q;
  assign winner_found = |issue_req;
  assign winner_onehot = (|masked_req) ? lowest_set(masked_req) : lowest_set(issue_req);

  always_comb begin
    winner = '0;
    above_winner = '0;
    for (int t = 0; t < CONTEXTS; t++) begin
      if (winner_onehot[t]) winner = winner | THREAD_BITS'(t);
      if (t > 0) above_winner[t] = above_winner[t-1] || winner_onehot[t-1];
    end
  end

  always_comb begin
    for (int t = 0; t < CONTEXTS; t++) issue_grant[t] = issue_fire && winner_onehot[t];
  end

  issue_op_t winner_op;

  always_comb begin
    winner_op = '0;
    for (int t = 0; t < CONTEXTS; t++) begin
      winner_op = winner_op | (issue_op[t] & {$bits(issue_op_t) {winner_onehot[t]}});
    end
  end

  // REGISTER FILE
  // Four copies take the a, b, c and d reads of one op in the same cycle.
  // Every result is written into all of them. Each copy is split into the
  // segment contexts' registers and the 32 of the join and total contexts,
  // so that both parts have a power-of-two depth.
  logic [FE-1:0] wb1_data_q;
  logic [FE-1:0] bank_rdata[OPERANDS];
  logic [FE-1:0] segment_rdata[OPERANDS];
  logic [FE-1:0] shared_rdata[OPERANDS];
  logic [OPERANDS-1:0] shared_read_q;
  logic wb_write, wb_shared;

  function automatic logic is_shared(input logic [ADDR_BITS-1:0] addr);
    logic [THREAD_BITS-1:0] thread;
    logic [REG_BITS-1:0] unused_reg;
    {thread, unused_reg} = addr;
    return int'(thread) >= SEGMENTS;
  endfunction

  function automatic logic [SEGMENT_RF_BITS-1:0] segment_index(input logic [ADDR_BITS-1:0] addr);
    return SEGMENT_RF_BITS'(rf_index(addr));
  endfunction

  function automatic logic [SHARED_RF_BITS-1:0] shared_index(input logic [ADDR_BITS-1:0] addr);
    return {addr[REG_BITS], addr[REG_BITS-1:0]};
  endfunction

  assign wb_write  = wb1_valid_q && !flush_i;
  assign wb_shared = is_shared(wb1_tag_q.addr);

  for (genvar k = 0; k < OPERANDS; k++) begin : g_bank
    gv_ram_1r1w #(
        .WIDTH(FE),
        .DEPTH(SEGMENT_REGS)
    ) u_segment_bank (
        .clk_i  (clk_i),
        .we_i   (wb_write && !wb_shared),
        .waddr_i(segment_index(wb1_tag_q.addr)),
        .wdata_i(wb1_data_q),
        .re_i   (issue_fire && winner_op.is_reg[k] && !is_shared(winner_op.addr[k])),
        .raddr_i(segment_index(winner_op.addr[k])),
        .rdata_o(segment_rdata[k])
    );

    gv_ram_1r1w #(
        .WIDTH(FE),
        .DEPTH(SHARED_REGS)
    ) u_shared_bank (
        .clk_i  (clk_i),
        .we_i   (wb_write && wb_shared),
        .waddr_i(shared_index(wb1_tag_q.addr)),
        .wdata_i(wb1_data_q),
        .re_i   (issue_fire && winner_op.is_reg[k] && is_shared(winner_op.addr[k])),
        .raddr_i(shared_index(winner_op.addr[k])),
        .rdata_o(shared_rdata[k])
    );

    always_ff @(posedge clk_i) begin
      if (issue_fire) shared_read_q[k] <= is_shared(winner_op.addr[k]);
    end

    assign bank_rdata[k] = shared_read_q[k] ? shared_rdata[k] : segment_rdata[k];
  end

  // FETCHED BUCKETS
  logic [2*FE-1:0] bucket_rdata;
  logic [SEG_ADDR_BITS-1:0] bucket_raddr;

  assign bucket_raddr = (int'(winner) < SEGMENTS) ? SEG_ADDR_BITS'(winner) : '0;

  gv_ram_1r1w #(
      .WIDTH(2 * FE),
      .DEPTH(SEGMENTS)
  ) u_bucket_store (
      .clk_i  (clk_i),
      .we_i   (fetch_rsp_valid_i),
      .waddr_i(SEG_ADDR_BITS'(fetch_rsp_thread_i)),
      .wdata_i({fetch_rsp_y_i, fetch_rsp_x_i}),
      .re_i   (issue_fire && (int'(winner) < SEGMENTS)),
      .raddr_i(bucket_raddr),
      .rdata_o(bucket_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      above_last_q <= ~CONTEXTS'(1);
    end else if (flush_i) begin
      r_valid_q <= 1'b0;
    end else begin
      if (issue_fire) begin
        r_valid_q <= 1'b1;
        above_last_q <= above_winner;
      end else if (r_advance) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      r_op_q <= winner_op;
      r_thread_q <= winner;
    end
  end

  // OPERAND SELECT
  function automatic logic [FE-1:0] pseudo_value(
      input logic [4:0] code, input logic [2*FE-1:0] bucket, input logic [FE-1:0] inverse);
    case (operand_e'(code))
      OPD_ONE: return MONT_ONE;
      OPD_BX:  return bucket[FE-1:0];
      OPD_BY:  return bucket[2*FE-1:FE];
      OPD_INV: return inverse;
      OPD_B:   return B_MONT;
      default: return '0;
    endcase
  endfunction

  logic [FE-1:0] r_value[OPERANDS];

  always_comb begin
    for (int k = 0; k < OPERANDS; k++) begin
      r_value[k] = r_op_q.is_reg[k] ? bank_rdata[k] :
          pseudo_value(r_op_q.code[k], bucket_rdata, inv_q);
    end
  end

  // OUTPUT STAGE
  issue_op_t o_op_q;
  logic [THREAD_BITS-1:0] o_thread_q;
  logic [FE-1:0] o_value_q[OPERANDS];
  res_tag_t o_tag;
  logic o_is_mul, o_is_add, o_is_sinv;
  logic mul_take, add_take;

  // Operand addresses are spent once the values are read.
  logic unused_o_op;
  assign unused_o_op = ^{o_op_q.is_reg, o_op_q.addr, o_op_q.code, o_op_q.dst_write};

  assign o_is_mul = o_valid_q && (o_op_q.kind == UOP_MUL);
  assign o_is_add = o_valid_q && (o_op_q.kind == UOP_ADD);
  assign o_is_sinv = o_valid_q && (o_op_q.kind == UOP_SINV);
  assign o_fire = (o_is_mul && mul_req_ready_i) || o_is_add || (o_is_sinv && sinv_req_ready_i);

  // Hand-offs whose results return, also in a flush
  assign mul_take = o_is_mul && mul_req_ready_i;
  assign add_take = o_is_add && !flush_i;

  // The multiplier has no flush, so a product request already offered stays
  // through a flush until it is taken. Its result is then dropped with the
  // pass. An add or a single inversion is dropped at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_valid_q <= 1'b0;
    end else if (flush_i) begin
      o_valid_q <= o_is_mul && !mul_req_ready_i;
    end else if (r_advance) begin
      o_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_advance && r_valid_q) begin
      o_op_q <= r_op_q;
      o_thread_q <= r_thread_q;
      for (int k = 0; k < OPERANDS; k++) o_value_q[k] <= r_value[k];
    end
  end

  always_comb begin
    o_tag = '0;
    o_tag.thread = o_thread_q;
    o_tag.addr = o_op_q.dst_addr;
    o_tag.zflag = o_op_q.zflag;
    o_tag.cap = o_op_q.cap;
  end

  assign mul_req_valid_o = o_is_mul;
  assign mul_req_ctrl_o = '{
          pre: o_op_q.pre,
          square: o_op_q.square,
          post: o_op_q.post,
          tag: o_tag
      };
  assign mul_req_a_o = o_value_q[0];
  assign mul_req_b_o = o_value_q[1];
  assign mul_req_c_o = o_value_q[2];
  assign mul_req_d_o = o_value_q[3];

  assign sinv_req_valid_o = o_is_sinv && !flush_i;
  assign sinv_req_value_o = o_value_q[0];

  always_comb begin
    for (int t = 0; t < CONTEXTS; t++) begin
      pipe_busy[t] = (r_valid_q && (r_thread_q == THREAD_BITS'(t))) ||
          (o_valid_q && (o_thread_q == THREAD_BITS'(t)));
      sent[t] = (mul_take || add_take) && (o_thread_q == THREAD_BITS'(t));
      sent_flag[t] = sent[t] && (o_op_q.zflag != ZF_NONE);
    end
  end

  // ADD LANE
  // Its results are delayed to the multiplier latency, so that a result of
  // either kind returns exactly FMUL_LATENCY cycles after the output stage
  // and the register file needs a single write port.
  logic lane_out_valid;
  logic [FE-1:0] lane_out_sum;
  logic [TAG_W-1:0] lane_out_tag;
  logic [LANE_DELAY-1:0] lane_valid_q;
  logic [LANE_PTR_BITS-1:0] lane_ptr_q;
  logic [FE+TAG_W-1:0] lane_rdata;
  logic lane_valid;
  res_tag_t lane_tag;

  gv_modadd #(
      .WIDTH   (FE),
      .MODULUS (P_MOD),
      .TAG_BITS(TAG_W)
  ) u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (add_take),
      .sub_i      (o_op_q.sub),
      .a_i        (o_value_q[0]),
      .b_i        (o_value_q[1]),
      .tag_i      (o_tag),
      .out_valid_o(lane_out_valid),
      .sum_o      (lane_out_sum),
      .tag_o      (lane_out_tag)
  );

  gv_ram_1r1w #(
      .WIDTH(FE + TAG_W),
      .DEPTH(LANE_DEPTH)
  ) u_lane_delay (
      .clk_i  (clk_i),
      .we_i   (lane_out_valid),
      .waddr_i(lane_ptr_q),
      .wdata_i({lane_out_tag, lane_out_sum}),
      .re_i   (1'b1),
      .raddr_i(lane_ptr_q - LANE_PTR_BITS'(LANE_DELAY - 1)),
      .rdata_o(lane_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_ptr_q   <= '0;
    end else begin
      lane_valid_q <= {lane_valid_q[LANE_DELAY-2:0], lane_out_valid};
      lane_ptr_q   <= lane_ptr_q + 1'b1;
    end
  end

  assign lane_valid = lane_valid_q[LANE_DELAY-1];
  assign lane_tag   = res_tag_t'(lane_rdata[FE+TAG_W-1:FE]);

  // WRITE-BACK
  logic wb0_valid_q;
  res_tag_t wb0_tag_q;
  logic [FE-1:0] wb0_data_q;
  logic [ZERO_CHUNKS-1:0] wb0_chunk_zero_q, wb1_chunk_zero_q, wb_chunk_zero;
  logic [FE-1:0] wb_data;
  logic [ZERO_CHUNKS*64-1:0] wb_data_pad;

  assign wb_data = mul_res_valid_i ? mul_res_data_i : lane_rdata[FE-1:0];
  assign wb_data_pad = (ZERO_CHUNKS * 64)'(wb_data);

  always_comb begin
    for (int i = 0; i < ZERO_CHUNKS; i++) wb_chunk_zero[i] = (wb_data_pad[i*64+:64] == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb0_valid_q <= 1'b0;
      wb1_valid_q <= 1'b0;
    end else begin
      wb0_valid_q <= mul_res_valid_i || lane_valid;
      wb1_valid_q <= wb0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wb0_tag_q <= mul_res_valid_i ? res_tag_t'(mul_res_tag_i) : lane_tag;
    wb0_data_q <= wb_data;
    wb0_chunk_zero_q <= wb_chunk_zero;
    wb1_tag_q <= wb0_tag_q;
    wb1_data_q <= wb0_data_q;
    wb1_chunk_zero_q <= wb0_chunk_zero_q;
  end

  assign wb1_zero = &wb1_chunk_zero_q;

  // PENDING WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (flush_i) begin
      pending_q <= '0;
    end else begin
      if (wb1_valid_q) pending_q[rf_index(wb1_tag_q.addr)] <= 1'b0;
      if (issue_fire && winner_op.dst_write) pending_q[rf_index(winner_op.dst_addr)] <= 1'b1;
    end
  end

  // Results accepted by the multiplier or the add lane and not yet back
  logic [OUTSTANDING_BITS-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      case ({
        mul_take || add_take, wb1_valid_q
      })
        2'b10:   outstanding_q <= outstanding_q + 1'b1;
        2'b01:   outstanding_q <= outstanding_q - 1'b1;
        default: ;
      endcase
    end
  end

  // SINGLE INVERSION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_wait_q <= 1'b0;
      inv_out_q  <= 1'b0;
      inv_zero_q <= 1'b0;
    end else begin
      if (issue_fire && winner_op.kind == UOP_SINV) inv_wait_q <= 1'b1;
      if (o_is_sinv && sinv_req_ready_i && !flush_i) inv_out_q <= 1'b1;
      if (sinv_rsp_valid_i) begin
        inv_wait_q <= 1'b0;
        inv_out_q  <= 1'b0;
        inv_zero_q <= sinv_rsp_zero_i;
      end
      // gv_finv drops an outstanding single inversion on a flush and never
      // answers it, so the request is dropped here too.
      if (flush_i) begin
        inv_wait_q <= 1'b0;
        inv_out_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sinv_rsp_valid_i) inv_q <= sinv_rsp_value_i;
  end

  // BUCKET FETCH ARBITER
  logic fetch_busy_q;
  logic [SEG_ADDR_BITS-1:0] fetch_pick;
  logic fetch_pick_found, fetch_take;
  logic [BUCKET_BITS-1:0] segment_fetch_bucket[SEGMENTS];

  always_comb begin
    for (int t = 0; t < SEGMENTS; t++) segment_fetch_bucket[t] = thread_fetch_bucket[t];
  end

  // A new request is taken in the cycle the held one is accepted.
  assign fetch_take = fetch_pick_found && (!fetch_busy_q || fetch_ready_i) && !flush_i;

  always_comb begin
    fetch_pick = '0;
    fetch_pick_found = 1'b0;
    for (int t = SEGMENTS - 1; t >= 0; t--) begin
      if (thread_fetch_valid[t]) begin
        fetch_pick = SEG_ADDR_BITS'(t);
        fetch_pick_found = 1'b1;
      end
    end
    for (int t = 0; t < CONTEXTS; t++) begin
      thread_fetch_ready[t] = fetch_take && (t < SEGMENTS) && (SEG_ADDR_BITS'(t) == fetch_pick);
      thread_rsp_valid[t] = fetch_rsp_valid_i && !flush_i &&
          (fetch_rsp_thread_i == THREAD_BITS'(t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_busy_q   <= 1'b0;
      fetch_bucket_o <= '0;
      fetch_thread_o <= '0;
    end else if (flush_i) begin
      fetch_busy_q <= 1'b0;
    end else if (fetch_take) begin
      fetch_busy_q   <= 1'b1;
      fetch_bucket_o <= segment_fetch_bucket[fetch_pick];
      fetch_thread_o <= THREAD_BITS'(fetch_pick);
    end else if (fetch_ready_i) begin
      fetch_busy_q <= 1'b0;
    end
  end

  assign fetch_valid_o = fetch_busy_q && !flush_i;

  // RESULTS
  always_ff @(posedge clk_i) begin
    if (wb_write && wb1_tag_q.cap == CAP_X) result_x_o <= wb1_data_q;
    if (wb_write && wb1_tag_q.cap == CAP_Y) result_y_o <= wb1_data_q;
  end

  assign fail_o = |thread_fail;
  assign perm_o = thread_perm[JOIN_ID];
  assign finish_o = thread_finish[JOIN_ID];
  assign result_inf_o = thread_result_inf[JOIN_ID];
  assign total_changed_o = |thread_total_changed;
  assign idle_o = (&thread_idle) && (outstanding_q == '0) && !r_valid_q && !o_valid_q &&
      !inv_out_q && !fetch_busy_q;

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE(engine_mul_req, mul_req_valid_o, mul_req_ready_i, {
                       mul_req_ctrl_o, mul_req_a_o, mul_req_b_o, mul_req_c_o, mul_req_d_o})
  // A waiting single inversion or bucket fetch is dropped on a flush.
  `GV_ASSERT_HANDSHAKE_WITHDRAW(engine_sinv_req, sinv_req_valid_o, sinv_req_ready_i,
                                sinv_req_value_o, flush_i)
  `GV_ASSERT_HANDSHAKE_WITHDRAW(engine_fetch, fetch_valid_o, fetch_ready_i, {
                                fetch_bucket_o, fetch_thread_o}, flush_i)
  `GV_ASSERT(engine_one_result_per_cycle, !(mul_res_valid_i && lane_valid))
  `GV_ASSERT(engine_result_expected, (mul_res_valid_i || lane_valid) |-> (outstanding_q != '0))
  `GV_ASSERT(engine_result_reduced, wb1_valid_q |-> (wb1_data_q < P_MOD))
  `GV_ASSERT(
      engine_operands_reduced,
      mul_req_valid_o |-> (mul_req_a_o < P_MOD && mul_req_b_o < P_MOD && mul_req_c_o < P_MOD && mul_req_d_o < P_MOD))
  `GV_ASSERT(engine_grant_onehot, $onehot0(issue_grant))
  `GV_ASSERT(engine_grant_requested, (issue_grant & ~issue_req) == '0)
  `GV_ASSERT(engine_single_inversion, (o_is_sinv && sinv_req_ready_i) |-> !inv_out_q)
  `GV_ASSERT(engine_no_zero_inversion, sinv_req_valid_o |-> (sinv_req_value_o != '0))

endmodule
