// Bit-reversal reorder with tagged elements, shared by the proof and its simulation twin.
module gv_ntt_reorder_formal
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS     = 8,
    parameter  int SUB_LOG_MAX    = 2,
    parameter  bit FLUSH          = 1'b0,  // passes may be cut by a flush and restarted
    parameter  int COUNT_BITS     = 7,     // element index within a pass
    parameter  int PROGRESS_BOUND = 8,
    localparam int TAG_BITS       = COUNT_BITS + 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,     // pass start, only while idle
    input logic                  flush_i,
    input logic [  LOG_BITS-1:0] log_m_i,     // taken at the start
    input logic [COUNT_BITS-1:0] track_i,     // element whose progress is bounded, taken at the start
    input logic                  in_valid_i,
    input logic                  in_empty_i,
    input logic [FIELD_BITS-1:0] in_data_i
);

`ifdef FORMAL
  // Reset is applied in the first cycle only.
  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @(*) assume (rst_ni == !init_q);
`endif

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [TAG_BITS-1:0] tag_t;

  // DUT
  logic out_valid, out_empty, busy, ecc_corrected, ecc_lost;
  logic [FIELD_BITS-1:0] out_data;
  logic [LOG_BITS-1:0] log_m_q;

  gv_ntt_core_reorder #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_reorder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (start_i || flush_i),
      .flush_i        (flush_i),
      .log_m_i        (start_i ? log_m_i : log_m_q),
      .in_valid_i     (in_valid_i),
      .in_empty_i     (in_empty_i),
      .in_data_i      (in_data_i),
      .out_valid_o    (out_valid),
      .out_empty_o    (out_empty),
      .out_data_o     (out_data),
      .busy_o         (busy),
      .ecc_corrected_o(ecc_corrected),
      .ecc_lost_o     (ecc_lost)
  );

  // PASS STATE
  // Every element carries the tag {epoch, index} in its low data bits. The
  // epoch toggles at every start, so an element of a cut pass cannot pass
  // for one of the next pass.
  logic open_q;  // between a start and the next flush
  logic ended_q;  // an empty slot after the lead, no element follows
  logic epoch_q;
  count_t track_q, in_count_q, out_count_q, in_slots_q, out_slots_q;

  logic in_element, in_slot_empty, out_element, row_end;
  count_t row_mask, source;
  tag_t in_tag, out_tag, want_tag;

  assign in_element = in_valid_i && !in_empty_i;
  assign in_slot_empty = in_valid_i && in_empty_i;
  assign out_element = out_valid && !out_empty;
  assign row_mask = count_t'(({COUNT_BITS{1'b1}} << log_m_q) ^ {COUNT_BITS{1'b1}});
  assign row_end = (in_count_q & row_mask) == '0;
  assign in_tag = tag_t'(in_data_i);
  assign out_tag = tag_t'(out_data);
  assign want_tag = {epoch_q, source};

  // input index of the element that leaves at output position out_count_q
  always_comb begin
    source = out_count_q & ~row_mask;
    for (int b = 0; b < SUB_LOG_MAX; b++)
      if (b < int'(log_m_q)) source[int'(log_m_q)-1-b] = out_count_q[b];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      ended_q <= 1'b0;
      epoch_q <= 1'b0;
      log_m_q <= LOG_BITS'(1);
      track_q <= '0;
      in_count_q <= '0;
      out_count_q <= '0;
      in_slots_q <= '0;
      out_slots_q <= '0;
    end else if (start_i) begin
      open_q <= 1'b1;
      ended_q <= 1'b0;
      epoch_q <= !epoch_q;
      log_m_q <= log_m_i;
      track_q <= track_i;
      in_count_q <= '0;
      out_count_q <= '0;
      in_slots_q <= '0;
      out_slots_q <= '0;
    end else begin
      if (flush_i) open_q <= 1'b0;
      if (in_slot_empty && in_slots_q >= row_mask) ended_q <= 1'b1;
      if (in_element) in_count_q <= in_count_q + 1'b1;
      if (out_element) out_count_q <= out_count_q + 1'b1;
      if (in_valid_i) in_slots_q <= in_slots_q + 1'b1;
      if (out_valid) out_slots_q <= out_slots_q + 1'b1;
    end
  end

  // PROGRESS
  // The tracked element is due once its row is complete and a whole further
  // row of slots has entered behind it.
  logic tracked_in_q, seen_q, due;
  count_t behind_q;
  logic [4:0] age_q;

  assign due = tracked_in_q && (behind_q > row_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_in_q <= 1'b0;
      seen_q <= 1'b0;
      behind_q <= '0;
      age_q <= '0;
    end else if (start_i || flush_i) begin
      tracked_in_q <= 1'b0;
      seen_q <= 1'b0;
      behind_q <= '0;
      age_q <= '0;
    end else begin
      if (in_element && in_count_q == track_q) tracked_in_q <= 1'b1;
      if (out_element && source == track_q) seen_q <= 1'b1;
      if (tracked_in_q && in_count_q > (track_q | row_mask) && in_valid_i && behind_q != '1)
        behind_q <= behind_q + 1'b1;
      if (due && age_q != '1) age_q <= age_q + 1'b1;
    end
  end

  // ENVIRONMENT
  // The stages ahead of the reorder emit 2^log_m - 1 empty slots before the
  // first element of a pass, then whole rows back to back, then empty slots.
  logic env_size, env_slot, env_lead, env_rows, env_boundary, env_tag, env_start, env_flush;

  assign env_size = !start_i || (log_m_i >= LOG_BITS'(1) && int'(log_m_i) <= SUB_LOG_MAX);
  assign env_slot = !in_valid_i || (open_q && !start_i && !flush_i && in_count_q != '1);
  assign env_lead = !in_valid_i || in_slots_q >= row_mask || in_empty_i;
  assign env_rows = !in_element || (!ended_q && in_slots_q >= row_mask);
  assign env_boundary = !in_slot_empty || in_slots_q < row_mask || ended_q || row_end;
  assign env_tag = !in_element || in_tag == {epoch_q, in_count_q};
  assign env_start = !start_i || (!open_q && !busy && !flush_i);
  assign env_flush = FLUSH ? (!flush_i || open_q) : !flush_i;

`ifdef FORMAL
  always @(*) begin
    if (rst_ni) begin
      assume (env_size);
      assume (env_slot);
      assume (env_lead);
      assume (env_rows);
      assume (env_boundary);
      assume (env_tag);
      assume (env_start);
      assume (env_flush);
    end
  end
`endif

  // PROPERTIES
  logic at_position, no_extra, slot_order, in_bound, clean, none_after_flush;

  assign at_position = !out_element || out_tag == want_tag;
  assign no_extra = !out_element || out_count_q < in_count_q;
  assign slot_order = !out_valid || out_slots_q < in_slots_q;
  assign in_bound = seen_q || !due || age_q < 5'(PROGRESS_BOUND);
  assign clean = !ecc_corrected && !ecc_lost;
  assign none_after_flush = !out_element || open_q;

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      reorder_at_position : assert (at_position);
      reorder_no_extra : assert (no_extra);
      reorder_slot_order : assert (slot_order);
      reorder_in_bound : assert (in_bound);
      reorder_clean : assert (clean);
      reorder_none_after_flush : assert (none_after_flush);

      // reachability
      reorder_two_rows : cover (out_element && log_m_q == LOG_BITS'(SUB_LOG_MAX) && out_count_q == count_t'(7));
      reorder_bypass_rows : cover (out_element && log_m_q == LOG_BITS'(1) && out_count_q == count_t'(5));
      reorder_due_seen : cover (due && seen_q && track_q == count_t'(6));
      reorder_restart : cover (out_element && epoch_q == 1'b0 && out_count_q == count_t'(1));
    end
  end
`else
  // SIMULATION TWIN
  property sva_at_position;
    @(posedge clk_i) disable iff (!rst_ni) out_element |-> out_tag == want_tag;
  endproperty
  property sva_no_extra;
    @(posedge clk_i) disable iff (!rst_ni) out_element |-> out_count_q < in_count_q;
  endproperty
  property sva_slot_order;
    @(posedge clk_i) disable iff (!rst_ni) out_valid |-> out_slots_q < in_slots_q;
  endproperty
  property sva_in_bound;
    @(posedge clk_i) disable iff (!rst_ni || start_i || flush_i)
        $rose(due) && !seen_q |-> ##[0:PROGRESS_BOUND-1] (out_element && source == track_q);
  endproperty
  property sva_clean;
    @(posedge clk_i) disable iff (!rst_ni) !ecc_corrected && !ecc_lost;
  endproperty
  property sva_none_after_flush;
    @(posedge clk_i) disable iff (!rst_ni) out_element |-> open_q;
  endproperty

  a_at_position :
  assert property (sva_at_position);
  a_no_extra :
  assert property (sva_no_extra);
  a_slot_order :
  assert property (sva_slot_order);
  a_in_bound :
  assert property (sva_in_bound);
  a_clean :
  assert property (sva_clean);
  a_none_after_flush :
  assert property (sva_none_after_flush);

  // the twin's stimulus keeps to the proof's environment
  a_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      env_size && env_slot && env_lead && env_rows && env_boundary && env_tag && env_start && env_flush);
`endif

endmodule
