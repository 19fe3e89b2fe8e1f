// One context of the reduction engine: a point-operation sequencer and its micro-op stream.
module gv_reduce_thread
  import gv_pkg::*;
  import gv_reduce_pkg::*;
#(
    parameter int KIND = 0,  // 0 segment chain, 1 join and total, 2 holder of the total's registers
    parameter int THREAD_ID = 0,
    parameter int SEGMENTS = 16,
    parameter int SEGMENT_BUCKETS = 256,
    parameter int WINDOW_BITS = 13,
    parameter int CONTEXTS = SEGMENTS + 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,
    input logic total_init_i,
    input logic convert_i,
    input logic restore_i,
    input logic reject_i,

    // ISSUE
    output logic             issue_req_o,
    output issue_op_t        issue_op_o,
    input  logic             issue_grant_i,
    output point_ref_t       dst_ref_o,
    output point_ref_t       src_ref_o,
    input  logic       [3:0] pending_dst_i,
    input  logic       [3:0] pending_src_i,
    input  logic       [7:0] pending_temp_i,

    // RESULT ACCOUNTING
    input logic                     pipe_busy_i,
    input logic                     sent_i,
    input logic                     sent_flag_i,
    input logic                     wb_valid_i,
    input logic   [THREAD_BITS-1:0] wb_thread_i,
    input zflag_e                   wb_zflag_i,
    input logic                     wb_zero_i,

    // SINGLE INVERSION
    input logic inv_wait_i,
    input logic inv_zero_i,

    // BUCKET FETCH
    output logic                   fetch_valid_o,
    input  logic                   fetch_ready_i,
    output logic [BUCKET_BITS-1:0] fetch_bucket_o,
    input  logic                   fetch_rsp_valid_i,
    input  logic                   fetch_rsp_occupied_i,
    input  logic                   fetch_rsp_uncorrectable_i,

    // IDENTITY FLAGS
    input  logic       [CONTEXTS*2-1:0] inf_i,
    output logic                        inf_we_o,
    output point_ref_t                  inf_ref_o,
    output logic                        inf_value_o,

    input  logic [SEGMENTS-1:0] segment_done_i,
    input  logic                sum_done_i,
    output logic                done_o,
    output logic                idle_o,
    output logic                fail_o,
    output logic                perm_o,
    output logic                finish_o,
    output logic                result_inf_o,
    output logic                total_changed_o
);

  `include "gv_assert.svh"

  localparam int KIND_SEGMENT = 0;
  localparam int KIND_JOIN = 1;
  localparam int KIND_SUM = 2;
  localparam int SUM_ID = SEGMENTS + 1;
  localparam int SEQ_COUNT_BITS = 16;
  localparam int INFLIGHT_BITS = 7;
  localparam int MERGE_LEVELS = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int LEVEL_BITS = $clog2(MERGE_LEVELS + 1);

  localparam point_ref_t OWN_G0 = '{thread: THREAD_BITS'(THREAD_ID), group: 1'b0};
  localparam point_ref_t OWN_G1 = '{thread: THREAD_BITS'(THREAD_ID), group: 1'b1};
  localparam uop_t UOP_RESET = reduce_uop('0);
  localparam point_ref_t TOTAL = '{thread: THREAD_BITS'(SUM_ID), group: 1'b0};
  localparam point_ref_t CHECKPOINT = '{thread: THREAD_BITS'(SUM_ID), group: 1'b1};
  localparam point_ref_t SEG0_G1 = '{thread: '0, group: 1'b1};
  // Segment chains start a few cycles apart. Started together they stay in
  // step under round-robin issue and leave the multiplier idle while every
  // chain waits on the same latency.
  localparam logic [SEQ_COUNT_BITS-1:0] STAGGER_DELAY = SEQ_COUNT_BITS'(THREAD_ID * 29);
  localparam logic [SEQ_COUNT_BITS-1:0] SEG_BOTTOM = SEQ_COUNT_BITS'(THREAD_ID * SEGMENT_BUCKETS);
  localparam logic [SEQ_COUNT_BITS-1:0] SEG_TOP = SEQ_COUNT_BITS'(THREAD_ID * SEGMENT_BUCKETS + SEGMENT_BUCKETS - 1);

  typedef enum logic [4:0] {
    SQ_IDLE,
    SQ_CALL,
    SQ_RUN,
    SQ_STAGGER,
    SQ_FETCH,
    SQ_WAIT_BUCKET,
    SQ_CATCH_UP,
    SQ_ACCUMULATE,
    SQ_NEXT_BUCKET,
    SQ_WEIGHT,
    SQ_WEIGHT_DOUBLE,
    SQ_MERGE,
    SQ_SUM_WAIT,
    SQ_CHECKPOINT,
    SQ_CHECKPOINT_COPY,
    SQ_HORNER,
    SQ_HORNER_DOUBLE,
    SQ_WAIT_SUM,
    SQ_HORNER_ADD,
    SQ_CHECK_TOTAL,
    SQ_CONVERT,
    SQ_CONVERT_DONE,
    SQ_DRAIN,
    SQ_DONE
  } seq_state_e;

  // STATE
  seq_state_e state_q, state_d, return_q, return_d;
  point_op_e call_op_q, call_op_d, run_op_q, run_op_d;
  point_ref_t dst_q, dst_d, src_q, src_d;
  logic [SEQ_COUNT_BITS-1:0] count_q, count_d;
  logic [SEQ_COUNT_BITS-1:0] gap_q, gap_d;  // empty buckets whose A += R is still owed
  logic [LEVEL_BITS-1:0] level_q, level_d;
  logic running_q, running_d;
  upc_t pc_q, pc_d;
  upc_t pc_step, pc_target;
  logic pc_load;
  uop_t uop_q, uop_d, uop_step;
  logic z0_q, z1_q;
  logic [INFLIGHT_BITS-1:0] inflight_q;
  logic [INFLIGHT_BITS-1:0] flag_inflight_q;  // results that set a zero flag
  logic result_inf_q, result_inf_d;
  logic conv_fail_q, conv_fail_d, conv_redo_q, conv_redo_d, perm_q, perm_d;
  logic checkpoint_landed;

  uop_t uop;
  logic ctl_go, ctl_true;
  action_e ctl_action;
  logic op_end;
  point_status_e op_status;
  assign uop = uop_q;

  // OPERAND RESOLUTION
  function automatic logic operand_is_reg(input operand_e code);
    return code <= OPD_T7;
  endfunction

  function automatic logic [ADDR_BITS-1:0] operand_addr(input operand_e code, input point_ref_t dst,
                                                        input point_ref_t src);
    logic [2:0] low;
    low = code[2:0];
    if (code <= OPD_D3) return {dst.thread, 1'b0, dst.group, low[1:0]};
    if (code <= OPD_S3) return {src.thread, 1'b0, src.group, low[1:0]};
    return {THREAD_BITS'(THREAD_ID), 1'b1, low};
  endfunction

  // Only the registers of the two named groups and of the own temporaries
  // are ever addressed, so the pending check needs just their 16 bits.
  function automatic logic operand_pending(input operand_e code, input logic [3:0] dst_pending,
                                           input logic [3:0] src_pending,
                                           input logic [7:0] temp_pending);
    if (code <= OPD_D3) return dst_pending[code[1:0]];
    if (code <= OPD_S3) return src_pending[code[1:0]];
    if (code <= OPD_T7) return temp_pending[code[2:0]];
    return 1'b0;
  endfunction

  logic [OPERANDS-1:0] operand_busy;
  logic dst_busy;
  operand_e operand_code[OPERANDS];

  assign operand_code[0] = uop.a;
  assign operand_code[1] = uop.b;
  assign operand_code[2] = uop.c;
  assign operand_code[3] = uop.d;

  always_comb begin
    issue_op_o = '0;
    issue_op_o.kind = uop.kind;
    issue_op_o.pre = uop.pre;
    issue_op_o.square = uop.square;
    issue_op_o.post = uop.post;
    issue_op_o.sub = uop.sub;
    issue_op_o.zflag = uop.zflag;
    issue_op_o.cap = uop.cap;
    for (int i = 0; i < OPERANDS; i++) begin
      issue_op_o.is_reg[i] = operand_is_reg(operand_code[i]);
      issue_op_o.addr[i] = operand_addr(operand_code[i], dst_q, src_q);
      issue_op_o.code[i] = operand_code[i];
      operand_busy[i] =
          operand_pending(operand_code[i], pending_dst_i, pending_src_i, pending_temp_i);
    end
    issue_op_o.dst_write = (uop.kind == UOP_MUL || uop.kind == UOP_ADD) && operand_is_reg(uop.dst);
    issue_op_o.dst_addr = operand_addr(uop.dst, dst_q, src_q);
    dst_busy = issue_op_o.dst_write &&
        operand_pending(uop.dst, pending_dst_i, pending_src_i, pending_temp_i);
  end

  assign dst_ref_o = dst_q;
  assign src_ref_o = src_q;

  assign issue_req_o = running_q && !flush_i && (uop.kind != UOP_CTL) && !(|operand_busy) &&
      !dst_busy && !(uop.kind == UOP_SINV && inv_wait_i);

  // CONTROL MICRO-OPS
  always_comb begin
    ctl_go = running_q && !flush_i && (uop.kind == UOP_CTL) &&
        (!uop.wait_all || (flag_inflight_q == '0 && !pipe_busy_i)) &&
        (!uop.wait_inv || !inv_wait_i);
    case (uop.cond)
      COND_Z0: ctl_true = z0_q;
      COND_Z1: ctl_true = z1_q;
      COND_Z0_AND_Z1: ctl_true = z0_q && z1_q;
      COND_INV_ZERO: ctl_true = inv_zero_i;
      default: ctl_true = 1'b1;
    endcase
    ctl_action = ctl_true ? uop.act_true : uop.act_false;
    op_end = ctl_go && (ctl_action inside {ACT_END_OK, ACT_END_IDENT, ACT_END_FAIL});
    case (ctl_action)
      ACT_END_IDENT: op_status = PS_IDENT;
      ACT_END_FAIL: op_status = PS_FAIL;
      default: op_status = PS_OK;
    endcase
  end

  // IN-FLIGHT RESULTS AND ZERO FLAGS
  // Counted from the hand-off to the multiplier or the add lane and never
  // cleared by a flush, because those results still return.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      case ({
        sent_i, wb_valid_i && (wb_thread_i == THREAD_BITS'(THREAD_ID))
      })
        2'b10:   inflight_q <= inflight_q + 1'b1;
        2'b01:   inflight_q <= inflight_q - 1'b1;
        default: ;
      endcase
    end
  end

  // Results return in issue order, so once every flagged result is back
  // the flags hold the values of the latest ones.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_inflight_q <= '0;
    end else begin
      case ({
        sent_flag_i,
        wb_valid_i && (wb_thread_i == THREAD_BITS'(THREAD_ID)) && (wb_zflag_i != ZF_NONE)
      })
        2'b10:   flag_inflight_q <= flag_inflight_q + 1'b1;
        2'b01:   flag_inflight_q <= flag_inflight_q - 1'b1;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z0_q <= 1'b0;
      z1_q <= 1'b0;
    end else if (wb_valid_i && (wb_thread_i == THREAD_BITS'(THREAD_ID))) begin
      if (wb_zflag_i == ZF_Z0) z0_q <= wb_zero_i;
      if (wb_zflag_i == ZF_Z1) z1_q <= wb_zero_i;
    end
  end

  // IDENTITY FLAGS OF THE NAMED POINTS
  logic inf_dst, inf_src, inf_running_sum;

  function automatic logic inf_of(input point_ref_t point, input logic [CONTEXTS*2-1:0] flags);
    logic value;
    logic named;
    value = 1'b0;
    for (int i = 0; i < CONTEXTS * 2; i++) begin
      named = {point.thread, point.group} == (THREAD_BITS + 1)'(i);
      if (named && group_reachable(THREAD_ID, SEGMENTS, i)) value = flags[i];
    end
    return value;
  endfunction

  assign checkpoint_landed = (inflight_q == '0) && !pipe_busy_i;
  assign inf_dst = inf_of(dst_q, inf_i);
  assign inf_src = inf_of(src_q, inf_i);
  assign inf_running_sum = inf_i[THREAD_ID*2];

  // MERGE PARTNER
  logic merge_last, partner_done;
  logic [THREAD_BITS-1:0] partner;

  always_comb begin
    merge_last = 1'b1;
    partner_done = 1'b0;
    partner = '0;
    for (int k = 0; k < MERGE_LEVELS; k++) begin
      if (level_q == LEVEL_BITS'(k) && ((THREAD_ID >> k) & 1) == 0 &&
          THREAD_ID + (1 << k) < SEGMENTS) begin
        merge_last = 1'b0;
        partner = THREAD_BITS'(THREAD_ID + (1 << k));
        partner_done = segment_done_i[(THREAD_ID+(1<<k))%SEGMENTS];
      end
    end
  end

  // SEQUENCER
  always_comb begin
    state_d = state_q;
    return_d = return_q;
    call_op_d = call_op_q;
    run_op_d = run_op_q;
    dst_d = dst_q;
    src_d = src_q;
    count_d = count_q;
    gap_d = gap_q;
    level_d = level_q;
    running_d = running_q;
    pc_load = 1'b0;
    pc_target = pc_step;
    result_inf_d = result_inf_q;
    conv_fail_d = conv_fail_q;
    conv_redo_d = conv_redo_q;
    perm_d = perm_q;
    inf_we_o = 1'b0;
    inf_ref_o = dst_q;
    inf_value_o = 1'b0;
    fail_o = 1'b0;
    finish_o = 1'b0;

    // micro-op stream
    if (ctl_go) begin
      case (ctl_action)
        ACT_NEXT: pc_load = 1'b1;
        ACT_JUMP: begin
          pc_load   = 1'b1;
          pc_target = uop.target;
        end
        default:  running_d = 1'b0;
      endcase
    end

    case (state_q)
      SQ_IDLE, SQ_DONE: begin
        if (start_i) begin
          perm_d = 1'b0;
          case (KIND)
            KIND_SEGMENT: begin
              count_d = STAGGER_DELAY;
              gap_d   = '0;
              state_d = SQ_STAGGER;
            end
            KIND_SUM:  state_d = SQ_SUM_WAIT;
            KIND_JOIN: state_d = SQ_CHECKPOINT;
            default:   ;
          endcase
        end
      end

      // point operation with its identity cases
      SQ_CALL: begin
        state_d  = SQ_RUN;
        run_op_d = call_op_q;
        case (call_op_q)
          PT_ADD: begin
            if (inf_src) state_d = return_q;
            else if (inf_dst) run_op_d = PT_MOV;
          end
          PT_DBL:   if (inf_dst) state_d = return_q;
          PT_MADD:  if (inf_dst) run_op_d = PT_MOVB;
          PT_CHECK: if (inf_dst) state_d = return_q;
          PT_CONV: begin
            if (inf_dst) begin
              result_inf_d = 1'b1;
              state_d = return_q;
            end
          end
          default:  ;
        endcase
        if (state_d == SQ_RUN) begin
          running_d = 1'b1;
          pc_load   = 1'b1;
          pc_target = point_entry(run_op_d);
        end
      end

      SQ_RUN: begin
        if (op_end) begin
          state_d = return_q;
          case (run_op_q)
            PT_CONV: begin
              result_inf_d = (op_status == PS_IDENT);
              conv_fail_d  = (op_status == PS_FAIL);
            end
            PT_CHECK: fail_o = (op_status == PS_FAIL);
            default: begin
              inf_we_o = (op_status != PS_FAIL);
              inf_value_o = (op_status == PS_IDENT);
              fail_o = (op_status == PS_FAIL);
            end
          endcase
        end
      end

      // SEGMENT CHAIN
      // The running sum R is in group 0 and the segment total A in group 1.
      // A += R is owed for every empty bucket below the top occupied one. It
      // is paid only when another occupied bucket changes R, and the part
      // owed at the bottom is folded into the segment weight instead.
      SQ_STAGGER: begin
        if (count_q == '0) begin
          count_d = SEG_TOP;
          state_d = SQ_FETCH;
        end else begin
          count_d = count_q - 1'b1;
        end
      end

      SQ_FETCH: if (fetch_ready_i) state_d = SQ_WAIT_BUCKET;

      SQ_WAIT_BUCKET: begin
        if (fetch_rsp_valid_i) begin
          fail_o = fetch_rsp_uncorrectable_i;
          if (fetch_rsp_occupied_i && !fetch_rsp_uncorrectable_i) begin
            state_d = SQ_CATCH_UP;
          end else begin
            if (!inf_running_sum) gap_d = gap_q + 1'b1;
            state_d = SQ_NEXT_BUCKET;
          end
        end
      end

      SQ_CATCH_UP: begin
        dst_d   = OWN_G1;
        src_d   = OWN_G0;
        state_d = SQ_CALL;
        if (gap_q == '0) begin
          call_op_d = PT_MADD;
          dst_d = OWN_G0;
          return_d = SQ_ACCUMULATE;
        end else begin
          gap_d = gap_q - 1'b1;
          call_op_d = PT_ADD;
          return_d = SQ_CATCH_UP;
        end
      end

      SQ_ACCUMULATE: begin
        call_op_d = PT_ADD;
        dst_d = OWN_G1;
        src_d = OWN_G0;
        return_d = SQ_NEXT_BUCKET;
        state_d = SQ_CALL;
      end

      // The bucket index of the segment's bottom is its weight offset.
      SQ_NEXT_BUCKET: begin
        if (count_q == SEG_BOTTOM) begin
          count_d = SEG_BOTTOM + gap_q;
          gap_d   = '0;
          level_d = '0;
          state_d = inf_running_sum ? SQ_MERGE : SQ_WEIGHT;
        end else begin
          count_d = count_q - 1'b1;
          state_d = SQ_FETCH;
        end
      end

      // A += count * R, low bit first, doubling R in place
      SQ_WEIGHT: begin
        state_d = SQ_WEIGHT_DOUBLE;
        if (count_q[0]) begin
          call_op_d = PT_ADD;
          dst_d = OWN_G1;
          src_d = OWN_G0;
          return_d = SQ_WEIGHT_DOUBLE;
          state_d = SQ_CALL;
        end
      end

      SQ_WEIGHT_DOUBLE: begin
        count_d = count_q >> 1;
        if (count_d == '0) begin
          state_d = SQ_MERGE;
        end else begin
          call_op_d = PT_DBL;
          dst_d = OWN_G0;
          return_d = SQ_WEIGHT;
          state_d = SQ_CALL;
        end
      end

      // Segment totals meet in a binary tree, and segment 0 ends with the
      // window sum.
      SQ_MERGE: begin
        if (merge_last) begin
          state_d = SQ_DONE;
        end else if (partner_done) begin
          level_d = level_q + 1'b1;
          call_op_d = PT_ADD;
          dst_d = OWN_G1;
          src_d = '{thread: partner, group: 1'b1};
          return_d = SQ_MERGE;
          state_d = SQ_CALL;
        end
      end

      SQ_SUM_WAIT: if (segment_done_i[0]) state_d = SQ_DONE;

      // CHECKPOINT AND HORNER STEP
      // These run beside the segment chains because they need only the total.
      // A copy is an addition into a destination marked as the identity.
      SQ_CHECKPOINT: begin
        inf_we_o = 1'b1;
        inf_value_o = 1'b1;
        inf_ref_o = restore_i ? TOTAL : CHECKPOINT;
        dst_d = restore_i ? TOTAL : CHECKPOINT;
        src_d = restore_i ? CHECKPOINT : TOTAL;
        state_d = SQ_CHECKPOINT_COPY;
      end

      SQ_CHECKPOINT_COPY: begin
        call_op_d = PT_ADD;
        return_d  = SQ_HORNER;
        state_d   = SQ_CALL;
      end

      // The copy lands before the total changes, because a flush drops
      // results still in flight and would leave a torn checkpoint.
      SQ_HORNER: begin
        count_d = '0;
        dst_d   = TOTAL;
        if (!checkpoint_landed) begin
          state_d = SQ_HORNER;
        end else if (total_init_i) begin
          inf_we_o = 1'b1;
          inf_value_o = 1'b1;
          inf_ref_o = TOTAL;
          state_d = SQ_WAIT_SUM;
        end else begin
          state_d = SQ_HORNER_DOUBLE;
        end
      end

      SQ_HORNER_DOUBLE: begin
        if (count_q == SEQ_COUNT_BITS'(WINDOW_BITS)) begin
          state_d = SQ_WAIT_SUM;
        end else begin
          count_d = count_q + 1'b1;
          call_op_d = PT_DBL;
          dst_d = TOTAL;
          return_d = SQ_HORNER_DOUBLE;
          state_d = SQ_CALL;
        end
      end

      // acceptance test of the window sum
      SQ_WAIT_SUM: begin
        if (sum_done_i) begin
          call_op_d = PT_CHECK;
          dst_d = SEG0_G1;
          return_d = SQ_HORNER_ADD;
          state_d = SQ_CALL;
        end
      end

      SQ_HORNER_ADD: begin
        call_op_d = PT_ADD;
        dst_d = TOTAL;
        src_d = SEG0_G1;
        return_d = SQ_CHECK_TOTAL;
        state_d = SQ_CALL;
      end

      SQ_CHECK_TOTAL: begin
        call_op_d = PT_CHECK;
        dst_d = TOTAL;
        return_d = SQ_CONVERT;
        state_d = SQ_CALL;
      end

      SQ_CONVERT: begin
        result_inf_d = 1'b0;
        conv_fail_d  = 1'b0;
        conv_redo_d  = 1'b0;
        // A rejected total is never converted, so that its retry starts at once
        // and no single inversion sees it.
        if (convert_i && !reject_i) begin
          call_op_d = PT_CONV;
          dst_d = TOTAL;
          return_d = SQ_CONVERT_DONE;
          state_d = SQ_CALL;
        end else begin
          state_d = SQ_DRAIN;
        end
      end

      // A conversion that fails its check is redone once, and a second
      // failure is a permanent fault whatever the window's own status.
      SQ_CONVERT_DONE: begin
        state_d = SQ_DRAIN;
        if (conv_fail_q && !conv_redo_q) begin
          conv_fail_d = 1'b0;
          conv_redo_d = 1'b1;
          call_op_d = PT_CONV;
          state_d = SQ_CALL;
        end else if (conv_fail_q) begin
          perm_d = 1'b1;
        end
      end

      SQ_DRAIN: begin
        if (inflight_q == '0 && !pipe_busy_i) begin
          finish_o = 1'b1;
          state_d  = SQ_IDLE;
        end
      end

      default: state_d = SQ_IDLE;
    endcase

    if (flush_i) begin
      state_d = SQ_IDLE;
      running_d = 1'b0;
      perm_d = 1'b0;
      inf_we_o = 1'b0;
      fail_o = 1'b0;
      finish_o = 1'b0;
    end
  end

  // MICRO-OP DECODE
  // The micro-op is decoded a cycle ahead and held in uop_q, so that the
  // issue arbiter starts from a register. The step after a grant is decoded
  // in parallel with the arbiter, and only the grant picks it.
  assign pc_step  = pc_q + 1'b1;
  assign uop_step = reduce_uop(pc_step);

  always_comb begin
    if (pc_load) begin
      pc_d  = pc_target;
      uop_d = reduce_uop(pc_target);
    end else if (issue_grant_i) begin
      pc_d  = pc_step;
      uop_d = uop_step;
    end else begin
      pc_d  = pc_q;
      uop_d = uop_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SQ_IDLE;
      return_q <= SQ_IDLE;
      call_op_q <= PT_ADD;
      run_op_q <= PT_ADD;
      dst_q <= OWN_G0;
      src_q <= OWN_G0;
      count_q <= '0;
      gap_q <= '0;
      level_q <= '0;
      running_q <= 1'b0;
      pc_q <= '0;
      uop_q <= UOP_RESET;
      result_inf_q <= 1'b0;
      conv_fail_q <= 1'b0;
      conv_redo_q <= 1'b0;
      perm_q <= 1'b0;
    end else begin
      state_q <= state_d;
      return_q <= return_d;
      call_op_q <= call_op_d;
      run_op_q <= run_op_d;
      dst_q <= dst_d;
      src_q <= src_d;
      count_q <= count_d;
      gap_q <= gap_d;
      level_q <= level_d;
      running_q <= running_d;
      pc_q <= pc_d;
      uop_q <= uop_d;
      result_inf_q <= result_inf_d;
      conv_fail_q <= conv_fail_d;
      conv_redo_q <= conv_redo_d;
      perm_q <= perm_d;
    end
  end

  assign fetch_valid_o = (state_q == SQ_FETCH) && !flush_i;
  assign fetch_bucket_o = BUCKET_BITS'(count_q);
  assign done_o = (state_q == SQ_DONE);
  assign idle_o = (state_q == SQ_IDLE || state_q == SQ_DONE) && !running_q && (inflight_q == '0) &&
      !pipe_busy_i;
  assign result_inf_o = result_inf_q;
  assign perm_o = perm_q;

  // TOTAL CHANGE
  // A restore writes the total from the copy on, and any other pass from
  // the Horner step on.
  if (KIND == KIND_JOIN) begin : g_total_changed
    assign total_changed_o = ((state_q == SQ_CHECKPOINT) && restore_i) ||
        ((state_q == SQ_HORNER) && checkpoint_landed);
  end else begin : g_total_fixed
    assign total_changed_o = 1'b0;
  end

  `GV_ASSERT(thread_grant_requested, issue_grant_i |-> issue_req_o)
  `GV_ASSERT(thread_uop_decoded, uop_q == reduce_uop(pc_q))
  `GV_ASSERT(thread_grant_not_load, !(issue_grant_i && pc_load))
  `GV_ASSERT(thread_inflight_bound, inflight_q != '1)
  `GV_ASSERT(thread_dst_reachable, !running_q || group_reachable(
             THREAD_ID, SEGMENTS, int'({dst_q.thread, dst_q.group})))
  `GV_ASSERT(thread_src_reachable, !running_q || group_reachable(
             THREAD_ID, SEGMENTS, int'({src_q.thread, src_q.group})))
  if (KIND == KIND_SEGMENT) begin : g_own_groups
    `GV_ASSERT(thread_own_dst, dst_q.thread == THREAD_BITS'(THREAD_ID) || !running_q)
  end else begin : g_no_fetch
    `GV_ASSERT(thread_fetch_only_segments, !fetch_valid_o)
  end
  // A waiting bucket fetch is dropped on a flush.
  `GV_ASSERT_HANDSHAKE_WITHDRAW(thread_fetch, fetch_valid_o, fetch_ready_i, fetch_bucket_o, flush_i)

endmodule
