// Tile transposer of the transpose passes, rows in and columns out.
module gv_ntt_xpose
  import gv_ntt_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12,
    parameter int TILE_LOG    = $clog2(TILE_SIDE)  // largest tile side, log2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  pass_cfg_t                  cfg_i,
    input  logic                       flush_i,
    output logic                       idle_o,
    input  logic                       in_valid_i,
    input  logic                       in_empty_i,
    input  logic      [FIELD_BITS-1:0] in_data_i,
    output logic                       out_valid_o,
    output logic                       out_empty_o,
    output logic      [FIELD_BITS-1:0] out_data_o,
    output logic                       done_o,
    output pass_err_t                  err_o,
    output logic                       ecc_corrected_o
);

  `include "gv_assert.svh"

  localparam int LOG_MAX = log_max(SUB_LOG_MAX);
  localparam int ELEM_COUNT_BITS = LOG_MAX + 1;
  localparam int TILE_ADDR_BITS = 2 * TILE_LOG;
  localparam int SIDE_LOG_BITS = $clog2(TILE_LOG + 1);
  localparam int RAM_DEPTH = 2 << TILE_ADDR_BITS;  // two tiles
  localparam int RAM_LATENCY = 3;
  localparam int SUM_CHUNK_BITS = 32;
  localparam int SUM_CHUNKS = (FIELD_BITS + SUM_CHUNK_BITS - 1) / SUM_CHUNK_BITS;

  typedef logic [TILE_ADDR_BITS-1:0] tile_addr_t;
  typedef logic [ELEM_COUNT_BITS-1:0] elem_count_t;

  logic clear;  // end of the pass or start of the next

  assign clear = flush_i || start_i;

  // TILE SHAPE
  // A tile has 2^row_log rows of 2^col_log elements, each side the matrix
  // side capped at 2^TILE_LOG.
  logic [SIDE_LOG_BITS-1:0] row_log_q, col_log_q;
  tile_addr_t row_last, col_last, tile_last;
  tile_addr_t  col_step;  // tile width
  elem_count_t total_q;  // elements in the pass

  function automatic logic [SIDE_LOG_BITS-1:0] side_log(input logic [LOG_BITS-1:0] matrix_log);
    return (int'(matrix_log) > TILE_LOG) ? SIDE_LOG_BITS'(TILE_LOG) : SIDE_LOG_BITS'(matrix_log);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_log_q <= '0;
      col_log_q <= '0;
      total_q   <= '0;
    end else if (start_i) begin
      row_log_q <= side_log(cfg_i.log_x);
      col_log_q <= side_log(cfg_i.log_y);
      total_q   <= elem_count_t'(cfg_i.count);
    end
  end

  assign row_last  = tile_addr_t'((1 << row_log_q) - 1);
  assign col_last  = tile_addr_t'((1 << col_log_q) - 1);
  assign tile_last = tile_addr_t'((1 << (int'(row_log_q) + int'(col_log_q))) - 1);
  assign col_step  = tile_addr_t'(1 << col_log_q);

  // INPUT REGISTER
  logic in_valid_q, in_empty_q;
  logic [FIELD_BITS-1:0] in_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_empty_q <= 1'b1;
    end else begin
      in_valid_q <= in_valid_i && !clear;
      in_empty_q <= in_empty_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && !in_empty_i) in_data_q <= in_data_i;
  end

  // TILE COUNTERS
  // Slot s of a tile writes tile buffer tile_q at row-major address s and
  // reads the other buffer, which holds the tile before, at the address of
  // the s-th element in column order. A buffer flag says whether its tile
  // is made of elements or of empty slots.
  logic tile_q;
  tile_addr_t write_addr_q;
  tile_addr_t read_row_q, read_col_q, read_addr_q;
  logic [1:0] full_q;
  logic slot_element, read_element, tile_end;

  assign slot_element = in_valid_q && !in_empty_q;
  assign read_element = in_valid_q && full_q[!tile_q];
  assign tile_end = (write_addr_q == tile_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= 1'b0;
      write_addr_q <= '0;
      read_row_q <= '0;
      read_col_q <= '0;
      read_addr_q <= '0;
      full_q <= '0;
    end else if (clear) begin
      tile_q <= 1'b0;
      write_addr_q <= '0;
      read_row_q <= '0;
      read_col_q <= '0;
      read_addr_q <= '0;
      full_q <= '0;
    end else if (in_valid_q) begin
      if (write_addr_q == '0) full_q[tile_q] <= !in_empty_q;

      if (tile_end) begin
        tile_q <= !tile_q;
        write_addr_q <= '0;
      end else begin
        write_addr_q <= write_addr_q + 1'b1;
      end

      if (read_row_q == row_last) begin
        read_row_q <= '0;
        if (read_col_q == col_last) begin
          read_col_q  <= '0;
          read_addr_q <= '0;
        end else begin
          read_col_q  <= read_col_q + 1'b1;
          read_addr_q <= read_col_q + 1'b1;
        end
      end else begin
        read_row_q  <= read_row_q + 1'b1;
        read_addr_q <= read_addr_q + col_step;
      end
    end
  end

  // TILE BUFFERS
  logic ram_rvalid, ram_corrected, ram_lost;
  logic [FIELD_BITS-1:0] ram_rdata;

  gv_ecc_ram #(
      .DATA_BITS(FIELD_BITS),
      .DEPTH    (RAM_DEPTH)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .we_i           (slot_element),
      .waddr_i        ({tile_q, write_addr_q}),
      .wdata_i        (in_data_q),
      .re_i           (read_element),
      .raddr_i        ({!tile_q, read_addr_q}),
      .rvalid_o       (ram_rvalid),
      .rdata_o        (ram_rdata),
      .corrected_o    (ram_corrected),
      .uncorrectable_o(ram_lost)
  );

  // READ PIPELINE
  // The slot tags follow the RAM reads and are dropped at a flush. The read
  // history is not flushed, because the RAM finishes its reads regardless.
  logic [RAM_LATENCY-1:0] tag_valid_q, tag_element_q, read_history_q;
  logic tag_valid, tag_element;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_element_q <= '0;
      read_history_q <= '0;
    end else begin
      read_history_q <= {read_history_q[RAM_LATENCY-2:0], read_element};
      if (clear) begin
        tag_valid_q   <= '0;
        tag_element_q <= '0;
      end else begin
        tag_valid_q   <= {tag_valid_q[RAM_LATENCY-2:0], in_valid_q};
        tag_element_q <= {tag_element_q[RAM_LATENCY-2:0], read_element};
      end
    end
  end

  assign tag_valid   = tag_valid_q[RAM_LATENCY-1];
  assign tag_element = tag_element_q[RAM_LATENCY-1];

  // OUTPUT REGISTER
  logic out_valid_q, out_empty_q;
  logic [FIELD_BITS-1:0] out_data_q;
  logic ecc_lost_q, ecc_corrected_q;
  logic out_element;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_empty_q <= 1'b1;
      ecc_lost_q <= 1'b0;
      ecc_corrected_q <= 1'b0;
    end else begin
      out_valid_q <= tag_valid && !clear;
      out_empty_q <= !tag_element;
      ecc_lost_q <= tag_element && ram_lost && !clear;
      ecc_corrected_q <= tag_element && ram_corrected && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_element) out_data_q <= ram_rdata;
  end

  assign out_element = out_valid_q && !out_empty_q;

  // ELEMENT SUMS
  // Both sums are kept in 32-bit chunks with the carry out of each chunk
  // registered into the next, so no carry runs over the full width in one
  // cycle. The carry out of the top chunk is dropped (mod 2^FIELD_BITS).
  logic [1:0][FIELD_BITS-1:0] addend;
  logic [1:0][FIELD_BITS-1:0] sum_q;
  logic [1:0][SUM_CHUNKS-1:0] carry_q;  // carry into each chunk
  logic [SUM_CHUNKS-1:0] chunk_equal;

  assign addend[0] = slot_element ? in_data_q : '0;
  assign addend[1] = out_element ? out_data_q : '0;

  for (genvar side = 0; side < 2; side++) begin : g_sum
    assign carry_q[side][0] = 1'b0;

    for (genvar chunk = 0; chunk < SUM_CHUNKS; chunk++) begin : g_chunk
      localparam int LOW = chunk * SUM_CHUNK_BITS;
      localparam int WIDTH = (FIELD_BITS - LOW < SUM_CHUNK_BITS) ? FIELD_BITS - LOW : SUM_CHUNK_BITS;

      logic [WIDTH:0] total;

      assign total = {1'b0, sum_q[side][LOW+:WIDTH]} + {1'b0, addend[side][LOW+:WIDTH]} +
          (WIDTH + 1)'(carry_q[side][chunk]);

      always_ff @(posedge clk_i) begin
        if (clear) begin
          sum_q[side][LOW+:WIDTH] <= '0;
        end else begin
          sum_q[side][LOW+:WIDTH] <= total[WIDTH-1:0];
        end
      end

      if (chunk + 1 < SUM_CHUNKS) begin : g_carry
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            carry_q[side][chunk+1] <= 1'b0;
          end else if (clear) begin
            carry_q[side][chunk+1] <= 1'b0;
          end else begin
            carry_q[side][chunk+1] <= total[WIDTH];
          end
        end
      end else begin : g_top
        logic unused_carry;
        assign unused_carry = total[WIDTH];
      end

      if (side == 0) begin : g_equal
        assign chunk_equal[chunk] = (sum_q[0][LOW+:WIDTH] == sum_q[1][LOW+:WIDTH]);
      end
    end
  end

  // PASS END
  // Once every element has left and no carry is left in either sum, the
  // chunks are compared in one cycle and the result is taken in the next.
  typedef enum logic [1:0] {
    SUM_WAIT,
    SUM_COMPARE,
    SUM_DONE
  } sum_state_e;

  sum_state_e sum_state_q;
  logic active_q, all_out_q;
  elem_count_t out_count_q;
  logic [SUM_CHUNKS-1:0] chunk_equal_q;
  logic done_q, sum_error_q;
  logic carries_left;

  assign carries_left = |carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      out_count_q <= '0;
      all_out_q <= 1'b0;
      sum_state_q <= SUM_WAIT;
      chunk_equal_q <= '0;
      done_q <= 1'b0;
      sum_error_q <= 1'b0;
    end else if (clear) begin
      active_q <= start_i;
      out_count_q <= '0;
      all_out_q <= 1'b0;
      sum_state_q <= SUM_WAIT;
      done_q <= 1'b0;
      sum_error_q <= 1'b0;
    end else begin
      sum_error_q <= 1'b0;
      if (out_element) out_count_q <= out_count_q + 1'b1;
      all_out_q <= active_q && (out_count_q == total_q);

      case (sum_state_q)
        SUM_WAIT: begin
          if (all_out_q && !carries_left) begin
            chunk_equal_q <= chunk_equal;
            sum_state_q   <= SUM_COMPARE;
          end
        end
        SUM_COMPARE: begin
          done_q <= 1'b1;
          sum_error_q <= !(&chunk_equal_q);
          sum_state_q <= SUM_DONE;
        end
        default: ;
      endcase
    end
  end

  // IDLE
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !in_valid_q && !(|tag_valid_q) && !out_valid_q && !(|read_history_q) &&
          (full_q == '0) && !tile_q && (write_addr_q == '0) && (read_addr_q == '0) &&
          (out_count_q == '0);
    end
  end

  // OUTPUTS
  assign idle_o = idle_q;
  assign out_valid_o = out_valid_q;
  assign out_empty_o = out_empty_q;
  assign out_data_o = out_data_q;
  assign done_o = done_q;
  assign ecc_corrected_o = ecc_corrected_q;

  always_comb begin
    err_o = '0;
    err_o.ecc = ecc_lost_q;
    err_o.sum = sum_error_q;
  end

  // UNUSED INPUTS
  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.id,
    cfg_i.first,
    cfg_i.transpose,
    cfg_i.src,
    cfg_i.dst,
    cfg_i.log_n,
    cfg_i.log_m,
    cfg_i.inverse,
    cfg_i.weight_region,
    cfg_i.base,
    cfg_i.scale_output,
    cfg_i.exp_mode,
    cfg_i.exp_shift,
    cfg_i.w_shift,
    cfg_i.w_negate
  };

  if (COUNT_BITS > ELEM_COUNT_BITS) begin : g_count_top
    logic unused_count;
    assign unused_count = ^cfg_i.count[COUNT_BITS-1:ELEM_COUNT_BITS];
  end

  // ASSERTIONS
  `GV_ASSERT_KNOWN(xpose_start_known, start_i)
  `GV_ASSERT_KNOWN(xpose_flush_known, flush_i)
  `GV_ASSERT_KNOWN(xpose_in_known, {in_valid_i, in_valid_i && in_empty_i})
  `GV_ASSERT_KNOWN(xpose_out_known, {out_valid_o, out_valid_o && out_empty_o})
  `GV_ASSERT(
      xpose_cfg_sides,
      start_i |-> ((int'(cfg_i.log_x) + int'(cfg_i.log_y) <= LOG_MAX) && (cfg_i.count <= COUNT_BITS'(1 << LOG_MAX))))
  // A tile of one element would be read in the cycle after its write.
  `GV_ASSERT(xpose_tile_size, in_valid_q |-> (tile_last != '0))
  `GV_ASSERT(xpose_whole_tiles,
             (in_valid_q && (write_addr_q != '0)) |-> (in_empty_q == !full_q[tile_q]))
  `GV_ASSERT(xpose_read_data, tag_element |-> ram_rvalid)
  `GV_ASSERT(xpose_out_count, out_element |-> (active_q && (out_count_q < total_q)))
  `GV_ASSERT(xpose_done_held, (done_q && !clear) |=> done_q)
  `GV_COVER(xpose_tile_change, in_valid_q && tile_end && slot_element)
  `GV_COVER(xpose_sum_error, sum_error_q)
  `GV_COVER(xpose_word_corrected, ram_corrected)
  `GV_COVER(xpose_word_lost, ram_lost)

endmodule
