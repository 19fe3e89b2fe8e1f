// AXI4 read master shared by the descriptor fetch and ingest.
module gv_axi_rd
  import gv_pkg::*;
#(
    parameter  int MAX_OUTSTANDING  = 64,
    localparam int OUTSTANDING_BITS = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // DESCRIPTOR READS
    input  logic    desc_req_valid_i,
    output logic    desc_req_ready_o,
    input  rd_req_t desc_req_i,
    output logic    desc_beat_valid_o,

    // INGEST READS
    input  logic                           ing_block_i,
    input  logic                           ing_req_valid_i,
    output logic                           ing_req_ready_o,
    input  rd_req_t                        ing_req_i,
    output logic                           ing_beat_valid_o,
    output logic    [OUTSTANDING_BITS-1:0] ing_outstanding_o,

    output rd_beat_t beat_o,  // shared by both streams

    // AXI4 READ CHANNELS
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    output logic [  AXI_ID_BITS-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_BITS-1:0] m_axi_arlen_o,
    output logic [              2:0] m_axi_arsize_o,
    output logic [              1:0] m_axi_arburst_o,
    output logic [              3:0] m_axi_arcache_o,
    output logic [              2:0] m_axi_arprot_o,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata_i,
    input  logic [              1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i
);

  `include "gv_assert.svh"

  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int REQ_BITS = $bits(rd_req_t);

  // ADDRESS QUEUE
  // The queue keeps every AR output on a flop, so no path runs from
  // m_axi_arready_i back to the requesters.
  logic queue_in_valid, queue_in_ready;
  rd_req_t queue_in, queue_out;
  logic [QUEUE_COUNT_BITS-1:0] queue_count;
  logic [OUTSTANDING_BITS-1:0] outstanding_q;
  logic ing_room, ing_take, ing_last;

  assign ing_room = (outstanding_q < OUTSTANDING_BITS'(MAX_OUTSTANDING));
  assign desc_req_ready_o = queue_in_ready;
  assign ing_req_ready_o = queue_in_ready && !desc_req_valid_i && !ing_block_i && ing_room;
  assign ing_take = ing_req_valid_i && ing_req_ready_o;

  assign queue_in_valid = desc_req_valid_i || ing_take;
  assign queue_in = desc_req_valid_i ? desc_req_i : ing_req_i;

  gv_fifo #(
      .WIDTH(REQ_BITS),
      .DEPTH(QUEUE_DEPTH)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_in_valid),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  // ID and length are held at zero while ARVALID is low, because the queue's
  // storage is not reset and these are control fields of the port.
  assign m_axi_arid_o = m_axi_arvalid_o ? queue_out.id : '0;
  assign m_axi_araddr_o = queue_out.addr;
  assign m_axi_arlen_o = m_axi_arvalid_o ? queue_out.len : '0;
  assign m_axi_arsize_o = 3'd5;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o = 3'b000;

  // OUTSTANDING INGEST BURSTS
  // Counted from acceptance into the queue, so a request still waiting for
  // ARREADY is part of the drain.
  logic ready_q;
  logic r_fire;

  assign m_axi_rready_o = ready_q;
  assign r_fire = m_axi_rvalid_i && ready_q;
  assign ing_last = r_fire && m_axi_rlast_i && (m_axi_rid_i != ID_DESC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      ready_q <= 1'b1;
      if (ing_take && !ing_last) outstanding_q <= outstanding_q + 1'b1;
      else if (ing_last && !ing_take) outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign ing_outstanding_o = outstanding_q;

  // RESPONSE ROUTING
  logic desc_beat_q, ing_beat_q;
  rd_beat_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_q <= 1'b0;
      ing_beat_q  <= 1'b0;
    end else begin
      desc_beat_q <= r_fire && (m_axi_rid_i == ID_DESC);
      ing_beat_q  <= r_fire && (m_axi_rid_i != ID_DESC);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      beat_q.id   <= m_axi_rid_i;
      beat_q.data <= m_axi_rdata_i;
      beat_q.resp <= axi_resp_e'(m_axi_rresp_i);
      beat_q.last <= m_axi_rlast_i;
    end
  end

  assign desc_beat_valid_o = desc_beat_q;
  assign ing_beat_valid_o = ing_beat_q;
  assign beat_o = beat_q;

  // UNUSED OUTPUTS
  logic unused_queue_count;
  assign unused_queue_count = ^queue_count;

  // ASSERTIONS

  `GV_ASSERT_HANDSHAKE(ar_channel, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                      m_axi_arlen_o})
  `GV_ASSERT(ing_req_id, ing_req_valid_i |-> (ing_req_i.id inside {ID_SCALAR, ID_POINT}))
  `GV_ASSERT(desc_req_id, desc_req_valid_i |-> (desc_req_i.id == ID_DESC))
  `GV_ASSERT(no_read_while_blocked, ing_block_i |-> !ing_take)
  `GV_ASSERT(r_id_known, m_axi_rvalid_i |-> (m_axi_rid_i inside {ID_DESC, ID_SCALAR, ID_POINT}))
  `GV_ASSERT(no_orphan_beat, ing_last |-> (outstanding_q != '0))
  `GV_ASSERT(outstanding_range, outstanding_q <= OUTSTANDING_BITS'(MAX_OUTSTANDING))
  `GV_ASSERT_KNOWN(r_valid_known, m_axi_rvalid_i)

endmodule
