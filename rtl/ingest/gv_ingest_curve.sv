// Hold buffer that releases checked elements in index order, with the on-curve check.
module gv_ingest_curve
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter logic [FIELD_BITS-1:0] B_MONT = gv_curve_pkg::BLS12_381_B_MONT[FIELD_BITS-1:0]
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  logic                               pass_start_i,
    input  logic                               check_curve_i,
    input  logic                               in_valid_i,
    output logic                               in_ready_o,
    input  elem_meta_t                         in_meta_i,
    input  logic       [       FIELD_BITS-1:0] in_x_i,
    input  logic       [       FIELD_BITS-1:0] in_y_i,
    input  logic       [SCALAR_FIELD_BITS-1:0] in_scalar_i,
    input  logic                               in_bad_i,
    input  reason_e                            in_reason_i,
    output logic                               out_valid_o,
    input  logic                               out_ready_i,
    output elem_meta_t                         out_meta_o,
    output logic       [       FIELD_BITS-1:0] out_x_o,
    output logic       [       FIELD_BITS-1:0] out_y_o,
    output logic       [SCALAR_FIELD_BITS-1:0] out_scalar_o,
    output logic                               bad_valid_o,
    output reason_e                            bad_reason_o,
    output logic       [       INDEX_BITS-1:0] bad_index_o,
    output logic                               stop_o,
    output logic                               recheck_o,
    output logic                               parity_fail_o,
    output logic                               mul_req_valid_o,
    input  logic                               mul_req_ready_i,
    output fmul_ctrl_t                         mul_req_ctrl_o,
    output logic       [       FIELD_BITS-1:0] mul_req_a_o,
    output logic       [       FIELD_BITS-1:0] mul_req_b_o,
    output logic       [       FIELD_BITS-1:0] mul_req_c_o,
    output logic       [       FIELD_BITS-1:0] mul_req_d_o,
    input  logic                               mul_res_valid_i,
    input  logic       [    FMUL_TAG_BITS-1:0] mul_res_tag_i,
    input  logic       [       FIELD_BITS-1:0] mul_res_data_i,
    output logic                               busy_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int MUL_LATENCY = fmul_latency(FIELD_BITS);

  // An element holds its entry for about two multiplier latencies, so this
  // depth keeps one element in flight for every four cycles.
  localparam int ENTRIES = (2 * MUL_LATENCY + 16) / 4;
  localparam int HOLD_BITS = $clog2(ENTRIES);
  localparam int ENTRY_CODES = 1 << HOLD_BITS;  // flag vectors, entries past ENTRIES stay clear
  localparam int HOLD_COUNT_BITS = $clog2(ENTRIES + 1);
  localparam int INFLIGHT_BITS = $clog2(2 * ENTRIES + 3);
  localparam int CHUNK = 64;
  localparam int CHUNKS = (FE + CHUNK - 1) / CHUNK;
  localparam int ELEM_BITS = 1 + SCALAR_FIELD_BITS + 2 * FE;  // infinity, scalar, y, x
  localparam int PARITY_WORD_BITS = 64;
  localparam int PARITY_BITS = (ELEM_BITS + PARITY_WORD_BITS - 1) / PARITY_WORD_BITS;
  localparam int OPERAND_PARITY_BITS = (2 * FE + PARITY_WORD_BITS - 1) / PARITY_WORD_BITS;

  typedef logic [HOLD_BITS-1:0] entry_t;
  typedef logic [HOLD_COUNT_BITS-1:0] count_t;

  typedef enum logic [1:0] {
    PROD_X2 = 2'd0,  // x * x
    PROD_Y2 = 2'd1,  // y * y - b
    PROD_Z  = 2'd2   // x^2 * x - (y^2 - b)
  } product_e;

  typedef struct packed {
    logic [FMUL_TAG_BITS-HOLD_BITS-3:0] zero;
    product_e                           product;
    entry_t                             entry;
  } curve_tag_t;

  function automatic entry_t next_entry(input entry_t entry);
    return (entry == entry_t'(ENTRIES - 1)) ? '0 : entry + 1'b1;
  endfunction

  function automatic logic [PARITY_BITS-1:0] word_parity(input logic [ELEM_BITS-1:0] data);
    logic [PARITY_BITS*PARITY_WORD_BITS-1:0] wide;
    logic [PARITY_BITS-1:0] parity;
    wide = (PARITY_BITS * PARITY_WORD_BITS)'(data);
    for (int word = 0; word < PARITY_BITS; word++) begin
      parity[word] = ^wide[word*PARITY_WORD_BITS+:PARITY_WORD_BITS];
    end
    return parity;
  endfunction

  // ENTRY STATE
  logic [ENTRY_CODES-1:0] used_q, done_q, bad_q, rechecked_q, last_q, tainted_q;
  reason_e reason_q[ENTRY_CODES];
  entry_t tail_q, head_q;
  count_t count_q;
  logic [INDEX_BITS-1:0] head_index_q;
  logic curve_bad_q, reported_q;

  logic accept, need_check, release_head, report_head, out_free;
  logic verdict_valid, verdict_good, verdict_first, verdict_pass, operand_taint;
  entry_t verdict_entry, taint_entry;

  assign in_ready_o = (count_q != count_t'(ENTRIES)) && !curve_bad_q && !reported_q && !flush_i;
  assign accept = in_valid_i && in_ready_o;
  assign need_check = check_curve_i && !in_bad_i && !in_meta_i.infinity;

  assign out_free = !out_valid_o || out_ready_i;
  assign release_head = used_q[head_q] && done_q[head_q] && !bad_q[head_q] && out_free &&
      !reported_q && !flush_i;
  assign report_head = used_q[head_q] && bad_q[head_q] && !reported_q && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      done_q <= '0;
      bad_q <= '0;
      rechecked_q <= '0;
      last_q <= '0;
      tainted_q <= '0;
      tail_q <= '0;
      head_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      used_q <= '0;
      done_q <= '0;
      bad_q <= '0;
      rechecked_q <= '0;
      last_q <= '0;
      tainted_q <= '0;
      tail_q <= '0;
      head_q <= '0;
      count_q <= '0;
    end else begin
      if (accept) begin
        used_q[tail_q] <= 1'b1;
        done_q[tail_q] <= !need_check;
        bad_q[tail_q] <= in_bad_i;
        rechecked_q[tail_q] <= 1'b0;
        last_q[tail_q] <= in_meta_i.last;
        tainted_q[tail_q] <= 1'b0;
        tail_q <= next_entry(tail_q);
      end

      if (operand_taint) tainted_q[taint_entry] <= 1'b1;

      if (verdict_valid) begin
        if (verdict_pass || !verdict_first) done_q[verdict_entry] <= 1'b1;
        if (!verdict_pass && !verdict_first) bad_q[verdict_entry] <= 1'b1;
        if (!verdict_pass) rechecked_q[verdict_entry] <= 1'b1;
      end

      if (release_head) begin
        used_q[head_q] <= 1'b0;
        head_q <= next_entry(head_q);
      end

      count_q <= count_q + count_t'(accept) - count_t'(release_head);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) reason_q[tail_q] <= in_reason_i;
    if (verdict_valid && !verdict_pass && !verdict_first) reason_q[verdict_entry] <= RSN_OFF_CURVE;
  end

  // ELEMENT AND OPERAND STORAGE
  // The element RAM holds checked data until its release, so it carries word
  // parity in a side RAM. Index and last come from flops and counters, so an
  // upset in the RAM can fail the window but never end the pass early or
  // late.
  logic [ELEM_BITS-1:0] elem_wdata, elem_rdata;
  logic [PARITY_BITS-1:0] elem_parity;
  logic [2*FE-1:0] operand_rdata;
  logic [OPERAND_PARITY_BITS-1:0] operand_parity;
  logic [OPERAND_PARITY_BITS-1:0] operand_write_parity;
  logic [FE-1:0] x2_rdata, y2_rdata;
  logic select_valid;
  entry_t select_entry;
  curve_tag_t res_tag;
  logic res_take;

  assign elem_wdata = {in_meta_i.infinity, in_scalar_i, in_y_i, in_x_i};

  gv_ram_1r1w #(
      .WIDTH(ELEM_BITS),
      .DEPTH(ENTRIES)
  ) u_elem_ram (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(tail_q),
      .wdata_i(elem_wdata),
      .re_i   (release_head),
      .raddr_i(head_q),
      .rdata_o(elem_rdata)
  );

  gv_ram_1r1w #(
      .WIDTH(PARITY_BITS),
      .DEPTH(ENTRIES)
  ) u_elem_parity_ram (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(tail_q),
      .wdata_i(word_parity(elem_wdata)),
      .re_i   (release_head),
      .raddr_i(head_q),
      .rdata_o(elem_parity)
  );

  gv_ram_1r1w #(
      .WIDTH(2 * FE),
      .DEPTH(ENTRIES)
  ) u_operand_ram (
      .clk_i  (clk_i),
      .we_i   (accept && need_check),
      .waddr_i(tail_q),
      .wdata_i({in_y_i, in_x_i}),
      .re_i   (select_valid),
      .raddr_i(select_entry),
      .rdata_o(operand_rdata)
  );

  assign operand_write_parity = OPERAND_PARITY_BITS'(word_parity(ELEM_BITS'({in_y_i, in_x_i})));

  gv_ram_1r1w #(
      .WIDTH(OPERAND_PARITY_BITS),
      .DEPTH(ENTRIES)
  ) u_operand_parity_ram (
      .clk_i  (clk_i),
      .we_i   (accept && need_check),
      .waddr_i(tail_q),
      .wdata_i(operand_write_parity),
      .re_i   (select_valid),
      .raddr_i(select_entry),
      .rdata_o(operand_parity)
  );

  assign res_tag  = curve_tag_t'(mul_res_tag_i);
  assign res_take = mul_res_valid_i && !flush_i;

  gv_ram_1r1w #(
      .WIDTH(FE),
      .DEPTH(ENTRIES)
  ) u_x2_ram (
      .clk_i  (clk_i),
      .we_i   (res_take && (res_tag.product == PROD_X2)),
      .waddr_i(res_tag.entry),
      .wdata_i(mul_res_data_i),
      .re_i   (select_valid),
      .raddr_i(select_entry),
      .rdata_o(x2_rdata)
  );

  gv_ram_1r1w #(
      .WIDTH(FE),
      .DEPTH(ENTRIES)
  ) u_y2_ram (
      .clk_i  (clk_i),
      .we_i   (res_take && (res_tag.product == PROD_Y2)),
      .waddr_i(res_tag.entry),
      .wdata_i(mul_res_data_i),
      .re_i   (select_valid),
      .raddr_i(select_entry),
      .rdata_o(y2_rdata)
  );

  // WORK QUEUES
  // Products of older work go first: cubes, then rechecks, then fresh squares.
  logic fresh_valid, recheck_valid, cube_valid;
  logic fresh_ready, recheck_ready, cube_ready;
  logic fresh_pop, recheck_pop, cube_pop;
  entry_t fresh_entry, recheck_entry, cube_entry;
  logic cube_push, recheck_push;
  logic unused_counts;
  logic [HOLD_COUNT_BITS-1:0] fresh_count, recheck_count, cube_count;

  assign cube_push = res_take && (res_tag.product == PROD_Y2);
  assign recheck_push = verdict_valid && !verdict_pass && verdict_first;

  gv_fifo #(
      .WIDTH(HOLD_BITS),
      .DEPTH(ENTRIES)
  ) u_fresh_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (accept && need_check),
      .in_ready_o (fresh_ready),
      .in_data_i  (tail_q),
      .out_valid_o(fresh_valid),
      .out_ready_i(fresh_pop),
      .out_data_o (fresh_entry),
      .count_o    (fresh_count)
  );

  gv_fifo #(
      .WIDTH(HOLD_BITS),
      .DEPTH(ENTRIES)
  ) u_recheck_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (recheck_push),
      .in_ready_o (recheck_ready),
      .in_data_i  (verdict_entry),
      .out_valid_o(recheck_valid),
      .out_ready_i(recheck_pop),
      .out_data_o (recheck_entry),
      .count_o    (recheck_count)
  );

  gv_fifo #(
      .WIDTH(HOLD_BITS),
      .DEPTH(ENTRIES)
  ) u_cube_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (cube_push),
      .in_ready_o (cube_ready),
      .in_data_i  (res_tag.entry),
      .out_valid_o(cube_valid),
      .out_ready_i(cube_pop),
      .out_data_o (cube_entry),
      .count_o    (cube_count)
  );

  assign unused_counts = ^{fresh_count, recheck_count, cube_count};

  // OPERAND STAGE
  // The RAM outputs hold the operands of the selected entry until its last
  // product has moved to the request register.
  logic stage_valid_q, stage_cube_q, stage_phase_q;
  entry_t stage_entry_q;
  logic stage_last, stage_free, stage_move;
  logic req_valid_q, req_free, mul_accept;

  assign mul_accept = mul_req_valid_o && mul_req_ready_i;
  assign req_free = !req_valid_q || mul_accept;
  assign stage_move = stage_valid_q && req_free && !flush_i;
  assign stage_last = stage_cube_q || stage_phase_q;
  assign stage_free = !stage_valid_q || (stage_move && stage_last);

  assign cube_pop = stage_free && cube_valid && !flush_i;
  assign recheck_pop = stage_free && !cube_valid && recheck_valid && !flush_i;
  assign fresh_pop = stage_free && !cube_valid && !recheck_valid && fresh_valid && !curve_bad_q &&
      !flush_i;
  assign select_valid = cube_pop || recheck_pop || fresh_pop;

  always_comb begin
    if (cube_valid) select_entry = cube_entry;
    else if (recheck_valid) select_entry = recheck_entry;
    else select_entry = fresh_entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_cube_q  <= 1'b0;
      stage_phase_q <= 1'b0;
      stage_entry_q <= '0;
    end else if (flush_i) begin
      stage_valid_q <= 1'b0;
      stage_phase_q <= 1'b0;
    end else if (select_valid) begin
      stage_valid_q <= 1'b1;
      stage_cube_q  <= cube_pop;
      stage_phase_q <= 1'b0;
      stage_entry_q <= select_entry;
    end else if (stage_move) begin
      stage_valid_q <= !stage_last;
      stage_phase_q <= 1'b1;
    end
  end

  // An operand read with a parity error taints its entry, whose verdict is
  // then trusted neither way. The entry is taken as on the curve and the
  // window is failed, so the retry checks the point again.
  logic [OPERAND_PARITY_BITS-1:0] operand_read_parity;

  assign operand_read_parity = OPERAND_PARITY_BITS'(word_parity(ELEM_BITS'(operand_rdata)));
  assign taint_entry = stage_entry_q;
  assign operand_taint = stage_move && (operand_read_parity != operand_parity);

  // REQUEST REGISTER
  fmul_ctrl_t req_ctrl_q;
  logic [FE-1:0] req_a_q, req_b_q, req_d_q;
  curve_tag_t stage_tag;
  logic [INFLIGHT_BITS-1:0] inflight_q;

  always_comb begin
    stage_tag = '0;
    stage_tag.entry = stage_entry_q;
    if (stage_cube_q) stage_tag.product = PROD_Z;
    else if (stage_phase_q) stage_tag.product = PROD_Y2;
    else stage_tag.product = PROD_X2;
  end

  // The multiplier has no flush, so a request already offered stays through
  // a flush until it is taken. Its result is then dropped with the pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= stage_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_move) begin
      req_ctrl_q.pre <= PRE_PASS;
      req_ctrl_q.tag <= FMUL_TAG_BITS'(stage_tag);
      req_ctrl_q.square <= !stage_cube_q;
      req_ctrl_q.post <= (stage_cube_q || stage_phase_q) ? POST_SUB : POST_PASS;
      if (stage_cube_q) begin
        req_a_q <= x2_rdata;
        req_b_q <= operand_rdata[FE-1:0];
        req_d_q <= y2_rdata;
      end else begin
        req_a_q <= stage_phase_q ? operand_rdata[2*FE-1:FE] : operand_rdata[FE-1:0];
        req_b_q <= '0;
        req_d_q <= stage_phase_q ? B_MONT : '0;
      end
    end
  end

  assign mul_req_valid_o = req_valid_q;
  assign mul_req_ctrl_o = req_ctrl_q;
  assign mul_req_a_o = req_a_q;
  assign mul_req_b_o = req_b_q;
  assign mul_req_c_o = '0;
  assign mul_req_d_o = req_d_q;

  // Results of an abandoned pass still return after a flush, so the count
  // runs through it and keeps the unit busy until the last one is back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_BITS'(mul_accept) - INFLIGHT_BITS'(mul_res_valid_i);
    end
  end

  // ZERO TEST
  logic zero_valid_q;
  entry_t zero_entry_q;
  logic [CHUNKS-1:0] zero_chunk_q;
  logic [CHUNKS*CHUNK-1:0] res_wide;

  assign res_wide = (CHUNKS * CHUNK)'(mul_res_data_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_valid_q <= 1'b0;
    end else begin
      zero_valid_q <= res_take && (res_tag.product == PROD_Z);
    end
  end

  always_ff @(posedge clk_i) begin
    zero_entry_q <= res_tag.entry;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      zero_chunk_q[chunk] <= |res_wide[chunk*CHUNK+:CHUNK];
    end
  end

  assign verdict_valid = zero_valid_q && !flush_i;
  assign verdict_entry = zero_entry_q;
  assign verdict_good  = !(|zero_chunk_q);
  assign verdict_first = !rechecked_q[zero_entry_q];
  assign verdict_pass  = verdict_good || tainted_q[zero_entry_q];

  // FIRST BAD ELEMENT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      curve_bad_q <= 1'b0;
      reported_q <= 1'b0;
      head_index_q <= '0;
      bad_valid_o <= 1'b0;
      bad_reason_o <= RSN_NONE;
      bad_index_o <= '0;
      recheck_o <= 1'b0;
    end else if (flush_i || pass_start_i) begin
      curve_bad_q <= 1'b0;
      reported_q <= 1'b0;
      head_index_q <= '0;
      bad_valid_o <= 1'b0;
      bad_reason_o <= RSN_NONE;
      bad_index_o <= '0;
      recheck_o <= 1'b0;
    end else begin
      if (verdict_valid && !verdict_pass && !verdict_first) curve_bad_q <= 1'b1;
      recheck_o <= recheck_push;
      if (release_head) head_index_q <= head_index_q + 1'b1;
      bad_valid_o <= report_head;
      if (report_head) begin
        reported_q   <= 1'b1;
        bad_reason_o <= reason_q[head_q];
        bad_index_o  <= head_index_q;
      end
    end
  end

  assign stop_o = curve_bad_q || reported_q;

  // OUTPUT
  logic out_valid_q, out_fresh_q, out_last_q;
  logic [INDEX_BITS-1:0] out_meta_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_fresh_q <= 1'b0;
      out_last_q <= 1'b0;
      out_meta_index_q <= '0;
      parity_fail_o <= 1'b0;
    end else if (flush_i) begin
      out_valid_q   <= 1'b0;
      out_fresh_q   <= 1'b0;
      parity_fail_o <= 1'b0;
    end else begin
      if (out_free) out_valid_q <= release_head;
      out_fresh_q   <= release_head;
      parity_fail_o <= (out_fresh_q && (word_parity(elem_rdata) != elem_parity)) || operand_taint;
      if (release_head) begin
        out_meta_index_q <= head_index_q;
        out_last_q <= last_q[head_q];
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign {out_meta_o.infinity, out_scalar_o, out_y_o, out_x_o} = elem_rdata;
  assign out_meta_o.index = out_meta_index_q;
  assign out_meta_o.last = out_last_q;

  assign busy_o = (count_q != '0) || (inflight_q != '0) || stage_valid_q || req_valid_q ||
      out_valid_q || out_fresh_q || parity_fail_o || zero_valid_q;

  logic unused_in_index;
  assign unused_in_index = ^in_meta_i.index;

  // ASSERTIONS
  logic [INDEX_BITS-1:0] out_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_index_q <= '0;
    end else if (flush_i || pass_start_i) begin
      out_index_q <= '0;
    end else if (out_valid_o && out_ready_i) begin
      out_index_q <= out_index_q + 1'b1;
    end
  end

  `GV_ASSERT_HANDSHAKE(curve_mul_req, mul_req_valid_o, mul_req_ready_i, {
                       mul_req_ctrl_o, mul_req_a_o, mul_req_b_o, mul_req_d_o})
  `GV_ASSERT_HANDSHAKE_WITHDRAW(curve_out, out_valid_o, out_ready_i, {out_meta_o, out_x_o, out_y_o,
                                                                      out_scalar_o}, flush_i)
  `GV_ASSERT(curve_in_order, out_valid_o |-> (out_meta_o.index == out_index_q))
  `GV_ASSERT(curve_release_count, head_index_q == out_index_q + INDEX_BITS'(out_valid_o))
  `GV_ASSERT(curve_result_expected, mul_res_valid_i |-> (inflight_q != '0))
  `GV_ASSERT(curve_result_entry, res_take |-> used_q[res_tag.entry] && !done_q[res_tag.entry])
  `GV_ASSERT(
      curve_result_tag,
      mul_res_valid_i |-> (res_tag.zero == '0) && (res_tag.product inside {PROD_X2, PROD_Y2, PROD_Z}))
  `GV_ASSERT(curve_only_first_pass, mul_req_valid_o |-> check_curve_i)
  `GV_ASSERT(curve_fresh_room, (accept && need_check) |-> fresh_ready)
  `GV_ASSERT(curve_recheck_room, recheck_push |-> recheck_ready)
  `GV_ASSERT(curve_cube_room, cube_push |-> cube_ready)
  `GV_ASSERT(curve_verdict_pending,
             verdict_valid |-> used_q[verdict_entry] && !done_q[verdict_entry])
  `GV_ASSERT(curve_one_recheck, recheck_push |-> !rechecked_q[verdict_entry])
  `GV_ASSERT(curve_bad_done, (bad_q & ~done_q) == '0)
  `GV_ASSERT(curve_count_bound, count_q <= count_t'(ENTRIES))
  `GV_ASSERT(curve_in_index, accept |-> (in_meta_i.index == head_index_q + INDEX_BITS'(count_q)))
  `GV_ASSERT(curve_entry_range, (int'(head_q) < ENTRIES) && (int'(tail_q) < ENTRIES))
  `GV_ASSERT(curve_verdict_range, zero_valid_q |-> (int'(zero_entry_q) < ENTRIES))
  `GV_ASSERT(curve_spare_clear, (used_q >> ENTRIES) == '0)
  `GV_ASSERT(curve_taint_pending, operand_taint |-> used_q[stage_entry_q] && !done_q[stage_entry_q])
  `GV_ASSERT(curve_inflight_bound, inflight_q <= INFLIGHT_BITS'(2 * ENTRIES + 2))
  `GV_ASSERT(curve_single_report, bad_valid_o |=> !bad_valid_o)
  `GV_ASSERT(curve_nothing_after_report, reported_q |-> !release_head)

endmodule
