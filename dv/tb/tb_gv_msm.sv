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
    if (cycle == watchdog) finish_test($sformatf("watchdog after %0d cycles", cycle));
  end

  // DUT PORTS
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready;
  logic [AXIL_ADDR_BITS-1:0] s_awaddr, s_araddr;
  logic [AXIL_DATA_BITS-1:0] s_wdata, s_rdata;
  logic [3:0] s_wstrb;
  logic [1:0] s_bresp, s_rresp;

  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  logic [AXI_ID_BITS-1:0] m_awid, m_bid, m_arid, m_rid;
  logic [AXI_ADDR_BITS-1:0] m_awaddr, m_araddr;
  logic [AXI_LEN_BITS-1:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize, m_awprot, m_arprot;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [3:0] m_awcache, m_arcache;
  logic [AXI_DATA_BITS-1:0] m_wdata, m_rdata;
  logic [AXI_STRB_BITS-1:0] m_wstrb;
  logic irq;

  gv_msm #(
      .FIELD_BITS (FE),
      .SCALAR_BITS(SB),
      .WINDOW_BITS(C),
      .BATCH_MAX  (BATCH),
      .P_MOD      (`GV_CC(P) [FE-1:0]),
      .P_NINV     (`GV_CC(P_NINV)),
      .MONT_ONE   (`GV_CC(MONT_ONE) [FE-1:0]),
      .MONT_R3    (`GV_CC(MONT_R3) [FE-1:0]),
      .B_MONT     (`GV_CC(B_MONT) [FE-1:0]),
      .B3_MONT    (`GV_CC(B3_MONT) [FE-1:0]),
      .R_ORDER    (`GV_CC(ORDER))
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(s_awvalid),
      .s_axil_awready_o(s_awready),
      .s_axil_awaddr_i (s_awaddr),
      .s_axil_awprot_i (3'b000),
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
      .s_axil_arprot_i (3'b000),
      .s_axil_rvalid_o (s_rvalid),
      .s_axil_rready_i (s_rready),
      .s_axil_rdata_o  (s_rdata),
      .s_axil_rresp_o  (s_rresp),
      .m_axi_awvalid_o (m_awvalid),
      .m_axi_awready_i (m_awready),
      .m_axi_awid_o    (m_awid),
      .m_axi_awaddr_o  (m_awaddr),
      .m_axi_awlen_o   (m_awlen),
      .m_axi_awsize_o  (m_awsize),
      .m_axi_awburst_o (m_awburst),
      .m_axi_awcache_o (m_awcache),
      .m_axi_awprot_o  (m_awprot),
      .m_axi_wvalid_o  (m_wvalid),
      .m_axi_wready_i  (m_wready),
      .m_axi_wdata_o   (m_wdata),
      .m_axi_wstrb_o   (m_wstrb),
      .m_axi_wlast_o   (m_wlast),
      .m_axi_bvalid_i  (m_bvalid),
      .m_axi_bready_o  (m_bready),
      .m_axi_bid_i     (m_bid),
      .m_axi_bresp_i   (m_bresp),
      .m_axi_arvalid_o (m_arvalid),
      .m_axi_arready_i (m_arready),
      .m_axi_arid_o    (m_arid),
      .m_axi_araddr_o  (m_araddr),
      .m_axi_arlen_o   (m_arlen),
      .m_axi_arsize_o  (m_arsize),
      .m_axi_arburst_o (m_arburst),
      .m_axi_arcache_o (m_arcache),
      .m_axi_arprot_o  (m_arprot),
      .m_axi_rvalid_i  (m_rvalid),
      .m_axi_rready_o  (m_rready),
      .m_axi_rid_i     (m_rid),
      .m_axi_rdata_i   (m_rdata),
      .m_axi_rresp_i   (m_rresp),
      .m_axi_rlast_i   (m_rlast),
      .irq_o           (irq)
  );

  tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awvalid_i(m_awvalid),
      .awready_o(m_awready),
      .awid_i   (m_awid),
      .awaddr_i (m_awaddr),
      .awlen_i  (m_awlen),
      .awsize_i (m_awsize),
      .awburst_i(m_awburst),
      .awcache_i(m_awcache),
      .awprot_i (m_awprot),
      .wvalid_i (m_wvalid),
      .wready_o (m_wready),
      .wdata_i  (m_wdata),
      .wstrb_i  (m_wstrb),
      .wlast_i  (m_wlast),
      .bvalid_o (m_bvalid),
      .bready_i (m_bready),
      .bid_o    (m_bid),
      .bresp_o  (m_bresp),
      .arvalid_i(m_arvalid),
      .arready_o(m_arready),
      .arid_i   (m_arid),
      .araddr_i (m_araddr),
      .arlen_i  (m_arlen),
      .arsize_i (m_arsize),
      .arburst_i(m_arburst),
      .arcache_i(m_arcache),
      .arprot_i (m_arprot),
      .rvalid_o (m_rvalid),
      .rready_i (m_rready),
      .rid_o    (m_rid),
      .rdata_o  (m_rdata),
      .rresp_o  (m_rresp),
      .rlast_o  (m_rlast)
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
    if (u_mem.protocol_errors != 0 && first_failure == "") first_failure = "memory protocol error";
    if (errors == 0 && u_mem.protocol_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_failure);
    $finish;
  endtask

  // REGISTER MAP FROM THE SOFTWARE HEADER
  int unsigned REG_ID, REG_VERSION, REG_PARAM0, REG_PARAM1, REG_CTRL, REG_STATUS;
  int unsigned REG_DRING_LO, REG_DRING_HI, REG_CRING_LO, REG_CRING_HI;
  int unsigned REG_RING_LOG2, REG_RING_HEAD, REG_RING_TAIL, REG_IRQ_STATUS, REG_IRQ_ENABLE;
  int unsigned CTRL_ENABLE, CTRL_ABORT, STATUS_BUSY, STATUS_HALTED;
  int unsigned IRQ_DONE, IRQ_ERROR, IRQ_PFAULT, IRQ_WERR;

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
    CTRL_ENABLE = header("CTRL_ENABLE");
    CTRL_ABORT = header("CTRL_ABORT");
    STATUS_BUSY = header("STATUS_BUSY");
    STATUS_HALTED = header("STATUS_HALTED");
    IRQ_DONE = header("IRQ_DONE");
    IRQ_ERROR = header("IRQ_ERROR");
    IRQ_PFAULT = header("IRQ_PFAULT");
    IRQ_WERR = header("IRQ_WERR");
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

  task automatic reg_write(input int unsigned addr, input int unsigned data);
    s_awaddr  <= addr[AXIL_ADDR_BITS-1:0];
    s_awvalid <= 1'b1;
    s_wdata   <= data;
    s_wstrb   <= 4'hF;
    s_wvalid  <= 1'b1;
    s_bready  <= 1'b1;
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
    while (!s_bvalid) @(posedge clk);
    if (s_bresp != RESP_OKAY) mismatch($sformatf("register write %h answered %0d", addr, s_bresp));
    @(posedge clk);
    s_bready <= 1'b0;
  endtask

  task automatic reg_read(input int unsigned addr, output int unsigned data);
    s_araddr  <= addr[AXIL_ADDR_BITS-1:0];
    s_arvalid <= 1'b1;
    s_rready  <= 1'b1;
    do @(posedge clk); while (!s_arready);
    s_arvalid <= 1'b0;
    while (!s_rvalid) @(posedge clk);
    data = s_rdata;
    if (s_rresp != RESP_OKAY) mismatch($sformatf("register read %h answered %0d", addr, s_rresp));
    @(posedge clk);
    s_rready <= 1'b0;
  endtask

  // From a random start state the internal reset may see no falling edge, so flops only clear
  // on the first clock and the design's own checks are held off until then.
  task automatic apply_reset(input int cycles);
    $assertoff(0, dut);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    $asserton(0, dut);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  // Every port must stay closed while the engine is in reset. The check waits two edges because
  // a flop that starts in reset from a random state sees no reset edge and clears on the clock.
  int reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges >= 2 && (s_awready || s_wready || s_arready || m_rready || m_bready || m_arvalid || m_awvalid ||
                   m_wvalid || s_bvalid || s_rvalid))
      mismatch($sformatf(
               "during reset: ready %b%b%b%b%b valid %b%b%b%b%b (awready wready arready rready bready, arvalid awvalid wvalid bvalid rvalid)",
               s_awready,
               s_wready,
               s_arready,
               m_rready,
               m_bready,
               m_arvalid,
               m_awvalid,
               m_wvalid,
               s_bvalid,
               s_rvalid
               ));
  end

  // EXPECTATIONS FROM THE CASE FILE
  logic [AXI_DATA_BITS-1:0] job_d0[int], job_d1[int];
  int job_reads[int], job_status[int], job_check[int];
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
  bit arrays_read[int];
  longint unsigned dring_base, cring_base;
  int ring_mask = 0;

  // RATE AND REDUCTION TIMES
  int pass_number = 0;
  bit pass_read_seen = 1'b0;
  longint unsigned pass_first_read = 0;
  bit reduce_open = 1'b0;
  longint unsigned reduce_start = 0;

  function automatic void reduce_close(input string what);
    if (reduce_open)
      $display("REDUCE pass=%0d cycles=%0d until=%s", pass_number - 1, cycle - reduce_start, what);
    reduce_open = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_arvalid && (m_arid == ID_SCALAR || m_arid == ID_POINT) && !pass_read_seen) begin
        pass_read_seen  = 1'b1;
        pass_first_read = cycle;
        reduce_close("read");
      end
      if (m_arvalid && m_arready) begin
        if (m_arid == ID_DESC) begin
          longint unsigned slot;
          slot = (m_araddr - dring_base) >> 6;
          if (m_araddr < dring_base || slot > ring_mask || m_araddr[5:0] != 0)
            mismatch($sformatf("descriptor read at %h outside the ring", m_araddr));
          else if (!job_of_slot.exists(int'(slot)))
            mismatch($sformatf("descriptor read of slot %0d that holds no posted job", slot));
          else begin
            current_seq = job_of_slot[int'(slot)];
            passes_seen[current_seq] = 0;
            arrays_read[current_seq] = 1'b0;
          end
          pass_read_seen = 1'b0;
        end else if (current_seq >= 0) begin
          arrays_read[current_seq] = 1'b1;
          if (job_reads[current_seq] == 0)
            mismatch($sformatf("job %0d reads an array at %h", current_seq, m_araddr));
        end
      end
      if (m_awvalid && m_awready) reduce_close("record");
      if (dut.accum_done) accum_check();
    end else begin
      pass_read_seen = 1'b0;
      reduce_open = 1'b0;
    end
  end

  // BUCKET CHECK
  function automatic void bucket_entry(input int b, output logic occupied, output logic [FE-1:0] x,
                                       output logic [FE-1:0] y);
    logic [72*BW-1:0] entry;
    logic [64*BW-1:0] data;
    entry = dut.u_reduce.u_bucket_ram.mem[b];
    for (int k = 0; k < BW; k++) data[64*k+:64] = entry[72*k+:64];
    x = data[FE-1:0];
    y = data[2*FE-1:FE];
    occupied = dut.u_reduce.occupied_q[b];
  endfunction

  function automatic void accum_check();
    int seq = current_seq;
    int pid;
    int shown = 0;
    int bad = 0;
    int occupied_count = 0;
    longint unsigned cycles = cycle - pass_first_read;

    if (seq < 0) begin
      mismatch("accum_done with no job running");
      return;
    end
    if (job_status[seq] != 0 || job_check[seq] == 0) begin
      $display("NOTE pass of job %0d with status %0d, buckets not checked", seq, job_status[seq]);
      return;
    end
    if (passes_seen[seq] >= pass_total[seq]) begin
      mismatch($sformatf(
               "job %0d: pass %0d beyond its %0d windows", seq, passes_seen[seq], pass_total[seq]));
      return;
    end
    pid = pass_base[seq] + passes_seen[seq];

    for (int b = 0; b < NB; b++) begin
      logic occupied;
      logic [FE-1:0] x, y;
      longint key = (longint'(pid) << 16) | b;
      bit expected = exp_x.exists(key);
      bucket_entry(b, occupied, x, y);
      occupied_count += occupied;
      if (occupied !== expected || (expected && (x !== exp_x[key] || y !== exp_y[key]))) begin
        bad++;
        if (shown < MAX_SHOWN) begin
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
    if (bad != 0)
      mismatch($sformatf(
               "job %0d window %0d: %0d of %0d buckets differ (%0d occupied, %0d expected)",
               seq,
               pass_window[pid],
               bad,
               NB,
               occupied_count,
               pass_nocc[pid]
               ));

    $display("RATE pass=%0d window=%0d adds=%0d cycles=%0d rate=%0.4f first_pass=%0d", pass_number,
             pass_window[pid], pass_adds[pid], cycles,
             cycles == 0 ? 0.0 : real'(pass_adds[pid]) / real'(cycles), passes_seen[seq] == 0);
    passes_seen[seq]++;
    pass_number++;
    pass_read_seen = 1'b0;
    reduce_open = 1'b1;
    reduce_start = cycle;
  endfunction

  // RECORD CHECK
  task automatic check_record(input int slot);
    int seq = job_of_slot[slot];
    longint unsigned addr = cring_base + slot * RECORD_BYTES;
    int bad = 0;
    if (job_check[seq] == 0) return;
    for (int i = 0; i < RECORD_BEATS; i++) begin
      logic [AXI_DATA_BITS-1:0] seen = u_mem.read_beat(addr + i * BEAT_BYTES);
      logic [AXI_DATA_BITS-1:0] want = rec_beat[seq*RECORD_BEATS+i];
      logic [AXI_DATA_BITS-1:0] mask = '1;
      if (i == 0) mask[31:0] = rec_mask[seq];
      if ((seen & mask) !== (want & mask)) begin
        bad++;
        $display("RECORD job=%0d beat=%0d expected %h", seq, i, want);
        $display("RECORD job=%0d beat=%0d seen     %h", seq, i, seen);
      end
    end
    if (bad != 0) mismatch($sformatf("job %0d: completion record differs", seq));
    if (job_status[seq] == 0 && job_reads[seq] != 0 && passes_seen[seq] != pass_total[seq])
      mismatch($sformatf(
               "job %0d: %0d passes ended, expected %0d", seq, passes_seen[seq], pass_total[seq]));
    if (job_status[seq] == 0 && job_reads[seq] != 0 && !arrays_read[seq])
      mismatch($sformatf("job %0d completed without reading its arrays", seq));
  endtask

  // INTERRUPT CAUSES
  function automatic void irq_check(input int unsigned bits, input int done_count,
                                    input int error_count, input int pfault_count,
                                    inout int unsigned seen);
    if ((bits & IRQ_DONE) != 0 && done_count == 0) mismatch("IRQ_STATUS.DONE with no OK record");
    if ((bits & IRQ_ERROR) != 0 && error_count == 0)
      mismatch("IRQ_STATUS.ERROR with no failed record");
    if ((bits & IRQ_PFAULT) != 0 && pfault_count == 0)
      mismatch("IRQ_STATUS.PFAULT with no permanent fault");
    if ((bits & IRQ_WERR) != 0) mismatch("IRQ_STATUS.WERR");
    seen |= bits;
  endfunction

  // PHASE
  int phase_jobs[$];
  int phase_log2, phase_reset, phase_abort;

  task automatic run_phase();
    int unsigned value, irq_bits, head, new_head, tail;
    int posted = 0;
    int done = 0;
    int expect_done = 0;
    int expect_error = 0;
    int expect_pfault = 0;
    int unsigned seen_bits = 0;
    longint unsigned start = 0;
    bit started = 1'b0;
    bit aborted = 1'b0;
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
    reg_write(REG_CTRL, CTRL_ENABLE);
    reg_read(REG_RING_HEAD, head);
    reg_read(REG_RING_TAIL, tail);
    if (head != 0 || tail != 0) mismatch($sformatf("ring starts at head %0d tail %0d", head, tail));
    head = 0;
    tail = 0;

    while (done < phase_jobs.size()) begin
      int limit = POLL_CYCLES;

      // POST WHILE THERE IS ROOM
      while (posted < phase_jobs.size() && ((tail + 1) & ring_mask) != head) begin
        int seq = phase_jobs[posted];
        u_mem.write_beat(dring_base + tail * DESC_BYTES, job_d0[seq]);
        u_mem.write_beat(dring_base + tail * DESC_BYTES + BEAT_BYTES, job_d1[seq]);
        for (int i = 0; i < RECORD_BEATS; i++)
        u_mem.write_beat(cring_base + tail * RECORD_BYTES + i * BEAT_BYTES, '0);
        job_of_slot[tail] = seq;
        tail = (tail + 1) & ring_mask;
        reg_write(REG_RING_TAIL, tail);
        posted++;
        if (!started) start = cycle;
        started = 1'b1;
      end

      // WAIT FOR AN INTERRUPT, A POLL OR A TIMED EVENT
      if (phase_abort != 0 && !aborted && start + phase_abort > cycle)
        limit = int'(start + phase_abort - cycle) < limit ? int'(start + phase_abort - cycle) : limit;
      if (phase_reset != 0 && start + phase_reset > cycle)
        limit = int'(start + phase_reset - cycle) < limit ? int'(start + phase_reset - cycle) : limit;
      for (int i = 0; i < limit && !irq; i++) @(posedge clk);

      if (phase_abort != 0 && !aborted && cycle >= start + phase_abort) begin
        reg_write(REG_CTRL, CTRL_ENABLE | CTRL_ABORT);
        aborted = 1'b1;
      end
      if (phase_reset != 0 && cycle >= start + phase_reset) begin
        $display("NOTE reset at cycle %0d, %0d of %0d jobs completed", cycle, done,
                 phase_jobs.size());
        apply_reset(16);
        return;
      end

      // COMPLETIONS
      reg_read(REG_IRQ_STATUS, irq_bits);
      reg_read(REG_RING_HEAD, new_head);
      if (new_head > ring_mask) mismatch($sformatf("RING_HEAD %0d outside the ring", new_head));
      while (head != (new_head & ring_mask) && done < phase_jobs.size()) begin
        int seq = job_of_slot[head];
        check_record(head);
        case (job_status[seq])
          0: expect_done++;
          5: begin
            expect_error++;
            expect_pfault++;
          end
          default: expect_error++;
        endcase
        head = (head + 1) & ring_mask;
        done++;
      end

      // A cause may belong to a completion that HEAD shows only on a later poll, so the
      // check is against every completion of the phase so far.
      irq_check(irq_bits, expect_done, expect_error, expect_pfault, seen_bits);
      if (irq_bits != 0) begin
        reg_write(REG_IRQ_STATUS, irq_bits);
      end
    end

    // QUIET RING
    repeat (8) @(posedge clk);
    reg_read(REG_IRQ_STATUS, irq_bits);
    irq_check(irq_bits, expect_done, expect_error, expect_pfault, seen_bits);
    if (irq_bits != 0) reg_write(REG_IRQ_STATUS, irq_bits);
    if (expect_done != 0 && (seen_bits & IRQ_DONE) == 0)
      mismatch("OK records raised no IRQ_STATUS.DONE");
    if (expect_error != 0 && (seen_bits & IRQ_ERROR) == 0)
      mismatch("failed records raised no IRQ_STATUS.ERROR");
    if (expect_pfault != 0 && (seen_bits & IRQ_PFAULT) == 0)
      mismatch("a permanent fault raised no IRQ_STATUS.PFAULT");
    repeat (4) @(posedge clk);
    if (irq) mismatch("irq_o high after every cause was cleared");
    reg_read(REG_RING_HEAD, head);
    if (head != tail) mismatch($sformatf("RING_HEAD %0d, expected %0d", head, tail));
    reg_read(REG_STATUS, value);
    if ((value & (STATUS_BUSY | STATUS_HALTED)) != 0)
      mismatch($sformatf("STATUS %h after the ring", value));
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

  // CASE FILE
  initial begin : script
    string path, word;
    int fd, code;
    int unsigned d[7];
    longint unsigned lo, hi, addr;
    logic [AXI_DATA_BITS-1:0] beat, beat1;
    int seq, reads, status, check, nocc, window, adds, resp;
    logic [31:0] mask;
    logic [FE-1:0] x, y;
    int bucket;

    if (!$value$plusargs("case=%s", path)) finish_test("no +case=FILE");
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
        "mem": begin
          code = $fscanf(fd, "%d %d %d %d", d[0], d[1], d[2], d[3]);
          u_mem.configure(d[0], d[1], d[2] != 0, d[3]);
        end
        "memerr": begin
          code = $fscanf(fd, "%h %h %d", lo, hi, resp);
          u_mem.add_error(lo, hi, resp[1:0]);
        end
        "beat": begin
          code = $fscanf(fd, "%h %h", addr, beat);
          u_mem.write_beat(addr, beat);
        end
        "phase": begin
          code = $fscanf(fd, "%d %h %h %d %d", phase_log2, dring_base, cring_base, phase_reset,
                         phase_abort);
          phase_jobs.delete();
        end
        "job": begin
          code = $fscanf(fd, "%d %d %d %d %h %h", seq, reads, status, check, beat, beat1);
          job_d0[seq] = beat;
          job_d1[seq] = beat1;
          job_reads[seq] = reads;
          job_status[seq] = status;
          job_check[seq] = check;
          pass_base[seq] = pass_next;
          pass_total[seq] = 0;
          phase_jobs.push_back(seq);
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
          $display("NOTE reads in flight peaked at %0d", u_mem.outstanding_peak);
          finish_test("");
          break;
        end
        default: finish_test($sformatf("unknown line '%s' in the case file", word));
      endcase
    end
  end

endmodule
