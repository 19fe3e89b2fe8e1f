// Tile transposer with tagged elements, shared by the proof and its simulation twin.
module gv_ntt_xpose_formal
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS     = 64,
    parameter  int SUB_LOG_MAX    = 6,
    parameter  int TILE_LOG       = 2,     // largest tile side, log2
    parameter  bit FLUSH          = 1'b0,  // passes may be cut by a flush and restarted
    parameter  int SLOT_BITS     = 7,     // element index within a pass
    parameter  int PROGRESS_BOUND = 8,
    parameter  int DONE_BOUND     = 16,    // cycles for the element sums compare
    parameter  int LOG_X          = 0,     // matrix shape and count of every pass, any when 0
    parameter  int LOG_Y          = 0,
    parameter  int COUNT          = 0,
    localparam int TAG_BITS       = SLOT_BITS + 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,     // pass start, only while idle
    input logic                  flush_i,
    input logic [  LOG_BITS-1:0] log_x_i,     // source matrix rows, log2, taken at the start
    input logic [  LOG_BITS-1:0] log_y_i,     // source matrix columns, log2, taken at the start
    input logic [SLOT_BITS-1:0] count_i,     // elements of the pass, taken at the start
    input logic [SLOT_BITS-1:0] track_i,     // element whose progress is bounded, taken at the start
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

  typedef logic [SLOT_BITS-1:0] count_t;
  typedef logic [TAG_BITS-1:0] tag_t;

  // DUT
  pass_cfg_t cfg_q, cfg;
  logic idle, out_valid, out_empty, done, ecc_corrected;
  logic [FIELD_BITS-1:0] out_data;
  pass_err_t err;

  always_comb begin
    cfg = '0;
    cfg.id = PASS_A;
    cfg.transpose = 1'b1;
    cfg.log_x = log_x_i;
    cfg.log_y = log_y_i;
    cfg.log_n = log_x_i + log_y_i;
    cfg.count = count_i;
  end

  gv_ntt_xpose #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX),
      .TILE_LOG   (TILE_LOG)
  ) u_xpose (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .cfg_i          (start_i ? cfg : cfg_q),
      .flush_i        (flush_i),
      .idle_o         (idle),
      .in_valid_i     (in_valid_i),
      .in_empty_i     (in_empty_i),
      .in_data_i      (in_data_i),
      .out_valid_o    (out_valid),
      .out_empty_o    (out_empty),
      .out_data_o     (out_data),
      .done_o         (done),
      .err_o          (err),
      .ecc_corrected_o(ecc_corrected)
  );

  // PASS STATE
  // Every element carries the tag {epoch, index} in its low data bits. The
  // epoch toggles at every start, so an element of a cut pass cannot pass
  // for one of the next pass.
  logic open_q, epoch_q;
  logic [LOG_BITS-1:0] height_log, width_log;  // tile sides, log2
  count_t count_q, track_q, in_count_q, out_count_q, in_slots_q, out_slots_q;
  count_t tile_mask, source;
  logic in_element, in_slot_empty, out_element;
  tag_t in_tag, out_tag, want_tag;

  assign height_log = (int'(cfg_q.log_x) < TILE_LOG) ? cfg_q.log_x : LOG_BITS'(TILE_LOG);
  assign width_log = (int'(cfg_q.log_y) < TILE_LOG) ? cfg_q.log_y : LOG_BITS'(TILE_LOG);
  assign tile_mask = count_t'(({SLOT_BITS{1'b1}} << (height_log + width_log)) ^ {SLOT_BITS{1'b1}});
  assign in_element = in_valid_i && !in_empty_i;
  assign in_slot_empty = in_valid_i && in_empty_i;
  assign out_element = out_valid && !out_empty;
  assign in_tag = tag_t'(in_data_i);
  assign out_tag = tag_t'(out_data);
  assign want_tag = {epoch_q, source};

  // Output position (column c, row i of the tile) comes from input row i, column c.
  always_comb begin
    count_t column, row;
    column = (out_count_q & tile_mask) >> height_log;
    row = (out_count_q & tile_mask) & ~(count_t'('1) << height_log);
    source = (out_count_q & ~tile_mask) | (row << width_log) | column;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      epoch_q <= 1'b0;
      cfg_q <= '0;
      count_q <= '0;
      track_q <= '0;
      in_count_q <= '0;
      out_count_q <= '0;
      in_slots_q <= '0;
      out_slots_q <= '0;
    end else if (start_i) begin
      open_q <= 1'b1;
      epoch_q <= !epoch_q;
      cfg_q <= cfg;
      count_q <= count_i;
      track_q <= track_i;
      in_count_q <= '0;
      out_count_q <= '0;
      in_slots_q <= '0;
      out_slots_q <= '0;
    end else begin
      if (flush_i) open_q <= 1'b0;
      if (in_element) in_count_q <= in_count_q + 1'b1;
      if (out_element) out_count_q <= out_count_q + 1'b1;
      if (in_valid_i && in_slots_q != '1) in_slots_q <= in_slots_q + 1'b1;
      if (out_valid && out_slots_q != '1) out_slots_q <= out_slots_q + 1'b1;
    end
  end

  // PROGRESS
  // The tracked element is due once its tile is complete and a whole further
  // tile of slots has entered behind it, and done_o once every element has
  // entered and a tile of slots has followed.
  logic tracked_in_q, seen_q, due, done_due;
  count_t behind_q, after_q;
  logic [4:0] age_q, done_age_q;

  assign due = tracked_in_q && (behind_q > tile_mask);
  assign done_due = open_q && in_count_q == count_q && (after_q > tile_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_in_q <= 1'b0;
      seen_q <= 1'b0;
      behind_q <= '0;
      after_q <= '0;
      age_q <= '0;
      done_age_q <= '0;
    end else if (start_i || flush_i) begin
      tracked_in_q <= 1'b0;
      seen_q <= 1'b0;
      behind_q <= '0;
      after_q <= '0;
      age_q <= '0;
      done_age_q <= '0;
    end else begin
      if (in_element && in_count_q == track_q) tracked_in_q <= 1'b1;
      if (out_element && source == track_q) seen_q <= 1'b1;
      if (tracked_in_q && in_count_q > (track_q | tile_mask) && in_valid_i && behind_q != '1)
        behind_q <= behind_q + 1'b1;
      if (in_count_q == count_q && in_valid_i && after_q != '1) after_q <= after_q + 1'b1;
      if (due && age_q != '1) age_q <= age_q + 1'b1;
      if (done_due && done_age_q != '1) done_age_q <= done_age_q + 1'b1;
    end
  end

  // ENVIRONMENT
  // A pass is whole tiles of elements followed by empty slots.
  logic env_cfg, env_slot, env_empty, env_tag, env_start, env_flush;

  assign env_cfg = !start_i || ((LOG_X == 0 || int'(log_x_i) == LOG_X) &&
                                (LOG_Y == 0 || int'(log_y_i) == LOG_Y) &&
                                (COUNT == 0 || int'(count_i) == COUNT) &&
                                log_x_i >= LOG_BITS'(1) && log_y_i >= LOG_BITS'(1) &&
                                int'(log_x_i) + int'(log_y_i) <= 2 * SUB_LOG_MAX &&
                                count_i != '0 && count_i != '1 &&
                                (count_i & ~(count_t'('1) << (log_x_i + log_y_i))) == '0);
  assign env_slot = !in_valid_i || (open_q && !start_i && !flush_i);
  assign env_empty = !in_valid_i || (in_empty_i == (in_count_q == count_q));
  assign env_tag = !in_element || in_tag == {epoch_q, in_count_q};
  assign env_start = !start_i || (!open_q && idle && !flush_i);
  assign env_flush = FLUSH ? (!flush_i || open_q) : !flush_i;

`ifdef FORMAL
  always @(*) begin
    if (rst_ni) begin
      assume (env_cfg);
      assume (env_slot);
      assume (env_empty);
      assume (env_tag);
      assume (env_start);
      assume (env_flush);
    end
  end
`endif

  // PROPERTIES
  logic at_position, no_extra, slot_order, in_bound, done_all, done_in_bound, clean, none_after_flush;

  assign at_position = !out_element || out_tag == want_tag;
  assign no_extra = !out_element || out_count_q < in_count_q;
  assign slot_order = !out_valid || out_slots_q < in_slots_q;
  assign in_bound = seen_q || !due || age_q < 5'(PROGRESS_BOUND);
  assign done_all = !(done && open_q) || out_count_q == count_q;
  assign done_in_bound = done || !done_due || done_age_q < 5'(DONE_BOUND);
  assign clean = err == '0 && !ecc_corrected;
  assign none_after_flush = !out_element || open_q;

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      xpose_at_position : assert (at_position);
      xpose_no_extra : assert (no_extra);
      xpose_slot_order : assert (slot_order);
      xpose_in_bound : assert (in_bound);
      xpose_done_all : assert (done_all);
      xpose_done_in_bound : assert (done_in_bound);
      xpose_clean : assert (clean);
      xpose_none_after_flush : assert (none_after_flush);

      // reachability
      xpose_square : cover (out_element && height_log == width_log && out_count_q == tile_mask);
      xpose_tall : cover (out_element && height_log > width_log && out_count_q == tile_mask);
      xpose_wide : cover (out_element && height_log < width_log && out_count_q == tile_mask);
      xpose_second_tile : cover (out_element && out_count_q > tile_mask && out_count_q[0]);
      xpose_done : cover (done && open_q && count_q > tile_mask);
      xpose_restart : cover (out_element && epoch_q == 1'b0);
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
  property sva_done_all;
    @(posedge clk_i) disable iff (!rst_ni) done && open_q |-> out_count_q == count_q;
  endproperty
  property sva_done_in_bound;
    @(posedge clk_i) disable iff (!rst_ni || start_i || flush_i)
        $rose(done_due) && !done |-> ##[0:DONE_BOUND-1] done;
  endproperty
  property sva_clean;
    @(posedge clk_i) disable iff (!rst_ni) err == '0 && !ecc_corrected;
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
  a_done_all :
  assert property (sva_done_all);
  a_done_in_bound :
  assert property (sva_done_in_bound);
  a_clean :
  assert property (sva_clean);
  a_none_after_flush :
  assert property (sva_none_after_flush);

  // the twin's stimulus keeps to the proof's environment
  a_env :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      env_cfg && env_slot && env_empty && env_tag && env_start && env_flush);
`endif

endmodule
