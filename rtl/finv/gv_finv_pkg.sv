// Sizes and multiplier tag formats inside the batch inverter.
package gv_finv_pkg;

  // TAG FIELDS
  localparam int TAG_ADDR_BITS = 9;
  localparam int TAG_POS_BITS = 8;
  localparam int TAG_LANE_BITS = 6;
  localparam int MAX_LANES = 1 << TAG_LANE_BITS;
  localparam int CTX_ROWS = 1 << gv_pkg::BATCH_ID_BITS;  // every code of a batch id

  typedef enum logic [2:0] {
    TAG_UP   = 3'd0,  // tree node on the way up
    TAG_DOWN = 3'd1,  // inverse of a tree node on the way down, root fix-up included
    TAG_QUPD = 3'd2,  // running inverse of a lane in the back pass
    TAG_INV  = 3'd3,  // inverse of one slot
    TAG_SINV = 3'd4   // fix-up of a single inversion
  } tag_kind_e;

  // Back-pass client. For TAG_QUPD, pos holds the lane, and for TAG_INV,
  // addr holds the slot and pos[0] marks the last inverse of the batch.
  typedef struct packed {
    tag_kind_e                kind;
    logic [TAG_ADDR_BITS-1:0] addr;
    logic [TAG_POS_BITS-1:0]  pos;
  } back_tag_t;

  // Forward client
  typedef struct packed {
    logic [gv_pkg::BATCH_ID_BITS-1:0] ctx;
    logic [gv_pkg::SLOT_BITS-1:0]     slot;
    logic [TAG_LANE_BITS-1:0]         lane;
  } fwd_tag_t;

  // Operand sources of a queued product
  typedef enum logic [0:0] {
    A_RDATA  = 1'b0,
    A_SHARED = 1'b1
  } a_source_e;

  typedef enum logic [1:0] {
    B_RDATA = 2'd0,
    B_DEN   = 2'd1,
    B_ONE   = 2'd2,
    B_R3    = 2'd3
  } b_source_e;

  // Enough lanes that a lane's next product never waits on its last one at
  // one denominator per cycle: accept, prefix read, queue, multiplier and
  // the write-back each take their cycles.
  function automatic int lane_count(input int field_bits, input int batch_max);
    int lanes;
    lanes = gv_pkg::fmul_latency(field_bits) + 4;
    return (lanes < batch_max) ? lanes : batch_max;
  endfunction

  // Prefix RAM map: slot prefixes from 0, lane products and running
  // inverses from LANES, inner tree nodes from TREE_BASE.
  function automatic int tree_base(input int batch_max, input int lanes);
    return batch_max + lanes;
  endfunction

  function automatic int prefix_depth(input int batch_max, input int lanes);
    return batch_max + 2 * lanes;
  endfunction

  // Tree positions run from 1 (root) to 2m-1. Leaves m..2m-1 are the lane
  // products at base..base+m-1, inner nodes live above TREE_BASE.
  function automatic logic [TAG_ADDR_BITS-1:0] node_addr(
      input logic [TAG_POS_BITS-1:0] pos, input logic [TAG_POS_BITS-1:0] leaves,
      input logic [TAG_ADDR_BITS-1:0] base, input logic [TAG_ADDR_BITS-1:0] inner_base);
    if (pos >= leaves) begin
      return base + TAG_ADDR_BITS'(pos - leaves);
    end
    return inner_base + TAG_ADDR_BITS'(pos);
  endfunction

endpackage
