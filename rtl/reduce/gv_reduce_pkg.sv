// Types and point-operation microcode of the bucket reduction.
package gv_reduce_pkg;

  import gv_pkg::*;

  // HSIAO (72,64) CODE
  localparam int ECC_DATA_BITS = gv_secded_pkg::ECC_DATA_BITS;
  localparam int ECC_WORD_BITS = gv_secded_pkg::ECC_WORD_BITS;

  // CONTEXTS AND REGISTERS
  localparam int THREAD_BITS = 6;
  localparam int REG_BITS = 4;
  localparam int ADDR_BITS = THREAD_BITS + REG_BITS;
  localparam int PC_BITS = 7;

  typedef struct packed {
    logic [THREAD_BITS-1:0] thread;
    logic                   group;
  } point_ref_t;

  // Operand codes of a micro-op
  typedef enum logic [4:0] {
    OPD_D0   = 5'd0,   // destination point X
    OPD_D1   = 5'd1,   // Y
    OPD_D2   = 5'd2,   // ZZ
    OPD_D3   = 5'd3,   // ZZZ
    OPD_S0   = 5'd4,   // source point X
    OPD_S1   = 5'd5,
    OPD_S2   = 5'd6,
    OPD_S3   = 5'd7,
    OPD_T0   = 5'd8,   // temporaries of the running context
    OPD_T1   = 5'd9,
    OPD_T2   = 5'd10,
    OPD_T3   = 5'd11,
    OPD_T4   = 5'd12,
    OPD_T5   = 5'd13,
    OPD_T6   = 5'd14,
    OPD_T7   = 5'd15,
    OPD_ZERO = 5'd16,
    OPD_ONE  = 5'd17,  // MONT_ONE
    OPD_BX   = 5'd18,  // fetched bucket x
    OPD_BY   = 5'd19,  // fetched bucket y
    OPD_INV  = 5'd20,  // single-inversion result
    OPD_B    = 5'd21   // curve b in Montgomery form
  } operand_e;

  typedef enum logic [1:0] {
    UOP_MUL,
    UOP_ADD,
    UOP_SINV,
    UOP_CTL
  } uop_kind_e;

  typedef enum logic [1:0] {
    ZF_NONE = 2'd0,
    ZF_Z0   = 2'd1,
    ZF_Z1   = 2'd2
  } zflag_e;

  typedef enum logic [1:0] {
    CAP_NONE = 2'd0,
    CAP_X    = 2'd1,
    CAP_Y    = 2'd2
  } capture_e;

  typedef enum logic [2:0] {
    COND_ALWAYS,
    COND_Z0,
    COND_Z1,
    COND_Z0_AND_Z1,
    COND_INV_ZERO
  } cond_e;

  typedef enum logic [2:0] {
    ACT_NEXT,
    ACT_JUMP,
    ACT_END_OK,
    ACT_END_IDENT,
    ACT_END_FAIL
  } action_e;

  typedef struct packed {
    uop_kind_e          kind;
    fmul_pre_e          pre;
    logic               square;
    fmul_post_e         post;
    logic               sub;        // add lane subtracts
    operand_e           a;
    operand_e           b;
    operand_e           c;
    operand_e           d;
    operand_e           dst;
    zflag_e             zflag;
    capture_e           cap;
    logic               wait_all;   // control op waits for the zero-flag results
    logic               wait_inv;   // control op waits for the inversion
    cond_e              cond;
    action_e            act_true;
    action_e            act_false;
    logic [PC_BITS-1:0] target;
  } uop_t;

  // Resolved micro-op offered by a context to the issue stage
  localparam int OPERANDS = 4;  // a, b, c, d

  typedef struct packed {
    uop_kind_e                          kind;
    fmul_pre_e                          pre;
    logic                               square;
    fmul_post_e                         post;
    logic                               sub;
    logic [OPERANDS-1:0]                is_reg;
    logic [OPERANDS-1:0][ADDR_BITS-1:0] addr;
    logic [OPERANDS-1:0][4:0]           code;
    logic                               dst_write;
    logic [ADDR_BITS-1:0]               dst_addr;
    zflag_e                             zflag;
    capture_e                           cap;
  } issue_op_t;

  // Result tag, through the multiplier and the add lane
  typedef struct packed {
    logic [THREAD_BITS-1:0] thread;
    logic [ADDR_BITS-1:0]   addr;
    zflag_e                 zflag;
    capture_e               cap;
  } res_tag_t;

  // MERGE TREE
  // Segment t adds in the total of segment t + 2^k at level k while the low
  // k + 1 bits of t are zero. A context names only the register groups it can
  // reach: a segment its own and those of its merge partners, the join context
  // the total, the checkpoint and the window sum in segment 0.
  function automatic logic group_reachable(input int thread, input int segments,
                                           input int group_index);
    int owner;
    owner = group_index >> 1;
    if (thread < segments) begin
      if (owner == thread) return 1'b1;
      for (int k = 0; k < 16; k++) begin
        if ((thread & ((2 << k) - 1)) == 0 && owner == thread + (1 << k) && owner < segments &&
            group_index[0])
          return 1'b1;
      end
      return 1'b0;
    end
    if (thread == segments) return (owner == segments + 1) || (group_index == 1);
    return owner == thread;
  endfunction

  // PROGRAM ENTRIES
  localparam logic [PC_BITS-1:0] PC_MADD = 7'd0;
  localparam logic [PC_BITS-1:0] PC_MADD_EQX = 7'd13;
  localparam logic [PC_BITS-1:0] PC_ADD = 7'd17;
  localparam logic [PC_BITS-1:0] PC_ADD_EQX = 7'd34;
  localparam logic [PC_BITS-1:0] PC_DBL = 7'd38;
  localparam logic [PC_BITS-1:0] PC_MOV = 7'd49;
  localparam logic [PC_BITS-1:0] PC_MOVB = 7'd54;
  localparam logic [PC_BITS-1:0] PC_CONV = 7'd59;
  localparam logic [PC_BITS-1:0] PC_CHECK = 7'd72;

  typedef logic [PC_BITS-1:0] upc_t;

  function automatic uop_t uop_mul(operand_e dst, operand_e a, operand_e b,
                                   fmul_post_e post = POST_PASS, operand_e d = OPD_ZERO,
                                   zflag_e zflag = ZF_NONE);
    uop_t op;
    op = '0;
    op.kind = UOP_MUL;
    op.pre = PRE_PASS;
    op.post = post;
    op.a = a;
    op.b = b;
    op.c = OPD_ZERO;
    op.d = d;
    op.dst = dst;
    op.zflag = zflag;
    return op;
  endfunction

  function automatic uop_t uop_sqr(operand_e dst, operand_e a, fmul_post_e post = POST_PASS,
                                   operand_e d = OPD_ZERO, zflag_e zflag = ZF_NONE);
    uop_t op;
    op = uop_mul(dst, a, a, post, d, zflag);
    op.square = 1'b1;
    return op;
  endfunction

  function automatic uop_t uop_pre(operand_e dst, fmul_pre_e pre, operand_e a, operand_e c,
                                   operand_e b, fmul_post_e post, operand_e d, logic square);
    uop_t op;
    op = uop_mul(dst, a, b, post, d);
    op.pre = pre;
    op.c = c;
    op.square = square;
    return op;
  endfunction

  function automatic uop_t uop_add(operand_e dst, operand_e a, operand_e b, logic sub = 1'b0,
                                   zflag_e zflag = ZF_NONE);
    uop_t op;
    op = '0;
    op.kind = UOP_ADD;
    op.sub = sub;
    op.a = a;
    op.b = b;
    op.c = OPD_ZERO;
    op.d = OPD_ZERO;
    op.dst = dst;
    op.zflag = zflag;
    return op;
  endfunction

  function automatic uop_t uop_ctl(logic wait_all, cond_e cond, action_e act_true,
                                   action_e act_false, logic [PC_BITS-1:0] target = '0);
    uop_t op;
    op = '0;
    op.kind = UOP_CTL;
    op.a = OPD_ZERO;
    op.b = OPD_ZERO;
    op.c = OPD_ZERO;
    op.d = OPD_ZERO;
    op.dst = OPD_ZERO;
    op.wait_all = wait_all;
    op.cond = cond;
    op.act_true = act_true;
    op.act_false = act_false;
    op.target = target;
    return op;
  endfunction

  // MICROCODE
  // Point X, Y, ZZ, ZZZ of the destination are D0..D3 and of the source S0..S3.
  // Writes into a point register come after every read of its old value,
  // which in-order issue then keeps safe.
  function automatic uop_t reduce_uop(input upc_t pc);
    case (pc)
      // D += (BX, BY), mixed XYZZ plus affine
      // PPP + 2Q is formed as (P + X1) * PP + Q, which saves the separate
      // U2 + X1 product. Its first results go to T2 and T6, which the
      // addition before it writes early, so that it can start while that
      // addition drains.
      7'd0:  return uop_mul(OPD_T2, OPD_BX, OPD_D2, POST_SUB, OPD_D0, ZF_Z0);  // P
      7'd1:  return uop_mul(OPD_T6, OPD_BY, OPD_D3, POST_SUB, OPD_D1, ZF_Z1);  // R
      7'd2:  return uop_ctl(1'b1, COND_Z0, ACT_JUMP, ACT_NEXT, PC_MADD_EQX);
      7'd3:  return uop_sqr(OPD_T0, OPD_T2);  // PP
      7'd4:  return uop_mul(OPD_T4, OPD_D0, OPD_T0);  // Q
      7'd5:  return uop_mul(OPD_T5, OPD_T2, OPD_T0);  // PPP
      7'd6:  return uop_mul(OPD_D2, OPD_D2, OPD_T0);  // ZZ3
      7'd7:  return uop_pre(OPD_T3, PRE_ADD, OPD_T2, OPD_D0, OPD_T0, POST_ADD, OPD_T4, 1'b0);
      7'd8:  return uop_mul(OPD_D3, OPD_D3, OPD_T5);  // ZZZ3
      7'd9:  return uop_mul(OPD_T0, OPD_D1, OPD_T5);  // Y1 * PPP
      7'd10: return uop_sqr(OPD_D0, OPD_T6, POST_SUB, OPD_T3);  // X3
      7'd11: return uop_pre(OPD_D1, PRE_SUB, OPD_T4, OPD_D0, OPD_T6, POST_SUB, OPD_T0, 1'b0);
      7'd12: return uop_ctl(1'b0, COND_ALWAYS, ACT_END_OK, ACT_END_OK);
      // equal x: double, cancel or fail
      7'd13: return uop_ctl(1'b0, COND_Z1, ACT_JUMP, ACT_NEXT, PC_DBL);
      7'd14: return uop_add(OPD_T5, OPD_D1, OPD_D1);
      7'd15: return uop_add(OPD_T5, OPD_T5, OPD_T6, 1'b0, ZF_Z1);  // S2 + S1
      7'd16: return uop_ctl(1'b1, COND_Z1, ACT_END_IDENT, ACT_END_FAIL);

      // D += S, both XYZZ
      7'd17: return uop_mul(OPD_T0, OPD_D0, OPD_S2);  // U1
      7'd18: return uop_mul(OPD_T1, OPD_D1, OPD_S3);  // S1
      7'd19: return uop_mul(OPD_T2, OPD_D2, OPD_S2);  // ZZ1 * ZZ2
      7'd20: return uop_mul(OPD_T3, OPD_D3, OPD_S3);  // ZZZ1 * ZZZ2
      7'd21: return uop_mul(OPD_T4, OPD_S0, OPD_D2, POST_SUB, OPD_T0, ZF_Z0);  // P
      7'd22: return uop_mul(OPD_T6, OPD_S1, OPD_D3, POST_SUB, OPD_T1, ZF_Z1);  // R
      7'd23: return uop_ctl(1'b1, COND_Z0, ACT_JUMP, ACT_NEXT, PC_ADD_EQX);
      7'd24: return uop_sqr(OPD_T7, OPD_T4);  // PP
      7'd25: return uop_mul(OPD_T5, OPD_T0, OPD_T7);  // Q
      7'd26: return uop_mul(OPD_D2, OPD_T2, OPD_T7);  // ZZ3
      7'd27: return uop_mul(OPD_T2, OPD_T4, OPD_T7);  // PPP
      7'd28: return uop_pre(OPD_T0, PRE_ADD, OPD_T4, OPD_T0, OPD_T7, POST_ADD, OPD_T5, 1'b0);
      7'd29: return uop_mul(OPD_D3, OPD_T3, OPD_T2);  // ZZZ3
      7'd30: return uop_mul(OPD_T1, OPD_T1, OPD_T2);  // S1 * PPP
      7'd31: return uop_sqr(OPD_D0, OPD_T6, POST_SUB, OPD_T0);  // X3
      7'd32: return uop_pre(OPD_D1, PRE_SUB, OPD_T5, OPD_D0, OPD_T6, POST_SUB, OPD_T1, 1'b0);
      7'd33: return uop_ctl(1'b0, COND_ALWAYS, ACT_END_OK, ACT_END_OK);
      // equal x: double, cancel or fail
      7'd34: return uop_ctl(1'b0, COND_Z1, ACT_JUMP, ACT_NEXT, PC_DBL);
      7'd35: return uop_add(OPD_T7, OPD_T1, OPD_T1);
      7'd36: return uop_add(OPD_T7, OPD_T7, OPD_T6, 1'b0, ZF_Z1);  // S2 + S1
      7'd37: return uop_ctl(1'b1, COND_Z1, ACT_END_IDENT, ACT_END_FAIL);

      // D = 2 * D, a = 0
      7'd38: return uop_pre(OPD_T0, PRE_ADD, OPD_D1, OPD_D1, OPD_D1, POST_PASS, OPD_ZERO, 1'b1);
      7'd39: return uop_sqr(OPD_T1, OPD_D0, POST_TRIPLE);  // M
      7'd40: return uop_pre(OPD_T2, PRE_ADD, OPD_D1, OPD_D1, OPD_T0, POST_PASS, OPD_ZERO, 1'b0);
      7'd41: return uop_mul(OPD_T3, OPD_D0, OPD_T0);  // S
      7'd42: return uop_pre(OPD_T4, PRE_ADD, OPD_D0, OPD_D0, OPD_T0, POST_PASS, OPD_ZERO, 1'b0);
      7'd43: return uop_mul(OPD_D2, OPD_T0, OPD_D2);  // ZZ3
      7'd44: return uop_sqr(OPD_D0, OPD_T1, POST_SUB, OPD_T4);  // X3
      7'd45: return uop_mul(OPD_D3, OPD_T2, OPD_D3);  // ZZZ3
      7'd46: return uop_mul(OPD_T5, OPD_T2, OPD_D1);  // W * Y1
      7'd47: return uop_pre(OPD_D1, PRE_SUB, OPD_T3, OPD_D0, OPD_T1, POST_SUB, OPD_T5, 1'b0);
      7'd48: return uop_ctl(1'b0, COND_ALWAYS, ACT_END_OK, ACT_END_OK);

      // D = S
      7'd49: return uop_add(OPD_D0, OPD_S0, OPD_ZERO);
      7'd50: return uop_add(OPD_D1, OPD_S1, OPD_ZERO);
      7'd51: return uop_add(OPD_D2, OPD_S2, OPD_ZERO);
      7'd52: return uop_add(OPD_D3, OPD_S3, OPD_ZERO);
      7'd53: return uop_ctl(1'b0, COND_ALWAYS, ACT_END_OK, ACT_END_OK);

      // D = (BX, BY, 1, 1)
      7'd54: return uop_add(OPD_D0, OPD_BX, OPD_ZERO);
      7'd55: return uop_add(OPD_D1, OPD_BY, OPD_ZERO);
      7'd56: return uop_add(OPD_D2, OPD_ONE, OPD_ZERO);
      7'd57: return uop_add(OPD_D3, OPD_ONE, OPD_ZERO);
      7'd58: return uop_ctl(1'b0, COND_ALWAYS, ACT_END_OK, ACT_END_OK);

      // affine result of D, ZZ = 0 is the identity
      7'd59: return uop_add(OPD_T1, OPD_D2, OPD_ZERO, 1'b0, ZF_Z0);
      7'd60: return uop_mul(OPD_T0, OPD_D2, OPD_D3);  // ZZ * ZZZ
      7'd61: return uop_mul(OPD_T2, OPD_D0, OPD_D3);  // X * ZZZ
      7'd62: return uop_mul(OPD_T3, OPD_D1, OPD_D2);  // Y * ZZ
      7'd63: return uop_ctl(1'b1, COND_Z0, ACT_END_IDENT, ACT_NEXT);
      7'd64: begin
        uop_t op;
        op = uop_mul(OPD_ZERO, OPD_T0, OPD_ZERO);
        op.kind = UOP_SINV;
        return op;
      end
      7'd65: begin
        uop_t op;
        op = uop_ctl(1'b0, COND_INV_ZERO, ACT_END_FAIL, ACT_NEXT);
        op.wait_inv = 1'b1;
        return op;
      end
      7'd66: begin
        uop_t op;
        op = uop_mul(OPD_T4, OPD_T2, OPD_INV);
        op.cap = CAP_X;
        return op;
      end
      7'd67: begin
        uop_t op;
        op = uop_mul(OPD_T5, OPD_T3, OPD_INV);
        op.cap = CAP_Y;
        return op;
      end
      // affine check y^2 = x^3 + b
      7'd68: return uop_sqr(OPD_T6, OPD_T4);
      7'd69: return uop_mul(OPD_T7, OPD_T4, OPD_T6, POST_ADD, OPD_B);
      7'd70: return uop_sqr(OPD_T0, OPD_T5, POST_SUB, OPD_T7, ZF_Z0);
      7'd71: return uop_ctl(1'b1, COND_Z0, ACT_END_OK, ACT_END_FAIL);

      // acceptance test of D: ZZ^3 = ZZZ^2 and Y^2 = X^3 + b * ZZ^3
      7'd72:   return uop_sqr(OPD_T0, OPD_D2);
      7'd73:   return uop_mul(OPD_T1, OPD_T0, OPD_D2);  // ZZ^3
      7'd74:   return uop_sqr(OPD_T3, OPD_D0);
      7'd75:   return uop_sqr(OPD_T2, OPD_D3, POST_SUB, OPD_T1, ZF_Z0);
      7'd76:   return uop_mul(OPD_T4, OPD_T1, OPD_B);
      7'd77:   return uop_sqr(OPD_T5, OPD_D1, POST_SUB, OPD_T4);
      7'd78:   return uop_mul(OPD_T0, OPD_D0, OPD_T3, POST_SUB, OPD_T5, ZF_Z1);
      7'd79:   return uop_ctl(1'b1, COND_Z0_AND_Z1, ACT_END_OK, ACT_END_FAIL);
      default: return uop_ctl(1'b0, COND_ALWAYS, ACT_END_FAIL, ACT_END_FAIL);
    endcase
  endfunction

  // Entry points of the point operations a sequencer can start
  typedef enum logic [2:0] {
    PT_MADD,
    PT_ADD,
    PT_DBL,
    PT_MOV,
    PT_MOVB,
    PT_CONV,
    PT_CHECK
  } point_op_e;

  typedef enum logic [1:0] {
    PS_OK,
    PS_IDENT,
    PS_FAIL
  } point_status_e;

  function automatic upc_t point_entry(input point_op_e op);
    case (op)
      PT_MADD: return PC_MADD;
      PT_ADD:  return PC_ADD;
      PT_DBL:  return PC_DBL;
      PT_MOV:  return PC_MOV;
      PT_MOVB: return PC_MOVB;
      PT_CONV: return PC_CONV;
      default: return PC_CHECK;
    endcase
  endfunction

endpackage
