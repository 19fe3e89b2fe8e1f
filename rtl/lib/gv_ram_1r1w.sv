// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
module gv_ram_1r1w #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [ADDR_BITS-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // MACRO CHOICE
  // The layout build (GV_ASAP7_MACROS) puts arrays of more than
  // FLOP_LIMIT_BITS bits into fakeregfile tiles, taking the kind with the
  // smallest footprint, halo included.
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int MACRO_KINDS = 3;
  localparam int MACRO_HALO_NM = 2000;

`ifdef GV_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  function automatic int macro_depth(input int kind);
    case (kind)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  // Outline of each kind in nm, x then y
  function automatic int macro_size_x(input int kind);
    case (kind)
      0: return 6080;
      default: return 8360;
    endcase
  endfunction

  function automatic int macro_size_y(input int kind);
    case (kind)
      0: return 16800;
      1: return 28000;
      default: return 33600;
    endcase
  endfunction

  function automatic longint tiling_cost(input int kind);
    int tiles;
    int outline_x;
    int outline_y;
    tiles = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
    outline_x = macro_size_x(kind) + 2 * MACRO_HALO_NM;
    outline_y = macro_size_y(kind) + 2 * MACRO_HALO_NM;
    return longint'(tiles) * longint'(outline_x) * longint'(outline_y);
  endfunction

  function automatic int best_kind();
    int best;
    best = 0;
    for (int kind = 1; kind < MACRO_KINDS; kind++) begin
      if (tiling_cost(kind) < tiling_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = MACRO_BUILD && (WIDTH * DEPTH > FLOP_LIMIT_BITS);

  // BEHAVIORAL ARRAY
  // Where tiles hold the words this array is left unused.
  // The array has a row for every address, so no read index passes its end.
  // Rows from DEPTH up are never written, and synthesis drops them.
  localparam int ROWS = 1 << ADDR_BITS;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */

  if (!USE_MACROS) begin : g_array
    always_ff @(posedge clk_i) begin
      if (we_i && (int'(waddr_i) < DEPTH)) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end
  end else begin : g_macro
    localparam int KIND = best_kind();
    localparam int MACRO_DEPTH = macro_depth(KIND);
    localparam int MACRO_WIDTH = macro_width(KIND);
    localparam int ROW_BITS = $clog2(MACRO_DEPTH);
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int WIDE_BITS = COLUMNS * MACRO_WIDTH;
    localparam int SELECTS = 1 << BANK_BITS;
    localparam logic [MACRO_WIDTH-1:0] FULL_MASK = '1;

    logic [ROW_BITS-1:0] write_row, read_row;
    logic [BANK_BITS-1:0] write_bank, read_bank;
    logic [BANK_BITS-1:0] read_bank_q;  // bank of the last read
    logic [WIDE_BITS-1:0] wdata_wide;
    logic [SELECTS-1:0][WIDE_BITS-1:0] rdata_bank;

    assign write_row  = ROW_BITS'(waddr_i);
    assign read_row   = ROW_BITS'(raddr_i);
    assign write_bank = BANK_BITS'(waddr_i >> ROW_BITS);
    assign read_bank  = BANK_BITS'(raddr_i >> ROW_BITS);
    assign wdata_wide = WIDE_BITS'(wdata_i);

    // The tiles hold their output between reads, so the bank of the last
    // read keeps rdata_o stable exactly as the array does.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign rdata_o = rdata_bank[read_bank_q][WIDTH-1:0];

    // Select codes past the last bank read zero, so the mux has no index
    // past its end.
    for (genvar b = BANKS; b < SELECTS; b++) begin : g_spare
      assign rdata_bank[b] = '0;
    end

    // TILES
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic write_select, read_select;

      assign write_select = we_i && (write_bank == BANK_BITS'(b));
      assign read_select  = re_i && (read_bank == BANK_BITS'(b));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_bank[b][c*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        case (KIND)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_select),
                .waddr_in (write_row),
                .wdata_in (wdata),
                .wmask_in (FULL_MASK),
                .rclk     (clk_i),
                .ren_in   (read_select),
                .raddr_in (read_row),
                .rdata_out(rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_select),
                .waddr_in (write_row),
                .wdata_in (wdata),
                .wmask_in (FULL_MASK),
                .rclk     (clk_i),
                .ren_in   (read_select),
                .raddr_in (read_row),
                .rdata_out(rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (write_select),
                .waddr_in (write_row),
                .wdata_in (wdata),
                .wmask_in (FULL_MASK),
                .rclk     (clk_i),
                .ren_in   (read_select),
                .raddr_in (read_row),
                .rdata_out(rdata)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // A read of the address written in the same cycle is not defined for the
  // macros, so callers forward the write data themselves.
  always_ff @(posedge clk_i) begin
    if (re_i && we_i && !$isunknown({raddr_i, waddr_i})) begin
      assert (raddr_i != waddr_i)
      else $error("%m: read and write of address %0d in one cycle", raddr_i);
    end
    if (we_i && !$isunknown(waddr_i)) begin
      assert (int'(waddr_i) < DEPTH)
      else $error("%m: write address %0d out of range", waddr_i);
    end
    if (re_i && !$isunknown(raddr_i)) begin
      assert (int'(raddr_i) < DEPTH)
      else $error("%m: read address %0d out of range", raddr_i);
    end
  end
`endif

endmodule
