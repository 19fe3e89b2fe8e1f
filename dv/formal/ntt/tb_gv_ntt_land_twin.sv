module tb_gv_ntt_land_twin;
  import gv_pkg::*;
  import gv_ntt_pkg::*;

  localparam int FIELD_BITS = 64;
  localparam int POS_BITS = 10;
  localparam int LEN_BITS = $clog2(BURST_ELEMS + 1);
  localparam int PASS_LIMIT = 20000;  // cycles

  typedef logic [FIELD_BITS-1:0] elem_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic start = 1'b0;
  logic flush = 1'b0;
  logic [POS_BITS-1:0] count = '0;
  logic drain_enable = 1'b0;
  logic alloc_valid = 1'b0;
  logic [LEN_BITS-1:0] alloc_beats = LEN_BITS'(1);
  logic beat_valid = 1'b0;
  logic beat_lane = 1'b0;
  logic [1:0] beat_resp = 2'b00;
  logic beat_over = 1'b0;
  elem_t beat_high = '0;
  logic pop = 1'b0;

  always #5 clk = !clk;

  gv_ntt_land_formal #(
      .FIELD_BITS (FIELD_BITS),
      .FLUSH      (1'b1),
      .POS_BITS   (POS_BITS),
      .RANDOM_HIGH(1'b1),
      .TAGGED     (1'b1)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start),
      .flush_i       (flush),
      .count_i       (count),
      .drain_enable_i(drain_enable),
      .alloc_valid_i (alloc_valid),
      .alloc_beats_i (alloc_beats),
      .beat_valid_i  (beat_valid),
      .beat_lane_i   (beat_lane),
      .track_i       ('0),
      .beat_resp_i   (beat_resp),
      .beat_over_i   (beat_over),
      .beat_high_i   (beat_high),
      .pop_i         (pop)
  );

  // SCOREBOARD
  // Every data bit of every element is compared, beyond the tag that the
  // properties check.
  elem_t sent[int];
  int errors = 0;
  longint unsigned checked = 0;
  int unsigned markers = 0;
  int unsigned fulls = 0;  // the buffer full and the head taken, beyond the proof's depth
  int unsigned reuses = 0;  // the first element of burst LANDING_BURSTS, in slot 0 again

  always @(posedge clk) begin
    if (rst_n && u_harness.beat_valid_i) sent[int'(u_harness.beat_pos)] = u_harness.beat.data[FIELD_BITS-1:0];
    if (rst_n && u_harness.popped && !u_harness.head_bad) begin
      if (!sent.exists(int'(u_harness.out_count_q)) ||
          u_harness.head_data !== sent[int'(u_harness.out_count_q)]) begin
        errors++;
        $error("element %0d: expected %h, seen %h", u_harness.out_count_q,
               sent.exists(int'(u_harness.out_count_q)) ? sent[int'(u_harness.out_count_q)] : '0,
               u_harness.head_data);
      end
      checked++;
    end
    if (rst_n && u_harness.popped && u_harness.head_bad) markers++;
    if (rst_n && !u_harness.alloc_ready && u_harness.open_q && u_harness.popped) fulls++;
    if (rst_n && u_harness.popped && u_harness.head_element &&
        u_harness.alloc_count_q > LANDING_BURSTS &&
        u_harness.out_count_q == u_harness.first_record_q[LANDING_BURSTS])
      reuses++;
  end

  // STIMULUS
  // Inputs change at the falling edge from the harness state, within the
  // proof's environment: bursts up to the count, each ID in order, the IDs
  // in random order against each other.
  int alloc_pct, beat_pct, pop_pct, drain_pct, bad_per_mille;
  logic in_pass = 1'b0;
  logic cut_now = 1'b0;

  function automatic elem_t random_high();
    elem_t value;
    value = {$urandom(), $urandom()};
    value[FIELD_BITS-1-:2] = 2'b00;
    return value;
  endfunction

  always @(negedge clk) begin
    logic open, lane_ok[2];
    int room_beats;
    alloc_valid = 1'b0;
    beat_valid = 1'b0;
    pop = 1'b0;
    drain_enable = 1'b0;
    beat_over = 1'b0;
    beat_resp = 2'b00;
    beat_high = random_high();
    open = rst_n && in_pass && u_harness.open_q && !start && !flush;
    if (open) begin
      room_beats = int'(u_harness.count_q) - int'(u_harness.alloc_pos_q);
      if (u_harness.alloc_ready && room_beats > 0 && $urandom_range(99) < alloc_pct) begin
        alloc_valid = 1'b1;
        alloc_beats = LEN_BITS'($urandom_range((room_beats < BURST_ELEMS) ? room_beats : BURST_ELEMS, 1));
        if ($urandom_range(1)) alloc_beats = LEN_BITS'((room_beats < BURST_ELEMS) ? room_beats : BURST_ELEMS);
      end
      for (int lane = 0; lane < 2; lane++)
        lane_ok[lane] = {u_harness.answered_q[lane], lane[0]} < u_harness.alloc_count_q;
      if ((lane_ok[0] || lane_ok[1]) && $urandom_range(99) < beat_pct) begin
        beat_valid = 1'b1;
        beat_lane = (lane_ok[0] && lane_ok[1]) ? 1'($urandom_range(1)) : lane_ok[1];
        if ($urandom_range(999) < bad_per_mille) begin
          if ($urandom_range(1)) beat_over = 1'b1;
          else beat_resp = $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
        end else if ($urandom_range(9) == 0) begin
          beat_resp = RESP_EXOKAY;
        end
      end
      drain_enable = $urandom_range(99) < drain_pct;
      pop = u_harness.head_valid && !u_harness.marker_popped_q && $urandom_range(99) < pop_pct;
    end
  end

  task automatic run_pass(input int pass);
    int cut, limit;
    logic done;
    alloc_pct = $urandom_range(4) * 25;
    if (alloc_pct == 0) alloc_pct = 10;
    beat_pct = 30 + $urandom_range(70);
    pop_pct = 30 + $urandom_range(70);
    drain_pct = 50 + $urandom_range(50);
    bad_per_mille = ($urandom_range(3) == 0) ? $urandom_range(20) : 0;
    cut = ($urandom_range(4) == 0) ? $urandom_range(3000) : -1;

    for (int i = 0; u_harness.reading; i++) @(posedge clk);
    @(negedge clk);
    start = 1'b1;
    count = POS_BITS'($urandom_range(($urandom_range(3) == 0) ? 1023 : 80, 1));
    sent.delete();
    @(negedge clk);
    start = 1'b0;
    in_pass = 1'b1;

    done = 1'b0;
    for (int cycle = 0; !done; cycle++) begin
      @(negedge clk);
      if (u_harness.marker_popped_q || u_harness.out_count_q == u_harness.count_q || cycle == cut)
        done = 1'b1;
      if (cycle > PASS_LIMIT) begin
        errors++;
        $error("pass %0d: %0d of %0d elements left within %0d cycles", pass, u_harness.out_count_q,
               u_harness.count_q, PASS_LIMIT);
        done = 1'b1;
      end
    end
    in_pass = 1'b0;
    if (cut < 0 && !u_harness.marker_popped_q && u_harness.out_count_q != u_harness.count_q) begin
      errors++;
      $error("pass %0d: %0d of %0d elements left", pass, u_harness.out_count_q, u_harness.count_q);
    end
    repeat ($urandom_range(8)) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
  endtask

  initial begin
    int passes;
    if (!$value$plusargs("passes=%d", passes)) passes = 300;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int pass = 0; pass < passes; pass++) begin
      run_pass(pass);
      if (pass == passes / 2) begin
        // reset between passes, with beats of the cut pass still in the buffer
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("twin: %0d passes, %0d elements checked, %0d bad markers, %0d pops from a full buffer, %0d slot reuses",
             passes, checked, markers, fulls, reuses);
    if (errors == 0 && checked > 0 && markers > 0 && fulls > 0 && reuses > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checked elements", errors, checked);
    $finish;
  end

endmodule
