// Top-level testbench of the NTT engine, driven by a case file from gen_ntt_case.py.
`timescale 1ns / 1ps

`ifndef GV_NTT_FIELD_BITS
`define GV_NTT_FIELD_BITS 64
`endif
`ifndef GV_NTT_SUB_LOG_MAX
`define GV_NTT_SUB_LOG_MAX 6
`endif

module tb_gv_ntt;
  import gv_pkg::*;

  localparam int FE = `GV_NTT_FIELD_BITS;
  localparam int SUB = `GV_NTT_SUB_LOG_MAX;
  localparam int LOG_MAX = 2 * SUB;
  localparam int DESC_SLOT = 128;
  localparam int REC_SLOT = 128;
  localparam int REC_WORDS = REC_SLOT / 4;
  localparam int REC_CHECKED = 6;  // status, bad index, tag low and high, retries, passes
  localparam int POLL_CYCLES = 2048;
  localparam int MAX_SHOWN = 4;
  localparam int HALT_HOLD = 1000;

  // HOST ACTIONS AND THEIR EVENTS
  localparam int ACT_ABORT = 0;
  localparam int ACT_RESET = 1;
  localparam int ACT_CORRUPT = 2;
  localparam int ACT_UPSET = 3;
  localparam int ACT_TIMEOUT = 4;
  localparam int ACT_DISABLE = 5;
  localparam int EV_DESC = 0;  // descriptor read of the job
  localparam int EV_READ = 1;  // first read of attempt PASS
  localparam int EV_WRITTEN = 2;  // last write response of attempt PASS
  localparam int EV_RESET = 3;  // release of reset number PASS

  import "DPI-C" function int unsigned gv_ntt_tb_reg(input string name);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 1_000_000;

  always #1.25 clk = ~clk;

  // ENGINE AND MEMORY
  logic s_awvalid, s_awready, s_wvalid, s_wready, s_bvalid, s_bready;
  logic s_arvalid, s_arready, s_rvalid, s_rready;
  logic [AXIL_ADDR_BITS-1:0] s_awaddr, s_araddr;
  logic [AXIL_DATA_BITS-1:0] s_wdata, s_rdata;
  logic [3:0] s_wstrb;
  logic [1:0] s_bresp, s_rresp;
  logic irq;

  tb_ntt_harness #(
      .FIELD_BITS (FE),
      .SUB_LOG_MAX(SUB)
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
  bit finished = 1'b0;

  function automatic void mismatch(input string msg);
    errors++;
    if (first_failure == "") first_failure = msg;
    $display("ERROR %s", msg);
  endfunction

  task automatic finish_test(input string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason != "") mismatch(reason);
    if (u_harness.u_mem.protocol_errors + u_harness.protocol_errors != 0 && first_failure == "")
      first_failure = "memory protocol error";
    if (errors == 0 && u_harness.u_mem.protocol_errors == 0 && u_harness.protocol_errors == 0)
      $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_failure);
    $finish;
  endtask

  // REGISTER MAP FROM THE SOFTWARE HEADER
  function automatic int unsigned header(input string name);
    int unsigned value = gv_ntt_tb_reg(name);
    if (value == 32'hFFFF_FFFF) mismatch($sformatf("register header has no %s", name));
    return value;
  endfunction

  // HOST DRIVER
  initial begin
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    s_arvalid = 1'b0;
    s_awaddr  = '0;
    s_araddr  = '0;
    s_wdata   = '0;
    s_wstrb   = '0;
  end

  // BREADY and RREADY are driven by this process alone, once a clock, so that two accesses in
  // one time step never leave a ready low.
  always @(posedge clk) begin
    s_bready <= $urandom_range(99) < 75;
    s_rready <= $urandom_range(99) < 75;
  end

  task automatic reg_write(input string name, input int unsigned data);
    logic [1:0] resp;
    raw_write(header({"REG_", name}), data, 4'hF, resp);
    if (resp != RESP_OKAY) mismatch($sformatf("register write of %s answered %0d", name, resp));
  endtask

  task automatic reg_read(input string name, output int unsigned data);
    logic [1:0] resp;
    raw_read(header({"REG_", name}), data, resp);
    if (resp != RESP_OKAY) mismatch($sformatf("register read of %s answered %0d", name, resp));
  endtask

  task automatic raw_write(input int unsigned addr, input int unsigned data, input logic [3:0] strobe,
                           output logic [1:0] resp);
    s_awaddr  <= addr[AXIL_ADDR_BITS-1:0];
    s_awvalid <= 1'b1;
    s_wdata   <= data;
    s_wstrb   <= strobe;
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
    resp = s_bresp;
  endtask

  task automatic raw_read(input int unsigned addr, output int unsigned data, output logic [1:0] resp);
    s_araddr  <= addr[AXIL_ADDR_BITS-1:0];
    s_arvalid <= 1'b1;
    do @(posedge clk); while (!s_arready);
    s_arvalid <= 1'b0;
    do @(posedge clk); while (!(s_rvalid && s_rready));
    data = s_rdata;
    resp = s_rresp;
  endtask

  // RESET
  // From a random start state the internal reset may see no falling edge, so the design's own
  // checks are held off for the first two clocks of a reset.
  int resets_done = 0;
  longint unsigned reset_release = 0;

  task automatic apply_reset(input int cycles);
    $assertoff(0, u_harness.dut);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    $asserton(0, u_harness.dut);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    reset_release = cycle;
    resets_done++;
    host_event(EV_RESET, -1, resets_done - 1);
    repeat (4) @(posedge clk);
  endtask

  // Every port stays closed in reset and up to the third rising edge after it.
  int reset_edges = 0;
  int release_edges = 0;

  always @(posedge clk) begin
    reset_edges   <= rst_n ? 0 : reset_edges + 1;
    release_edges <= rst_n ? release_edges + 1 : 0;
    if ((!rst_n && reset_edges >= 2) || (rst_n && release_edges < 2 && resets_done > 0))
      if (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || u_harness.m_rready ||
          u_harness.m_bready || u_harness.m_arvalid || u_harness.m_awvalid || u_harness.m_wvalid)
        mismatch($sformatf(
                 "port open around reset: ready %b%b%b%b%b valid %b%b%b%b%b (awready wready arready rready bready, arvalid awvalid wvalid bvalid rvalid)",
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

  // The engine reads only into reserved landing space, so RREADY and BREADY stay high.
  bit ready_low_seen = 1'b0;

  always @(posedge clk)
    if (rst_n && release_edges > 3 && (!u_harness.m_rready || !u_harness.m_bready) &&
        !ready_low_seen) begin
      ready_low_seen = 1'b1;
      mismatch($sformatf("cycle %0d: RREADY %b BREADY %b outside reset", cycle, u_harness.m_rready,
                         u_harness.m_bready));
    end

  // JOBS FROM THE CASE FILE
  logic [AXI_DATA_BITS-1:0] job_desc[int];  // seq * 4 + beat
  string job_name[int];
  longint unsigned job_count[int];  // elements of each array
  bit job_noaccess[int];  // refused, so no array access
  bit job_checked[int];  // its record is checked
  logic [31:0] rec_want[int];  // seq * REC_CHECKED + word
  logic [31:0] rec_mask[int];
  int retry_min[int], retry_max[int], retry_base[int];
  string job_setup[int];  // label of its SETUP line
  bit job_done[int];

  // Read order of the pass whose drain meets a read data hold, by job. The record's index is
  // the first element in that order that the memory answered with the hold's error, and a job
  // whose hold must land no error lists no element.
  bit drain_job[int];
  int drain_seq[$];
  longint unsigned drain_addr[$], drain_index[$];

  // Address ranges of each job, last byte inclusive.
  int region_seq[$];
  bit region_write[$];
  longint unsigned region_lo[$], region_last[$];

  // Expected arrays after the job, and src contents that must not change.
  logic [AXI_DATA_BITS-1:0] want_beat[longint unsigned];  // by beat address
  int want_seq[$];
  longint unsigned want_lo[$], want_count[$];
  logic [AXI_DATA_BITS-1:0] keep_beat[longint unsigned];

  // Rates
  string rate_name[int];
  int rate_kind[int];  // 0 elements per cycle at least, 1 cycles at most
  real rate_target[int];
  longint unsigned rate_elements[int];
  longint unsigned job_start[int], job_end[int];
  int inflight_min = -1;

  // Counters at the end
  string count_name[$];
  longint count_min[$], count_max[$];

  // RING STATE
  int job_of_slot[int];
  int current_seq = -1;
  int current_slot = -1;
  longint unsigned dring_base = 0, cring_base = 0;
  int ring_log2 = 0;
  int attempt = -1;  // pass attempts of the running job, retries included, minus one
  longint unsigned attempt_beats = 0;  // data write beats since the attempt started
  int writes_open = 0;  // data write bursts without a response
  bit attempt_written = 1'b0;

  // A watchdog ends the run as a failure.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog)
      finish_test($sformatf(
                  "watchdog after %0d cycles, job %0d attempt %0d, %0d reads outstanding",
                  cycle,
                  current_seq,
                  attempt,
                  u_harness.u_mem.reads.size()
                  ));
  end

  function automatic bit in_region(input int seq, input longint unsigned lo,
                                   input longint unsigned last, input bit write);
    foreach (region_seq[i])
      if (region_seq[i] == seq && (region_write[i] || !write) && lo >= region_lo[i] &&
          last <= region_last[i] && last >= lo)
        return 1'b1;
    return 1'b0;
  endfunction

  // A record expected as PERM_FAULT with reason TIMEOUT may follow a drain that timed out.
  function automatic bit timed_out_drain(input int seq);
    return job_checked[seq] && rec_mask[seq][0] &&
        rec_want[seq*REC_CHECKED][7:0] == {4'(header("RSN_TIMEOUT")), 4'(header("ST_PERM_FAULT"))};
  endfunction

  function automatic bit is_base(input int seq, input longint unsigned addr);
    foreach (region_seq[i]) if (region_seq[i] == seq && region_lo[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // HOST ACTIONS

  typedef struct {
    int kind;
    int seq;
    int event_kind;
    int pass;
    int delay;
    longint unsigned addr;
    logic [AXI_DATA_BITS-1:0] value;
    int target;
    int nth;
    bit armed;
    bit done;
    longint unsigned due;
  } action_t;

  action_t actions[$];

  function automatic void host_event(input int event_kind, input int seq, input int pass);
    foreach (actions[i])
      if (!actions[i].armed && !actions[i].done && actions[i].event_kind == event_kind &&
          (event_kind == EV_RESET || actions[i].seq == seq) &&
          (event_kind == EV_DESC || actions[i].pass == pass)) begin
        actions[i].armed = 1'b1;
        actions[i].due   = cycle + actions[i].delay;
      end
  endfunction

  // Actions taken by the register driver, between its accesses.
  function automatic int driver_action_due();
    foreach (actions[i])
      if (actions[i].armed && !actions[i].done && actions[i].due <= cycle &&
          actions[i].kind inside {ACT_ABORT, ACT_RESET, ACT_TIMEOUT, ACT_DISABLE})
        return i;
    return -1;
  endfunction

  function automatic int driver_action_armed();
    foreach (actions[i])
      if (actions[i].armed && !actions[i].done &&
          actions[i].kind inside {ACT_ABORT, ACT_RESET, ACT_TIMEOUT, ACT_DISABLE})
        return i;
    return -1;
  endfunction

  // BUS MONITOR
  logic [AXI_LEN_BITS-1:0] read_len[1<<AXI_ID_BITS][$];
  int inflight = 0;
  int inflight_peak = 0;
  bit error_seen[int];
  int desc_reads = 0;
  int array_reads = 0;
  int desc_fetches[int];  // descriptor reads of each job
  longint backlog = 0;  // array read beats of the attempt not yet matched by a data write beat
  longint backlog_peak = 0;

  // TIME-OUTS OF THE DESCRIPTOR FETCH AND THE RECORD WRITE
  localparam int WAIT_DESC = 0;
  localparam int WAIT_RECORD = 1;
  int rt_wait[int];  // job whose fetch or record write is expected to time out, by wait kind
  bit rt_at_once[int];  // the host clears RTIMEOUT while the transfer still waits
  bit rt_seen[int];
  bit pf_fetch[int];  // job whose descriptor fetch meets a table fault outside a job
  bit pf_seen[int];
  bit refetch_allowed = 1'b0;  // a dropped descriptor fetch may be followed by its repeat
  bit desc_ar_waiting = 1'b0, record_aw_waiting = 1'b0, record_burst_open = 1'b0;
  longint unsigned wait_progress = 0;  // last progress of a descriptor fetch or record write
  longint unsigned wait_answer = 0;  // its last read beat or its write response
  longint unsigned irq_rise = 0;
  longint unsigned timeout_written = 0;  // cycle of a PASS_TIMEOUT write by an action in this phase
  int unsigned timeout_action_value = 0;
  logic irq_before = 1'b0;

  always @(posedge clk) begin
    if (irq && !irq_before) irq_rise = cycle;
    irq_before = irq;
  end
  longint unsigned read_lo = 0, read_last = 0;  // array that the running attempt reads

  always @(posedge clk) begin
    if (!rst_n) begin
      current_seq = -1;
      attempt = -1;
      writes_open = 0;
      inflight = 0;
      foreach (read_len[i]) read_len[i].delete();
    end else begin
      // PROGRESS OF THE DESCRIPTOR FETCH AND THE RECORD WRITE
      if (u_harness.m_arvalid && u_harness.m_arid == 0 && !desc_ar_waiting) begin
        desc_ar_waiting = 1'b1;
        wait_progress   = cycle;
      end
      if (u_harness.m_arvalid && u_harness.m_arready && u_harness.m_arid == 0) begin
        desc_ar_waiting = 1'b0;
        wait_progress   = cycle;
      end
      if (u_harness.m_rvalid && u_harness.m_rready && u_harness.m_rid == 0) begin
        if (u_harness.m_rlast) wait_answer = cycle;
        else wait_progress = cycle;
      end
      if (u_harness.m_awvalid && u_harness.m_awid == 0 && !record_aw_waiting) begin
        record_aw_waiting = 1'b1;
        wait_progress = cycle;
      end
      if (u_harness.m_awvalid && u_harness.m_awready && u_harness.m_awid == 0) begin
        record_aw_waiting = 1'b0;
        record_burst_open = 1'b1;
        wait_progress = cycle;
      end
      if (u_harness.m_wvalid && u_harness.m_wready && record_burst_open && writes_open == 0) begin
        wait_progress = cycle;
        if (u_harness.m_wlast) record_burst_open = 1'b0;
      end
      if (u_harness.m_bvalid && u_harness.m_bready && u_harness.m_bid == 0) wait_answer = cycle;

      // READ REQUESTS
      if (u_harness.m_arvalid && u_harness.m_arready) array_reads++;
      if (u_harness.m_arvalid && u_harness.m_arready) begin
        automatic longint unsigned addr = u_harness.m_araddr;
        automatic longint unsigned last = addr + (u_harness.m_arlen + 1) * BEAT_BYTES - 1;
        read_len[u_harness.m_arid].push_back(u_harness.m_arlen);
        if (u_harness.m_arlen == BURST_BEATS - 1) begin
          inflight++;
          if (inflight > inflight_peak) inflight_peak = inflight;
        end
        if (u_harness.m_arid == 0) begin
          automatic longint unsigned slot = (addr - dring_base) / DESC_SLOT;
          desc_reads++;
          if (addr < dring_base || slot >= (1 << ring_log2) || addr % DESC_SLOT != 0)
            mismatch($sformatf("descriptor read at %h outside the ring", addr));
          else if (!job_of_slot.exists(int'(slot)))
            mismatch($sformatf("descriptor read of slot %0d, which holds no posted job", slot));
          else if (current_seq >= 0 && refetch_allowed && int'(slot) == current_slot) begin
            refetch_allowed = 1'b0;
            desc_fetches[current_seq]++;
            $display("NOTE cycle %0d: job %0d descriptor fetched again after its time-out", cycle,
                     current_seq);
          end else begin
            if (current_seq >= 0)
              mismatch($sformatf("descriptor read of slot %0d while job %0d runs", slot,
                                 current_seq));
            current_seq = job_of_slot[int'(slot)];
            current_slot = int'(slot);
            desc_fetches[current_seq] = desc_fetches.exists(current_seq) ?
                desc_fetches[current_seq] + 1 : 1;
            attempt = -1;
            attempt_beats = 0;
            attempt_written = 1'b0;
            if (!job_start.exists(current_seq)) job_start[current_seq] = cycle;
            host_event(EV_DESC, current_seq, 0);
          end
        end else if (current_seq < 0) begin
          mismatch($sformatf("array read at %h with no job running", addr));
        end else begin
          if (job_noaccess[current_seq])
            mismatch($sformatf("job %0d (%s) reads %h, expected no array access", current_seq,
                               job_name[current_seq], addr));
          else if (!in_region(current_seq, addr, last, 1'b0))
            mismatch($sformatf("job %0d (%s) reads %h outside its arrays", current_seq,
                               job_name[current_seq], addr));
          if (is_base(current_seq, addr)) begin
            foreach (region_seq[i])
              if (region_seq[i] == current_seq && region_lo[i] == addr) begin
                read_lo   = region_lo[i];
                read_last = region_last[i];
              end
            attempt++;
            attempt_beats = 0;
            attempt_written = 1'b0;
            backlog = 0;
            host_event(EV_READ, current_seq, attempt);
          end
        end
      end

      // READ DATA
      if (u_harness.m_rvalid && u_harness.m_rready && u_harness.m_rresp[1] && current_seq >= 0 &&
          !error_seen.exists(current_seq)) begin
        automatic int open_bursts = 0;
        foreach (read_len[i]) open_bursts += read_len[i].size();
        error_seen[current_seq] = 1'b1;
        $display("NOTE job %0d: first error beat at cycle %0d with %0d read bursts open",
                 current_seq, cycle, open_bursts);
      end
      if (u_harness.m_rvalid && u_harness.m_rready && u_harness.m_rlast) begin
        if (read_len[u_harness.m_rid].size() == 0)
          mismatch($sformatf("read data on ID %0d with no burst open", u_harness.m_rid));
        else if (read_len[u_harness.m_rid].pop_front() == BURST_BEATS - 1) inflight--;
      end

      // WRITE REQUESTS
      if (u_harness.m_awvalid && u_harness.m_awready) begin
        automatic longint unsigned addr = u_harness.m_awaddr;
        automatic longint unsigned last = addr + (u_harness.m_awlen + 1) * BEAT_BYTES - 1;
        if (current_seq < 0) mismatch($sformatf("write at %h with no job running", addr));
        else if (u_harness.m_awid == 0) begin
          $display("NOTE cycle %0d: job %0d record address", cycle, current_seq);
          // After a drain or flush that timed out, the record does not wait for the drain, and
          // only a data burst between its address and its last beat is out of order.
          if (timed_out_drain(current_seq)) begin
            foreach (u_harness.writes[i])
              if (u_harness.writes[i].id != 0)
                mismatch($sformatf("job %0d record written inside the data burst at %h",
                                   current_seq, u_harness.writes[i].addr));
          end else begin
            if (writes_open != 0)
              mismatch($sformatf("job %0d record written with %0d data write bursts unanswered",
                                 current_seq, writes_open));
            if (read_len[1].size() + read_len[2].size() != 0)
              mismatch($sformatf("job %0d record written with %0d array reads in flight",
                                 current_seq, read_len[1].size() + read_len[2].size()));
          end
          if (addr != cring_base + current_slot * REC_SLOT)
            mismatch($sformatf("job %0d record written at %h, its slot is at %h", current_seq, addr,
                               cring_base + current_slot * REC_SLOT));
        end else begin
          writes_open++;
          if (job_noaccess[current_seq])
            mismatch($sformatf("job %0d (%s) writes %h, expected no array access", current_seq,
                               job_name[current_seq], addr));
          else if (!in_region(current_seq, addr, last, 1'b1))
            mismatch($sformatf("job %0d (%s) writes %h outside dst and scratch", current_seq,
                               job_name[current_seq], addr));
          else if (attempt >= 0 && addr <= read_last && last >= read_lo)
            mismatch($sformatf("job %0d (%s) attempt %0d writes %h in the array it reads", current_seq,
                               job_name[current_seq], attempt, addr));
        end
      end
      if (u_harness.m_wvalid && u_harness.m_wready && current_seq >= 0 && attempt >= 0)
        attempt_beats++;
      if (u_harness.m_rvalid && u_harness.m_rready && u_harness.m_rid != 0) backlog++;
      if (u_harness.m_wvalid && u_harness.m_wready && !record_burst_open) backlog--;
      if (backlog > backlog_peak) backlog_peak = backlog;

      // WRITE RESPONSES
      if (u_harness.m_bvalid && u_harness.m_bready) begin
        if (u_harness.m_bid == 0) begin
          if (current_seq >= 0) begin
            job_end[current_seq] = cycle;
            current_seq = -1;
          end
        end else begin
          writes_open--;
        end
      end
      if (current_seq >= 0 && attempt >= 0 && !attempt_written && writes_open == 0 &&
          attempt_beats >= job_count[current_seq]) begin
        attempt_written = 1'b1;
        $display("NOTE cycle %0d: job %0d attempt %0d has every write response", cycle, current_seq,
                 attempt);
        host_event(EV_WRITTEN, current_seq, attempt);
      end

      // MEMORY CORRUPTION BY ANOTHER MASTER
      foreach (actions[i])
        if (actions[i].kind == ACT_CORRUPT && actions[i].armed && !actions[i].done &&
            actions[i].due <= cycle) begin
          actions[i].done = 1'b1;
          u_harness.u_mem.write_beat(actions[i].addr, actions[i].value);
          $display("NOTE cycle %0d: another master writes %h at %h", cycle, actions[i].value,
                   actions[i].addr);
        end
    end
  end

  // UPSETS
  `include "tb_ntt_upsets.svh"

  // PERFORMANCE COUNTERS SINCE RESET
  longint unsigned passes_sum = 0, elems_sum = 0;
  bit elems_known = 1'b1;  // every job since reset ended OK without a retry

  task automatic perf_check();
    int unsigned value, high;
    reg_read("PERF_PASSES", value);
    $display("NOTE PERF_PASSES %0d, records give %0d", value, passes_sum);
    if (value != passes_sum)
      mismatch($sformatf("PERF_PASSES is %0d, the records since reset give %0d passes", value,
                         passes_sum));
    reg_read("PERF_ELEMS_LO", value);
    reg_read("PERF_ELEMS_HI", high);
    $display("NOTE PERF_ELEMS %0d", {high, value});
    if (elems_known && {high, value} != elems_sum)
      mismatch($sformatf("PERF_ELEMS is %0d, the jobs since reset wrote %0d elements",
                         {high, value}, elems_sum));
  endtask

  // RECORD CHECK
  task automatic check_record(input int slot, output int status);
    int seq = job_of_slot[slot];
    longint unsigned addr = cring_base + slot * REC_SLOT;
    logic [31:0] word[REC_WORDS];
    int bad = 0;

    for (int i = 0; i < REC_SLOT / BEAT_BYTES; i++) begin
      logic [AXI_DATA_BITS-1:0] beat = u_harness.u_mem.read_beat(addr + i * BEAT_BYTES);
      for (int k = 0; k < 8; k++) word[i*8+k] = beat[32*k+:32];
    end
    status = int'(word[0][3:0]);
    job_done[seq] = 1'b1;
    passes_sum += word[5];
    if (status == 0 && word[4] == 0) elems_sum += job_count[seq] * word[5];
    else elems_known = 1'b0;
    $display("RECORD job=%0d status=%0d reason=%0d pass=%0d index=%0d tag=%h retries=%0d passes=%0d",
             seq, word[0][3:0], word[0][7:4], word[0][10:8], word[1], {word[3], word[2]}, word[4],
             word[5]);
    if (!job_checked[seq]) return;
    if (drain_job.exists(seq)) drain_expect(seq);

    for (int i = 0; i < REC_CHECKED; i++)
      if (rec_mask[seq][i] && word[i] !== rec_want[seq*REC_CHECKED+i]) bad++;
    for (int i = REC_CHECKED; i < REC_WORDS; i++) if (word[i] !== 0) bad++;
    if (bad != 0)
      mismatch($sformatf(
               "job %0d (%s): record status %h index %0d tag %h retries %0d passes %0d, expected status %h index %0d tag %h retries %0d passes %0d (mask %b)",
               seq,
               job_name[seq],
               word[0],
               word[1],
               {word[3], word[2]},
               word[4],
               word[5],
               rec_want[seq*REC_CHECKED+0],
               rec_want[seq*REC_CHECKED+1],
               {rec_want[seq*REC_CHECKED+3], rec_want[seq*REC_CHECKED+2]},
               rec_want[seq*REC_CHECKED+4],
               rec_want[seq*REC_CHECKED+5],
               rec_mask[seq][REC_CHECKED-1:0]
               ));
    if (retry_min.exists(seq)) begin
      if (int'(word[4]) < retry_min[seq] || int'(word[4]) > retry_max[seq])
        mismatch($sformatf("job %0d (%s): %0d retries, expected %0d to %0d", seq, job_name[seq],
                           word[4], retry_min[seq], retry_max[seq]));
      if (retry_base[seq] >= 0 && int'(word[5]) != retry_base[seq] + int'(word[4]))
        mismatch($sformatf("job %0d (%s): %0d passes with %0d retries, expected %0d", seq,
                           job_name[seq], word[5], word[4], retry_base[seq] + int'(word[4])));
    end
    if (status == 0 && rec_want[seq*REC_CHECKED][3:0] == 0) check_arrays(seq);
  endtask

  function automatic void drain_expect(input int seq);
    int hits = 0;
    int listed = 0;
    bit found = 1'b0;
    longint unsigned lowest = 0;
    foreach (drain_seq[i]) begin
      if (drain_seq[i] != seq) continue;
      listed++;
      if (!u_harness.u_mem.read_hold_hit.exists(drain_addr[i] >> 5)) continue;
      hits++;
      if (!found) rec_want[seq*REC_CHECKED+1] = 32'(drain_index[i]);
      if (!found || drain_index[i] < lowest) lowest = drain_index[i];
      found = 1'b1;
    end
    if (found)
      $display("NOTE job %0d: %0d beats answered with an error after the read hold, the first in read order is element %0d, the lowest element %0d",
               seq, hits, rec_want[seq*REC_CHECKED+1], lowest);
    else $display("NOTE job %0d: no beat answered with an error after the read hold", seq);
    if (listed != 0 && !found)
      mismatch($sformatf("job %0d (%s): no beat of its drain was answered with an error", seq,
                         job_name[seq]));
    if (listed == 0) begin
      foreach (u_harness.u_mem.read_hold_hit[key])
        if (in_region(seq, key << 5, (key << 5) + BEAT_BYTES - 1, 1'b0)) begin
          mismatch($sformatf("job %0d (%s): the element at %h was answered with an error after the read hold",
                             seq, job_name[seq], key << 5));
          break;
        end
    end
  endfunction

  function automatic void check_arrays(input int seq);
    int shown = 0;
    int bad = 0;
    foreach (want_seq[r]) begin
      if (want_seq[r] != seq) continue;
      for (longint unsigned i = 0; i < want_count[r]; i++) begin
        longint unsigned addr = want_lo[r] + i * BEAT_BYTES;
        logic [AXI_DATA_BITS-1:0] seen = u_harness.u_mem.read_beat(addr);
        if (seen !== want_beat[addr>>5]) begin
          bad++;
          if (shown < MAX_SHOWN) begin
            shown++;
            mismatch($sformatf("job %0d (%s): element %0d of the array at %h is %h, expected %h",
                               seq, job_name[seq], i, want_lo[r], seen, want_beat[addr>>5]));
          end
        end
      end
    end
    if (bad != 0) $display("NOTE job %0d: %0d elements differ", seq, bad);
  endfunction

  function automatic void check_kept();
    int shown = 0;
    foreach (keep_beat[key]) begin
      logic [AXI_DATA_BITS-1:0] seen = u_harness.u_mem.read_beat(key << 5);
      if (seen !== keep_beat[key] && shown < MAX_SHOWN) begin
        shown++;
        mismatch($sformatf("src element at %h changed to %h from %h", key << 5, seen,
                           keep_beat[key]));
      end
    end
  endfunction

  // COUNTERS OF ONE JOB
  // A job's change of a counter is taken from the previous job's completion to its own.
  string job_count_name[$];
  int job_count_seq[$];
  longint job_count_min[$], job_count_max[$];
  int unsigned count_seen[string];

  task automatic job_counters(input int seq);
    foreach (job_count_seq[i]) begin
      int unsigned value, delta;
      if (job_count_seq[i] != seq) continue;
      reg_read(job_count_name[i], value);
      delta = value - (count_seen.exists(job_count_name[i]) ? count_seen[job_count_name[i]] : 0);
      count_seen[job_count_name[i]] = value;
      $display("COUNT job=%0d %s=%0d", seq, job_count_name[i], delta);
      if (delta < job_count_min[i] || (job_count_max[i] >= 0 && delta > job_count_max[i]))
        mismatch($sformatf("job %0d (%s): %s changed by %0d, expected %0d to %0d", seq,
                           job_name[seq], job_count_name[i], delta, job_count_min[i],
                           job_count_max[i]));
    end
  endtask

  task automatic counters_seen();
    foreach (job_count_name[i]) begin
      int unsigned value;
      reg_read(job_count_name[i], value);
      count_seen[job_count_name[i]] = value;
    end
  endtask

  // RATE AND SETUP LINES
  task automatic report_job(input int seq);
    int unsigned value;
    job_counters(seq);
    if (job_setup.exists(seq)) begin
      reg_read("PERF_SETUP", value);
      $display("SETUP after=%s cycles=%0d", job_setup[seq], value);
    end
    if (rate_name.exists(seq)) begin
      longint unsigned cycles = job_end[seq] - job_start[seq];
      real rate = real'(rate_elements[seq]) / real'(cycles);
      $display("RATE name=%s elements=%0d cycles=%0d rate=%0.4f", rate_name[seq],
               rate_elements[seq], cycles, rate);
      if (rate_kind[seq] == 0 && rate < rate_target[seq])
        mismatch($sformatf("%s: %0.4f elements per cycle, the target is at least %0.3f",
                           rate_name[seq], rate, rate_target[seq]));
      if (rate_kind[seq] == 1 && real'(cycles) > rate_target[seq])
        mismatch($sformatf("%s: done in %0d cycles, the target is at most %0.0f", rate_name[seq],
                           cycles, rate_target[seq]));
    end
  endtask

  // HALTED RING
  task automatic pfault_check(input int seq, input int unsigned head);
    int unsigned value, new_head;
    reg_read("STATUS", value);
    if ((value & header("STATUS_PFAULT")) == 0 || (value & header("STATUS_HALTED")) == 0)
      mismatch($sformatf("job %0d: STATUS %h after a permanent fault, expected PFAULT and HALTED",
                         seq, value));
    repeat (HALT_HOLD) @(posedge clk);
    reg_read("RING_HEAD", new_head);
    if (new_head != head)
      mismatch($sformatf("ring moved from %0d to %0d while halted", head, new_head));
    reg_write("STATUS", header("STATUS_PFAULT"));
    reg_read("STATUS", value);
    if ((value & (header("STATUS_PFAULT") | header("STATUS_HALTED"))) != 0)
      mismatch($sformatf("STATUS %h after PFAULT was cleared", value));
  endtask

  // PHASE
  int phase_jobs[$];
  bit timeout_set = 1'b0;
  int unsigned timeout_value;
  bit scrub_set = 1'b0;
  int unsigned scrub_ctrl, scrub_interval;
  longint unsigned werr_lo[int], werr_hi[int];  // record slot answered with an error, by job

  // A lost record halts the ring. The host repairs the slot, clears WERR and the job runs again.
  task automatic werr_check(input int seq, input int unsigned head);
    int unsigned value, new_head;
    reg_read("STATUS", value);
    if ((value & header("STATUS_WERR")) == 0 || (value & header("STATUS_HALTED")) == 0)
      mismatch($sformatf("job %0d: STATUS %h after a lost record, expected WERR and HALTED", seq,
                         value));
    repeat (HALT_HOLD) @(posedge clk);
    reg_read("RING_HEAD", new_head);
    if (new_head != head)
      mismatch($sformatf("ring moved from %0d to %0d while halted on a lost record", head,
                         new_head));
    passes_sum += rec_want[seq*REC_CHECKED+5];
    elems_sum += job_count[seq] * rec_want[seq*REC_CHECKED+5];
    u_harness.remove_write_errors(werr_lo[seq], werr_hi[seq]);
    werr_lo.delete(seq);
    reg_write("STATUS", header("STATUS_WERR"));
    $display("NOTE job %0d: record slot repaired and WERR cleared at cycle %0d", seq, cycle);
  endtask
  bit phase_cut = 1'b0;  // ended by a reset

  // The interrupt bit of a time-out in the descriptor fetch or the record write, zero when the
  // register header has none, so that cases without such a time-out run on either map.
  function automatic int unsigned rtimeout_irq();
    int unsigned value = gv_ntt_tb_reg("IRQ_RTIMEOUT");
    return value == 32'hFFFF_FFFF ? 0 : value;
  endfunction

  function automatic int unsigned pass_timeout_now();
    int unsigned value = timeout_written != 0 ? timeout_action_value : timeout_value;
    if (!timeout_set && timeout_written == 0) return header("PASS_TIMEOUT_RESET");
    if (value != 0 && value < header("PASS_TIMEOUT_MIN")) return header("PASS_TIMEOUT_MIN");
    return value;
  endfunction

  // A fetch or record write that timed out halts the ring and still waits for its answer. The
  // host clears RTIMEOUT at once or after the answer, and the ring goes on.
  task automatic rtimeout_check(input int unsigned head);
    int seq = job_of_slot.exists(head) ? job_of_slot[head] : -1;
    int unsigned value, new_head, want_head;
    int unsigned halting = header("STATUS_PFAULT") | header("STATUS_WERR");
    int reads_before;
    longint unsigned late = irq_rise - wait_progress;
    longint unsigned limit = pass_timeout_now();
    logic [AXI_DATA_BITS-1:0] beat;
    // A late answer can come before the flag is set, and the transfer has then ended.
    bit answered = wait_answer > wait_progress && wait_answer <= irq_rise;

    $display("NOTE cycle %0d: RTIMEOUT with job %0d at the head, interrupt %0d cycles after the last progress of the wait",
             cycle, seq, late);
    if (seq < 0 || !rt_wait.exists(seq) || rt_seen.exists(seq)) begin
      mismatch($sformatf("IRQ_STATUS.RTIMEOUT with job %0d at the head, expected none", seq));
      reg_write("STATUS", header("STATUS_RTIMEOUT"));
      return;
    end
    rt_seen[seq] = 1'b1;
    want_head = head;
    if (rt_wait[seq] == WAIT_RECORD && !werr_lo.exists(seq))
      want_head = (head + 1) & ((1 << ring_log2) - 1);
    if (answered) begin
      $display("NOTE cycle %0d: job %0d answered %0d cycles after the last progress, before the interrupt",
               cycle, seq, wait_answer - wait_progress);
      if (wait_answer - wait_progress <= limit + 1)
        mismatch($sformatf("job %0d: RTIMEOUT for an answer %0d cycles after the last progress, PASS_TIMEOUT is %0d",
                           seq, wait_answer - wait_progress, limit));
    end
    // A PASS_TIMEOUT written below the running count fires at once, within the register write.
    if (timeout_written > wait_progress && timeout_written - wait_progress >= limit) begin
      if (irq_rise < timeout_written || irq_rise > timeout_written + 16)
        mismatch($sformatf("job %0d: RTIMEOUT interrupt %0d cycles after PASS_TIMEOUT %0d was written below the running count",
                           seq, irq_rise - timeout_written, limit));
    end else if (irq_rise > wait_progress && (late + 1 < limit || late > limit + 6))
      mismatch($sformatf("job %0d: RTIMEOUT interrupt %0d cycles after the last progress, PASS_TIMEOUT is %0d",
                         seq, late, limit));
    reg_read("STATUS", value);
    if ((value & header("STATUS_RTIMEOUT")) == 0 || (value & header("STATUS_HALTED")) == 0 ||
        ((value & header("STATUS_BUSY")) != 0) == answered)
      mismatch($sformatf("job %0d: STATUS %h after the time-out, expected RTIMEOUT, HALTED and %s",
                         seq, value, answered ? "no BUSY" : "BUSY"));
    reg_read("RING_HEAD", new_head);
    if (new_head != (answered ? want_head : head))
      mismatch($sformatf("job %0d: RING_HEAD %0d at the time-out, expected %0d", seq, new_head,
                         answered ? want_head : head));
    if (rt_wait[seq] == WAIT_DESC) refetch_allowed = 1'b1;

    if (rt_at_once[seq]) begin
      reg_write("STATUS", header("STATUS_RTIMEOUT"));
      reg_read("STATUS", value);
      $display("NOTE cycle %0d: job %0d RTIMEOUT cleared while the transfer waits, STATUS %h", cycle,
               seq, value);
      if ((value & header("STATUS_RTIMEOUT")) != 0 ||
          ((value & header("STATUS_HALTED")) != 0) != ((value & halting) != 0))
        mismatch($sformatf("job %0d: STATUS %h after RTIMEOUT was cleared", seq, value));
      if ((value & header("STATUS_BUSY")) == 0 && !answered)
        mismatch($sformatf("job %0d: STATUS %h, the transfer should still wait", seq, value));
      return;
    end

    // ANSWER, THEN THE HALT
    do begin
      repeat (64) @(posedge clk);
      reg_read("STATUS", value);
    end while ((value & header("STATUS_BUSY")) != 0);
    $display("NOTE cycle %0d: job %0d transfer answered, STATUS %h", cycle, seq, value);
    if ((value & header("STATUS_RTIMEOUT")) == 0 || (value & header("STATUS_HALTED")) == 0)
      mismatch($sformatf("job %0d: STATUS %h once the transfer ended, expected RTIMEOUT and HALTED",
                         seq, value));
    reads_before = array_reads;
    repeat (HALT_HOLD) @(posedge clk);
    reg_read("RING_HEAD", new_head);
    if (new_head != want_head)
      mismatch($sformatf("job %0d: RING_HEAD %0d while halted by RTIMEOUT, expected %0d", seq,
                         new_head, want_head));
    if (array_reads != reads_before)
      mismatch($sformatf("job %0d: %0d reads while halted by RTIMEOUT", seq,
                         array_reads - reads_before));
    if (rt_wait[seq] == WAIT_DESC) begin
      for (int i = 0; i < REC_SLOT / BEAT_BYTES; i++) begin
        beat = u_harness.u_mem.read_beat(cring_base + head * REC_SLOT + i * BEAT_BYTES);
        if (beat != 0) mismatch($sformatf("job %0d: record written after a dropped fetch", seq));
      end
      current_seq = -1;
      refetch_allowed = 1'b0;
    end
    reg_write("STATUS", header("STATUS_RTIMEOUT"));
    reg_read("STATUS", value);
    $display("NOTE cycle %0d: job %0d RTIMEOUT cleared, STATUS %h", cycle, seq, value);
    if ((value & header("STATUS_RTIMEOUT")) != 0 ||
        ((value & header("STATUS_HALTED")) != 0) != ((value & halting) != 0))
      mismatch($sformatf("job %0d: STATUS %h after RTIMEOUT was cleared", seq, value));
  endtask

  // A table fault outside a job while a descriptor is fetched sets PFAULT at once. The fetch
  // ends, the descriptor is dropped with no record, and the host clears PFAULT to have it fetched
  // again.
  task automatic pfault_fetch_check(input int unsigned head, input int unsigned irq_bits);
    int seq = job_of_slot[head];
    int unsigned value, new_head, count, count_after;
    int reads_before;
    logic [AXI_DATA_BITS-1:0] beat;

    pf_seen[seq] = 1'b1;
    $display("NOTE cycle %0d: PFAULT with no record while job %0d is fetched", cycle, seq);
    if ((irq_bits & ~header("IRQ_PFAULT")) != 0)
      mismatch($sformatf("job %0d: IRQ_STATUS %h at a table fault outside a job", seq, irq_bits));
    if (current_seq != seq)
      mismatch($sformatf("job %0d: PFAULT outside a job before its descriptor fetch", seq));
    reg_read("STATUS", value);
    reg_read("CNT_PFAULT", count);
    if ((value & header("STATUS_PFAULT")) == 0 || (value & header("STATUS_HALTED")) == 0 ||
        (value & header("STATUS_BUSY")) == 0)
      mismatch($sformatf("job %0d: STATUS %h at a table fault during its fetch, expected PFAULT, HALTED and BUSY",
                         seq, value));
    if (count == 0)
      mismatch($sformatf("job %0d: CNT_PFAULT 0 at a table fault during its fetch", seq));

    // FETCH ENDS, DESCRIPTOR DROPPED
    do begin
      repeat (64) @(posedge clk);
      reg_read("STATUS", value);
    end while ((value & header("STATUS_BUSY")) != 0);
    $display("NOTE cycle %0d: job %0d fetch ended, STATUS %h", cycle, seq, value);
    current_seq = -1;
    reads_before = array_reads;
    repeat (HALT_HOLD) @(posedge clk);
    reg_read("STATUS", value);
    reg_read("RING_HEAD", new_head);
    reg_read("CNT_PFAULT", count_after);
    if ((value & header("STATUS_PFAULT")) == 0 || (value & header("STATUS_HALTED")) == 0 ||
        (value & header("STATUS_BUSY")) != 0)
      mismatch($sformatf("job %0d: STATUS %h after the dropped fetch, expected PFAULT and HALTED",
                         seq, value));
    if (new_head != head)
      mismatch($sformatf("job %0d: RING_HEAD %0d after the dropped fetch, expected %0d", seq,
                         new_head, head));
    if (count_after != count)
      mismatch($sformatf("job %0d: CNT_PFAULT %0d after the dropped fetch, %0d at the fault", seq,
                         count_after, count));
    if (array_reads != reads_before)
      mismatch($sformatf("job %0d: %0d reads while halted by PFAULT", seq,
                         array_reads - reads_before));
    for (int i = 0; i < REC_SLOT / BEAT_BYTES; i++) begin
      beat = u_harness.u_mem.read_beat(cring_base + head * REC_SLOT + i * BEAT_BYTES);
      if (beat != 0) mismatch($sformatf("job %0d: record written after a dropped fetch", seq));
    end

    reg_write("STATUS", header("STATUS_PFAULT"));
    reg_read("STATUS", value);
    $display("NOTE cycle %0d: job %0d PFAULT cleared, STATUS %h", cycle, seq, value);
    if ((value & (header("STATUS_PFAULT") | header("STATUS_HALTED"))) != 0)
      mismatch($sformatf("STATUS %h after PFAULT was cleared", value));
  endtask

  task automatic take_action(input int i);
    actions[i].done = 1'b1;
    case (actions[i].kind)
      ACT_ABORT: begin
        $display("NOTE abort at cycle %0d (due %0d), job %0d attempt %0d", cycle, actions[i].due,
                 current_seq, attempt);
        reg_write("CTRL", header("CTRL_ENABLE") | header("CTRL_ABORT"));
        $display("NOTE abort written at cycle %0d", cycle);
      end
      ACT_TIMEOUT: begin
        $display("NOTE PASS_TIMEOUT %0d at cycle %0d", actions[i].value, cycle);
        timeout_written = cycle;
        timeout_action_value = actions[i].value[31:0];
        reg_write("PASS_TIMEOUT", actions[i].value[31:0]);
      end
      ACT_DISABLE: begin
        int unsigned value, head, new_head;
        int reads_before;
        $display("NOTE CTRL.ENABLE cleared at cycle %0d, job %0d attempt %0d", cycle, current_seq,
                 attempt);
        reg_write("CTRL", 0);
        do reg_read("STATUS", value); while ((value & header("STATUS_BUSY")) != 0);
        reg_read("RING_HEAD", head);
        reads_before = desc_reads;
        repeat (actions[i].nth) @(posedge clk);
        reg_read("RING_HEAD", new_head);
        if (desc_reads != reads_before || new_head != head)
          mismatch($sformatf("%0d descriptors fetched and head %0d to %0d with CTRL.ENABLE clear",
                             desc_reads - reads_before, head, new_head));
        reg_write("CTRL", header("CTRL_ENABLE"));
        $display("NOTE CTRL.ENABLE set again at cycle %0d, head %0d", cycle, new_head);
      end
      default: begin
        $display("NOTE reset at cycle %0d, job %0d attempt %0d", cycle, current_seq, attempt);
        apply_reset(16);
        phase_cut = 1'b1;
      end
    endcase
  endtask

  task automatic run_phase(input int log2);
    int unsigned value, irq_bits, head, new_head, tail;
    int unsigned owed = 0;
    int posted = 0;
    int done = 0;
    int size = 1 << log2;

    ring_log2 = log2;
    timeout_written = 0;
    job_of_slot.delete();
    phase_cut = 1'b0;
    reg_write("DRING_BASE_LO", dring_base[31:0]);
    reg_write("DRING_BASE_HI", dring_base[63:32]);
    reg_write("CRING_BASE_LO", cring_base[31:0]);
    reg_write("CRING_BASE_HI", cring_base[63:32]);
    reg_write("RING_LOG2", log2);
    reg_read("RING_LOG2", value);
    if (value != log2) mismatch($sformatf("RING_LOG2 reads %0d, written %0d", value, log2));
    reg_write("IRQ_ENABLE", header("IRQ_DONE") | header("IRQ_ERROR") | header("IRQ_PFAULT") |
              header("IRQ_WERR") | rtimeout_irq());
    if (scrub_set) begin
      reg_write("SCRUB_INTERVAL", scrub_interval);
      reg_write("SCRUB_CTRL", scrub_ctrl);
    end
    if (timeout_set) begin
      reg_write("PASS_TIMEOUT", timeout_value);
      reg_read("PASS_TIMEOUT", value);
      if (value != timeout_value)
        mismatch($sformatf("PASS_TIMEOUT reads %h, written %h", value, timeout_value));
    end
    reg_write("CTRL", header("CTRL_ENABLE"));
    reg_read("RING_HEAD", head);
    reg_read("RING_TAIL", tail);
    if (head != tail) mismatch($sformatf("ring starts at head %0d tail %0d", head, tail));
    head &= size - 1;
    tail = head;

    while (done < phase_jobs.size()) begin
      int act;
      int unsigned kinds = 0;

      // POST WHILE THERE IS ROOM
      while (posted < phase_jobs.size() && ((tail + 1) & (size - 1)) != head) begin
        int seq = phase_jobs[posted];
        for (int i = 0; i < DESC_SLOT / BEAT_BYTES; i++) begin
          u_harness.u_mem.write_beat(dring_base + tail * DESC_SLOT + i * BEAT_BYTES,
                                     job_desc[seq*4+i]);
          u_harness.u_mem.write_beat(cring_base + tail * REC_SLOT + i * BEAT_BYTES, '0);
        end
        job_of_slot[tail] = seq;
        tail = (tail + 1) & (size - 1);
        reg_write("RING_TAIL", tail);
        posted++;
      end

      // WAIT FOR AN INTERRUPT, A POLL OR AN ACTION
      for (int i = 0; i < POLL_CYCLES && !irq && driver_action_due() < 0; i++) @(posedge clk);
      act = driver_action_due();
      while (act >= 0 && !phase_cut) begin
        take_action(act);
        act = driver_action_due();
      end
      if (phase_cut) begin
        $display("NOTE phase cut by reset, %0d of %0d jobs completed", done, phase_jobs.size());
        return;
      end

      // COMPLETIONS
      reg_read("IRQ_STATUS", irq_bits);
      if ((irq_bits & rtimeout_irq()) != 0) begin
        reg_write("IRQ_STATUS", rtimeout_irq());
        rtimeout_check(head);
        continue;
      end
      if ((irq_bits & header("IRQ_PFAULT")) != 0 && job_of_slot.exists(head) &&
          pf_fetch.exists(job_of_slot[head]) && !pf_seen.exists(job_of_slot[head])) begin
        reg_write("IRQ_STATUS", header("IRQ_PFAULT"));
        pfault_fetch_check(head, irq_bits);
        continue;
      end
      if (irq_bits != 0) reg_write("IRQ_STATUS", irq_bits);
      reg_read("RING_HEAD", new_head);
      if (new_head >= size) mismatch($sformatf("RING_HEAD %0d outside a ring of %0d", new_head, size));
      if ((owed & ~irq_bits) != 0)
        mismatch($sformatf("completion raised no IRQ_STATUS bit %h", owed & ~irq_bits));
      while (head != (new_head & (size - 1)) && done < phase_jobs.size()) begin
        int seq = job_of_slot[head];
        int status;
        check_record(head, status);
        report_job(seq);
        kinds |= status == 0 ? header("IRQ_DONE") : header("IRQ_ERROR");
        head = (head + 1) & (size - 1);
        done++;
        if (status == header("ST_PERM_FAULT")) begin
          kinds |= header("IRQ_PFAULT");
          pfault_check(seq, head);
        end
      end
      if ((irq_bits & header("IRQ_WERR")) != 0) begin
        if (done < phase_jobs.size() && werr_lo.exists(job_of_slot[head])) begin
          werr_check(job_of_slot[head], head);
          irq_bits &= ~header("IRQ_WERR");
        end
      end
      if ((irq_bits & ~(owed | kinds)) != 0)
        mismatch($sformatf("IRQ_STATUS %h with no completion of that kind", irq_bits));
      owed = kinds & ~irq_bits;
    end

    // ACTIONS STILL ARMED
    // A record can complete before an action that its job armed is due. The action is then taken
    // at its own cycle with the ring idle, so that it never lands on a job of the next phase.
    for (int act = driver_action_armed(); act >= 0 && !phase_cut; act = driver_action_armed()) begin
      while (actions[act].due > cycle) @(posedge clk);
      take_action(act);
    end
    if (phase_cut) begin
      $display("NOTE phase cut by reset after its last completion");
      return;
    end

    // QUIET RING
    repeat (16) @(posedge clk);
    reg_read("IRQ_STATUS", irq_bits);
    if ((owed & ~irq_bits) != 0)
      mismatch($sformatf("completion raised no IRQ_STATUS bit %h", owed & ~irq_bits));
    if (irq_bits != 0) reg_write("IRQ_STATUS", irq_bits);
    if (irq_bits & ~owed) mismatch($sformatf("IRQ_STATUS %h after the last completion", irq_bits));
    reg_read("STATUS", value);
    if ((value & header("STATUS_BUSY")) != 0) mismatch("STATUS.BUSY after the last completion");
  endtask

  // RESET VALUES AND TABLE SETUP
  task automatic after_reset();
    int unsigned value;
    int unsigned param0 = (FE << header("PARAM0_FIELD_BITS_SHIFT")) |
        (SUB << header("PARAM0_SUB_LOG_MAX_SHIFT")) | (LOG_MAX << header("PARAM0_LOG_MAX_SHIFT"));
    reg_read("ID", value);
    if (value != header("ID_VALUE")) mismatch($sformatf("ID reads %h", value));
    reg_read("VERSION", value);
    if (value != header("VERSION_VALUE")) mismatch($sformatf("VERSION reads %h", value));
    reg_read("PARAM0", value);
    if (value != param0) mismatch($sformatf("PARAM0 reads %h, expected %h", value, param0));
    reg_read("PARAM1", value);
    $display("NOTE PARAM1 %h: %0d write buffer entries, %0d landing bursts", value,
             value & header("PARAM1_WBUF_DEPTH_MASK"),
             (value & header("PARAM1_LANDING_MASK")) >> header("PARAM1_LANDING_SHIFT"));
    if (FE == 255 && SUB == 12 && value != (1024 | (24 << header("PARAM1_LANDING_SHIFT"))))
      mismatch($sformatf("PARAM1 reads %h at the default build", value));
    reg_read("PASS_TIMEOUT", value);
    if (value != header("PASS_TIMEOUT_RESET")) mismatch($sformatf("PASS_TIMEOUT reads %h", value));
    reg_read("CTRL", value);
    if (value != 0) mismatch($sformatf("CTRL reads %h after reset", value));
    reg_read("CNT_RETRY", value);
    if (value != 0) mismatch($sformatf("CNT_RETRY reads %0d after reset", value));

    // The reset-time tables are built once TABLES_READY is set. A permanent fault of that build
    // ends the wait too, and the case checks it.
    do begin
      repeat (64) @(posedge clk);
      reg_read("STATUS", value);
    end while ((value & (header("STATUS_TABLES_READY") | header("STATUS_PFAULT"))) == 0);
    if ((value & header("STATUS_TABLES_READY")) == 0)
      $display("NOTE STATUS %h at cycle %0d: permanent fault before the tables were built", value,
               cycle);
    reg_read("PERF_SETUP", value);
    $display("SETUP after=reset cycles=%0d", value);
    counters_seen();
    passes_sum = 0;
    elems_sum = 0;
    elems_known = 1'b1;
  endtask

  // CASE FILE
  initial begin : run_case
    string path, word;
    int fd, code, seq, n0, n1, n2, n3;
    longint unsigned a0, a1, count;
    logic [AXI_DATA_BITS-1:0] beat;
    logic [31:0] mask;
    real target;
    string text;

    if (!$value$plusargs("case=%s", path)) finish_test("no +case= given");
    fd = $fopen(path, "r");
    if (fd == 0) finish_test($sformatf("cannot open %s", path));

    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) finish_test("case file ends without an end line");
      case (word)
        "cfg": begin
          code = $fscanf(fd, "%d %d", n0, n1);
          if (code != 2 || n0 != FE || n1 != SUB)
            finish_test($sformatf("case is for FIELD_BITS %0d SUB_LOG_MAX %0d, the build is %0d %0d",
                                  n0, n1, FE, SUB));
        end
        "watchdog": code = $fscanf(fd, "%d", watchdog);
        "mem": begin
          code = $fscanf(fd, "%d %d %d %d", n0, n1, n2, n3);
          u_harness.u_mem.configure(n0, n1, n2 != 0, n3);
        end
        "wmem": begin
          code = $fscanf(fd, "%d", n0);
          u_harness.u_mem.write_stall_percent = n0;
        end
        "rderr": begin
          code = $fscanf(fd, "%h %h %d", a0, a1, n0);
          u_harness.u_mem.add_error(a0, a1, n0[1:0]);
        end
        "wrerr": begin
          code = $fscanf(fd, "%h %h %d", a0, a1, n0);
          u_harness.add_write_error(a0, a1, n0[1:0]);
        end
        "stall": begin
          code = $fscanf(fd, "%h %d %d", a0, n0, n1);
          u_harness.u_mem.add_stall(a0, n0, n1);
        end
        "rhold": begin
          code = $fscanf(fd, "%h %d %d %d %h %h", a0, n0, n1, n2, a1, count);
          u_harness.u_mem.add_read_hold(a0, n0, n1, n2[1:0], a1, count);
        end
        "drainorder": begin
          code = $fscanf(fd, "%d %h %d", seq, a0, count);
          drain_job[seq] = 1'b1;
          for (longint unsigned i = 0; i < count; i++) begin
            code = $fscanf(fd, "%h", a1);
            if (code != 1) finish_test("short drainorder line in the case file");
            drain_seq.push_back(seq);
            drain_index.push_back(a1);
            drain_addr.push_back(a0 + a1 * BEAT_BYTES);
          end
        end
        "arhold": begin
          code = $fscanf(fd, "%h %d", a0, n0);
          u_harness.u_mem.add_ar_hold(a0, n0);
        end
        "awhold", "whold": begin
          code = $fscanf(fd, "%h %d", a0, a1);
          u_harness.add_address_hold(a0, a1, word == "whold");
        end
        "rtimeout": begin
          code = $fscanf(fd, "%d %d %d", seq, n0, n1);
          rt_wait[seq] = n0;
          rt_at_once[seq] = n1 != 0;
        end
        "pfault": begin
          code = $fscanf(fd, "%d", seq);
          pf_fetch[seq] = 1'b1;
        end
        "wstall": begin
          code = $fscanf(fd, "%h %d", a0, a1);
          u_harness.add_write_hold(a0, a1);
        end
        "timeout": begin
          code = $fscanf(fd, "%h", timeout_value);
          timeout_set = 1'b1;
        end
        "fill", "src": begin
          code = $fscanf(fd, "%h %d", a0, count);
          for (longint unsigned i = 0; i < count; i++) begin
            code = $fscanf(fd, "%h", beat);
            if (code != 1) finish_test("short fill line in the case file");
            u_harness.u_mem.write_beat(a0 + i * BEAT_BYTES, beat);
            if (word == "src") keep_beat[(a0>>5)+i] = beat;
          end
        end
        "expect": begin
          code = $fscanf(fd, "%d %h %d", seq, a0, count);
          want_seq.push_back(seq);
          want_lo.push_back(a0);
          want_count.push_back(count);
          for (longint unsigned i = 0; i < count; i++) begin
            code = $fscanf(fd, "%h", beat);
            if (code != 1) finish_test("short expect line in the case file");
            want_beat[(a0>>5)+i] = beat;
          end
        end
        "job": begin
          code = $fscanf(fd, "%d %d %d", seq, count, n0);
          job_count[seq] = count;
          job_noaccess[seq] = n0 != 0;
          job_checked[seq] = 1'b1;
          for (int i = 0; i < 4; i++) begin
            code = $fscanf(fd, "%h", beat);
            job_desc[seq*4+i] = beat;
          end
          code = $fgets(text, fd);
          job_name[seq] = text.substr(1, text.len() - 2);
          if (code == 0) finish_test("bad job line in the case file");
        end
        "region": begin
          code = $fscanf(fd, "%d %d %h %h", seq, n0, a0, a1);
          region_seq.push_back(seq);
          region_write.push_back(n0 != 0);
          region_lo.push_back(a0);
          region_last.push_back(a1);
        end
        "record": begin
          code = $fscanf(fd, "%d %h", seq, mask);
          rec_mask[seq] = mask;
          for (int i = 0; i < REC_CHECKED; i++) begin
            code = $fscanf(fd, "%h", rec_want[seq*REC_CHECKED+i]);
          end
        end
        "unchecked": begin
          code = $fscanf(fd, "%d", seq);
          job_checked[seq] = 1'b0;
        end
        "retry": begin
          code = $fscanf(fd, "%d %d %d %d", seq, n0, n1, n2);
          retry_min[seq]  = n0;
          retry_max[seq]  = n1;
          retry_base[seq] = n2;
        end
        "setup": begin
          code = $fscanf(fd, "%d %s", seq, text);
          job_setup[seq] = text;
        end
        "rate": begin
          code = $fscanf(fd, "%d %s %d %f %d", seq, text, n0, target, count);
          rate_name[seq] = text;
          rate_kind[seq] = n0;
          rate_target[seq] = target;
          rate_elements[seq] = count;
        end
        "inflight": code = $fscanf(fd, "%d", inflight_min);
        "jobcount": begin
          code = $fscanf(fd, "%d %s %d %d", seq, text, n0, n1);
          job_count_seq.push_back(seq);
          job_count_name.push_back(text);
          job_count_min.push_back(n0);
          job_count_max.push_back(n1);
        end
        "count": begin
          code = $fscanf(fd, "%s %d %d", text, n0, n1);
          count_name.push_back(text);
          count_min.push_back(n0);
          count_max.push_back(n1);
        end
        "act": begin
          action_t act;
          code = $fscanf(fd, "%d %d %d %d %d %h %h %d %d", act.kind, act.seq, act.event_kind,
                         act.pass, act.delay, act.addr, act.value, act.target, act.nth);
          if (code != 9) finish_test("bad act line in the case file");
          act.armed = 1'b0;
          act.done  = 1'b0;
          act.due   = 0;
          actions.push_back(act);
        end
        "rings": code = $fscanf(fd, "%h %h", dring_base, cring_base);
        "scrub": begin
          code = $fscanf(fd, "%h %h", scrub_ctrl, scrub_interval);
          scrub_set = 1'b1;
        end
        "regwrite": begin
          code = $fscanf(fd, "%s %h %h", text, a0, a1);
          begin
            logic [1:0] resp;
            raw_write(header({"REG_", text}), a0[31:0], a1[3:0], resp);
            if (resp != RESP_OKAY) mismatch($sformatf("register write of %s answered %0d", text, resp));
          end
        end
        "regcheck": begin
          int unsigned value;
          code = $fscanf(fd, "%s %h %h", text, a0, a1);
          reg_read(text, value);
          if ((value & a1[31:0]) != (a0[31:0] & a1[31:0]))
            mismatch($sformatf("%s reads %h, expected %h under mask %h", text, value, a0[31:0],
                               a1[31:0]));
        end
        "regbad": begin
          int unsigned value;
          logic [1:0] resp;
          code = $fscanf(fd, "%h", a0);
          raw_read(a0[31:0], value, resp);
          if (resp != RESP_SLVERR || value != 0)
            mismatch($sformatf("read of offset %h answered %0d with %h, expected SLVERR and zero",
                               a0, resp, value));
          raw_write(a0[31:0], 32'hFFFF_FFFF, 4'hF, resp);
          if (resp != RESP_SLVERR)
            mismatch($sformatf("write of offset %h answered %0d, expected SLVERR", a0, resp));
        end
        "idle": begin
          code = $fscanf(fd, "%d", n0);
          repeat (n0) @(posedge clk);
        end
        "werr": begin
          code = $fscanf(fd, "%d %h %h", seq, a0, a1);
          werr_lo[seq] = a0;
          werr_hi[seq] = a1;
        end
        "reset": begin
          apply_reset(16);
          after_reset();
        end
        "post": begin
          code = $fscanf(fd, "%d", seq);
          phase_jobs.push_back(seq);
        end
        "run": begin
          code = $fscanf(fd, "%d", n0);
          run_phase(n0);
          phase_jobs.delete();
          if (phase_cut) after_reset();
        end
        "end": begin
          int unsigned value;
          foreach (actions[i])
            if (!actions[i].done) mismatch($sformatf("host action %0d was never taken", i));
          foreach (rt_wait[s]) begin
            if (!rt_seen.exists(s))
              mismatch($sformatf("job %0d (%s): no RTIMEOUT", s, job_name[s]));
            if (rt_wait[s] == WAIT_DESC && (!desc_fetches.exists(s) || desc_fetches[s] != 2))
              mismatch($sformatf("job %0d (%s): descriptor fetched %0d times, expected twice", s,
                                 job_name[s], desc_fetches.exists(s) ? desc_fetches[s] : 0));
          end
          foreach (pf_fetch[s]) begin
            if (!pf_seen.exists(s))
              mismatch($sformatf("job %0d (%s): no PFAULT during its fetch", s, job_name[s]));
            if (!desc_fetches.exists(s) || desc_fetches[s] != 2)
              mismatch($sformatf("job %0d (%s): descriptor fetched %0d times, expected twice", s,
                                 job_name[s], desc_fetches.exists(s) ? desc_fetches[s] : 0));
          end
          foreach (job_checked[s])
            if (job_checked[s] && !job_done.exists(s))
              mismatch($sformatf("job %0d (%s) never completed", s, job_name[s]));
          check_kept();
          foreach (count_name[i]) begin
            reg_read(count_name[i], value);
            $display("COUNT %s=%0d", count_name[i], value);
            if (value < count_min[i] || (count_max[i] >= 0 && value > count_max[i]))
              mismatch($sformatf("%s is %0d, expected %0d to %0d", count_name[i], value,
                                 count_min[i], count_max[i]));
          end
          perf_check();
          reg_read("CNT_ECC_CORR", value);
          $display("NOTE ECC words corrected %0d", value);
          $display("NOTE 512-byte reads in flight peaked at %0d", inflight_peak);
          $display("NOTE array read beats ran ahead of data write beats by up to %0d", backlog_peak);
          if (inflight_min >= 0) begin
            $display("RATE name=reads_in_flight peak=%0d target=%0d", inflight_peak, inflight_min);
            if (inflight_peak < inflight_min)
              mismatch($sformatf("reads in flight peaked at %0d bursts of 512 bytes, the target is %0d",
                                 inflight_peak, inflight_min));
          end
          finish_test("");
        end
        default: finish_test($sformatf("unknown line '%s' in the case file", word));
      endcase
    end
  end

endmodule
