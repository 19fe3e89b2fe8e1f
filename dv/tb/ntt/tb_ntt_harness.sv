// NTT engine with the host memory model on its AXI4 master port.
`timescale 1ns / 1ps
module tb_ntt_harness
  import gv_pkg::*;
#(
    parameter int FIELD_BITS  = 255,
    parameter int SUB_LOG_MAX = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      s_axil_awvalid_i,
    output logic                      s_axil_awready_o,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr_i,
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
    output logic                      s_axil_rvalid_o,
    input  logic                      s_axil_rready_i,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata_o,
    output logic [               1:0] s_axil_rresp_o,

    output logic irq_o
);

  localparam logic [AXI_ID_BITS-1:0] ID_DESC_READ = 4'd0;
  localparam logic [AXI_ID_BITS-1:0] ID_RECORD_WRITE = 4'd0;
  localparam logic [AXI_ID_BITS-1:0] ID_DATA_WRITE = 4'd1;
  localparam int B_LATENCY = 8;
  localparam int B_SPREAD = 24;  // extra write response latency drawn per burst when reordering
  localparam int MAX_WRITE_ERRORS = 16;
  localparam int WINDOW_BYTES = 512;

  // ENGINE PORT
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

`ifdef GV_NETLIST
  // The netlist of the layout build has its parameters bound.
  gv_ntt_f64 dut (
`else
  gv_ntt #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) dut (
`endif
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (3'b000),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (3'b000),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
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
      .irq_o           (irq_o)
  );

  // READ SIDE
  // The memory model takes a descriptor read as two beats on ID 0, as the MSM fetches it. The
  // engine's four-beat descriptor read is therefore passed on array ID 1 or 2, whichever has no
  // burst open, because a read that outlived a timed-out drain may still hold one of them. Each
  // array ID keeps the engine's own IDs of its bursts in order, to put RID back.
  logic [AXI_ID_BITS-1:0] mem_arid, mem_rid, desc_lane;
  logic [AXI_ID_BITS-1:0] lane_head[3];
  logic [AXI_ID_BITS-1:0] lane_ids[3][$];
  logic [2:0] lane_open;

  assign desc_lane = (lane_open[1] && !lane_open[2]) ? 4'd2 : 4'd1;
  assign mem_arid = (m_arid == ID_DESC_READ) ? desc_lane : m_arid;
  assign m_rid = (mem_rid == 4'd1 || mem_rid == 4'd2) ? lane_head[mem_rid] : mem_rid;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < 3; lane++) begin
        lane_ids[lane].delete();
        lane_head[lane] <= 4'(lane);
      end
      lane_open <= '0;
    end else begin
      if (m_rvalid && m_rready && m_rlast && (mem_rid == 4'd1 || mem_rid == 4'd2) &&
          lane_ids[mem_rid].size() > 0)
        void'(lane_ids[mem_rid].pop_front());
      if (m_arvalid && m_arready && (mem_arid == 4'd1 || mem_arid == 4'd2))
        lane_ids[mem_arid].push_back(m_arid);
      for (int lane = 1; lane < 3; lane++) begin
        lane_head[lane] <= lane_ids[lane].size() > 0 ? lane_ids[lane][0] : 4'(lane);
        lane_open[lane] <= lane_ids[lane].size() > 0;
      end
      lane_open[0] <= 1'b0;
    end
  end

  // The write side of the memory model is left idle, because it takes only the MSM's record
  // writes. The engine's writes are served below and stored through write_beat().
  logic unused_awready, unused_wready, unused_bvalid;
  logic [AXI_ID_BITS-1:0] unused_bid;
  logic [1:0] unused_bresp;

  tb_axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awvalid_i(1'b0),
      .awready_o(unused_awready),
      .awid_i   ('0),
      .awaddr_i ('0),
      .awlen_i  ('0),
      .awsize_i (3'd5),
      .awburst_i(2'b01),
      .awcache_i(4'b0011),
      .awprot_i (3'b000),
      .wvalid_i (1'b0),
      .wready_o (unused_wready),
      .wdata_i  ('0),
      .wstrb_i  ('1),
      .wlast_i  (1'b0),
      .bvalid_o (unused_bvalid),
      .bready_i (1'b1),
      .bid_o    (unused_bid),
      .bresp_o  (unused_bresp),
      .arvalid_i(m_arvalid),
      .arready_o(m_arready),
      .arid_i   (mem_arid),
      .araddr_i (m_araddr),
      .arlen_i  (m_arlen),
      .arsize_i (m_arsize),
      .arburst_i(m_arburst),
      .arcache_i(m_arcache),
      .arprot_i (m_arprot),
      .rvalid_o (m_rvalid),
      .rready_i (m_rready),
      .rid_o    (mem_rid),
      .rdata_o  (m_rdata),
      .rresp_o  (m_rresp),
      .rlast_o  (m_rlast)
  );

  // WRITE SIDE
  typedef struct {
    logic [AXI_ID_BITS-1:0] id;
    longint unsigned        addr;
    int unsigned            len;
    int unsigned            beat;
    logic [1:0]             resp;
    longint unsigned        due;
  } write_t;

  write_t writes[$];  // address accepted, data not complete
  write_t responses[$];  // data complete, response not yet taken
  longint unsigned werr_lo[MAX_WRITE_ERRORS];
  longint unsigned werr_hi[MAX_WRITE_ERRORS];
  logic [1:0] werr_resp[MAX_WRITE_ERRORS];
  int werr_count = 0;
  longint unsigned hold_addr[MAX_WRITE_ERRORS];
  longint unsigned hold_cycles[MAX_WRITE_ERRORS];
  int hold_count = 0;
  longint unsigned aw_hold_addr[MAX_WRITE_ERRORS];
  longint unsigned aw_hold_cycles[MAX_WRITE_ERRORS];
  bit aw_hold_is_w[MAX_WRITE_ERRORS];  // hold WREADY of the burst rather than its AWREADY
  int aw_hold_count = 0;
  bit aw_hold_on = 1'b0;  // the AW at aw_hold_at is not taken
  logic [AXI_ADDR_BITS-1:0] aw_hold_at = '0;
  longint unsigned aw_hold_until = 0;  // zero until the held AW is first valid
  longint unsigned w_hold_until = 0;  // zero until the held burst heads the data queue
  int b_pick = 0;
  int unsigned responses_passed = 0;  // write responses given ahead of an older burst
  logic aw_go;
  logic aw_block = 1'b0;  // aw_hold_on as seen by AWREADY, changed after the clock edge
  int protocol_errors = 0;
  longint unsigned cycle = 0;

  function automatic void add_write_error(input longint unsigned lo, input longint unsigned hi,
                                          input logic [1:0] resp);
    if (werr_count >= MAX_WRITE_ERRORS) $fatal(1, "memory: more than %0d write error ranges",
                                               MAX_WRITE_ERRORS);
    werr_lo[werr_count]   = lo;
    werr_hi[werr_count]   = hi;
    werr_resp[werr_count] = resp;
    werr_count++;
  endfunction

  // The response of the next write burst at ADDR comes CYCLES later than usual, and the later
  // bursts of its ID wait behind it.
  function automatic void add_write_hold(input longint unsigned addr, input longint unsigned cycles);
    if (hold_count >= MAX_WRITE_ERRORS) $fatal(1, "memory: more than %0d held write responses",
                                               MAX_WRITE_ERRORS);
    hold_addr[hold_count]   = addr;
    hold_cycles[hold_count] = cycles;
    hold_count++;
  endfunction

  // The next AW at ADDR (W_CHANNEL 0), or the data of the next burst at ADDR (W_CHANNEL 1), is
  // not taken for CYCLES cycles.
  function automatic void add_address_hold(input longint unsigned addr,
                                           input longint unsigned cycles, input bit w_channel);
    if (aw_hold_count >= MAX_WRITE_ERRORS) $fatal(1, "memory: more than %0d write channel holds",
                                                  MAX_WRITE_ERRORS);
    aw_hold_addr[aw_hold_count]   = addr;
    aw_hold_cycles[aw_hold_count] = cycles;
    aw_hold_is_w[aw_hold_count]   = w_channel;
    aw_hold_count++;
  endfunction

  function automatic int find_address_hold(input longint unsigned addr, input bit w_channel);
    for (int i = 0; i < aw_hold_count; i++)
      if (aw_hold_addr[i] == addr && aw_hold_is_w[i] == w_channel && aw_hold_cycles[i] != 0)
        return i;
    return -1;
  endfunction

  function automatic bit w_held();
    int index;
    if (writes.size() == 0) return 1'b0;
    if (w_hold_until != 0) begin
      if (cycle < w_hold_until) return 1'b1;
      w_hold_until = 0;
      return 1'b0;
    end
    index = find_address_hold(writes[0].addr, 1'b1);
    if (index < 0 || writes[0].beat != 0) return 1'b0;
    w_hold_until = cycle + aw_hold_cycles[index];
    $display("NOTE memory holds the write data at %h for %0d cycles", writes[0].addr,
             aw_hold_cycles[index]);
    aw_hold_cycles[index] = 0;
    return 1'b1;
  endfunction

  function automatic void arm_aw_hold();
    for (int i = 0; i < aw_hold_count; i++)
      if (!aw_hold_is_w[i] && aw_hold_cycles[i] != 0) begin
        aw_hold_on    = 1'b1;
        aw_hold_at    = aw_hold_addr[i];
        aw_hold_until = 0;
        return;
      end
  endfunction

  function automatic longint unsigned write_latency();
    return u_mem.reorder ? B_LATENCY + $urandom % B_SPREAD : B_LATENCY;
  endfunction

  // A burst whose response is due and that is the oldest of its ID, drawn at random across IDs
  // when reordering, or -1.
  function automatic int pick_response();
    int pick = -1;
    int ready_count = 0;
    bit [15:0] seen = '0;
    foreach (responses[i]) begin
      if (seen[responses[i].id]) continue;
      seen[responses[i].id] = 1'b1;
      if (responses[i].due > cycle) continue;
      ready_count++;
      if (pick < 0 || (u_mem.reorder && ($urandom % ready_count) == 0)) pick = i;
    end
    return pick;
  endfunction

  function automatic longint unsigned take_write_hold(input longint unsigned addr);
    for (int i = 0; i < hold_count; i++)
      if (hold_addr[i] == addr && hold_cycles[i] != 0) begin
        automatic longint unsigned cycles = hold_cycles[i];
        hold_cycles[i] = 0;
        $display("NOTE memory holds the write response at %h for %0d more cycles", addr, cycles);
        return cycles;
      end
    return 0;
  endfunction

  function automatic void remove_write_errors(input longint unsigned lo, input longint unsigned hi);
    for (int i = 0; i < werr_count; i++) if (werr_lo[i] < hi && lo < werr_hi[i]) werr_hi[i] = werr_lo[i];
  endfunction

  function automatic logic [1:0] write_resp_at(input longint unsigned addr);
    for (int i = 0; i < werr_count; i++) if (addr >= werr_lo[i] && addr < werr_hi[i]) return werr_resp[i];
    return RESP_OKAY;
  endfunction

  function automatic void protocol_error(input string msg);
    protocol_errors++;
    $error("memory: %s", msg);
  endfunction

  // A read that overlaps a write burst whose response has not been given would see memory
  // that AXI does not order, so the engine must never issue one.
  function automatic void check_read_order(input longint unsigned addr, input int unsigned len);
    longint unsigned last = addr + (len + 1) * BEAT_BYTES;
    foreach (writes[i])
      if (addr < writes[i].addr + (writes[i].len + 1) * BEAT_BYTES && writes[i].addr < last)
        protocol_error($sformatf("read at %h before the write response of the burst at %h", addr,
                                 writes[i].addr));
    foreach (responses[i])
      if (addr < responses[i].addr + (responses[i].len + 1) * BEAT_BYTES && responses[i].addr < last)
        protocol_error($sformatf("read at %h before the write response of the burst at %h", addr,
                                 responses[i].addr));
  endfunction

  function automatic bit go();
    return ($urandom % 100) >= u_mem.stall_percent;
  endfunction

  assign m_awready = aw_go && !(aw_block && m_awaddr == aw_hold_at);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes.delete();
      responses.delete();
      w_hold_until = 0;
      aw_go <= 1'b0;
      m_wready  <= 1'b0;
      m_bvalid  <= 1'b0;
      m_bid     <= '0;
      m_bresp   <= '0;
    end else begin
      cycle++;

      // READ REQUESTS
      if (m_arvalid && m_arready) begin
        check_read_order(m_araddr, m_arlen);
        if (m_araddr / WINDOW_BYTES != (m_araddr + m_arlen * BEAT_BYTES) / WINDOW_BYTES)
          protocol_error($sformatf("read at %h of %0d beats crosses 512 bytes", m_araddr,
                                   m_arlen + 1));
        if (m_arid == ID_DESC_READ && m_arlen != 3)
          protocol_error($sformatf("descriptor read of %0d beats", m_arlen + 1));
      end

      // WRITE ADDRESS
      if (!aw_hold_on) arm_aw_hold();
      if (aw_hold_on && m_awvalid && !m_awready && m_awaddr == aw_hold_at) begin
        automatic int index = find_address_hold(aw_hold_at, 1'b0);
        if (aw_hold_until == 0) begin
          aw_hold_until = cycle + aw_hold_cycles[index];
          $display("NOTE memory holds the AW at %h for %0d cycles", aw_hold_at,
                   aw_hold_cycles[index]);
        end
        if (cycle + 1 >= aw_hold_until) begin
          aw_hold_cycles[index] = 0;
          aw_hold_on = 1'b0;
        end
      end
      if (m_awvalid && m_awready) begin
        automatic write_t burst;
        if (m_awsize != 3'd5) protocol_error($sformatf("AWSIZE %0d", m_awsize));
        if (m_awburst != 2'b01) protocol_error("AWBURST is not INCR");
        if (m_awaddr[4:0] != 0) protocol_error($sformatf("unaligned write at %h", m_awaddr));
        if (m_awlen > BURST_BEATS - 1) protocol_error($sformatf("write of %0d beats", m_awlen + 1));
        if (m_awaddr / WINDOW_BYTES != (m_awaddr + m_awlen * BEAT_BYTES) / WINDOW_BYTES)
          protocol_error($sformatf("write at %h of %0d beats crosses 512 bytes", m_awaddr,
                                   m_awlen + 1));
        if (m_awid == ID_RECORD_WRITE && (m_awlen != 3 || m_awaddr[6:0] != 0))
          protocol_error($sformatf("record write at %h of %0d beats", m_awaddr, m_awlen + 1));
        if (m_awid != ID_RECORD_WRITE && m_awid != ID_DATA_WRITE)
          protocol_error($sformatf("write on ID %0d", m_awid));
        burst.id   = m_awid;
        burst.addr = m_awaddr;
        burst.len  = m_awlen;
        burst.beat = 0;
        burst.resp = RESP_OKAY;
        burst.due  = 0;
        writes.push_back(burst);
      end
      aw_go <= go();
      aw_block <= aw_hold_on;

      // WRITE DATA
      if (m_wvalid && !m_awvalid && writes.size() == 0)
        protocol_error("WVALID raised before the AWVALID of its burst");
      if (m_wvalid && m_wready) begin
        if (writes.size() == 0) begin
          protocol_error("write data without an accepted address");
        end else begin
          automatic longint unsigned addr = writes[0].addr + writes[0].beat * BEAT_BYTES;
          if (m_wstrb != '1) protocol_error($sformatf("partial strobe %h", m_wstrb));
          if (m_wlast != (writes[0].beat == writes[0].len))
            protocol_error($sformatf("WLAST %0d on beat %0d of %0d", m_wlast, writes[0].beat,
                                     writes[0].len + 1));
          if (!write_resp_at(addr)[1]) u_mem.write_beat(addr, m_wdata);
          if (write_resp_at(addr) != RESP_OKAY) writes[0].resp = write_resp_at(addr);
          writes[0].beat++;
          if (writes[0].beat > writes[0].len) begin
            writes[0].due = cycle + write_latency() + take_write_hold(writes[0].addr);
            responses.push_back(writes[0]);
            void'(writes.pop_front());
          end
        end
      end
      begin
        automatic bit held = w_held();
        m_wready <= u_mem.write_go() && (writes.size() > 0) && !held;
      end

      // WRITE RESPONSE
      if (m_bvalid && m_bready) begin
        if (b_pick != 0) responses_passed++;
        responses.delete(b_pick);
        m_bvalid <= 1'b0;
      end else if (!m_bvalid) begin
        automatic int pick = pick_response();
        if (pick >= 0 && u_mem.write_go()) begin
          b_pick = pick;
          m_bvalid <= 1'b1;
          m_bid    <= responses[pick].id;
          m_bresp  <= responses[pick].resp;
        end
      end
    end
  end

  final $display("NOTE memory gave %0d write responses ahead of an older burst of another ID",
                 responses_passed);

endmodule
