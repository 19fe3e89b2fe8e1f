// Table bus side of a table build, with entry addresses, write-back and the replayed read order.
module gv_ntt_setup_access
  import gv_ntt_pkg::*;
  import gv_ntt_setup_pkg::*;
#(
    parameter  int FIELD_BITS  = 255,
    parameter  int SUB_LOG_MAX = 12,
    localparam int IDX_BITS    = entry_index_bits(SUB_LOG_MAX)
) (
    input logic clk_i,
    input logic rst_ni,

    // ATTEMPT
    input logic                        start_i,         // first cycle of an attempt
    input setup_cmd_t                  cmd_i,
    input logic       [           1:0] table_i,         // factor table the attempt starts at
    input logic       [BLOCK_BITS-1:0] table_blocks_i,
    input logic                        quiet_i,
    input logic                        copy_start_i,    // stage copies from the next cycle

    // READS
    input  logic                       read_i,
    input  logic [TABLE_ADDR_BITS-1:0] read_addr_i,
    input  logic                       copy_read_i,
    output logic                       copy_last_o,
    output logic                       reads_pending_o,
    output logic                       reads_outstanding_o,
    output logic                       response_o,
    output logic                       back_product_o,
    output logic [     FIELD_BITS-1:0] back_data_o,
    output logic [     BLOCK_BITS-1:0] back_block_o,
    output logic                       back_lost_o,
    output logic [       IDX_BITS-1:0] settled_index_o,      // entries below it may be read back

    // WRITES
    input  logic                       entry_write_i,
    input  logic [     FIELD_BITS-1:0] entry_data_i,
    input  logic                       out_write_i,
    input  logic [TABLE_ADDR_BITS-1:0] out_addr_i,
    input  logic [     FIELD_BITS-1:0] out_data_i,
    output logic [       IDX_BITS-1:0] written_o,
    output logic                       ecc_corrected_o,
    output logic                       ecc_lost_o,

    // TABLE BUS
    output logic                        tbl_we_o,
    output table_ref_t                  tbl_wref_o,
    output logic       [FIELD_BITS-1:0] tbl_wdata_o,
    output logic                        tbl_re_o,
    output table_ref_t                  tbl_rref_o,
    input  logic                        tbl_rvalid_i,
    input  logic       [FIELD_BITS-1:0] tbl_rdata_i,
    input  logic                        tbl_rcorrected_i,
    input  logic                        tbl_rlost_i
);

  `include "gv_assert.svh"

  localparam int TOP_STAGE = SUB_LOG_MAX - 1;
  localparam int OUT_BITS = SUB_LOG_MAX + 1;
  localparam int READS_BITS = 7;

  // COMMAND SHAPE
  logic is_factor, is_twiddle;
  logic [1:0] last_table;
  logic [OUT_BITS-1:0] weight_size;
  logic [IDX_BITS-1:0] first_index;
  logic [BLOCK_BITS-1:0] first_block;

  assign is_twiddle  = (cmd_i.kind == CMD_TWIDDLE);
  assign is_factor   = (cmd_i.kind == CMD_FACTOR);
  assign last_table  = (is_factor && cmd_i.all_digits) ? 2'd2 : 2'd0;
  assign weight_size = OUT_BITS'(1) << cmd_i.log_m;
  assign first_index = is_factor ? IDX_BITS'({table_i, 8'h00}) : '0;
  assign first_block = is_factor ? BLOCK_BITS'({table_i, 3'b000}) : '0;

  // ENTRY ADDRESSES
  logic [IDX_BITS-1:0] wr_index_q;
  logic [SETTLE_CYCLES-1:0][IDX_BITS-1:0] settle_q;
  table_ref_t entry_ref, read_ref, copy_ref;

  always_comb begin
    entry_ref = '0;
    unique case (cmd_i.kind)
      CMD_TWIDDLE: begin
        entry_ref.table_id = TBL_TWIDDLE;
        entry_ref.bank = TABLE_BANK_BITS'(TOP_STAGE);
        entry_ref.addr = TABLE_ADDR_BITS'(wr_index_q);
      end
      CMD_FACTOR: begin
        entry_ref.table_id = TBL_FACTOR;
        entry_ref.bank = TABLE_BANK_BITS'(cmd_i.group) * TABLE_BANK_BITS'(DIGITS) +
            TABLE_BANK_BITS'(wr_index_q[DIGIT_BITS+:2]);
        entry_ref.addr = TABLE_ADDR_BITS'(wr_index_q[DIGIT_BITS-1:0]);
      end
      default: begin
        entry_ref.table_id = TBL_WEIGHT;
        entry_ref.bank = TABLE_BANK_BITS'(cmd_i.region);
        entry_ref.addr = TABLE_ADDR_BITS'(wr_index_q);
      end
    endcase
  end

  always_comb begin
    read_ref = entry_ref;
    read_ref.addr = read_addr_i;
    if (is_factor) begin
      read_ref.bank = TABLE_BANK_BITS'(cmd_i.group) * TABLE_BANK_BITS'(DIGITS) +
          TABLE_BANK_BITS'(table_i);
    end
  end

  // STAGE COPY
  // Stage d < TOP_STAGE holds the even-step entries of the top stage, read
  // at a stride that doubles with every stage down.
  logic [BLOCK_BITS-1:0] copy_d_q;
  logic [TABLE_ADDR_BITS-1:0] copy_i_q, copy_addr_q, copy_stride_q;
  logic copy_row_end;

  assign copy_row_end = (copy_i_q == (TABLE_ADDR_BITS'(1) << copy_d_q) - 1'b1);
  assign copy_last_o = copy_row_end && (copy_d_q == '0);
  assign copy_ref = '{
          table_id: TBL_TWIDDLE,
          bank: TABLE_BANK_BITS'(TOP_STAGE),
          addr: copy_addr_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_d_q <= '0;
      copy_i_q <= '0;
      copy_addr_q <= '0;
      copy_stride_q <= '0;
    end else if (copy_start_i) begin
      copy_d_q <= BLOCK_BITS'(TOP_STAGE - 1);
      copy_i_q <= '0;
      copy_addr_q <= '0;
      copy_stride_q <= TABLE_ADDR_BITS'(2);
    end else if (copy_read_i) begin
      if (copy_row_end) begin
        copy_i_q <= '0;
        copy_addr_q <= '0;
        copy_stride_q <= copy_stride_q << 1;
        copy_d_q <= copy_d_q - 1'b1;
      end else begin
        copy_i_q <= copy_i_q + 1'b1;
        copy_addr_q <= copy_addr_q + copy_stride_q;
      end
    end
  end

  // Written entries, and the delay before they may be read back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_index_q <= '0;
      settle_q   <= '0;
    end else if (start_i) begin
      wr_index_q <= first_index;
      settle_q   <= {SETTLE_CYCLES{first_index}};
    end else begin
      if (entry_write_i) wr_index_q <= wr_index_q + 1'b1;
      settle_q <= {settle_q[SETTLE_CYCLES-2:0], wr_index_q};
    end
  end

  assign written_o = wr_index_q;
  assign settled_index_o = settle_q[SETTLE_CYCLES-1];

  // READ ISSUE
  logic tbl_re_q;
  table_ref_t tbl_rref_q;
  logic [READS_BITS-1:0] reads_q;
  logic resp_mine;

  assign resp_mine = tbl_rvalid_i && (reads_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_re_q <= 1'b0;
      tbl_rref_q <= '0;
      reads_q <= '0;
    end else begin
      tbl_re_q <= read_i || copy_read_i;
      if (copy_read_i) begin
        tbl_rref_q <= copy_ref;
      end else if (read_i) begin
        tbl_rref_q <= read_ref;
      end
      reads_q <= reads_q + READS_BITS'(tbl_re_q) - READS_BITS'(resp_mine);
    end
  end

  // READ-BACK RESPONSES
  logic back_valid_q, back_corrected_q, back_lost_q;
  logic [FIELD_BITS-1:0] back_data_q;
  logic ecc_corrected_q, ecc_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_valid_q <= 1'b0;
      back_corrected_q <= 1'b0;
      back_lost_q <= 1'b0;
      ecc_corrected_q <= 1'b0;
      ecc_lost_q <= 1'b0;
    end else begin
      back_valid_q <= resp_mine;
      back_corrected_q <= resp_mine && tbl_rcorrected_i;
      back_lost_q <= resp_mine && tbl_rlost_i;
      ecc_corrected_q <= back_valid_q && back_corrected_q;
      ecc_lost_q <= back_valid_q && back_lost_q;
    end
  end

  always_ff @(posedge clk_i) begin
    back_data_q <= tbl_rdata_i;
  end

  // Replay of the read order, so that every response finds its block and
  // its copy destination without a tag.
  logic [BLOCK_BITS-1:0] back_block_q, back_m_q, back_d_q;
  logic [IDX_BITS-1:0] back_j_q;
  logic [TABLE_ADDR_BITS-1:0] back_i_q;
  logic back_copy_q, back_copy_write, back_block_end;

  assign back_block_end = (back_j_q == (IDX_BITS'(1) << back_m_q) - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_block_q <= '0;
      back_m_q <= '0;
      back_j_q <= '0;
      back_d_q <= '0;
      back_i_q <= '0;
      back_copy_q <= 1'b0;
    end else if (start_i) begin
      back_block_q <= first_block;
      back_m_q <= '0;
      back_j_q <= '0;
      back_copy_q <= 1'b0;
    end else if (copy_start_i) begin
      back_copy_q <= 1'b1;
      back_d_q <= BLOCK_BITS'(TOP_STAGE - 1);
      back_i_q <= '0;
    end else if (back_valid_q) begin
      if (back_copy_q) begin
        if (back_i_q == (TABLE_ADDR_BITS'(1) << back_d_q) - 1'b1) begin
          back_i_q <= '0;
          back_d_q <= back_d_q - 1'b1;
        end else begin
          back_i_q <= back_i_q + 1'b1;
        end
      end else if (back_block_end) begin
        back_j_q <= '0;
        back_block_q <= back_block_q + 1'b1;
        back_m_q <= (back_m_q + 1'b1 == table_blocks_i) ? '0 : back_m_q + 1'b1;
      end else begin
        back_j_q <= back_j_q + 1'b1;
      end
    end
  end

  assign back_product_o = back_valid_q && !back_copy_q && !back_lost_q && !quiet_i;
  assign back_copy_write = back_valid_q && back_copy_q && !back_lost_q && !quiet_i;
  assign back_data_o = back_data_q;
  assign back_block_o = back_block_q;
  assign back_lost_o = back_valid_q && back_lost_q;
  assign reads_pending_o = tbl_re_q || (reads_q != '0) || back_valid_q;
  assign reads_outstanding_o = (reads_q != '0);
  assign response_o = resp_mine;
  assign ecc_corrected_o = ecc_corrected_q;
  assign ecc_lost_o = ecc_lost_q;

  // WRITE-BACK
  logic tbl_we_q;
  table_ref_t tbl_wref_q;
  logic [FIELD_BITS-1:0] tbl_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_we_q <= 1'b0;
    end else begin
      tbl_we_q <= entry_write_i || back_copy_write || out_write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_write_i) begin
      tbl_wref_q  <= entry_ref;
      tbl_wdata_q <= entry_data_i;
    end else if (back_copy_write) begin
      tbl_wref_q  <= '{table_id: TBL_TWIDDLE, bank: TABLE_BANK_BITS'(back_d_q), addr: back_i_q};
      tbl_wdata_q <= back_data_q;
    end else begin
      tbl_wref_q <= '{
          table_id: TBL_WEIGHT,
          bank: TABLE_BANK_BITS'(cmd_i.region),
          addr: out_addr_i
      };
      tbl_wdata_q <= out_data_i;
    end
  end

  assign tbl_we_o = tbl_we_q;
  assign tbl_wref_o = tbl_wref_q;
  assign tbl_wdata_o = tbl_wdata_q;
  assign tbl_re_o = tbl_re_q;
  assign tbl_rref_o = tbl_rref_q;

  // The direction is no part of a table address.
  logic unused_inverse;
  assign unused_inverse = cmd_i.inverse;

  // ASSERTIONS
  `GV_ASSERT_KNOWN(access_we_known, tbl_we_o)
  `GV_ASSERT_KNOWN(access_re_known, tbl_re_o)
  `GV_ASSERT(access_reads_bounded, reads_q < READS_BITS'(64))
  `GV_ASSERT(access_one_read_source, !(read_i && copy_read_i))
  `GV_ASSERT(access_one_write_source, $onehot0({entry_write_i, back_copy_write, out_write_i}))
  `GV_ASSERT(access_start_quiet, start_i |-> !reads_pending_o)
  `GV_ASSERT(access_copy_twiddle, back_copy_write |-> is_twiddle)
  `GV_ASSERT(
      access_entry_in_range,
      entry_write_i && !is_factor |-> (wr_index_q < (is_twiddle ? IDX_BITS'(1 << TOP_STAGE) : IDX_BITS'(weight_size))))
  `GV_ASSERT(access_factor_in_range,
             entry_write_i && is_factor |-> (wr_index_q[DIGIT_BITS+:2] <= last_table))

endmodule
