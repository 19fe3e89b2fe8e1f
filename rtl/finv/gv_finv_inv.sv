// Constant-time divstep inverter with carry-save state, one divstep per cycle.
module gv_finv_inv #(
    parameter int FIELD_BITS = 381,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  start_i,
    input  logic [FIELD_BITS-1:0] value_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [FIELD_BITS-1:0] result_o,  // plain inverse of value_i
    output logic                  zero_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;

  // Divstep count that brings g to zero for any input below 2^FE, the bound
  // of Bernstein and Yang, Fast constant-time gcd computation and modular
  // inversion, section 11.
  localparam int STEPS = (49 * FE + 57 + 16) / 17;
  localparam int STEP_BITS = $clog2(STEPS + 1);
  localparam int DELTA_BITS = $clog2(STEPS + 2) + 1;

  // |f|, |g| stay below p, and |d|, |e| grow by at most p/2 per step, so
  // they stay below 2^OFFSET_EXP * p. Two headroom bits above each bound
  // let the halving read the wrap of its carry-save sum from the top bits.
  localparam int OFFSET_EXP = $clog2(STEPS);
  localparam int GW = FE + 4;
  localparam int CW = FE + OFFSET_EXP + 4;

  // The normalization adder works in 16-bit chunks, so that the operand
  // select, a chunk's add and its carry-in variant fit one cycle.
  localparam int ADD_CHUNK_BITS = 16;
  localparam int CHUNKS = (CW + ADD_CHUNK_BITS - 1) / ADD_CHUNK_BITS;
  localparam int ZERO_CHUNK_BITS = 64;
  localparam int ZERO_CHUNKS = (FE + ZERO_CHUNK_BITS - 1) / ZERO_CHUNK_BITS;

  localparam logic [GW-1:0] P_G = GW'(P_MOD);
  localparam logic [CW-1:0] P_C = CW'(P_MOD);
  localparam logic [CW-1:0] P_OFFSET = P_C << OFFSET_EXP;

  typedef enum logic [2:0] {
    INV_IDLE,
    INV_LOAD,
    INV_CHECK,
    INV_STEP,
    INV_NORM
  } inv_state_e;

  // Normalization programme, two cycles per operation
  typedef enum logic [1:0] {
    NORM_F,       // resolve f, keep its sign
    NORM_D,       // resolve d
    NORM_OFFSET,  // D = 2^OFFSET_EXP * p + sign(f) * d
    NORM_SUB      // D = D - 2^k * p when that stays non-negative
  } norm_op_e;

  inv_state_e state_q;
  logic [STEP_BITS-1:0] step_q;
  logic signed [DELTA_BITS-1:0] delta_q;
  norm_op_e op_q;
  logic stage_q;  // second cycle of a normalization operation
  logic [$clog2(OFFSET_EXP + 2)-1:0] sub_left_q;

  logic [GW-1:0] fs_q, fc_q, gs_q, gc_q;
  logic [CW-1:0] ds_q, dc_q, es_q, ec_q;
  logic [ZERO_CHUNKS-1:0] chunk_zero_q;
  logic f_neg_q;
  logic [CW-1:0] acc_q, step_p_q;
  logic done_q, zero_q;

  // CARRY-SAVE HELPERS
  // A carry vector holds the majority of bits 0..W-2 at 1..W-1 and a free
  // carry-in at bit 0.
  function automatic logic [GW-1:0] carry_g(input logic [GW-2:0] a, input logic [GW-2:0] b,
                                            input logic [GW-2:0] c, input logic carry_in);
    return {(a & b) | (a & c) | (b & c), carry_in};
  endfunction

  function automatic logic [CW-1:0] carry_c(input logic [CW-2:0] a, input logic [CW-2:0] b,
                                            input logic [CW-2:0] c, input logic carry_in);
    return {(a & b) | (a & c) | (b & c), carry_in};
  endfunction

  // The sum of two even vectors, halved, is off by 2^(W-1) when exactly one
  // of the wrap of the sum and the sign of the value is set. With two bits
  // of headroom both show in the top two bits of the vectors, whatever the
  // carry from below.
  function automatic logic halve_flip(input logic [1:0] sum_top, input logic [1:0] carry_top);
    logic [2:0] top;
    top = {1'b0, sum_top} + {1'b0, carry_top};
    return (top >= 3'd2) && (top <= 3'd4);
  endfunction

  // DIVSTEP DECISION
  logic g_odd, swap, add;

  assign g_odd = gs_q[0] ^ gc_q[0];
  assign swap  = g_odd && (delta_q > 0);
  assign add   = g_odd && !swap;

  // g' = (g + f) / 2, (g - f) / 2 or g / 2
  // Negation is ~f plus two, taken as the carry-ins of the first two rows.
  // The third row leaves bit 0 of the carry clear, so the halving is exact.
  logic [GW-1:0] fx_s, fx_c;
  logic [GW-1:0] g_s1, g_c1, g_s2, g_c2, g_s3;
  logic [GW-2:0] g_c3;  // bits 1 and up
  logic [GW-1:0] g_next_s, g_next_c;

  assign fx_s = swap ? ~fs_q : (add ? fs_q : '0);
  assign fx_c = swap ? ~fc_q : (add ? fc_q : '0);

  assign g_s1 = gs_q ^ gc_q ^ fx_s;
  assign g_c1 = carry_g(gs_q[GW-2:0], gc_q[GW-2:0], fx_s[GW-2:0], swap);
  assign g_s2 = g_s1 ^ g_c1 ^ fx_c;
  assign g_c2 = carry_g(g_s1[GW-2:0], g_c1[GW-2:0], fx_c[GW-2:0], swap);
  assign g_s3 = g_s2 ^ g_c2;
  assign g_c3 = g_s2[GW-2:0] & g_c2[GW-2:0];

  assign g_next_s = {halve_flip(g_s3[GW-1-:2], g_c3[GW-2-:2]), g_s3[GW-1:1]};
  assign g_next_c = {1'b0, g_c3};

  // e' = (e + d + t*p) / 2, (e - d + t*p) / 2 or (e + t*p) / 2, t making it even
  logic [CW-1:0] dx_s, dx_c, e_p;
  logic [CW-1:0] e_s1, e_c1, e_s2, e_c2, e_s3;
  logic [CW-2:0] e_c3;
  logic [CW-1:0] e_next_s, e_next_c;
  logic e_odd;

  assign dx_s = swap ? ~ds_q : (add ? ds_q : '0);
  assign dx_c = swap ? ~dc_q : (add ? dc_q : '0);
  assign e_odd = es_q[0] ^ ec_q[0] ^ dx_s[0] ^ dx_c[0];
  assign e_p = e_odd ? P_C : '0;

  assign e_s1 = es_q ^ ec_q ^ dx_s;
  assign e_c1 = carry_c(es_q[CW-2:0], ec_q[CW-2:0], dx_s[CW-2:0], swap);
  assign e_s2 = e_s1 ^ e_c1 ^ dx_c;
  assign e_c2 = carry_c(e_s1[CW-2:0], e_c1[CW-2:0], dx_c[CW-2:0], swap);
  assign e_s3 = e_s2 ^ e_c2 ^ e_p;
  assign e_c3 = (e_s2[CW-2:0] & e_c2[CW-2:0]) | (e_s2[CW-2:0] & e_p[CW-2:0]) |
                (e_c2[CW-2:0] & e_p[CW-2:0]);

  assign e_next_s = {halve_flip(e_s3[CW-1-:2], e_c3[CW-2-:2]), e_s3[CW-1:1]};
  assign e_next_c = {1'b0, e_c3};

  // CHUNKED ADDER FOR NORMALIZATION
  // First cycle: every chunk summed for both carry-ins. Second cycle:
  // carry select across the chunks.
  logic [CW-1:0] add_a, add_b;
  logic add_cin;
  logic [CW-1:0] sum0_q, sum1_q, sum;
  logic [CHUNKS-2:0] co0_q, co1_q;
  logic [CHUNKS-1:0] carry;
  logic cin_q;

  always_comb begin
    add_a   = '0;
    add_b   = '0;
    add_cin = 1'b0;
    unique case (op_q)
      NORM_F: begin
        add_a = CW'(fs_q);
        add_b = CW'(fc_q);
      end
      NORM_D: begin
        add_a = ds_q;
        add_b = dc_q;
      end
      NORM_OFFSET: begin
        add_a   = P_OFFSET;
        add_b   = f_neg_q ? ~acc_q : acc_q;
        add_cin = f_neg_q;
      end
      NORM_SUB: begin
        add_a   = acc_q;
        add_b   = ~step_p_q;
        add_cin = 1'b1;
      end
      default: ;
    endcase
  end

  assign carry[0] = cin_q;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    localparam int LO = chunk * ADD_CHUNK_BITS;
    localparam int WIDTH = (chunk == CHUNKS - 1) ? CW - LO : ADD_CHUNK_BITS;

    if (chunk < CHUNKS - 1) begin : g_inner
      logic [WIDTH:0] part0, part1;
      assign part0 = {1'b0, add_a[LO+:WIDTH]} + {1'b0, add_b[LO+:WIDTH]};
      assign part1 = {1'b0, add_a[LO+:WIDTH]} + {1'b0, add_b[LO+:WIDTH]} + 1'b1;

      always_ff @(posedge clk_i) begin
        co0_q[chunk] <= part0[WIDTH];
        co1_q[chunk] <= part1[WIDTH];
        sum0_q[LO+:WIDTH] <= part0[WIDTH-1:0];
        sum1_q[LO+:WIDTH] <= part1[WIDTH-1:0];
      end

      assign carry[chunk+1] = carry[chunk] ? co1_q[chunk] : co0_q[chunk];
    end else begin : g_top
      logic [WIDTH-1:0] part0, part1;
      assign part0 = add_a[LO+:WIDTH] + add_b[LO+:WIDTH];
      assign part1 = add_a[LO+:WIDTH] + add_b[LO+:WIDTH] + 1'b1;

      always_ff @(posedge clk_i) begin
        sum0_q[LO+:WIDTH] <= part0;
        sum1_q[LO+:WIDTH] <= part1;
      end
    end

    assign sum[LO+:WIDTH] = carry[chunk] ? sum1_q[LO+:WIDTH] : sum0_q[LO+:WIDTH];
  end

  always_ff @(posedge clk_i) begin
    cin_q <= add_cin;
  end

  // ZERO CHECK OF THE INPUT
  logic [ZERO_CHUNKS*ZERO_CHUNK_BITS-1:0] load_pad;
  logic [ZERO_CHUNKS-1:0] chunk_zero;

  assign load_pad = (ZERO_CHUNKS * ZERO_CHUNK_BITS)'(gs_q[FE-1:0]);

  for (genvar chunk = 0; chunk < ZERO_CHUNKS; chunk++) begin : g_zero
    assign chunk_zero[chunk] = (load_pad[chunk*ZERO_CHUNK_BITS+:ZERO_CHUNK_BITS] == '0);
  end

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INV_IDLE;
      step_q <= '0;
      delta_q <= '0;
      op_q <= NORM_F;
      stage_q <= 1'b0;
      sub_left_q <= '0;
      done_q <= 1'b0;
      zero_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= INV_IDLE;
      done_q  <= 1'b0;
      zero_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        INV_IDLE: begin
          if (start_i) begin
            state_q <= INV_LOAD;
          end
        end
        INV_LOAD: begin
          state_q <= INV_CHECK;
        end
        INV_CHECK: begin
          delta_q <= DELTA_BITS'(1);
          step_q  <= STEP_BITS'(STEPS - 1);
          zero_q  <= &chunk_zero_q;
          if (&chunk_zero_q) begin
            state_q <= INV_IDLE;
            done_q  <= 1'b1;
          end else begin
            state_q <= INV_STEP;
          end
        end
        INV_STEP: begin
          delta_q <= swap ? (DELTA_BITS'(1) - delta_q) : (DELTA_BITS'(1) + delta_q);
          step_q  <= step_q - 1'b1;
          if (step_q == '0) begin
            state_q <= INV_NORM;
            op_q <= NORM_F;
            stage_q <= 1'b0;
          end
        end
        INV_NORM: begin
          stage_q <= !stage_q;
          if (stage_q) begin
            unique case (op_q)
              NORM_F:  op_q <= NORM_D;
              NORM_D:  op_q <= NORM_OFFSET;
              NORM_OFFSET: begin
                op_q <= NORM_SUB;
                sub_left_q <= ($bits(sub_left_q))'(OFFSET_EXP);
              end
              NORM_SUB: begin
                sub_left_q <= sub_left_q - 1'b1;
                if (sub_left_q == '0) begin
                  state_q <= INV_IDLE;
                  done_q  <= 1'b1;
                end
              end
              default: ;
            endcase
          end
        end
        default: state_q <= INV_IDLE;
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (state_q == INV_IDLE && start_i) begin
      gs_q <= GW'(value_i);
    end

    if (state_q == INV_LOAD) begin
      chunk_zero_q <= chunk_zero;
    end

    if (state_q == INV_CHECK) begin
      fs_q  <= P_G;
      fc_q  <= '0;
      gc_q  <= '0;
      ds_q  <= '0;
      dc_q  <= '0;
      es_q  <= CW'(1);
      ec_q  <= '0;
      acc_q <= '0;
    end

    if (state_q == INV_STEP) begin
      gs_q <= g_next_s;
      gc_q <= g_next_c;
      es_q <= e_next_s;
      ec_q <= e_next_c;
      if (swap) begin
        fs_q <= gs_q;
        fc_q <= gc_q;
        ds_q <= es_q;
        dc_q <= ec_q;
      end
    end

    if (state_q == INV_NORM && stage_q) begin
      unique case (op_q)
        NORM_F:  f_neg_q <= sum[GW-1];
        NORM_D:  acc_q <= sum;
        NORM_OFFSET: begin
          acc_q <= sum;
          step_p_q <= P_OFFSET;
        end
        NORM_SUB: begin
          if (!sum[CW-1]) begin
            acc_q <= sum;
          end
          step_p_q <= step_p_q >> 1;
        end
        default: ;
      endcase
    end
  end

  assign busy_o   = (state_q != INV_IDLE);
  assign done_o   = done_q;
  assign zero_o   = zero_q;
  assign result_o = acc_q[FE-1:0];

  // ASSERTIONS
  `GV_ASSERT(inv_start_idle, start_i |-> (state_q == INV_IDLE))
  `GV_ASSERT(inv_input_reduced, start_i |-> (value_i < P_MOD))
  `GV_ASSERT(inv_halving_exact, (state_q == INV_STEP) |-> !g_s3[0] && !e_s3[0])
  `GV_ASSERT(inv_result_reduced, done_o |-> (result_o < P_MOD))

`ifdef GV_ASSERT_ON
  // Cycle bound: load, check, every divstep and the normalization.
  localparam int CYCLE_BOUND = 2 + STEPS + 2 * (OFFSET_EXP + 4);
  int busy_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= busy_o ? busy_cycles + 1 : 0;
    end
  end

  `GV_ASSERT(inv_cycle_bound, busy_cycles <= CYCLE_BOUND)
  `GV_ASSERT(inv_g_cleared,
             (state_q == INV_NORM && op_q == NORM_F && !stage_q) |-> ((gs_q + gc_q) == '0))
`endif

endmodule
