// Descriptor capture and the checks that refuse a descriptor.
module gv_ntt_desc
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // DESCRIPTOR BEATS
    input logic                     capture_i,
    input logic [AXI_DATA_BITS-1:0] beat_data_i,

    // CHECK SEQUENCE
    input  logic        start_i,
    output logic        busy_o,
    output logic        done_o,   // one cycle, with reason_o
    output ntt_reason_e reason_o, // NRSN_NONE when the descriptor is taken

    // FIELDS
    output logic [         AXI_ADDR_BITS-1:0] src_o,
    output logic [         AXI_ADDR_BITS-1:0] dst_o,
    output logic [         AXI_ADDR_BITS-1:0] scratch_o,
    output logic [              LOG_BITS-1:0] log_n_o,
    output logic                              inverse_o,
    output logic                              coset_o,
    output logic                              six_step_o,  // n above SUB_LOG_MAX
    output logic [gv_ntt_pkg::COUNT_BITS-1:0] count_o,
    output logic [                      63:0] tag_o,
    output logic [            FIELD_BITS-1:0] shift_o,
    output logic [            FIELD_BITS-1:0] shift_inv_o
);

  `include "gv_assert.svh"

  localparam int LOG_MAX = log_max(SUB_LOG_MAX);
  localparam int CHUNK_BITS = 32;
  localparam int SHIFT_CHUNKS = ELEM_BITS / CHUNK_BITS;
  localparam int CHUNK_IDX_BITS = $clog2(SHIFT_CHUNKS);
  localparam int PAIRS = 6;
  localparam int PAIR_BITS = $clog2(PAIRS);
  localparam int ARRAYS = 3;
  localparam int ALIGN_BITS = $clog2(BURST_ELEMS * ELEM_BITS / 8);
  localparam int ELEM_SHIFT = $clog2(ELEM_BITS / 8);
  localparam int END_BITS = AXI_ADDR_BITS + 1;
  localparam logic [ELEM_BITS-1:0] P = gv_ntt_field_pkg::field_p(FIELD_BITS);

  // Array indices of the overlap pairs
  localparam int A_SRC = 0;
  localparam int A_DST = 1;
  localparam int A_SCR = 2;

  typedef struct packed {
    logic [ELEM_BITS-1:0]     shift_inv;  // 0x60
    logic [ELEM_BITS-1:0]     shift;      // 0x40
    logic [191:0]             reserved1;  // 0x28
    logic [63:0]              tag;        // 0x20
    logic [31:0]              batch;      // 0x1C
    logic [15:0]              reserved0;  // 0x1A
    logic [7:0]               flags;      // 0x19
    logic [7:0]               log_size;   // 0x18
    logic [AXI_ADDR_BITS-1:0] scratch;    // 0x10
    logic [AXI_ADDR_BITS-1:0] dst;        // 0x08
    logic [AXI_ADDR_BITS-1:0] src;        // 0x00
  } desc_t;

  localparam int FLAG_INVERSE = 0;
  localparam int FLAG_COSET = 1;

  typedef enum logic [2:0] {
    CK_IDLE,
    CK_DECODE,
    CK_SIZE,
    CK_END,
    CK_SPACE,
    CK_OVERLAP,
    CK_SHIFT,
    CK_DECIDE
  } check_state_e;

  // CAPTURE
  desc_t desc_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) desc_q <= {beat_data_i, desc_q[$bits(desc_t)-1:AXI_DATA_BITS]};
  end

  logic [AXI_ADDR_BITS-1:0] base[ARRAYS];

  assign base[A_SRC] = desc_q.src;
  assign base[A_DST] = desc_q.dst;
  assign base[A_SCR] = desc_q.scratch;

  // SEQUENCE
  check_state_e state_q;
  logic [PAIR_BITS-1:0] pair_q;
  logic [CHUNK_IDX_BITS-1:0] chunk_q;

  // DECODE RESULTS
  logic [3:0] reserved_part_q;
  logic n_bad_q, batch_zero_q, six_step_q;
  logic [31:0] batch_less_q;
  logic [ARRAYS-1:0] misaligned_q;
  logic [gv_ntt_pkg::COUNT_BITS-1:0] count_q;

  // CHECK RESULTS
  logic reserved_bad_q, size_bad_q, space_bad_q;
  logic [ARRAYS-1:0] space_q;
  logic [ PAIRS-1:0] below_q;  // base of one array below the end of another
  logic shift_below_q, shift_inv_below_q;
  ntt_reason_e reason_q;
  logic done_q;

  // END ADDRESSES, 65 BITS
  logic [CHUNK_BITS:0] end_low_q[ARRAYS];
  logic [END_BITS-1:0] end_q[ARRAYS];
  logic [CHUNK_BITS-1:0] length_low;

  assign length_low = CHUNK_BITS'({count_q, ELEM_SHIFT'(0)});

  function automatic logic [CHUNK_BITS:0] end_high(input logic [CHUNK_BITS-1:0] start_high,
                                                   input logic carry);
    return {1'b0, start_high} + (CHUNK_BITS + 1)'(carry);
  endfunction

  // SIZE LIMIT
  // B * 2^n exceeds 2^LOG_MAX exactly when B - 1 has a bit at or above
  // LOG_MAX - n.
  logic [31:0] size_mask;

  for (genvar i = 0; i < 32; i++) begin : g_size_mask
    if (i >= LOG_MAX) begin : g_high
      assign size_mask[i] = 1'b1;
    end else begin : g_low
      assign size_mask[i] = (desc_q.log_size >= 8'(LOG_MAX - i));
    end
  end

  // OVERLAP COMPARE, FIRST HALF
  logic [AXI_ADDR_BITS-1:0] pair_base;
  logic [END_BITS-1:0] pair_end;
  logic pair_valid_q;
  logic [PAIR_BITS-1:0] pair_index_q;
  logic end_top_q, high_below_q, high_equal_q, low_below_q;

  always_comb begin
    unique case (pair_q)
      3'd0: begin
        pair_base = base[A_SRC];
        pair_end  = end_q[A_DST];
      end
      3'd1: begin
        pair_base = base[A_DST];
        pair_end  = end_q[A_SRC];
      end
      3'd2: begin
        pair_base = base[A_SRC];
        pair_end  = end_q[A_SCR];
      end
      3'd3: begin
        pair_base = base[A_SCR];
        pair_end  = end_q[A_SRC];
      end
      3'd4: begin
        pair_base = base[A_DST];
        pair_end  = end_q[A_SCR];
      end
      default: begin
        pair_base = base[A_SCR];
        pair_end  = end_q[A_DST];
      end
    endcase
  end

  // SHIFT RANGE CHUNKS
  logic [CHUNK_BITS-1:0] shift_chunk, shift_inv_chunk, p_chunk;

  assign shift_chunk = desc_q.shift[chunk_q*CHUNK_BITS+:CHUNK_BITS];
  assign shift_inv_chunk = desc_q.shift_inv[chunk_q*CHUNK_BITS+:CHUNK_BITS];
  assign p_chunk = P[chunk_q*CHUNK_BITS+:CHUNK_BITS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CK_IDLE;
      pair_q <= '0;
      chunk_q <= '0;
      pair_valid_q <= 1'b0;
      pair_index_q <= '0;
      reserved_part_q <= '0;
      n_bad_q <= 1'b0;
      batch_zero_q <= 1'b0;
      six_step_q <= 1'b0;
      batch_less_q <= '0;
      misaligned_q <= '0;
      count_q <= '0;
      reserved_bad_q <= 1'b0;
      size_bad_q <= 1'b0;
      space_bad_q <= 1'b0;
      space_q <= '0;
      below_q <= '0;
      shift_below_q <= 1'b0;
      shift_inv_below_q <= 1'b0;
      end_top_q <= 1'b0;
      high_below_q <= 1'b0;
      high_equal_q <= 1'b0;
      low_below_q <= 1'b0;
      reason_q <= NRSN_NONE;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      // Second half of the overlap compare, one cycle behind the first
      pair_valid_q <= (state_q == CK_OVERLAP);
      pair_index_q <= pair_q;
      end_top_q <= pair_end[AXI_ADDR_BITS];
      high_below_q <= pair_base[63:32] < pair_end[63:32];
      high_equal_q <= pair_base[63:32] == pair_end[63:32];
      low_below_q <= pair_base[31:0] < pair_end[31:0];
      if (pair_valid_q) begin
        below_q[pair_index_q] <= end_top_q || high_below_q || (high_equal_q && low_below_q);
      end

      unique case (state_q)
        CK_IDLE: begin
          if (start_i) state_q <= CK_DECODE;
        end

        CK_DECODE: begin
          reserved_part_q[0] <= (desc_q.flags[7:2] != '0) || (desc_q.reserved0 != '0);
          reserved_part_q[1] <= desc_q.reserved1[63:0] != '0;
          reserved_part_q[2] <= desc_q.reserved1[127:64] != '0;
          reserved_part_q[3] <= desc_q.reserved1[191:128] != '0;
          n_bad_q <= (desc_q.log_size == '0) || (desc_q.log_size > 8'(LOG_MAX));
          batch_zero_q <= desc_q.batch == '0;
          batch_less_q <= desc_q.batch - 1'b1;
          six_step_q <= desc_q.log_size > 8'(SUB_LOG_MAX);
          for (int a = 0; a < ARRAYS; a++) misaligned_q[a] <= base[a][ALIGN_BITS-1:0] != '0;
          count_q <= desc_q.batch[gv_ntt_pkg::COUNT_BITS-1:0] << desc_q.log_size[LOG_BITS-1:0];
          state_q <= CK_SIZE;
        end

        CK_SIZE: begin
          reserved_bad_q <= |reserved_part_q;
          size_bad_q <= n_bad_q || batch_zero_q || ((batch_less_q & size_mask) != '0);
          state_q <= CK_END;
        end

        CK_END: begin
          state_q <= CK_SPACE;
        end

        // An array may end exactly at 2^64.
        CK_SPACE: begin
          for (int a = 0; a < ARRAYS; a++) begin
            space_q[a] <= end_q[a][AXI_ADDR_BITS] && (end_q[a][AXI_ADDR_BITS-1:0] != '0);
          end
          pair_q  <= '0;
          state_q <= CK_OVERLAP;
        end

        CK_OVERLAP: begin
          space_bad_q <= |space_q;
          if (pair_q == PAIR_BITS'(PAIRS - 1)) begin
            chunk_q <= '0;
            shift_below_q <= 1'b0;
            shift_inv_below_q <= 1'b0;
            state_q <= CK_SHIFT;
          end else begin
            pair_q <= pair_q + 1'b1;
          end
        end

        // Chunks go from the low end, so an equal chunk keeps the verdict of
        // the chunks below it.
        CK_SHIFT: begin
          shift_below_q <= (shift_chunk < p_chunk) || ((shift_chunk == p_chunk) && shift_below_q);
          shift_inv_below_q <= (shift_inv_chunk < p_chunk) ||
              ((shift_inv_chunk == p_chunk) && shift_inv_below_q);
          chunk_q <= chunk_q + 1'b1;
          if (chunk_q == CHUNK_IDX_BITS'(SHIFT_CHUNKS - 1)) state_q <= CK_DECIDE;
        end

        CK_DECIDE: begin
          if (reserved_bad_q) reason_q <= NRSN_DESC_RSVD;
          else if (size_bad_q) reason_q <= NRSN_DESC_SIZE;
          else if (misaligned_q != '0) reason_q <= NRSN_DESC_ALIGN;
          else if (space_bad_q) reason_q <= NRSN_DESC_SPACE;
          else if ((below_q[0] && below_q[1]) || (below_q[2] && below_q[3]) ||
                   (six_step_q && below_q[4] && below_q[5]))
            reason_q <= NRSN_DESC_OVERLAP;
          else if (desc_q.flags[FLAG_COSET] && !(shift_below_q && shift_inv_below_q))
            reason_q <= NRSN_DESC_SHIFT;
          else reason_q <= NRSN_NONE;
          done_q  <= 1'b1;
          state_q <= CK_IDLE;
        end

        default: state_q <= CK_IDLE;
      endcase
    end
  end

  // END ADDRESS REGISTERS
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < ARRAYS; a++) begin
      if (state_q == CK_SIZE) begin
        end_low_q[a] <= {1'b0, base[a][CHUNK_BITS-1:0]} + {1'b0, length_low};
      end
      if (state_q == CK_END) begin
        end_q[a] <= {
          end_high(base[a][AXI_ADDR_BITS-1:CHUNK_BITS], end_low_q[a][CHUNK_BITS]),
          end_low_q[a][CHUNK_BITS-1:0]
        };
      end
    end
  end

  // OUTPUTS
  assign busy_o = (state_q != CK_IDLE);
  assign done_o = done_q;
  assign reason_o = reason_q;

  assign src_o = desc_q.src;
  assign dst_o = desc_q.dst;
  assign scratch_o = desc_q.scratch;
  assign log_n_o = desc_q.log_size[LOG_BITS-1:0];
  assign inverse_o = desc_q.flags[FLAG_INVERSE];
  assign coset_o = desc_q.flags[FLAG_COSET];
  assign six_step_o = six_step_q;
  assign count_o = count_q;
  assign tag_o = desc_q.tag;
  assign shift_o = desc_q.shift[FIELD_BITS-1:0];
  assign shift_inv_o = desc_q.shift_inv[FIELD_BITS-1:0];

  // UNUSED BITS
  logic unused_bits;
  assign unused_bits = ^{desc_q.log_size[7:LOG_BITS], desc_q.batch[31:gv_ntt_pkg::COUNT_BITS]};

  // ASSERTIONS
  `GV_ASSERT(start_when_idle, start_i |-> (state_q == CK_IDLE))
  `GV_ASSERT(no_capture_in_check, capture_i |-> (state_q == CK_IDLE))
  `GV_ASSERT(done_from_decide, done_q |-> $past(state_q == CK_DECIDE))
  logic taken;
  assign taken = done_q && (reason_q == NRSN_NONE);

  `GV_ASSERT(taken_size, taken |-> ((log_n_o != '0) && (log_n_o <= LOG_BITS'(LOG_MAX))))
  `GV_ASSERT(taken_count, taken |-> ((count_o != '0) && (count_o <= (1 << LOG_MAX))))
  `GV_ASSERT(taken_aligned, taken |-> ((misaligned_q == '0) && (src_o[ALIGN_BITS-1:0] == '0)))
  `GV_ASSERT(taken_distinct, taken |-> ((src_o != dst_o) && (src_o != scratch_o)))
  `GV_ASSERT(taken_scratch_apart, (taken && six_step_o) |-> (dst_o != scratch_o))
  `GV_ASSERT(taken_shift_below_p,
             (taken && coset_o) |-> ((desc_q.shift < P) && (desc_q.shift_inv < P)))
  `GV_ASSERT_KNOWN(state_known, state_q)

endmodule
