// Store write buffer and response count with tagged elements, shared by the proof and its simulation twin.
module gv_ntt_store_formal
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS  = 64,
    parameter  int SUB_LOG_MAX = 6,
    parameter  bit FLUSH       = 1'b0,  // passes may be cut by a flush and restarted
    parameter  int POS_BITS    = 6,     // element position within a pass
    parameter  bit RANDOM_HIGH = 1'b0,  // data bits above the tag come from in_high_i
    parameter  int CHECKS      = 7,     // property groups proved: 1 beats, 2 addresses, 4 the rest
    localparam int ADDR_BITS   = gv_pkg::AXI_ADDR_BITS,
    localparam int TAG_BITS    = POS_BITS + 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  start_i,      // pass start, only while idle
    input logic                  flush_i,
    input logic                  stop_i,
    input logic                  transpose_i,  // taken at the start, with the fields below
    input logic [  LOG_BITS-1:0] log_x_i,
    input logic [  LOG_BITS-1:0] log_y_i,
    input logic [  POS_BITS-1:0] count_i,
    input logic [ ADDR_BITS-1:0] dst_i,
    input logic                  reserve_i,
    input logic                  in_valid_i,
    input logic                  in_empty_i,
    input logic [FIELD_BITS-1:0] in_high_i,
    input logic                  aw_ready_i,
    input logic                  w_ready_i,
    input logic                  b_valid_i,
    input logic [           1:0] b_resp_i
);

`ifdef FORMAL
  // Reset is applied in the first cycle only.
  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @(*) assume (rst_ni == !init_q);
`endif

  localparam int RECORDS = 8;  // bursts between address and last beat, more than the store holds
  localparam int RECORD_BITS = $clog2(RECORDS);
  localparam int LEN_BITS = gv_pkg::AXI_LEN_BITS;
  localparam int TILE_LOG = $clog2(TILE_SIDE);
  localparam int BEAT_SHIFT = $clog2(gv_pkg::BEAT_BYTES);

  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [POS_BITS:0] burst_t;  // burst number within a pass

  // DUT
  pass_cfg_t cfg, cfg_q;
  logic idle, room, all_in, written, werr, aw_valid, w_valid, w_last, ecc_corrected;
  logic [ADDR_BITS-1:0] aw_addr;
  logic [LEN_BITS-1:0] aw_len;
  logic [gv_pkg::AXI_DATA_BITS-1:0] w_data;
  logic [FIELD_BITS-1:0] in_data;
  pass_err_t err;
  logic epoch_q;
  pos_t in_count_q;

  always_comb begin
    cfg = '0;
    cfg.id = transpose_i ? PASS_A : PASS_ONE;
    cfg.transpose = transpose_i;
    cfg.dst = dst_i;
    cfg.count = COUNT_BITS'(count_i);
    cfg.log_x = log_x_i;
    cfg.log_y = log_y_i;
    cfg.log_n = log_x_i + log_y_i;
  end

  assign in_data = RANDOM_HIGH ? {in_high_i[FIELD_BITS-1:TAG_BITS], epoch_q, in_count_q}
                               : FIELD_BITS'({epoch_q, in_count_q});

  gv_ntt_store #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .cfg_i          (start_i ? cfg : cfg_q),
      .flush_i        (flush_i),
      .idle_o         (idle),
      .stop_i         (stop_i),
      .reserve_i      (reserve_i),
      .room_o         (room),
      .in_valid_i     (in_valid_i),
      .in_empty_i     (in_empty_i),
      .in_data_i      (in_data),
      .all_in_o       (all_in),
      .written_o      (written),
      .werr_o         (werr),
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (aw_ready_i),
      .aw_addr_o      (aw_addr),
      .aw_len_o       (aw_len),
      .w_valid_o      (w_valid),
      .w_ready_i      (w_ready_i),
      .w_data_o       (w_data),
      .w_last_o       (w_last),
      .b_valid_i      (b_valid_i),
      .b_resp_i       (b_resp_i),
      .err_o          (err),
      .ecc_corrected_o(ecc_corrected)
  );

  // PASS STATE
  // Element k of a pass carries the tag {epoch, k} in its low data bits.
  // Bursts are numbered in address order, and each keeps its length from
  // its address to its last beat.
  logic open_q, room_q;
  pos_t count_q, w_count_q, aw_pos_q;
  logic [LEN_BITS-1:0] len_record_q[RECORDS];
  burst_t aw_count_q, w_burst_q, b_count_q;
  logic [LEN_BITS-1:0] w_beat_q;
  logic [POS_BITS:0] pending_q;  // reservations without their slot
  logic werr_seen_q;

  logic aw_fire, w_fire, element, arrival, w_burst_last;
  tag_t w_tag;

  assign aw_fire = aw_valid && aw_ready_i;
  assign w_fire = w_valid && w_ready_i;
  assign arrival = in_valid_i;
  assign element = in_valid_i && !in_empty_i;
  assign w_tag = tag_t'(w_data);
  assign w_burst_last = w_beat_q == len_record_q[w_burst_q[RECORD_BITS-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      epoch_q <= 1'b0;
      cfg_q <= '0;
      count_q <= '0;
      in_count_q <= '0;
      w_count_q <= '0;
      aw_pos_q <= '0;
      aw_count_q <= '0;
      w_burst_q <= '0;
      w_beat_q <= '0;
      b_count_q <= '0;
      pending_q <= '0;
      werr_seen_q <= 1'b0;
      room_q <= 1'b0;
    end else begin
      room_q <= room;
      if (start_i) begin
        open_q <= 1'b1;
        epoch_q <= !epoch_q;
        cfg_q <= cfg;
        count_q <= count_i;
        in_count_q <= '0;
        w_count_q <= '0;
        aw_pos_q <= '0;
        aw_count_q <= '0;
        w_burst_q <= '0;
        w_beat_q <= '0;
        b_count_q <= '0;
        pending_q <= '0;
        werr_seen_q <= 1'b0;
      end else begin
        if (flush_i) open_q <= 1'b0;
        if (flush_i) pending_q <= '0;
        else pending_q <= pending_q + (POS_BITS + 1)'(reserve_i) - (POS_BITS + 1)'(arrival);
        if (element) in_count_q <= in_count_q + 1'b1;
        if (aw_fire) begin
          aw_count_q <= aw_count_q + 1'b1;
          aw_pos_q <= aw_pos_q + pos_t'(aw_len) + 1'b1;
        end
        if (w_fire) begin
          w_count_q <= w_count_q + 1'b1;
          if (w_burst_last) begin
            w_burst_q <= w_burst_q + 1'b1;
            w_beat_q <= '0;
          end else begin
            w_beat_q <= w_beat_q + 1'b1;
          end
        end
        if (b_valid_i) b_count_q <= b_count_q + 1'b1;
        if (b_valid_i && b_resp_i[1]) werr_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) len_record_q[aw_count_q[RECORD_BITS-1:0]] <= aw_len;
  end

  // EXPECTED BURST
  // Transform passes write the pass in order in bursts of up to 16 beats. A
  // transpose writes the 2^log_x x 2^log_y source matrix transposed, one
  // burst per column of a tile of TH rows, so source element (r, c) of each
  // polynomial lands at c * 2^log_x + r.
  logic [LOG_BITS-1:0] tile_log;
  logic [ADDR_BITS-1:0] index, want_addr;
  logic [LEN_BITS-1:0] want_len;
  pos_t poly, band, column;

  assign tile_log = (int'(cfg_q.log_x) < TILE_LOG) ? cfg_q.log_x : LOG_BITS'(TILE_LOG);

  always_comb begin
    poly = aw_pos_q >> (cfg_q.log_x + cfg_q.log_y);
    column = (aw_pos_q >> tile_log) & ~(pos_t'('1) << cfg_q.log_y);
    band = (aw_pos_q & ~(pos_t'('1) << (cfg_q.log_x + cfg_q.log_y))) >> (tile_log + cfg_q.log_y);
    if (cfg_q.transpose) begin
      index = (ADDR_BITS'(poly) << (cfg_q.log_x + cfg_q.log_y)) |
              (ADDR_BITS'(column) << cfg_q.log_x) | (ADDR_BITS'(band) << tile_log);
      want_len = LEN_BITS'((1 << tile_log) - 1);
    end else begin
      index = ADDR_BITS'(aw_pos_q);
      want_len = (count_q - aw_pos_q > pos_t'(BURST_ELEMS)) ? LEN_BITS'(BURST_ELEMS - 1)
                                                              : LEN_BITS'(count_q - aw_pos_q - 1'b1);
    end
    want_addr = cfg_q.dst + (index << BEAT_SHIFT);
  end

  // ENVIRONMENT
  // The fetch reserves a slot in the cycle after it saw room, and every
  // reservation brings one slot, an element or an empty one, in order. A pass
  // holds at most count elements, a transpose whole polynomials of a matrix
  // with both sides within SUB_LOG_MAX. The memory answers a burst only
  // after its last beat. The job starts a pass only on an idle store, after
  // the flush that ends the pass before, because idle_o lags by a cycle.
  logic env_start, env_cfg, env_flush, env_reserve, env_arrival, env_b;
  logic [ADDR_BITS:0] dst_end;

  assign dst_end = {1'b0, dst_i} + ((ADDR_BITS + 1)'(count_i) << BEAT_SHIFT);
  assign env_start = !start_i || (!open_q && idle && !flush_i && !stop_i);
  assign env_cfg = !start_i || (count_i != '0 && dst_i[BEAT_SHIFT+TILE_LOG-1:0] == '0 &&
                                !dst_end[ADDR_BITS] &&
                                (!transpose_i ||
                                 (log_x_i >= LOG_BITS'(1) && log_y_i >= LOG_BITS'(1) &&
                                  int'(log_x_i) <= SUB_LOG_MAX && int'(log_y_i) <= SUB_LOG_MAX &&
                                  int'(log_x_i) + int'(log_y_i) < POS_BITS &&
                                  (count_i & ~(pos_t'('1) << (log_x_i + log_y_i))) == '0)));
  assign env_flush = FLUSH || !flush_i;
  assign env_reserve = !reserve_i || (room_q && open_q && !start_i && !flush_i);
  assign env_arrival = !in_valid_i || (open_q && !start_i && !flush_i &&
                                       (pending_q != '0 || reserve_i) &&
                                       (in_empty_i || in_count_q != count_q));
  assign env_b = !b_valid_i || (b_count_q < w_burst_q && !start_i);

`ifdef FORMAL
  always @(*) begin
    if (rst_ni) begin
      assume (env_start);
      assume (env_cfg);
      assume (env_flush);
      assume (env_reserve);
      assume (env_arrival);
      assume (env_b);
    end
  end
`endif

  // PROPERTIES
  logic w_in_order, w_no_extra, w_after_address, w_last_at_end, aw_at_address, aw_in_pass;
  logic written_after_responses, all_in_counted, werr_from_response, clean;

  assign w_in_order = !w_valid || w_tag == {epoch_q, w_count_q};
  assign w_no_extra = !w_valid || w_count_q < in_count_q;
  assign w_after_address = !w_valid || w_burst_q < aw_count_q;
  assign w_last_at_end = !w_valid || w_last == w_burst_last;
  assign aw_at_address = !aw_valid || (aw_addr == want_addr && aw_len == want_len);
  assign aw_in_pass = !aw_valid || aw_pos_q < count_q;
  assign written_after_responses = !written ||
      (open_q && in_count_q == count_q && w_count_q == count_q && aw_pos_q == count_q &&
       b_count_q == aw_count_q);
  assign all_in_counted = !all_in || in_count_q == count_q;
  assign werr_from_response = !werr || werr_seen_q;
  assign clean = err == '0 && !ecc_corrected;

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (CHECKS[0]) begin
        store_w_in_order : assert (w_in_order);
        store_w_no_extra : assert (w_no_extra);
        store_w_after_address : assert (w_after_address);
        store_w_last_at_end : assert (w_last_at_end);
      end
      if (CHECKS[1]) begin
        store_aw_at_address : assert (aw_at_address);
        store_aw_in_pass : assert (aw_in_pass);
      end
      if (CHECKS[2]) begin
        store_written_after_responses : assert (written_after_responses);
        store_all_in_counted : assert (all_in_counted);
        store_werr_from_response : assert (werr_from_response);
        store_clean : assert (clean);
      end

      // reachability
      store_written_transform : cover (written && !cfg_q.transpose && count_q > pos_t'(2));
      store_written_transpose : cover (written && cfg_q.transpose && aw_count_q > burst_t'(1));
      store_werr : cover (werr && open_q);
      store_flush_open : cover (flush_i && aw_count_q != b_count_q && w_burst_q != aw_count_q);
      store_restart : cover (w_fire && epoch_q == 1'b0 && w_count_q == pos_t'(2));
    end
  end
`else
  // SIMULATION TWIN
  property sva_w_in_order;
    @(posedge clk_i) disable iff (!rst_ni) w_valid |-> w_tag == {epoch_q, w_count_q};
  endproperty
  property sva_w_no_extra;
    @(posedge clk_i) disable iff (!rst_ni) w_valid |-> w_count_q < in_count_q;
  endproperty
  property sva_w_after_address;
    @(posedge clk_i) disable iff (!rst_ni) w_valid |-> w_burst_q < aw_count_q;
  endproperty
  property sva_w_last_at_end;
    @(posedge clk_i) disable iff (!rst_ni) w_valid |-> w_last == w_burst_last;
  endproperty
  property sva_aw_at_address;
    @(posedge clk_i) disable iff (!rst_ni) aw_valid |-> aw_addr == want_addr && aw_len == want_len;
  endproperty
  property sva_aw_in_pass;
    @(posedge clk_i) disable iff (!rst_ni) aw_valid |-> aw_pos_q < count_q;
  endproperty
  property sva_written_after_responses;
    @(posedge clk_i) disable iff (!rst_ni)
        written |-> open_q && in_count_q == count_q && w_count_q == count_q &&
                    aw_pos_q == count_q && b_count_q == aw_count_q;
  endproperty
  property sva_all_in_counted;
    @(posedge clk_i) disable iff (!rst_ni) all_in |-> in_count_q == count_q;
  endproperty
  property sva_werr_from_response;
    @(posedge clk_i) disable iff (!rst_ni) werr |-> werr_seen_q;
  endproperty
  property sva_clean;
    @(posedge clk_i) disable iff (!rst_ni) err == '0 && !ecc_corrected;
  endproperty

  a_w_in_order :
  assert property (sva_w_in_order);
  a_w_no_extra :
  assert property (sva_w_no_extra);
  a_w_after_address :
  assert property (sva_w_after_address);
  a_w_last_at_end :
  assert property (sva_w_last_at_end);
  a_aw_at_address :
  assert property (sva_aw_at_address);
  a_aw_in_pass :
  assert property (sva_aw_in_pass);
  a_written_after_responses :
  assert property (sva_written_after_responses);
  a_all_in_counted :
  assert property (sva_all_in_counted);
  a_werr_from_response :
  assert property (sva_werr_from_response);
  a_clean :
  assert property (sva_clean);

  // the twin's stimulus keeps to the proof's environment
  a_env_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_start && env_cfg && env_flush);
  a_env_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_reserve && env_arrival);
  a_env_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) env_b);
`endif

endmodule
