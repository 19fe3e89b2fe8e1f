// Register, interrupt and counter testbench of the MSM engine.
`timescale 1ns / 1ps

`ifndef GV_CURVE
`define GV_CURVE TOY64
`endif
`ifndef GV_WINDOW_BITS
`define GV_WINDOW_BITS 8
`endif
`ifndef GV_BATCH_MAX
`define GV_BATCH_MAX 16
`endif

`define GV_CC(name) gv_curve_pkg::`GV_CURVE``_``name

module tb_gv_msm_regs;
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
  localparam int WIDE = 2 * CB + 2;
  localparam int EB = SB + C + 2;  // magnitude of a window-range scalar
  localparam logic [FE-1:0] P = `GV_CC(P) [FE-1:0];
  localparam logic [FE-1:0] B = `GV_CC(B) [FE-1:0];
  localparam logic [SCALAR_FIELD_BITS-1:0] R = `GV_CC(ORDER);

  localparam longint unsigned DRING_BASE = 64'h1_0000_0000;
  localparam longint unsigned CRING_BASE = 64'h1_0001_0000;
  localparam longint unsigned CRING_MOVED = 64'h1_0002_0000;
  localparam longint unsigned POINT_REGION = 64'h2_0000_0000;
  localparam longint unsigned SCALAR_REGION = 64'h3_0000_0000;
  localparam longint unsigned JOB_STRIDE = 64'h0100_0000;
  localparam int RING_LOG2_USED = 3;
  localparam int JOB_CYCLES = 400_000;

  typedef logic [WIDE-1:0] wide_t;
  typedef logic [FE-1:0] fe_t;

  typedef struct {
    bit  infinity;
    fe_t x;
    fe_t y;
  } point_t;

  import "DPI-C" function int unsigned gv_tb_reg(input string name);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned watchdog = 3_000_000;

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

  logic irq;

  tb_gv_harness #(
      .FIELD_BITS (FE),
      .SCALAR_BITS(SB),
      .WINDOW_BITS(C),
      .BATCH_MAX  (BATCH),
      .P_MOD      (P),
      .P_NINV     (`GV_CC(P_NINV)),
      .MONT_ONE   (`GV_CC(MONT_ONE) [FE-1:0]),
      .MONT_R3    (`GV_CC(MONT_R3) [FE-1:0]),
      .B_MONT     (`GV_CC(B_MONT) [FE-1:0]),
      .B3_MONT    (`GV_CC(B3_MONT) [FE-1:0]),
      .R_ORDER    (R)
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
    $error("%s", msg);
  endfunction

  function automatic void expect_eq(input string what, input longint unsigned seen,
                                    input longint unsigned want);
    if (seen != want) mismatch($sformatf("%s reads %h, expected %h", what, seen, want));
  endfunction

  int b_waits = 0, r_waits = 0;  // cycles of a response held by a low ready

  task automatic finish_test(input string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason != "") begin
      if (first_failure == "") first_failure = reason;
      errors++;
      $error("%s", reason);
    end
    $display("NOTE responses held by backpressure: %0d write and %0d read cycles", b_waits,
             r_waits);
    if (reason == "" && (b_waits == 0 || r_waits == 0))
      mismatch("no response was held by backpressure");
    if (u_harness.u_mem.protocol_errors != 0 && first_failure == "")
      first_failure = "memory protocol error";
    if (errors == 0 && u_harness.u_mem.protocol_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_failure);
    $finish;
  endtask

  // REGISTER SLAVE CHECKS
  int aw_count = 0, w_count = 0, b_count = 0, ar_count = 0, r_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(s_awvalid && s_awready);
      w_count  <= w_count + int'(s_wvalid && s_wready);
      b_count  <= b_count + int'(s_bvalid && s_bready);
      ar_count <= ar_count + int'(s_arvalid && s_arready);
      r_count  <= r_count + int'(s_rvalid && s_rready);
      if (s_bvalid && (b_count >= aw_count || b_count >= w_count))
        mismatch("write response with no accepted address and data");
      if (s_rvalid && r_count >= ar_count) mismatch("read data with no accepted address");
    end
  end

  bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_bvalid && !s_bready |=> s_bvalid)
  else mismatch("BVALID dropped before BREADY");
  bresp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_bvalid && !s_bready |=> $stable(s_bresp))
  else mismatch("BRESP changed before BREADY");
  rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid && !s_rready |=> s_rvalid)
  else mismatch("RVALID dropped before RREADY");
  rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid && !s_rready |=> $stable(
      s_rdata
  ) && $stable(
      s_rresp
  ))
  else mismatch("RDATA or RRESP changed before RREADY");
  outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_awready, s_wready, s_arready, s_bvalid, s_rvalid, irq}
  ) && (!s_rvalid || !$isunknown(
      {s_rdata, s_rresp}
  )) && (!s_bvalid || !$isunknown(
      s_bresp
  )))
  else mismatch("unknown value on the register port or irq_o");

  // PORTS CLOSED IN RESET
  // The check waits two edges because a flop that starts in reset from a random state sees no
  // reset edge and clears on the clock. Two more edges after the release belong to the synchronizer.
  int reset_edges = 0;
  int release_edges = 0;

  always @(posedge clk) begin
    reset_edges   <= rst_n ? 0 : reset_edges + 1;
    release_edges <= !rst_n ? 0 : (release_edges < 8 ? release_edges + 1 : release_edges);
    if (((!rst_n && reset_edges >= 2) || (rst_n && release_edges < 2)) &&
        (s_awready || s_wready || s_arready || s_bvalid || s_rvalid ||
         u_harness.m_rready || u_harness.m_bready || u_harness.m_arvalid ||
         u_harness.m_awvalid || u_harness.m_wvalid))
      mismatch($sformatf(
               "port open %s reset: ready %b%b%b%b%b valid %b%b%b%b%b",
               rst_n ? "just after" : "during",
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

  task automatic apply_reset(input int cycles);
    $assertoff(0, u_harness.dut);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    $asserton(0, u_harness.dut);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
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

  // RESPONSE BACKPRESSURE
  // BREADY and RREADY are driven only by this process, once a clock. Verilator commits two
  // nonblocking writes of one variable in one time step in the order of the statements in the
  // code, not in the order they ran, so a ready that an access loop dropped and raised again in
  // the same step stayed low.
  int ready_percent = 50;  // chance of each ready being high in a cycle
  int b_stall = 0;  // cycles of BREADY low while BVALID is up
  int r_stall = 0;

  initial begin
    if ($value$plusargs("ready_percent=%d", ready_percent))
      ready_percent = ready_percent < 10 ? 10 : (ready_percent > 100 ? 100 : ready_percent);
  end

  always @(posedge clk) begin
    b_waits += int'(rst_n && s_bvalid && !s_bready);
    r_waits += int'(rst_n && s_rvalid && !s_rready);
    if (b_stall > 0) begin
      s_bready <= 1'b0;
      if (s_bvalid) b_stall--;
    end else begin
      s_bready <= $urandom_range(99) < ready_percent;
    end
    if (r_stall > 0) begin
      s_rready <= 1'b0;
      if (s_rvalid) r_stall--;
    end else begin
      s_rready <= $urandom_range(99) < ready_percent;
    end
  end

  // One process drives the register port, and the access tasks hand their requests to it. This
  // keeps the channel code in one place instead of a copy at every call site.
  bit port_busy = 1'b0;
  bit port_write;
  int unsigned port_addr, port_data;
  logic [3:0] port_strb;
  int port_delay[3];
  logic [1:0] port_resp;

  initial begin : port_server
    forever begin
      wait (port_busy);
      if (port_write) begin
        fork
          begin
            repeat (port_delay[0]) @(posedge clk);
            s_awaddr  <= port_addr[AXIL_ADDR_BITS-1:0];
            s_awvalid <= 1'b1;
            do @(posedge clk); while (!s_awready);
            s_awvalid <= 1'b0;
          end
          begin
            repeat (port_delay[1]) @(posedge clk);
            s_wdata  <= port_data;
            s_wstrb  <= port_strb;
            s_wvalid <= 1'b1;
            do @(posedge clk); while (!s_wready);
            s_wvalid <= 1'b0;
          end
        join
        b_stall = port_delay[2];
        do @(posedge clk); while (!(s_bvalid && s_bready));
        port_resp = s_bresp;
      end else begin
        s_araddr  <= port_addr[AXIL_ADDR_BITS-1:0];
        s_arvalid <= 1'b1;
        do @(posedge clk); while (!s_arready);
        s_arvalid <= 1'b0;
        r_stall = port_delay[2];
        do @(posedge clk); while (!(s_rvalid && s_rready));
        port_data = s_rdata;
        port_resp = s_rresp;
      end
      port_busy = 1'b0;
    end
  end

  task automatic axil_write(input int unsigned addr, input int unsigned data,
                            input logic [3:0] strb, output logic [1:0] resp, input int aw_delay = 0,
                            input int w_delay = 0, input int b_delay = 0);
    port_write = 1'b1;
    port_addr  = addr;
    port_data  = data;
    port_strb  = strb;
    port_delay = '{aw_delay, w_delay, b_delay};
    port_busy  = 1'b1;
    wait (!port_busy);
    resp = port_resp;
  endtask

  task automatic axil_read(input int unsigned addr, output int unsigned data,
                           output logic [1:0] resp, input int r_delay = 0);
    port_write = 1'b0;
    port_addr  = addr;
    port_delay = '{0, 0, r_delay};
    port_busy  = 1'b1;
    wait (!port_busy);
    data = port_data;
    resp = port_resp;
  endtask

  task automatic reg_write(input int unsigned addr, input int unsigned data,
                           input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    if (resp != RESP_OKAY) mismatch($sformatf("write of %h answered %0d", addr, resp));
  endtask

  task automatic reg_read(input int unsigned addr, output int unsigned data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    if (resp != RESP_OKAY) mismatch($sformatf("read of %h answered %0d", addr, resp));
  endtask

  // REGISTER MAP
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_STATUS
  } access_e;

  typedef struct {
    string           name;
    int unsigned     offset;
    access_e access;
    int unsigned     reset;
    int unsigned     mask;    // bits that hold written data
  } reg_t;

  reg_t regs[$];
  int unsigned shadow[string];
  int unsigned at[string];
  string undeclared = "";

  // A name missing from the DPI table falls back to the documented offset, and a name that the
  // table has must agree with it.
  function automatic int unsigned header(input string name, input int unsigned documented);
    int unsigned value = gv_tb_reg(name);
    if (value == 32'hFFFF_FFFF) begin
      undeclared = {undeclared, " ", name};
      return documented;
    end
    if (value != documented)
      mismatch($sformatf("header gives %s = %h, the register table %h", name, value, documented));
    return value;
  endfunction

  function automatic void add_reg(input string name, input int unsigned documented,
                                  input access_e access, input int unsigned reset,
                                  input int unsigned mask);
    reg_t entry;
    entry.name   = name;
    entry.offset = header(name, documented);
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    regs.push_back(entry);
    at[name] = entry.offset;
    shadow[name] = reset;
  endfunction

  int unsigned CTRL_ENABLE, CTRL_ABORT, STATUS_BUSY, STATUS_PFAULT, STATUS_WERR, STATUS_HALTED;
  int unsigned IRQ_DONE, IRQ_ERROR, IRQ_PFAULT, IRQ_WERR, IRQ_ALL;
  int unsigned PARAM0_VALUE, PARAM1_VALUE;

  function automatic int unsigned field(input string name, input int unsigned shift,
                                        input int unsigned value);
    return value << header({name, "_SHIFT"}, shift);
  endfunction

  function automatic logic [AXIL_ADDR_BITS-1:0] addr_of(input string name);
    int unsigned offset = at[name];
    return offset[AXIL_ADDR_BITS-1:0];
  endfunction

  task automatic build_map();
    undeclared = "";
    PARAM0_VALUE = field("PARAM0_FIELD_BITS", 0, FE) | field("PARAM0_WINDOW_BITS", 16, C) |
        field("PARAM0_NUM_WINDOWS", 24, NW);
    PARAM1_VALUE = field("PARAM1_BATCH_MAX", 0, BATCH) | field("PARAM1_SCALAR_BITS", 16, SB);
    add_reg("ID", 'h000, ACC_RO, header("ID_VALUE", 32'h4756_4D53), 0);
    add_reg("VERSION", 'h004, ACC_RO, header("VERSION_VALUE", 32'h0001_0000), 0);
    add_reg("PARAM0", 'h008, ACC_RO, PARAM0_VALUE, 0);
    add_reg("PARAM1", 'h00C, ACC_RO, PARAM1_VALUE, 0);
    add_reg("CTRL", 'h010, ACC_RW, 0, 32'h1);
    add_reg("STATUS", 'h014, ACC_STATUS, 0, 0);
    add_reg("DRING_BASE_LO", 'h020, ACC_RW, 0, 32'hFFFF_FFC0);
    add_reg("DRING_BASE_HI", 'h024, ACC_RW, 0, 32'hFFFF_FFFF);
    add_reg("CRING_BASE_LO", 'h028, ACC_RW, 0, 32'hFFFF_FF80);
    add_reg("CRING_BASE_HI", 'h02C, ACC_RW, 0, 32'hFFFF_FFFF);
    add_reg("RING_LOG2", 'h030, ACC_RW, 0, 32'h1F);
    add_reg("RING_HEAD", 'h034, ACC_RO, 0, 0);
    add_reg("RING_TAIL", 'h038, ACC_RW, 0, 32'hFFFF);
    add_reg("IRQ_STATUS", 'h040, ACC_W1C, 0, 0);
    add_reg("IRQ_ENABLE", 'h044, ACC_RW, 0, 32'hF);
    add_reg("SCRUB_CTRL", 'h050, ACC_RW, 0, 32'h1);
    add_reg("SCRUB_INTERVAL", 'h054, ACC_RW, 32'h400, 32'hFFFF_FFFF);
    add_reg("PASS_TIMEOUT", 'h058, ACC_RW, header("PASS_TIMEOUT_RESET", 32'h0010_0000), 32'hFFFF_FFFF);
    add_reg("CNT_ECC_CORR", 'h060, ACC_RO, 0, 0);
    add_reg("CNT_ECC_UNCORR", 'h064, ACC_RO, 0, 0);
    add_reg("CNT_RETRY", 'h068, ACC_RO, 0, 0);
    add_reg("CNT_PFAULT", 'h06C, ACC_RO, 0, 0);
    add_reg("CNT_RECHECK", 'h070, ACC_RO, 0, 0);
    add_reg("CNT_TIMEOUT", 'h074, ACC_RO, 0, 0);
    add_reg("PERF_BUSY_LO", 'h080, ACC_RO, 0, 0);
    add_reg("PERF_BUSY_HI", 'h084, ACC_RO, 0, 0);
    add_reg("PERF_ADDS_LO", 'h088, ACC_RO, 0, 0);
    add_reg("PERF_ADDS_HI", 'h08C, ACC_RO, 0, 0);
    add_reg("PERF_BATCHES", 'h090, ACC_RO, 0, 0);
    add_reg("PERF_SLOTS_LO", 'h094, ACC_RO, 0, 0);
    add_reg("PERF_SLOTS_HI", 'h098, ACC_RO, 0, 0);
    CTRL_ENABLE = header("CTRL_ENABLE", 32'h1);
    CTRL_ABORT = header("CTRL_ABORT", 32'h2);
    STATUS_BUSY = header("STATUS_BUSY", 32'h1);
    STATUS_PFAULT = header("STATUS_PFAULT", 32'h2);
    STATUS_WERR = header("STATUS_WERR", 32'h4);
    STATUS_HALTED = header("STATUS_HALTED", 32'h8);
    IRQ_DONE = header("IRQ_DONE", 32'h1);
    IRQ_ERROR = header("IRQ_ERROR", 32'h2);
    IRQ_PFAULT = header("IRQ_PFAULT", 32'h4);
    IRQ_WERR = header("IRQ_WERR", 32'h8);
    IRQ_ALL = IRQ_DONE | IRQ_ERROR | IRQ_PFAULT | IRQ_WERR;
    if (undeclared != "")
      $display("NOTE documented offsets used, not exported by the DPI table:%s", undeclared);
  endtask

  function automatic bit is_mapped(input int unsigned addr);
    foreach (regs[i]) if (regs[i].offset == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned byte_mask(input logic [3:0] strb);
    int unsigned mask = 0;
    for (int i = 0; i < 4; i++) if (strb[i]) mask |= 32'hFF << (8 * i);
    return mask;
  endfunction

  // Value that a read-write register holds after a write, with clamping and tail masking.
  function automatic int unsigned rw_result(input reg_t entry, input int unsigned old,
                                            input int unsigned data, input logic [3:0] strb);
    int unsigned merged = (data & byte_mask(strb)) | (old & ~byte_mask(strb));
    int unsigned value = merged & entry.mask;
    if (entry.name == "RING_LOG2") value = merged > 16 ? 16 : merged;
    if (entry.name == "RING_TAIL") value &= (1 << shadow["RING_LOG2"]) - 1;
    return value;
  endfunction

  task automatic check_all(input string when);
    int unsigned value;
    foreach (regs[i]) begin
      reg_read(regs[i].offset, value);
      if (value != shadow[regs[i].name])
        mismatch($sformatf(
                 "%s: %s reads %h, expected %h", when, regs[i].name, value, shadow[regs[i].name]));
    end
  endtask

  function automatic void shadow_reset();
    foreach (regs[i]) shadow[regs[i].name] = regs[i].reset;
  endfunction

  // WRITES THAT UPDATE THE EXPECTED VALUES
  task automatic shadow_write(input string name, input int unsigned data,
                              input logic [3:0] strb = 4'hF);
    foreach (regs[i]) begin
      if (regs[i].name == name) begin
        reg_write(regs[i].offset, data, strb);
        if (regs[i].access == ACC_RW) shadow[name] = rw_result(regs[i], shadow[name], data, strb);
        if (name == "RING_LOG2") shadow["RING_TAIL"] &= (1 << shadow["RING_LOG2"]) - 1;
        if (name == "CTRL") shadow[name] &= ~CTRL_ABORT;
        return;
      end
    end
    mismatch($sformatf("no register %s", name));
  endtask

  function automatic reg_t find_reg(input string name);
    foreach (regs[i]) if (regs[i].name == name) return regs[i];
    return regs[0];
  endfunction

  // FIELD ARITHMETIC FOR THE JOB EXPECTATIONS
  // The arithmetic sits in a class so that a simulator that inlines module functions keeps one
  // copy of it.
  class field_math;
    static function fe_t fmul(input fe_t a, input fe_t b);
      wide_t product = wide_t'(a) * wide_t'(b);
      return fe_t'(product % wide_t'(P));
    endfunction

    static function fe_t fadd(input fe_t a, input fe_t b);
      return fe_t'((wide_t'(a) + wide_t'(b)) % wide_t'(P));
    endfunction

    static function fe_t fsub(input fe_t a, input fe_t b);
      return fe_t'((wide_t'(a) + wide_t'(P) - wide_t'(b)) % wide_t'(P));
    endfunction

    static function fe_t fpow(input fe_t a, input fe_t e);
      fe_t result = 1;
      for (int i = FE - 1; i >= 0; i--) begin
        result = fmul(result, result);
        if (e[i]) result = fmul(result, a);
      end
      return result;
    endfunction

    static function fe_t finv(input fe_t a);
      return fpow(a, P - 2);
    endfunction

    static function fe_t to_mont(input fe_t a);
      return fe_t'((wide_t'(a) << CB) % wide_t'(P));
    endfunction

    static function point_t padd(input point_t p1, input point_t p2);
      point_t out;
      fe_t lambda;
      if (p1.infinity) return p2;
      if (p2.infinity) return p1;
      out.infinity = 1'b0;
      if (p1.x == p2.x) begin
        if (fadd(p1.y, p2.y) == 0) begin
          out.infinity = 1'b1;
          out.x = '0;
          out.y = '0;
          return out;
        end
        lambda = fmul(fmul(3, fmul(p1.x, p1.x)), finv(fadd(p1.y, p1.y)));
      end else begin
        lambda = fmul(fsub(p2.y, p1.y), finv(fsub(p2.x, p1.x)));
      end
      out.x = fsub(fsub(fmul(lambda, lambda), p1.x), p2.x);
      out.y = fsub(fmul(lambda, fsub(p1.x, out.x)), p1.y);
      return out;
    endfunction

    static function point_t pmul(input logic [EB-1:0] k, input point_t pt);
      point_t acc;
      acc.infinity = 1'b1;
      acc.x = '0;
      acc.y = '0;
      for (int i = EB - 1; i >= 0; i--) begin
        acc = padd(acc, acc);
        if (k[i]) acc = padd(acc, pt);
      end
      return acc;
    endfunction

    static function point_t random_point();
      point_t pt;
      fe_t rhs, root;
      if (P[1:0] != 2'b11) $fatal(1, "point search needs p = 3 mod 4");
      pt.infinity = 1'b0;
      forever begin
        for (int i = 0; i < FE; i += 32) pt.x[i+:32] = $urandom;
        pt.x = fe_t'(wide_t'(pt.x) % wide_t'(P));
        rhs  = fadd(fmul(fmul(pt.x, pt.x), pt.x), B);
        root = fpow(rhs, fe_t'((wide_t'(P) + 1) >> 2));
        if (fmul(root, root) == rhs && root != 0) begin
          pt.y = root;
          return pt;
        end
      end
    endfunction

    static function logic [SCALAR_FIELD_BITS-1:0] random_scalar();
      logic [SCALAR_FIELD_BITS-1:0] k;
      for (int i = 0; i < SCALAR_FIELD_BITS; i += 32) k[i+:32] = $urandom;
      return k % R;
    endfunction
  endclass

  // Signed digit of window w, with the carry from every lower window
  function automatic int digit(input logic [SCALAR_FIELD_BITS-1:0] k, input int w);
    int carry = 0;
    int d = 0;
    for (int i = 0; i <= w; i++) begin
      int v = 0;
      for (int j = 0; j < C; j++) if (C * i + j < SB) v |= int'(k[C*i+j]) << j;
      v += carry;
      if (v > (1 << (C - 1))) begin
        d = v - (1 << C);
        carry = 1;
      end else begin
        d = v;
        carry = 0;
      end
    end
    return d;
  endfunction

  // JOBS
  typedef struct {
    int              seq;
    int              count;
    int              first;
    int              wcount;
    longint unsigned tag;
    logic [255:0]    desc0;
    int              adds;
    point_t          result;
  } job_t;

  function automatic logic [PB*256-1:0] encode_point(input point_t pt);
    logic [PB*256-1:0] image = '0;
    if (pt.infinity) image[CB-2] = 1'b1;
    else begin
      image[CB-1:0]    = CB'(field_math::to_mont(pt.x));
      image[2*CB-1:CB] = CB'(field_math::to_mont(pt.y));
    end
    return image;
  endfunction

  // Builds the arrays and the expectation of a job. Element 1 repeats the scalar of element 0,
  // so that every window has a bucket with two points and at least one batch is inverted.
  task automatic make_job(input int seq, input int count, input int first, input int wcount,
                          output job_t job);
    point_t pt;
    logic [SCALAR_FIELD_BITS-1:0] k, first_k;
    logic [EB-1:0] magnitude;
    longint unsigned point_base = POINT_REGION + JOB_STRIDE * seq;
    longint unsigned scalar_base = SCALAR_REGION + JOB_STRIDE * seq;
    int last = (wcount == 0) ? NW - 1 : first + wcount - 1;

    job.seq = seq;
    job.count = count;
    job.first = first;
    job.wcount = wcount;
    job.tag = {$urandom, $urandom} | 64'h1;
    job.adds = 0;
    job.result.infinity = 1'b1;
    job.result.x = '0;
    job.result.y = '0;
    for (int i = 0; i < count; i++) begin
      logic [PB*256-1:0] image;
      logic signed [EB:0] ranged;
      ranged = 0;
      if (i == 3) begin
        pt.infinity = 1'b1;
        pt.x = '0;
        pt.y = '0;
      end else pt = field_math::random_point();
      k = (i == 1) ? first_k : field_math::random_scalar();
      if (i == 0) first_k = k;
      image = encode_point(pt);
      for (int b = 0; b < PB; b++)
      u_harness.u_mem.write_beat(point_base + (i * PB + b) * BEAT_BYTES, image[256*b+:256]);
      u_harness.u_mem.write_beat(scalar_base + i * BEAT_BYTES, k);
      for (int w = first; w <= last; w++) begin
        int d = digit(k, w);
        if (d != 0 && !pt.infinity) job.adds++;
        ranged += (EB + 1)'(d) <<< (C * (w - first));
      end
      if (ranged < 0) begin
        magnitude = EB'(-ranged);
        pt.y = field_math::fsub(0, pt.y);
      end else magnitude = EB'(ranged);
      job.result = field_math::padd(job.result, field_math::pmul(magnitude, pt));
    end
    job.desc0 = {job.tag, 16'h0, 8'(wcount), 8'(first), 32'(count), scalar_base, point_base};
  endtask

  task automatic make_empty_job(input int seq, input logic [15:0] flags, output job_t job);
    job.seq = seq;
    job.count = 0;
    job.first = 0;
    job.wcount = 0;
    job.tag = {$urandom, $urandom} | 64'h1;
    job.adds = 0;
    job.result.infinity = 1'b1;
    job.desc0 = {
      job.tag,
      flags,
      16'h0,
      32'h0,
      SCALAR_REGION + JOB_STRIDE * seq,
      POINT_REGION + JOB_STRIDE * seq
    };
  endtask

  function automatic void post_desc(input int slot, input job_t job);
    u_harness.u_mem.write_beat(DRING_BASE + slot * DESC_BYTES, job.desc0);
    u_harness.u_mem.write_beat(DRING_BASE + slot * DESC_BYTES + BEAT_BYTES, '0);
  endfunction

  function automatic void clear_record(input longint unsigned base, input int slot);
    for (int i = 0; i < RECORD_BEATS; i++)
    u_harness.u_mem.write_beat(base + slot * RECORD_BYTES + i * BEAT_BYTES, {AXI_DATA_BITS{1'b1}});
  endfunction

  task automatic check_record(input string what, input longint unsigned base, input int slot,
                              input job_t job, input int status, input int reason,
                              input int retries, input bit check_result);
    logic [RECORD_BEATS*256-1:0] seen = '0, want = '0, mask = '1;
    for (int i = 0; i < RECORD_BEATS; i++)
      seen[256*i+:256] = u_harness.u_mem.read_beat(base + slot * RECORD_BYTES + i * BEAT_BYTES);
    want[3:0] = 4'(status);
    want[7:4] = 4'(reason);
    want[127:64] = job.tag;
    want[159:128] = 32'(retries);
    if (status == ST_OK) want[256+:PB*256] = encode_point(job.result);
    if (!check_result) mask[256+:PB*256] = '0;
    if (status == ST_BAD_INPUT) mask[63:32] = '0;
    if ((seen & mask) !== (want & mask)) begin
      mismatch($sformatf("%s: completion record differs", what));
      for (int i = 0; i < RECORD_BEATS; i++) begin
        $display("RECORD %s beat %0d expected %h", what, i, want[256*i+:256]);
        $display("RECORD %s beat %0d seen     %h", what, i, seen[256*i+:256]);
      end
    end
  endtask

  task automatic read64(input string name, output longint unsigned value);
    int unsigned hi, lo;
    reg_read(at[{name, "_LO"}], lo);
    reg_read(at[{name, "_HI"}], hi);
    value = {hi, lo};
  endtask

  task automatic wait_head(input int unsigned target, input string what);
    int unsigned head;
    longint unsigned limit = cycle + JOB_CYCLES;
    do begin
      repeat (32) @(posedge clk);
      reg_read(at["RING_HEAD"], head);
    end while (head != target && cycle < limit);
    if (head != target)
      mismatch($sformatf("%s: RING_HEAD stays %0d, expected %0d", what, head, target));
  endtask

  task automatic expect_irq(input string what, input int unsigned enabled);
    int unsigned status;
    reg_read(at["IRQ_STATUS"], status);
    repeat (2) @(posedge clk);
    if (irq !== ((status & enabled) != 0))
      mismatch($sformatf(
               "%s: irq_o %b with IRQ_STATUS %h and IRQ_ENABLE %h", what, irq, status, enabled));
  endtask

  task automatic ring_setup(input int log2);
    reg_write(at["DRING_BASE_LO"], DRING_BASE[31:0]);
    reg_write(at["DRING_BASE_HI"], DRING_BASE[63:32]);
    reg_write(at["CRING_BASE_LO"], CRING_BASE[31:0]);
    reg_write(at["CRING_BASE_HI"], CRING_BASE[63:32]);
    reg_write(at["RING_LOG2"], log2);
  endtask

  // ACCESS TEST
  task automatic test_access();
    int unsigned value;
    logic [1:0] resp;
    logic [3:0] strobes[6] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h5, 4'hA};
    int unsigned patterns[4] = '{32'hFFFF_FFFF, 32'h0, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
    int unsigned log2_values[6] = '{5, 0, 16, 17, 31, 32'hFFFF_FFFF};
    int unsigned log2_probes[2] = '{32'h20, 32'hA5A5_A5A5};
    int unmapped = 0;

    check_all("after reset");

    // CTRL WHILE THE RING IS EMPTY
    shadow_write("CTRL", CTRL_ENABLE | CTRL_ABORT);
    check_all("CTRL enable and abort");
    shadow_write("CTRL", 32'hFFFF_FFFE);
    check_all("CTRL upper bits");
    shadow_write("CTRL", 0);

    // EVERY ALIGNED OFFSET
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (is_mapped(addr)) continue;
      unmapped++;
      axil_read(addr, value, resp);
      if (resp != RESP_SLVERR || value != 0)
        mismatch($sformatf("unmapped read of %h answered %0d with %h", addr, resp, value));
      axil_write(addr, 32'hFFFF_FFFF, 4'hF, resp);
      if (resp != RESP_SLVERR) mismatch($sformatf("unmapped write of %h answered %0d", addr, resp));
    end
    check_all("after writes to unmapped offsets");

    // MISALIGNED ACCESSES
    shadow_write("RING_LOG2", 16);
    foreach (regs[i]) begin
      for (int unsigned low = 1; low < 4; low++) begin
        axil_read(regs[i].offset + low, value, resp);
        if (resp != RESP_SLVERR || value != 0)
          mismatch($sformatf(
                   "misaligned read of %h answered %0d with %h", regs[i].offset + low, resp, value
                   ));
        axil_write(regs[i].offset + low, 32'hFFFF_FFFF, 4'hF, resp);
        if (resp != RESP_SLVERR)
          mismatch($sformatf("misaligned write of %h answered %0d", regs[i].offset + low, resp));
      end
      reg_read(regs[i].offset, value);
      if (value != shadow[regs[i].name]) begin
        mismatch($sformatf("misaligned writes changed %s to %h", regs[i].name, value));
        if (regs[i].access == ACC_RW) reg_write(regs[i].offset, shadow[regs[i].name]);
      end
    end
    check_all("after misaligned writes");

    // READ-ONLY REGISTERS
    foreach (regs[i]) begin
      if (regs[i].access == ACC_RW) continue;
      foreach (patterns[j]) begin
        axil_write(regs[i].offset, patterns[j], 4'hF, resp);
        if (resp != RESP_OKAY) mismatch($sformatf("write of %s answered %0d", regs[i].name, resp));
      end
    end
    check_all("after writes to read-only and clear-only registers");

    // READ-WRITE REGISTERS, WHOLE WORDS AND STROBES
    // RING_LOG2 has its own checks below, because a word above 16 with a small field is not
    // defined as a value to clamp or to mask.
    shadow_write("RING_LOG2", 16);
    foreach (regs[i]) begin
      if (regs[i].access != ACC_RW || regs[i].name == "CTRL" || regs[i].name == "RING_LOG2")
        continue;
      foreach (patterns[j]) begin
        shadow_write(regs[i].name, patterns[j]);
        reg_read(regs[i].offset, value);
        expect_eq(regs[i].name, value, shadow[regs[i].name]);
      end
      foreach (strobes[j]) begin
        shadow_write(regs[i].name, 32'h3C3C_3C3C);
        shadow_write(regs[i].name, 32'hC3C3_C3C3, strobes[j]);
        reg_read(regs[i].offset, value);
        expect_eq($sformatf("%s after strobe %b", regs[i].name, strobes[j]), value,
                  shadow[regs[i].name]);
      end
      shadow_write(regs[i].name, 32'h0000_0000, 4'h0);
      reg_read(regs[i].offset, value);
      expect_eq({regs[i].name, " after an empty strobe"}, value, shadow[regs[i].name]);
    end
    check_all("after read-write patterns");

    // RING_LOG2 CLAMP AND TAIL MASK
    foreach (log2_values[t]) begin
      shadow_write("RING_LOG2", log2_values[t]);
      reg_read(at["RING_LOG2"], value);
      expect_eq($sformatf("RING_LOG2 after writing %h", log2_values[t]), value,
                log2_values[t] > 16 ? 16 : log2_values[t]);
    end
    shadow_write("RING_LOG2", 32'hFFFF_FF09, 4'h1);
    reg_read(at["RING_LOG2"], value);
    expect_eq("RING_LOG2 after a low-byte strobe", value, 9);
    shadow_write("RING_LOG2", 32'hFFFF_FF1F, 4'hE);
    reg_read(at["RING_LOG2"], value);
    expect_eq("RING_LOG2 after a strobe without the low byte", value, 9);
    foreach (log2_probes[t]) begin
      reg_write(at["RING_LOG2"], log2_probes[t]);
      reg_read(at["RING_LOG2"], value);
      $display("NOTE RING_LOG2 reads %0d after writing %h", value, log2_probes[t]);
      shadow["RING_LOG2"] = value;
      shadow["RING_TAIL"] &= (1 << value) - 1;
    end
    shadow_write("RING_LOG2", 16);
    shadow_write("RING_TAIL", 32'h0001_2345);
    reg_read(at["RING_TAIL"], value);
    expect_eq("RING_TAIL at 16 bits", value, 32'h2345);
    shadow_write("RING_LOG2", 4);
    reg_read(at["RING_TAIL"], value);
    expect_eq("RING_TAIL masked by a new RING_LOG2", value, 32'h5);
    shadow_write("RING_TAIL", 32'hFFFF);
    reg_read(at["RING_TAIL"], value);
    expect_eq("RING_TAIL at 4 bits", value, 32'hF);
    shadow_write("RING_LOG2", 0);
    reg_read(at["RING_TAIL"], value);
    expect_eq("RING_TAIL at a ring of one", value, 32'h0);
    check_all("after ring size changes");

    // CHANNEL ORDER AND BACKPRESSURE
    axil_write(at["SCRUB_INTERVAL"], 32'h1111, 4'hF, resp, 0, 3, 0);
    if (resp != RESP_OKAY) mismatch("write with data after address failed");
    shadow["SCRUB_INTERVAL"] = 32'h1111;
    axil_write(at["SCRUB_INTERVAL"], 32'h2222, 4'hF, resp, 4, 0, 0);
    if (resp != RESP_OKAY) mismatch("write with address after data failed");
    shadow["SCRUB_INTERVAL"] = 32'h2222;
    axil_write(at["IRQ_ENABLE"], 32'h5, 4'hF, resp, 0, 0, 6);
    if (resp != RESP_OKAY) mismatch("write with a late BREADY failed");
    shadow["IRQ_ENABLE"] = 32'h5;
    axil_read(at["SCRUB_INTERVAL"], value, resp, 7);
    if (resp != RESP_OKAY || value != 32'h2222) mismatch("read with a late RREADY failed");
    check_all("after channel order tests");
    test_pipelined_reads();
    test_read_meets_write();

    // RESET CLEARS EVERY REGISTER
    shadow_write("DRING_BASE_LO", 32'h1234_5600);
    shadow_write("SCRUB_CTRL", 1);
    shadow_write("SCRUB_INTERVAL", 32'h77);
    shadow_write("IRQ_ENABLE", 32'hF);
    shadow_write("RING_LOG2", 7);
    shadow_write("RING_TAIL", 0);
    apply_reset(8);
    shadow_reset();
    check_all("after a second reset");
    $display("NOTE %0d unmapped offsets checked", unmapped);
  endtask

  // Two reads back to back with RREADY low: the slave may hold the second address, and the data
  // must come back in order.
  task automatic test_pipelined_reads();
    int unsigned first_value, second_value;
    fork
      begin
        s_araddr  <= addr_of("ID");
        s_arvalid <= 1'b1;
        do @(posedge clk); while (!s_arready);
        s_araddr <= addr_of("SCRUB_INTERVAL");
        do @(posedge clk); while (!s_arready);
        s_arvalid <= 1'b0;
      end
      begin
        r_stall = 8;
        do @(posedge clk); while (!(s_rvalid && s_rready));
        first_value = s_rdata;
        do @(posedge clk); while (!(s_rvalid && s_rready));
        second_value = s_rdata;
      end
    join
    expect_eq("first of two pipelined reads", first_value, shadow["ID"]);
    expect_eq("second of two pipelined reads", second_value, shadow["SCRUB_INTERVAL"]);
  endtask

  // A read and a write presented in the same cycle, driven here and not through the port process.
  task automatic test_read_meets_write();
    int unsigned value, old_value;
    logic [1:0] read_resp, write_resp;
    old_value = shadow["SCRUB_INTERVAL"];
    s_awaddr  <= addr_of("SCRUB_INTERVAL");
    s_awvalid <= 1'b1;
    s_wdata   <= 32'h0BAD_CAFE;
    s_wstrb   <= 4'hF;
    s_wvalid  <= 1'b1;
    s_araddr  <= addr_of("SCRUB_INTERVAL");
    s_arvalid <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!s_awready);
        s_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_wready);
        s_wvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_arready);
        s_arvalid <= 1'b0;
      end
    join
    fork
      begin
        do @(posedge clk); while (!(s_bvalid && s_bready));
        write_resp = s_bresp;
      end
      begin
        do @(posedge clk); while (!(s_rvalid && s_rready));
        value = s_rdata;
        read_resp = s_rresp;
      end
    join
    shadow["SCRUB_INTERVAL"] = 32'h0BAD_CAFE;
    if (read_resp != RESP_OKAY || write_resp != RESP_OKAY)
      mismatch("read and write in one cycle were not answered OKAY");
    if (value != old_value && value != 32'h0BAD_CAFE)
      mismatch($sformatf("read that met a write returned %h", value));
  endtask

  // INTERRUPT TEST
  task automatic test_irq();
    job_t job, werr_job;
    int unsigned value;
    int slot = 0;
    int seq = 0;
    int unsigned tail = 0;

    ring_setup(RING_LOG2_USED);
    reg_write(at["IRQ_ENABLE"], 0);
    reg_write(at["CTRL"], CTRL_ENABLE);

    // DONE
    make_empty_job(seq++, 16'h0, job);
    post_desc(slot, job);
    clear_record(CRING_BASE, slot);
    tail = slot + 1;
    reg_write(at["RING_TAIL"], tail);
    wait_head(tail, "count-zero job");
    check_record("count-zero job", CRING_BASE, slot, job, ST_OK, RSN_NONE, 0, 1'b1);
    slot++;
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after an OK record", value, IRQ_DONE);
    expect_irq("DONE masked", 0);
    reg_write(at["IRQ_ENABLE"], IRQ_ALL & ~IRQ_DONE);
    expect_irq("DONE masked by the others", IRQ_ALL & ~IRQ_DONE);
    if (irq) mismatch("irq_o high with DONE masked");
    reg_write(at["IRQ_ENABLE"], IRQ_DONE);
    expect_irq("DONE enabled", IRQ_DONE);
    if (!irq) mismatch("irq_o low with DONE pending and enabled");
    reg_write(at["IRQ_STATUS"], IRQ_ALL & ~IRQ_DONE);
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after clearing the other causes", value, IRQ_DONE);
    reg_write(at["IRQ_STATUS"], IRQ_DONE);
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after clearing DONE", value, 0);
    expect_irq("DONE cleared", IRQ_DONE);
    if (irq) mismatch("irq_o high after DONE was cleared");

    // ERROR
    make_empty_job(seq++, 16'h0001, job);
    post_desc(slot, job);
    clear_record(CRING_BASE, slot);
    tail = slot + 1;
    reg_write(at["IRQ_ENABLE"], IRQ_ALL);
    reg_write(at["RING_TAIL"], tail);
    wait_head(tail, "bad descriptor");
    check_record("bad descriptor", CRING_BASE, slot, job, ST_BAD_DESC, RSN_DESC_RSVD, 0, 1'b1);
    slot++;
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after a BAD_DESC record", value, IRQ_ERROR);
    expect_irq("ERROR enabled", IRQ_ALL);
    if (!irq) mismatch("irq_o low with ERROR pending and enabled");
    reg_write(at["IRQ_ENABLE"], IRQ_ALL & ~IRQ_ERROR);
    expect_irq("ERROR masked", IRQ_ALL & ~IRQ_ERROR);
    if (irq) mismatch("irq_o high with ERROR masked");
    reg_write(at["IRQ_STATUS"], IRQ_ERROR);
    reg_write(at["IRQ_ENABLE"], IRQ_ALL);
    expect_irq("ERROR cleared", IRQ_ALL);
    if (irq) mismatch("irq_o high after ERROR was cleared");

    // ABORT WHILE IDLE IS DROPPED
    reg_write(at["CTRL"], CTRL_ENABLE | CTRL_ABORT);
    reg_read(at["CTRL"], value);
    expect_eq("CTRL after an idle abort", value, CTRL_ENABLE);
    make_job(seq++, 5, NW - 2, 2, job);
    post_desc(slot, job);
    clear_record(CRING_BASE, slot);
    tail = slot + 1;
    reg_write(at["RING_TAIL"], tail);
    wait_head(tail, "job after an idle abort");
    check_record("job after an idle abort", CRING_BASE, slot, job, ST_OK, RSN_NONE, 0, 1'b1);
    slot++;
    reg_write(at["IRQ_STATUS"], IRQ_ALL);

    // WERR
    u_harness.u_mem.add_error(CRING_BASE + slot * RECORD_BYTES,
                              CRING_BASE + (slot + 1) * RECORD_BYTES, 2'b10);
    make_empty_job(seq++, 16'h0, werr_job);
    post_desc(slot, werr_job);
    tail = slot + 1;
    reg_write(at["IRQ_ENABLE"], IRQ_ALL & ~IRQ_WERR);
    reg_write(at["RING_TAIL"], tail);
    repeat (400) @(posedge clk);
    reg_read(at["RING_HEAD"], value);
    expect_eq("RING_HEAD after a failed record write", value, slot);
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after a failed record write", value, IRQ_WERR);
    reg_read(at["STATUS"], value);
    expect_eq("STATUS after a failed record write", value, STATUS_WERR | STATUS_HALTED);
    expect_irq("WERR masked", IRQ_ALL & ~IRQ_WERR);
    if (irq) mismatch("irq_o high with WERR masked");
    reg_write(at["IRQ_ENABLE"], IRQ_WERR);
    expect_irq("WERR enabled", IRQ_WERR);
    if (!irq) mismatch("irq_o low with WERR pending and enabled");
    reg_write(at["IRQ_STATUS"], IRQ_WERR);
    expect_irq("WERR cleared", IRQ_WERR);

    // HALTED RING WAITS FOR STATUS.WERR
    make_empty_job(seq++, 16'h0, job);
    post_desc(slot + 1, job);
    clear_record(CRING_BASE, slot + 1);
    tail = slot + 2;
    reg_write(at["RING_TAIL"], tail);
    repeat (400) @(posedge clk);
    reg_read(at["RING_HEAD"], value);
    expect_eq("RING_HEAD of a halted ring", value, slot);
    u_harness.u_mem.error_count = 0;
    clear_record(CRING_BASE, slot);
    reg_write(at["STATUS"], STATUS_WERR);
    wait_head(tail, "ring resumed after WERR");
    check_record("job rerun after WERR", CRING_BASE, slot, werr_job, ST_OK, RSN_NONE, 0, 1'b1);
    check_record("job after WERR", CRING_BASE, slot + 1, job, ST_OK, RSN_NONE, 0, 1'b1);
    reg_read(at["STATUS"], value);
    expect_eq("STATUS after the ring resumed", value, 0);
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after the ring resumed", value, IRQ_DONE);
    reg_write(at["IRQ_STATUS"], value);
  endtask

  // JOB TEST
  task automatic test_job();
    job_t first_job, second_job, third_job, fourth_job;
    int unsigned value, status;
    longint unsigned busy_before, busy_mid, busy_after, busy_idle, adds_before, adds_after;
    longint unsigned slots_before, slots_after, started, ended;
    int unsigned batches_before, batches_after;

    ring_setup(RING_LOG2_USED);
    reg_write(at["IRQ_ENABLE"], IRQ_DONE);
    reg_write(at["CTRL"], CTRL_ENABLE);
    make_job(0, 24, 0, 0, first_job);
    make_job(1, 17, NW - 3, 2, second_job);
    post_desc(0, first_job);
    post_desc(1, second_job);
    clear_record(CRING_BASE, 0);
    clear_record(CRING_MOVED, 1);
    read64("PERF_BUSY", busy_before);
    read64("PERF_ADDS", adds_before);
    read64("PERF_SLOTS", slots_before);
    reg_read(at["PERF_BATCHES"], batches_before);
    expect_eq("PERF_BUSY before the first job", busy_before, 0);

    // REGISTERS WHILE A JOB RUNS
    started = cycle;
    reg_write(at["RING_TAIL"], 1);
    repeat (300) @(posedge clk);
    reg_read(at["STATUS"], status);
    if ((status & STATUS_BUSY) == 0) mismatch($sformatf("STATUS %h while a job runs", status));
    read64("PERF_BUSY", busy_mid);
    if (busy_mid == 0) mismatch("PERF_BUSY does not count while a job runs");
    reg_write(at["SCRUB_INTERVAL"], 32'h0000_0200);
    reg_read(at["SCRUB_INTERVAL"], value);
    expect_eq("SCRUB_INTERVAL written during a job", value, 32'h200);
    reg_write(at["IRQ_ENABLE"], IRQ_DONE | IRQ_ERROR);
    reg_read(at["IRQ_ENABLE"], value);
    expect_eq("IRQ_ENABLE written during a job", value, IRQ_DONE | IRQ_ERROR);
    reg_write(at["CRING_BASE_LO"], CRING_MOVED[31:0]);
    reg_read(at["CRING_BASE_LO"], value);
    expect_eq("CRING_BASE_LO written during a job", value, CRING_MOVED[31:0]);
    reg_write(at["RING_TAIL"], 2);
    reg_read(at["RING_TAIL"], value);
    expect_eq("RING_TAIL written during a job", value, 2);
    reg_read(at["RING_HEAD"], value);
    expect_eq("RING_HEAD during the first job", value, 0);
    read64("PERF_BUSY", busy_after);
    if (busy_after <= busy_mid) mismatch("PERF_BUSY stands still while a job runs");

    // FIRST JOB
    wait_head(1, "first job");
    ended = cycle;
    check_record("first job", CRING_BASE, 0, first_job, ST_OK, RSN_NONE, 0, 1'b1);
    wait_head(2, "second job");
    check_record("second job, record at the moved ring", CRING_MOVED, 1, second_job, ST_OK,
                 RSN_NONE, 0, 1'b1);
    repeat (16) @(posedge clk);
    read64("PERF_BUSY", busy_after);
    read64("PERF_ADDS", adds_after);
    read64("PERF_SLOTS", slots_after);
    reg_read(at["PERF_BATCHES"], batches_after);
    expect_eq("PERF_ADDS over two jobs", adds_after - adds_before,
              first_job.adds + second_job.adds);
    if (batches_after == batches_before) mismatch("PERF_BATCHES does not move over two jobs");
    if (slots_after <= slots_before) mismatch("PERF_SLOTS does not move over two jobs");
    if (busy_after > cycle - started) mismatch("PERF_BUSY counts more cycles than have passed");
    $display("NOTE PERF_BUSY %0d PERF_ADDS %0d PERF_BATCHES %0d PERF_SLOTS %0d over %0d cycles",
             busy_after, adds_after, batches_after, slots_after, cycle - started);
    repeat (200) @(posedge clk);
    read64("PERF_BUSY", busy_idle);
    expect_eq("PERF_BUSY while idle", busy_idle, busy_after);
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after two jobs", value, IRQ_DONE);
    reg_write(at["IRQ_STATUS"], value);
    reg_read(at["CNT_RETRY"], value);
    expect_eq("CNT_RETRY after clean jobs", value, 0);

    // CLEARING ENABLE STOPS THE FETCH AFTER THE RUNNING JOB
    make_job(2, 16, NW - 2, 2, third_job);
    make_job(3, 3, NW - 1, 1, fourth_job);
    post_desc(2, third_job);
    post_desc(3, fourth_job);
    clear_record(CRING_MOVED, 2);
    clear_record(CRING_MOVED, 3);
    reg_write(at["RING_TAIL"], 4);
    repeat (600) @(posedge clk);
    reg_write(at["CTRL"], 0);
    wait_head(3, "job running while ENABLE was cleared");
    repeat (2000) @(posedge clk);
    reg_read(at["RING_HEAD"], value);
    expect_eq("RING_HEAD with ENABLE clear", value, 3);
    reg_read(at["STATUS"], status);
    expect_eq("STATUS with ENABLE clear", status, 0);
    reg_write(at["CTRL"], CTRL_ENABLE);
    wait_head(4, "job after ENABLE was set again");
    check_record("job while ENABLE was cleared", CRING_MOVED, 2, third_job, ST_OK, RSN_NONE, 0,
                 1'b1);
    check_record("job after ENABLE was set again", CRING_MOVED, 3, fourth_job, ST_OK, RSN_NONE, 0,
                 1'b1);

    // RESET DURING A JOB CLEARS THE COUNTERS
    make_job(4, 32, 0, 0, first_job);
    post_desc(4, first_job);
    reg_write(at["RING_TAIL"], 5);
    repeat (2000) @(posedge clk);
    apply_reset(8);
    shadow_reset();
    check_all("after a reset during a job");
  endtask

  // FAULT TEST
  bit flip_armed = 1'b0;
  int flip_bits = 0;
  int pass_starts = 0;
  logic [72*BW-1:0] flip_entry;

  always @(posedge clk) begin
    if (!rst_n) pass_starts <= 0;
    else if (u_harness.dut.pass_start) pass_starts <= pass_starts + 1;
  end

  // PRODUCT FORCES
  // The product bus is forced and released only by this process. A force inside a forked
  // process dereferenced a null pointer under Verilator.
  typedef enum int {
    PRODUCT_CLEAN,
    PRODUCT_FLIP_ONCE,  // bit 0 of the next ingest product inverted
    PRODUCT_STUCK       // bit 0 of every product high from pass stuck_from_pass on
  } product_force_e;
  product_force_e product_force = PRODUCT_CLEAN;
  int stuck_from_pass = 0;
  bit product_forced = 1'b0;

  initial begin : product_forcer
    forever begin
      wait (product_force != PRODUCT_CLEAN);
      if (product_force == PRODUCT_FLIP_ONCE) begin
        do @(negedge clk); while (!u_harness.dut.mul_res_valid[FC_INGEST]);
        force u_harness.dut.mul_res_data = u_harness.dut.u_fmul.res_data_o ^ fe_t'(1);
        product_forced = 1'b1;
        @(negedge clk);
        release u_harness.dut.mul_res_data;
        product_forced = 1'b0;
        product_force  = PRODUCT_CLEAN;
      end else begin
        wait (pass_starts >= stuck_from_pass || product_force != PRODUCT_STUCK);
        if (product_force == PRODUCT_STUCK) begin
          force u_harness.dut.mul_res_data = u_harness.dut.u_fmul.res_data_o | fe_t'(1);
          product_forced = 1'b1;
          wait (product_force != PRODUCT_STUCK);
          release u_harness.dut.mul_res_data;
          product_forced = 1'b0;
        end
      end
    end
  end

  // Flips bits of the first occupied bucket once its accumulation has ended and before the
  // reduction reads it.
  always @(posedge clk) begin
    if (rst_n && flip_armed && u_harness.dut.accum_done) begin
      for (int b = 0; b < NB; b++) begin
        if (u_harness.dut.u_reduce.occupied_q[b]) begin
          flip_entry = u_harness.dut.u_reduce.u_bucket_ram.mem[b];
          flip_entry[5] = ~flip_entry[5];
          if (flip_bits > 1) flip_entry[9] = ~flip_entry[9];
          u_harness.dut.u_reduce.u_bucket_ram.mem[b] = flip_entry;
          $display("NOTE %0d bits flipped in bucket %0d at cycle %0d", flip_bits, b, cycle);
          flip_armed = 1'b0;
          break;
        end
      end
    end
  end

  task automatic run_one(input int slot, input job_t job, input string what);
    post_desc(slot, job);
    clear_record(CRING_BASE, slot);
    reg_write(at["RING_TAIL"], (slot + 1) & ((1 << RING_LOG2_USED) - 1));
    wait_head((slot + 1) & ((1 << RING_LOG2_USED) - 1), what);
  endtask

  task automatic expect_counter(input string name, input int unsigned low, input int unsigned high);
    int unsigned value;
    reg_read(at[name], value);
    if (value < low || value > high)
      mismatch($sformatf("%s reads %0d, expected %0d to %0d", name, value, low, high));
    $display("NOTE %s = %0d", name, value);
  endtask

  task automatic test_fault();
    job_t job;
    int unsigned value;
    int slot = 0;

    ring_setup(RING_LOG2_USED);
    reg_write(at["IRQ_ENABLE"], IRQ_ALL);
    reg_write(at["CTRL"], CTRL_ENABLE);

    // CORRECTED WORD
    make_job(slot, 16, NW - 2, 2, job);
    flip_bits  = 1;
    flip_armed = 1'b1;
    run_one(slot, job, "job with a corrected word");
    check_record("job with a corrected word", CRING_BASE, slot, job, ST_OK, RSN_NONE, 0, 1'b1);
    expect_counter("CNT_ECC_CORR", 1, 2);
    expect_counter("CNT_ECC_UNCORR", 0, 0);
    expect_counter("CNT_RETRY", 0, 0);
    slot++;

    // UNCORRECTABLE WORD AND RETRY
    make_job(slot, 16, NW - 2, 2, job);
    flip_bits  = 2;
    flip_armed = 1'b1;
    run_one(slot, job, "job with an uncorrectable word");
    check_record("job with an uncorrectable word", CRING_BASE, slot, job, ST_OK, RSN_NONE, 1, 1'b1);
    expect_counter("CNT_ECC_UNCORR", 1, 2);
    expect_counter("CNT_RETRY", 1, 1);
    expect_counter("CNT_PFAULT", 0, 0);
    slot++;
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after two OK jobs", value, IRQ_DONE);
    reg_write(at["IRQ_STATUS"], value);

    // ON-CURVE RECHECK OF ONE BAD PRODUCT
    // A forced product breaks the invariants that the design's own assertions check, so they are
    // off while a job with a forced product runs.
    $assertoff(0, u_harness.dut);
    make_job(slot, 16, NW - 1, 1, job);
    post_desc(slot, job);
    clear_record(CRING_BASE, slot);
    reg_write(at["RING_TAIL"], slot + 1);
    product_force = PRODUCT_FLIP_ONCE;
    wait_head(slot + 1, "job with one bad on-curve product");
    check_record("job with one bad on-curve product", CRING_BASE, slot, job, ST_OK, RSN_NONE, 0,
                 1'b1);
    expect_counter("CNT_RECHECK", 1, 1);
    slot++;
    reg_write(at["IRQ_STATUS"], IRQ_ALL);
    $asserton(0, u_harness.dut);

    // STUCK PRODUCT BIT FROM THE SECOND PASS
    $assertoff(0, u_harness.dut);
    make_job(slot, 16, NW - 2, 2, job);
    post_desc(slot, job);
    clear_record(CRING_BASE, slot);
    reg_write(at["RING_TAIL"], slot + 1);
    stuck_from_pass = pass_starts + 2;
    product_force   = PRODUCT_STUCK;
    wait_head(slot + 1, "job with a stuck product bit");
    product_force = PRODUCT_CLEAN;
    wait (!product_forced);
    $asserton(0, u_harness.dut);
    check_record("job with a stuck product bit", CRING_BASE, slot, job, ST_PERM_FAULT, RSN_NONE, 1,
                 1'b0);
    slot++;
    reg_read(at["IRQ_STATUS"], value);
    expect_eq("IRQ_STATUS after a permanent fault", value, IRQ_ERROR | IRQ_PFAULT);
    reg_read(at["STATUS"], value);
    expect_eq("STATUS after a permanent fault", value, STATUS_PFAULT | STATUS_HALTED);
    expect_counter("CNT_PFAULT", 1, 1);
    expect_counter("CNT_RETRY", 2, 2);
    reg_write(at["IRQ_ENABLE"], IRQ_ALL & ~IRQ_PFAULT);
    reg_write(at["IRQ_STATUS"], IRQ_ERROR);
    expect_irq("PFAULT masked", IRQ_ALL & ~IRQ_PFAULT);
    if (irq) mismatch("irq_o high with PFAULT masked");
    reg_write(at["IRQ_ENABLE"], IRQ_ALL);
    expect_irq("PFAULT enabled", IRQ_ALL);
    if (!irq) mismatch("irq_o low with PFAULT pending and enabled");
    reg_write(at["IRQ_STATUS"], IRQ_PFAULT);
    expect_irq("PFAULT cleared", IRQ_ALL);

    // HALTED RING WAITS FOR STATUS.PFAULT
    make_job(slot, 5, NW - 1, 1, job);
    post_desc(slot, job);
    clear_record(CRING_BASE, slot);
    reg_write(at["RING_TAIL"], slot + 1);
    repeat (1000) @(posedge clk);
    reg_read(at["RING_HEAD"], value);
    expect_eq("RING_HEAD of a ring halted by a permanent fault", value, slot);
    reg_write(at["STATUS"], STATUS_PFAULT);
    wait_head(slot + 1, "job after the permanent fault was cleared");
    check_record("job after the permanent fault was cleared", CRING_BASE, slot, job, ST_OK,
                 RSN_NONE, 0, 1'b1);
    reg_read(at["STATUS"], value);
    expect_eq("STATUS after the ring resumed", value, 0);
    slot++;

    // STUCK PRODUCT BIT FROM THE FIRST PASS
    make_job(slot, 16, NW - 1, 1, job);
    post_desc(slot, job);
    clear_record(CRING_BASE, slot);
    reg_write(at["IRQ_STATUS"], IRQ_ALL);
    reg_write(at["RING_TAIL"], slot + 1);
    $assertoff(0, u_harness.dut);
    stuck_from_pass = pass_starts;
    product_force   = PRODUCT_STUCK;
    wait (product_forced);
    wait_head(slot + 1, "job with a stuck product bit from the start");
    product_force = PRODUCT_CLEAN;
    wait (!product_forced);
    $asserton(0, u_harness.dut);
    check_record("job with a stuck product bit from the start", CRING_BASE, slot, job, ST_BAD_INPUT,
                 RSN_OFF_CURVE, 0, 1'b0);
    expect_counter("CNT_RECHECK", 2, 32'hFFFF_FFFF);
    expect_counter("CNT_PFAULT", 1, 1);
  endtask

  // COUNTER CARRY
  // The busy count is forced to just below a carry out of its low word while a job runs, and
  // every LO and HI pair read across the carry must give one value of the count.
  localparam longint unsigned CARRY_START = 64'h0000_0002_FFFF_FF80;
  localparam longint unsigned CARRY_JUMP = 64'h0000_0007_0000_0010;
  localparam int CARRY_READS = 400;

  task automatic force_busy_count(input longint unsigned value);
    @(negedge clk);
    force u_harness.dut.u_host.u_regs.perf_busy_q = value;
    @(negedge clk);
    release u_harness.dut.u_host.u_regs.perf_busy_q;
  endtask

  task automatic test_carry();
    job_t job;
    longint unsigned start, value, last;
    int unsigned lo, hi;
    int before_carry = 0, after_carry = 0;

    ring_setup(RING_LOG2_USED);
    reg_write(at["CTRL"], CTRL_ENABLE);
    make_job(0, 32, 0, 0, job);
    post_desc(0, job);
    clear_record(CRING_BASE, 0);
    reg_write(at["RING_TAIL"], 1);
    repeat (200) @(posedge clk);

    // PAIRS ACROSS THE CARRY
    start = cycle;
    force_busy_count(CARRY_START);
    last = CARRY_START;
    for (int i = 0; i < CARRY_READS && after_carry < 4; i++) begin
      reg_read(at["PERF_BUSY_LO"], lo);
      reg_read(at["PERF_BUSY_HI"], hi);
      value = {hi, lo};
      if (value < last || value > CARRY_START + (cycle - start))
        mismatch($sformatf(
                 "PERF_BUSY reads %h after %h, %0d cycles after it was set to %h",
                 value,
                 last,
                 cycle - start,
                 CARRY_START
                 ));
      if (hi == CARRY_START[63:32]) before_carry++;
      else if (hi == CARRY_START[63:32] + 1) after_carry++;
      last = value;
    end
    $display("NOTE %0d PERF_BUSY reads before the carry and %0d after", before_carry, after_carry);
    if (before_carry == 0 || after_carry == 0)
      mismatch("PERF_BUSY reads did not span the carry of the low word");

    // HI WITHOUT A NEW LO READ
    reg_read(at["PERF_BUSY_LO"], lo);
    force_busy_count(CARRY_JUMP);
    reg_read(at["PERF_BUSY_HI"], hi);
    expect_eq("PERF_BUSY_HI after the count moved on, without a new LO read", hi,
              CARRY_START[63:32] + 1);
    reg_read(at["PERF_ADDS_LO"], lo);
    reg_read(at["PERF_BUSY_HI"], hi);
    expect_eq("PERF_BUSY_HI after a LO read of another counter", hi, CARRY_START[63:32] + 1);
    reg_read(at["PERF_BUSY_LO"], lo);
    reg_read(at["PERF_BUSY_HI"], hi);
    expect_eq("PERF_BUSY_HI after a new LO read", hi, CARRY_JUMP[63:32]);

    wait_head(1, "job under the carry reads");
    check_record("job under the carry reads", CRING_BASE, 0, job, ST_OK, RSN_NONE, 0, 1'b1);
  endtask

  // TEST SELECTION
  // Each test runs in a process of its own, which keeps the code that a compiling simulator
  // generates for one process small.
  // The selection is an enum because a wait on a string compare does not build in Verilator
  typedef enum int {
    SELECT_NONE,
    SELECT_ACCESS,
    SELECT_IRQ,
    SELECT_JOB,
    SELECT_FAULT,
    SELECT_CARRY
  } select_e;
  select_e selected = SELECT_NONE;
  bit test_done = 1'b0;

  initial begin
    wait (selected == SELECT_ACCESS);
    test_access();
    test_done = 1'b1;
  end

  initial begin
    wait (selected == SELECT_IRQ);
    test_irq();
    test_done = 1'b1;
  end

  initial begin
    wait (selected == SELECT_JOB);
    test_job();
    test_done = 1'b1;
  end

  initial begin
    wait (selected == SELECT_FAULT);
    test_fault();
    test_done = 1'b1;
  end

  initial begin
    wait (selected == SELECT_CARRY);
    test_carry();
    test_done = 1'b1;
  end

  initial begin : script
    string test;
    int unsigned value;
    logic [1:0] resp;

    if (!$value$plusargs("test=%s", test)) test = "access";
    build_map();

    // Requests wait at the ports through reset and must be taken only after the synchronizer.
    #1;
    s_araddr  <= addr_of("ID");
    s_arvalid <= 1'b1;
    s_awaddr  <= addr_of("SCRUB_INTERVAL");
    s_awvalid <= 1'b1;
    s_wdata   <= 32'h0000_1234;
    s_wstrb   <= 4'hF;
    s_wvalid  <= 1'b1;
    $assertoff(0, u_harness.dut);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    $asserton(0, u_harness.dut);
    repeat (16) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!s_arready);
        s_arvalid <= 1'b0;
        do @(posedge clk); while (!(s_rvalid && s_rready));
        value = s_rdata;
        resp  = s_rresp;
        if (resp != RESP_OKAY || value != shadow["ID"])
          mismatch($sformatf("read held through reset answered %0d with %h", resp, value));
      end
      begin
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
        if (s_bresp != RESP_OKAY) mismatch("write held through reset was refused");
      end
    join
    reg_read(at["SCRUB_INTERVAL"], value);
    expect_eq("SCRUB_INTERVAL written through reset", value, 32'h1234);
    apply_reset(4);

    if (!(test inside {"access", "irq", "job", "fault", "carry"}))
      mismatch($sformatf("unknown test %s", test));
    else begin
      case (test)
        "access": selected = SELECT_ACCESS;
        "irq": selected = SELECT_IRQ;
        "job": selected = SELECT_JOB;
        "fault": selected = SELECT_FAULT;
        default: selected = SELECT_CARRY;
      endcase
      wait (test_done);
    end
    repeat (8) @(posedge clk);
    finish_test("");
  end

endmodule
