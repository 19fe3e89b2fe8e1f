// AXI4 write master for one burst at a time from a held buffer.
module gv_axi_wr
  import gv_pkg::*;
#(
    parameter int BEATS = RECORD_BEATS,
    localparam int BEAT_BITS = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // BURST REQUEST
    input  logic                                req_valid_i,
    output logic                                req_ready_o,
    input  logic      [      AXI_ADDR_BITS-1:0] req_addr_i,
    input  logic      [BEATS*AXI_DATA_BITS-1:0] req_data_i,   // held until done_o
    output logic                                done_o,
    output axi_resp_e                           done_resp_o,

    // AXI4 WRITE CHANNELS
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    output logic [  AXI_ID_BITS-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_BITS-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_BITS-1:0] m_axi_awlen_o,
    output logic [              2:0] m_axi_awsize_o,
    output logic [              1:0] m_axi_awburst_o,
    output logic [              3:0] m_axi_awcache_o,
    output logic [              2:0] m_axi_awprot_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    input  logic [  AXI_ID_BITS-1:0] m_axi_bid_i,
    input  logic [              1:0] m_axi_bresp_i
);

  `include "gv_assert.svh"

  // BURST STATE
  logic active_q, busy_q;
  logic awvalid_q, wvalid_q, wlast_q;
  logic [BEAT_BITS-1:0] beat_q;
  logic [AXI_ADDR_BITS-1:0] awaddr_q;
  logic [AXI_DATA_BITS-1:0] wdata_q;
  logic done_q;
  axi_resp_e done_resp_q;
  logic req_take, aw_fire, w_fire, b_fire;
  logic [BEAT_BITS-1:0] beat_next;

  assign req_ready_o = active_q && !busy_q;
  assign req_take = req_valid_i && req_ready_o;
  assign aw_fire = awvalid_q && m_axi_awready_i;
  assign w_fire = wvalid_q && m_axi_wready_i;
  assign b_fire = m_axi_bvalid_i && active_q;
  assign beat_next = beat_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      busy_q <= 1'b0;
      awvalid_q <= 1'b0;
      wvalid_q <= 1'b0;
      wlast_q <= 1'b0;
      beat_q <= '0;
      done_q <= 1'b0;
      done_resp_q <= RESP_OKAY;
    end else begin
      active_q <= 1'b1;
      done_q   <= 1'b0;

      if (req_take) begin
        busy_q <= 1'b1;
        awvalid_q <= 1'b1;
        wvalid_q <= 1'b1;
        wlast_q <= (BEATS == 1);
        beat_q <= '0;
      end

      if (aw_fire) awvalid_q <= 1'b0;

      if (w_fire) begin
        if (wlast_q) begin
          wvalid_q <= 1'b0;
        end else begin
          beat_q  <= beat_next;
          wlast_q <= (beat_next == BEAT_BITS'(BEATS - 1));
        end
      end

      if (b_fire) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
        done_resp_q <= axi_resp_e'(m_axi_bresp_i);
      end
    end
  end

  // BEAT DATA
  always_ff @(posedge clk_i) begin
    if (req_take) begin
      awaddr_q <= req_addr_i;
      wdata_q  <= req_data_i[0+:AXI_DATA_BITS];
    end else if (w_fire && !wlast_q) begin
      wdata_q <= req_data_i[beat_next*AXI_DATA_BITS+:AXI_DATA_BITS];
    end
  end

  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awid_o = ID_RECORD;
  assign m_axi_awaddr_o = awaddr_q;
  assign m_axi_awlen_o = AXI_LEN_BITS'(BEATS - 1);
  assign m_axi_awsize_o = 3'd5;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_wvalid_o = wvalid_q;
  assign m_axi_wdata_o = wdata_q;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = wlast_q;
  assign m_axi_bready_o = active_q;

  assign done_o = done_q;
  assign done_resp_o = done_resp_q;

  // UNUSED INPUTS
  logic unused_bid;
  assign unused_bid = ^m_axi_bid_i;

  // ASSERTIONS

  `GV_ASSERT_HANDSHAKE(aw_channel, m_axi_awvalid_o, m_axi_awready_i, m_axi_awaddr_o)
  `GV_ASSERT_HANDSHAKE(w_channel, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `GV_ASSERT_HANDSHAKE(burst_req, req_valid_i, req_ready_o, req_addr_i)
  `GV_ASSERT(data_held, busy_q |-> $stable(req_data_i))
  `GV_ASSERT(b_expected, m_axi_bvalid_i |-> (busy_q && !awvalid_q && !wvalid_q))
  `GV_ASSERT(b_id, m_axi_bvalid_i |-> (m_axi_bid_i == ID_RECORD))

endmodule
