// Background scrubber of the long-lived tables, one word per interval over the table bus.
module gv_ntt_setup_scrub
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS  = 255,
    parameter  int SUB_LOG_MAX = 12,
    localparam int SCRUB_BANKS = SUB_LOG_MAX + FACTOR_BANKS + 2,
    localparam int BANK_BITS   = $clog2(SCRUB_BANKS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic allow_i,  // no pass, no build, nothing to build
    input logic [gv_pkg::AXIL_DATA_BITS-1:0] interval_i,
    input logic [SCRUB_BANKS-1:0] bank_valid_i,  // stages, factor banks, weight regions
    input logic [1:0][LOG_BITS-1:0] weight_log_i,
    output logic busy_o,

    output logic                        tbl_we_o,
    output table_ref_t                  tbl_wref_o,
    output logic       [FIELD_BITS-1:0] tbl_wdata_o,
    output logic                        tbl_re_o,
    output table_ref_t                  tbl_rref_o,
    input  logic                        tbl_rvalid_i,
    input  logic       [FIELD_BITS-1:0] tbl_rdata_i,
    input  logic                        tbl_rcorrected_i,
    input  logic                        tbl_rlost_i,

    output logic                 corrected_o,
    output logic                 lost_o,
    output logic [BANK_BITS-1:0] lost_bank_o
);

  `include "gv_assert.svh"

  localparam int FACTOR_FIRST = SUB_LOG_MAX;
  localparam int WEIGHT_FIRST = SUB_LOG_MAX + FACTOR_BANKS;
  localparam int WAIT_BITS = 5;
  localparam int SETTLE_WAIT = 3;

  typedef enum logic [2:0] {
    SC_WAIT,
    SC_SEEK,
    SC_ARM,
    SC_ARMED,
    SC_READ,
    SC_WRITE,
    SC_SETTLE
  } scrub_state_e;

  scrub_state_e state_q;
  logic [gv_pkg::AXIL_DATA_BITS-1:0] elapsed_q;
  logic due_q;
  logic [BANK_BITS-1:0] bank_q;
  logic [TABLE_ADDR_BITS-1:0] addr_q;
  logic [BANK_BITS:0] seek_steps_q;
  logic [WAIT_BITS-1:0] wait_q;
  logic [1:0] settle_q;

  // POINTER
  table_ref_t bank_ref;
  logic [LOG_BITS-1:0] bank_log;
  logic addr_in_bank, bank_live, addr_last;
  logic [(1<<BANK_BITS)-1:0] bank_valid;
  logic [BANK_BITS-1:0] bank_next;

  always_comb begin
    bank_ref = '0;
    bank_ref.addr = addr_q;
    if (int'(bank_q) < FACTOR_FIRST) begin
      bank_ref.table_id = TBL_TWIDDLE;
      bank_ref.bank = TABLE_BANK_BITS'(bank_q);
      bank_log = LOG_BITS'(bank_q);
    end else if (int'(bank_q) < WEIGHT_FIRST) begin
      bank_ref.table_id = TBL_FACTOR;
      bank_ref.bank = TABLE_BANK_BITS'(int'(bank_q) - FACTOR_FIRST);
      bank_log = LOG_BITS'(DIGIT_BITS);
    end else begin
      bank_ref.table_id = TBL_WEIGHT;
      bank_ref.bank = TABLE_BANK_BITS'(int'(bank_q) - WEIGHT_FIRST);
      bank_log = (int'(bank_q) == WEIGHT_FIRST) ? weight_log_i[0] : weight_log_i[1];
    end
  end

  assign addr_in_bank = ((addr_q >> bank_log) == '0);
  assign addr_last = (addr_q == (TABLE_ADDR_BITS'(1) << bank_log) - 1'b1);
  assign bank_valid = {{((1 << BANK_BITS) - SCRUB_BANKS) {1'b0}}, bank_valid_i};
  assign bank_live = bank_valid[bank_q] && addr_in_bank;
  assign bank_next = (int'(bank_q) == SCRUB_BANKS - 1) ? '0 : bank_q + 1'b1;

  // RESPONSE
  logic [FIELD_BITS-1:0] fix_data_q;
  logic corrected_q, lost_q;
  logic [BANK_BITS-1:0] lost_bank_q;
  logic tbl_we_q, tbl_re_q;
  table_ref_t tbl_ref_q;

  always_ff @(posedge clk_i) begin
    if (state_q == SC_READ && tbl_rvalid_i) fix_data_q <= tbl_rdata_i;
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SC_WAIT;
      elapsed_q <= '0;
      due_q <= 1'b0;
      bank_q <= '0;
      addr_q <= '0;
      seek_steps_q <= '0;
      wait_q <= '0;
      settle_q <= '0;
      corrected_q <= 1'b0;
      lost_q <= 1'b0;
      lost_bank_q <= '0;
      tbl_we_q <= 1'b0;
      tbl_re_q <= 1'b0;
      tbl_ref_q <= '0;
    end else begin
      tbl_we_q <= 1'b0;
      tbl_re_q <= 1'b0;
      corrected_q <= 1'b0;
      lost_q <= 1'b0;
      if (elapsed_q != '1) elapsed_q <= elapsed_q + 1'b1;
      due_q <= (elapsed_q >= interval_i);

      unique case (state_q)
        SC_WAIT: begin
          seek_steps_q <= '0;
          if (due_q && allow_i) state_q <= SC_SEEK;
        end

        // one bank a step, past banks that hold no built table
        SC_SEEK: begin
          if (!allow_i) begin
            state_q <= SC_WAIT;
          end else if (bank_live) begin
            state_q <= SC_ARM;
          end else if (int'(seek_steps_q) == SCRUB_BANKS) begin
            elapsed_q <= '0;
            due_q <= 1'b0;
            state_q <= SC_WAIT;
          end else begin
            bank_q <= bank_next;
            addr_q <= '0;
            seek_steps_q <= seek_steps_q + 1'b1;
          end
        end

        // Two cycles with ready low before the read, so that a pass start
        // that saw ready one or two cycles late still stops the scrub.
        SC_ARM: state_q <= allow_i ? SC_ARMED : SC_WAIT;

        SC_ARMED: begin
          if (!allow_i || !bank_live) begin
            state_q <= SC_WAIT;
          end else begin
            tbl_re_q <= 1'b1;
            tbl_ref_q <= bank_ref;
            elapsed_q <= '0;
            due_q <= 1'b0;
            wait_q <= '0;
            state_q <= SC_READ;
          end
        end

        SC_READ: begin
          wait_q <= wait_q + 1'b1;
          if (tbl_rvalid_i) begin
            if (tbl_rlost_i) begin
              lost_q <= 1'b1;
              lost_bank_q <= bank_q;
              settle_q <= '0;
              state_q <= SC_SETTLE;
            end else if (tbl_rcorrected_i) begin
              corrected_q <= 1'b1;
              state_q <= SC_WRITE;
            end else begin
              state_q  <= SC_SETTLE;
              settle_q <= 2'(SETTLE_WAIT);
            end
          end else if (wait_q == '1) begin
            state_q  <= SC_SETTLE;
            settle_q <= 2'(SETTLE_WAIT);
          end
        end

        SC_WRITE: begin
          tbl_we_q <= 1'b1;
          settle_q <= '0;
          state_q  <= SC_SETTLE;
        end

        // the written word reaches its RAM before a pass may read it
        SC_SETTLE: begin
          if (settle_q == 2'(SETTLE_WAIT)) begin
            if (addr_last) begin
              bank_q <= bank_next;
              addr_q <= '0;
            end else begin
              addr_q <= addr_q + 1'b1;
            end
            state_q <= SC_WAIT;
          end else begin
            settle_q <= settle_q + 1'b1;
          end
        end

        default: state_q <= SC_WAIT;
      endcase
    end
  end

  assign busy_o = (state_q inside {SC_ARM, SC_ARMED, SC_READ, SC_WRITE, SC_SETTLE});
  assign tbl_we_o = tbl_we_q;
  assign tbl_wref_o = tbl_ref_q;
  assign tbl_wdata_o = fix_data_q;
  assign tbl_re_o = tbl_re_q;
  assign tbl_rref_o = tbl_ref_q;
  assign corrected_o = corrected_q;
  assign lost_o = lost_q;
  assign lost_bank_o = lost_bank_q;

  // ASSERTIONS
  `GV_ASSERT_KNOWN(scrub_re_known, tbl_re_o)
  `GV_ASSERT_KNOWN(scrub_we_known, tbl_we_o)
  `GV_ASSERT(scrub_one_access, !(tbl_re_o && tbl_we_o))
  `GV_ASSERT(scrub_answered, (state_q == SC_READ) |-> (wait_q != '1) || tbl_rvalid_i)
  `GV_ASSERT(scrub_no_stray_response, tbl_rvalid_i |-> (state_q == SC_READ))
  `GV_ASSERT(scrub_bank_range, int'(bank_q) < SCRUB_BANKS)
  `GV_ASSERT(scrub_read_in_bank, tbl_re_o |-> $past(bank_live))

endmodule
