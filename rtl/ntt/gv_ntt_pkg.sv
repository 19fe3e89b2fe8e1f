// Sizes, codes and cross-unit types of the NTT engine.
package gv_ntt_pkg;

  // MEMORY LAYOUT
  localparam int ELEM_BITS = 256;  // one element container, one AXI beat
  localparam int NTT_DESC_BYTES = 128;
  localparam int NTT_DESC_BEATS = 4;
  localparam int NTT_RECORD_BEATS = 4;
  localparam int RECORD_COUNT_BITS = 8;  // retries and passes of a record
  localparam int BURST_ELEMS = 16;  // 512-byte bursts
  localparam int TILE_SIDE = 16;

  // JOB LIMITS
  localparam int MAX_LOG_SIZE = 24;
  localparam int LOG_BITS = 5;  // 0 to 24
  localparam int INDEX_BITS = 24;  // element index within a buffer
  localparam int COUNT_BITS = 25;  // 0 to 2^24 inclusive
  localparam int EXP_BITS = 24;  // factor exponent

  // FACTOR TABLES
  localparam int DIGIT_BITS = 8;
  localparam int DIGITS = 3;
  localparam int FACTOR_DEPTH = 1 << DIGIT_BITS;
  localparam int BASES = 3;
  localparam int FACTOR_BANKS = BASES * DIGITS;  // bank = base * DIGITS + digit

  // BUFFERS
  localparam int LANDING_BURSTS = 24;
  localparam int WBUF_DEPTH = 1024;
  localparam int MIN_READS_IN_FLIGHT = 16;

  // AXI IDS
  localparam logic [gv_pkg::AXI_ID_BITS-1:0] NTT_ID_DESC = 4'd0;
  localparam logic [gv_pkg::AXI_ID_BITS-1:0] NTT_ID_DATA_EVEN = 4'd1;
  localparam logic [gv_pkg::AXI_ID_BITS-1:0] NTT_ID_DATA_ODD = 4'd2;
  localparam logic [gv_pkg::AXI_ID_BITS-1:0] NTT_ID_RECORD = 4'd0;
  localparam logic [gv_pkg::AXI_ID_BITS-1:0] NTT_ID_STORE = 4'd1;

  // JOB STATUS AND REASON CODES
  typedef enum logic [3:0] {
    NST_OK           = 4'h0,
    NST_BAD_INPUT    = 4'h1,
    NST_BAD_DESC     = 4'h2,
    NST_DESC_ERROR   = 4'h3,
    NST_ABORTED      = 4'h4,
    NST_PERM_FAULT   = 4'h5,
    NST_BUFFER_ERROR = 4'h6,
    NST_WRITE_ERROR  = 4'h7
  } ntt_status_e;

  typedef enum logic [3:0] {
    NRSN_NONE         = 4'h0,
    NRSN_BUS_ERROR    = 4'h1,
    NRSN_RANGE        = 4'h2,
    NRSN_CHECKSUM     = 4'h3,
    NRSN_SCALE        = 4'h4,
    NRSN_ECC          = 4'h5,
    NRSN_ELEMENT_SUM  = 4'h6,
    NRSN_TIMEOUT      = 4'h7,
    NRSN_DESC_SIZE    = 4'h8,
    NRSN_DESC_ALIGN   = 4'h9,
    NRSN_DESC_SPACE   = 4'hA,
    NRSN_DESC_OVERLAP = 4'hB,
    NRSN_DESC_SHIFT   = 4'hC,
    NRSN_DESC_RSVD    = 4'hD,
    NRSN_TABLE        = 4'hE
  } ntt_reason_e;

  // PASSES
  typedef enum logic [2:0] {
    PASS_ONE = 3'd0,
    PASS_A   = 3'd1,
    PASS_B   = 3'd2,
    PASS_C   = 3'd3,
    PASS_D   = 3'd4,
    PASS_E   = 3'd5
  } pass_id_e;

  typedef enum logic [1:0] {
    BASE_NONE = 2'd0,  // factor one
    BASE_W    = 2'd1,  // powers of W = root of order 2^LOG_MAX
    BASE_H    = 2'd2,  // powers of the shift
    BASE_HINV = 2'd3   // 2^-n times powers of the inverse shift
  } factor_base_e;

  // Exponent of element k of row r within its polynomial, before the W
  // shift: either (k << exp_shift) | r, or r * k.
  typedef enum logic [0:0] {
    EXP_CONCAT  = 1'b0,
    EXP_PRODUCT = 1'b1
  } exp_mode_e;

  typedef struct packed {
    pass_id_e                        id;
    logic                            first;      // reads the job's src
    logic                            transpose;  // else a transform pass
    logic [gv_pkg::AXI_ADDR_BITS-1:0] src;
    logic [gv_pkg::AXI_ADDR_BITS-1:0] dst;
    logic [COUNT_BITS-1:0]           count;      // elements, B * 2^n
    logic [LOG_BITS-1:0]             log_n;
    // transform passes
    logic [LOG_BITS-1:0]             log_m;      // row length, transform size
    logic                            inverse;
    logic                            weight_region;
    // transpose passes, source matrix of 2^log_x rows of 2^log_y elements
    logic [LOG_BITS-1:0]             log_x;
    logic [LOG_BITS-1:0]             log_y;
    // scaling point
    factor_base_e                    base;
    logic                            scale_output;  // else on the input
    exp_mode_e                       exp_mode;
    logic [LOG_BITS-1:0]             exp_shift;
    logic [LOG_BITS-1:0]             w_shift;    // LOG_MAX - n, W exponents only
    logic                            w_negate;   // inverse twiddles
  } pass_cfg_t;

  // TABLE ACCESS FROM SETUP
  typedef enum logic [1:0] {
    TBL_TWIDDLE = 2'd0,  // core stage tables, bank = stage
    TBL_FACTOR  = 2'd1,  // scaling tables, bank = base * DIGITS + digit
    TBL_WEIGHT  = 2'd2   // checksum weights, bank = region
  } table_e;

  localparam int TABLE_ADDR_BITS = 12;
  localparam int TABLE_BANK_BITS = 4;

  typedef struct packed {
    table_e                     table_id;
    logic [TABLE_BANK_BITS-1:0] bank;
    logic [TABLE_ADDR_BITS-1:0] addr;
  } table_ref_t;

  // UNIT ERRORS IN A PASS
  typedef struct packed {
    logic ecc;       // uncorrectable word read by the datapath
    logic scale;     // scaling copies disagree
    logic checksum;  // weighted checksums differ
    logic sum;       // transpose element sums differ
  } pass_err_t;

  // DERIVED SIZES
  function automatic int log_max(input int sub_log_max);
    return 2 * sub_log_max;
  endfunction

  function automatic int elem_words(input int field_bits);
    return (field_bits + gv_secded_pkg::ECC_DATA_BITS - 1) / gv_secded_pkg::ECC_DATA_BITS;
  endfunction

  function automatic int mont_latency(input int field_bits);
    return gv_pkg::container_bits(field_bits) / 16 + 4;
  endfunction

endpackage
