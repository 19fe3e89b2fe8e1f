module tb_gv_ntt_store_twin;
  import gv_ntt_pkg::*;

  localparam int FIELD_BITS = 64;
  localparam int SUB_LOG_MAX = 6;  // the layout build
  localparam int POS_BITS = 13;
  localparam int ADDR_BITS = gv_pkg::AXI_ADDR_BITS;
  localparam int PASS_LIMIT = 100000;  // cycles

  typedef logic [FIELD_BITS-1:0] elem_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic start = 1'b0;
  logic flush = 1'b0;
  logic stop = 1'b0;
  logic transpose = 1'b0;
  logic [LOG_BITS-1:0] log_x = LOG_BITS'(1);
  logic [LOG_BITS-1:0] log_y = LOG_BITS'(1);
  logic [POS_BITS-1:0] count = '0;
  logic [ADDR_BITS-1:0] dst = '0;
  logic reserve = 1'b0;
  logic in_valid = 1'b0;
  logic in_empty = 1'b0;
  elem_t in_high = '0;
  logic aw_ready = 1'b0;
  logic w_ready = 1'b0;
  logic b_valid = 1'b0;
  logic [1:0] b_resp = 2'b00;

  always #5 clk = !clk;

  gv_ntt_store_formal #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX),
      .FLUSH      (1'b1),
      .POS_BITS   (POS_BITS),
      .RANDOM_HIGH(1'b1)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .start_i    (start),
      .flush_i    (flush),
      .stop_i     (stop),
      .transpose_i(transpose),
      .log_x_i    (log_x),
      .log_y_i    (log_y),
      .count_i    (count),
      .dst_i      (dst),
      .reserve_i  (reserve),
      .in_valid_i (in_valid),
      .in_empty_i (in_empty),
      .in_high_i  (in_high),
      .aw_ready_i (aw_ready),
      .w_ready_i  (w_ready),
      .b_valid_i  (b_valid),
      .b_resp_i   (b_resp)
  );

  // SCOREBOARD
  // Every data bit of every element is compared, beyond the tag that the
  // properties check.
  elem_t sent[$];
  int errors = 0;
  longint unsigned checked = 0;
  int unsigned written_passes = 0;
  int unsigned werr_passes = 0;

  always @(posedge clk) begin
    if (rst_n && u_harness.element) sent.push_back(u_harness.in_data);
    if (rst_n && u_harness.w_fire) begin
      if (int'(u_harness.w_count_q) >= sent.size() ||
          u_harness.w_data[FIELD_BITS-1:0] !== sent[u_harness.w_count_q]) begin
        errors++;
        $error("beat %0d: expected %h, seen %h", u_harness.w_count_q,
               (int'(u_harness.w_count_q) < sent.size()) ? sent[u_harness.w_count_q] : '0,
               u_harness.w_data[FIELD_BITS-1:0]);
      end
      checked++;
    end
  end

  // STIMULUS
  // Inputs change at the falling edge from the harness state. Slots arrive
  // a random time after their reservation, and the memory answers each
  // burst a random time after its last beat.
  int reserve_pct, arrive_pct, aw_pct, w_pct, b_pct, error_per_mille;
  logic in_pass = 1'b0;
  logic elements_done = 1'b0;

  always @(negedge clk) begin
    logic open;
    reserve = 1'b0;
    in_valid = 1'b0;
    in_empty = 1'b0;
    b_valid = 1'b0;
    b_resp = 2'b00;
    in_high = {$urandom(), $urandom()};
    aw_ready = $urandom_range(99) < aw_pct;
    w_ready = $urandom_range(99) < w_pct;
    open = rst_n && in_pass && u_harness.open_q && !start && !flush;
    if (open) begin
      reserve = u_harness.room_q && $urandom_range(99) < reserve_pct;
      if ((u_harness.pending_q != '0 || reserve) && $urandom_range(99) < arrive_pct) begin
        in_valid = 1'b1;
        in_empty = (u_harness.in_count_q == u_harness.count_q) || ($urandom_range(9) == 0);
      end
    end
    if (rst_n && !start && u_harness.b_count_q < u_harness.w_burst_q && $urandom_range(99) < b_pct) begin
      b_valid = 1'b1;
      if ($urandom_range(999) < error_per_mille) b_resp = $urandom_range(1) ? 2'b10 : 2'b11;
      else if ($urandom_range(9) == 0) b_resp = 2'b01;
    end
  end

  task automatic choose_shape();
    int log_n;
    transpose = $urandom_range(1);
    if (transpose) begin
      log_x = LOG_BITS'($urandom_range(SUB_LOG_MAX, 1));
      log_y = LOG_BITS'($urandom_range(SUB_LOG_MAX, 1));
      while (int'(log_x) + int'(log_y) >= POS_BITS) log_y = log_y - 1'b1;
      log_n = int'(log_x) + int'(log_y);
      count = POS_BITS'((1 << log_n) * $urandom_range(((1 << POS_BITS) - 1) >> log_n, 1));
    end else begin
      log_x = LOG_BITS'(1);
      log_y = LOG_BITS'(1);
      count = POS_BITS'($urandom_range(($urandom_range(3) == 0) ? (1 << POS_BITS) - 1 : 100, 1));
    end
    // a base near the top of the address space now and then, so the upper half takes a carry
    dst = {$urandom(), $urandom()} & ~ADDR_BITS'(511);
    if ($urandom_range(3) == 0) dst = ~ADDR_BITS'(0) - (ADDR_BITS'(count) << 5) - ADDR_BITS'($urandom_range(4096));
    else if ($urandom_range(2) == 0) dst = {32'($urandom_range(7)), 32'hffff_fe00 - 32'($urandom_range(64) << 9)};
    dst = dst & ~ADDR_BITS'(511);
  endtask

  task automatic run_pass(input int pass);
    int cut;
    logic done;
    reserve_pct = 20 + $urandom_range(80);
    arrive_pct = 20 + $urandom_range(80);
    aw_pct = 20 + $urandom_range(80);
    w_pct = 20 + $urandom_range(80);
    b_pct = 5 + $urandom_range(95);
    error_per_mille = ($urandom_range(4) == 0) ? 20 : 0;
    cut = ($urandom_range(4) == 0) ? $urandom_range(4000) : -1;

    for (int i = 0; !u_harness.idle; i++) begin
      if (i > PASS_LIMIT) begin
        errors++;
        $error("pass %0d: store not idle", pass);
        break;
      end
      @(negedge clk);
    end
    choose_shape();
    start = 1'b1;
    sent.delete();
    @(negedge clk);
    start = 1'b0;
    in_pass = 1'b1;

    done = 1'b0;
    for (int cycle = 0; !done; cycle++) begin
      @(negedge clk);
      if (u_harness.written || cycle == cut) done = 1'b1;
      if (cut >= 0 && cycle == cut / 2 && $urandom_range(3) == 0) stop = 1'b1;
      if (stop && u_harness.b_count_q == u_harness.aw_count_q && !u_harness.aw_valid) done = 1'b1;
      if (cycle > PASS_LIMIT) begin
        errors++;
        $error("pass %0d: not written within %0d cycles, %0d of %0d beats", pass, PASS_LIMIT,
               u_harness.w_count_q, u_harness.count_q);
        done = 1'b1;
      end
    end
    if (u_harness.written) written_passes++;
    if (u_harness.werr) werr_passes++;
    in_pass = 1'b0;
    // A cut pass is stopped and drained first, because the job flushes the
    // store only once every burst it opened has its response. The store takes
    // a response a cycle after its handshake, so its own count is waited on.
    if (!u_harness.written) stop = 1'b1;
    for (int i = 0; i < PASS_LIMIT; i++) begin
      if (u_harness.u_store.open_q == '0 && !u_harness.aw_valid) break;
      @(negedge clk);
    end
    repeat ($urandom_range(8)) @(negedge clk);
    flush = 1'b1;
    // the job holds the flush until the store is idle
    repeat (1 + $urandom_range(3)) @(negedge clk);
    for (int i = 0; !u_harness.idle && i < PASS_LIMIT; i++) @(negedge clk);
    flush = 1'b0;
    stop = 1'b0;
    @(negedge clk);
  endtask

  initial begin
    int passes;
    if (!$value$plusargs("passes=%d", passes)) passes = 200;
    aw_pct = 50;
    w_pct = 50;
    b_pct = 50;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int pass = 0; pass < passes; pass++) begin
      run_pass(pass);
      if (pass == passes / 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("twin: %0d passes, %0d written, %0d with a write error, %0d beats checked", passes,
             written_passes, werr_passes, checked);
    if (errors == 0 && checked > 0 && written_passes > 0 && werr_passes > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checked beats", errors, checked);
    $finish;
  end

endmodule
