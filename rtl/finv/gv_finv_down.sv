// Root fix-up, inverse tree down to the lanes, and the back pass along each lane.
module gv_finv_down
  import gv_pkg::*;
  import gv_finv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BATCH_MAX = 256,
    parameter int LANES = 40,
    parameter int OUT_DEPTH = 16,
    parameter logic [FIELD_BITS-1:0] MONT_ONE = '0,
    parameter logic [FIELD_BITS-1:0] MONT_R3 = '0,
    localparam int LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int OUT_COUNT_BITS = $clog2(OUT_DEPTH + 1),
    localparam int DEN_ADDR_BITS = (BATCH_MAX > 1) ? $clog2(BATCH_MAX) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic                       start_i,
    input  logic [  BATCH_ID_BITS-1:0] ctx_i,
    input  logic [SLOT_COUNT_BITS-1:0] count_i,
    input  logic [      LANE_BITS-1:0] count_lane_i,  // count mod LANES
    output logic [  BATCH_ID_BITS-1:0] ctx_o,
    output logic                       busy_o,
    output logic                       done_o,

    // Context RAMs
    output logic                                     pre_re_o,
    output logic [TAG_ADDR_BITS-1:0]                 pre_raddr_o,
    input  logic [    BATCH_CTX-1:0][FIELD_BITS-1:0] pre_rdata_i,
    output logic                                     den_re_o,
    output logic [DEN_ADDR_BITS-1:0]                 den_raddr_o,
    input  logic [    BATCH_CTX-1:0][FIELD_BITS-1:0] den_rdata_i,

    // Queued products
    output logic                          cand_valid_o,
    input  logic                          cand_pop_i,
    output logic      [   FIELD_BITS-1:0] cand_a_o,
    output logic      [   FIELD_BITS-1:0] cand_b_o,
    output logic      [FMUL_TAG_BITS-1:0] cand_tag_o,
    input  logic                          res_valid_i,
    input  tag_kind_e                     res_kind_i,
    input  logic      [ TAG_POS_BITS-1:0] res_pos_i,

    // Inverse queue room
    input logic [OUT_COUNT_BITS-1:0] out_count_i,
    input logic                      out_push_i
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int LANE_ROWS = 1 << LANE_BITS;
  localparam logic [TAG_ADDR_BITS-1:0] TREE_BASE = TAG_ADDR_BITS'(tree_base(BATCH_MAX, LANES));
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_WIDTH = 2 * FE + FMUL_TAG_BITS;
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [2:0] {
    DN_IDLE,
    DN_FIX,
    DN_NODE,
    DN_LEAVES,
    DN_BACK,
    DN_WAIT
  } down_state_e;

  down_state_e state_q;
  logic [1:0] phase_q;
  logic [BATCH_ID_BITS-1:0] ctx_q;
  logic [SLOT_COUNT_BITS-1:0] count_q;
  logic [TAG_POS_BITS-1:0] node_q, leaves_q, leaves_done_q;
  logic [TAG_ADDR_BITS-1:0] base_q;
  logic [SLOT_BITS-1:0] slot_q;
  logic [LANE_BITS-1:0] lane_q;
  logic [LANES-1:0] node_ready_q;
  logic [LANES-1:0] lane_busy_q;
  logic [QUEUE_COUNT_BITS-1:0] reserved_q;
  logic [OUT_COUNT_BITS-1:0] inv_reserved_q;

  // Operand fetch, one RAM read per cycle. The descriptor says what to do
  // with the data when it arrives in the next cycle.
  logic desc_cap_q, desc_push_q;
  a_source_e desc_a_q;
  b_source_e desc_b_q;
  back_tag_t desc_tag_q;
  logic [FE-1:0] shared_q;

  logic fetch_cap, fetch_push;
  a_source_e                         fetch_a;
  b_source_e                         fetch_b;
  back_tag_t                         fetch_tag;

  logic                              pop;
  logic                              slot_inner;  // slot has a lane predecessor

  // Indexed reads go through views with an entry for every code of the
  // index, so that none passes the end. The padding reads zero.
  logic      [LANE_ROWS-1:0]         node_ready_view;
  logic      [LANE_ROWS-1:0]         lane_busy_view;
  logic      [ CTX_ROWS-1:0][FE-1:0] pre_view;
  logic      [ CTX_ROWS-1:0][FE-1:0] den_view;
  logic      [       FE-1:0]         pre_rdata;
  logic      [       FE-1:0]         den_rdata;

  always_comb begin
    node_ready_view = '0;
    lane_busy_view = '0;
    pre_view = '0;
    den_view = '0;
    node_ready_view[LANES-1:0] = node_ready_q;
    lane_busy_view[LANES-1:0] = lane_busy_q;
    pre_view[BATCH_CTX-1:0] = pre_rdata_i;
    den_view[BATCH_CTX-1:0] = den_rdata_i;
  end

  assign pre_rdata = pre_view[ctx_q];
  assign den_rdata = den_view[ctx_q];
  logic [TAG_POS_BITS-1:0] left, right;
  logic fix_go, node_go, slot_go;
  logic inv_room;

  assign pop = cand_valid_o && cand_pop_i;
  assign left = {node_q[TAG_POS_BITS-2:0], 1'b0};
  assign right = {node_q[TAG_POS_BITS-2:0], 1'b1};
  assign slot_inner = (SLOT_COUNT_BITS'(slot_q) >= SLOT_COUNT_BITS'(LANES));
  assign inv_room = (32'(out_count_i) + 32'(inv_reserved_q)) < OUT_DEPTH;

  assign fix_go = (state_q == DN_FIX) && (32'(reserved_q) < QUEUE_DEPTH);
  assign node_go = (state_q == DN_NODE) && (phase_q == 2'd0) && node_ready_view[LANE_BITS'(node_q)] &&
                   (32'(reserved_q) + 2 <= QUEUE_DEPTH);
  assign slot_go = (state_q == DN_BACK) && (phase_q == 2'd0) && !lane_busy_view[lane_q] && inv_room &&
                   (32'(reserved_q) + 2 <= QUEUE_DEPTH);

  // START
  logic [ TAG_POS_BITS-1:0] start_leaves;
  logic [TAG_ADDR_BITS-1:0] start_base;

  assign start_leaves = (count_i < SLOT_COUNT_BITS'(LANES)) ? TAG_POS_BITS'(count_i)
                                                            : TAG_POS_BITS'(LANES);
  assign start_base = (count_i < SLOT_COUNT_BITS'(LANES)) ? TAG_ADDR_BITS'(LANES)
                                                          : TAG_ADDR_BITS'(count_i);

  // RESULTS
  logic res_node, res_leaf, res_qupd, res_last;

  assign res_node = res_valid_i && (res_kind_i == TAG_DOWN) && (res_pos_i < leaves_q);
  assign res_leaf = res_valid_i && (res_kind_i == TAG_DOWN) && (res_pos_i >= leaves_q);
  assign res_qupd = res_valid_i && (res_kind_i == TAG_QUPD);
  assign res_last = res_valid_i && (res_kind_i == TAG_INV) && res_pos_i[0];

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DN_IDLE;
      phase_q <= '0;
      ctx_q <= '0;
      count_q <= '0;
      node_q <= '0;
      leaves_q <= '0;
      leaves_done_q <= '0;
      base_q <= '0;
      slot_q <= '0;
      lane_q <= '0;
      node_ready_q <= '0;
      lane_busy_q <= '0;
      reserved_q <= '0;
      inv_reserved_q <= '0;
      desc_cap_q <= 1'b0;
      desc_push_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= DN_IDLE;
      phase_q <= '0;
      node_ready_q <= '0;
      lane_busy_q <= '0;
      reserved_q <= '0;
      inv_reserved_q <= '0;
      desc_cap_q <= 1'b0;
      desc_push_q <= 1'b0;
    end else begin
      desc_cap_q <= fetch_cap;
      desc_push_q <= fetch_push;

      reserved_q <= reserved_q - QUEUE_COUNT_BITS'(pop) + QUEUE_COUNT_BITS'(fix_go) +
                    (node_go ? QUEUE_COUNT_BITS'(2) : '0) +
                    (slot_go ? (slot_inner ? QUEUE_COUNT_BITS'(2) : QUEUE_COUNT_BITS'(1)) : '0);
      inv_reserved_q <= inv_reserved_q + OUT_COUNT_BITS'(slot_go) - OUT_COUNT_BITS'(out_push_i);

      if (res_node) begin
        node_ready_q[LANE_BITS'(res_pos_i)] <= 1'b1;
      end
      if (res_leaf) begin
        leaves_done_q <= leaves_done_q + 1'b1;
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (slot_go && slot_inner && lane_q == LANE_BITS'(lane)) begin
          lane_busy_q[lane] <= 1'b1;
        end else if (res_qupd && res_pos_i == TAG_POS_BITS'(lane)) begin
          lane_busy_q[lane] <= 1'b0;
        end
      end

      unique case (state_q)
        DN_IDLE: begin
          if (start_i) begin
            ctx_q <= ctx_i;
            count_q <= count_i;
            leaves_q <= start_leaves;
            base_q <= start_base;
            leaves_done_q <= '0;
            node_ready_q <= '0;
            lane_busy_q <= '0;
            node_q <= TAG_POS_BITS'(1);
            slot_q <= SLOT_BITS'(count_i - 1'b1);
            lane_q <= (count_lane_i == '0) ? LANE_BITS'(LANES - 1) : count_lane_i - 1'b1;
            phase_q <= '0;
            state_q <= DN_FIX;
          end
        end
        DN_FIX: begin
          if (fix_go) begin
            state_q <= (leaves_q == TAG_POS_BITS'(1)) ? DN_LEAVES : DN_NODE;
          end
        end
        DN_NODE: begin
          if (node_go) begin
            phase_q <= 2'd1;
          end else if (phase_q == 2'd1) begin
            phase_q <= 2'd2;
          end else if (phase_q == 2'd2) begin
            phase_q <= 2'd0;
            node_q  <= node_q + 1'b1;
            if (node_q + 1'b1 == leaves_q) begin
              state_q <= DN_LEAVES;
            end
          end
        end
        DN_LEAVES: begin
          if (leaves_done_q == leaves_q) begin
            state_q <= DN_BACK;
          end
        end
        DN_BACK: begin
          if ((slot_go && !slot_inner) || (phase_q == 2'd1)) begin
            phase_q <= 2'd0;
            slot_q  <= slot_q - 1'b1;
            lane_q  <= (lane_q == '0) ? LANE_BITS'(LANES - 1) : lane_q - 1'b1;
            if (slot_q == '0) begin
              state_q <= DN_WAIT;
            end
          end else if (slot_go) begin
            phase_q <= 2'd1;
          end
        end
        DN_WAIT: begin
          if (res_last) begin
            state_q <= DN_IDLE;
          end
        end
        default: state_q <= DN_IDLE;
      endcase
    end
  end

  // FETCH
  always_comb begin
    pre_re_o = 1'b0;
    pre_raddr_o = node_addr(TAG_POS_BITS'(1), leaves_q, base_q, TREE_BASE);
    den_re_o = 1'b0;
    den_raddr_o = DEN_ADDR_BITS'(slot_q);
    fetch_cap = 1'b0;
    fetch_push = 1'b0;
    fetch_a = A_RDATA;
    fetch_b = B_RDATA;
    fetch_tag = '0;

    if (fix_go) begin
      // root: plain inverse times R^3 mod p
      pre_re_o = 1'b1;
      fetch_push = 1'b1;
      fetch_b = B_R3;
      fetch_tag.kind = TAG_DOWN;
      fetch_tag.addr = node_addr(TAG_POS_BITS'(1), leaves_q, base_q, TREE_BASE);
      fetch_tag.pos = TAG_POS_BITS'(1);
    end else if (node_go) begin
      // inverse of the node
      pre_re_o = 1'b1;
      pre_raddr_o = node_addr(node_q, leaves_q, base_q, TREE_BASE);
      fetch_cap = 1'b1;
    end else if ((state_q == DN_NODE) && (phase_q == 2'd1)) begin
      // left child's inverse is the node's inverse times the right child
      pre_re_o = 1'b1;
      pre_raddr_o = node_addr(right, leaves_q, base_q, TREE_BASE);
      fetch_push = 1'b1;
      fetch_a = A_SHARED;
      fetch_tag.kind = TAG_DOWN;
      fetch_tag.addr = node_addr(left, leaves_q, base_q, TREE_BASE);
      fetch_tag.pos = left;
    end else if ((state_q == DN_NODE) && (phase_q == 2'd2)) begin
      pre_re_o = 1'b1;
      pre_raddr_o = node_addr(left, leaves_q, base_q, TREE_BASE);
      fetch_push = 1'b1;
      fetch_a = A_SHARED;
      fetch_tag.kind = TAG_DOWN;
      fetch_tag.addr = node_addr(right, leaves_q, base_q, TREE_BASE);
      fetch_tag.pos = right;
    end else if (slot_go) begin
      // running inverse of the lane at slot + LANES
      pre_re_o = 1'b1;
      pre_raddr_o = TAG_ADDR_BITS'(slot_q) + TAG_ADDR_BITS'(LANES);
      den_re_o = 1'b1;
      fetch_cap = 1'b1;
      fetch_push = 1'b1;
      if (slot_inner) begin
        fetch_b = B_DEN;
        fetch_tag.kind = TAG_QUPD;
        fetch_tag.addr = TAG_ADDR_BITS'(slot_q);
        fetch_tag.pos = TAG_POS_BITS'(lane_q);
      end else begin
        fetch_b = B_ONE;
        fetch_tag.kind = TAG_INV;
        fetch_tag.addr = TAG_ADDR_BITS'(slot_q);
        fetch_tag.pos = TAG_POS_BITS'(slot_q == '0);
      end
    end else if ((state_q == DN_BACK) && (phase_q == 2'd1)) begin
      // prefix before the slot
      pre_re_o = 1'b1;
      pre_raddr_o = TAG_ADDR_BITS'(slot_q);
      fetch_push = 1'b1;
      fetch_a = A_SHARED;
      fetch_tag.kind = TAG_INV;
      fetch_tag.addr = TAG_ADDR_BITS'(slot_q);
      fetch_tag.pos = TAG_POS_BITS'(slot_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    desc_a_q   <= fetch_a;
    desc_b_q   <= fetch_b;
    desc_tag_q <= fetch_tag;
    if (desc_cap_q) begin
      shared_q <= pre_rdata;
    end
  end

  // PRODUCT QUEUE
  logic [FE-1:0] push_a, push_b;
  logic [QUEUE_WIDTH-1:0] queue_in, queue_out;
  logic queue_in_ready;
  logic [QUEUE_COUNT_BITS-1:0] queue_count;

  assign push_a = (desc_a_q == A_SHARED) ? shared_q : pre_rdata;

  always_comb begin
    unique case (desc_b_q)
      B_DEN: push_b = den_rdata;
      B_ONE: push_b = MONT_ONE;
      B_R3: push_b = MONT_R3;
      default: push_b = pre_rdata;
    endcase
  end

  assign queue_in = {push_a, push_b, FMUL_TAG_BITS'(desc_tag_q)};

  // Drained through the multiplier in a flush, see gv_finv_fwd.
  gv_fifo #(
      .WIDTH(QUEUE_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (desc_push_q && !flush_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(cand_valid_o),
      .out_ready_i(cand_pop_i),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign cand_a_o = queue_out[QUEUE_WIDTH-1-:FE];
  assign cand_b_o = queue_out[FMUL_TAG_BITS+:FE];
  assign cand_tag_o = queue_out[FMUL_TAG_BITS-1:0];

  assign ctx_o = ctx_q;
  assign busy_o = (state_q != DN_IDLE) || cand_valid_o;
  assign done_o = (state_q == DN_WAIT) && res_last;

  // ASSERTIONS
  `GV_ASSERT(down_start_idle, start_i |-> (state_q == DN_IDLE))
  `GV_ASSERT(down_start_count, start_i |-> (count_i != '0))
  `GV_ASSERT(down_queue_push, (desc_push_q && !flush_i) |-> queue_in_ready)
  `GV_ASSERT(down_node_once, res_node |-> !node_ready_q[LANE_BITS'(res_pos_i)])
  `GV_ASSERT(down_leaf_count, res_leaf |-> (leaves_done_q < leaves_q))
  `GV_ASSERT(down_lane_busy, res_qupd |-> lane_busy_q[LANE_BITS'(res_pos_i)])
  `GV_ASSERT(down_inv_room, inv_reserved_q <= OUT_COUNT_BITS'(OUT_DEPTH))
  `GV_ASSERT(down_reserved, 32'(queue_count) <= 32'(reserved_q), clk_i, rst_ni && !flush_i)

`ifdef GV_ASSERT_ON
  // Every slot of the batch gets exactly one inverse request.
  logic [BATCH_MAX-1:0] slot_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seen <= '0;
    end else if (flush_i || (start_i && state_q == DN_IDLE)) begin
      slot_seen <= '0;
    end else if (desc_push_q && desc_tag_q.kind == TAG_INV) begin
      slot_seen[desc_tag_q.addr[DEN_ADDR_BITS-1:0]] <= 1'b1;
    end
  end

  `GV_ASSERT(
      down_slot_once,
      (desc_push_q && desc_tag_q.kind == TAG_INV) |-> !slot_seen[desc_tag_q.addr[DEN_ADDR_BITS-1:0]])
  `GV_ASSERT(down_slot_all, done_o |-> (slot_seen == ((BATCH_MAX)'(1) << count_q) - 1'b1))
`endif

endmodule
