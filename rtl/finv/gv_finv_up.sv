// Product tree over the lane products of one batch, then the root inversion.
module gv_finv_up
  import gv_pkg::*;
  import gv_finv_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int BATCH_MAX = 256,
    parameter int LANES = 40,
    localparam int LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input  logic                       start_i,
    input  logic [  BATCH_ID_BITS-1:0] ctx_i,
    input  logic [SLOT_COUNT_BITS-1:0] count_i,
    output logic [  BATCH_ID_BITS-1:0] ctx_o,
    output logic                       busy_o,
    output logic                       done_o,
    output logic                       zero_o,

    // Prefix RAM of the context
    output logic                                     pre_re_o,
    output logic [TAG_ADDR_BITS-1:0]                 pre_raddr_o,
    input  logic [    BATCH_CTX-1:0][FIELD_BITS-1:0] pre_rdata_i,
    output logic                                     pre_we_o,
    output logic [TAG_ADDR_BITS-1:0]                 pre_waddr_o,
    output logic [   FIELD_BITS-1:0]                 pre_wdata_o,

    // Queued products
    output logic                     cand_valid_o,
    input  logic                     cand_pop_i,
    output logic [   FIELD_BITS-1:0] cand_a_o,
    output logic [   FIELD_BITS-1:0] cand_b_o,
    output logic [FMUL_TAG_BITS-1:0] cand_tag_o,
    input  logic                     res_valid_i,
    input  logic [ TAG_POS_BITS-1:0] res_pos_i,

    // Inverter
    output logic                  inv_start_o,
    output logic [FIELD_BITS-1:0] inv_value_o,
    input  logic                  inv_done_i,
    input  logic [FIELD_BITS-1:0] inv_result_i,
    input  logic                  inv_zero_i
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int LANE_ROWS = 1 << LANE_BITS;
  localparam logic [TAG_ADDR_BITS-1:0] TREE_BASE = TAG_ADDR_BITS'(tree_base(BATCH_MAX, LANES));
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_WIDTH = 2 * FE + FMUL_TAG_BITS;
  localparam int QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [2:0] {
    UP_IDLE,
    UP_NODE,
    UP_ROOT,
    UP_LOAD,
    UP_INV
  } up_state_e;

  up_state_e state_q;
  logic phase_q;
  logic [BATCH_ID_BITS-1:0] ctx_q;
  logic [TAG_POS_BITS-1:0] node_q, leaves_q;
  logic [TAG_ADDR_BITS-1:0] base_q;
  logic [LANES-1:0] ready_q;
  logic [QUEUE_COUNT_BITS-1:0] reserved_q;

  logic desc_cap_q, desc_push_q;
  back_tag_t desc_tag_q;
  logic [FE-1:0] shared_q;

  logic [TAG_POS_BITS-1:0] left, right;
  logic left_ready, right_ready, root_ready;
  logic node_go, pop;

  // Indexed reads go through views with an entry for every code of the
  // index, so that none passes the end. The padding reads zero.
  logic [LANE_ROWS-1:0]         ready_view;
  logic [ CTX_ROWS-1:0][FE-1:0] pre_view;
  logic [       FE-1:0]         pre_rdata;

  always_comb begin
    ready_view = '0;
    pre_view = '0;
    ready_view[LANES-1:0] = ready_q;
    pre_view[BATCH_CTX-1:0] = pre_rdata_i;
  end

  assign pre_rdata = pre_view[ctx_q];

  // START
  logic [ TAG_POS_BITS-1:0] start_leaves;
  logic [TAG_ADDR_BITS-1:0] start_base;

  assign start_leaves = (count_i < SLOT_COUNT_BITS'(LANES)) ? TAG_POS_BITS'(count_i)
                                                            : TAG_POS_BITS'(LANES);
  assign start_base = (count_i < SLOT_COUNT_BITS'(LANES)) ? TAG_ADDR_BITS'(LANES)
                                                          : TAG_ADDR_BITS'(count_i);

  // NODE ORDER
  // Inner nodes go from m-1 down to the root, each once both children
  // have landed. Leaves are always there.
  assign left = {node_q[TAG_POS_BITS-2:0], 1'b0};
  assign right = {node_q[TAG_POS_BITS-2:0], 1'b1};
  assign left_ready = (left >= leaves_q) || ready_view[LANE_BITS'(left)];
  assign right_ready = (right >= leaves_q) || ready_view[LANE_BITS'(right)];
  assign root_ready = (leaves_q == TAG_POS_BITS'(1)) || ready_q[1];
  assign pop = cand_valid_o && cand_pop_i;

  assign node_go = (state_q == UP_NODE) && !phase_q && left_ready && right_ready &&
                   (32'(reserved_q) < QUEUE_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= UP_IDLE;
      phase_q <= 1'b0;
      ctx_q <= '0;
      node_q <= '0;
      leaves_q <= '0;
      base_q <= '0;
      ready_q <= '0;
      reserved_q <= '0;
      desc_cap_q <= 1'b0;
      desc_push_q <= 1'b0;
    end else if (flush_i) begin
      state_q <= UP_IDLE;
      phase_q <= 1'b0;
      ready_q <= '0;
      reserved_q <= '0;
      desc_cap_q <= 1'b0;
      desc_push_q <= 1'b0;
    end else begin
      desc_cap_q  <= node_go;
      desc_push_q <= (state_q == UP_NODE) && phase_q;
      reserved_q  <= reserved_q + QUEUE_COUNT_BITS'(node_go) - QUEUE_COUNT_BITS'(pop);

      if (res_valid_i) begin
        ready_q[LANE_BITS'(res_pos_i)] <= 1'b1;
      end

      unique case (state_q)
        UP_IDLE: begin
          if (start_i) begin
            ctx_q <= ctx_i;
            leaves_q <= start_leaves;
            base_q <= start_base;
            node_q <= start_leaves - 1'b1;
            ready_q <= '0;
            state_q <= (start_leaves == TAG_POS_BITS'(1)) ? UP_ROOT : UP_NODE;
          end
        end
        UP_NODE: begin
          if (node_go) begin
            phase_q <= 1'b1;
          end else if (phase_q) begin
            phase_q <= 1'b0;
            node_q  <= node_q - 1'b1;
            if (node_q == TAG_POS_BITS'(1)) begin
              state_q <= UP_ROOT;
            end
          end
        end
        UP_ROOT: begin
          if (root_ready) begin
            state_q <= UP_LOAD;
          end
        end
        UP_LOAD: begin
          state_q <= UP_INV;
        end
        UP_INV: begin
          if (inv_done_i) begin
            state_q <= UP_IDLE;
          end
        end
        default: state_q <= UP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == UP_NODE) && phase_q) begin
      desc_tag_q.kind <= TAG_UP;
      desc_tag_q.addr <= TREE_BASE + TAG_ADDR_BITS'(node_q);
      desc_tag_q.pos  <= node_q;
    end
    if (desc_cap_q) begin
      shared_q <= pre_rdata;
    end
  end

  // PREFIX RAM
  always_comb begin
    pre_re_o = 1'b0;
    pre_raddr_o = node_addr(TAG_POS_BITS'(1), leaves_q, base_q, TREE_BASE);
    if (node_go) begin
      pre_re_o = 1'b1;
      pre_raddr_o = node_addr(left, leaves_q, base_q, TREE_BASE);
    end else if ((state_q == UP_NODE) && phase_q) begin
      pre_re_o = 1'b1;
      pre_raddr_o = node_addr(right, leaves_q, base_q, TREE_BASE);
    end else if ((state_q == UP_ROOT) && root_ready) begin
      pre_re_o = 1'b1;
    end
  end

  // The plain inverse of the root replaces the root. The back pass fixes
  // it up to Montgomery form.
  assign pre_we_o = (state_q == UP_INV) && inv_done_i;
  assign pre_waddr_o = node_addr(TAG_POS_BITS'(1), leaves_q, base_q, TREE_BASE);
  assign pre_wdata_o = inv_result_i;

  assign inv_start_o = (state_q == UP_LOAD) && !flush_i;
  assign inv_value_o = pre_rdata;

  assign zero_o = (state_q == UP_INV) && inv_done_i && inv_zero_i;
  assign done_o = (state_q == UP_INV) && inv_done_i;
  assign ctx_o = ctx_q;

  // PRODUCT QUEUE
  logic [QUEUE_WIDTH-1:0] queue_in, queue_out;
  logic queue_in_ready;
  logic [QUEUE_COUNT_BITS-1:0] queue_count;

  assign queue_in = {shared_q, pre_rdata, FMUL_TAG_BITS'(desc_tag_q)};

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

  assign busy_o = (state_q != UP_IDLE) || cand_valid_o;

  // ASSERTIONS
  `GV_ASSERT(up_start_idle, start_i |-> (state_q == UP_IDLE))
  `GV_ASSERT(up_start_count, start_i |-> (count_i != '0))
  `GV_ASSERT(up_queue_push, (desc_push_q && !flush_i) |-> queue_in_ready)
  `GV_ASSERT(up_result_inner, res_valid_i |-> (res_pos_i < leaves_q) && (res_pos_i != '0))
  `GV_ASSERT(up_result_once, res_valid_i |-> !ready_q[LANE_BITS'(res_pos_i)])
  `GV_ASSERT(up_reserved, 32'(queue_count) <= 32'(reserved_q), clk_i, rst_ni && !flush_i)

endmodule
