// Sizes, codes and cross-unit types of the MSM engine.
package gv_pkg;

  // BUS WIDTHS
  localparam int AXI_DATA_BITS = 256;
  localparam int AXI_STRB_BITS = AXI_DATA_BITS / 8;
  localparam int AXI_ADDR_BITS = 64;
  localparam int AXI_ID_BITS = 4;
  localparam int AXI_LEN_BITS = 8;
  localparam int AXIL_DATA_BITS = 32;
  localparam int AXIL_ADDR_BITS = 12;
  localparam int BEAT_BYTES = AXI_DATA_BITS / 8;
  localparam int BURST_BEATS = 16;

  // MEMORY LAYOUT
  localparam int GROUP_ELEMS = 16;
  localparam int SCALAR_FIELD_BITS = 256;  // one scalar container
  localparam int DESC_BYTES = 64;
  localparam int RECORD_BYTES = 128;
  localparam int DESC_BEATS = DESC_BYTES / BEAT_BYTES;
  localparam int RECORD_BEATS = RECORD_BYTES / BEAT_BYTES;
  localparam int ARRAY_ALIGN_BITS = 9;  // 512-byte aligned bases

  // JOB LIMITS
  localparam int COUNT_BITS = 25;  // 0 to 2^24 inclusive
  localparam int INDEX_BITS = 24;
  localparam int MAX_COUNT = 1 << 24;
  localparam int MAX_WINDOW_BITS = 16;
  localparam int MIN_WINDOW_BITS = 3;  // scheduler proof build only
  localparam int WINDOW_IDX_BITS = 7;
  localparam int BUCKET_BITS = MAX_WINDOW_BITS - 1;
  localparam int DIGIT_BITS = MAX_WINDOW_BITS + 1;
  localparam int TAG_BITS = 64;

  // BATCHES
  localparam int MAX_BATCH = 256;
  localparam int SLOT_BITS = 8;
  localparam int SLOT_COUNT_BITS = SLOT_BITS + 1;
  localparam int BATCH_CTX = 3;
  localparam int BATCH_ID_BITS = 2;
  localparam int ENTRY_BITS = 11;  // collision store entry

  // AXI IDS AND RESPONSES
  localparam logic [AXI_ID_BITS-1:0] ID_DESC = 4'd0;
  localparam logic [AXI_ID_BITS-1:0] ID_SCALAR = 4'd1;
  localparam logic [AXI_ID_BITS-1:0] ID_POINT = 4'd2;
  localparam logic [AXI_ID_BITS-1:0] ID_RECORD = 4'd0;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // DERIVED SIZES
  function automatic int container_bits(input int field_bits);
    return ((field_bits + 3 + 63) / 64) * 64;
  endfunction

  function automatic int point_beats(input int field_bits);
    return (2 * container_bits(field_bits) + AXI_DATA_BITS - 1) / AXI_DATA_BITS;
  endfunction

  function automatic int num_windows(input int scalar_bits, input int window_bits);
    return scalar_bits / window_bits + 1;
  endfunction

  function automatic int num_buckets(input int window_bits);
    return 1 << (window_bits - 1);
  endfunction

  localparam int MODADD_LATENCY = 2;

  // Fixed result latency of gv_fmul, lanes included. Clients size their
  // result reservations and interleaving from it.
  function automatic int fmul_latency(input int field_bits);
    return container_bits(field_bits) / 16 + 9;
  endfunction

  // JOB STATUS AND REASON CODES
  typedef enum logic [3:0] {
    ST_OK         = 4'h0,
    ST_BAD_INPUT  = 4'h1,
    ST_BAD_DESC   = 4'h2,
    ST_DESC_ERROR = 4'h3,
    ST_ABORTED    = 4'h4,
    ST_PERM_FAULT = 4'h5
  } job_status_e;

  typedef enum logic [3:0] {
    RSN_NONE         = 4'h0,
    RSN_BUS_ERROR    = 4'h1,
    RSN_ENCODING     = 4'h2,
    RSN_X_RANGE      = 4'h3,
    RSN_Y_RANGE      = 4'h4,
    RSN_SCALAR_RANGE = 4'h5,
    RSN_OFF_CURVE    = 4'h6,
    RSN_DESC_COUNT   = 4'h8,
    RSN_DESC_ALIGN   = 4'h9,
    RSN_DESC_WINDOW  = 4'hA,
    RSN_DESC_RSVD    = 4'hB
  } reason_e;

  typedef enum logic [1:0] {
    WIN_OK     = 2'd0,
    WIN_FAILED = 2'd1,
    WIN_PERM   = 2'd2
  } win_status_e;

  // READ MASTER
  typedef struct packed {
    logic [AXI_ID_BITS-1:0]   id;
    logic [AXI_ADDR_BITS-1:0] addr;
    logic [AXI_LEN_BITS-1:0]  len;  // beats minus one
  } rd_req_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0]   id;
    logic [AXI_DATA_BITS-1:0] data;
    axi_resp_e                resp;
    logic                     last;
  } rd_beat_t;

  // PASS CONTROL
  typedef struct packed {
    logic [AXI_ADDR_BITS-1:0]   point_base;
    logic [AXI_ADDR_BITS-1:0]   scalar_base;
    logic [COUNT_BITS-1:0]      count;
    logic [WINDOW_IDX_BITS-1:0] window;
    logic                       check_curve;  // first pass of the job
    logic                       total_init;   // T = S_w instead of 2^c * T + S_w
    logic                       convert;      // last window, write the affine total
    logic                       retry;        // second attempt of the window
    logic                       restore;      // copy the checkpoint to the total first
  } pass_cfg_t;

  // INGEST TO RECODE
  typedef struct packed {
    logic [INDEX_BITS-1:0] index;
    logic                  infinity;
    logic                  last;
  } elem_meta_t;

  // RECODE TO SCHEDULER
  typedef struct packed {
    logic [INDEX_BITS-1:0]  index;
    logic [BUCKET_BITS-1:0] bucket;
    logic                   negative;
  } point_meta_t;

  // BUCKET MEMORY PORTS
  typedef enum logic [0:0] {
    BW_SET   = 1'b0,
    BW_CLEAR = 1'b1
  } bkt_wr_op_e;

  typedef struct packed {
    logic occupied;
    logic uncorrectable;
  } bkt_rd_status_t;

  // BATCHES
  typedef enum logic [1:0] {
    OP_ADD_BUCKET = 2'd0,
    OP_DBL_BUCKET = 2'd1,
    OP_ADD_PAIR   = 2'd2,
    OP_DBL_PAIR   = 2'd3
  } slot_kind_e;

  typedef struct packed {
    logic [BATCH_ID_BITS-1:0] batch;
    logic [SLOT_BITS-1:0]     slot;
    slot_kind_e               kind;
    logic [BUCKET_BITS-1:0]   bucket;
    logic [ENTRY_BITS-1:0]    entry;
  } slot_op_t;

  typedef enum logic [0:0] {
    DEN_SLOT  = 1'b0,
    DEN_CLOSE = 1'b1
  } den_kind_e;

  typedef struct packed {
    den_kind_e                kind;
    logic [BATCH_ID_BITS-1:0] batch;
    logic [SLOT_BITS-1:0]     slot;
    logic [SLOT_COUNT_BITS-1:0] count;  // slots in the batch, on a close
    logic                     parity;  // even over the whole record
  } den_meta_t;

  typedef struct packed {
    logic [BATCH_ID_BITS-1:0] batch;
    logic [SLOT_BITS-1:0]     slot;
    logic                     last;  // final inverse of the batch
  } inv_meta_t;

  typedef struct packed {
    logic [BUCKET_BITS-1:0] bucket;
    logic [ENTRY_BITS-1:0]  entry;
  } pair_meta_t;

  // EVENT COUNTS FOR THE HOST COUNTERS
  typedef struct packed {
    logic ecc_corrected;
    logic ecc_uncorrectable;
    logic curve_recheck;
    logic bucket_add;
    logic batch_inverted;
    logic mul_slot;
  } stat_evt_t;

  // MULTIPLIER
  localparam int FMUL_CLIENTS = 5;
  localparam int FC_PADD = 0;
  localparam int FC_FINV_BACK = 1;
  localparam int FC_REDUCE = 2;
  localparam int FC_FINV_FWD = 3;
  localparam int FC_INGEST = 4;
  localparam int FMUL_TAG_BITS = 20;

  typedef enum logic [1:0] {
    PRE_PASS = 2'd0,  // A = a
    PRE_ADD  = 2'd1,  // A = a + c
    PRE_SUB  = 2'd2   // A = a - c
  } fmul_pre_e;

  typedef enum logic [2:0] {
    POST_PASS   = 3'd0,  // R = M
    POST_ADD    = 3'd1,  // R = M + d
    POST_SUB    = 3'd2,  // R = M - d
    POST_RSUB   = 3'd3,  // R = d - M
    POST_TRIPLE = 3'd4   // R = 3 * M
  } fmul_post_e;

  typedef struct packed {
    fmul_pre_e                pre;
    logic                     square;  // B = A
    fmul_post_e               post;
    logic [FMUL_TAG_BITS-1:0] tag;
  } fmul_ctrl_t;

  // RECORD PARITY
  function automatic den_meta_t den_seal(input den_meta_t meta);
    den_meta_t sealed;
    sealed = meta;
    sealed.parity = 1'b0;
    sealed.parity = ^sealed;
    return sealed;
  endfunction

endpackage
