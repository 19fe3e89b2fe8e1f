module tb_fmul_model
  import gv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1,
    parameter logic [63:0] P_NINV = '1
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

  localparam int FE = FIELD_BITS;
  localparam int LATENCY = fmul_latency(FIELD_BITS);
  localparam int WORDS = container_bits(FIELD_BITS) / 64;
  localparam int WIDE = 1024;

  typedef logic [WIDE-1:0] wide_t;

  // Montgomery product a * b / R mod p, word by word.
  function automatic logic [FE-1:0] mont(input logic [FE-1:0] a, input logic [FE-1:0] b);
    wide_t t;
    logic [63:0] m;
    t = wide_t'(a) * wide_t'(b);
    for (int word = 0; word < WORDS; word++) begin
      m = t[63:0] * P_NINV;
      t = (t + wide_t'(m) * wide_t'(P_MOD)) >> 64;
    end
    if (t >= wide_t'(P_MOD)) t = t - wide_t'(P_MOD);
    return t[FE-1:0];
  endfunction

  function automatic logic [FE-1:0] add_mod(input logic [FE-1:0] a, input logic [FE-1:0] b);
    wide_t sum;
    sum = wide_t'(a) + wide_t'(b);
    if (sum >= wide_t'(P_MOD)) sum = sum - wide_t'(P_MOD);
    return sum[FE-1:0];
  endfunction

  function automatic logic [FE-1:0] sub_mod(input logic [FE-1:0] a, input logic [FE-1:0] b);
    return (a >= b) ? a - b : a + (P_MOD - b);
  endfunction

  function automatic logic [FE-1:0] evaluate(input fmul_ctrl_t ctrl, input logic [FE-1:0] a,
                                             input logic [FE-1:0] b, input logic [FE-1:0] c,
                                             input logic [FE-1:0] d);
    logic [FE-1:0] op_a, op_b, product;
    unique case (ctrl.pre)
      PRE_ADD: op_a = add_mod(a, c);
      PRE_SUB: op_a = sub_mod(a, c);
      default: op_a = a;
    endcase
    op_b = ctrl.square ? op_a : b;
    product = mont(op_a, op_b);
    unique case (ctrl.post)
      POST_ADD: return add_mod(product, d);
      POST_SUB: return sub_mod(product, d);
      POST_RSUB: return sub_mod(d, product);
      POST_TRIPLE: return add_mod(add_mod(product, product), product);
      default: return product;
    endcase
  endfunction

  // ARBITER
  always_comb begin
    req_ready_o = '0;
    for (int client = 0; client < FMUL_CLIENTS; client++) begin
      if (req_valid_i[client]) begin
        req_ready_o[client] = 1'b1;
        break;
      end
    end
    if (!rst_ni) req_ready_o = '0;
  end

  // PIPELINE
  logic [LATENCY-1:0][FMUL_CLIENTS-1:0] pipe_valid;
  logic [LATENCY-1:0][FMUL_TAG_BITS-1:0] pipe_tag;
  logic [LATENCY-1:0][FE-1:0] pipe_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid[0] <= '0;
      for (int client = 0; client < FMUL_CLIENTS; client++) begin
        if (req_valid_i[client] && req_ready_o[client]) begin
          if (req_a_i[client] >= P_MOD || req_b_i[client] >= P_MOD || req_c_i[client] >= P_MOD ||
              req_d_i[client] >= P_MOD) begin
            $error("tb_fmul_model: client %0d operand not reduced", client);
          end
          pipe_valid[0][client] <= 1'b1;
          pipe_tag[0] <= req_ctrl_i[client].tag;
          pipe_data[0] <= evaluate(
              req_ctrl_i[client], req_a_i[client], req_b_i[client], req_c_i[client], req_d_i[client]
          );
        end
      end
      for (int stage = 1; stage < LATENCY; stage++) begin
        pipe_valid[stage] <= pipe_valid[stage-1];
        pipe_tag[stage]   <= pipe_tag[stage-1];
        pipe_data[stage]  <= pipe_data[stage-1];
      end
    end
  end

  assign res_valid_o = pipe_valid[LATENCY-1];
  assign res_tag_o = pipe_tag[LATENCY-1];
  assign res_data_o = pipe_data[LATENCY-1];
  assign idle_o = (pipe_valid == '0);

endmodule
