// Batched affine additions and doublings, sequenced through the shared multiplier.
module gv_padd
  import gv_pkg::*;
  import gv_padd_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BATCH_MAX = 256,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic pass_start_i,

    // SLOT OPERANDS
    input  logic                      op_valid_i,
    output logic                      op_ready_o,
    input  slot_op_t                  op_meta_i,
    input  logic     [FIELD_BITS-1:0] op_x1_i,
    input  logic     [FIELD_BITS-1:0] op_y1_i,
    input  logic     [FIELD_BITS-1:0] op_x2_i,
    input  logic     [FIELD_BITS-1:0] op_y2_i,

    // INVERSES
    input  logic                       inv_valid_i,
    output logic                       inv_ready_o,
    input  inv_meta_t                  inv_meta_i,
    input  logic      [FIELD_BITS-1:0] inv_value_i,

    // MULTIPLIER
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

    // BUCKET WRITE-BACK
    output logic                   bwr_valid_o,
    input  logic                   bwr_ready_i,
    output logic [BUCKET_BITS-1:0] bwr_bucket_o,
    output logic [ FIELD_BITS-1:0] bwr_x_o,
    output logic [ FIELD_BITS-1:0] bwr_y_o,

    // PAIR RESULTS
    output logic                        pair_valid_o,
    input  logic                        pair_ready_i,
    output pair_meta_t                  pair_meta_o,
    output logic       [FIELD_BITS-1:0] pair_x_o,
    output logic       [FIELD_BITS-1:0] pair_y_o,

    // BATCH RETIREMENT
    output logic                     batch_free_valid_o,
    output logic [BATCH_ID_BITS-1:0] batch_free_id_o,

    output logic win_fail_o,
    output logic idle_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int MUL_LATENCY = fmul_latency(FIELD_BITS);

  // Enough contexts for three product latencies at one inverse every two
  // cycles, plus the issue and output stages.
  localparam int CONTEXTS = (3 * MUL_LATENCY + 1) / 2 + 8;
  localparam int CTX_BITS = $clog2(CONTEXTS);
  localparam int SLOT_ADDR_BITS = (BATCH_MAX > 1) ? $clog2(BATCH_MAX) : 1;
  localparam int OPERAND_DEPTH = BATCH_CTX << SLOT_ADDR_BITS;
  localparam int OPERAND_ADDR_BITS = BATCH_ID_BITS + SLOT_ADDR_BITS;
  localparam int INFLIGHT_BITS = $clog2(MUL_LATENCY + 2);

  // STEPS AND PRODUCTS
  typedef enum logic [1:0] {
    STEP_OPEN   = 2'd0,  // first product, chosen by the slot kind
    STEP_LAMBDA = 2'd1,  // lambda = t * inv of a doubling
    STEP_X3     = 2'd2,
    STEP_Y3     = 2'd3
  } step_e;

  typedef enum logic [1:0] {
    PROD_T      = 2'd0,  // t = 3 * x1^2
    PROD_LAMBDA = 2'd1,
    PROD_X3     = 2'd2,
    PROD_Y3     = 2'd3
  } product_e;

  typedef struct packed {
    logic [BATCH_ID_BITS-1:0]  batch;
    logic [SLOT_ADDR_BITS-1:0] slot;
    logic [CTX_BITS-1:0]       ctx;
  } slot_handle_t;

  // Handles, steps and tags carry even parity wherever they are queued or
  // travel through the multiplier.
  typedef struct packed {
    slot_handle_t handle;
    logic         parity;
  } sealed_handle_t;

  typedef struct packed {
    step_e        step;
    slot_handle_t handle;
    logic         parity;
  } work_t;

  typedef struct packed {
    product_e     product;
    slot_handle_t handle;
    logic         parity;
  } mul_tag_t;

  typedef struct packed {
    info_word_t    meta;
    logic [FE-1:0] y2;
    logic [FE-1:0] y1;
    logic [FE-1:0] x1;
  } operand_t;

  localparam int TAG_USED_BITS = $bits(mul_tag_t);

  if (TAG_USED_BITS >= FMUL_TAG_BITS) begin : g_tag_check
    $error("gv_padd: multiplier tag too narrow for %0d bits", TAG_USED_BITS);
  end

  if (int'(INFO_COLUMNS[INFO_BITS-1]) >= (1 << SYNDROME_BITS)) begin : g_code_check
    $error("gv_padd: %0d syndrome bits are too few for the slot metadata", SYNDROME_BITS);
  end

  function automatic sealed_handle_t seal(input slot_handle_t handle);
    sealed_handle_t sealed;
    sealed.handle = handle;
    sealed.parity = ^handle;
    return sealed;
  endfunction

  function automatic logic is_doubling(input slot_kind_e kind);
    return (kind == OP_DBL_BUCKET) || (kind == OP_DBL_PAIR);
  endfunction

  function automatic logic is_pair(input slot_kind_e kind);
    return (kind == OP_ADD_PAIR) || (kind == OP_DBL_PAIR);
  endfunction

  function automatic logic [OPERAND_ADDR_BITS-1:0] operand_addr(
      input logic [BATCH_ID_BITS-1:0] batch, input logic [SLOT_ADDR_BITS-1:0] slot);
    return {batch, slot};
  endfunction

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // OPERAND STORE
  logic                             op_fire;
  logic     [OPERAND_ADDR_BITS-1:0] op_addr;
  operand_t                         op_row;
  logic                             operand_re;
  logic     [OPERAND_ADDR_BITS-1:0] operand_raddr;
  operand_t                         operand_rd;

  assign op_ready_o = live_q && !flush_i;
  assign op_fire = op_valid_i && op_ready_o;
  assign op_addr = operand_addr(op_meta_i.batch, op_meta_i.slot[SLOT_ADDR_BITS-1:0]);

  slot_info_t op_info;

  always_comb begin
    op_info.kind = op_meta_i.kind;
    op_info.bucket = op_meta_i.bucket;
    op_info.entry = op_meta_i.entry;
    op_row.meta = info_encode(op_info);
    op_row.y2 = op_y2_i;
    op_row.y1 = op_y1_i;
    op_row.x1 = op_x1_i;
  end

  gv_ram_1r1w #(
      .WIDTH($bits(operand_t)),
      .DEPTH(OPERAND_DEPTH)
  ) u_operand_ram (
      .clk_i  (clk_i),
      .we_i   (op_fire),
      .waddr_i(op_addr),
      .wdata_i(op_row),
      .re_i   (operand_re),
      .raddr_i(operand_raddr),
      .rdata_o(operand_rd)
  );

  // X SUM
  // s = x1 + x2 (x1 + x1 for a doubling) is written two cycles after its op.
  logic                         sum_valid;
  logic [               FE-1:0] sum_value;
  logic [OPERAND_ADDR_BITS-1:0] sum_addr;
  logic [   MODADD_LATENCY-1:0] sum_pending_q;
  logic                         sum_re;
  logic [               FE-1:0] sum_rd;

  gv_modadd #(
      .WIDTH   (FE),
      .MODULUS (P_MOD),
      .TAG_BITS(OPERAND_ADDR_BITS)
  ) u_sum_adder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (op_fire),
      .sub_i      (1'b0),
      .a_i        (op_x1_i),
      .b_i        (is_doubling(op_meta_i.kind) ? op_x1_i : op_x2_i),
      .tag_i      (op_addr),
      .out_valid_o(sum_valid),
      .sum_o      (sum_value),
      .tag_o      (sum_addr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sum_pending_q <= '0;
    else sum_pending_q <= {sum_pending_q[MODADD_LATENCY-2:0], op_fire};
  end

  gv_ram_1r1w #(
      .WIDTH(FE),
      .DEPTH(OPERAND_DEPTH)
  ) u_sum_ram (
      .clk_i  (clk_i),
      .we_i   (sum_valid),
      .waddr_i(sum_addr),
      .wdata_i(sum_value),
      .re_i   (sum_re),
      .raddr_i(operand_raddr),
      .rdata_o(sum_rd)
  );

  // CONTEXTS
  logic                          inv_fire;
  logic                          ctx_available;
  logic           [CTX_BITS-1:0] ctx_new;
  logic                          ctx_all_free;
  logic                          out_fire;
  sealed_handle_t                out_handle_q;

  assign inv_ready_o = live_q && !flush_i && ctx_available;
  assign inv_fire = inv_valid_i && inv_ready_o;

  gv_padd_ctx_pool #(
      .CONTEXTS(CONTEXTS)
  ) u_ctx_pool (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .take_i     (inv_fire),
      .available_o(ctx_available),
      .take_ctx_o (ctx_new),
      .give_i     (out_fire),
      .give_ctx_i (out_handle_q.handle.ctx),
      .full_o     (ctx_all_free)
  );

  // INVERSE INTAKE
  slot_handle_t   start_handle;
  sealed_handle_t start_in;
  logic           start_in_ready;
  logic           start_avail;
  logic           start_take;
  sealed_handle_t start_head;

  assign start_handle.batch = inv_meta_i.batch;
  assign start_handle.slot = inv_meta_i.slot[SLOT_ADDR_BITS-1:0];
  assign start_handle.ctx = ctx_new;
  assign start_in = seal(start_handle);

  logic                inv_re;
  logic [CTX_BITS-1:0] inv_raddr;
  logic [      FE-1:0] inv_rd;

  gv_ram_1r1w #(
      .WIDTH(FE),
      .DEPTH(CONTEXTS)
  ) u_inv_ram (
      .clk_i  (clk_i),
      .we_i   (inv_fire),
      .waddr_i(ctx_new),
      .wdata_i(inv_value_i),
      .re_i   (inv_re),
      .raddr_i(inv_raddr),
      .rdata_o(inv_rd)
  );

  logic [$clog2(CONTEXTS+1)-1:0] unused_start_count;

  gv_fifo #(
      .WIDTH($bits(sealed_handle_t)),
      .DEPTH(CONTEXTS)
  ) u_start_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (inv_fire),
      .in_ready_o (start_in_ready),
      .in_data_i  (start_in),
      .out_valid_o(start_avail),
      .out_ready_i(start_take),
      .out_data_o (start_head),
      .count_o    (unused_start_count)
  );

  // RESULTS
  mul_tag_t res_tag;
  logic     res_take;
  work_t    next_work;
  logic     next_push;
  logic     next_in_ready;
  logic     lambda_we;
  logic     x3_we;
  logic     y3_we;
  logic     out_in_ready;

  assign res_tag = mul_tag_t'(mul_res_tag_i[TAG_USED_BITS-1:0]);
  assign res_take = mul_res_valid_i && !flush_i;
  assign lambda_we = res_take && ((res_tag.product == PROD_T) || (res_tag.product == PROD_LAMBDA));
  assign x3_we = res_take && (res_tag.product == PROD_X3);
  assign y3_we = res_take && (res_tag.product == PROD_Y3);
  assign next_push = res_take && (res_tag.product != PROD_Y3);

  always_comb begin
    next_work.handle = res_tag.handle;
    case (res_tag.product)
      PROD_T: next_work.step = STEP_LAMBDA;
      PROD_LAMBDA: next_work.step = STEP_X3;
      default: next_work.step = STEP_Y3;
    endcase
    next_work.parity = ^{next_work.step, next_work.handle};
  end

  // Steps waiting to issue
  logic ready_avail;
  logic ready_take;
  work_t ready_head;
  logic [$clog2(CONTEXTS+1)-1:0] unused_ready_count;

  gv_fifo #(
      .WIDTH($bits(work_t)),
      .DEPTH(CONTEXTS)
  ) u_ready_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (next_push),
      .in_ready_o (next_in_ready),
      .in_data_i  (next_work),
      .out_valid_o(ready_avail),
      .out_ready_i(ready_take),
      .out_data_o (ready_head),
      .count_o    (unused_ready_count)
  );

  // CONTEXT DATA
  logic                lambda_re;
  logic                x3_re;
  logic [CTX_BITS-1:0] ctx_raddr;
  logic [      FE-1:0] lambda_rd;
  logic [      FE-1:0] x3_rd;

  gv_ram_1r1w #(
      .WIDTH(FE),
      .DEPTH(CONTEXTS)
  ) u_lambda_ram (
      .clk_i  (clk_i),
      .we_i   (lambda_we),
      .waddr_i(res_tag.handle.ctx),
      .wdata_i(mul_res_data_i),
      .re_i   (lambda_re),
      .raddr_i(ctx_raddr),
      .rdata_o(lambda_rd)
  );

  gv_ram_1r1w #(
      .WIDTH(FE),
      .DEPTH(CONTEXTS)
  ) u_x3_ram (
      .clk_i  (clk_i),
      .we_i   (x3_we),
      .waddr_i(res_tag.handle.ctx),
      .wdata_i(mul_res_data_i),
      .re_i   (x3_re),
      .raddr_i(ctx_raddr),
      .rdata_o(x3_rd)
  );

  assign inv_raddr = ctx_raddr;

  // ISSUE STAGE 0: PICK AND READ
  logic  s1_valid_q;
  work_t s1_work_q;
  logic  mul_fire;
  logic  s1_open;
  logic  s0_go;
  work_t pick;

  assign mul_fire = mul_req_valid_o && mul_req_ready_i;
  assign s1_open = !s1_valid_q || mul_fire;
  assign s0_go = live_q && !flush_i && s1_open && (ready_avail || start_avail);
  assign ready_take = s0_go && ready_avail;
  assign start_take = s0_go && !ready_avail;

  always_comb begin
    if (ready_avail) begin
      pick = ready_head;
    end else begin
      pick.step   = STEP_OPEN;
      pick.handle = start_head.handle;
      pick.parity = ^{STEP_OPEN, start_head.handle};
    end
  end

  assign operand_raddr = operand_addr(pick.handle.batch, pick.handle.slot);
  assign ctx_raddr = pick.handle.ctx;
  assign operand_re = s0_go && ((pick.step == STEP_OPEN) || (pick.step == STEP_Y3));
  assign sum_re = s0_go && (pick.step == STEP_X3);
  assign inv_re = s0_go && ((pick.step == STEP_OPEN) || (pick.step == STEP_LAMBDA));
  assign lambda_re = s0_go && (pick.step != STEP_OPEN);
  assign x3_re = s0_go && (pick.step == STEP_Y3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_work_q  <= '0;
    end else if (flush_i) begin
      s1_valid_q <= 1'b0;
    end else if (s1_open) begin
      s1_valid_q <= s0_go;
      if (s0_go) s1_work_q <= pick;
    end
  end

  // ISSUE STAGE 1: OPERANDS TO THE MULTIPLIER
  // The request is driven from the RAM outputs, which hold while it waits
  // because stage 0 reads nothing until it is taken.
  mul_tag_t   s1_tag;
  fmul_ctrl_t req_ctrl;
  logic       s1_doubling;

  assign s1_doubling = is_doubling(operand_rd.meta.info.kind);

  always_comb begin
    req_ctrl = '0;
    mul_req_a_o = '0;
    mul_req_b_o = '0;
    mul_req_c_o = '0;
    mul_req_d_o = '0;
    s1_tag.handle = s1_work_q.handle;
    s1_tag.product = PROD_LAMBDA;
    case (s1_work_q.step)
      STEP_OPEN: begin
        if (s1_doubling) begin
          s1_tag.product = PROD_T;
          req_ctrl.square = 1'b1;
          req_ctrl.post = POST_TRIPLE;
          mul_req_a_o = operand_rd.x1;
        end else begin
          req_ctrl.pre = PRE_SUB;
          mul_req_a_o  = operand_rd.y2;
          mul_req_c_o  = operand_rd.y1;
          mul_req_b_o  = inv_rd;
        end
      end
      STEP_LAMBDA: begin
        mul_req_a_o = lambda_rd;
        mul_req_b_o = inv_rd;
      end
      STEP_X3: begin
        s1_tag.product = PROD_X3;
        req_ctrl.square = 1'b1;
        req_ctrl.post = POST_SUB;
        mul_req_a_o = lambda_rd;
        mul_req_d_o = sum_rd;
      end
      STEP_Y3: begin
        s1_tag.product = PROD_Y3;
        req_ctrl.pre = PRE_SUB;
        req_ctrl.post = POST_SUB;
        mul_req_a_o = operand_rd.x1;
        mul_req_b_o = lambda_rd;
        mul_req_c_o = x3_rd;
        mul_req_d_o = operand_rd.y1;
      end
    endcase
    s1_tag.parity = ^{s1_tag.product, s1_tag.handle};
    req_ctrl.tag  = FMUL_TAG_BITS'(s1_tag);
  end

  assign mul_req_valid_o = s1_valid_q && !flush_i;
  assign mul_req_ctrl_o  = req_ctrl;

  // Products in flight are counted through a flush, so idle waits for them.
  logic [INFLIGHT_BITS-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (mul_fire && !mul_res_valid_i) begin
      inflight_q <= inflight_q + 1'b1;
    end else if (mul_res_valid_i && !mul_fire) begin
      inflight_q <= inflight_q - 1'b1;
    end
  end

  // OUTPUT DATA
  // Each context owns its output entry, so a y3 product never waits for
  // output space.
  logic                      out_x3_re;
  logic       [CTX_BITS-1:0] out_raddr;
  logic       [      FE-1:0] out_x3_rd;
  logic       [      FE-1:0] out_y3_rd;
  info_word_t                out_info_rd;
  info_read_t                out_info;

  // The metadata word moves over with its check bits as read, and is
  // corrected only where the result leaves.
  gv_ram_1r1w #(
      .WIDTH(INFO_WORD_BITS),
      .DEPTH(CONTEXTS)
  ) u_out_info_ram (
      .clk_i  (clk_i),
      .we_i   (mul_fire && (s1_work_q.step == STEP_OPEN)),
      .waddr_i(s1_work_q.handle.ctx),
      .wdata_i(operand_rd.meta),
      .re_i   (out_x3_re),
      .raddr_i(out_raddr),
      .rdata_o(out_info_rd)
  );

  gv_ram_1r1w #(
      .WIDTH(FE),
      .DEPTH(CONTEXTS)
  ) u_out_x3_ram (
      .clk_i  (clk_i),
      .we_i   (x3_we),
      .waddr_i(res_tag.handle.ctx),
      .wdata_i(mul_res_data_i),
      .re_i   (out_x3_re),
      .raddr_i(out_raddr),
      .rdata_o(out_x3_rd)
  );

  gv_ram_1r1w #(
      .WIDTH(FE),
      .DEPTH(CONTEXTS)
  ) u_out_y3_ram (
      .clk_i  (clk_i),
      .we_i   (y3_we),
      .waddr_i(res_tag.handle.ctx),
      .wdata_i(mul_res_data_i),
      .re_i   (out_x3_re),
      .raddr_i(out_raddr),
      .rdata_o(out_y3_rd)
  );

  // OUTPUT STAGE
  logic                                    out_avail;
  logic                                    out_go;
  logic                                    out_valid_q;
  sealed_handle_t                          out_head;
  logic                                    read_valid_q;  // head words read, routing decoded
  sealed_handle_t                          read_handle_q;
  slot_info_t                              out_route_q;
  logic                                    to_pair;
  logic           [$clog2(CONTEXTS+1)-1:0] out_count;

  gv_fifo #(
      .WIDTH($bits(sealed_handle_t)),
      .DEPTH(CONTEXTS)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (y3_we),
      .in_ready_o (out_in_ready),
      .in_data_i  (seal(res_tag.handle)),
      .out_valid_o(out_avail),
      .out_ready_i(out_go),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  // The metadata is decoded in a cycle of its own, so the ports see
  // registered routing. The x3 and y3 words hold at the RAM outputs until
  // the result leaves, because the next read waits for it. This limits the
  // stage to one result in two cycles, above the adder's rate of one in
  // three.
  assign out_go = live_q && !flush_i && out_avail && !read_valid_q && (!out_valid_q || out_fire);
  assign out_x3_re = out_go;
  assign out_raddr = out_head.handle.ctx;
  assign out_info = info_decode(out_info_rd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_handle_q <= '0;
      out_valid_q   <= 1'b0;
      out_handle_q  <= '0;
      out_route_q   <= '0;
    end else if (flush_i) begin
      read_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= out_go;
      if (out_go) read_handle_q <= out_head;
      if (read_valid_q) begin
        out_valid_q  <= 1'b1;
        out_handle_q <= read_handle_q;
        out_route_q  <= out_info.info;
      end else if (out_fire) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign to_pair = is_pair(out_route_q.kind);
  assign bwr_valid_o = out_valid_q && !flush_i && !to_pair;
  assign bwr_bucket_o = out_route_q.bucket;
  assign bwr_x_o = out_x3_rd;
  assign bwr_y_o = out_y3_rd;
  assign pair_valid_o = out_valid_q && !flush_i && to_pair;
  assign pair_meta_o.bucket = out_route_q.bucket;
  assign pair_meta_o.entry = out_route_q.entry;
  assign pair_x_o = out_x3_rd;
  assign pair_y_o = out_y3_rd;
  assign out_fire = (bwr_valid_o && bwr_ready_i) || (pair_valid_o && pair_ready_i);

  // BATCH ACCOUNTING
  logic batch_idle;

  gv_padd_batch #(
      .SLOT_ADDR_BITS(SLOT_ADDR_BITS)
  ) u_batch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .op_fire_i     (op_fire),
      .op_batch_i    (op_meta_i.batch),
      .op_slot_i     (op_meta_i.slot[SLOT_ADDR_BITS-1:0]),
      .inv_fire_i    (inv_fire),
      .inv_batch_i   (inv_meta_i.batch),
      .inv_slot_i    (inv_meta_i.slot[SLOT_ADDR_BITS-1:0]),
      .inv_last_i    (inv_meta_i.last),
      .retire_i      (out_fire),
      .retire_batch_i(out_handle_q.handle.batch),
      .retire_slot_i (out_handle_q.handle.slot),
      .free_valid_o  (batch_free_valid_o),
      .free_id_o     (batch_free_id_o),
      .idle_o        (batch_idle)
  );

  // STORAGE CHECKS
  // Any flipped bit in stored metadata, a queued handle or a tag fails the
  // window. Corrected metadata still routes the result, so the pass ends
  // and the window is rerun.
  logic meta_read;
  logic meta_error;
  logic handle_error;
  logic fail_q;

  assign meta_read = mul_fire && ((s1_work_q.step == STEP_OPEN) || (s1_work_q.step == STEP_Y3));
  assign meta_error = (meta_read && info_error(
      operand_rd.meta
  )) || (read_valid_q && out_info.error);
  assign handle_error = (ready_take && (^ready_head)) || (start_take && (^start_head)) ||
                        (mul_fire && (^s1_work_q)) || (res_take && (^res_tag)) ||
                        (out_go && (^out_head)) || (out_fire && (^out_handle_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fail_q <= 1'b0;
    else fail_q <= !flush_i && (meta_error || handle_error);
  end

  assign win_fail_o = fail_q;
  assign idle_o = ctx_all_free && (inflight_q == '0) && batch_idle && (sum_pending_q == '0);

  // Read only by the checks
  logic unused_bits;
  assign unused_bits = ^{op_meta_i.slot, inv_meta_i.slot, mul_res_tag_i, pass_start_i, start_in_ready, next_in_ready, out_in_ready};

  // CHECKS
  `GV_ASSERT_HANDSHAKE_WITHDRAW(padd_op_in, op_valid_i, op_ready_o, {op_meta_i, op_x1_i, op_y1_i,
                                                                     op_x2_i, op_y2_i}, flush_i)
  `GV_ASSERT_HANDSHAKE_WITHDRAW(padd_inv_in, inv_valid_i, inv_ready_o, {inv_meta_i, inv_value_i},
                                flush_i)
  `GV_ASSERT_HANDSHAKE(padd_mul_req, mul_req_valid_o, mul_req_ready_i, {
                       mul_req_ctrl_o, mul_req_a_o, mul_req_b_o, mul_req_c_o, mul_req_d_o})
  `GV_ASSERT_HANDSHAKE_WITHDRAW(padd_bwr, bwr_valid_o, bwr_ready_i, {bwr_bucket_o, bwr_x_o, bwr_y_o
                                }, flush_i)
  `GV_ASSERT_HANDSHAKE_WITHDRAW(padd_pair, pair_valid_o, pair_ready_i, {pair_meta_o, pair_x_o,
                                                                        pair_y_o}, flush_i)
  `GV_ASSERT_KNOWN(padd_res_valid_known, mul_res_valid_i)
  `GV_ASSERT_KNOWN(padd_free_known, batch_free_valid_o)
  `GV_ASSERT_KNOWN(padd_idle_known, idle_o)

  `GV_ASSERT(padd_op_slot_range, op_valid_i |-> (int'(op_meta_i.slot) < BATCH_MAX))
  `GV_ASSERT(padd_inv_slot_range, inv_valid_i |-> (int'(inv_meta_i.slot) < BATCH_MAX))
  `GV_ASSERT(padd_start_room, inv_fire |-> start_in_ready)
  `GV_ASSERT(padd_ready_room, next_push |-> next_in_ready)
  `GV_ASSERT(padd_out_room, y3_we |-> out_in_ready)
  `GV_ASSERT(padd_result_issued, mul_res_valid_i |-> (inflight_q != '0))
  `GV_ASSERT(padd_inflight_bound, int'(inflight_q) <= MUL_LATENCY)
  `GV_ASSERT(padd_no_flush_start, pass_start_i |-> !flush_i)
  `GV_ASSERT(padd_start_idle, pass_start_i |-> idle_o)

`ifdef GV_ASSERT_ON
  // Every result matches the tag issued exactly MUL_LATENCY cycles before,
  // and lands in a context that is still allocated.
  logic     [MUL_LATENCY-1:0] issued_valid_q;
  mul_tag_t                   issued_tag_q   [MUL_LATENCY];
  logic     [   CONTEXTS-1:0] ctx_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_valid_q <= '0;
      for (int i = 0; i < MUL_LATENCY; i++) issued_tag_q[i] <= '0;
    end else begin
      issued_valid_q[0] <= mul_fire;
      issued_tag_q[0]   <= s1_tag;
      for (int i = 1; i < MUL_LATENCY; i++) begin
        issued_valid_q[i] <= issued_valid_q[i-1];
        issued_tag_q[i]   <= issued_tag_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_live_q <= '0;
    end else if (flush_i) begin
      ctx_live_q <= '0;
    end else begin
      if (inv_fire) ctx_live_q[ctx_new] <= 1'b1;
      if (out_fire) ctx_live_q[out_handle_q.handle.ctx] <= 1'b0;
    end
  end

  `GV_ASSERT(padd_result_latency, mul_res_valid_i == issued_valid_q[MUL_LATENCY-1])
  `GV_ASSERT(padd_result_tag,
             mul_res_valid_i |-> (mul_res_tag_i == FMUL_TAG_BITS'(issued_tag_q[MUL_LATENCY-1])))
  `GV_ASSERT(padd_result_ctx_live, res_take |-> ctx_live_q[res_tag.handle.ctx])
  `GV_ASSERT(padd_issue_ctx_live, (mul_fire && !flush_i) |-> ctx_live_q[s1_work_q.handle.ctx])

  // CONTEXT BOUND
  // The adder is the multiplier's first client, so the inverter issues the
  // product of an inverse only in a cycle in which the adder issues none.
  // Contexts outside the output stage then never exceed one multiplier
  // latency plus the intake stages. The bucket port is ready throughout a
  // pass and the scheduler takes a pair result within a few cycles, so the
  // output stage holds only a few contexts. Together the two bounds keep a
  // context free for every inverse at the top level.
  localparam int INNER_BOUND = MUL_LATENCY + 4;
  localparam int OUT_BOUND = CONTEXTS - INNER_BOUND - 1;

  int contexts_live;
  int contexts_out;

  assign contexts_live = $countones(ctx_live_q);
  assign contexts_out  = int'(out_count) + int'(read_valid_q) + int'(out_valid_q);

  `GV_ASSERT(padd_contexts_inner, (contexts_live - contexts_out) <= INNER_BOUND, clk_i,
             rst_ni && !flush_i)
  `GV_ASSERT(padd_contexts_out, contexts_out <= OUT_BOUND, clk_i, rst_ni && !flush_i)

  // The adder is the multiplier's first client, so a request is refused only
  // in the cycle after reset, when none can be pending.
  `GV_ASSERT(padd_mul_never_refused, mul_req_valid_o |-> mul_req_ready_i)
`endif

  // COVERAGE
  `GV_COVER(padd_doubling, mul_fire && (s1_tag.product == PROD_T))
  `GV_COVER(padd_out_stall, out_valid_q && !out_fire)
  `GV_COVER(padd_batch_free, batch_free_valid_o)
  `GV_COVER(padd_meta_corrected, read_valid_q && out_info.error && !out_info.uncorrectable)

endmodule
