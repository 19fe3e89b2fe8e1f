module tb_gv_sched_formal;
  import gv_pkg::*;

  localparam int BUCKET_ADDR_BITS = 2;
  localparam int CYCLE_LIMIT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // ENVIRONMENT CHOICES
  logic new_go, done_go, brd_ready, rsp_go, bwr_ready, landed_go, den_ready, inv_idle, op_ready;
  logic retire_go, free_go;
  logic [BUCKET_ADDR_BITS-1:0] new_bucket, landed_pick;
  logic [2:0] new_k;
  logic [BATCH_ID_BITS-1:0] retire_batch, free_pick;
  logic [1:0] retire_slot;

`ifdef GV_FORMAL_FAIR
  localparam bit FAIR = 1'b1;
`else
  localparam bit FAIR = 1'b0;
`endif

  gv_sched_formal #(
      .FAIR(FAIR)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .new_go_i      (new_go),
      .new_bucket_i  (new_bucket),
      .new_k_i       (new_k),
      .done_go_i     (done_go),
      .brd_ready_i   (brd_ready),
      .rsp_go_i      (rsp_go),
      .bwr_ready_i   (bwr_ready),
      .landed_go_i   (landed_go),
      .landed_pick_i (landed_pick),
      .den_ready_i   (den_ready),
      .inv_idle_i    (inv_idle),
      .op_ready_i    (op_ready),
      .retire_go_i   (retire_go),
      .retire_batch_i(retire_batch),
      .retire_slot_i (retire_slot),
      .free_go_i     (free_go),
      .free_pick_i   (free_pick)
  );

  always #5 clk = !clk;

  // Percent chance of a one in each cycle
  function automatic logic chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // RUN SETTINGS
  int points;
  int same_bucket_percent;
  int accepted;
  int cycles;

  // EVENT COUNTS
  int parks, releases, pair_adds, pair_doubles, pair_cancels, bucket_doubles, bucket_cancels;
  int entry_waits, full_batches, full_run, full_longest, lookup_longest, stuck_longest;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.pt_fire) accepted++;
      if (u_harness.u_sched.u_table.do_park) parks++;
      if (u_harness.u_sched.u_table.release_parked) releases++;
      if (u_harness.u_sched.u_table.do_wait_entry) entry_waits++;
      full_run = u_harness.store_full ? full_run + 1 : 0;
      if (full_run > full_longest) full_longest = full_run;
      if (u_harness.full_age_q > stuck_longest) stuck_longest = u_harness.full_age_q;
      for (int i = 0; i < 8; i++)
      if (u_harness.lookup_age_q[i] > lookup_longest) lookup_longest = u_harness.lookup_age_q[i];
      if (u_harness.pair_cancel) pair_cancels++;
      if (u_harness.op_fire && (u_harness.op_meta.kind == OP_ADD_PAIR)) pair_adds++;
      if (u_harness.op_fire && (u_harness.op_meta.kind == OP_DBL_PAIR)) pair_doubles++;
      if (u_harness.op_fire && (u_harness.op_meta.kind == OP_DBL_BUCKET)) bucket_doubles++;
      if (u_harness.bwr_fire && (u_harness.bwr_op == BW_CLEAR)) bucket_cancels++;
      if (u_harness.den_fire && (u_harness.den_meta.kind == DEN_CLOSE) &&
          (u_harness.den_meta.count == SLOT_COUNT_BITS'(4)))
        full_batches++;
    end
  end

  // STIMULUS
  // Choices change away from the clock edge, so the harness samples them
  // exactly as the proof does.
  always @(negedge clk) begin
    new_go <= (accepted < points) && chance(60);
    new_bucket <= chance(same_bucket_percent) ? '0 : BUCKET_ADDR_BITS'($urandom);
    new_k <= 3'($urandom);
    done_go <= (accepted >= points);
    brd_ready <= chance(75);
    rsp_go <= chance(50);
    bwr_ready <= chance(75);
    landed_go <= chance(60);
    landed_pick <= BUCKET_ADDR_BITS'($urandom);
    den_ready <= chance(75);
    inv_idle <= chance(50);
    op_ready <= chance(75);
    retire_go <= chance(70);
    retire_batch <= BATCH_ID_BITS'($urandom_range(2));
    retire_slot <= 2'($urandom);
    free_go <= chance(60);
    free_pick <= BATCH_ID_BITS'($urandom_range(2));
  end

  initial begin
    // Reset falls before the first edge so that the random start state is
    // cleared before any clocked check samples it.
    #1 rst_n = 1'b0;
    if (!$value$plusargs("points=%d", points)) points = 400;
    if (!$value$plusargs("same_bucket=%d", same_bucket_percent)) same_bucket_percent = 50;
    accepted = 0;
    cycles   = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    while (!u_harness.accum_done && (cycles < CYCLE_LIMIT)) begin
      @(posedge clk);
      cycles++;
    end

    if (!u_harness.accum_done) begin
      $error("no accum_done after %0d cycles, %0d of %0d points taken", cycles, accepted, points);
    end
    $display("points %0d, cycles %0d", accepted, cycles);
    $display("parks %0d, releases %0d, entry waits %0d, longest full store %0d cycles", parks,
             releases, entry_waits, full_longest);
    $display("longest lookup %0d cycles, longest full store without a freed entry %0d cycles",
             lookup_longest, stuck_longest);
    $display("pair additions %0d, pair doublings %0d, pair cancellations %0d", pair_adds,
             pair_doubles, pair_cancels);
    $display("bucket doublings %0d, bucket cancellations %0d, full batches %0d", bucket_doubles,
             bucket_cancels, full_batches);
    if (u_harness.accum_done && (parks > 0) && (releases > 0) && (pair_adds > 0)) begin
      $display("TEST PASSED");
    end else begin
      $error("the park, release and pair paths were not all reached");
    end
    $finish;
  end

endmodule
