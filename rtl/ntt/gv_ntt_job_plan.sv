// Pass plan of the NTT job controller, loaded while a pass is armed.
module gv_ntt_job_plan
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  load_i,
    input pass_id_e                              pass_i,
    input logic     [         AXI_ADDR_BITS-1:0] src_i,
    input logic     [         AXI_ADDR_BITS-1:0] dst_i,
    input logic     [         AXI_ADDR_BITS-1:0] scratch_i,
    input logic     [gv_ntt_pkg::COUNT_BITS-1:0] count_i,
    input logic     [              LOG_BITS-1:0] log_n_i,
    input logic                                  inverse_i,
    input logic                                  coset_i,

    output gv_ntt_pkg::pass_cfg_t cfg_o
);

  `include "gv_assert.svh"

  localparam int LOG_MAX = log_max(SUB_LOG_MAX);

  // MATRIX SIDES
  logic [LOG_BITS-1:0] log_r, log_c, w_shift;

  assign log_r   = (log_n_i + 1'b1) >> 1;
  assign log_c   = log_n_i >> 1;
  assign w_shift = LOG_BITS'(LOG_MAX) - log_n_i;

  // PASS CONFIGURATION
  gv_ntt_pkg::pass_cfg_t cfg, cfg_q;

  always_comb begin
    cfg = '0;
    cfg.id = pass_i;
    cfg.count = count_i;
    cfg.log_n = log_n_i;
    cfg.inverse = inverse_i;
    cfg.base = BASE_NONE;
    cfg.exp_mode = EXP_CONCAT;
    unique case (pass_i)
      PASS_ONE: begin
        cfg.first = 1'b1;
        cfg.src   = src_i;
        cfg.dst   = dst_i;
        cfg.log_m = log_n_i;
        if (inverse_i) begin
          cfg.base = BASE_HINV;
          cfg.scale_output = 1'b1;
        end else if (coset_i) begin
          cfg.base = BASE_H;
        end
      end
      PASS_A: begin
        cfg.first = 1'b1;
        cfg.transpose = 1'b1;
        cfg.src = src_i;
        cfg.dst = dst_i;
        cfg.log_x = log_r;
        cfg.log_y = log_c;
      end
      // The row index fills the low bits of a concatenated exponent, also
      // under base NONE, so the shift is set in every direction.
      PASS_B: begin
        cfg.src = dst_i;
        cfg.dst = scratch_i;
        cfg.log_m = log_r;
        cfg.exp_shift = log_c;
        if (inverse_i) begin
          cfg.base = BASE_W;
          cfg.scale_output = 1'b1;
          cfg.exp_mode = EXP_PRODUCT;
          cfg.w_shift = w_shift;
          cfg.w_negate = 1'b1;
        end else if (coset_i) begin
          cfg.base = BASE_H;
        end
      end
      PASS_C: begin
        cfg.transpose = 1'b1;
        cfg.src = scratch_i;
        cfg.dst = dst_i;
        cfg.log_x = log_c;
        cfg.log_y = log_r;
      end
      PASS_D: begin
        cfg.src = dst_i;
        cfg.dst = scratch_i;
        cfg.log_m = log_c;
        cfg.weight_region = (log_c != log_r);
        if (inverse_i) begin
          cfg.base = BASE_HINV;
          cfg.scale_output = 1'b1;
          cfg.exp_shift = log_r;
        end else begin
          cfg.base = BASE_W;
          cfg.exp_mode = EXP_PRODUCT;
          cfg.w_shift = w_shift;
        end
      end
      default: begin
        cfg.transpose = 1'b1;
        cfg.src = scratch_i;
        cfg.dst = dst_i;
        cfg.log_x = log_r;
        cfg.log_y = log_c;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (load_i) begin
      cfg_q <= cfg;
    end
  end

  assign cfg_o = cfg_q;

  // ASSERTIONS
  `GV_ASSERT(cfg_held, !load_i |=> $stable(cfg_o))
  `GV_ASSERT(transform_in_row, (cfg_o.id inside {PASS_ONE, PASS_B, PASS_D}) |-> !cfg_o.transpose)
  `GV_ASSERT_KNOWN(cfg_known, cfg_o)

endmodule
