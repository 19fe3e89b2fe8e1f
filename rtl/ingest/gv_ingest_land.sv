// Landing storage for scalar and point beats, one slot per element, with word parity.
module gv_ingest_land
  import gv_pkg::*;
#(
    parameter int POINT_BEATS = 3,
    parameter int SLOTS = 96,
    localparam int LAND_COUNT_BITS = $clog2(SLOTS + 1),
    localparam int GROUP_BITS = $clog2(GROUP_ELEMS + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     reserve_valid_i,
    input  logic     [               GROUP_BITS-1:0] reserve_count_i,
    output logic     [          LAND_COUNT_BITS-1:0] free_slots_o,
    input  logic                                     beat_valid_i,
    input  rd_beat_t                                 beat_i,
    output logic                                     available_o,
    input  logic                                     read_i,
    output logic     [POINT_BEATS*AXI_DATA_BITS-1:0] point_o,
    output logic     [            AXI_DATA_BITS-1:0] scalar_o,
    output logic                                     bus_error_o,
    output logic                                     parity_error_o,
    output logic                                     empty_o
);

  `include "gv_assert.svh"

  localparam int SLOT_ADDR_BITS = $clog2(SLOTS);
  localparam int BANK_BITS = (POINT_BEATS > 1) ? $clog2(POINT_BEATS) : 1;
  localparam int BANKS = 1 + POINT_BEATS;  // scalar bank first
  localparam int PARITY_WORD_BITS = 64;
  localparam int PARITY_BITS = AXI_DATA_BITS / PARITY_WORD_BITS;

  typedef logic [SLOT_ADDR_BITS-1:0] slot_t;
  typedef logic [LAND_COUNT_BITS-1:0] count_t;

  // Side word of each stored beat. The bus error flag is folded into the
  // parity of word 0, so a flipped flag reads as a parity error and never as
  // a bus error.
  typedef struct packed {
    logic                   bus_error;
    logic [PARITY_BITS-1:0] parity;
  } side_t;

  function automatic slot_t next_slot(input slot_t slot);
    return (slot == slot_t'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [PARITY_BITS-1:0] word_parity(input logic [AXI_DATA_BITS-1:0] data,
                                                         input logic bus_error);
    logic [PARITY_BITS-1:0] parity;
    for (int word = 0; word < PARITY_BITS; word++) begin
      parity[word] = ^data[word*PARITY_WORD_BITS+:PARITY_WORD_BITS];
    end
    parity[0] = parity[0] ^ bus_error;
    return parity;
  endfunction

  // OCCUPANCY
  // Slots are reserved a group at a time when its scalar burst is issued
  // and freed one element at a time as elements are read out.
  count_t reserved_q;
  count_t scalar_landed_q;  // slots whose scalar beat is in, not yet read
  count_t point_landed_q;  // slots whose point beats are all in, not yet read
  slot_t scalar_slot_q, point_slot_q, read_slot_q;
  logic [BANK_BITS-1:0] point_bank_q;

  logic beat_error, scalar_write, point_write, point_done;

  assign beat_error   = beat_i.resp inside {RESP_SLVERR, RESP_DECERR};
  assign scalar_write = beat_valid_i && !flush_i && (beat_i.id == ID_SCALAR);
  assign point_write  = beat_valid_i && !flush_i && (beat_i.id == ID_POINT);
  assign point_done   = point_write && (point_bank_q == BANK_BITS'(POINT_BEATS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      scalar_landed_q <= '0;
      point_landed_q <= '0;
      scalar_slot_q <= '0;
      point_slot_q <= '0;
      point_bank_q <= '0;
      read_slot_q <= '0;
    end else if (flush_i) begin
      reserved_q <= '0;
      scalar_landed_q <= '0;
      point_landed_q <= '0;
      scalar_slot_q <= '0;
      point_slot_q <= '0;
      point_bank_q <= '0;
      read_slot_q <= '0;
    end else begin
      reserved_q <= reserved_q + (reserve_valid_i ? count_t'(reserve_count_i) : '0) -
                    count_t'(read_i);
      scalar_landed_q <= scalar_landed_q + count_t'(scalar_write) - count_t'(read_i);
      point_landed_q <= point_landed_q + count_t'(point_done) - count_t'(read_i);

      if (scalar_write) scalar_slot_q <= next_slot(scalar_slot_q);
      if (point_write) begin
        point_bank_q <= point_done ? '0 : point_bank_q + 1'b1;
        if (point_done) point_slot_q <= next_slot(point_slot_q);
      end
      if (read_i) read_slot_q <= next_slot(read_slot_q);
    end
  end

  assign free_slots_o = count_t'(SLOTS) - reserved_q;
  assign available_o = (scalar_landed_q != '0) && (point_landed_q != '0);
  assign empty_o = (reserved_q == '0);

  // STORAGE
  // One scalar RAM and one RAM per point beat, each with one slot per
  // element. Every RAM takes at most one beat write and one element read per
  // cycle, so beats land in every cycle while a whole element is read at
  // once. The side words sit in RAMs of their own beside the data, because
  // five more bits would add a whole column of tiles to every data RAM.
  side_t write_side;
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0][AXI_DATA_BITS-1:0] read_data;
  side_t [BANKS-1:0] read_side;

  assign write_side.bus_error = beat_error;
  assign write_side.parity = word_parity(beat_i.data, beat_error);

  assign bank_write[0] = scalar_write;
  for (genvar bank = 0; bank < POINT_BEATS; bank++) begin : g_point_write
    assign bank_write[1+bank] = point_write && (point_bank_q == BANK_BITS'(bank));
  end

  gv_ram_1r1w #(
      .WIDTH(AXI_DATA_BITS),
      .DEPTH(SLOTS)
  ) u_scalar_ram (
      .clk_i  (clk_i),
      .we_i   (bank_write[0]),
      .waddr_i(scalar_slot_q),
      .wdata_i(beat_i.data),
      .re_i   (read_i),
      .raddr_i(read_slot_q),
      .rdata_o(read_data[0])
  );

  gv_ram_1r1w #(
      .WIDTH($bits(side_t)),
      .DEPTH(SLOTS)
  ) u_scalar_side_ram (
      .clk_i  (clk_i),
      .we_i   (bank_write[0]),
      .waddr_i(scalar_slot_q),
      .wdata_i(write_side),
      .re_i   (read_i),
      .raddr_i(read_slot_q),
      .rdata_o(read_side[0])
  );

  for (genvar bank = 0; bank < POINT_BEATS; bank++) begin : g_point_bank
    gv_ram_1r1w #(
        .WIDTH(AXI_DATA_BITS),
        .DEPTH(SLOTS)
    ) u_point_ram (
        .clk_i  (clk_i),
        .we_i   (bank_write[1+bank]),
        .waddr_i(point_slot_q),
        .wdata_i(beat_i.data),
        .re_i   (read_i),
        .raddr_i(read_slot_q),
        .rdata_o(read_data[1+bank])
    );

    gv_ram_1r1w #(
        .WIDTH($bits(side_t)),
        .DEPTH(SLOTS)
    ) u_point_side_ram (
        .clk_i  (clk_i),
        .we_i   (bank_write[1+bank]),
        .waddr_i(point_slot_q),
        .wdata_i(write_side),
        .re_i   (read_i),
        .raddr_i(read_slot_q),
        .rdata_o(read_side[1+bank])
    );

    assign point_o[bank*AXI_DATA_BITS+:AXI_DATA_BITS] = read_data[1+bank];
  end

  assign scalar_o = read_data[0];

  // READ CHECKS
  logic [BANKS-1:0] bank_error, bank_parity_error;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_read_check
    assign bank_error[bank] = read_side[bank].bus_error;
    assign bank_parity_error[bank] = word_parity(
        read_data[bank], read_side[bank].bus_error
    ) != read_side[bank].parity;
  end

  assign bus_error_o = |bank_error;
  assign parity_error_o = |bank_parity_error;

  logic unused_beat;
  assign unused_beat = beat_i.last;

  // ASSERTIONS
  `GV_ASSERT(land_reserved_bound, reserved_q <= count_t'(SLOTS))
  `GV_ASSERT(land_reserve_room, reserve_valid_i |-> (count_t'(reserve_count_i) <= free_slots_o))
  `GV_ASSERT(land_scalar_reserved, scalar_write |-> (scalar_landed_q < reserved_q))
  `GV_ASSERT(land_point_reserved, point_write |-> (point_landed_q < reserved_q))
  `GV_ASSERT(land_read_landed, read_i |-> available_o)
  `GV_ASSERT(
      land_slot_range,
      (int'(scalar_slot_q) < SLOTS) && (int'(point_slot_q) < SLOTS) && (int'(read_slot_q) < SLOTS))
  `GV_ASSERT(land_beat_id, beat_valid_i |-> (beat_i.id inside {ID_SCALAR, ID_POINT}))
  `GV_ASSERT_KNOWN(land_beat_known, beat_valid_i)

endmodule
