// Signed-digit recoding of each scalar for the window of the current pass.
module gv_recode
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int SCALAR_BITS = 255,
    parameter int WINDOW_BITS = 13,
    parameter logic [FIELD_BITS-1:0] P_MOD = gv_curve_pkg::BLS12_381_P[FIELD_BITS-1:0]
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  logic                                pass_start_i,
    input  pass_cfg_t                           pass_cfg_i,
    input  logic                                elem_valid_i,
    output logic                                elem_ready_o,
    input  elem_meta_t                          elem_meta_i,
    input  logic        [       FIELD_BITS-1:0] elem_x_i,
    input  logic        [       FIELD_BITS-1:0] elem_y_i,
    input  logic        [SCALAR_FIELD_BITS-1:0] elem_scalar_i,
    output logic                                pt_valid_o,
    input  logic                                pt_ready_i,
    output point_meta_t                         pt_meta_o,
    output logic        [       FIELD_BITS-1:0] pt_x_o,
    output logic        [       FIELD_BITS-1:0] pt_y_o,
    output logic                                input_done_o,
    output logic                                idle_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int C = WINDOW_BITS;
  localparam int NW = num_windows(SCALAR_BITS, WINDOW_BITS);
  localparam int PADDED_BITS = NW * C;
  localparam int LOWER = NW - 1;  // windows below the top one
  localparam int PREFIX_LEVELS = $clog2(LOWER);
  localparam int HALF_BITS = C - 1;

  // The output queue holds everything that can be in flight, because the
  // negation cannot stall. An element is counted for six cycles from its
  // acceptance to the cycle after its pop, so six entries keep the rate at
  // one element per cycle.
  localparam int OUT_DEPTH = 6;
  localparam int CREDIT_BITS = $clog2(OUT_DEPTH + 1);

  typedef logic [C-1:0] window_t;

  // PASS STATE
  logic [NW-1:0] window_sel_q;  // one-hot, fixed for the pass
  logic top_window_q;
  logic last_taken_q;
  logic [CREDIT_BITS-1:0] held_q;

  logic elem_take, stage2_drop, out_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_sel_q <= '0;
      top_window_q <= 1'b0;
    end else if (pass_start_i) begin
      for (int w = 0; w < NW; w++) begin
        window_sel_q[w] <= (int'(pass_cfg_i.window) == w);
      end
      top_window_q <= (int'(pass_cfg_i.window) == NW - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_taken_q <= 1'b0;
    end else if (flush_i) begin
      last_taken_q <= 1'b0;
    end else if (pass_start_i) begin
      last_taken_q <= (pass_cfg_i.count == '0);
    end else if (elem_take && elem_meta_i.last) begin
      last_taken_q <= 1'b1;
    end
  end

  // Every element is counted from its acceptance until its point leaves the
  // output queue or the element is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CREDIT_BITS'(elem_take) - CREDIT_BITS'(stage2_drop)
                - CREDIT_BITS'(out_pop);
    end
  end

  assign elem_ready_o = (held_q < CREDIT_BITS'(OUT_DEPTH)) && !flush_i;
  assign elem_take = elem_valid_i && elem_ready_o;

  // STAGE 1: WINDOWS, GENERATE AND PROPAGATE
  logic stage1_valid_q;
  logic [PADDED_BITS-1:0] scalar1_q;
  logic [FE-1:0] x1_q, y1_q;
  logic [INDEX_BITS-1:0] index1_q;
  logic infinity1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= elem_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (elem_take) begin
      scalar1_q <= PADDED_BITS'(elem_scalar_i[SCALAR_BITS-1:0]);
      x1_q <= elem_x_i;
      y1_q <= elem_y_i;
      index1_q <= elem_meta_i.index;
      infinity1_q <= elem_meta_i.infinity;
    end
  end

  window_t [NW-1:0] windows;
  logic [LOWER-1:0] generate_bits, propagate_bits;
  logic [LOWER-1:0] carry_out;  // out of window j, all lower windows included
  window_t selected_window;

  always_comb begin
    for (int w = 0; w < NW; w++) begin
      windows[w] = scalar1_q[w*C+:C];
    end
    for (int w = 0; w < LOWER; w++) begin
      generate_bits[w]  = windows[w][C-1] && (windows[w][C-2:0] != '0);
      propagate_bits[w] = windows[w][C-1] && (windows[w][C-2:0] == '0);
    end
  end

  // Kogge-Stone prefix of the window carries
  always_comb begin
    logic [LOWER-1:0] level_g, level_p, next_g, next_p;
    level_g = generate_bits;
    level_p = propagate_bits;
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      next_g = level_g;
      next_p = level_p;
      for (int w = 0; w < LOWER; w++) begin
        if (w >= (1 << level)) begin
          next_g[w] = level_g[w] || (level_p[w] && level_g[w-(1<<level)]);
          next_p[w] = level_p[w] && level_p[w-(1<<level)];
        end
      end
      level_g = next_g;
      level_p = next_p;
    end
    carry_out = level_g;
  end

  always_comb begin
    selected_window = '0;
    for (int w = 0; w < NW; w++) begin
      selected_window |= windows[w] & {C{window_sel_q[w]}};
    end
  end

  // STAGE 2: CARRY SELECT
  logic stage2_valid_q;
  logic [NW-1:0] carry_in2_q;
  window_t window2_q, window2_dec_q, window2_inv_q, window2_inv_dec_q;
  logic window2_zero_q, window2_ones_q, window2_gen_q, window2_prop_q;
  logic [FE-1:0] x2_q, y2_q;
  logic [INDEX_BITS-1:0] index2_q;
  logic infinity2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else if (flush_i) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      carry_in2_q <= {carry_out, 1'b0};
      window2_q <= selected_window;
      window2_dec_q <= selected_window - 1'b1;
      window2_inv_q <= ~selected_window;
      window2_inv_dec_q <= ~(selected_window + 1'b1);
      window2_zero_q <= (selected_window == '0);
      window2_ones_q <= (selected_window == '1);
      window2_gen_q <= selected_window[C-1] && (selected_window[C-2:0] != '0);
      window2_prop_q <= selected_window[C-1] && (selected_window[C-2:0] == '0);
      x2_q <= x1_q;
      y2_q <= y1_q;
      index2_q <= index1_q;
      infinity2_q <= infinity1_q;
    end
  end

  // With v = k_w + carry, a digit is negative when v > 2^(c-1), and then
  // |d| - 1 = 2^c - 1 - v is the complement of v.
  logic carry_in, negative2, zero_digit2, keep2;
  window_t bucket2;

  assign carry_in = |(carry_in2_q & window_sel_q);
  assign negative2 = window2_gen_q || (window2_prop_q && carry_in);
  assign zero_digit2 = carry_in ? window2_ones_q : window2_zero_q;
  assign keep2 = !zero_digit2 && !infinity2_q;
  assign stage2_drop = stage2_valid_q && !keep2 && !flush_i;

  always_comb begin
    unique case ({
      negative2, carry_in
    })
      2'b00:   bucket2 = window2_dec_q;
      2'b01:   bucket2 = window2_q;
      2'b10:   bucket2 = window2_inv_q;
      default: bucket2 = window2_inv_dec_q;
    endcase
  end

  // NEGATION OF Y
  // The adder always forms p - y, so it starts before the sign is known and
  // the sign only picks the result on its way out.
  localparam int NEGATE_TAG_BITS = INDEX_BITS + HALF_BITS + 1 + 2 * FE;

  logic [NEGATE_TAG_BITS-1:0] negate_tag_in, negate_tag_out;
  logic negate_in_valid, negate_valid;
  logic [FE-1:0] negate_sum, negate_x, negate_y, plain_y;
  logic [MODADD_LATENCY-1:0] negate_busy_q;  // shadow of the adder valids

  assign negate_in_valid = stage2_valid_q && keep2 && !flush_i;
  assign negate_tag_in   = {index2_q, bucket2[HALF_BITS-1:0], negative2, x2_q, y2_q};

  gv_modadd #(
      .WIDTH   (FE),
      .MODULUS (P_MOD),
      .TAG_BITS(NEGATE_TAG_BITS)
  ) u_negate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (negate_in_valid),
      .sub_i      (1'b1),
      .a_i        ('0),
      .b_i        (y2_q),
      .tag_i      (negate_tag_in),
      .out_valid_o(negate_valid),
      .sum_o      (negate_sum),
      .tag_o      (negate_tag_out)
  );

  // The adder has no flush, so its stages are tracked here and idle waits
  // for them to empty. Results that leave it during a flush are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      negate_busy_q <= '0;
    end else begin
      negate_busy_q <= {negate_busy_q[MODADD_LATENCY-2:0], negate_in_valid};
    end
  end

  // OUTPUT QUEUE
  localparam int OUT_BITS = $bits(point_meta_t) + 2 * FE;

  point_meta_t negate_meta;
  logic [INDEX_BITS-1:0] negate_index;
  logic [HALF_BITS-1:0] negate_bucket;
  logic negate_negative;
  logic out_valid;
  logic [OUT_BITS-1:0] out_data;
  logic out_ready;
  logic [CREDIT_BITS-1:0] out_count;

  assign {negate_index, negate_bucket, negate_negative, negate_x, plain_y} = negate_tag_out;
  assign negate_y = negate_negative ? negate_sum : plain_y;

  always_comb begin
    negate_meta = '0;
    negate_meta.index = negate_index;
    negate_meta.bucket = BUCKET_BITS'(negate_bucket);
    negate_meta.negative = negate_negative;
  end

  // A flush drains the queue one entry per cycle instead of clearing it, and
  // idle waits for the queue to empty.
  gv_fifo #(
      .WIDTH(OUT_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (negate_valid && !flush_i),
      .in_ready_o (out_ready),
      .in_data_i  ({negate_meta, negate_x, negate_y}),
      .out_valid_o(out_valid),
      .out_ready_i(pt_ready_i || flush_i),
      .out_data_o (out_data),
      .count_o    (out_count)
  );

  assign pt_valid_o = out_valid && !flush_i;
  assign {pt_meta_o, pt_x_o, pt_y_o} = out_data;
  assign out_pop = pt_valid_o && pt_ready_i;

  // STATUS
  assign input_done_o = last_taken_q && (held_q == '0);
  assign idle_o = (held_q == '0) && (negate_busy_q == '0) && (out_count == '0);

  logic unused_pass_cfg;
  assign unused_pass_cfg = ^{pass_cfg_i.point_base, pass_cfg_i.scalar_base,
                             pass_cfg_i.check_curve, pass_cfg_i.total_init, pass_cfg_i.convert,
                             pass_cfg_i.retry, pass_cfg_i.restore, elem_scalar_i};

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE_WITHDRAW(recode_elem_in, elem_valid_i, elem_ready_o, {
                                elem_meta_i, elem_x_i, elem_y_i, elem_scalar_i}, flush_i)
  `GV_ASSERT_HANDSHAKE_WITHDRAW(recode_pt_out, pt_valid_o, pt_ready_i, {pt_meta_o, pt_x_o, pt_y_o},
                                flush_i)
  `GV_ASSERT(recode_window_range, pass_start_i |-> (int'(pass_cfg_i.window) < NW))
  `GV_ASSERT(recode_bucket_range, (stage2_valid_q && keep2) |-> !bucket2[C-1])
  `GV_ASSERT(recode_top_no_carry, (negate_in_valid && top_window_q) |-> !negative2)
  `GV_ASSERT(recode_pt_bucket, pt_valid_o |-> (32'(pt_meta_o.bucket) < (32'd1 << (C - 1))))
  `GV_ASSERT(recode_queue_room, negate_valid && !flush_i |-> out_ready)
  `GV_ASSERT(recode_credit_range, held_q <= CREDIT_BITS'(OUT_DEPTH))
  `GV_ASSERT(recode_queue_bound, !flush_i |-> (out_count <= held_q))
  `GV_ASSERT_KNOWN(recode_done_known, input_done_o)

endmodule
