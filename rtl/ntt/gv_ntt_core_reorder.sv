// In-place bit-reversal reorder that returns each row of the stages in natural order.
module gv_ntt_core_reorder
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS  = 255,
    parameter  int SUB_LOG_MAX = 12,
    localparam int M_MAX       = 1 << SUB_LOG_MAX
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                clear_i,  // pass start or flush
    input logic                flush_i,
    input logic [LOG_BITS-1:0] log_m_i,  // held through the pass

    input  logic                  in_valid_i,
    input  logic                  in_empty_i,
    input  logic [FIELD_BITS-1:0] in_data_i,
    output logic                  out_valid_o,
    output logic                  out_empty_o,
    output logic [FIELD_BITS-1:0] out_data_o,

    output logic busy_o,
    output logic ecc_corrected_o,
    output logic ecc_lost_o
);

  `include "gv_assert.svh"

  localparam int RAM_LATENCY = 3;
  localparam int OUT_CYCLE = RAM_LATENCY + 1;

  typedef logic [SUB_LOG_MAX-1:0] addr_t;

  function automatic addr_t reverse(input addr_t value);
    addr_t result;
    for (int b = 0; b < SUB_LOG_MAX; b++) result[b] = value[SUB_LOG_MAX-1-b];
    return result;
  endfunction

  // ROW POSITION
  // The stages hand over row r from slot r * M + M - 1 of the pass, so the
  // first M - 1 slots form a short row of fill and the position starts at 1.
  // Reads start with the second whole row, once the first one is stored.
  localparam int ROW_STATES = 2;

  addr_t row_mask;
  logic [$clog2(SUB_LOG_MAX + 1)-1:0] reverse_shift;
  addr_t position_q;
  logic reversed_q;  // this row uses bit-reversed addresses
  logic [$clog2(ROW_STATES + 1)-1:0] rows_q;  // rows ended since the clear, saturating
  logic row_empty_q;  // some slot of this row is empty
  logic last_empty_q;  // some slot of the previous row was empty
  logic take, row_end, primed;
  addr_t in_addr;

  assign row_mask = addr_t'((1 << log_m_i) - 1);
  assign reverse_shift = ($clog2(SUB_LOG_MAX + 1))'(SUB_LOG_MAX - int'(log_m_i));
  assign take = in_valid_i && !flush_i;
  assign row_end = (position_q == row_mask);
  assign primed = (int'(rows_q) == ROW_STATES);
  assign in_addr = reversed_q ? (reverse(position_q) >> reverse_shift) : position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= addr_t'(1);
      reversed_q <= 1'b0;
      rows_q <= '0;
      row_empty_q <= 1'b0;
      last_empty_q <= 1'b0;
    end else if (clear_i) begin
      position_q <= addr_t'(1);
      reversed_q <= 1'b0;
      rows_q <= '0;
      row_empty_q <= 1'b0;
      last_empty_q <= 1'b0;
    end else if (take) begin
      if (row_end) begin
        position_q   <= '0;
        reversed_q   <= !reversed_q;
        row_empty_q  <= 1'b0;
        last_empty_q <= row_empty_q || in_empty_i;
        if (!primed) rows_q <= rows_q + 1'b1;
      end else begin
        position_q  <= position_q + 1'b1;
        row_empty_q <= row_empty_q || in_empty_i;
      end
    end
  end

  // SLOT PIPELINE
  logic [OUT_CYCLE-1:0] valid_q;
  logic [OUT_CYCLE-1:0] primed_q;
  logic [OUT_CYCLE-1:0] empty_q;
  addr_t addr_q;
  logic [FIELD_BITS-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[OUT_CYCLE-2:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    primed_q <= {primed_q[OUT_CYCLE-2:0], primed};
    empty_q  <= {empty_q[OUT_CYCLE-2:0], !primed || last_empty_q};
    addr_q   <= in_addr;
    data_q   <= in_data_i;
  end

  // BUFFER
  // Every slot reads its address and then writes its own element there.
  // The element of position k of a row stays until the next row reaches the
  // same address, at least M / 2 + 1 slots later.
  logic buffer_re, buffer_we;
  logic buffer_rvalid, buffer_corrected, buffer_lost;
  logic [FIELD_BITS-1:0] buffer_word;

  assign buffer_re = valid_q[0] && primed_q[0];
  assign buffer_we = valid_q[0];

  gv_ecc_ram #(
      .DATA_BITS(FIELD_BITS),
      .DEPTH    (M_MAX)
  ) u_ram_reorder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .we_i           (buffer_we),
      .waddr_i        (addr_q),
      .wdata_i        (data_q),
      .re_i           (buffer_re),
      .raddr_i        (addr_q),
      .rvalid_o       (buffer_rvalid),
      .rdata_o        (buffer_word),
      .corrected_o    (buffer_corrected),
      .uncorrectable_o(buffer_lost)
  );

  // OUTPUT
  logic out_valid_q, out_empty_q;
  logic [FIELD_BITS-1:0] out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q[OUT_CYCLE-1];
    end
  end

  always_ff @(posedge clk_i) begin
    out_empty_q <= empty_q[OUT_CYCLE-1];
    out_data_q  <= (primed_q[OUT_CYCLE-1] && !buffer_lost) ? buffer_word : '0;
  end

  assign out_valid_o = out_valid_q;
  assign out_empty_o = out_empty_q;
  assign out_data_o = out_data_q;

  assign busy_o = (|valid_q) || out_valid_q;
  assign ecc_corrected_o = valid_q[OUT_CYCLE-1] && buffer_corrected;
  assign ecc_lost_o = valid_q[OUT_CYCLE-1] && buffer_lost;

  logic unused_rvalid;
  assign unused_rvalid = buffer_rvalid;

  // ASSERTIONS
  `GV_ASSERT_KNOWN(reorder_valid_known, {valid_q, out_valid_q})
  `GV_ASSERT(reorder_size, take |-> ((log_m_i >= 1) && (int'(log_m_i) <= SUB_LOG_MAX)))
  `GV_ASSERT(reorder_read_rvalid, valid_q[OUT_CYCLE-1] && primed_q[OUT_CYCLE-1] |-> buffer_rvalid)
  `GV_COVER(reorder_word_corrected, buffer_corrected)
  `GV_COVER(reorder_word_lost, buffer_lost)

`ifdef GV_ASSERT_ON
  // SHADOW OF THE BUFFER
  // The word read at position k of row r must be the element that arrived
  // at position reverse(k) of row r - 1, landed at least two cycles earlier.
  int unsigned row_number_q;  // row of the slot at the input, fill row 0
  int unsigned read_row_q;
  addr_t read_position_q;
  int unsigned writer_row_q[M_MAX];
  addr_t writer_position_q[M_MAX];
  longint written_at_q[M_MAX];
  logic [M_MAX-1:0] written_q;
  longint cycle_q;
  logic read_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      row_number_q <= 0;
      written_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (clear_i) begin
        row_number_q <= 0;
        written_q <= '0;
      end else begin
        if (take && row_end) row_number_q <= row_number_q + 1;
        if (buffer_we) written_q[addr_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_row_q <= row_number_q;
    read_position_q <= position_q;
    if (buffer_we) begin
      writer_row_q[addr_q] <= read_row_q;
      writer_position_q[addr_q] <= read_position_q;
      written_at_q[addr_q] <= cycle_q;
    end
  end

  assign read_ok = !buffer_re || (written_q[addr_q] && (writer_row_q[addr_q] + 1 == read_row_q) &&
      ((reverse(
      writer_position_q[addr_q]
  ) >> reverse_shift) == read_position_q) && (written_at_q[addr_q] + 2 <= cycle_q));

  `GV_ASSERT(reorder_hazard, read_ok)
  `GV_ASSERT(reorder_address_range, valid_q[0] |-> ((addr_q & ~row_mask) == '0))
`endif

endmodule
