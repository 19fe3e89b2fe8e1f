// Single-port RAM wrapper with one-cycle read latency.
module gv_ram_1rw #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256,
    localparam int ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [ADDR_BITS-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // MACRO CHOICE
  // The layout build (GV_ASAP7_MACROS) puts arrays of more than
  // FLOP_LIMIT_BITS bits into fakeram7 tiles. The kind with the smallest
  // footprint, halo included, is taken, so that a wide shallow array does not
  // turn into hundreds of small macros.
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int MACRO_KINDS = 9;
  localparam int MACRO_HALO_NM = 2000;

`ifdef GV_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif

  function automatic int macro_depth(input int kind);
    case (kind)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // Outline of each kind in nm, x then y
  function automatic int macro_size_x(input int kind);
    case (kind)
      0: return 5510;
      1: return 13110;
      2: return 14630;
      3: return 33250;
      4: return 16720;
      5: return 8360;
      6: return 8930;
      7: return 33250;
      default: return 20330;
    endcase
  endfunction

  function automatic int macro_size_y(input int kind);
    case (kind)
      0: return 11200;
      1, 2: return 6000;
      3: return 46800;
      4: return 21600;
      5, 6: return 42000;
      7: return 84000;
      default: return 166600;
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
  // The testbench reaches every word through mem, so it stays at this level.
  // Where tiles hold the words this array is left unused.
  // The array has a row for every address, so no read index passes its end.
  // Rows from DEPTH up are never written, and synthesis drops them.
  localparam int ROWS = 1 << ADDR_BITS;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem[ROWS];
  /* verilator lint_on UNUSEDSIGNAL */

  if (!USE_MACROS) begin : g_array
    always_ff @(posedge clk_i) begin
      if (req_i && we_i && (int'(addr_i) < DEPTH)) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_o <= mem[addr_i];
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

    logic [ROW_BITS-1:0] row;
    logic [BANK_BITS-1:0] bank;
    logic [BANK_BITS-1:0] read_bank_q;  // bank of the last read
    logic [WIDE_BITS-1:0] wdata_wide;
    logic [SELECTS-1:0][WIDE_BITS-1:0] rdata_bank;

    assign row = ROW_BITS'(addr_i);
    assign bank = BANK_BITS'(addr_i >> ROW_BITS);
    assign wdata_wide = WIDE_BITS'(wdata_i);

    // The tiles hold their output between reads, so the bank of the last
    // read keeps rdata_o stable exactly as the array does.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_bank_q <= bank;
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
      logic select;

      assign select = req_i && (bank == BANK_BITS'(b));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_bank[b][c*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        case (KIND)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(row),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  always_ff @(posedge clk_i) begin
    if (req_i && !$isunknown(addr_i)) begin
      assert (int'(addr_i) < DEPTH)
      else $error("%m: address %0d out of range", addr_i);
    end
  end
`endif

endmodule
