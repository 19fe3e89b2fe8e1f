// Fetch landing buffer with tagged beats, shared by the proof and its simulation twin.
module gv_ntt_land_formal
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS  = 64,
    parameter  bit FLUSH       = 1'b0,  // passes may be cut by a flush and restarted
    parameter  int POS_BITS    = 6,     // element position within a pass
    parameter  bit RANDOM_HIGH = 1'b0,  // data bits above the tag come from beat_high_i
    parameter  bit TAGGED      = 1'b0,  // every beat tagged, else only the tracked one marked
    parameter  int CHECKS      = 7,     // property groups proved: 1 order, 2 bad marker, 4 the rest
    localparam int LEN_BITS    = $clog2(BURST_ELEMS + 1),
    localparam int TAG_BITS    = POS_BITS + 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,         // pass start, only while idle
    input logic                  flush_i,
    input logic [  POS_BITS-1:0] count_i,         // elements of the pass, taken at the start
    input logic                  drain_enable_i,
    input logic                  alloc_valid_i,
    input logic [  LEN_BITS-1:0] alloc_beats_i,
    input logic                  beat_valid_i,
    input logic                  beat_lane_i,     // ID that answers, any order across IDs
    input logic [  POS_BITS-1:0] track_i,         // tracked position, taken at the start
    input logic [           1:0] beat_resp_i,
    input logic                  beat_over_i,     // beat at or above p
    input logic [FIELD_BITS-1:0] beat_high_i,
    input logic                  pop_i
);

`ifdef FORMAL
  // Reset is applied in the first cycle only.
  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @(*) assume (rst_ni == !init_q);
`endif

  localparam int RECORDS = 32;  // bursts between allocation and drain, more than LANDING_BURSTS
  localparam int RECORD_BITS = $clog2(RECORDS);
  localparam int BEAT_BITS = $clog2(BURST_ELEMS);

  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [RECORD_BITS-1:0] record_t;
  typedef logic [POS_BITS:0] burst_t;  // burst number within a pass

  // DUT
  logic alloc_ready, head_valid, head_bad, head_bus_error, head_last;
  logic found, take, ecc_lost, ecc_corrected, reading, busy;
  logic [FIELD_BITS-1:0] head_data;
  logic [gv_ntt_pkg::INDEX_BITS-1:0] bad_index, take_index;
  rd_beat_t beat;
  pos_t alloc_pos_q;

  gv_ntt_fetch_land #(
      .FIELD_BITS(FIELD_BITS)
  ) u_land (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .count_i         (gv_ntt_pkg::COUNT_BITS'(count_i)),
      .flush_i         (flush_i),
      .drain_enable_i  (drain_enable_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_ready_o   (alloc_ready),
      .alloc_beats_i   (alloc_beats_i),
      .alloc_index_i   (gv_ntt_pkg::INDEX_BITS'(alloc_pos_q)),
      .beat_valid_i    (beat_valid_i),
      .beat_i          (beat),
      .head_valid_o    (head_valid),
      .head_data_o     (head_data),
      .head_bad_o      (head_bad),
      .head_bus_error_o(head_bus_error),
      .head_last_o     (head_last),
      .pop_i           (pop_i),
      .found_o         (found),
      .bad_index_o     (bad_index),
      .take_o          (take),
      .take_index_o    (take_index),
      .ecc_lost_o      (ecc_lost),
      .ecc_corrected_o (ecc_corrected),
      .reading_o       (reading),
      .busy_o          (busy)
  );

  // PASS STATE
  // Burst k of a pass goes out on the ID of its parity, as the request
  // sequencer alternates them, and the harness keeps each burst's length and
  // first position until its slot is drained. In the twin every beat carries
  // the tag {epoch, position} in its low data bits. The proof marks only the
  // beat at the tracked position, which it chooses freely, so it covers every
  // position with one data bit.
  logic open_q, epoch_q;
  pos_t count_q, out_count_q, track_q;
  burst_t alloc_count_q;
  logic [POS_BITS-1:0] answered_q[2];  // bursts answered per ID
  logic [BEAT_BITS-1:0] lane_beat_q[2];
  logic [LEN_BITS-1:0] beats_record_q[RECORDS];
  pos_t first_record_q[RECORDS];

  burst_t beat_burst;
  logic [LEN_BITS-1:0] beat_len;
  pos_t beat_pos;
  logic beat_bad, beat_bus_error, head_element, head_marker, popped;
  tag_t beat_tag, head_tag;

  assign beat_burst = {answered_q[beat_lane_i], beat_lane_i};
  assign beat_len = beats_record_q[record_t'(beat_burst)];
  assign beat_pos = first_record_q[record_t'(beat_burst)] + pos_t'(lane_beat_q[beat_lane_i]);
  assign beat_tag = {epoch_q, beat_pos};
  assign beat_bus_error = beat_resp_i inside {RESP_SLVERR, RESP_DECERR};
  assign beat_bad = beat_bus_error || beat_over_i;

  // Bits 63:62 set put a beat above every test modulus, and clear keep it below.
  always_comb begin
    beat = '0;
    beat.id = beat_lane_i ? NTT_ID_DATA_ODD : NTT_ID_DATA_EVEN;
    beat.resp = axi_resp_e'(beat_resp_i);
    beat.last = (LEN_BITS'(lane_beat_q[beat_lane_i]) + 1'b1) == beat_len;
    beat.data[FIELD_BITS-1:0] = RANDOM_HIGH ? beat_high_i : '0;
    beat.data[FIELD_BITS-1-:2] = beat_over_i ? 2'b11 : 2'b00;
    if (TAGGED) beat.data[TAG_BITS-1:0] = beat_tag;
    else beat.data[0] = beat_pos == track_q;
  end

  assign head_element = head_valid && !head_bad;
  assign head_marker = head_valid && head_bad;
  assign head_tag = tag_t'(head_data);
  assign popped = pop_i && head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      epoch_q <= 1'b0;
      count_q <= '0;
      track_q <= '0;
      out_count_q <= '0;
      alloc_pos_q <= '0;
      alloc_count_q <= '0;
      answered_q[0] <= '0;
      answered_q[1] <= '0;
      lane_beat_q[0] <= '0;
      lane_beat_q[1] <= '0;
    end else if (start_i) begin
      open_q <= 1'b1;
      epoch_q <= !epoch_q;
      count_q <= count_i;
      track_q <= track_i;
      out_count_q <= '0;
      alloc_pos_q <= '0;
      alloc_count_q <= '0;
      answered_q[0] <= '0;
      answered_q[1] <= '0;
      lane_beat_q[0] <= '0;
      lane_beat_q[1] <= '0;
    end else begin
      if (flush_i) open_q <= 1'b0;
      if (popped && !head_bad) out_count_q <= out_count_q + 1'b1;
      if (alloc_valid_i) begin
        alloc_pos_q <= alloc_pos_q + pos_t'(alloc_beats_i);
        alloc_count_q <= alloc_count_q + 1'b1;
      end
      if (beat_valid_i) begin
        if (beat.last) begin
          answered_q[beat_lane_i] <= answered_q[beat_lane_i] + 1'b1;
          lane_beat_q[beat_lane_i] <= '0;
        end else begin
          lane_beat_q[beat_lane_i] <= lane_beat_q[beat_lane_i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      beats_record_q[record_t'(alloc_count_q)] <= alloc_beats_i;
      first_record_q[record_t'(alloc_count_q)] <= alloc_pos_q;
    end
  end

  // FIRST BAD BEAT
  // The lowest position of a bad beat so far, whatever order the IDs answer
  // in. overtaken_q marks a pass in which an odd burst ended before the even
  // burst ahead of it.
  logic bad_seen_q, bad_bus_q, marker_popped_q, overtaken_q;
  pos_t bad_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_seen_q <= 1'b0;
      bad_bus_q <= 1'b0;
      bad_pos_q <= '0;
      marker_popped_q <= 1'b0;
      overtaken_q <= 1'b0;
    end else if (start_i) begin
      bad_seen_q <= 1'b0;
      bad_bus_q <= 1'b0;
      bad_pos_q <= '0;
      marker_popped_q <= 1'b0;
      overtaken_q <= 1'b0;
    end else begin
      if (beat_valid_i && beat_lane_i && beat.last && answered_q[1] >= answered_q[0])
        overtaken_q <= 1'b1;
      if (beat_valid_i && beat_bad && (!bad_seen_q || beat_pos < bad_pos_q)) begin
        bad_seen_q <= 1'b1;
        bad_bus_q <= beat_bus_error;
        bad_pos_q <= beat_pos;
      end
      if (popped && head_bad) marker_popped_q <= 1'b1;
    end
  end

  // ENVIRONMENT
  // The request sequencer allocates bursts of 1 to 16 beats up to the pass's
  // count and indexes them by position. Each ID answers its bursts in order,
  // a beat no earlier than the cycle after its allocation. The fetch starts a
  // pass only with no buffer read in flight, drains only in an open pass and
  // pops only a head that it sees, and never past the bad marker.
  logic env_start, env_flush, env_alloc, env_beat, env_drain, env_pop;
  logic [POS_BITS:0] alloc_end;

  assign alloc_end = (POS_BITS + 1)'(alloc_pos_q) + (POS_BITS + 1)'(alloc_beats_i);
  assign env_start = !start_i || (!open_q && !flush_i && !reading && count_i != '0);
  assign env_flush = FLUSH ? (!flush_i || open_q) : !flush_i;
  assign env_alloc = !alloc_valid_i || (open_q && !start_i && !flush_i && alloc_ready &&
                                        alloc_beats_i != '0 &&
                                        int'(alloc_beats_i) <= BURST_ELEMS &&
                                        alloc_end <= (POS_BITS + 1)'(count_q));
  assign env_beat = !beat_valid_i || (open_q && !start_i && !flush_i &&
                                      beat_burst < alloc_count_q);
  assign env_drain = !drain_enable_i || (open_q && !start_i && !flush_i);
  assign env_pop = !pop_i || (head_valid && open_q && !start_i && !flush_i && !marker_popped_q);

`ifdef FORMAL
  always @(*) begin
    if (rst_ni) begin
      assume (env_start);
      assume (env_flush);
      assume (env_alloc);
      assume (env_beat);
      assume (env_drain);
      assume (env_pop);
    end
  end
`endif

  // PROPERTIES
  // Once busy is low, every element of every answered burst has left the
  // queue, and it stays low until a beat comes.
  logic in_order, in_pass, marker_at_first_bad, bad_index_first, last_at_end, none_after_marker;
  logic none_after_flush, clean, all_answered, idle_drained, idle_marker_out, idle_held;
  logic idle_quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) idle_quiet_q <= 1'b0;
    else idle_quiet_q <= !busy && !beat_valid_i;
  end

  assign in_order = !head_element || (TAGGED ? head_tag == {epoch_q, out_count_q}
                                             : head_data[0] == (out_count_q == track_q));
  assign in_pass = !head_element || out_count_q < count_q;
  assign marker_at_first_bad = !head_marker ||
      (bad_seen_q && out_count_q == bad_pos_q && head_bus_error == bad_bus_q);
  assign bad_index_first = !found || (bad_seen_q && bad_index == gv_ntt_pkg::INDEX_BITS'(bad_pos_q));
  assign last_at_end = !head_valid || head_last == (head_element && out_count_q == count_q - 1'b1);
  assign none_after_marker = !head_valid || !marker_popped_q;
  assign none_after_flush = !head_valid || open_q;
  assign clean = !ecc_lost && !ecc_corrected;
  assign all_answered = (burst_t'(answered_q[0]) + burst_t'(answered_q[1])) == alloc_count_q;
  assign idle_drained = !(open_q && !busy && all_answered && !found) || out_count_q == alloc_pos_q;
  assign idle_marker_out = busy || !found || marker_popped_q;
  assign idle_held = !idle_quiet_q || !busy;

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (CHECKS[0]) begin
        land_in_order : assert (in_order);
        land_in_pass : assert (in_pass);
      end
      if (CHECKS[1]) begin
        land_marker_at_first_bad : assert (marker_at_first_bad);
        land_bad_index_first : assert (bad_index_first);
        land_none_after_marker : assert (none_after_marker);
      end
      if (CHECKS[2]) begin
        land_last_at_end : assert (last_at_end);
        land_none_after_flush : assert (none_after_flush);
        land_clean : assert (clean);
        land_idle_drained : assert (idle_drained);
        land_idle_marker_out : assert (idle_marker_out);
        land_idle_held : assert (idle_held);
      end

      // reachability
      land_overtaken : cover (popped && head_element && overtaken_q && out_count_q == pos_t'(3));
      land_before_burst_end : cover (popped && answered_q[0] == '0 && answered_q[1] == '0 && alloc_count_q > burst_t'(2));
      land_last : cover (popped && head_last && out_count_q > pos_t'(4));
      land_range_marker : cover (popped && head_marker && !head_bus_error && out_count_q > pos_t'(1));
      land_bus_marker : cover (popped && head_marker && head_bus_error && out_count_q > pos_t'(1));
      land_restart : cover (popped && head_element && epoch_q == 1'b0 && out_count_q == pos_t'(1));
      land_drained_short : cover (open_q && !busy && all_answered && out_count_q > pos_t'(2) && out_count_q < count_q);
    end
  end
`else
  // SIMULATION TWIN
  property sva_in_order;
    @(posedge clk_i) disable iff (!rst_ni)
        head_element |-> (TAGGED ? head_tag == {epoch_q, out_count_q}
                                 : head_data[0] == (out_count_q == track_q));
  endproperty
  property sva_in_pass;
    @(posedge clk_i) disable iff (!rst_ni) head_element |-> out_count_q < count_q;
  endproperty
  property sva_marker_at_first_bad;
    @(posedge clk_i) disable iff (!rst_ni)
        head_marker |-> bad_seen_q && out_count_q == bad_pos_q && head_bus_error == bad_bus_q;
  endproperty
  property sva_bad_index_first;
    @(posedge clk_i) disable iff (!rst_ni) found |-> bad_seen_q && bad_index == gv_ntt_pkg::INDEX_BITS'(bad_pos_q);
  endproperty
  property sva_last_at_end;
    @(posedge clk_i) disable iff (!rst_ni)
        head_valid |-> head_last == (head_element && out_count_q == count_q - 1'b1);
  endproperty
  property sva_none_after_marker;
    @(posedge clk_i) disable iff (!rst_ni) head_valid |-> !marker_popped_q;
  endproperty
  property sva_none_after_flush;
    @(posedge clk_i) disable iff (!rst_ni) head_valid |-> open_q;
  endproperty
  property sva_clean;
    @(posedge clk_i) disable iff (!rst_ni) !ecc_lost && !ecc_corrected;
  endproperty
  property sva_idle_drained;
    @(posedge clk_i) disable iff (!rst_ni)
        open_q && !busy && all_answered && !found |-> out_count_q == alloc_pos_q;
  endproperty
  property sva_idle_marker_out;
    @(posedge clk_i) disable iff (!rst_ni) !busy && found |-> marker_popped_q;
  endproperty
  property sva_idle_held;
    @(posedge clk_i) disable iff (!rst_ni) !busy && !beat_valid_i |=> !busy;
  endproperty

  a_in_order :
  assert property (sva_in_order);
  a_in_pass :
  assert property (sva_in_pass);
  a_marker_at_first_bad :
  assert property (sva_marker_at_first_bad);
  a_bad_index_first :
  assert property (sva_bad_index_first);
  a_last_at_end :
  assert property (sva_last_at_end);
  a_none_after_marker :
  assert property (sva_none_after_marker);
  a_none_after_flush :
  assert property (sva_none_after_flush);
  a_clean :
  assert property (sva_clean);
  a_idle_drained :
  assert property (sva_idle_drained);
  a_idle_marker_out :
  assert property (sva_idle_marker_out);
  a_idle_held :
  assert property (sva_idle_held);

  // the twin's stimulus keeps to the proof's environment
  a_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      env_start && env_flush && env_alloc && env_beat && env_drain && env_pop);
`endif

endmodule
