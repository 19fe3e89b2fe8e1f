// Scaling stage of a pass, built twice around shared factor tables and compared on every slot.
module gv_ntt_scale
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // PASS CONTROL
    input  logic      start_i,
    input  pass_cfg_t cfg_i,
    input  logic      flush_i,
    output logic      idle_o,

    // STREAM
    input  logic                  in_valid_i,
    input  logic                  in_empty_i,
    input  logic [FIELD_BITS-1:0] in_data_i,
    output logic                  out_valid_o,
    output logic                  out_empty_o,
    output logic [FIELD_BITS-1:0] out_data_o,

    // BUILD PRODUCTS
    input  logic                  build_valid_i,
    input  logic [FIELD_BITS-1:0] build_a_i,
    input  logic [FIELD_BITS-1:0] build_b_i,
    input  logic [           7:0] build_tag_i,
    output logic                  build_valid_o,
    output logic [FIELD_BITS-1:0] build_result_a_o,
    output logic [FIELD_BITS-1:0] build_result_b_o,
    output logic [           7:0] build_tag_o,

    // TABLE PORT
    input  logic                        tbl_we_i,
    input  table_ref_t                  tbl_wref_i,
    input  logic       [FIELD_BITS-1:0] tbl_wdata_i,
    input  logic                        tbl_re_i,
    input  table_ref_t                  tbl_rref_i,
    output logic                        tbl_rvalid_o,
    output logic       [FIELD_BITS-1:0] tbl_rdata_o,
    output logic                        tbl_rcorrected_o,
    output logic                        tbl_rlost_o,

    // ERRORS
    output pass_err_t err_o,
    output logic      ecc_corrected_o
);

  `include "gv_assert.svh"

  localparam int MUL_LATENCY = mont_latency(FIELD_BITS);
  localparam int DIGIT_STAGE = 4;
  localparam int COPY_LATENCY = DIGIT_STAGE + 4 + 2 * MUL_LATENCY;
  localparam int LATENCY = COPY_LATENCY + 2;
  localparam int BUILD_LATENCY = MUL_LATENCY + 2;
  localparam int TABLE_READ_LATENCY = 5;
  localparam int CHUNK_BITS = 64;
  localparam int CHUNKS = (FIELD_BITS + CHUNK_BITS - 1) / CHUNK_BITS;
  localparam int PAD_BITS = CHUNKS * CHUNK_BITS;
  localparam int DELAY_DEPTH = 4;
  localparam int DIGIT_ADDR_BITS = $clog2(FACTOR_DEPTH);
  localparam int BANK_SEL_BITS = $clog2(FACTOR_BANKS);

  // COPIES
  logic [1:0] busy, rd_valid, out_valid, out_empty, copy_build_valid;
  factor_base_e rd_base[2];
  logic [1:0][DIGITS-1:0][DIGIT_BITS-1:0] rd_digit;
  logic [1:0][FIELD_BITS-1:0] out_data, build_result;
  logic [1:0][7:0] build_tag;
  logic [BASES-1:0][DIGITS-1:0][FIELD_BITS-1:0] word;
  logic [FIELD_BITS-1:0] delay_data;

  // Each copy is kept as a module of its own, because synthesis otherwise
  // joins the equal registers of the two copies, which takes away the
  // redundancy and doubles the fanout of the operands.
  for (genvar c = 0; c < 2; c++) begin : g_copy
    (* keep_hierarchy *)
    gv_ntt_scale_copy #(
        .FIELD_BITS (FIELD_BITS),
        .SUB_LOG_MAX(SUB_LOG_MAX)
    ) u_copy (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (start_i),
        .cfg_i         (cfg_i),
        .flush_i       (flush_i),
        .busy_o        (busy[c]),
        .in_valid_i    (in_valid_i),
        .in_empty_i    (in_empty_i),
        .rd_valid_o    (rd_valid[c]),
        .rd_base_o     (rd_base[c]),
        .rd_digit_o    (rd_digit[c]),
        .word_i        (word),
        .x_i           (delay_data),
        .build_valid_i (build_valid_i),
        .build_a_i     (build_a_i),
        .build_b_i     (build_b_i),
        .build_tag_i   (build_tag_i),
        .build_valid_o (copy_build_valid[c]),
        .build_result_o(build_result[c]),
        .build_tag_o   (build_tag[c]),
        .out_valid_o   (out_valid[c]),
        .out_empty_o   (out_empty[c]),
        .out_data_o    (out_data[c])
    );
  end

  assign build_valid_o    = copy_build_valid[0];
  assign build_result_a_o = build_result[0];
  assign build_result_b_o = build_result[1];
  assign build_tag_o      = build_tag[0];

  // DATA DELAY
  // An element waits for its table words in a small SEC-DED ring, written
  // every cycle at a free-running pointer and read four cycles later.
  logic [$clog2(DELAY_DEPTH)-1:0] delay_ptr_q;
  logic [DIGIT_STAGE:1] delay_elem_q;
  logic [DIGIT_STAGE:1][$clog2(DELAY_DEPTH)-1:0] delay_addr_q;
  logic delay_write;
  logic delay_rvalid, delay_corrected, delay_lost;

  assign delay_write = in_valid_i && !in_empty_i && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_ptr_q  <= '0;
      delay_elem_q <= '0;
    end else begin
      delay_ptr_q  <= delay_ptr_q + 1'b1;
      delay_elem_q <= flush_i ? '0 : {delay_elem_q[DIGIT_STAGE-1:1], delay_write};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_addr_q <= {delay_addr_q[DIGIT_STAGE-1:1], delay_ptr_q};
  end

  gv_ecc_ram #(
      .DATA_BITS(FIELD_BITS),
      .DEPTH    (DELAY_DEPTH)
  ) u_ram_delay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .we_i           (delay_write),
      .waddr_i        (delay_ptr_q),
      .wdata_i        (in_data_i),
      .re_i           (delay_elem_q[DIGIT_STAGE]),
      .raddr_i        (delay_addr_q[DIGIT_STAGE]),
      .rvalid_o       (delay_rvalid),
      .rdata_o        (delay_data),
      .corrected_o    (delay_corrected),
      .uncorrectable_o(delay_lost)
  );

  // TABLE PORT REQUESTS
  logic wr_q, rd_q;
  logic [BANK_SEL_BITS-1:0] wr_bank_q, rd_bank_q;
  logic [DIGIT_ADDR_BITS-1:0] wr_addr_q, rd_addr_q;
  logic [FIELD_BITS-1:0] wr_data_q;

  gv_table_req #(
      .ID_BITS      ($bits(table_e)),
      .OWN_ID       (TBL_FACTOR),
      .REF_BANK_BITS(TABLE_BANK_BITS),
      .REF_ADDR_BITS(TABLE_ADDR_BITS),
      .BANK_BITS    (BANK_SEL_BITS),
      .ADDR_BITS    (DIGIT_ADDR_BITS),
      .DATA_BITS    (FIELD_BITS)
  ) u_table_req (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (tbl_we_i),
      .wid_i  (tbl_wref_i.table_id),
      .wbank_i(tbl_wref_i.bank),
      .waddr_i(tbl_wref_i.addr),
      .wdata_i(tbl_wdata_i),
      .re_i   (tbl_re_i),
      .rid_i  (tbl_rref_i.table_id),
      .rbank_i(tbl_rref_i.bank),
      .raddr_i(tbl_rref_i.addr),
      .we_o   (wr_q),
      .wbank_o(wr_bank_q),
      .waddr_o(wr_addr_q),
      .wdata_o(wr_data_q),
      .re_o   (rd_q),
      .rbank_o(rd_bank_q),
      .raddr_o(rd_addr_q)
  );

  // FACTOR TABLES
  // The datapath reads the three tables of the pass's base with the digits
  // of the first copy, and both copies take the decoded words.
  logic [1:0] read_base;
  logic [FACTOR_BANKS-1:0] pass_re, scrub_re, bank_rvalid, bank_corrected, bank_lost;
  logic [FACTOR_BANKS-1:0][FIELD_BITS-1:0] bank_rdata;

  always_comb begin
    case (rd_base[0])
      BASE_H:    read_base = 2'd1;
      BASE_HINV: read_base = 2'd2;
      default:   read_base = 2'd0;
    endcase
  end

  for (genvar b = 0; b < FACTOR_BANKS; b++) begin : g_table
    logic [DIGIT_ADDR_BITS-1:0] raddr;

    assign pass_re[b] = rd_valid[0] && (read_base == 2'(b / DIGITS));
    assign scrub_re[b] = rd_q && (rd_bank_q == BANK_SEL_BITS'(b));
    assign raddr = pass_re[b] ? rd_digit[0][b%DIGITS] : rd_addr_q;

    gv_ecc_ram #(
        .DATA_BITS(FIELD_BITS),
        .DEPTH    (FACTOR_DEPTH)
    ) u_ram (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .we_i           (wr_q && (wr_bank_q == BANK_SEL_BITS'(b))),
        .waddr_i        (wr_addr_q),
        .wdata_i        (wr_data_q),
        .re_i           (pass_re[b] || scrub_re[b]),
        .raddr_i        (raddr),
        .rvalid_o       (bank_rvalid[b]),
        .rdata_o        (bank_rdata[b]),
        .corrected_o    (bank_corrected[b]),
        .uncorrectable_o(bank_lost[b])
    );

    assign word[b/DIGITS][b%DIGITS] = bank_rdata[b];
  end

  // SCRUB READS
  logic [3:1] scrub_q;
  logic [3:1][BANK_SEL_BITS-1:0] scrub_bank_q;
  logic [FACTOR_BANKS-1:0] scrub_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q <= '0;
    end else begin
      scrub_q <= {scrub_q[2:1], rd_q};
    end
  end

  always_ff @(posedge clk_i) begin
    scrub_bank_q <= {scrub_bank_q[2:1], rd_bank_q};
  end

  for (genvar b = 0; b < FACTOR_BANKS; b++) begin : g_scrub_hit
    assign scrub_hit[b] = scrub_q[3] && (scrub_bank_q[3] == BANK_SEL_BITS'(b));
  end

  logic [FIELD_BITS-1:0] scrub_data;

  always_comb begin
    scrub_data = '0;
    for (int b = 0; b < FACTOR_BANKS; b++) begin
      if (scrub_hit[b]) scrub_data = scrub_data | bank_rdata[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_rvalid_o     <= 1'b0;
      tbl_rcorrected_o <= 1'b0;
      tbl_rlost_o      <= 1'b0;
      tbl_rdata_o      <= '0;
    end else begin
      tbl_rvalid_o     <= scrub_q[3];
      tbl_rcorrected_o <= |(bank_corrected & scrub_hit);
      tbl_rlost_o      <= |(bank_lost & scrub_hit);
      tbl_rdata_o      <= scrub_data;
    end
  end

  // CORRECTED AND LOST WORDS OF THE DATAPATH
  logic pass_corrected, pass_lost;

  assign pass_corrected = (|(bank_corrected & ~scrub_hit)) || delay_corrected;
  assign pass_lost = (|(bank_lost & ~scrub_hit)) || delay_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o <= 1'b0;
      err_o.ecc       <= 1'b0;
    end else begin
      ecc_corrected_o <= pass_corrected;
      err_o.ecc       <= pass_lost;
    end
  end

  // ADDRESS COMPARE
  logic address_diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_diff_q <= 1'b0;
    end else begin
      address_diff_q <= (rd_valid[0] != rd_valid[1]) ||
          (rd_valid[0] && ((rd_base[0] != rd_base[1]) || (rd_digit[0] != rd_digit[1])));
    end
  end

  // RESULT COMPARE
  // The compare takes two cycles, so the result of the first copy waits
  // beside it and leaves with its verdict.
  logic [1:0][PAD_BITS-1:0] out_pad;
  logic compare_valid_q, compare_elem_q, control_diff_q, result_diff_q;
  logic [CHUNKS-1:0] chunk_diff_q;
  logic [FIELD_BITS-1:0] compare_data_q;

  assign out_pad[0] = PAD_BITS'(out_data[0]);
  assign out_pad[1] = PAD_BITS'(out_data[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_elem_q  <= 1'b0;
      control_diff_q  <= 1'b0;
      chunk_diff_q    <= '0;
      out_valid_o     <= 1'b0;
      out_empty_o     <= 1'b1;
      result_diff_q   <= 1'b0;
    end else begin
      compare_valid_q <= out_valid[0] && !flush_i;
      compare_elem_q <= out_valid[0] && !out_empty[0];
      control_diff_q  <= (out_valid[0] != out_valid[1]) ||
          (out_valid[0] && (out_empty[0] != out_empty[1]));
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        chunk_diff_q[chunk] <= out_valid[0] && !out_empty[0] &&
            (out_pad[0][chunk*CHUNK_BITS+:CHUNK_BITS] != out_pad[1][chunk*CHUNK_BITS+:CHUNK_BITS]);
      end
      out_valid_o   <= compare_valid_q && !flush_i;
      out_empty_o   <= !compare_elem_q;
      result_diff_q <= control_diff_q || (|chunk_diff_q);
    end
  end

  always_ff @(posedge clk_i) begin
    compare_data_q <= (out_valid[0] && !out_empty[0]) ? out_data[0] : '0;
    out_data_o     <= compare_data_q;
  end

  assign err_o.scale = result_diff_q || address_diff_q;
  assign err_o.checksum = 1'b0;
  assign err_o.sum = 1'b0;

  // IDLE
  assign idle_o = !(|busy) && !compare_valid_q && !out_valid_o;

  // UNUSED
  logic unused_rvalid;
  assign unused_rvalid = delay_rvalid ^ (^bank_rvalid);

  // ASSERTIONS
  `GV_ASSERT_KNOWN(scale_start_known, start_i)
  `GV_ASSERT_KNOWN(scale_flush_known, flush_i)
  `GV_ASSERT_KNOWN(scale_in_valid_known, in_valid_i)
  `GV_ASSERT_KNOWN(scale_build_valid_known, build_valid_i)
  `GV_ASSERT_KNOWN(scale_tbl_we_known, tbl_we_i)
  `GV_ASSERT_KNOWN(scale_tbl_re_known, tbl_re_i)
  `GV_ASSERT(scale_in_empty_known, in_valid_i |-> !$isunknown(in_empty_i))
  `GV_ASSERT(scale_in_data_known, (in_valid_i && !in_empty_i) |-> !$isunknown(in_data_i))
  `GV_ASSERT(scale_copies_in_step, (out_valid[0] == out_valid[1]) && (out_empty[0] == out_empty[1]))
  `GV_ASSERT(scale_copies_read_alike, rd_valid[0] == rd_valid[1])
  `GV_ASSERT(scale_copies_base_alike, rd_valid[0] |-> (rd_base[0] == rd_base[1]))
  `GV_ASSERT(scale_copies_digits_alike, rd_valid[0] |-> (rd_digit[0] == rd_digit[1]))
  `GV_ASSERT(scale_copies_build_alike, copy_build_valid[0] == copy_build_valid[1])
  `GV_ASSERT(scale_copies_tag_alike, copy_build_valid[0] |-> (build_tag[0] == build_tag[1]))
  `GV_ASSERT(scale_read_base, rd_valid[0] |-> (rd_base[0] != BASE_NONE))
  `GV_ASSERT(scale_delay_data, delay_elem_q[DIGIT_STAGE] |-> ##3 delay_rvalid)
  `GV_ASSERT(scale_write_bank, wr_q |-> (int'(wr_bank_q) < FACTOR_BANKS))
  `GV_ASSERT(scale_read_bank, rd_q |-> (int'(rd_bank_q) < FACTOR_BANKS))
  `GV_ASSERT(scale_scrub_beside_pass, (pass_re & scrub_re) == '0)
  `GV_ASSERT(scale_write_beside_pass, wr_q |-> !rd_valid[0])
  `GV_COVER(scale_delay_corrected, delay_corrected)
  `GV_COVER(scale_delay_lost, delay_lost)
  `GV_COVER(scale_factor_corrected, |bank_corrected)
  `GV_COVER(scale_factor_lost, |bank_lost)

`ifdef GV_ASSERT_ON
  // SLOT AND RESPONSE ORDER
  // Delay lines beside the pipeline give every slot, build product and scrub
  // read its expected output cycle. A flush drops what is in flight.
  logic [LATENCY:1] model_valid_q, model_empty_q;
  logic [BUILD_LATENCY:1] model_build_q;
  logic [TABLE_READ_LATENCY:1] model_scrub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_valid_q <= '0;
      model_empty_q <= '0;
      model_build_q <= '0;
      model_scrub_q <= '0;
    end else begin
      model_valid_q <= flush_i ? '0 : {model_valid_q[LATENCY-1:1], in_valid_i};
      model_empty_q <= {model_empty_q[LATENCY-1:1], in_empty_i};
      model_build_q <= flush_i ? '0 : {model_build_q[BUILD_LATENCY-1:1], build_valid_i};
      model_scrub_q <= {
        model_scrub_q[TABLE_READ_LATENCY-1:1], tbl_re_i && (tbl_rref_i.table_id == TBL_FACTOR)
      };
    end
  end

  `GV_ASSERT(scale_one_out_per_in, out_valid_o == model_valid_q[LATENCY])
  `GV_ASSERT(scale_out_keeps_empty, out_valid_o |-> (out_empty_o == model_empty_q[LATENCY]))
  `GV_ASSERT(scale_one_result_per_build, build_valid_o == model_build_q[BUILD_LATENCY])
  `GV_ASSERT(scale_scrub_latency, tbl_rvalid_o == model_scrub_q[TABLE_READ_LATENCY])
`endif

endmodule
