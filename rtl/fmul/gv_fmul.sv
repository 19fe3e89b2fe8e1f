// Shared Montgomery multiplier with add and subtract lanes, one product per cycle.
module gv_fmul
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = gv_curve_pkg::BLS12_381_FIELD_BITS,
    parameter logic [FIELD_BITS-1:0] P_MOD = gv_curve_pkg::BLS12_381_P[FIELD_BITS-1:0],
    parameter logic [63:0] P_NINV = gv_curve_pkg::BLS12_381_P_NINV
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic       [ FMUL_CLIENTS-1:0]                 req_valid_i,
    output logic       [ FMUL_CLIENTS-1:0]                 req_ready_o,
    input  fmul_ctrl_t [ FMUL_CLIENTS-1:0]                 req_ctrl_i,
    input  logic       [ FMUL_CLIENTS-1:0][FIELD_BITS-1:0] req_a_i,
    input  logic       [ FMUL_CLIENTS-1:0][FIELD_BITS-1:0] req_b_i,
    input  logic       [ FMUL_CLIENTS-1:0][FIELD_BITS-1:0] req_c_i,
    input  logic       [ FMUL_CLIENTS-1:0][FIELD_BITS-1:0] req_d_i,
    output logic       [ FMUL_CLIENTS-1:0]                 res_valid_o,
    output logic       [FMUL_TAG_BITS-1:0]                 res_tag_o,
    output logic       [   FIELD_BITS-1:0]                 res_data_o,
    output logic                                           idle_o
);

  `include "gv_assert.svh"

  localparam int CLIENT_BITS = $clog2(FMUL_CLIENTS);
  localparam int EXT_BITS = FIELD_BITS + 3;
  localparam int CORE_LATENCY = container_bits(FIELD_BITS) / 16 + 2;
  localparam int FOLD_LATENCY = 2;
  localparam int LATENCY = 1 + MODADD_LATENCY + CORE_LATENCY + 2 * FOLD_LATENCY;  // accept, lanes, core

  // The post operand and the result metadata wait in a RAM and are read one
  // cycle before the product reaches the post lane.
  localparam int DELAY = 1 + MODADD_LATENCY + CORE_LATENCY + 1;
  localparam int DELAY_DEPTH = 2 ** $clog2(DELAY + 1);
  localparam int DELAY_ADDR_BITS = $clog2(DELAY_DEPTH);
  localparam int INFLIGHT_BITS = $clog2(LATENCY + 1);

  if (LATENCY != fmul_latency(FIELD_BITS)) begin : g_latency_check
    $error("fmul_latency() differs from the pipeline depth %0d", LATENCY);
  end

  typedef logic [FIELD_BITS-1:0] elem_t;
  typedef logic [EXT_BITS-1:0] ext_t;

  typedef struct packed {
    logic [CLIENT_BITS-1:0]   client;
    logic [FMUL_TAG_BITS-1:0] tag;
  } result_meta_t;

  typedef struct packed {
    fmul_post_e   post;
    result_meta_t result;
    elem_t        d;
  } delay_word_t;

  // ARBITER
  logic run_q;  // low in reset and for one cycle after
  logic [FMUL_CLIENTS-1:0] grant;
  logic accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_comb begin
    logic higher;
    higher = 1'b0;
    for (int k = 0; k < FMUL_CLIENTS; k++) begin
      req_ready_o[k] = run_q && !higher;
      higher = higher | req_valid_i[k];
    end
  end

  assign grant  = req_valid_i & req_ready_o;
  assign accept = |grant;

  // REQUEST SELECT
  fmul_ctrl_t sel_ctrl;
  elem_t sel_a, sel_b, sel_c, sel_d;
  logic [CLIENT_BITS-1:0] sel_client;

  always_comb begin
    sel_ctrl   = '0;
    sel_a      = '0;
    sel_b      = '0;
    sel_c      = '0;
    sel_d      = '0;
    sel_client = '0;
    for (int k = 0; k < FMUL_CLIENTS; k++) begin
      sel_ctrl   = sel_ctrl | (req_ctrl_i[k] & {$bits(fmul_ctrl_t) {grant[k]}});
      sel_a      = sel_a | (req_a_i[k] & {FIELD_BITS{grant[k]}});
      sel_b      = sel_b | (req_b_i[k] & {FIELD_BITS{grant[k]}});
      sel_c      = sel_c | (req_c_i[k] & {FIELD_BITS{grant[k]}});
      sel_d      = sel_d | (req_d_i[k] & {FIELD_BITS{grant[k]}});
      sel_client = sel_client | (CLIENT_BITS'(k) & {CLIENT_BITS{grant[k]}});
    end
  end

  // ACCEPT STAGE
  logic acc_valid_q;
  fmul_pre_e acc_pre_q;
  logic acc_square_q;
  elem_t acc_a_q, acc_b_q, acc_c_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_pre_q    <= sel_ctrl.pre;
    acc_square_q <= sel_ctrl.square;
    acc_a_q      <= sel_a;
    acc_b_q      <= sel_b;
    acc_c_q      <= sel_c;
  end

  // POST OPERAND DELAY
  logic [DELAY_ADDR_BITS-1:0] slot_q;
  delay_word_t delay_wdata, delay_rdata;
  logic delay_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign delay_wdata.post = sel_ctrl.post;
  assign delay_wdata.result.client = sel_client;
  assign delay_wdata.result.tag = sel_ctrl.tag;
  assign delay_wdata.d = sel_d;

  gv_ram_1r1w #(
      .WIDTH($bits(delay_word_t)),
      .DEPTH(DELAY_DEPTH)
  ) u_delay_ram (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(slot_q),
      .wdata_i(delay_wdata),
      .re_i   (delay_read),
      .raddr_i(slot_q - DELAY_ADDR_BITS'(DELAY)),
      .rdata_o(delay_rdata)
  );

  // PRE LANE
  logic pre_valid, pre_square;
  elem_t lane_a, lane_b;
  elem_t b_mid_q, b_late_q;

  gv_modadd #(
      .WIDTH   (FIELD_BITS),
      .MODULUS (P_MOD),
      .TAG_BITS(1)
  ) u_pre (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (acc_valid_q),
      .sub_i      (acc_pre_q == PRE_SUB),
      .a_i        (acc_a_q),
      .b_i        ((acc_pre_q == PRE_PASS) ? '0 : acc_c_q),
      .tag_i      (acc_square_q),
      .out_valid_o(pre_valid),
      .sum_o      (lane_a),
      .tag_o      (pre_square)
  );

  always_ff @(posedge clk_i) begin
    b_mid_q  <= acc_b_q;
    b_late_q <= b_mid_q;
  end

  assign lane_b = pre_square ? lane_a : b_late_q;

  // PRODUCT
  logic core_valid, core_cin;
  logic [FIELD_BITS+1:0] core_sum, core_carry;
  logic mont_valid, reduce_mid_valid;
  elem_t mont;

  gv_fmul_core #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (P_NINV)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pre_valid),
      .a_i        (lane_a),
      .b_i        (lane_b),
      .out_valid_o(core_valid),
      .sum_o      (core_sum),
      .carry_o    (core_carry),
      .cin_o      (core_cin)
  );

  gv_fmul_fold #(
      .WIDTH  (FIELD_BITS),
      .MODULUS(P_MOD)
  ) u_reduce (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (core_valid),
      .x_i        (EXT_BITS'(core_sum)),
      .y_i        (EXT_BITS'(core_carry)),
      .offset_i   (1'b0),
      .cin_i      (core_cin),
      .mid_valid_o(reduce_mid_valid),
      .out_valid_o(mont_valid),
      .sum_o      (mont)
  );

  assign delay_read = reduce_mid_valid;

  // POST LANE
  // Differences add one modulus up front, so every case sums into [0, 3p).
  ext_t post_x, post_y;
  logic post_offset, post_cin;
  logic post_mid_valid, post_valid;
  result_meta_t meta_mid_q, meta_q;

  always_comb begin
    post_x = EXT_BITS'(mont);
    post_y = '0;
    post_offset = 1'b0;
    post_cin = 1'b0;
    case (delay_rdata.post)
      POST_ADD: begin
        post_y = EXT_BITS'(delay_rdata.d);
      end
      POST_SUB: begin
        post_y = ~EXT_BITS'(delay_rdata.d);
        post_offset = 1'b1;
        post_cin = 1'b1;
      end
      POST_RSUB: begin
        post_x = EXT_BITS'(delay_rdata.d);
        post_y = ~EXT_BITS'(mont);
        post_offset = 1'b1;
        post_cin = 1'b1;
      end
      POST_TRIPLE: begin
        post_y = EXT_BITS'(mont) << 1;
      end
      default: ;
    endcase
  end

  gv_fmul_fold #(
      .WIDTH  (FIELD_BITS),
      .MODULUS(P_MOD)
  ) u_post (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mont_valid),
      .x_i        (post_x),
      .y_i        (post_y),
      .offset_i   (post_offset),
      .cin_i      (post_cin),
      .mid_valid_o(post_mid_valid),
      .out_valid_o(post_valid),
      .sum_o      (res_data_o)
  );

  always_ff @(posedge clk_i) begin
    meta_mid_q <= delay_rdata.result;
    meta_q     <= meta_mid_q;
  end

  // RESULT BUS
  always_comb begin
    for (int k = 0; k < FMUL_CLIENTS; k++) begin
      res_valid_o[k] = post_valid && (meta_q.client == CLIENT_BITS'(k));
    end
  end

  assign res_tag_o = meta_q.tag;

  // IN-FLIGHT COUNT
  logic [INFLIGHT_BITS-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_BITS'(accept) - INFLIGHT_BITS'(post_valid);
    end
  end

  assign idle_o = (inflight_q == '0);

  // ASSERTIONS
  for (genvar k = 0; k < FMUL_CLIENTS; k++) begin : g_client
    `GV_ASSERT_HANDSHAKE(fmul_req, req_valid_i[k], req_ready_o[k], req_ctrl_i[k])
  end

  `GV_ASSERT_KNOWN(fmul_req_valid_known, req_valid_i)
  `GV_ASSERT(fmul_one_grant, $onehot0(grant))
  `GV_ASSERT(fmul_pre_legal, accept |-> (sel_ctrl.pre inside {PRE_PASS, PRE_ADD, PRE_SUB}))
  `GV_ASSERT(
      fmul_post_legal,
      accept |-> (sel_ctrl.post inside {POST_PASS, POST_ADD, POST_SUB, POST_RSUB, POST_TRIPLE}))
  `GV_ASSERT(fmul_a_reduced, accept |-> !$isunknown(sel_a) && (sel_a < P_MOD))
  `GV_ASSERT(fmul_b_reduced, accept && !sel_ctrl.square |-> !$isunknown(sel_b) && (sel_b < P_MOD))
  `GV_ASSERT(fmul_c_reduced, accept && (sel_ctrl.pre != PRE_PASS) |-> !$isunknown(sel_c)
                             && (sel_c < P_MOD))
  `GV_ASSERT(fmul_d_reduced,
             accept && (sel_ctrl.post inside {POST_ADD, POST_SUB, POST_RSUB}) |-> !$isunknown
             (sel_d) && (sel_d < P_MOD))
  `GV_ASSERT(
      fmul_idle_empty,
      idle_o |-> !(acc_valid_q || pre_valid || core_valid || reduce_mid_valid || mont_valid || post_mid_valid || post_valid))
  `GV_ASSERT_KNOWN(fmul_res_valid_known, res_valid_o)
  `GV_ASSERT(fmul_res_known, post_valid |-> !$isunknown({res_tag_o, res_data_o}))
  `GV_ASSERT(fmul_res_reduced, post_valid |-> (res_data_o < P_MOD))
  `GV_ASSERT(fmul_res_one_client, $onehot0(res_valid_o))
  `GV_ASSERT(fmul_inflight_bound, inflight_q <= INFLIGHT_BITS'(LATENCY))
  `GV_ASSERT_KNOWN(fmul_idle_known, idle_o)

endmodule
