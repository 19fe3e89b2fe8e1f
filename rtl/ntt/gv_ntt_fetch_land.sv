// Landing buffer of the fetch, filled per read ID and drained as elements in read order.
module gv_ntt_fetch_land
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS = 255,
    localparam int LEN_BITS   = $clog2(BURST_ELEMS + 1),
    localparam int INDEX_WIDTH    = gv_ntt_pkg::INDEX_BITS,
    localparam int COUNT_WIDTH    = gv_ntt_pkg::COUNT_BITS
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   start_i,
    input logic [COUNT_WIDTH-1:0] count_i,
    input logic                   flush_i,
    input logic                   drain_enable_i,

    // SLOT ALLOCATION
    input  logic                   alloc_valid_i,
    output logic                   alloc_ready_o,
    input  logic [   LEN_BITS-1:0] alloc_beats_i,
    input  logic [INDEX_WIDTH-1:0] alloc_index_i,

    // READ BEATS
    input logic     beat_valid_i,
    input rd_beat_t beat_i,

    // ELEMENTS IN READ ORDER
    output logic                  head_valid_o,
    output logic [FIELD_BITS-1:0] head_data_o,
    output logic                  head_bad_o,
    output logic                  head_bus_error_o,
    output logic                  head_last_o,
    input  logic                  pop_i,

    output logic                   found_o,          // drain stopped at a bad element
    output logic [INDEX_WIDTH-1:0] bad_index_o,
    output logic                   take_o,           // drain took the element below
    output logic [INDEX_WIDTH-1:0] take_index_o,
    output logic                   ecc_lost_o,
    output logic                   ecc_corrected_o,
    output logic                   reading_o,        // buffer reads in flight
    output logic                   busy_o            // an element still on its way to the head
);

  `include "gv_assert.svh"

  localparam int SLOTS = LANDING_BURSTS;
  localparam int SLOT_ADDR_BITS = $clog2(SLOTS);
  localparam int SLOT_ROWS = 1 << SLOT_ADDR_BITS;
  localparam int BEAT_BITS = $clog2(BURST_ELEMS);
  localparam int WORDS = SLOTS * BURST_ELEMS;
  localparam int READ_LATENCY = 3;
  // Covers the buffer read and one cycle of admission, so the drain keeps one
  // element per cycle while the store has room.
  localparam int QUEUE_DEPTH = READ_LATENCY + 3;
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);

  typedef logic [SLOT_ADDR_BITS-1:0] slot_t;
  typedef logic [BEAT_BITS-1:0] beat_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  typedef struct packed {
    slot_t slot;
    beat_t beat;
    logic  bus_error;
  } land_tag_t;

  typedef struct packed {
    logic valid;
    logic bad;
    logic bus_error;
    logic last;
  } read_meta_t;

  typedef struct packed {
    logic [FIELD_BITS-1:0] data;
    logic                  bad;
    logic                  bus_error;
    logic                  last;
  } queue_entry_t;

  function automatic slot_t next_slot(input slot_t slot);
    return (slot == slot_t'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Bursts of one ID take every other slot.
  function automatic slot_t next_lane_slot(input slot_t slot);
    return (slot >= slot_t'(SLOTS - 2)) ? slot - slot_t'(SLOTS - 2) : slot + slot_t'(2);
  endfunction

  logic clear;
  assign clear = start_i || flush_i;

  // LANDING POINTERS PER ID
  // Bursts of one ID return in order, so each ID lands into its own run of
  // slots, even slots for the even ID and odd slots for the odd ID.
  slot_t lane_slot_q[2];
  beat_t lane_beat_q[2];
  logic lane, bus_error;
  slot_t beat_slot;
  beat_t beat_offset;

  assign lane = (beat_i.id == NTT_ID_DATA_ODD);
  assign bus_error = beat_i.resp inside {RESP_SLVERR, RESP_DECERR};
  assign beat_slot = lane_slot_q[lane];
  assign beat_offset = lane_beat_q[lane];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_slot_q[0] <= slot_t'(0);
      lane_slot_q[1] <= slot_t'(1);
      lane_beat_q[0] <= '0;
      lane_beat_q[1] <= '0;
    end else if (clear) begin
      lane_slot_q[0] <= slot_t'(0);
      lane_slot_q[1] <= slot_t'(1);
      lane_beat_q[0] <= '0;
      lane_beat_q[1] <= '0;
    end else if (beat_valid_i) begin
      if (beat_i.last) begin
        lane_slot_q[lane] <= next_lane_slot(beat_slot);
        lane_beat_q[lane] <= '0;
      end else begin
        lane_beat_q[lane] <= beat_offset + 1'b1;
      end
    end
  end

  // RANGE CHECK
  land_tag_t check_tag;
  logic checked, over;

  gv_ntt_fetch_range #(
      .FIELD_BITS(FIELD_BITS),
      .TAG_BITS  ($bits(land_tag_t))
  ) u_range (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (beat_valid_i),
      .in_data_i  (beat_i.data),
      .in_tag_i   ({beat_slot, beat_offset, bus_error}),
      .out_valid_o(checked),
      .out_over_o (over),
      .out_tag_o  (check_tag)
  );

  // SLOT TABLE
  // A beat counts as landed once its check is recorded, two cycles after its
  // write, which is also the earliest read the buffer allows. Each slot keeps
  // only its first bad beat, because admission stops there. The table has a
  // row for every slot number, so no read passes its end. Rows from SLOTS up
  // keep their reset value or are never written, and synthesis drops them.
  logic [SLOT_ROWS-1:0] busy_q, marked_q, mark_bus_q;
  logic [LEN_BITS-1:0] landed_q[SLOT_ROWS];
  logic [LEN_BITS-1:0] beats_q[SLOT_ROWS];
  beat_t mark_beat_q[SLOT_ROWS];
  index_t index_q[SLOT_ROWS];
  slot_t alloc_slot_q, drain_slot_q;
  beat_t drain_beat_q;
  logic  free;  // drain leaves its slot this cycle

  assign alloc_ready_o = !busy_q[alloc_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      marked_q <= '0;
      mark_bus_q <= '0;
      for (int slot = 0; slot < SLOT_ROWS; slot++) begin
        landed_q[slot] <= '0;
        mark_beat_q[slot] <= '0;
      end
    end else if (clear) begin
      busy_q <= '0;
      marked_q <= '0;
      mark_bus_q <= '0;
      for (int slot = 0; slot < SLOT_ROWS; slot++) begin
        landed_q[slot] <= '0;
        mark_beat_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (alloc_valid_i && (alloc_slot_q == slot_t'(slot))) begin
          busy_q[slot]   <= 1'b1;
          marked_q[slot] <= 1'b0;
          landed_q[slot] <= '0;
        end else begin
          if (free && (drain_slot_q == slot_t'(slot))) begin
            busy_q[slot] <= 1'b0;
          end
          if (checked && (check_tag.slot == slot_t'(slot))) begin
            landed_q[slot] <= LEN_BITS'(check_tag.beat) + 1'b1;
            if ((check_tag.bus_error || over) && !marked_q[slot]) begin
              marked_q[slot] <= 1'b1;
              mark_bus_q[slot] <= check_tag.bus_error;
              mark_beat_q[slot] <= check_tag.beat;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i && (int'(alloc_slot_q) < SLOTS)) begin
      beats_q[alloc_slot_q] <= alloc_beats_i;
      index_q[alloc_slot_q] <= alloc_index_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
    end else if (clear) begin
      alloc_slot_q <= '0;
    end else if (alloc_valid_i) begin
      alloc_slot_q <= next_slot(alloc_slot_q);
    end
  end

  // BUFFER
  logic ram_read, ram_rvalid, ram_corrected, ram_lost;
  logic [FIELD_BITS-1:0] ram_rdata;

  gv_ecc_ram #(
      .DATA_BITS(FIELD_BITS),
      .DEPTH    (WORDS)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .we_i           (beat_valid_i),
      .waddr_i        ({beat_slot, beat_offset}),
      .wdata_i        (beat_i.data[FIELD_BITS-1:0]),
      .re_i           (ram_read),
      .raddr_i        ({drain_slot_q, drain_beat_q}),
      .rvalid_o       (ram_rvalid),
      .rdata_o        (ram_rdata),
      .corrected_o    (ram_corrected),
      .uncorrectable_o(ram_lost)
  );

  // DRAIN
  // The bad element itself is not read. It goes down the read pipeline as a
  // marker, and the drain stops behind it.
  read_meta_t meta_q[READ_LATENCY];
  logic [READ_LATENCY-1:0] reads_q;  // not cleared by a flush
  logic [COUNT_WIDTH-1:0] left_q;  // elements not yet taken
  logic halted_q;
  index_t bad_index_q;
  logic [QUEUE_COUNT_BITS-1:0] queue_count;
  logic [QUEUE_COUNT_BITS-1:0] pending;
  logic slot_ready, hit, slot_end, take;
  index_t take_index;

  always_comb begin
    pending = queue_count;
    for (int stage = 0; stage < READ_LATENCY; stage++) begin
      pending = pending + QUEUE_COUNT_BITS'(meta_q[stage].valid);
    end
  end

  assign slot_ready = busy_q[drain_slot_q] && (landed_q[drain_slot_q] > LEN_BITS'(drain_beat_q));
  assign hit = marked_q[drain_slot_q] && (mark_beat_q[drain_slot_q] == drain_beat_q);
  assign slot_end = (LEN_BITS'(drain_beat_q) + 1'b1) == beats_q[drain_slot_q];
  assign take = drain_enable_i && !halted_q && (left_q != '0) && slot_ready &&
      (int'(pending) < QUEUE_DEPTH);
  assign ram_read = take && !hit;
  assign free = ram_read && slot_end;
  assign take_index = index_q[drain_slot_q] + index_t'(drain_beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_slot_q <= '0;
      drain_beat_q <= '0;
      left_q <= '0;
      halted_q <= 1'b0;
    end else if (clear) begin
      drain_slot_q <= '0;
      drain_beat_q <= '0;
      left_q <= (start_i && !flush_i) ? count_i : '0;
      halted_q <= 1'b0;
    end else if (take) begin
      if (hit) begin
        halted_q <= 1'b1;
      end else begin
        left_q <= left_q - 1'b1;
        if (slot_end) begin
          drain_slot_q <= next_slot(drain_slot_q);
          drain_beat_q <= '0;
        end else begin
          drain_beat_q <= drain_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && hit) begin
      bad_index_q <= take_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
      for (int stage = 0; stage < READ_LATENCY; stage++) begin
        meta_q[stage] <= '0;
      end
    end else begin
      reads_q <= {reads_q[READ_LATENCY-2:0], ram_read};
      if (clear) begin
        for (int stage = 0; stage < READ_LATENCY; stage++) begin
          meta_q[stage] <= '0;
        end
      end else begin
        meta_q[0] <= '{
            valid: take,
            bad: hit,
            bus_error: mark_bus_q[drain_slot_q],
            last: (left_q == COUNT_WIDTH'(1)) && !hit
        };
        for (int stage = 1; stage < READ_LATENCY; stage++) begin
          meta_q[stage] <= meta_q[stage-1];
        end
      end
    end
  end

  // ELEMENT QUEUE
  read_meta_t meta_out;
  queue_entry_t queue_in, queue_out;
  logic queue_ready;

  // A lost word is queued as zero, because its raw value can be at or above
  // p and the products downstream take reduced operands only. The pass then
  // fails on the loss.
  assign meta_out = meta_q[READ_LATENCY-1];
  assign queue_in = '{
          data: ram_lost ? '0 : ram_rdata,
          bad: meta_out.bad,
          bus_error: meta_out.bus_error,
          last: meta_out.last
      };

  gv_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear),
      .in_valid_i (meta_out.valid),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign head_data_o = queue_out.data;
  assign head_bad_o = queue_out.bad;
  assign head_bus_error_o = queue_out.bus_error;
  assign head_last_o = queue_out.last;

  assign found_o = halted_q;
  assign bad_index_o = bad_index_q;
  assign take_o = take;
  assign take_index_o = take_index;
  assign ecc_lost_o = meta_out.valid && !meta_out.bad && ram_lost;
  assign ecc_corrected_o = meta_out.valid && !meta_out.bad && ram_corrected;
  assign reading_o = |reads_q;
  assign busy_o = checked || (pending != '0) || (!halted_q && (left_q != '0) && slot_ready);

  // UNUSED BEAT FIELDS
  if (FIELD_BITS < AXI_DATA_BITS) begin : g_unused_high
    logic unused_high;
    assign unused_high = ^beat_i.data[AXI_DATA_BITS-1:FIELD_BITS];
  end

  // ASSERTIONS
  `GV_ASSERT(land_alloc_free, alloc_valid_i |-> !busy_q[alloc_slot_q])
  `GV_ASSERT(land_beat_allocated, beat_valid_i |-> busy_q[beat_slot])
  `GV_ASSERT(land_beat_in_burst, beat_valid_i |-> (LEN_BITS'(beat_offset) < beats_q[beat_slot]))
  logic beat_ends_burst;
  logic pointers_in_range;

  assign beat_ends_burst = (LEN_BITS'(beat_offset) + 1'b1) == beats_q[beat_slot];
  assign pointers_in_range = (int'(alloc_slot_q) < SLOTS) && (int'(drain_slot_q) < SLOTS) &&
      (int'(lane_slot_q[0]) < SLOTS) && (int'(lane_slot_q[1]) < SLOTS);

  `GV_ASSERT(land_last_at_end, beat_valid_i |-> (beat_i.last == beat_ends_burst))
  `GV_ASSERT(land_lane_parity, !lane_slot_q[0][0] && lane_slot_q[1][0])
  `GV_ASSERT(land_slot_range, pointers_in_range)
  `GV_ASSERT(land_alloc_beats,
             alloc_valid_i |-> ((alloc_beats_i != '0) && (int'(alloc_beats_i) <= BURST_ELEMS)))
  `GV_ASSERT(land_check_allocated, checked |-> busy_q[check_tag.slot])
  `GV_ASSERT(land_queue_room, meta_out.valid |-> queue_ready)
  `GV_ASSERT(land_read_answer, (meta_out.valid && !meta_out.bad) |-> ram_rvalid)
  `GV_ASSERT(land_pop_head, pop_i |-> head_valid_o)
  `GV_ASSERT(land_take_after_halt, halted_q |-> !take)
  `GV_ASSERT(land_idle_no_take, !busy_o |-> !take && !head_valid_o)
  `GV_ASSERT(land_idle_held, (!busy_o && !beat_valid_i) |=> !busy_o)
  `GV_ASSERT_KNOWN(land_beat_valid_known, beat_valid_i)
  `GV_ASSERT(land_beat_data_known, (beat_valid_i && !bus_error) |-> !$isunknown(beat_i.data))
  `GV_ASSERT_KNOWN(land_take_known, take)
  `GV_COVER(land_buffer_full, busy_q[SLOTS-1:0] == '1)
  `GV_COVER(land_word_corrected, ram_corrected)
  `GV_COVER(land_word_lost, ram_lost)

`ifdef GV_ASSERT_ON
  // SLOT ORDER
  // Slots are taken in turn from the allocation pointer and released in turn
  // at the drain pointer, so the busy slots always form one run that starts
  // at the drain. Elements then leave in the order of their bursts.
  int used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= 0;
    end else if (clear) begin
      used_q <= 0;
    end else begin
      used_q <= used_q + int'(alloc_valid_i) - int'(free);
    end
  end

  function automatic logic in_run(input int slot, input int first, input int length);
    return ((slot - first + SLOTS) % SLOTS) < length;
  endfunction

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_run
    `GV_ASSERT(land_busy_run, busy_q[slot] == in_run(slot, int'(drain_slot_q), used_q))
  end

  `GV_ASSERT(land_used_bound, (used_q >= 0) && (used_q <= SLOTS))
  `GV_ASSERT(land_alloc_after_run, int'(alloc_slot_q) == (int'(drain_slot_q) + used_q) % SLOTS)
`endif

endmodule
