// Top-level testbench of the MSM engine, driven by a case file from gen_case.py.
`timescale 1ns / 1ps

`ifndef GV_CURVE
`define GV_CURVE TOY64
`endif
`ifndef GV_WINDOW_BITS
`define GV_WINDOW_BITS 13
`endif
`ifndef GV_BATCH_MAX
`define GV_BATCH_MAX 256
`endif
`ifndef GV_STORE_DEPTH
`define GV_STORE_DEPTH (gv_pkg::BATCH_CTX * `GV_BATCH_MAX + 32)
`endif

`define GV_CC(name) gv_curve_pkg::`GV_CURVE``_``name

module tb_gv_msm;
  import gv_pkg::*;

  // BUILD
  localparam int FE = `GV_CC(FIELD_BITS);
  localparam int SB = `GV_CC(SCALAR_BITS);
  localparam int C = `GV_WINDOW_BITS;
  localparam int BATCH = `GV_BATCH_MAX;
  localparam int CB = container_bits(FE);
  localparam int PB = point_beats(FE);
  localparam int NW = num_windows(SB, C);
  localparam int NB = num_buckets(C);
  localparam int BW = (2 * FE + 63) / 64;  // 64-bit words of a bucket entry
  localparam int STORE_DEPTH = `GV_STORE_DEPTH;
  localparam int SCHED_PARK_BITS = $clog2(STORE_DEPTH) + 2;  // parked, entry, parity
  localparam int SCHED_BANK_BITS = (C - 1 < 5) ? C - 1 : 5;  // busy bits of one bank
  localparam int MAX_SHOWN = 5;
  localparam int POLL_CYCLES = 4096;

  import "DPI-C" function int unsigned gv_tb_reg(input string name);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 2_000_000;

  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog)
      finish_test($sformatf(
                  "watchdog after %0d cycles in job %0d pass %0d, %0d reads outstanding",
                  cycle,
                  current_seq,
                  job_pass,
                  u_harness.u_mem.reads.size()
                  ));
  end

  // DUT PORTS
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready;
  logic [AXIL_ADDR_BITS-1:0] s_awaddr, s_araddr;
  logic [AXIL_DATA_BITS-1:0] s_wdata, s_rdata;
  logic [3:0] s_wstrb;
  logic [1:0] s_bresp, s_rresp;

  logic irq;

  tb_gv_harness #(
      .FIELD_BITS       (FE),
      .SCALAR_BITS      (SB),
      .WINDOW_BITS      (C),
      .BATCH_MAX        (BATCH),
      .P_MOD            (`GV_CC(P) [FE-1:0]),
      .P_NINV           (`GV_CC(P_NINV)),
      .MONT_ONE         (`GV_CC(MONT_ONE) [FE-1:0]),
      .MONT_R3          (`GV_CC(MONT_R3) [FE-1:0]),
      .B_MONT           (`GV_CC(B_MONT) [FE-1:0]),
      .B3_MONT          (`GV_CC(B3_MONT) [FE-1:0]),
      .R_ORDER          (`GV_CC(ORDER)),
      .SCHED_STORE_DEPTH(STORE_DEPTH)
  ) u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(s_awvalid),
      .s_axil_awready_o(s_awready),
      .s_axil_awaddr_i (s_awaddr),
      .s_axil_wvalid_i (s_wvalid),
      .s_axil_wready_o (s_wready),
      .s_axil_wdata_i  (s_wdata),
      .s_axil_wstrb_i  (s_wstrb),
      .s_axil_bvalid_o (s_bvalid),
      .s_axil_bready_i (s_bready),
      .s_axil_bresp_o  (s_bresp),
      .s_axil_arvalid_i(s_arvalid),
      .s_axil_arready_o(s_arready),
      .s_axil_araddr_i (s_araddr),
      .s_axil_rvalid_o (s_rvalid),
      .s_axil_rready_i (s_rready),
      .s_axil_rdata_o  (s_rdata),
      .s_axil_rresp_o  (s_rresp),
      .irq_o           (irq)
  );

  // RESULTS
  int errors = 0;
  string first_failure = "";

  function automatic void mismatch(input string msg);
    errors++;
    if (first_failure == "") first_failure = msg;
    $error("%s", msg);
  endfunction

  bit finished = 1'b0;

  task automatic finish_test(input string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason != "") begin
      if (first_failure == "") first_failure = reason;
      errors++;
      $error("%s", reason);
    end
    if (u_harness.u_mem.protocol_errors != 0 && first_failure == "")
      first_failure = "memory protocol error";
    if (errors == 0 && u_harness.u_mem.protocol_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_failure);
    $finish;
  endtask

  // REGISTER MAP FROM THE SOFTWARE HEADER
  int unsigned REG_ID, REG_VERSION, REG_PARAM0, REG_PARAM1, REG_CTRL, REG_STATUS;
  int unsigned REG_DRING_LO, REG_DRING_HI, REG_CRING_LO, REG_CRING_HI;
  int unsigned REG_RING_LOG2, REG_RING_HEAD, REG_RING_TAIL, REG_IRQ_STATUS, REG_IRQ_ENABLE;
  int unsigned REG_PERF_BUSY, REG_PERF_ADDS, REG_PERF_BATCHES, REG_PERF_SLOTS;
  int unsigned REG_SCRUB_CTRL, REG_SCRUB_INTERVAL, REG_CNT_ECC_CORR, REG_CNT_ECC_UNCORR;
  int unsigned REG_PASS_TIMEOUT;
  int unsigned CTRL_ENABLE, CTRL_ABORT, STATUS_BUSY, STATUS_PFAULT, STATUS_WERR, STATUS_HALTED;
  int unsigned IRQ_DONE, IRQ_ERROR, IRQ_PFAULT, IRQ_WERR;
  int unsigned REC_RETRIES;

  function automatic int unsigned header(input string name);
    int unsigned value = gv_tb_reg(name);
    if (value == 32'hFFFF_FFFF) mismatch($sformatf("register header has no %s", name));
    return value;
  endfunction

  task automatic load_header();
    REG_ID = header("ID");
    REG_VERSION = header("VERSION");
    REG_PARAM0 = header("PARAM0");
    REG_PARAM1 = header("PARAM1");
    REG_CTRL = header("CTRL");
    REG_STATUS = header("STATUS");
    REG_DRING_LO = header("DRING_BASE_LO");
    REG_DRING_HI = header("DRING_BASE_HI");
    REG_CRING_LO = header("CRING_BASE_LO");
    REG_CRING_HI = header("CRING_BASE_HI");
    REG_RING_LOG2 = header("RING_LOG2");
    REG_RING_HEAD = header("RING_HEAD");
    REG_RING_TAIL = header("RING_TAIL");
    REG_IRQ_STATUS = header("IRQ_STATUS");
    REG_IRQ_ENABLE = header("IRQ_ENABLE");
    REG_PERF_BUSY = header("PERF_BUSY_LO");
    REG_PERF_ADDS = header("PERF_ADDS_LO");
    REG_PERF_BATCHES = header("PERF_BATCHES");
    REG_PERF_SLOTS = header("PERF_SLOTS_LO");
    REG_SCRUB_CTRL = header("SCRUB_CTRL");
    REG_SCRUB_INTERVAL = header("SCRUB_INTERVAL");
    REG_PASS_TIMEOUT = header("PASS_TIMEOUT");
    REG_CNT_ECC_CORR = header("CNT_ECC_CORR");
    REG_CNT_ECC_UNCORR = header("CNT_ECC_UNCORR");
    CTRL_ENABLE = header("CTRL_ENABLE");
    CTRL_ABORT = header("CTRL_ABORT");
    STATUS_BUSY = header("STATUS_BUSY");
    STATUS_PFAULT = header("STATUS_PFAULT");
    STATUS_WERR = header("STATUS_WERR");
    STATUS_HALTED = header("STATUS_HALTED");
    IRQ_DONE = header("IRQ_DONE");
    IRQ_ERROR = header("IRQ_ERROR");
    IRQ_PFAULT = header("IRQ_PFAULT");
    IRQ_WERR = header("IRQ_WERR");
    REC_RETRIES = header("REC_RETRIES");
  endtask

  // HOST DRIVER
  initial begin
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    s_bready  = 1'b0;
    s_arvalid = 1'b0;
    s_rready  = 1'b0;
    s_awaddr  = '0;
    s_araddr  = '0;
    s_wdata   = '0;
    s_wstrb   = '0;
  end

  // BREADY and RREADY are driven only by this process, once a clock. Verilator commits two
  // nonblocking writes of one variable in one time step in the order of the statements in the
  // code, not in the order they ran, so a ready that one access dropped and the next raised in
  // the same step stayed low.
  int ready_percent = 50;  // chance of each ready being high in a cycle

  initial begin
    if ($value$plusargs("ready_percent=%d", ready_percent))
      ready_percent = ready_percent < 10 ? 10 : (ready_percent > 100 ? 100 : ready_percent);
  end

  always @(posedge clk) begin
    s_bready <= $urandom_range(99) < ready_percent;
    s_rready <= $urandom_range(99) < ready_percent;
  end

  task automatic reg_write(input int unsigned addr, input int unsigned data);
    s_awaddr  <= addr[AXIL_ADDR_BITS-1:0];
    s_awvalid <= 1'b1;
    s_wdata   <= data;
    s_wstrb   <= 4'hF;
    s_wvalid  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!s_awready);
        s_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_wready);
        s_wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!(s_bvalid && s_bready));
    if (s_bresp != RESP_OKAY) mismatch($sformatf("register write %h answered %0d", addr, s_bresp));
  endtask

  task automatic reg_read(input int unsigned addr, output int unsigned data);
    s_araddr  <= addr[AXIL_ADDR_BITS-1:0];
    s_arvalid <= 1'b1;
    do @(posedge clk); while (!s_arready);
    s_arvalid <= 1'b0;
    do @(posedge clk); while (!(s_rvalid && s_rready));
    data = s_rdata;
    if (s_rresp != RESP_OKAY) mismatch($sformatf("register read %h answered %0d", addr, s_rresp));
  endtask

  // From a random start state the internal reset may see no falling edge, so flops only clear
  // on the first clock and the design's own checks are held off until then.
  task automatic apply_reset(input int cycles);
    $assertoff(0, u_harness.dut);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    $asserton(0, u_harness.dut);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Every port must stay closed while the engine is in reset. The check waits two edges because
  // a flop that starts in reset from a random state sees no reset edge and clears on the clock.
  int reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges >= 2 && (s_awready || s_wready || s_arready || s_bvalid || s_rvalid ||
         u_harness.m_rready || u_harness.m_bready || u_harness.m_arvalid ||
         u_harness.m_awvalid || u_harness.m_wvalid))
      mismatch($sformatf(
               "during reset: ready %b%b%b%b%b valid %b%b%b%b%b (awready wready arready rready bready, arvalid awvalid wvalid bvalid rvalid)",
               s_awready,
               s_wready,
               s_arready,
               u_harness.m_rready,
               u_harness.m_bready,
               u_harness.m_arvalid,
               u_harness.m_awvalid,
               u_harness.m_wvalid,
               s_bvalid,
               s_rvalid
               ));
  end

  // EXPECTATIONS FROM THE CASE FILE
  localparam int OUT_EXACT = 0;
  localparam int OUT_CORRECTED = 1;
  localparam int OUT_RETRIED = 2;
  localparam int OUT_OK = 3;
  localparam int OUT_FLAGGED = 4;
  localparam int OUT_ANY = 5;

  logic [AXI_DATA_BITS-1:0] job_d0[int], job_d1[int];
  int job_reads[int], job_status[int], job_check[int];
  int job_outcome[int];  // OUT_*, exact unless a jobx line says otherwise
  bit job_werr[int];  // its first record write is answered with an error
  real job_rate[int];  // rate target of its passes after the first
  logic [AXI_DATA_BITS-1:0] rec_beat[int];  // seq * RECORD_BEATS + beat
  logic [31:0] rec_mask[int];
  int pass_base[int], pass_total[int];
  int pass_window[int], pass_adds[int], pass_nocc[int];
  logic [FE-1:0] exp_x[longint], exp_y[longint];
  int pass_next = 0;

  // JOB TRACKING
  int job_of_slot[int];
  int current_seq = -1;
  int passes_seen[int];
  int job_pass = -1;  // passes of the running job so far, retries included, minus one
  int start_seq = -1;
  int passes_started = 0;  // pass starts of the running job, timed-out passes included
  int drops_due = 0;  // responses still to hide
  bit arrays_read[int];
  bit job_upset[int];  // an upset was applied during the job
  int job_retries[int];  // retry count of its record, checked whatever the status
  longint unsigned dring_base, cring_base;
  int ring_mask = 0;
  int desc_reads = 0;

  // RATE AND REDUCTION TIMES
  int pass_number = 0;
  bit pass_read_seen = 1'b0;
  bit in_reduce = 1'b0;
  bit pass_upset = 1'b0;
  longint unsigned pass_first_read = 0;
  longint unsigned accum_cycle = 0;
  longint unsigned pass_mul_cycles = 0;
  bit reduce_open = 1'b0;
  longint unsigned reduce_start = 0;

  // Reduction results by client, and the reduction result that ends its longest gap (the
  // single inversion of the conversion), to place upsets in the reduction.
  int reduce_results[FMUL_CLIENTS];
  int reduce_gap = 0;
  int reduce_gap_index = 0;
  longint unsigned reduce_last_result = 0;

  function automatic void reduce_close(input string what);
    if (reduce_open) upset_rule_record();
    if (reduce_open)
      $display(
          "REDUCE pass=%0d cycles=%0d until=%s results=%0d,%0d,%0d,%0d,%0d longest_gap=%0d before=%0d",
          pass_number - 1,
          cycle - reduce_start,
          what,
          reduce_results[0],
          reduce_results[1],
          reduce_results[2],
          reduce_results[3],
          reduce_results[4],
          reduce_gap,
          reduce_gap_index + 1
      );
    reduce_open = 1'b0;
  endfunction

`ifndef GV_NETLIST
  // The netlist of the layout build has no inner names, so the probes of the multiplier
  // results, the buckets and the upset engine are left out under GV_NETLIST.
  always @(posedge clk) begin
    if (reduce_open && rst_n) begin
      for (int i = 0; i < FMUL_CLIENTS; i++)
      reduce_results[i] += u_harness.dut.u_fmul.res_valid_o[i];
      if (u_harness.dut.u_fmul.res_valid_o[FC_REDUCE]) begin
        if (reduce_results[FC_REDUCE] > 1 && cycle - reduce_last_result > reduce_gap) begin
          reduce_gap = int'(cycle - reduce_last_result);
          reduce_gap_index = reduce_results[FC_REDUCE] - 1;
        end
        reduce_last_result = cycle;
      end
    end
  end
`endif

  // HOST ACTIONS
  localparam int ACT_ABORT = 0;
  localparam int ACT_RESET = 1;
  localparam int ACT_DISABLE = 2;
  localparam int ACT_SCRUB = 3;
  localparam int ACT_TIMEOUT = 4;
  localparam int EV_START = 0;
  localparam int EV_DESC = 1;
  localparam int EV_READ = 2;
  localparam int EV_ACCUM = 3;
  localparam int EV_ABORT = 4;
  localparam int EV_HOLD = 5;

  typedef struct {
    int kind;
    int seq;
    int pass;
    int event_kind;
    int delay;
    int hold;
    int unsigned value;
    bit armed;
    bit done;
    longint unsigned due;
  } action_t;

  action_t actions[$];

  function automatic void host_event(input int event_kind, input int seq, input int pass);
    foreach (actions[i]) begin
      if (!actions[i].armed && !actions[i].done && actions[i].event_kind == event_kind &&
          (event_kind == EV_START || event_kind == EV_ABORT ||
           (actions[i].seq == seq && (event_kind == EV_DESC || actions[i].pass == pass)))) begin
        actions[i].armed = 1'b1;
        actions[i].due   = cycle + actions[i].delay;
      end
    end
  endfunction

  function automatic int action_due();
    foreach (actions[i])
    if (actions[i].armed && !actions[i].done && actions[i].due <= cycle) return i;
    return -1;
  endfunction

  // UPSETS
  typedef struct {
    int seq;
    int pass;
    int target;  // UPSET_BUCKET, UPSET_MUL, UPSET_LANDING, UPSET_PARK or UPSET_STORE
    bit mul;  // multiplier result
    bit landing;  // fetch RAM word, bucket 0 scalar, 1 point beat 0, 2 hold, 3 operand
    bit from_accum;  // counted from accum_done, else from the pass's first read
    bit follows;  // N cycles after the upset listed before it, on its bucket
    bit by_cycle;  // N is a cycle offset, else the N-th write or result
    bit by_share;  // N per mille of a clean pass's reduction results
    bit quiet;  // a bucket upset waits for its bucket to be quiet
    bit after_inversion;  // results counted after single inversion BUCKET of the pass
    int n;
    int bucket;  // -1 - K picks the K-th occupied bucket, modulo their number
    int client;  // -1 for any multiplier client
    int bit0;
    int bit1;  // -1 for a single-bit upset
    bit done;
    int count;
    logic [72*BW-1:0] last;
    longint unsigned applied;
    int applied_bucket;
  } upset_t;

  upset_t upsets[$];
  logic [FE-1:0] mul_forced;

  localparam int UPSET_BUCKET = 0;
  localparam int UPSET_MUL = 1;
  localparam int UPSET_LANDING = 2;
  localparam int UPSET_PARK = 3;  // parking slot of a bucket with a parked point
  localparam int UPSET_STORE = 4;  // collision store word of a parked point
  localparam int UPSET_POINT = 5;  // y of the N-th point that the scheduler takes in the pass
  logic [FE-1:0] point_forced;

  // UPSET TARGETS BY RULE
  // A multiplier upset can name its result by a rule that holds for any number of results: a
  // share (per mille) of the reduction results of the last clean pass of the same window, or the
  // N-th result after the K-th single inversion of the pass (the conversion and its redo).
  int clean_results[int];  // by window
  int inversions_seen = 0;

  function automatic int running_window();
    int seq = current_seq;
    if (seq < 0 || !passes_seen.exists(seq) || passes_seen[seq] == 0) return -1;
    if (job_status[seq] != 0 || job_check[seq] == 0) return -1;
    return pass_window[pass_base[seq]+passes_seen[seq]-1];
  endfunction

  function automatic void upset_rule_record();
    int window = running_window();
    if (window >= 0 && !job_upset[current_seq]) clean_results[window] = reduce_results[FC_REDUCE];
  endfunction

  function automatic bit upset_rule_live(input int i);
    if (upsets[i].after_inversion && inversions_seen != upsets[i].bucket) return 1'b0;
    if (upsets[i].by_share) begin
      int window = running_window();
      if (window < 0 || !clean_results.exists(window)) begin
        mismatch($sformatf("job %0d: no clean pass of window %0d to place upset %0d", current_seq,
                           window, i));
        upsets[i].done = 1'b1;
        return 1'b0;
      end
      upsets[i].n = (clean_results[window] * upsets[i].n + 999) / 1000;
      if (upsets[i].n < 1) upsets[i].n = 1;
      upsets[i].by_share = 1'b0;
      $display("NOTE upset %0d aims at reduction result %0d of %0d in window %0d", i, upsets[i].n,
               clean_results[window], window);
    end
    return 1'b1;
  endfunction

`ifndef GV_NETLIST
  always @(posedge clk) begin
    if (!rst_n || u_harness.dut.accum_done) inversions_seen = 0;
    else if (u_harness.dut.u_reduce.sinv_rsp_valid_i) inversions_seen++;
  end

  // A single inversion must never start on a window total that failed its acceptance test. This
  // copy of the design's own check stays on while upsets hold the design's checks off.
  tb_no_rejected_inversion :
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_harness.dut.u_reduce.sinv_req_valid_o |-> !u_harness.dut.u_reduce.fail_q)
  else mismatch("a single inversion started on a rejected window total");
`endif

  function automatic bit upset_live(input int i);
    if (upsets[i].follows && (i == 0 || !upsets[i-1].done)) return 1'b0;
    return !upsets[i].done && upsets[i].seq == current_seq && upsets[i].pass == job_pass &&
        (upsets[i].from_accum ? in_reduce : (pass_read_seen || in_reduce)) && upset_rule_live(i);
  endfunction

  function automatic longint unsigned upset_origin(input int i);
    if (upsets[i].follows) return upsets[i-1].applied;
    return upsets[i].from_accum ? accum_cycle : pass_first_read;
  endfunction

  // The design's own checks are held off from an upset to the end of its job, because an
  // upset value breaks their range invariants by construction.
  bit checks_held = 1'b0;

  function automatic void upset_applied(input int i, input string what);
    if (!checks_held) $assertoff(0, u_harness.dut);
    checks_held = 1'b1;
    upsets[i].done = 1'b1;
    upsets[i].applied = cycle;
    job_upset[current_seq] = 1'b1;
    pass_upset = 1'b1;
    $display("UPSET job=%0d pass=%0d cycle=%0d offset=%0d %s", current_seq, job_pass, cycle,
             cycle - upset_origin(i), what);
  endfunction

`ifndef GV_NETLIST
  function automatic int pick_occupied(input int draw);
    int count = 0;
    for (int b = 0; b < NB; b++) count += u_harness.dut.u_reduce.occupied_q[b];
    if (count == 0) return -1;
    draw = draw % count;
    for (int b = 0; b < NB; b++) begin
      if (u_harness.dut.u_reduce.occupied_q[b]) begin
        if (draw == 0) return b;
        draw--;
      end
    end
    return -1;
  endfunction

  function automatic bit sched_busy(input int b);
    return u_harness.dut.u_sched.u_table.u_busy.busy_q[b>>SCHED_BANK_BITS][b%(1<<SCHED_BANK_BITS)];
  endfunction

  // QUIET BUCKETS
  // A quiet bucket is occupied, holds the entry of its last write with no upset in it, and has
  // no access in the reduction's access pipeline, no pending scrub write-back, no scheduler read
  // that waits for its write and no read of the reduction yet. The next access of a quiet bucket
  // is a read, so an upset placed there is found by the first read of a clean entry.
  bit bucket_flipped[int];  // an upset since the last write of the bucket
  bit bucket_open[int];  // a scheduler read whose write has not landed
  bit bucket_reduced[int];  // read by the reduction in this pass

  // Codes of the reduction's access source and scrubber state, which the testbench cannot import
  localparam int ACCESS_FROM_REDUCTION = 1;
  localparam int SCRUB_AWAITS_RESPONSE = 5;  // and 6 awaits the write-back

  always @(posedge clk) begin
    if (!rst_n || u_harness.dut.u_reduce.flush_i) begin
      bucket_flipped.delete();
      bucket_open.delete();
      bucket_reduced.delete();
    end else begin
      if (u_harness.dut.u_reduce.pass_start_i) bucket_reduced.delete();
      if (u_harness.dut.u_reduce.b_q.valid &&
          int'(u_harness.dut.u_reduce.b_q.source) == ACCESS_FROM_REDUCTION)
        bucket_reduced[int'(u_harness.dut.u_reduce.b_q.bucket)] = 1'b1;
      if (u_harness.dut.u_reduce.u_bucket_ram.req_i && u_harness.dut.u_reduce.u_bucket_ram.we_i)
        bucket_flipped.delete(int'(u_harness.dut.u_reduce.u_bucket_ram.addr_i));
      if (u_harness.dut.u_reduce.landed_valid_o)
        bucket_open.delete(int'(u_harness.dut.u_reduce.landed_bucket_o));
      if (u_harness.dut.u_reduce.brd_valid_i && u_harness.dut.u_reduce.brd_ready_o)
        bucket_open[int'(u_harness.dut.u_reduce.brd_bucket_i)] = 1'b1;
    end
  end

  function automatic bit reduce_access_on(input int b);
    if (u_harness.dut.u_reduce.grant.valid && u_harness.dut.u_reduce.grant.bucket == b) return 1'b1;
    if (u_harness.dut.u_reduce.a_q.valid && u_harness.dut.u_reduce.a_q.bucket == b) return 1'b1;
    if (u_harness.dut.u_reduce.b_q.valid && u_harness.dut.u_reduce.b_q.bucket == b) return 1'b1;
    if (u_harness.dut.u_reduce.c_q.valid && u_harness.dut.u_reduce.c_q.bucket == b) return 1'b1;
    if (u_harness.dut.u_reduce.d_q.valid && u_harness.dut.u_reduce.d_q.bucket == b) return 1'b1;
    if (u_harness.dut.u_reduce.e_q.valid && u_harness.dut.u_reduce.e_q.bucket == b) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit scrub_holds(input int b);
    return int'(u_harness.dut.u_reduce.scrub_state_q) >= SCRUB_AWAITS_RESPONSE &&
        u_harness.dut.u_reduce.scrub_bucket_q == b;
  endfunction

  function automatic bit bucket_quiet(input int b);
    if (!u_harness.dut.u_reduce.occupied_q[b]) return 1'b0;
    if (bucket_flipped.exists(b) || bucket_open.exists(b) || bucket_reduced.exists(b)) return 1'b0;
    if (reduce_access_on(b) || scrub_holds(b)) return 1'b0;
    return !sched_busy(b) && sched_slot_quiet(b);
  endfunction
`endif

  // SCHEDULER EVENTS
  // A case can require that an event was seen, so that it keeps reaching the path it aims at.
  int sched_events[string];
  string sched_required[$];
  int store_peak = 0;  // collision store entries in use

`ifndef GV_NETLIST
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.dut.u_sched.u_table.do_wait_entry) sched_events["entry_wait"]++;
      if (u_harness.dut.u_sched.store_full) sched_events["store_full"]++;
      if (u_harness.dut.u_sched.parity_error) sched_events["parity_error"]++;
      if (!u_harness.dut.u_sched.u_table.result_ready) sched_events["result_full"]++;
      if (u_harness.dut.u_padd.out_valid_q && !u_harness.dut.u_padd.out_fire &&
          !u_harness.dut.u_padd.flush_i)
        sched_events["adder_stall"]++;
      if (int'(u_harness.dut.u_sched.u_table.u_store.never_used_q) -
          int'(u_harness.dut.u_sched.u_table.u_store.free_count) > store_peak)
        store_peak = int'(u_harness.dut.u_sched.u_table.u_store.never_used_q) -
            int'(u_harness.dut.u_sched.u_table.u_store.free_count);
      if (u_harness.dut.u_sched.u_classify.stage4_valid_q && u_harness.dut.u_sched.u_classify.failed) begin
        if (u_harness.dut.u_sched.u_classify.stage4_pair_q) begin
          sched_events["pair_mismatch"]++;
          $display("NOTE job %0d: equal x and another y against a parked point", current_seq);
        end else if (u_harness.dut.u_sched.u_classify.stage4_occupied_q) begin
          sched_events["bucket_mismatch"]++;
          $display("NOTE job %0d: equal x and another y against a bucket", current_seq);
        end
      end
    end
  end

`endif

  function automatic void sched_events_check();
    $display("METRIC sched store_peak=%0d of %0d", store_peak, STORE_DEPTH);
    foreach (sched_events[name]) $display("METRIC sched %s=%0d", name, sched_events[name]);
    foreach (sched_required[i])
    if (!sched_events.exists(sched_required[i]))
      mismatch($sformatf("scheduler event %s was never seen", sched_required[i]));
  endfunction

  // BACK-TO-BACK ARRAY READS
  // +read_pairs_min=N fails the run unless at least N scalar or point read requests are
  // accepted on the cycle right after another one. A case that sets it runs with no
  // backpressure, so that the fetch is the only limit on the request rate.
  int read_pairs_min = -1;
  int read_pairs = 0;
  bit array_read_last = 1'b0;

  initial void'($value$plusargs("read_pairs_min=%d", read_pairs_min));

  always @(posedge clk) begin
    automatic bit array_read = rst_n && u_harness.m_arvalid && u_harness.m_arready &&
        (u_harness.m_arid == ID_SCALAR || u_harness.m_arid == ID_POINT);
    if (array_read && array_read_last) read_pairs++;
    array_read_last <= array_read;
  end

  function automatic void read_pairs_check();
    if (read_pairs_min < 0) return;
    $display("METRIC reads back_to_back=%0d", read_pairs);
    if (read_pairs < read_pairs_min)
      mismatch($sformatf("%0d array read requests followed another in the next cycle, the case needs %0d",
                         read_pairs, read_pairs_min));
  endfunction

`ifndef GV_NETLIST
  // A parking slot that the table stages hold or wrote in the last three cycles may be
  // overwritten before it is read again, so it is not chosen.
  function automatic bit sched_slot_quiet(input int b);
    if (u_harness.dut.u_sched.u_table.first_q.valid && u_harness.dut.u_sched.u_table.first_q.bucket == b)
      return 0;
    if (u_harness.dut.u_sched.u_table.second_q.valid && u_harness.dut.u_sched.u_table.second_q.bucket == b)
      return 0;
    if (u_harness.dut.u_sched.u_table.third_q.valid && u_harness.dut.u_sched.u_table.third_q.bucket == b)
      return 0;
    if (u_harness.dut.u_sched.u_table.history0_q.valid && u_harness.dut.u_sched.u_table.history0_q.bucket == b)
      return 0;
    if (u_harness.dut.u_sched.u_table.history1_q.valid && u_harness.dut.u_sched.u_table.history1_q.bucket == b)
      return 0;
    if (u_harness.dut.u_sched.u_table.history2_q.valid && u_harness.dut.u_sched.u_table.history2_q.bucket == b)
      return 0;
    return 1;
  endfunction

  // SCHEDULER UPSETS
  // The first bucket found busy with a parked point, and quiet in the table stages, takes the
  // upset, in its parking slot or in the collision store word of the parked point.
  function automatic bit sched_upset(input int i);
    for (int b = 0; b < NB; b++) begin
      automatic logic [SCHED_PARK_BITS-1:0] slot = u_harness.dut.u_sched.u_table.u_parking.mem[b];
      automatic int entry = int'(slot[SCHED_PARK_BITS-2:1]);
      if (!sched_busy(b) || !slot[SCHED_PARK_BITS-1] || $isunknown(slot)) continue;
      if (!sched_slot_quiet(b)) continue;
      if (upsets[i].target == UPSET_PARK) begin
        slot[upsets[i].bit0] = ~slot[upsets[i].bit0];
        u_harness.dut.u_sched.u_table.u_parking.mem[b] = slot;
        upset_applied(i, $sformatf("parking slot of bucket %0d bit=%0d", b, upsets[i].bit0));
      end else begin
        automatic logic [2*FE:0] word = u_harness.dut.u_sched.u_table.u_store.u_words.mem[entry];
        word[upsets[i].bit0] = ~word[upsets[i].bit0];
        u_harness.dut.u_sched.u_table.u_store.u_words.mem[entry] = word;
        upset_applied(i, $sformatf("store entry %0d of bucket %0d bit=%0d", entry, b, upsets[i].bit0
                      ));
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Upsets are applied at the falling edge, so that a forced result is what every consumer
  // samples at the next rising edge. The force is released in the inactive region of that edge,
  // before its nonblocking updates, so the following result is not held at the forced value.
  initial begin : upset_engine
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      for (int i = 0; i < upsets.size(); i++) begin
        if (!upset_live(i)) continue;
        if (upsets[i].target == UPSET_POINT) begin
          if (!(u_harness.dut.u_sched.pt_valid_i && u_harness.dut.u_sched.pt_ready_o)) continue;
          if (upsets[i].count < 0) upsets[i].count = 0;
          upsets[i].count++;
          if (upsets[i].count < upsets[i].n) continue;
          point_forced = u_harness.dut.pt_y;
          point_forced[upsets[i].bit0] = ~point_forced[upsets[i].bit0];
          upset_applied(i, $sformatf("point y bit=%0d", upsets[i].bit0));
          force u_harness.dut.pt_y = point_forced;
          @(posedge clk);
          #0 release u_harness.dut.pt_y;
          break;
        end
        if (upsets[i].target == UPSET_PARK || upsets[i].target == UPSET_STORE) begin
          if (cycle < upset_origin(i) + upsets[i].n) continue;
          if (sched_upset(i)) break;
          continue;
        end
        if (upsets[i].landing) begin
          // Flip the word one cycle after its write lands, before it can be read out.
          automatic bit written;
          automatic int slot;
          case (upsets[i].bucket)
            0: begin
              written = u_harness.dut.u_ingest.u_land.u_scalar_ram.we_i;
              slot = int'(u_harness.dut.u_ingest.u_land.u_scalar_ram.waddr_i);
            end
            1: begin
              written = u_harness.dut.u_ingest.u_land.g_point_bank[0].u_point_ram.we_i;
              slot = int'(u_harness.dut.u_ingest.u_land.g_point_bank[0].u_point_ram.waddr_i);
            end
            2: begin
              written = u_harness.dut.u_ingest.u_curve.u_elem_ram.we_i;
              slot = int'(u_harness.dut.u_ingest.u_curve.u_elem_ram.waddr_i);
            end
            default: begin
              written = u_harness.dut.u_ingest.u_curve.u_operand_ram.we_i;
              slot = int'(u_harness.dut.u_ingest.u_curve.u_operand_ram.waddr_i);
            end
          endcase
          if (!written) continue;
          upsets[i].count++;
          if (upsets[i].count < upsets[i].n) continue;
          @(negedge clk);
          case (upsets[i].bucket)
            0:
            u_harness.dut.u_ingest.u_land.u_scalar_ram.mem[slot][upsets[i].bit0] =
                ~u_harness.dut.u_ingest.u_land.u_scalar_ram.mem[slot][upsets[i].bit0];
            1:
            u_harness.dut.u_ingest.u_land.g_point_bank[0].u_point_ram.mem[slot][upsets[i].bit0] =
                ~u_harness.dut.u_ingest.u_land.g_point_bank[0].u_point_ram.mem[slot][upsets[i].bit0];
            2:
            u_harness.dut.u_ingest.u_curve.u_elem_ram.mem[slot][upsets[i].bit0] =
                ~u_harness.dut.u_ingest.u_curve.u_elem_ram.mem[slot][upsets[i].bit0];
            default:
            u_harness.dut.u_ingest.u_curve.u_operand_ram.mem[slot][upsets[i].bit0] =
                ~u_harness.dut.u_ingest.u_curve.u_operand_ram.mem[slot][upsets[i].bit0];
          endcase
          upset_applied(i, $sformatf(
                        "landing ram=%0d slot=%0d bit=%0d", upsets[i].bucket, slot, upsets[i].bit0
                        ));
          break;
        end else if (!upsets[i].mul) begin
          automatic int b = upsets[i].bucket;
          logic [72*BW-1:0] entry;
          if (!upsets[i].by_cycle) begin
            entry = u_harness.dut.u_reduce.u_bucket_ram.mem[b];
            if (upsets[i].count < 0) upsets[i].count = 0;
            else if (entry !== upsets[i].last) upsets[i].count++;
            upsets[i].last = entry;
            if (upsets[i].count < upsets[i].n) continue;
          end else begin
            if (cycle < upset_origin(i) + upsets[i].n) continue;
            if (upsets[i].follows) b = upsets[i-1].applied_bucket;
            else if (b < 0) b = pick_occupied(-1 - b);
            if (b < 0) continue;
            entry = u_harness.dut.u_reduce.u_bucket_ram.mem[b];
          end

          if (upsets[i].quiet && !bucket_quiet(b)) continue;

          // A follow-up upset must meet its bucket before the reduction reads it.
          if (upsets[i].follows && in_reduce)
            mismatch($sformatf(
                     "job %0d: upset %0d cycles after the previous one came after accum_done",
                     current_seq,
                     upsets[i].n
                     ));
          upsets[i].applied_bucket = b;
          entry[upsets[i].bit0] = ~entry[upsets[i].bit0];
          if (upsets[i].bit1 >= 0) entry[upsets[i].bit1] = ~entry[upsets[i].bit1];
          u_harness.dut.u_reduce.u_bucket_ram.mem[b] = entry;
          bucket_flipped[b] = 1'b1;
          upset_applied(i, $sformatf(
                        "bucket=%0d occupied=%0d bits=%0d,%0d",
                        b,
                        u_harness.dut.u_reduce.occupied_q[b],
                        upsets[i].bit0,
                        upsets[i].bit1
                        ));
        end else begin
          automatic
          bit
          valid = upsets[i].client < 0 ? |u_harness.dut.u_fmul.res_valid_o :
              u_harness.dut.u_fmul.res_valid_o[upsets[i].client];
          if (!valid) continue;
          if (upsets[i].by_cycle) begin
            if (cycle < upset_origin(i) + upsets[i].n) continue;
          end else begin
            upsets[i].count++;
            if (upsets[i].count < upsets[i].n) continue;
          end
          mul_forced = u_harness.dut.u_fmul.res_data_o;
          mul_forced[upsets[i].bit0] = ~mul_forced[upsets[i].bit0];
          upset_applied(i, $sformatf(
                        "result valid=%b bit=%0d", u_harness.dut.u_fmul.res_valid_o, upsets[i].bit0
                        ));
          force u_harness.dut.u_fmul.res_data_o = mul_forced;
          @(posedge clk);
          #0 release u_harness.dut.u_fmul.res_data_o;
          @(negedge clk);
          if (|u_harness.dut.u_fmul.res_valid_o && u_harness.dut.u_fmul.res_data_o === mul_forced)
            mismatch("forced multiplier result held into the next cycle");
          break;
        end
      end
    end
  end

`endif

  // READ HOLDS
  // A hold stops every read beat of the memory from the edge after the NTH array read request
  // (by_beats clear) or the NTH array read beat of pass PASS of job SEQ, for CYCLES cycles. The
  // memory's flag is set with a nonblocking write, so that the memory sees it at the same edge in
  // every simulator, and a beat that the memory starts at that edge still goes out.
  typedef struct {
    int seq;
    int pass;
    bit by_beats;
    int nth;
    int cycles;
    bit done;
  } read_hold_t;

  read_hold_t read_holds[$];
  int pass_array_reads = 0;  // array read requests of the running pass
  int pass_array_beats = 0;
  bit read_held = 1'b0;
  longint unsigned read_hold_end = 0;

  function automatic bit read_hold_due(input bit by_beats);
    foreach (read_holds[i]) begin
      if (read_holds[i].done || read_holds[i].seq != current_seq ||
          read_holds[i].pass != job_pass || read_holds[i].by_beats != by_beats ||
          read_holds[i].nth != (by_beats ? pass_array_beats : pass_array_reads))
        continue;
      read_holds[i].done = 1'b1;
      read_held = 1'b1;
      read_hold_end = cycle + read_holds[i].cycles;
      $display("NOTE memory holds every read beat after array read %0d and beat %0d of job %0d pass %0d for %0d cycles, cycle %0d",
               pass_array_reads, pass_array_beats, current_seq, job_pass, read_holds[i].cycles,
               cycle);
      host_event(EV_HOLD, current_seq, job_pass);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // PASS MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (read_held && cycle >= read_hold_end) begin
        read_held = 1'b0;
        u_harness.u_mem.read_hold <= 1'b0;
        $display("NOTE memory answers the held reads, cycle %0d", cycle);
      end
      if (u_harness.m_arvalid && !pass_read_seen &&
          (u_harness.m_arid == ID_SCALAR || u_harness.m_arid == ID_POINT)) begin
        pass_read_seen = 1'b1;
        pass_array_reads = 0;
        pass_array_beats = 0;
        pass_first_read = cycle;
        in_reduce = 1'b0;
        pass_upset = 1'b0;
        pass_mul_cycles = 0;
        job_pass++;
        u_harness.u_mem.restart_peak();
        foreach (upsets[i]) begin
          if (upsets[i].seq == current_seq && upsets[i].pass == job_pass && !upsets[i].by_cycle)
            upsets[i].count = (upsets[i].mul || upsets[i].landing) ? 0 : -1;
        end
        reduce_close("read");
        host_event(EV_READ, current_seq, job_pass);
      end
`ifndef GV_NETLIST
      if (pass_read_seen && !in_reduce && |u_harness.dut.u_fmul.res_valid_o) pass_mul_cycles++;
`endif
      if (u_harness.m_arvalid && u_harness.m_arready) begin
        if (u_harness.m_arid == ID_DESC) begin
          longint unsigned slot;
          slot = (u_harness.m_araddr - dring_base) >> 6;
          desc_reads++;
          if (u_harness.m_araddr < dring_base || slot > ring_mask || u_harness.m_araddr[5:0] != 0)
            mismatch($sformatf("descriptor read at %h outside the ring", u_harness.m_araddr));
          else if (!job_of_slot.exists(int'(slot)))
            mismatch($sformatf("descriptor read of slot %0d that holds no posted job", slot));
          else begin
            if (checks_held) $asserton(0, u_harness.dut);
            checks_held = 1'b0;
            current_seq = job_of_slot[int'(slot)];
            passes_seen[current_seq] = 0;
            arrays_read[current_seq] = 1'b0;
            job_pass = -1;
            host_event(EV_DESC, current_seq, 0);
          end
          pass_read_seen = 1'b0;
          in_reduce = 1'b0;
        end else if (current_seq >= 0) begin
          arrays_read[current_seq] = 1'b1;
          pass_array_reads++;
          if (read_hold_due(1'b0)) u_harness.u_mem.read_hold <= 1'b1;
          if (job_reads[current_seq] == 0)
            mismatch($sformatf("job %0d reads an array at %h", current_seq, u_harness.m_araddr));
        end
      end
      if (u_harness.m_rvalid && u_harness.m_rready && u_harness.m_rid != ID_DESC &&
          pass_read_seen) begin
        pass_array_beats++;
        if (read_hold_due(1'b1)) u_harness.u_mem.read_hold <= 1'b1;
      end
      if (u_harness.m_awvalid && u_harness.m_awready) begin
        reduce_close("record");
        in_reduce = 1'b0;
      end
`ifndef GV_NETLIST
      if (u_harness.dut.accum_done) begin
        accum_check();
        pass_read_seen = 1'b0;
        reduce_open = 1'b1;
        reduce_start = cycle;
        reduce_results = '{default: 0};
        reduce_gap = 0;
        reduce_gap_index = 0;
        reduce_last_result = cycle;
        in_reduce = 1'b1;
        accum_cycle = cycle;
        host_event(EV_ACCUM, current_seq, job_pass);
      end
      // A pass stopped before its accumulation ended is rerun, and the rerun counts as a pass.
      if (u_harness.dut.flush) pass_read_seen = 1'b0;
`endif
    end else begin
      pass_read_seen = 1'b0;
      in_reduce = 1'b0;
      reduce_open = 1'b0;
      read_held = 1'b0;
      u_harness.u_mem.read_hold <= 1'b0;
    end
  end

`ifndef GV_NETLIST
  // BUCKET CHECK
  function automatic void bucket_entry(input int b, output logic occupied, output logic [FE-1:0] x,
                                       output logic [FE-1:0] y);
    logic [72*BW-1:0] entry;
    logic [64*BW-1:0] data;
    entry = u_harness.dut.u_reduce.u_bucket_ram.mem[b];
    for (int k = 0; k < BW; k++) data[64*k+:64] = entry[72*k+:64];
    x = data[FE-1:0];
    y = data[2*FE-1:FE];
    occupied = u_harness.dut.u_reduce.occupied_q[b];
  endfunction

  function automatic int bucket_compare(input int seq, input int pid, input bit show,
                                        output int occupied_count);
    int shown = 0;
    int bad = 0;
    occupied_count = 0;
    for (int b = 0; b < NB; b++) begin
      logic occupied;
      logic [FE-1:0] x, y;
      longint key = (longint'(pid) << 16) | b;
      bit expected = exp_x.exists(key);
      bucket_entry(b, occupied, x, y);
      occupied_count += occupied;
      if (occupied !== expected || (expected && (x !== exp_x[key] || y !== exp_y[key]))) begin
        bad++;
        if (show && shown < MAX_SHOWN) begin
          shown++;
          if (expected)
            $display(
                "BUCKET job=%0d window=%0d bucket=%0d expected x=%h y=%h seen occupied=%0d x=%h y=%h",
                seq,
                pass_window[pid],
                b,
                exp_x[key],
                exp_y[key],
                occupied,
                x,
                y
            );
          else
            $display(
                "BUCKET job=%0d window=%0d bucket=%0d expected empty seen occupied=%0d x=%h y=%h",
                seq,
                pass_window[pid],
                b,
                occupied,
                x,
                y
            );
        end
      end
    end
    return bad;
  endfunction

  // A pass that repeats the previous window is a retry, and buckets that an upset has touched
  // are reported but do not fail the case, because the engine must catch them on its own.
  function automatic void accum_check();
    int seq = current_seq;
    int pid, bad, occupied_count, dummy;
    real rate;
    longint unsigned cycles = cycle - pass_first_read;

    if (seq < 0) begin
      mismatch("accum_done with no job running");
      return;
    end
    if (job_status[seq] != 0 || job_check[seq] == 0) begin
      $display("NOTE pass of job %0d with status %0d, buckets not checked", seq, job_status[seq]);
      return;
    end
    if (passes_seen[seq] >= pass_total[seq] && !job_upset[seq]) begin
      mismatch($sformatf(
               "job %0d: pass %0d beyond its %0d windows", seq, passes_seen[seq], pass_total[seq]));
      return;
    end
    pid = pass_base[seq] + passes_seen[seq];

    bad = passes_seen[seq] < pass_total[seq] ? bucket_compare(seq, pid, 1'b0, occupied_count) : NB;
    if (bad != 0 && job_upset[seq] && passes_seen[seq] > 0 && bucket_compare(
            seq, pid - 1, 1'b0, dummy
        ) == 0) begin
      $display("NOTE job %0d pass %0d repeats window %0d", seq, job_pass, pass_window[pid-1]);
      pid--;
      passes_seen[seq]--;
      bad = 0;
    end else if (bad != 0 && pass_upset) begin
      $display("NOTE job %0d window %0d: %0d buckets differ after an upset", seq, pass_window[pid],
               bad);
      bad = 0;
    end else if (bad != 0) begin
      void'(bucket_compare(seq, pid, 1'b1, occupied_count));
      mismatch($sformatf(
               "job %0d window %0d: %0d of %0d buckets differ (%0d occupied, %0d expected)",
               seq,
               pass_window[pid],
               bad,
               NB,
               occupied_count,
               pass_nocc[pid]
               ));
    end

    rate = cycles == 0 ? 0.0 : real'(pass_adds[pid]) / real'(cycles);
    $display(
        "RATE pass=%0d window=%0d adds=%0d cycles=%0d rate=%0.4f first_pass=%0d mul_util=%0.3f reads_peak=%0d",
        pass_number, pass_window[pid], pass_adds[pid], cycles, rate, passes_seen[seq] == 0,
        cycles == 0 ? 0.0 : real'(pass_mul_cycles) / real'(cycles), u_harness.u_mem.window_peak);
    if (job_rate.exists(seq) && passes_seen[seq] > 0 && !pass_upset && rate < job_rate[seq])
      mismatch($sformatf(
               "job %0d window %0d: rate %0.4f below the target %0.4f",
               seq,
               pass_window[pid],
               rate,
               job_rate[seq]
               ));
    passes_seen[seq]++;
    pass_number++;
  endfunction
`endif

  // RECORD CHECK
  function automatic string outcome_name(input int outcome);
    case (outcome)
      OUT_CORRECTED: return "corrected";
      OUT_RETRIED: return "retried";
      OUT_FLAGGED: return "flagged";
      default: return "escape";
    endcase
  endfunction

  // Returns the status of the record in host memory.
  task automatic check_record(input int slot, output int status);
    int seq = job_of_slot[slot];
    longint unsigned addr = cring_base + slot * RECORD_BYTES;
    logic [AXI_DATA_BITS-1:0] seen[RECORD_BEATS];
    logic [AXI_DATA_BITS-1:0] retry_mask = '0;
    int bad = 0;
    int retries;
    bit result_bad = 1'b0;
    bit refused;  // bad input as the model has it, reached after an upset

    for (int i = 0; i < RECORD_BEATS; i++)
      seen[i] = u_harness.u_mem.read_beat(addr + i * BEAT_BYTES);
    status  = int'(seen[0][3:0]);
    retries = int'(seen[0][8*REC_RETRIES+:32]);
    if (job_check[seq] == 0) return;
    if (job_retries.exists(seq) && retries != job_retries[seq])
      mismatch($sformatf(
               "job %0d: record gives %0d retries, expected %0d", seq, retries, job_retries[seq]));
    foreach (upsets[i])
      if (upsets[i].seq == seq && !upsets[i].done)
        mismatch($sformatf("job %0d: an upset for pass %0d was never applied", seq, upsets[i].pass
                 ));
    if (job_outcome[seq] != OUT_EXACT) retry_mask[8*REC_RETRIES+:32] = '1;
    refused = status == header("ST_BAD_INPUT") && status == job_status[seq];

    // RECORD AS THE MODEL HAS IT
    if (job_outcome[seq] == OUT_EXACT || status == 0 || refused) begin
      for (int i = 0; i < RECORD_BEATS; i++) begin
        logic [AXI_DATA_BITS-1:0] want = rec_beat[seq*RECORD_BEATS+i];
        logic [AXI_DATA_BITS-1:0] mask = '1;
        if (i == 0) mask[31:0] = rec_mask[seq];
        if (i == 0) mask &= ~retry_mask;
        if ((seen[i] & mask) !== (want & mask)) begin
          bad++;
          if (i >= 1) result_bad = 1'b1;
          $display("RECORD job=%0d beat=%0d expected %h", seq, i, want);
          $display("RECORD job=%0d beat=%0d seen     %h", seq, i, seen[i]);
        end
      end
    end

    // OUTCOME OF A JOB WITH AN UPSET
    if (job_outcome[seq] != OUT_EXACT) begin
      int outcome;
      if (status == 0) outcome = result_bad ? OUT_ANY : retries == 0 ? OUT_CORRECTED : OUT_RETRIED;
      else if (refused) outcome = retries == 0 ? OUT_CORRECTED : OUT_RETRIED;
      else if (status == header("ST_PERM_FAULT")) begin
        outcome = OUT_FLAGGED;
        bad = 0;
        if (seen[0][127:32] !== rec_beat[seq*RECORD_BEATS][127:32] || seen[0][255:160] !== '0 ||
            seen[1] !== '0 || seen[2] !== '0 || seen[3] !== '0) begin
          bad++;
          $display("RECORD job=%0d permanent fault record %h %h", seq, seen[0], seen[1]);
        end
      end else begin
        outcome = -1;
        bad++;
        $display("RECORD job=%0d status %0d after an upset", seq, status);
      end
      $display("OUTCOME job=%0d class=%s status=%0d retries=%0d upset=%0d", seq,
               outcome < 0 ? "other" : outcome_name(outcome), status, retries, job_upset[seq]);
      if (outcome == OUT_ANY)
        mismatch($sformatf("job %0d: escape, a wrong sum reported as OK", seq));
      else if (outcome >= 0 && job_outcome[seq] != OUT_ANY && outcome != job_outcome[seq] &&
               !(job_outcome[seq] == OUT_OK && outcome <= OUT_RETRIED))
        mismatch($sformatf(
                 "job %0d: %s, expected %s",
                 seq,
                 outcome_name(
                     outcome
                 ),
                 job_outcome[seq] == OUT_OK ? "a correct sum" : outcome_name(
                     job_outcome[seq]
                 )
                 ));
    end
    if (bad != 0) mismatch($sformatf("job %0d: completion record differs", seq));
`ifndef GV_NETLIST
    if (status == 0 && job_status[seq] == 0 && job_reads[seq] != 0 &&
        passes_seen[seq] != pass_total[seq])
      mismatch($sformatf(
               "job %0d: %0d passes ended, expected %0d", seq, passes_seen[seq], pass_total[seq]));
`endif
    if (job_status[seq] == 0 && job_reads[seq] != 0 && !arrays_read[seq])
      mismatch($sformatf("job %0d completed without reading its arrays", seq));
  endtask

  // FAULT COUNTERS OF A PHASE
  string count_name[$];
  int unsigned count_addr[$], count_start[$];
  int count_min[$], count_max[$];

  task automatic counters_check();
    foreach (count_name[i]) begin
      int unsigned value;
      reg_read(count_addr[i], value);
      value -= count_start[i];
      $display("COUNT %s=%0d", count_name[i], value);
      if (value < count_min[i] || (count_max[i] >= 0 && value > count_max[i]))
        mismatch(
            $sformatf(
            "%s counted %0d, expected %0d to %0d", count_name[i], value, count_min[i], count_max[i]
            ));
    end
  endtask

  // HALTED RING
  // The ring must stay put while a halt flag is set, and resume once the host clears it.
  task automatic halt_check(input int unsigned flag, input int seq, input int unsigned head);
    int unsigned value, new_head;
    int reads_before;
    reg_read(REG_STATUS, value);
    if ((value & flag) == 0 || (value & STATUS_HALTED) == 0)
      mismatch($sformatf("job %0d: STATUS %h, expected the flag %h and HALTED", seq, value, flag));
    reads_before = desc_reads;
    repeat (HALT_HOLD) @(posedge clk);
    reg_read(REG_RING_HEAD, new_head);
    if (desc_reads != reads_before || new_head != head)
      mismatch($sformatf(
               "ring moved while halted: %0d descriptor reads, head %0d to %0d",
               desc_reads - reads_before,
               head,
               new_head
               ));
    if (flag == STATUS_WERR) begin
      u_harness.u_mem.remove_errors(cring_base + head * RECORD_BYTES,
                                    cring_base + (head + 1) * RECORD_BYTES);
      job_werr[seq] = 1'b0;
    end
    reg_write(REG_STATUS, flag);
    reg_read(REG_STATUS, value);
    if ((value & (flag | STATUS_HALTED)) != 0)
      mismatch($sformatf("STATUS %h after the host cleared %h", value, flag));
    $display("NOTE ring halted for job %0d and resumed after the host cleared %h", seq, flag);
  endtask

  // PHASE
  localparam int HALT_HOLD = 2000;
  int phase_jobs[$];
  int phase_log2, phase_reset, phase_abort;
  bit phase_scrub = 1'b0;
  int unsigned phase_scrub_ctrl, phase_scrub_interval;

  task automatic scrub_write(input int unsigned ctrl, input int unsigned interval);
    int unsigned value;
    reg_write(REG_SCRUB_INTERVAL, interval);
    reg_write(REG_SCRUB_CTRL, ctrl);
    reg_read(REG_SCRUB_INTERVAL, value);
    if (value != interval)
      mismatch($sformatf("SCRUB_INTERVAL reads %h, written %h", value, interval));
    reg_read(REG_SCRUB_CTRL, value);
    if (value != (ctrl & header("SCRUB_ENABLE")))
      mismatch($sformatf("SCRUB_CTRL reads %h, written %h", value, ctrl));
  endtask

  // PASS TIME-OUT
  // A case can lower PASS_TIMEOUT so that a hung pass ends within its watchdog. It is written
  // before every phase, because a reset between phases restores the reset value.
  bit pass_timeout_set = 1'b0;
  int unsigned pass_timeout;

  task automatic timeout_write(input int unsigned timeout);
    int unsigned value;
    reg_write(REG_PASS_TIMEOUT, timeout);
    reg_read(REG_PASS_TIMEOUT, value);
    if (value != timeout) mismatch($sformatf("PASS_TIMEOUT reads %h, written %h", value, timeout));
  endtask

  task automatic run_phase();
    int unsigned value, irq_bits, head, new_head, tail;
    int unsigned owed = 0;  // causes of completions whose bit has not been read yet
    int unsigned ctrl = CTRL_ENABLE;
    int posted = 0;
    int done = 0;
    longint unsigned start = 0;
    bit started = 1'b0;
    bit aborted = 1'b0;
    bit disabled = 1'b0;
    int disable_hold = 0;
    int size = 1 << phase_log2;

    ring_mask = size - 1;
    job_of_slot.delete();
    current_seq = -1;
    reg_write(REG_DRING_LO, dring_base[31:0]);
    reg_write(REG_DRING_HI, dring_base[63:32]);
    reg_write(REG_CRING_LO, cring_base[31:0]);
    reg_write(REG_CRING_HI, cring_base[63:32]);
    reg_write(REG_RING_LOG2, phase_log2);
    reg_read(REG_RING_LOG2, value);
    if (value != phase_log2) mismatch($sformatf("RING_LOG2 reads %0d", value));
    reg_write(REG_IRQ_ENABLE, IRQ_DONE | IRQ_ERROR | IRQ_PFAULT | IRQ_WERR);
    if (phase_scrub) scrub_write(phase_scrub_ctrl, phase_scrub_interval);
    if (pass_timeout_set) timeout_write(pass_timeout);
    reg_write(REG_CTRL, ctrl);
    reg_read(REG_RING_HEAD, head);
    reg_read(REG_RING_TAIL, tail);
    if (head != tail) mismatch($sformatf("ring starts at head %0d tail %0d", head, tail));
    foreach (count_addr[i]) reg_read(count_addr[i], count_start[i]);
    head &= ring_mask;
    tail = head;

    while (done < phase_jobs.size()) begin
      int limit = POLL_CYCLES;
      int act;
      int unsigned kinds = 0;

      // POST WHILE THERE IS ROOM
      while (posted < phase_jobs.size() && ((tail + 1) & ring_mask) != head) begin
        int seq = phase_jobs[posted];
        u_harness.u_mem.write_beat(dring_base + tail * DESC_BYTES, job_d0[seq]);
        u_harness.u_mem.write_beat(dring_base + tail * DESC_BYTES + BEAT_BYTES, job_d1[seq]);
        for (int i = 0; i < RECORD_BEATS; i++)
        u_harness.u_mem.write_beat(cring_base + tail * RECORD_BYTES + i * BEAT_BYTES, '0);
        job_of_slot[tail] = seq;
        tail = (tail + 1) & ring_mask;
        reg_write(REG_RING_TAIL, tail);
        posted++;
        if (!started) begin
          start = cycle;
          host_event(EV_START, 0, 0);
        end
        started = 1'b1;
      end

      // WAIT FOR AN INTERRUPT, A POLL OR A TIMED EVENT
      if (phase_abort != 0 && !aborted && start + phase_abort > cycle)
        limit = int'(start + phase_abort - cycle) < limit ? int'(start + phase_abort - cycle) : limit;
      if (phase_reset != 0 && start + phase_reset > cycle)
        limit = int'(start + phase_reset - cycle) < limit ? int'(start + phase_reset - cycle) : limit;
      for (int i = 0; i < limit && !irq && action_due() < 0; i++) @(posedge clk);

      if (phase_abort != 0 && !aborted && cycle >= start + phase_abort) begin
        reg_write(REG_CTRL, ctrl | CTRL_ABORT);
        aborted = 1'b1;
      end
      if (phase_reset != 0 && cycle >= start + phase_reset) begin
        $display("NOTE reset at cycle %0d, %0d of %0d jobs completed", cycle, done,
                 phase_jobs.size());
        apply_reset(16);
        return;
      end

      // TIMED HOST ACTIONS
      act = action_due();
      while (act >= 0) begin
        actions[act].done = 1'b1;
        case (actions[act].kind)
          ACT_ABORT: begin
            $display("NOTE abort at cycle %0d, job %0d pass %0d", cycle, current_seq, job_pass);
            reg_write(REG_CTRL, ctrl | CTRL_ABORT);
            host_event(EV_ABORT, 0, 0);
          end
          ACT_DISABLE: begin
            $display("NOTE CTRL.ENABLE cleared at cycle %0d, job %0d", cycle, current_seq);
            ctrl = 0;
            reg_write(REG_CTRL, ctrl);
            disabled = 1'b1;
            disable_hold = actions[act].hold;
          end
          ACT_SCRUB: begin
            $display("NOTE SCRUB_CTRL %h SCRUB_INTERVAL %h at cycle %0d, job %0d pass %0d",
                     actions[act].hold, actions[act].value, cycle, current_seq, job_pass);
            scrub_write(actions[act].hold, actions[act].value);
          end
          ACT_TIMEOUT: begin
            $display("NOTE PASS_TIMEOUT %0d at cycle %0d, job %0d pass %0d", actions[act].value,
                     cycle, current_seq, job_pass);
            timeout_write(actions[act].value);
          end
          default: begin
            $display("NOTE reset at cycle %0d, job %0d pass %0d, %0d of %0d jobs completed", cycle,
                     current_seq, job_pass, done, phase_jobs.size());
            apply_reset(16);
            return;
          end
        endcase
        act = action_due();
      end

      // COMPLETIONS
      // Each completion must show its cause in the IRQ_STATUS read before or after the HEAD
      // read that shows it, and no cause may appear without a completion.
      reg_read(REG_IRQ_STATUS, irq_bits);
      if (irq_bits != 0) reg_write(REG_IRQ_STATUS, irq_bits);
      reg_read(REG_RING_HEAD, new_head);
      if (new_head > ring_mask) mismatch($sformatf("RING_HEAD %0d outside the ring", new_head));
      if ((owed & ~irq_bits) != 0)
        mismatch($sformatf("completion raised no IRQ_STATUS bit %h", owed & ~irq_bits));
      while (head != (new_head & ring_mask) && done < phase_jobs.size()) begin
        int seq = job_of_slot[head];
        int status;
        check_record(head, status);
        if (status == 0) kinds |= IRQ_DONE;
        else kinds |= IRQ_ERROR;
        if (status == header("ST_PERM_FAULT")) begin
          kinds |= IRQ_PFAULT;
          head = (head + 1) & ring_mask;
          done++;
          halt_check(STATUS_PFAULT, seq, head);
          continue;
        end
        head = (head + 1) & ring_mask;
        done++;
      end
      if ((irq_bits & IRQ_WERR) != 0) begin
        int seq = job_of_slot[head];
        if (!job_werr.exists(seq) || !job_werr[seq])
          mismatch($sformatf("IRQ_STATUS.WERR for job %0d", seq));
        else halt_check(STATUS_WERR, seq, head);
      end
      if ((irq_bits & ~(owed | kinds | IRQ_WERR)) != 0)
        mismatch($sformatf("IRQ_STATUS %h with no completion of that kind", irq_bits));
      owed = kinds & ~irq_bits;

      // RING STOPPED BY THE HOST
      if (disabled) begin
        reg_read(REG_STATUS, value);
        if ((value & STATUS_BUSY) == 0) begin
          int reads_before = desc_reads;
          int unsigned held_head;
          repeat (disable_hold) @(posedge clk);
          reg_read(REG_RING_HEAD, held_head);
          if (desc_reads != reads_before || held_head != new_head)
            mismatch("descriptor fetched with CTRL.ENABLE clear");
          ctrl = CTRL_ENABLE;
          reg_write(REG_CTRL, ctrl);
          disabled = 1'b0;
          $display("NOTE CTRL.ENABLE set again at cycle %0d, head %0d", cycle, held_head);
        end
      end
    end

    // QUIET RING
    foreach (actions[i])
      if (!actions[i].done) mismatch($sformatf("host action %0d of the phase was never taken", i));
    repeat (8) @(posedge clk);
    reg_read(REG_IRQ_STATUS, irq_bits);
    if ((owed & ~irq_bits) != 0)
      mismatch($sformatf("completion raised no IRQ_STATUS bit %h", owed & ~irq_bits));
    if ((irq_bits & ~owed) != 0)
      mismatch($sformatf("IRQ_STATUS %h with no completion of that kind", irq_bits));
    if (irq_bits != 0) reg_write(REG_IRQ_STATUS, irq_bits);
    repeat (4) @(posedge clk);
    if (irq) mismatch("irq_o high after every cause was cleared");
    reg_read(REG_RING_HEAD, head);
    if (head != tail) mismatch($sformatf("RING_HEAD %0d, expected %0d", head, tail));
    reg_read(REG_STATUS, value);
    if ((value & (STATUS_BUSY | STATUS_HALTED)) != 0)
      mismatch($sformatf("STATUS %h after the ring", value));
    counters_check();
    perf_report();
  endtask

  // PERFORMANCE COUNTERS
  task automatic perf_report();
    int unsigned busy, adds, batches, slots;
    reg_read(REG_PERF_BUSY, busy);
    reg_read(REG_PERF_ADDS, adds);
    reg_read(REG_PERF_BATCHES, batches);
    reg_read(REG_PERF_SLOTS, slots);
    $display("PERF busy=%0d adds=%0d batches=%0d slots=%0d slots_per_busy_cycle=%0.3f", busy, adds,
             batches, slots, busy == 0 ? 0.0 : real'(slots) / real'(busy));
  endtask

  // IDENTIFICATION
  task automatic check_identity();
    int unsigned value;
    reg_read(REG_ID, value);
    if (value != header("ID_VALUE")) mismatch($sformatf("ID reads %h", value));
    reg_read(REG_VERSION, value);
    if (value != header("VERSION_VALUE")) mismatch($sformatf("VERSION reads %h", value));
    reg_read(REG_PARAM0, value);
    if ((value & header(
            "PARAM0_FIELD_BITS_MASK"
        )) >> header(
            "PARAM0_FIELD_BITS_SHIFT"
        ) != FE || (value & header(
            "PARAM0_WINDOW_BITS_MASK"
        )) >> header(
            "PARAM0_WINDOW_BITS_SHIFT"
        ) != C || (value & header(
            "PARAM0_NUM_WINDOWS_MASK"
        )) >> header(
            "PARAM0_NUM_WINDOWS_SHIFT"
        ) != NW)
      mismatch($sformatf("PARAM0 reads %h", value));
    reg_read(REG_PARAM1, value);
    if ((value & header(
            "PARAM1_BATCH_MAX_MASK"
        )) >> header(
            "PARAM1_BATCH_MAX_SHIFT"
        ) != BATCH || (value & header(
            "PARAM1_SCALAR_BITS_MASK"
        )) >> header(
            "PARAM1_SCALAR_BITS_SHIFT"
        ) != SB)
      mismatch($sformatf("PARAM1 reads %h", value));
  endtask

  function automatic void add_upset(input int n[10]);
    upset_t upset;
    upset.seq = n[0];
    upset.pass = n[1];
    upset.target = n[2];
    upset.mul = n[2] == UPSET_MUL;
    upset.landing = n[2] == UPSET_LANDING;
    upset.from_accum = n[3] == 1 || n[3] == 3;
    upset.follows = n[3] == 2;
    upset.after_inversion = n[3] == 3;
    upset.by_cycle = n[4] == 1 || n[4] == 3;
    upset.by_share = n[4] == 2;
    upset.quiet = n[4] == 3 || n[4] == 4;
    upset.n = n[5];
    upset.bucket = n[6];
    upset.client = n[7];
    upset.bit0 = n[8];
    upset.bit1 = n[9];
    upset.done = 1'b0;
    upset.count = 0;
    upset.last = '0;
    upset.applied = 0;
    upset.applied_bucket = -1;
    upsets.push_back(upset);
  endfunction

  // CASE FILE
  initial begin : script
    string path, word;
    int fd, code;
    int unsigned d[7];
    longint unsigned lo, hi, addr;
    logic [AXI_DATA_BITS-1:0] beat, beat1;
    int seq, reads, status, check, nocc, window, adds, resp;
    int n[10];
    logic [31:0] mask;
    logic [FE-1:0] x, y;
    int  bucket;
    real target;

    if (!$value$plusargs("case=%s", path)) finish_test("no +case=FILE");

    // One more upset from the command line, in the fields of an upset line, comma separated.
    if ($value$plusargs("upset=%s", word)) begin
      code = $sscanf(
          word,
          "%d,%d,%d,%d,%d,%d,%d,%d,%d,%d",
          n[0],
          n[1],
          n[2],
          n[3],
          n[4],
          n[5],
          n[6],
          n[7],
          n[8],
          n[9]
      );
      if (code != 10) finish_test($sformatf("bad +upset=%s", word));
      add_upset(n);
    end
    fd = $fopen(path, "r");
    if (fd == 0) finish_test($sformatf("cannot open %s", path));
    load_header();

    // Reset falls after time zero so that asynchronous resets see an edge.
    #1;
    apply_reset(16);
    check_identity();

    while (!finished) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) finish_test("case file ends without an end line");
      case (word)
        "cfg": begin
          code = $fscanf(fd, "%d %d %d %d %d %d %d", d[0], d[1], d[2], d[3], d[4], d[5], d[6]);
          if (code != 7 || d[0] != FE || d[1] != CB || d[2] != PB || d[3] != C || d[4] != NW ||
              d[5] != NB || d[6] != BATCH)
            finish_test($sformatf(
                        "case is for FE %0d C %0d BATCH %0d, build is FE %0d C %0d BATCH %0d",
                        d[0],
                        d[3],
                        d[6],
                        FE,
                        C,
                        BATCH
                        ));
        end
        "watchdog": code = $fscanf(fd, "%d", watchdog);
        "timeout": begin
          code = $fscanf(fd, "%d", pass_timeout);
          if (code != 1) finish_test("bad timeout line in the case file");
          pass_timeout_set = 1'b1;
        end
        "event": begin
          code = $fscanf(fd, "%s", word);
          sched_required.push_back(word);
        end
        "mem": begin
          code = $fscanf(fd, "%d %d %d %d", d[0], d[1], d[2], d[3]);
          u_harness.u_mem.configure(d[0], d[1], d[2] != 0, d[3]);
          u_harness.u_mem.interleave = d[2] == 2;
          u_harness.u_mem.interleave_state = d[3] | 1;
        end
        "memerr": begin
          code = $fscanf(fd, "%h %h %d", lo, hi, resp);
          u_harness.u_mem.add_error(lo, hi, resp[1:0]);
        end
        "beat": begin
          code = $fscanf(fd, "%h %h", addr, beat);
          u_harness.u_mem.write_beat(addr, beat);
        end
        "phase": begin
          code = $fscanf(fd, "%d %h %h %d %d", phase_log2, dring_base, cring_base, phase_reset,
                         phase_abort);
          phase_jobs.delete();
          actions.delete();
          phase_scrub = 1'b0;
          count_name.delete();
          count_addr.delete();
          count_start.delete();
          count_min.delete();
          count_max.delete();
        end
        "job": begin
          code = $fscanf(fd, "%d %d %d %d %h %h", seq, reads, status, check, beat, beat1);
          job_d0[seq] = beat;
          job_d1[seq] = beat1;
          job_reads[seq] = reads;
          job_status[seq] = status;
          job_check[seq] = check;
          job_outcome[seq] = OUT_EXACT;
          job_upset[seq] = 1'b0;
          pass_base[seq] = pass_next;
          pass_total[seq] = 0;
          phase_jobs.push_back(seq);
        end
        "jobx": begin
          code = $fscanf(fd, "%d %d %d", seq, n[0], n[1]);
          job_outcome[seq] = n[0];
          job_werr[seq] = n[1] != 0;
        end
        "rate": begin
          code = $fscanf(fd, "%d %f", seq, target);
          job_rate[seq] = target;
        end
        "upset": begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d",
              n[0],
              n[1],
              n[2],
              n[3],
              n[4],
              n[5],
              n[6],
              n[7],
              n[8],
              n[9]
          );
          if (code != 10) finish_test("bad upset line in the case file");
          add_upset(n);
        end
        "act": begin
          action_t action;
          code = $fscanf(fd, "%d %d %d %d %d %d %h", n[0], n[1], n[2], n[3], n[4], n[5], d[0]);
          if (code != 7) finish_test("bad act line in the case file");
          action.kind = n[0];
          action.seq = n[1];
          action.pass = n[2];
          action.event_kind = n[3];
          action.delay = n[4];
          action.hold = n[5];
          action.value = d[0];
          action.armed = 1'b0;
          action.done = 1'b0;
          action.due = 0;
          actions.push_back(action);
        end
        "scrub": begin
          code = $fscanf(fd, "%h %h", phase_scrub_ctrl, phase_scrub_interval);
          if (code != 2) finish_test("bad scrub line in the case file");
          phase_scrub = 1'b1;
        end
        "stall": begin
          code = $fscanf(fd, "%d %h %d %d", seq, addr, n[0], n[1]);
          if (code != 4) finish_test("bad stall line in the case file");
          u_harness.u_mem.add_stall(addr, n[0], n[1]);
        end
        "hold": begin
          read_hold_t hold;
          code = $fscanf(fd, "%d %d %d %d %d", hold.seq, hold.pass, n[0], hold.nth, hold.cycles);
          if (code != 5) finish_test("bad hold line in the case file");
          hold.by_beats = n[0] != 0;
          hold.done = 1'b0;
          read_holds.push_back(hold);
        end
        "retries": begin
          code = $fscanf(fd, "%d %d", seq, n[0]);
          job_retries[seq] = n[0];
        end
        "count": begin
          code = $fscanf(fd, "%s %d %d", word, n[0], n[1]);
          count_name.push_back(word);
          count_addr.push_back(header(word));
          count_start.push_back(0);
          count_min.push_back(n[0]);
          count_max.push_back(n[1]);
        end
        "record": begin
          code = $fscanf(fd, "%d %h", seq, mask);
          rec_mask[seq] = mask;
          for (int i = 0; i < RECORD_BEATS; i++) begin
            code = $fscanf(fd, "%h", beat);
            rec_beat[seq*RECORD_BEATS+i] = beat;
          end
        end
        "pass": begin
          code = $fscanf(fd, "%d %d %d %d", seq, window, adds, nocc);
          pass_window[pass_next] = window;
          pass_adds[pass_next] = adds;
          pass_nocc[pass_next] = nocc;
          for (int i = 0; i < nocc; i++) begin
            code = $fscanf(fd, "%s %h %h %h", word, bucket, x, y);
            if (code != 4 || word != "b") finish_test("bad bucket line in the case file");
            exp_x[(longint'(pass_next)<<16)|bucket] = x;
            exp_y[(longint'(pass_next)<<16)|bucket] = y;
          end
          pass_total[seq]++;
          pass_next++;
        end
        "run": run_phase();
        "end": begin
          int unsigned value;
          reg_read(REG_STATUS, value);
          if ((value & STATUS_BUSY) != 0) mismatch("STATUS.BUSY at the end");
          reg_read(REG_CNT_ECC_CORR, value);
          reg_read(REG_CNT_ECC_UNCORR, d[0]);
          $display("NOTE ECC words corrected %0d, uncorrectable %0d", value, d[0]);
          $display("NOTE reads in flight peaked at %0d", u_harness.u_mem.outstanding_peak);
          if (drops_due != 0) mismatch($sformatf("%0d responses were never hidden", drops_due));
          foreach (read_holds[i])
            if (!read_holds[i].done)
              mismatch($sformatf("the read hold of job %0d pass %0d was never reached",
                                 read_holds[i].seq, read_holds[i].pass));
          sched_events_check();
          read_pairs_check();
          finish_test("");
          break;
        end
        default: finish_test($sformatf("unknown line '%s' in the case file", word));
      endcase
    end
  end

  // ADDER METADATA UPSETS
  // +padd_upset=SEQ,PASS,NTH,BIT[/SEQ,PASS,NTH,BIT ..] flips bit BIT of the metadata word (entry,
  // bucket, kind, then check bits, from bit 0) that the NTH operand write of pass PASS of job SEQ
  // puts into the adder's operand store. The bit flips at the falling edge after the write.
  localparam int INFO_WORD_BITS = gv_padd_pkg::INFO_WORD_BITS;
  localparam int PADD_ROW_BITS = 3 * FE + INFO_WORD_BITS;

`ifndef GV_NETLIST
  initial begin : padd_upset_engine
    string spec, piece;
    int upset_seq[$], upset_pass[$], upset_nth[$], upset_bit[$];
    int fields[4];
    int read, start, count, row;
    logic [PADD_ROW_BITS-1:0] word;

    if ($value$plusargs("padd_upset=%s", spec)) begin
      start = 0;
      for (int i = 0; i <= spec.len(); i++) begin
        if (i == spec.len() || spec[i] == "/") begin
          piece = spec.substr(start, i - 1);
          read  = $sscanf(piece, "%d,%d,%d,%d", fields[0], fields[1], fields[2], fields[3]);
          if (read != 4 || fields[2] < 1 || fields[3] < 0 || fields[3] >= INFO_WORD_BITS)
            finish_test($sformatf("bad +padd_upset=%s", spec));
          upset_seq.push_back(fields[0]);
          upset_pass.push_back(fields[1]);
          upset_nth.push_back(fields[2]);
          upset_bit.push_back(fields[3]);
          start = i + 1;
        end
      end
      foreach (upset_seq[k]) begin
        count = 0;
        forever begin
          @(negedge clk);
          if (current_seq != upset_seq[k] || job_pass != upset_pass[k]) count = 0;
          else if (u_harness.dut.u_padd.u_operand_ram.we_i) count++;
          if (count == upset_nth[k]) break;
        end
        row = int'(u_harness.dut.u_padd.u_operand_ram.waddr_i);
        @(negedge clk);
        word = u_harness.dut.u_padd.u_operand_ram.mem[row];
        word[3*FE+upset_bit[k]] = ~word[3*FE+upset_bit[k]];
        u_harness.dut.u_padd.u_operand_ram.mem[row] = word;
        job_upset[current_seq] = 1'b1;
        pass_upset = 1'b1;
        $display("UPSET job=%0d pass=%0d cycle=%0d adder metadata row=%0d bit=%0d", current_seq,
                 job_pass, cycle, row, upset_bit[k]);
      end
    end
  end
`endif

  // DENOMINATOR AND INVERSE RECORD UPSETS
  // +den_upset=SEQ,PASS,NTH,BIT[/..] flips bit BIT of the record (parity, count, slot, batch, then
  // kind, from bit 0) of the NTH denominator that pass PASS of job SEQ puts into the scheduler's
  // denominator queue. +inv_upset=SEQ,PASS,NTH,BIT[/..] does the same to the NTH inverse in the
  // inverter's output queue (last, slot, batch, then parity, from bit 0). The bit flips at the
  // falling edge after the write, while the entry is still queued.
  localparam int DEN_RECORD_BITS = $bits(den_meta_t);
  localparam int INV_RECORD_BITS = $bits(inv_meta_t) + 1;

  typedef struct {
    int seq;
    int pass;
    int nth;
    int bit0;
  } record_upset_t;

  task automatic parse_record_upsets(input string name, input int width,
                                     output record_upset_t list[$]);
    string spec, piece;
    int fields[4];
    int start;
    list.delete();
    if (!$value$plusargs({name, "=%s"}, spec)) return;
    start = 0;
    for (int i = 0; i <= spec.len(); i++) begin
      if (i == spec.len() || spec[i] == "/") begin
        piece = spec.substr(start, i - 1);
        if ($sscanf(piece, "%d,%d,%d,%d", fields[0], fields[1], fields[2], fields[3]) != 4 ||
            fields[2] < 1 || fields[3] < 0 || fields[3] >= width)
          finish_test($sformatf("bad +%s=%s", name, spec));
        list.push_back('{seq: fields[0], pass: fields[1], nth: fields[2], bit0: fields[3]});
        start = i + 1;
      end
    end
  endtask

  function automatic void record_upset_applied(input string what, input int row, input int bit0);
    if (!checks_held) $assertoff(0, u_harness.dut);
    checks_held = 1'b1;
    job_upset[current_seq] = 1'b1;
    pass_upset = 1'b1;
    $display("UPSET job=%0d pass=%0d cycle=%0d %s record row=%0d bit=%0d", current_seq, job_pass,
             cycle, what, row, bit0);
  endfunction

`ifndef GV_NETLIST
  initial begin : den_upset_engine
    record_upset_t list[$];
    int count, row;
    parse_record_upsets("den_upset", DEN_RECORD_BITS, list);
    foreach (list[k]) begin
      count = 0;
      forever begin
        @(negedge clk);
        if (current_seq != list[k].seq || job_pass != list[k].pass) count = 0;
        else if (u_harness.dut.u_sched.u_batch.u_den_fifo.push) count++;
        if (count == list[k].nth) break;
      end
      row = int'(u_harness.dut.u_sched.u_batch.u_den_fifo.wr_ptr_q);
      @(negedge clk);
      u_harness.dut.u_sched.u_batch.u_den_fifo.store_q[row][FE+list[k].bit0] =
          ~u_harness.dut.u_sched.u_batch.u_den_fifo.store_q[row][FE+list[k].bit0];
      record_upset_applied("denominator", row, list[k].bit0);
    end
  end

  initial begin : inv_upset_engine
    record_upset_t list[$];
    int count, row;
    parse_record_upsets("inv_upset", INV_RECORD_BITS, list);
    foreach (list[k]) begin
      count = 0;
      forever begin
        @(negedge clk);
        if (current_seq != list[k].seq || job_pass != list[k].pass) count = 0;
        else if (u_harness.dut.u_finv.u_out.push) count++;
        if (count == list[k].nth) break;
      end
      row = int'(u_harness.dut.u_finv.u_out.wr_ptr_q);
      @(negedge clk);
      u_harness.dut.u_finv.u_out.store_q[row][FE+list[k].bit0] =
          ~u_harness.dut.u_finv.u_out.store_q[row][FE+list[k].bit0];
      record_upset_applied("inverse", row, list[k].bit0);
    end
  end
`endif

  // ADDER OUTPUT METADATA UPSETS
  // +padd_out_upset=SEQ,PASS,NTH,BIT[/..] flips bit BIT (same order as +padd_upset) of the metadata
  // word that the NTH opened addition of pass PASS of job SEQ leaves in its context's output entry.
  // The bit flips at the falling edge after the write, so the operand store reads clean and the
  // word is first checked where the result leaves. The design's checks stay on, as for
  // +padd_upset, because holding them would also stop the cover point on the corrected word.
`ifndef GV_NETLIST
  initial begin : padd_out_upset_engine
    record_upset_t list[$];
    int count, row;
    logic [INFO_WORD_BITS-1:0] word;
    parse_record_upsets("padd_out_upset", INFO_WORD_BITS, list);
    foreach (list[k]) begin
      count = 0;
      forever begin
        @(negedge clk);
        if (current_seq != list[k].seq || job_pass != list[k].pass) count = 0;
        else if (u_harness.dut.u_padd.u_out_info_ram.we_i) count++;
        if (count == list[k].nth) break;
      end
      row = int'(u_harness.dut.u_padd.u_out_info_ram.waddr_i);
      @(negedge clk);
      word = u_harness.dut.u_padd.u_out_info_ram.mem[row];
      word[list[k].bit0] = ~word[list[k].bit0];
      u_harness.dut.u_padd.u_out_info_ram.mem[row] = word;
      job_upset[current_seq] = 1'b1;
      pass_upset = 1'b1;
      $display("UPSET job=%0d pass=%0d cycle=%0d adder output metadata row=%0d bit=%0d",
               current_seq, job_pass, cycle, row, list[k].bit0);
    end
  end
`endif

  // LOST RESPONSES
  // +drop=KIND,SEQ,PASS,NTH[/KIND,SEQ,PASS,NTH ..] hides one response in pass PASS of job SEQ, as
  // a result sent to the wrong bucket or context would, so that the pass never ends. KIND 0 hides
  // the NTH bucket landing from the scheduler, KIND 1 the NTH bucket read of the reduction from
  // its segment chain, and KIND 2 sends the NTH multiplier result of the adder to the context
  // next to its own by flipping the low context bit of its tag. PASS counts every pass start of
  // the job, retries and timed-out passes included.
  localparam int DROP_LANDING = 0;
  localparam int DROP_REDUCE_READ = 1;
  localparam int DROP_ADDER_TAG = 2;
  localparam int ADDER_CTX_BIT = 1;  // above the tag's parity bit
  logic [FMUL_TAG_BITS-1:0] tag_forced;

`ifndef GV_NETLIST
  always @(posedge clk) begin
    if (!rst_n || current_seq != start_seq) begin
      start_seq = current_seq;
      passes_started = 0;
    end
    if (rst_n && u_harness.dut.pass_start) passes_started++;
  end

  initial begin : drop_engine
    string spec, piece;
    int drop_kind[$], drop_seq[$], drop_pass[$], drop_nth[$];
    int fields[4];
    int read, start, count;
    bit seen;

    if ($value$plusargs("drop=%s", spec)) begin
      start = 0;
      for (int i = 0; i <= spec.len(); i++) begin
        if (i == spec.len() || spec[i] == "/") begin
          piece = spec.substr(start, i - 1);
          read  = $sscanf(piece, "%d,%d,%d,%d", fields[0], fields[1], fields[2], fields[3]);
          if (read != 4 || !(fields[0] inside {DROP_LANDING, DROP_REDUCE_READ, DROP_ADDER_TAG}) ||
              fields[2] < 0 || fields[3] < 1)
            finish_test($sformatf("bad +drop=%s", spec));
          drop_kind.push_back(fields[0]);
          drop_seq.push_back(fields[1]);
          drop_pass.push_back(fields[2]);
          drop_nth.push_back(fields[3]);
          start = i + 1;
        end
      end
      drops_due = drop_seq.size();
      foreach (drop_seq[k]) begin
        count = 0;
        forever begin
          @(negedge clk);
          case (drop_kind[k])
            DROP_LANDING: seen = u_harness.dut.landed_valid;
            DROP_REDUCE_READ: seen = u_harness.dut.u_reduce.u_engine.fetch_rsp_valid_i;
            default: seen = u_harness.dut.u_padd.mul_res_valid_i;
          endcase
          if (current_seq != drop_seq[k] || passes_started - 1 != drop_pass[k]) count = 0;
          else if (seen) count++;
          if (count == drop_nth[k]) break;
        end
        job_upset[current_seq] = 1'b1;
        pass_upset = 1'b1;
        if (drop_kind[k] == DROP_LANDING) begin
          $display("UPSET job=%0d pass=%0d cycle=%0d landing of bucket %0d hidden from the scheduler",
                   current_seq, drop_pass[k], cycle, u_harness.dut.landed_bucket);
          force u_harness.dut.u_sched.landed_valid_i = 1'b0;
          @(posedge clk);
          #0 release u_harness.dut.u_sched.landed_valid_i;
        end else if (drop_kind[k] == DROP_REDUCE_READ) begin
          $display("UPSET job=%0d pass=%0d cycle=%0d bucket read %0d hidden from the reduction",
                   current_seq, drop_pass[k], cycle, drop_nth[k]);
          force u_harness.dut.u_reduce.u_engine.fetch_rsp_valid_i = 1'b0;
          @(posedge clk);
          #0 release u_harness.dut.u_reduce.u_engine.fetch_rsp_valid_i;
        end else begin
          // The adder's own tag checks would stop the run, so they are held off as for an upset.
          if (!checks_held) $assertoff(0, u_harness.dut);
          checks_held = 1'b1;
          tag_forced = u_harness.dut.u_padd.mul_res_tag_i;
          tag_forced[ADDER_CTX_BIT] = ~tag_forced[ADDER_CTX_BIT];
          $display("UPSET job=%0d pass=%0d cycle=%0d adder result %0d sent to another context",
                   current_seq, drop_pass[k], cycle, drop_nth[k]);
          force u_harness.dut.u_padd.mul_res_tag_i = tag_forced;
          @(posedge clk);
          #0 release u_harness.dut.u_padd.mul_res_tag_i;
        end
        drops_due--;
      end
    end
  end
`endif

  // HELD UNIT
  // +idle_hold=SEQ,PASS,TIMEOUTS holds the multiplier's idle flag low from the window result of
  // pass PASS of job SEQ until TIMEOUTS pass time-outs have fired, so that the job waits for idle
  // before its next pass and, with TIMEOUTS above 1, through the flush that follows.
`ifndef GV_NETLIST
  initial begin : idle_hold_engine
    string spec;
    int fields[3];
    int seen;

    if ($value$plusargs("idle_hold=%s", spec)) begin
      if ($sscanf(spec, "%d,%d,%d", fields[0], fields[1], fields[2]) != 3 || fields[1] < 0 ||
          fields[2] < 1)
        finish_test($sformatf("bad +idle_hold=%s", spec));
      forever begin
        @(negedge clk);
        if (rst_n && current_seq == fields[0] && passes_started - 1 == fields[1] &&
            u_harness.dut.win_done)
          break;
      end
      job_upset[current_seq] = 1'b1;
      $display("UPSET job=%0d pass=%0d cycle=%0d multiplier held busy", current_seq, fields[1],
               cycle);
      force u_harness.dut.fmul_idle = 1'b0;
      seen = 0;
      while (seen < fields[2]) begin
        @(negedge clk);
        if (u_harness.dut.u_host.timeout) seen++;
      end
      $display("NOTE job=%0d cycle=%0d multiplier released after %0d time-outs", current_seq,
               cycle, seen);
      release u_harness.dut.fmul_idle;
    end
  end
`endif

endmodule
