// Weight tables of the checksum and the weighted products of the input side.
module gv_ntt_check_weight
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // ELEMENTS
    input  logic                   take_i,
    input  logic                   region_i,
    input  logic [SUB_LOG_MAX-1:0] index_i,
    input  logic [ FIELD_BITS-1:0] data_i,
    output logic                   busy_o,
    output logic                   product_valid_o,
    output logic [ FIELD_BITS-1:0] product_o,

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
    output logic corrected_o,
    output logic lost_o
);

  import gv_ntt_field_pkg::*;

  `include "gv_assert.svh"

  localparam int M_MAX = 1 << SUB_LOG_MAX;
  localparam int MUL_LATENCY = mont_latency(FIELD_BITS);
  localparam logic [FIELD_BITS-1:0] P_MOD = FIELD_BITS'(field_p(FIELD_BITS));
  localparam logic [63:0] P_NINV = field_p_ninv(FIELD_BITS);
  localparam int TABLE_READ_LATENCY = 5;
  localparam int REGIONS = 2;

  // Stages in cycles from the tap
  localparam int MUL_STAGE = 4;
  localparam int STAGES = MUL_STAGE + MUL_LATENCY;

  // TABLE PORT REQUESTS
  // The bank of a weight request is its region.
  logic wr_q, rd_q;
  logic wr_region_q, rd_region_q;
  logic [SUB_LOG_MAX-1:0] wr_addr_q, rd_addr_q;
  logic [FIELD_BITS-1:0] wr_data_q;

  gv_table_req #(
      .ID_BITS      ($bits(table_e)),
      .OWN_ID       (TBL_WEIGHT),
      .REF_BANK_BITS(TABLE_BANK_BITS),
      .REF_ADDR_BITS(TABLE_ADDR_BITS),
      .BANK_BITS    (1),
      .ADDR_BITS    (SUB_LOG_MAX),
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
      .wbank_o(wr_region_q),
      .waddr_o(wr_addr_q),
      .wdata_o(wr_data_q),
      .re_o   (rd_q),
      .rbank_o(rd_region_q),
      .raddr_o(rd_addr_q)
  );

  // WEIGHT TABLES
  logic [REGIONS-1:0] pass_re, scrub_re, weight_rvalid, weight_corrected, weight_lost;
  logic [REGIONS-1:0][FIELD_BITS-1:0] weight_rdata;

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    localparam int DEPTH = M_MAX >> r;
    localparam int ADDR_BITS = SUB_LOG_MAX - r;

    logic [ADDR_BITS-1:0] raddr;

    assign pass_re[r] = take_i && (region_i == 1'(r));
    assign scrub_re[r] = rd_q && (rd_region_q == 1'(r));
    assign raddr = pass_re[r] ? ADDR_BITS'(index_i) : ADDR_BITS'(rd_addr_q);

    gv_ecc_ram #(
        .DATA_BITS(FIELD_BITS),
        .DEPTH    (DEPTH)
    ) u_ram (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .we_i           (wr_q && (wr_region_q == 1'(r))),
        .waddr_i        (ADDR_BITS'(wr_addr_q)),
        .wdata_i        (wr_data_q),
        .re_i           (pass_re[r] || scrub_re[r]),
        .raddr_i        (raddr),
        .rvalid_o       (weight_rvalid[r]),
        .rdata_o        (weight_rdata[r]),
        .corrected_o    (weight_corrected[r]),
        .uncorrectable_o(weight_lost[r])
    );
  end

  // SCRUB READS
  logic [3:1] scrub_q, scrub_region_q;
  logic [REGIONS-1:0] scrub_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q <= '0;
    end else begin
      scrub_q <= {scrub_q[2:1], rd_q};
    end
  end

  always_ff @(posedge clk_i) begin
    scrub_region_q <= {scrub_region_q[2:1], rd_region_q};
  end

  assign scrub_hit[0] = scrub_q[3] && !scrub_region_q[3];
  assign scrub_hit[1] = scrub_q[3] && scrub_region_q[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_rvalid_o     <= 1'b0;
      tbl_rcorrected_o <= 1'b0;
      tbl_rlost_o      <= 1'b0;
      tbl_rdata_o      <= '0;
    end else begin
      tbl_rvalid_o     <= scrub_q[3];
      tbl_rcorrected_o <= |(weight_corrected & scrub_hit);
      tbl_rlost_o      <= |(weight_lost & scrub_hit);
      tbl_rdata_o      <= scrub_q[3] ? weight_rdata[scrub_region_q[3]] : '0;
    end
  end

  assign corrected_o = |(weight_corrected & ~scrub_hit);
  assign lost_o = |(weight_lost & ~scrub_hit);

  // WEIGHTED PRODUCTS
  // Each element is multiplied by the weight of its index in the row.
  logic [STAGES:1] elem_q;
  logic [MUL_STAGE-1:1][FIELD_BITS-1:0] x_q;
  logic [FIELD_BITS-1:0] weight_q, x_mul_q;
  logic mul_valid;
  logic unused_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_q <= '0;
    end else if (flush_i) begin
      elem_q <= '0;
    end else begin
      elem_q <= {elem_q[STAGES-1:1], take_i};
    end
  end

  always_ff @(posedge clk_i) begin
    x_q <= {x_q[MUL_STAGE-2:1], data_i};
    if (elem_q[MUL_STAGE-1]) begin
      weight_q <= weight_rdata[region_i];
      x_mul_q  <= x_q[MUL_STAGE-1];
    end
  end

  gv_mont_mul #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (P_NINV),
      .TAG_BITS  (1)
  ) u_mul_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (elem_q[MUL_STAGE]),
      .a_i        (weight_q),
      .b_i        (x_mul_q),
      .tag_i      (1'b0),
      .out_valid_o(mul_valid),
      .product_o  (product_o),
      .tag_o      (unused_tag)
  );

  assign product_valid_o = elem_q[STAGES];
  assign busy_o = |elem_q;

  // UNUSED
  logic unused_signals;
  assign unused_signals = ^{weight_rvalid, mul_valid, unused_tag};

  // ASSERTIONS
  `GV_ASSERT_KNOWN(weight_take_known, take_i)
  `GV_ASSERT_KNOWN(weight_tbl_we_known, tbl_we_i)
  `GV_ASSERT_KNOWN(weight_tbl_re_known, tbl_re_i)
  `GV_ASSERT(weight_index_known, take_i |-> !$isunknown({region_i, index_i}))
  `GV_ASSERT(check_in_product, elem_q[STAGES] |-> mul_valid)
  `GV_ASSERT(check_scrub_beside_pass, (pass_re & scrub_re) == '0)
  `GV_ASSERT(check_write_beside_pass, wr_q |-> !take_i)
  `GV_ASSERT(check_write_addr, wr_q |-> (int'(wr_addr_q) < (M_MAX >> int'(wr_region_q))))
  `GV_ASSERT(check_read_addr, rd_q |-> (int'(rd_addr_q) < (M_MAX >> int'(rd_region_q))))
  `GV_COVER(weight_word_corrected, |weight_corrected)
  `GV_COVER(weight_word_lost, |weight_lost)

`ifdef GV_ASSERT_ON
  // SCRUB ORDER
  logic [TABLE_READ_LATENCY:1] model_scrub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_scrub_q <= '0;
    end else begin
      model_scrub_q <= {
        model_scrub_q[TABLE_READ_LATENCY-1:1], tbl_re_i && (tbl_rref_i.table_id == TBL_WEIGHT)
      };
    end
  end

  `GV_ASSERT(check_scrub_latency, tbl_rvalid_o == model_scrub_q[TABLE_READ_LATENCY])
`endif

endmodule
