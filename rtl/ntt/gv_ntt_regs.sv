// AXI4-Lite register block of the NTT engine.
module gv_ntt_regs
  import gv_pkg::*;
  import gv_ntt_pkg::*;
#(
    parameter  int FIELD_BITS  = 255,
    parameter  int SUB_LOG_MAX = 12,
    parameter  int EVENT_BITS  = 3,
    localparam int RING_BITS   = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-LITE SLAVE
    input  logic                      s_axil_awvalid_i,
    output logic                      s_axil_awready_o,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr_i,
    input  logic [               2:0] s_axil_awprot_i,
    input  logic                      s_axil_wvalid_i,
    output logic                      s_axil_wready_o,
    input  logic [AXIL_DATA_BITS-1:0] s_axil_wdata_i,
    input  logic [               3:0] s_axil_wstrb_i,
    output logic                      s_axil_bvalid_o,
    input  logic                      s_axil_bready_i,
    output logic [               1:0] s_axil_bresp_o,
    input  logic                      s_axil_arvalid_i,
    output logic                      s_axil_arready_o,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr_i,
    input  logic [               2:0] s_axil_arprot_i,
    output logic                      s_axil_rvalid_o,
    input  logic                      s_axil_rready_i,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata_o,
    output logic [               1:0] s_axil_rresp_o,

    // RING CONTROL
    output logic                     enable_o,
    output logic                     abort_o,
    output logic                     halted_o,
    output logic                     pfault_o,
    output logic [AXI_ADDR_BITS-1:0] dring_base_o,
    output logic [AXI_ADDR_BITS-1:0] cring_base_o,
    output logic [    RING_BITS-1:0] ring_mask_o,
    output logic [    RING_BITS-1:0] ring_tail_o,
    input  logic [    RING_BITS-1:0] ring_head_i,

    // JOB EVENTS
    input logic busy_i,
    input logic done_ok_i,
    input logic done_error_i,
    input logic werr_i,
    input logic pfault_i,
    input logic retry_i,
    input logic timeout_i,
    input logic rtimeout_i,
    input logic pass_i,

    // ENGINE EVENTS
    input logic                  tables_ready_i,
    input logic [EVENT_BITS-1:0] ecc_corrected_i,    // words corrected this cycle
    input logic [EVENT_BITS-1:0] ecc_uncorrected_i,  // words lost this cycle
    input logic                  table_miss_i,
    input logic                  elem_i,             // one data beat written
    input logic [          31:0] setup_cycles_i,

    // TIME-OUT AND SCRUBBING
    output logic [31:0] pass_timeout_o,
    output logic        scrub_enable_o,
    output logic [31:0] scrub_interval_o,

    output logic irq_o
);

  `include "gv_assert.svh"

  typedef logic [AXIL_ADDR_BITS-1:0] reg_addr_t;
  typedef logic [AXIL_DATA_BITS-1:0] reg_data_t;

  // REGISTER OFFSETS
  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_VERSION = 12'h004;
  localparam reg_addr_t REG_PARAM0 = 12'h008;
  localparam reg_addr_t REG_PARAM1 = 12'h00C;
  localparam reg_addr_t REG_CTRL = 12'h010;
  localparam reg_addr_t REG_STATUS = 12'h014;
  localparam reg_addr_t REG_DRING_BASE_LO = 12'h020;
  localparam reg_addr_t REG_DRING_BASE_HI = 12'h024;
  localparam reg_addr_t REG_CRING_BASE_LO = 12'h028;
  localparam reg_addr_t REG_CRING_BASE_HI = 12'h02C;
  localparam reg_addr_t REG_RING_LOG2 = 12'h030;
  localparam reg_addr_t REG_RING_HEAD = 12'h034;
  localparam reg_addr_t REG_RING_TAIL = 12'h038;
  localparam reg_addr_t REG_IRQ_STATUS = 12'h040;
  localparam reg_addr_t REG_IRQ_ENABLE = 12'h044;
  localparam reg_addr_t REG_SCRUB_CTRL = 12'h050;
  localparam reg_addr_t REG_SCRUB_INTERVAL = 12'h054;
  localparam reg_addr_t REG_PASS_TIMEOUT = 12'h058;
  localparam reg_addr_t REG_CNT_ECC_CORR = 12'h060;
  localparam reg_addr_t REG_CNT_ECC_UNCORR = 12'h064;
  localparam reg_addr_t REG_CNT_RETRY = 12'h068;
  localparam reg_addr_t REG_CNT_PFAULT = 12'h06C;
  localparam reg_addr_t REG_CNT_TABLE_MISS = 12'h070;
  localparam reg_addr_t REG_CNT_TIMEOUT = 12'h074;
  localparam reg_addr_t REG_PERF_BUSY_LO = 12'h080;
  localparam reg_addr_t REG_PERF_BUSY_HI = 12'h084;
  localparam reg_addr_t REG_PERF_ELEMS_LO = 12'h088;
  localparam reg_addr_t REG_PERF_ELEMS_HI = 12'h08C;
  localparam reg_addr_t REG_PERF_PASSES = 12'h090;
  localparam reg_addr_t REG_PERF_SETUP = 12'h094;

  // FIXED VALUES
  localparam int LOG_MAX = log_max(SUB_LOG_MAX);
  localparam reg_data_t ID_VALUE = 32'h4756_4E54;
  localparam reg_data_t VERSION_VALUE = 32'h0000_0001;
  localparam reg_data_t PARAM0_VALUE = {8'(LOG_MAX), 8'(SUB_LOG_MAX), 16'(FIELD_BITS)};
  localparam reg_data_t PARAM1_VALUE = {8'd0, 8'(LANDING_BURSTS), 16'(WBUF_DEPTH)};
  localparam int RING_LOG2_BITS = 5;
  localparam int RING_LOG2_MAX = 16;
  localparam int SLOT_ALIGN_BITS = $clog2(NTT_DESC_BYTES);
  localparam reg_data_t SCRUB_INTERVAL_RESET = 32'h0000_0400;
  localparam reg_data_t PASS_TIMEOUT_RESET = 32'h0010_0000;
  localparam reg_data_t PASS_TIMEOUT_MIN = 32'h0001_0000;

  // IRQ BITS
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_PFAULT = 2;
  localparam int IRQ_WERR = 3;
  localparam int IRQ_RTIMEOUT = 4;
  localparam int IRQ_BITS = 5;

  // STATUS BITS
  localparam int ST_BUSY = 0;
  localparam int ST_PFAULT = 1;
  localparam int ST_WERR = 2;
  localparam int ST_HALTED = 3;
  localparam int ST_TABLES_READY = 4;
  localparam int ST_RTIMEOUT = 5;

  function automatic logic mapped(input reg_addr_t addr);
    unique case (addr)
      REG_ID, REG_VERSION, REG_PARAM0, REG_PARAM1, REG_CTRL, REG_STATUS, REG_DRING_BASE_LO,
      REG_DRING_BASE_HI, REG_CRING_BASE_LO, REG_CRING_BASE_HI, REG_RING_LOG2, REG_RING_HEAD,
      REG_RING_TAIL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_SCRUB_CTRL, REG_SCRUB_INTERVAL,
      REG_PASS_TIMEOUT, REG_CNT_ECC_CORR, REG_CNT_ECC_UNCORR, REG_CNT_RETRY, REG_CNT_PFAULT,
      REG_CNT_TABLE_MISS, REG_CNT_TIMEOUT, REG_PERF_BUSY_LO, REG_PERF_BUSY_HI,
      REG_PERF_ELEMS_LO, REG_PERF_ELEMS_HI, REG_PERF_PASSES, REG_PERF_SETUP:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  endfunction

  // Saturating add for the fault counters.
  function automatic reg_data_t bump(input reg_data_t value, input logic [EVENT_BITS-1:0] amount);
    logic [AXIL_DATA_BITS:0] sum;
    sum = {1'b0, value} + (AXIL_DATA_BITS + 1)'(amount);
    return sum[AXIL_DATA_BITS] ? '1 : sum[AXIL_DATA_BITS-1:0];
  endfunction

  // WRITE CHANNELS
  logic active_q;
  logic aw_full_q, w_full_q;
  reg_addr_t aw_addr_q;
  reg_data_t w_data_q;
  logic [3:0] w_strb_q;
  logic bvalid_q;
  axi_resp_e bresp_q;
  logic write_fire;

  assign s_axil_awready_o = active_q && !aw_full_q;
  assign s_axil_wready_o = active_q && !w_full_q;
  assign write_fire = aw_full_q && w_full_q && !bvalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      aw_addr_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RESP_OKAY;
    end else begin
      active_q <= 1'b1;

      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i;
      end else if (write_fire) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (write_fire) begin
        w_full_q <= 1'b0;
      end

      if (write_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= mapped(aw_addr_q) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;

  // WRITE DECODE
  reg_data_t byte_mask, write_bits;
  logic wr_ctrl, wr_status, wr_dring_lo, wr_dring_hi, wr_cring_lo, wr_cring_hi;
  logic wr_ring_log2, wr_ring_tail, wr_irq_status, wr_irq_enable;
  logic wr_scrub_ctrl, wr_scrub_interval, wr_pass_timeout;

  assign byte_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  assign write_bits = w_data_q & byte_mask;

  assign wr_ctrl = write_fire && (aw_addr_q == REG_CTRL);
  assign wr_status = write_fire && (aw_addr_q == REG_STATUS);
  assign wr_dring_lo = write_fire && (aw_addr_q == REG_DRING_BASE_LO);
  assign wr_dring_hi = write_fire && (aw_addr_q == REG_DRING_BASE_HI);
  assign wr_cring_lo = write_fire && (aw_addr_q == REG_CRING_BASE_LO);
  assign wr_cring_hi = write_fire && (aw_addr_q == REG_CRING_BASE_HI);
  assign wr_ring_log2 = write_fire && (aw_addr_q == REG_RING_LOG2);
  assign wr_ring_tail = write_fire && (aw_addr_q == REG_RING_TAIL);
  assign wr_irq_status = write_fire && (aw_addr_q == REG_IRQ_STATUS);
  assign wr_irq_enable = write_fire && (aw_addr_q == REG_IRQ_ENABLE);
  assign wr_scrub_ctrl = write_fire && (aw_addr_q == REG_SCRUB_CTRL);
  assign wr_scrub_interval = write_fire && (aw_addr_q == REG_SCRUB_INTERVAL);
  assign wr_pass_timeout = write_fire && (aw_addr_q == REG_PASS_TIMEOUT);

  function automatic reg_data_t merge(input reg_data_t old_value, input reg_data_t mask,
                                      input reg_data_t bits);
    return (old_value & ~mask) | bits;
  endfunction

  // CONTROL AND RING REGISTERS
  logic enable_q, abort_q;
  logic pfault_q, werr_q, rtimeout_q;
  logic [AXIL_DATA_BITS-1:SLOT_ALIGN_BITS] dring_lo_q, cring_lo_q;
  reg_data_t dring_hi_q, cring_hi_q;
  logic [RING_LOG2_BITS-1:0] ring_log2_q;
  logic [RING_BITS-1:0] ring_tail_q, ring_mask;
  logic [IRQ_BITS-1:0] irq_status_q, irq_enable_q, irq_set;
  logic scrub_enable_q;
  reg_data_t scrub_interval_q, pass_timeout_q;
  logic irq_q;
  reg_data_t ctrl_write, dring_lo_write, dring_hi_write, cring_lo_write, cring_hi_write;
  reg_data_t log2_write, tail_write, irq_enable_write, scrub_ctrl_write, scrub_interval_write;
  reg_data_t pass_timeout_merged, pass_timeout_write;

  for (genvar i = 0; i < RING_BITS; i++) begin : g_ring_mask
    assign ring_mask[i] = (ring_log2_q > RING_LOG2_BITS'(i));
  end

  assign ctrl_write = merge({31'd0, enable_q}, byte_mask, write_bits);
  assign dring_lo_write = merge({dring_lo_q, SLOT_ALIGN_BITS'(0)}, byte_mask, write_bits);
  assign dring_hi_write = merge(dring_hi_q, byte_mask, write_bits);
  assign cring_lo_write = merge({cring_lo_q, SLOT_ALIGN_BITS'(0)}, byte_mask, write_bits);
  assign cring_hi_write = merge(cring_hi_q, byte_mask, write_bits);
  assign log2_write = merge({27'd0, ring_log2_q}, byte_mask, write_bits);
  assign tail_write = merge({16'd0, ring_tail_q}, byte_mask, write_bits);
  assign irq_enable_write = merge({27'd0, irq_enable_q}, byte_mask, write_bits);
  assign scrub_ctrl_write = merge({31'd0, scrub_enable_q}, byte_mask, write_bits);
  assign scrub_interval_write = merge(scrub_interval_q, byte_mask, write_bits);
  assign pass_timeout_merged = merge(pass_timeout_q, byte_mask, write_bits);

  // A nonzero time-out below the floor is raised to it, so that a host value
  // can never end a pass that is only waiting for memory.
  assign pass_timeout_write = ((pass_timeout_merged != '0) &&
                               (pass_timeout_merged < PASS_TIMEOUT_MIN)) ?
      PASS_TIMEOUT_MIN : pass_timeout_merged;

  assign irq_set[IRQ_DONE] = done_ok_i;
  assign irq_set[IRQ_ERROR] = done_error_i;
  assign irq_set[IRQ_PFAULT] = pfault_i;
  assign irq_set[IRQ_WERR] = werr_i;
  assign irq_set[IRQ_RTIMEOUT] = rtimeout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      abort_q <= 1'b0;
      pfault_q <= 1'b0;
      werr_q <= 1'b0;
      rtimeout_q <= 1'b0;
      dring_lo_q <= '0;
      dring_hi_q <= '0;
      cring_lo_q <= '0;
      cring_hi_q <= '0;
      ring_log2_q <= '0;
      ring_tail_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      scrub_enable_q <= 1'b0;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      pass_timeout_q <= PASS_TIMEOUT_RESET;
      irq_q <= 1'b0;
    end else begin
      if (wr_ctrl) enable_q <= ctrl_write[0];
      abort_q <= wr_ctrl && write_bits[1];

      // Hardware sets win over a clear in the same cycle.
      pfault_q <= (pfault_q && !(wr_status && write_bits[ST_PFAULT])) || pfault_i;
      werr_q <= (werr_q && !(wr_status && write_bits[ST_WERR])) || werr_i;
      rtimeout_q <= (rtimeout_q && !(wr_status && write_bits[ST_RTIMEOUT])) || rtimeout_i;
      irq_status_q <= (irq_status_q & ~(wr_irq_status ? write_bits[IRQ_BITS-1:0] : '0)) | irq_set;

      if (wr_dring_lo) dring_lo_q <= dring_lo_write[AXIL_DATA_BITS-1:SLOT_ALIGN_BITS];
      if (wr_dring_hi) dring_hi_q <= dring_hi_write;
      if (wr_cring_lo) cring_lo_q <= cring_lo_write[AXIL_DATA_BITS-1:SLOT_ALIGN_BITS];
      if (wr_cring_hi) cring_hi_q <= cring_hi_write;

      if (wr_ring_log2) begin
        ring_log2_q <= (log2_write[RING_LOG2_BITS-1:0] > RING_LOG2_BITS'(RING_LOG2_MAX)) ?
            RING_LOG2_BITS'(RING_LOG2_MAX) : log2_write[RING_LOG2_BITS-1:0];
      end

      // A smaller ring also trims a tail that was written earlier.
      if (wr_ring_tail) ring_tail_q <= tail_write[RING_BITS-1:0] & ring_mask;
      else ring_tail_q <= ring_tail_q & ring_mask;

      if (wr_irq_enable) irq_enable_q <= irq_enable_write[IRQ_BITS-1:0];
      if (wr_scrub_ctrl) scrub_enable_q <= scrub_ctrl_write[0];
      if (wr_scrub_interval) scrub_interval_q <= scrub_interval_write;
      if (wr_pass_timeout) pass_timeout_q <= pass_timeout_write;

      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign enable_o = enable_q;
  assign abort_o = abort_q;
  assign halted_o = pfault_q || werr_q || rtimeout_q;
  assign pfault_o = pfault_q;
  assign dring_base_o = {dring_hi_q, dring_lo_q, SLOT_ALIGN_BITS'(0)};
  assign cring_base_o = {cring_hi_q, cring_lo_q, SLOT_ALIGN_BITS'(0)};
  assign ring_mask_o = ring_mask;
  assign ring_tail_o = ring_tail_q & ring_mask;
  assign scrub_enable_o = scrub_enable_q;
  assign scrub_interval_o = scrub_interval_q;
  assign pass_timeout_o = pass_timeout_q;
  assign irq_o = irq_q;

  // COUNTERS
  logic busy_q, retry_q, pfault_evt_q, timeout_q, table_miss_q, elem_q, pass_q;
  logic [EVENT_BITS-1:0] corrected_q, uncorrected_q;
  reg_data_t cnt_ecc_corr_q, cnt_ecc_uncorr_q, cnt_retry_q, cnt_pfault_q, cnt_table_miss_q;
  reg_data_t cnt_timeout_q, perf_passes_q, perf_setup_q;
  logic [63:0] perf_busy_q, perf_elems_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      retry_q <= 1'b0;
      pfault_evt_q <= 1'b0;
      timeout_q <= 1'b0;
      table_miss_q <= 1'b0;
      elem_q <= 1'b0;
      pass_q <= 1'b0;
      corrected_q <= '0;
      uncorrected_q <= '0;
      cnt_ecc_corr_q <= '0;
      cnt_ecc_uncorr_q <= '0;
      cnt_retry_q <= '0;
      cnt_pfault_q <= '0;
      cnt_table_miss_q <= '0;
      cnt_timeout_q <= '0;
      perf_passes_q <= '0;
      perf_setup_q <= '0;
      perf_busy_q <= '0;
      perf_elems_q <= '0;
    end else begin
      busy_q <= busy_i;
      retry_q <= retry_i;
      pfault_evt_q <= pfault_i;
      timeout_q <= timeout_i;
      table_miss_q <= table_miss_i;
      elem_q <= elem_i;
      pass_q <= pass_i;
      corrected_q <= ecc_corrected_i;
      uncorrected_q <= ecc_uncorrected_i;
      cnt_ecc_corr_q <= bump(cnt_ecc_corr_q, corrected_q);
      cnt_ecc_uncorr_q <= bump(cnt_ecc_uncorr_q, uncorrected_q);
      cnt_retry_q <= bump(cnt_retry_q, EVENT_BITS'(retry_q));
      cnt_pfault_q <= bump(cnt_pfault_q, EVENT_BITS'(pfault_evt_q));
      cnt_table_miss_q <= bump(cnt_table_miss_q, EVENT_BITS'(table_miss_q));
      cnt_timeout_q <= bump(cnt_timeout_q, EVENT_BITS'(timeout_q));
      perf_passes_q <= perf_passes_q + 32'(pass_q);
      perf_setup_q <= setup_cycles_i;
      perf_busy_q <= perf_busy_q + 64'(busy_q);
      perf_elems_q <= perf_elems_q + 64'(elem_q);
    end
  end

  // READ CHANNELS
  logic ar_full_q;
  reg_addr_t ar_addr_q;
  logic rvalid_q;
  reg_data_t rdata_q, read_value;
  axi_resp_e rresp_q;
  logic read_fire;

  assign s_axil_arready_o = active_q && !ar_full_q && !rvalid_q;
  assign read_fire = ar_full_q;

  // HIGH WORD LATCHES
  // A read of a low word copies the high word of the same count in the same
  // cycle, and the high offset returns that copy, so a carry between the two
  // reads cannot tear the value.
  reg_data_t busy_hi_q, elems_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_hi_q  <= '0;
      elems_hi_q <= '0;
    end else if (read_fire) begin
      if (ar_addr_q == REG_PERF_BUSY_LO) busy_hi_q <= perf_busy_q[63:32];
      if (ar_addr_q == REG_PERF_ELEMS_LO) elems_hi_q <= perf_elems_q[63:32];
    end
  end

  always_comb begin
    unique case (ar_addr_q)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_PARAM0: read_value = PARAM0_VALUE;
      REG_PARAM1: read_value = PARAM1_VALUE;
      REG_CTRL: read_value = {31'd0, enable_q};
      REG_STATUS: begin
        read_value = '0;
        read_value[ST_BUSY] = busy_i;
        read_value[ST_PFAULT] = pfault_q;
        read_value[ST_WERR] = werr_q;
        read_value[ST_HALTED] = pfault_q || werr_q || rtimeout_q;
        read_value[ST_TABLES_READY] = tables_ready_i;
        read_value[ST_RTIMEOUT] = rtimeout_q;
      end
      REG_DRING_BASE_LO: read_value = {dring_lo_q, SLOT_ALIGN_BITS'(0)};
      REG_DRING_BASE_HI: read_value = dring_hi_q;
      REG_CRING_BASE_LO: read_value = {cring_lo_q, SLOT_ALIGN_BITS'(0)};
      REG_CRING_BASE_HI: read_value = cring_hi_q;
      REG_RING_LOG2: read_value = {27'd0, ring_log2_q};
      REG_RING_HEAD: read_value = {16'd0, ring_head_i};
      REG_RING_TAIL: read_value = {16'd0, ring_tail_q & ring_mask};
      REG_IRQ_STATUS: read_value = {27'd0, irq_status_q};
      REG_IRQ_ENABLE: read_value = {27'd0, irq_enable_q};
      REG_SCRUB_CTRL: read_value = {31'd0, scrub_enable_q};
      REG_SCRUB_INTERVAL: read_value = scrub_interval_q;
      REG_PASS_TIMEOUT: read_value = pass_timeout_q;
      REG_CNT_ECC_CORR: read_value = cnt_ecc_corr_q;
      REG_CNT_ECC_UNCORR: read_value = cnt_ecc_uncorr_q;
      REG_CNT_RETRY: read_value = cnt_retry_q;
      REG_CNT_PFAULT: read_value = cnt_pfault_q;
      REG_CNT_TABLE_MISS: read_value = cnt_table_miss_q;
      REG_CNT_TIMEOUT: read_value = cnt_timeout_q;
      REG_PERF_BUSY_LO: read_value = perf_busy_q[31:0];
      REG_PERF_BUSY_HI: read_value = busy_hi_q;
      REG_PERF_ELEMS_LO: read_value = perf_elems_q[31:0];
      REG_PERF_ELEMS_HI: read_value = elems_hi_q;
      REG_PERF_PASSES: read_value = perf_passes_q;
      REG_PERF_SETUP: read_value = perf_setup_q;
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr_i;
      end else if (read_fire) begin
        ar_full_q <= 1'b0;
        rvalid_q  <= 1'b1;
        rdata_q   <= read_value;
        rresp_q   <= mapped(ar_addr_q) ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o  = rdata_q;
  assign s_axil_rresp_o  = rresp_q;

  // UNUSED BITS
  logic unused_bits;
  assign unused_bits = ^{
    s_axil_awprot_i,
    s_axil_arprot_i,
    ctrl_write[AXIL_DATA_BITS-1:1],
    dring_lo_write[SLOT_ALIGN_BITS-1:0],
    cring_lo_write[SLOT_ALIGN_BITS-1:0],
    log2_write[AXIL_DATA_BITS-1:RING_LOG2_BITS],
    tail_write[AXIL_DATA_BITS-1:RING_BITS],
    irq_enable_write[AXIL_DATA_BITS-1:IRQ_BITS],
    scrub_ctrl_write[AXIL_DATA_BITS-1:1]
  };

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE(axil_aw, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `GV_ASSERT_HANDSHAKE(axil_w, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i})
  `GV_ASSERT_HANDSHAKE(axil_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `GV_ASSERT_HANDSHAKE(axil_ar, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)
  `GV_ASSERT_HANDSHAKE(axil_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `GV_ASSERT(axil_b_once, s_axil_bvalid_o && s_axil_bready_i |=> !s_axil_bvalid_o)
  `GV_ASSERT(axil_b_cause, $rose(s_axil_bvalid_o) |-> $past(write_fire))
  `GV_ASSERT(axil_r_once, s_axil_rvalid_o && s_axil_rready_i |=> !s_axil_rvalid_o)
  `GV_ASSERT(axil_r_cause, $rose(s_axil_rvalid_o) |-> $past(read_fire))
  `GV_ASSERT(pass_timeout_floor, (pass_timeout_q == '0) || (pass_timeout_q >= PASS_TIMEOUT_MIN))
  `GV_ASSERT(ring_log2_range, ring_log2_q <= RING_LOG2_BITS'(RING_LOG2_MAX))
  `GV_ASSERT(tail_in_ring, $stable(ring_log2_q) |-> ((ring_tail_q & ~ring_mask) == '0))
  `GV_ASSERT(done_one_kind, !(done_ok_i && done_error_i))
  `GV_ASSERT(halted_by_rtimeout, rtimeout_q |-> halted_o)
  `GV_ASSERT(rtimeout_held, rtimeout_q && !(wr_status && write_bits[ST_RTIMEOUT]) |=> rtimeout_q)

endmodule
