// One radix-2 decimation-in-frequency stage with its delay storage, twiddle table and product.
module gv_ntt_core_stage
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS = 255,
    parameter  int STAGE      = 0,
    localparam int SPAN       = 1 << STAGE,
    localparam int SPAN_BITS  = (STAGE > 0) ? STAGE : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,   // pass start or flush
    input logic flush_i,
    input logic active_i,  // span below the transform size, else bypassed
    input logic inverse_i,

    // SLOT STREAM
    input  logic                  in_valid_i,
    input  logic                  in_empty_i,
    input  logic [FIELD_BITS-1:0] in_data_i,
    output logic                  out_valid_o,
    output logic                  out_empty_o,
    output logic [FIELD_BITS-1:0] out_data_o,

    // TWIDDLE TABLE
    input  logic                  table_we_i,
    input  logic [ SPAN_BITS-1:0] table_waddr_i,
    input  logic [FIELD_BITS-1:0] table_wdata_i,
    input  logic                  table_re_i,
    input  logic [ SPAN_BITS-1:0] table_raddr_i,
    output logic                  table_rvalid_o,
    output logic [FIELD_BITS-1:0] table_rdata_o,
    output logic                  table_rcorrected_o,
    output logic                  table_rlost_o,

    output logic busy_o,
    output logic ecc_corrected_o,  // datapath reads only
    output logic ecc_lost_o
);

  `include "gv_assert.svh"

  localparam logic [FIELD_BITS-1:0] P_MOD = FIELD_BITS'(gv_ntt_field_pkg::field_p(FIELD_BITS));
  localparam logic [63:0] P_NINV = gv_ntt_field_pkg::field_p_ninv(FIELD_BITS);
  localparam logic [FIELD_BITS-1:0] MONT_ONE = FIELD_BITS'(gv_ntt_field_pkg::field_mont_one(
      FIELD_BITS
  ));
  localparam int MUL_LATENCY = mont_latency(FIELD_BITS);
  localparam int RAM_LATENCY = 3;

  // PIPELINE TIMING
  // Cycles count from c0, the stage's input register. The long stages keep
  // pairs and differences in one buffer, read at c0 and written at
  // DELAY_WRITE_CYCLE. The next read of an entry comes SPAN slots later,
  // which needs SPAN >= DELAY_WRITE_CYCLE + 2 without bubbles. Shorter stages
  // keep the first operands and the differences apart, and read each
  // difference one cycle after its last possible write, so they take longer.
  localparam int DELAY_OPERAND_CYCLE = RAM_LATENCY + 1;
  localparam int DELAY_WRITE_CYCLE = DELAY_OPERAND_CYCLE + gv_pkg::MODADD_LATENCY;
  localparam int SHARED_MIN_SPAN = DELAY_WRITE_CYCLE + 2;
  localparam bit SHARED = (SPAN >= SHARED_MIN_SPAN);

  localparam int FIRST_READ_CYCLE = 1;
  localparam int SPLIT_OPERAND_CYCLE = FIRST_READ_CYCLE + RAM_LATENCY + 1;
  localparam int DIFF_WRITE_CYCLE = SPLIT_OPERAND_CYCLE + gv_pkg::MODADD_LATENCY;
  localparam int DIFF_READ_CYCLE = DIFF_WRITE_CYCLE + 1;
  localparam int SPLIT_OUT_CYCLE = DIFF_READ_CYCLE + RAM_LATENCY + 1;

  localparam int OPERAND_CYCLE = SHARED ? DELAY_OPERAND_CYCLE : SPLIT_OPERAND_CYCLE;
  localparam int OUT_CYCLE = SHARED ? DELAY_WRITE_CYCLE : SPLIT_OUT_CYCLE;
  localparam int TWIDDLE_READ_CYCLE = OUT_CYCLE - RAM_LATENCY - 1;
  localparam bit PRODUCT = (STAGE > 0);

  typedef logic [FIELD_BITS-1:0] elem_t;
  typedef logic [SPAN_BITS-1:0] index_t;

  // Each view of the pipeline below uses only the fields of its cycle.
  typedef struct packed {
    logic   empty;          // output slot carries no element
    logic   half;           // second half of its block
    logic   primed;         // a whole block went before
    logic   swap;           // inverse difference b - a
    index_t index;
    index_t twiddle_index;
  } slot_t;

  // SLOT POSITION
  localparam logic [STAGE:0] INDEX_MASK = (STAGE + 1)'(SPAN - 1);

  logic [STAGE:0] count_q;
  logic primed_q;
  logic block_empty_q;  // some slot of the current block is empty
  logic last_empty_q;  // some slot of the previous block was empty
  logic take;
  index_t in_index;
  logic in_half;
  slot_t in_slot;

  assign take = in_valid_i && !flush_i;
  assign in_half = count_q[STAGE];
  assign in_index = SPAN_BITS'(count_q & INDEX_MASK);

  always_comb begin
    in_slot.half = in_half;
    in_slot.primed = primed_q;
    in_slot.index = in_index;
    in_slot.swap = inverse_i && (in_index != '0);
    in_slot.twiddle_index = in_slot.swap ? SPAN_BITS'(SPAN - int'(in_index)) : in_index;
    if (!active_i) begin
      in_slot.empty = in_empty_i;
    end else if (in_half) begin
      in_slot.empty = block_empty_q || in_empty_i;
    end else begin
      in_slot.empty = !primed_q || last_empty_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      primed_q <= 1'b0;
      block_empty_q <= 1'b0;
      last_empty_q <= 1'b0;
    end else if (clear_i) begin
      count_q <= '0;
      primed_q <= 1'b0;
      block_empty_q <= 1'b0;
      last_empty_q <= 1'b0;
    end else if (take) begin
      count_q <= count_q + 1'b1;
      block_empty_q <= ((count_q == '0) ? 1'b0 : block_empty_q) || in_empty_i;
      if (count_q == '1) begin
        primed_q <= 1'b1;
        last_empty_q <= block_empty_q || in_empty_i;
      end
    end
  end

  // SLOT PIPELINE
  logic [OUT_CYCLE:0] valid_q;
  slot_t slot_q[OUT_CYCLE+1];
  elem_t data_q[OPERAND_CYCLE];  // input data, c0 up to the operand cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OUT_CYCLE-1:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q[0] <= in_slot;
    data_q[0] <= in_data_i;
    for (int c = 1; c <= OUT_CYCLE; c++) slot_q[c] <= slot_q[c-1];
    for (int c = 1; c < OPERAND_CYCLE; c++) data_q[c] <= data_q[c-1];
  end

  // BUTTERFLY
  // The adder gives the stage output and the subtractor the word to store,
  // so bypass and delayed words pass them with a zero operand.
  elem_t add_a_q, add_b_q, sub_a_q, sub_b_q;
  elem_t sum, diff;
  elem_t pair_word, pair;  // first operand, or the stored difference, as read
  logic pair_corrected, pair_lost;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t operand_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  elem_t operand_data;

  // A lost word is replaced by zero, so every operand stays reduced and
  // the pass fails on the error alone.
  assign pair = pair_lost ? '0 : pair_word;
  assign operand_slot = slot_q[OPERAND_CYCLE-1];
  assign operand_data = data_q[OPERAND_CYCLE-1];

  always_ff @(posedge clk_i) begin
    add_b_q <= '0;
    sub_b_q <= '0;
    if (!active_i) begin
      add_a_q <= operand_data;
      sub_a_q <= operand_data;
    end else if (operand_slot.half) begin
      add_a_q <= pair;
      add_b_q <= operand_data;
      sub_a_q <= operand_slot.swap ? operand_data : pair;
      sub_b_q <= operand_slot.swap ? pair : operand_data;
    end else begin
      add_a_q <= (SHARED && operand_slot.primed) ? pair : '0;
      sub_a_q <= SHARED ? operand_data : '0;
    end
  end

  logic add_valid, sub_valid, add_tag, sub_tag;

  gv_modadd #(
      .WIDTH  (FIELD_BITS),
      .MODULUS(P_MOD)
  ) u_add (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[OPERAND_CYCLE]),
      .sub_i      (1'b0),
      .a_i        (add_a_q),
      .b_i        (add_b_q),
      .tag_i      (1'b0),
      .out_valid_o(add_valid),
      .sum_o      (sum),
      .tag_o      (add_tag)
  );

  gv_modadd #(
      .WIDTH  (FIELD_BITS),
      .MODULUS(P_MOD)
  ) u_sub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[OPERAND_CYCLE]),
      .sub_i      (1'b1),
      .a_i        (sub_a_q),
      .b_i        (sub_b_q),
      .tag_i      (1'b0),
      .out_valid_o(sub_valid),
      .sum_o      (diff),
      .tag_o      (sub_tag)
  );

  // DELAY STORAGE
  elem_t stage_out;  // butterfly output at OUT_CYCLE
  logic buffer_corrected, buffer_lost;

  if (SHARED) begin : g_shared
    // One entry per index holds the first operand during the first half
    // of a block and the difference during the second.
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t read_slot, write_slot;
    /* verilator lint_on UNUSEDSIGNAL */
    logic delay_re, delay_we;
    logic delay_rvalid;

    assign read_slot  = slot_q[0];
    assign write_slot = slot_q[DELAY_WRITE_CYCLE];
    assign delay_re   = valid_q[0] && active_i && (read_slot.half || read_slot.primed);
    assign delay_we   = valid_q[DELAY_WRITE_CYCLE] && active_i;

    gv_ecc_ram #(
        .DATA_BITS(FIELD_BITS),
        .DEPTH    (SPAN)
    ) u_ram_delay (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .we_i           (delay_we),
        .waddr_i        (write_slot.index),
        .wdata_i        (diff),
        .re_i           (delay_re),
        .raddr_i        (read_slot.index),
        .rvalid_o       (delay_rvalid),
        .rdata_o        (pair_word),
        .corrected_o    (pair_corrected),
        .uncorrectable_o(pair_lost)
    );

    assign buffer_corrected = valid_q[RAM_LATENCY] && pair_corrected;
    assign buffer_lost = valid_q[RAM_LATENCY] && pair_lost;
    assign stage_out = sum;

    logic unused_delay;
    assign unused_delay = delay_rvalid;

`ifdef GV_ASSERT_ON
    // SHADOW OF THE DELAY BUFFER
    // Every read must find the word that the slot SPAN places earlier wrote,
    // landed and not yet overwritten.
    int unsigned taken_q;  // slots taken since the clear
    int unsigned number_q[DELAY_WRITE_CYCLE+1];  // number of the slot at each cycle
    int unsigned writer_q[SPAN];
    longint written_at_q[SPAN];
    logic [SPAN-1:0] written_q;
    longint cycle_q;
    logic read_ok;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cycle_q   <= 0;
        written_q <= '0;
        taken_q   <= 0;
      end else begin
        cycle_q <= cycle_q + 1;
        if (clear_i) begin
          written_q <= '0;
          taken_q   <= 0;
        end else begin
          if (delay_we) written_q[write_slot.index] <= 1'b1;
          if (take) taken_q <= taken_q + 1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      number_q[0] <= taken_q;
      for (int c = 1; c <= DELAY_WRITE_CYCLE; c++) number_q[c] <= number_q[c-1];
      if (delay_we) begin
        writer_q[write_slot.index] <= number_q[DELAY_WRITE_CYCLE];
        written_at_q[write_slot.index] <= cycle_q;
      end
    end

    assign read_ok = !delay_re || (written_q[read_slot.index] &&
        (writer_q[read_slot.index] + SPAN == number_q[0]) &&
        (written_at_q[read_slot.index] + 2 <= cycle_q));

    `GV_ASSERT(stage_delay_hazard, read_ok)
`endif
  end else begin : g_split
    // FIRST OPERAND AND DIFFERENCE BUFFERS
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t first_write_slot, first_read_slot, diff_write_slot, diff_read_slot;
    /* verilator lint_on UNUSEDSIGNAL */
    logic first_we, first_re, diff_we, diff_re;
    logic first_rvalid, diff_rvalid;
    logic diff_corrected, diff_lost;
    elem_t diff_word;
    elem_t sum_q[DIFF_READ_CYCLE:SPLIT_OUT_CYCLE-1];
    elem_t out_q;

    assign first_write_slot = slot_q[0];
    assign first_read_slot = slot_q[FIRST_READ_CYCLE];
    assign diff_write_slot = slot_q[DIFF_WRITE_CYCLE];
    assign diff_read_slot = slot_q[DIFF_READ_CYCLE];
    assign first_we = valid_q[0] && active_i && !first_write_slot.half;
    assign first_re = valid_q[FIRST_READ_CYCLE] && active_i && first_read_slot.half;
    assign diff_we = valid_q[DIFF_WRITE_CYCLE] && active_i && diff_write_slot.half;
    assign diff_re = valid_q[DIFF_READ_CYCLE] && active_i && !diff_read_slot.half &&
        diff_read_slot.primed;

    gv_ecc_ram #(
        .DATA_BITS(FIELD_BITS),
        .DEPTH    (SPAN)
    ) u_ram_first (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .we_i           (first_we),
        .waddr_i        (first_write_slot.index),
        .wdata_i        (data_q[0]),
        .re_i           (first_re),
        .raddr_i        (first_read_slot.index),
        .rvalid_o       (first_rvalid),
        .rdata_o        (pair_word),
        .corrected_o    (pair_corrected),
        .uncorrectable_o(pair_lost)
    );

    gv_ecc_ram #(
        .DATA_BITS(FIELD_BITS),
        .DEPTH    (SPAN)
    ) u_ram_diff (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .we_i           (diff_we),
        .waddr_i        (diff_write_slot.index),
        .wdata_i        (diff),
        .re_i           (diff_re),
        .raddr_i        (diff_read_slot.index),
        .rvalid_o       (diff_rvalid),
        .rdata_o        (diff_word),
        .corrected_o    (diff_corrected),
        .uncorrectable_o(diff_lost)
    );

    // Sums wait for the differences that leave one block later.
    always_ff @(posedge clk_i) begin
      sum_q[DIFF_READ_CYCLE] <= sum;
      for (int c = DIFF_READ_CYCLE + 1; c < SPLIT_OUT_CYCLE; c++) sum_q[c] <= sum_q[c-1];
    end

    /* verilator lint_off UNUSEDSIGNAL */
    slot_t out_slot;
    /* verilator lint_on UNUSEDSIGNAL */
    assign out_slot = slot_q[SPLIT_OUT_CYCLE-1];

    always_ff @(posedge clk_i) begin
      if (active_i && !out_slot.half) begin
        out_q <= (out_slot.primed && !diff_lost) ? diff_word : '0;
      end else begin
        out_q <= sum_q[SPLIT_OUT_CYCLE-1];
      end
    end

    assign stage_out = out_q;
    assign buffer_corrected = (valid_q[FIRST_READ_CYCLE+RAM_LATENCY] && pair_corrected) ||
        (valid_q[DIFF_READ_CYCLE+RAM_LATENCY] && diff_corrected);
    assign buffer_lost = (valid_q[FIRST_READ_CYCLE+RAM_LATENCY] && pair_lost) ||
        (valid_q[DIFF_READ_CYCLE+RAM_LATENCY] && diff_lost);

    logic unused_split;
    assign unused_split = ^{first_rvalid, diff_rvalid};

`ifdef GV_ASSERT_ON
    // SHADOW OF BOTH BUFFERS
    // A first operand is read SPAN slots after its write, and a difference
    // is read SPAN slots after the slot that computed it.
    int unsigned taken_q;
    int unsigned number_q[DIFF_READ_CYCLE+1];
    int unsigned first_writer_q[SPAN], diff_writer_q[SPAN];
    longint first_at_q[SPAN], diff_at_q[SPAN];
    logic [SPAN-1:0] first_written_q, diff_written_q;
    longint cycle_q;
    logic first_ok, diff_ok;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cycle_q <= 0;
        first_written_q <= '0;
        diff_written_q <= '0;
        taken_q <= 0;
      end else begin
        cycle_q <= cycle_q + 1;
        if (clear_i) begin
          first_written_q <= '0;
          diff_written_q <= '0;
          taken_q <= 0;
        end else begin
          if (first_we) first_written_q[first_write_slot.index] <= 1'b1;
          if (diff_we) diff_written_q[diff_write_slot.index] <= 1'b1;
          if (take) taken_q <= taken_q + 1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      number_q[0] <= taken_q;
      for (int c = 1; c <= DIFF_READ_CYCLE; c++) number_q[c] <= number_q[c-1];
      if (first_we) begin
        first_writer_q[first_write_slot.index] <= number_q[0];
        first_at_q[first_write_slot.index] <= cycle_q;
      end
      if (diff_we) begin
        diff_writer_q[diff_write_slot.index] <= number_q[DIFF_WRITE_CYCLE];
        diff_at_q[diff_write_slot.index] <= cycle_q;
      end
    end

    assign first_ok = !first_re || (first_written_q[first_read_slot.index] &&
        (first_writer_q[first_read_slot.index] + SPAN == number_q[FIRST_READ_CYCLE]) &&
        (first_at_q[first_read_slot.index] + 2 <= cycle_q));
    assign diff_ok = !diff_re || (diff_written_q[diff_read_slot.index] &&
        (diff_writer_q[diff_read_slot.index] + SPAN == number_q[DIFF_READ_CYCLE]) &&
        (diff_at_q[diff_read_slot.index] + 2 <= cycle_q));

    `GV_ASSERT(stage_first_hazard, first_ok)
    `GV_ASSERT(stage_diff_hazard, diff_ok)
`endif
  end

  // TWIDDLE TABLE AND PRODUCT
  logic [MUL_LATENCY-1:0] product_valid_q;  // slots in the product, cleared by a flush
  logic twiddle_corrected, twiddle_lost;

  if (PRODUCT) begin : g_product
    /* verilator lint_off UNUSEDSIGNAL */
    slot_t read_slot, factor_slot;
    /* verilator lint_on UNUSEDSIGNAL */
    logic twiddle_re, scrub_re;
    logic [RAM_LATENCY-1:0] scrub_q;  // scrub reads in flight
    logic twiddle_rvalid, twiddle_rcorrected, twiddle_rlost;
    logic use_twiddle;
    elem_t twiddle_word, factor_q;
    logic mul_valid;

    assign read_slot = slot_q[TWIDDLE_READ_CYCLE];
    assign factor_slot = slot_q[OUT_CYCLE-1];
    assign twiddle_re = valid_q[TWIDDLE_READ_CYCLE] && active_i && !read_slot.half &&
        read_slot.primed;
    assign scrub_re = table_re_i && !twiddle_re;

    gv_ecc_ram #(
        .DATA_BITS(FIELD_BITS),
        .DEPTH    (SPAN)
    ) u_ram_twiddle (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .we_i           (table_we_i),
        .waddr_i        (table_waddr_i),
        .wdata_i        (table_wdata_i),
        .re_i           (twiddle_re || scrub_re),
        .raddr_i        (twiddle_re ? read_slot.twiddle_index : table_raddr_i),
        .rvalid_o       (twiddle_rvalid),
        .rdata_o        (twiddle_word),
        .corrected_o    (twiddle_rcorrected),
        .uncorrectable_o(twiddle_rlost)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scrub_q <= '0;
      end else begin
        scrub_q <= {scrub_q[RAM_LATENCY-2:0], scrub_re};
      end
    end

    assign table_rvalid_o = twiddle_rvalid && scrub_q[RAM_LATENCY-1];
    assign table_rdata_o = twiddle_word;
    assign table_rcorrected_o = table_rvalid_o && twiddle_rcorrected;
    assign table_rlost_o = table_rvalid_o && twiddle_rlost;

    assign use_twiddle = active_i && !factor_slot.half && factor_slot.primed;
    assign twiddle_corrected = valid_q[OUT_CYCLE-1] && use_twiddle && twiddle_rcorrected;
    assign twiddle_lost = valid_q[OUT_CYCLE-1] && use_twiddle && twiddle_rlost;

    always_ff @(posedge clk_i) begin
      if (!use_twiddle) begin
        factor_q <= MONT_ONE;
      end else begin
        factor_q <= twiddle_rlost ? '0 : twiddle_word;
      end
    end

    gv_mont_mul #(
        .FIELD_BITS(FIELD_BITS),
        .P_MOD     (P_MOD),
        .P_NINV    (P_NINV),
        .TAG_BITS  (1)
    ) u_mul (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (valid_q[OUT_CYCLE]),
        .a_i        (stage_out),
        .b_i        (factor_q),
        .tag_i      (slot_q[OUT_CYCLE].empty),
        .out_valid_o(mul_valid),
        .product_o  (out_data_o),
        .tag_o      (out_empty_o)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        product_valid_q <= '0;
      end else if (flush_i) begin
        product_valid_q <= '0;
      end else begin
        product_valid_q <= {product_valid_q[MUL_LATENCY-2:0], valid_q[OUT_CYCLE]};
      end
    end

    assign out_valid_o = product_valid_q[MUL_LATENCY-1];

    `GV_ASSERT(stage_table_port_free, !(table_re_i && twiddle_re))
    `GV_ASSERT(stage_product_valid, out_valid_o |-> mul_valid)
  end else begin : g_direct
    // The span-1 stage multiplies by one, so it has neither table nor product.
    assign out_valid_o = valid_q[OUT_CYCLE];
    assign out_empty_o = slot_q[OUT_CYCLE].empty;
    assign out_data_o = stage_out;
    assign product_valid_q = '0;
    assign twiddle_corrected = 1'b0;
    assign twiddle_lost = 1'b0;
    assign table_rvalid_o = 1'b0;
    assign table_rdata_o = '0;
    assign table_rcorrected_o = 1'b0;
    assign table_rlost_o = 1'b0;

    logic unused_table;
    assign unused_table = ^{table_we_i, table_waddr_i, table_wdata_i, table_re_i, table_raddr_i};
  end

  // STATUS
  assign busy_o = (|valid_q) || (|product_valid_q);
  assign ecc_corrected_o = buffer_corrected || twiddle_corrected;
  assign ecc_lost_o = buffer_lost || twiddle_lost;

  logic unused_adders;
  assign unused_adders = ^{add_tag, sub_tag};

  // ASSERTIONS
  `GV_ASSERT_KNOWN(stage_valid_known, {valid_q, product_valid_q})
  `GV_ASSERT(stage_adder_valid,
             valid_q[OPERAND_CYCLE+gv_pkg::MODADD_LATENCY] |-> (add_valid && sub_valid))
  `GV_ASSERT(stage_sum_reduced, valid_q[OUT_CYCLE] |-> (stage_out < P_MOD))
  `GV_ASSERT(stage_data_reduced, take |-> (in_data_i < P_MOD))
  `GV_COVER(stage_delay_corrected, buffer_corrected)
  `GV_COVER(stage_delay_lost, buffer_lost)
  `GV_COVER(stage_twiddle_corrected, twiddle_corrected || table_rcorrected_o)
  `GV_COVER(stage_twiddle_lost, twiddle_lost || table_rlost_o)

endmodule
