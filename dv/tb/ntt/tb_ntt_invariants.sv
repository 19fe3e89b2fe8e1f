// Pass ordering invariants of the NTT engine, checked at its AXI master port.
module tb_ntt_invariants
  import gv_pkg::*;
  import gv_ntt_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     pass_start_i,   // the ports do not show where a pass begins
    input logic                     awvalid_i,
    input logic                     awready_i,
    input logic [  AXI_ID_BITS-1:0] awid_i,
    input logic [AXI_ADDR_BITS-1:0] awaddr_i,
    input logic [ AXI_LEN_BITS-1:0] awlen_i,
    input logic                     bvalid_i,
    input logic                     bready_i,
    input logic [  AXI_ID_BITS-1:0] bid_i,
    input logic                     arvalid_i,
    input logic                     arready_i,
    input logic [  AXI_ID_BITS-1:0] arid_i,
    input logic [AXI_ADDR_BITS-1:0] araddr_i,
    input logic [ AXI_LEN_BITS-1:0] arlen_i,
    input logic                     rvalid_i,
    input logic                     rready_i,
    input logic [  AXI_ID_BITS-1:0] rid_i,
    input logic [AXI_DATA_BITS-1:0] rdata_i,
    input logic                     rlast_i
);

  localparam int IDS = 1 << AXI_ID_BITS;
  localparam int SPAN_BITS = AXI_ADDR_BITS + 1;
  localparam int ARRAYS = 3;  // src, dst, scratch

  typedef logic [SPAN_BITS-1:0] span_t;

  typedef struct {
    span_t first;
    span_t last;  // past the end
  } range_t;

  typedef enum int {
    NO_ARRAY = -1,
    SRC = 0,
    DST = 1,
    SCRATCH = 2
  } array_e;

  function automatic range_t burst_range(input logic [AXI_ADDR_BITS-1:0] addr,
                                         input logic [AXI_LEN_BITS-1:0] len);
    range_t range;
    range.first = span_t'(addr);
    range.last = span_t'(addr) + (span_t'(len) + 1) * BEAT_BYTES;
    return range;
  endfunction

  function automatic logic meets(input range_t a, input range_t b);
    return (a.first < b.last) && (b.first < a.last);
  endfunction

  logic aw_fire, b_fire, ar_fire, r_fire;

  assign aw_fire = awvalid_i && awready_i;
  assign b_fire = bvalid_i && bready_i;
  assign ar_fire = arvalid_i && arready_i;
  assign r_fire = rvalid_i && rready_i;

  // WRITES WITHOUT THEIR RESPONSE
  // Responses of one ID come in the order of its bursts. A response to a
  // burst from before a reset finds no entry and is dropped.
  range_t open_writes[IDS][$];

  function automatic int open_count();
    int count = 0;
    for (int id = 0; id < IDS; id++) count += open_writes[id].size();
    return count;
  endfunction

  function automatic logic read_meets_open_write(input range_t read);
    for (int id = 0; id < IDS; id++)
      for (int i = 0; i < open_writes[id].size(); i++) if (meets(read, open_writes[id][i])) return 1'b1;
    return 1'b0;
  endfunction

  // JOB ARRAYS
  // The first beat of every descriptor read carries src, dst, scratch,
  // log_size and the batch, and each array is B * 2^n elements long.
  range_t arrays[ARRAYS];
  logic desc_first;

  function automatic array_e array_of(input range_t range);
    for (int a = 0; a < ARRAYS; a++) if (meets(range, arrays[a])) return array_e'(a);
    return NO_ARRAY;
  endfunction

  // ARRAYS OF THE RUNNING PASS
  // A pass takes its read array from its first data read and its write
  // array from its first write burst.
  logic data_read, data_write;
  range_t ar_range, aw_range;
  array_e read_array, write_array;

  assign data_read = ar_fire && arid_i inside {NTT_ID_DATA_EVEN, NTT_ID_DATA_ODD};
  assign data_write = aw_fire && awid_i == NTT_ID_STORE;
  assign ar_range = burst_range(araddr_i, arlen_i);
  assign aw_range = burst_range(awaddr_i, awlen_i);

  // CHECK FLAGS
  // Each flag is worked out at the clock edge from the state before that
  // edge, and the assertions below read it one cycle later.
  logic barrier_broken_q, start_open_q, read_outside_q, write_outside_q;
  logic write_into_read_q, read_from_write_q, reads_two_q, writes_two_q;
  logic [AXI_ADDR_BITS-1:0] ar_addr_q, aw_addr_q;
  int start_count_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < IDS; id++) open_writes[id].delete();
      desc_first = 1'b1;
      for (int a = 0; a < ARRAYS; a++) arrays[a] = '{first: '0, last: '0};
      read_array = NO_ARRAY;
      write_array = NO_ARRAY;
      barrier_broken_q <= 1'b0;
      start_open_q <= 1'b0;
      read_outside_q <= 1'b0;
      write_outside_q <= 1'b0;
      write_into_read_q <= 1'b0;
      read_from_write_q <= 1'b0;
      reads_two_q <= 1'b0;
      writes_two_q <= 1'b0;
      start_count_q <= 0;
    end else begin
      array_e ar_array, aw_array;
      ar_array = array_of(ar_range);
      aw_array = array_of(aw_range);
      if (ar_fire) ar_addr_q <= araddr_i;
      if (aw_fire) aw_addr_q <= awaddr_i;
      start_count_q <= open_count();

      barrier_broken_q <= ar_fire && read_meets_open_write(ar_range);
      start_open_q <= pass_start_i && open_count() != 0;
      read_outside_q <= data_read && ar_array == NO_ARRAY;
      write_outside_q <= data_write && !(aw_array inside {DST, SCRATCH});
      write_into_read_q <= data_write && read_array != NO_ARRAY && aw_array == read_array;
      read_from_write_q <= data_read && write_array != NO_ARRAY && ar_array == write_array;
      reads_two_q <= data_read && read_array != NO_ARRAY && ar_array != read_array;
      writes_two_q <= data_write && write_array != NO_ARRAY && aw_array != write_array;

      if (pass_start_i) begin
        read_array = NO_ARRAY;
        write_array = NO_ARRAY;
      end else begin
        if (data_read && read_array == NO_ARRAY) read_array = ar_array;
        if (data_write && write_array == NO_ARRAY) write_array = aw_array;
      end

      if (b_fire && open_writes[bid_i].size() != 0) void'(open_writes[bid_i].pop_front());
      if (aw_fire) open_writes[awid_i].push_back(aw_range);

      if (r_fire && rid_i == NTT_ID_DESC) begin
        if (desc_first) begin
          span_t length;
          length = span_t'(rdata_i[255:224]) << (int'(rdata_i[199:192]) + $clog2(BEAT_BYTES));
          for (int a = 0; a < ARRAYS; a++)
            arrays[a] = '{first: span_t'(rdata_i[a*64+:64]), last: span_t'(rdata_i[a*64+:64]) + length};
        end
        desc_first = rlast_i;
      end
    end
  end

  // CHECKS
  inv_write_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !barrier_broken_q)
  else $error("read %h meets a write without its response", $sampled(ar_addr_q));

  inv_pass_after_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_open_q)
  else $error("pass starts with %0d writes without their response", $sampled(start_count_q));

  inv_data_read_in_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_outside_q)
  else $error("data read %h outside the job's arrays", $sampled(ar_addr_q));

  inv_write_in_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_outside_q)
  else $error("write %h outside dst and scratch", $sampled(aw_addr_q));

  inv_no_write_into_read_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_into_read_q)
  else $error("write %h into the array that the pass reads", $sampled(aw_addr_q));

  inv_no_read_from_write_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_from_write_q)
  else $error("read %h from the array that the pass writes", $sampled(ar_addr_q));

  inv_pass_reads_one_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !reads_two_q)
  else $error("read %h outside the array of the pass", $sampled(ar_addr_q));

  inv_pass_writes_one_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !writes_two_q)
  else $error("write %h outside the array of the pass", $sampled(aw_addr_q));

endmodule

bind gv_ntt tb_ntt_invariants u_invariants (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pass_start_i(pass_start),
    .awvalid_i   (m_axi_awvalid_o),
    .awready_i   (m_axi_awready_i),
    .awid_i      (m_axi_awid_o),
    .awaddr_i    (m_axi_awaddr_o),
    .awlen_i     (m_axi_awlen_o),
    .bvalid_i    (m_axi_bvalid_i),
    .bready_i    (m_axi_bready_o),
    .bid_i       (m_axi_bid_i),
    .arvalid_i   (m_axi_arvalid_o),
    .arready_i   (m_axi_arready_i),
    .arid_i      (m_axi_arid_o),
    .araddr_i    (m_axi_araddr_o),
    .arlen_i     (m_axi_arlen_o),
    .rvalid_i    (m_axi_rvalid_i),
    .rready_i    (m_axi_rready_o),
    .rid_i       (m_axi_rid_i),
    .rdata_i     (m_axi_rdata_i),
    .rlast_i     (m_axi_rlast_i)
);
