// Commands and product tags shared by the table setup units.
package gv_ntt_setup_pkg;

  // BUILD COMMANDS
  typedef enum logic [1:0] {
    CMD_CHECK   = 2'd0,  // h * shift_inv == 1
    CMD_TWIDDLE = 2'd1,  // every stage table
    CMD_FACTOR  = 2'd2,  // digit tables of one base
    CMD_WEIGHT  = 2'd3   // checksum weights of one region
  } setup_cmd_e;

  // Bank group of a factor base, bank = group * DIGITS + digit
  typedef enum logic [1:0] {
    GROUP_W    = 2'd0,
    GROUP_H    = 2'd1,
    GROUP_HINV = 2'd2
  } factor_group_e;

  typedef struct packed {
    setup_cmd_e                      kind;
    factor_group_e                   group;
    logic                            all_digits;  // else digit 0 alone
    logic [gv_ntt_pkg::LOG_BITS-1:0] log_m;       // weights size
    logic                            region;
    logic                            inverse;
  } setup_cmd_t;

  // PRODUCT TAGS
  typedef enum logic [1:0] {
    PROD_ENTRY  = 2'd0,  // table entry from a read-back word
    PROD_SQUARE = 2'd1,  // next power of the base
    PROD_SCALAR = 2'd2   // single step of a short chain
  } prod_kind_e;

  localparam int EPOCH_BITS = 6;  // attempt of a product
  localparam int BUILD_TAG_BITS = EPOCH_BITS + $bits(prod_kind_e);

  localparam int SETTLE_CYCLES = 4;  // table write to a read of the same word

  // BUILD INDICES
  localparam int BLOCK_BITS = 5;  // block of a table, and the power of its base

  // An entry index covers a twiddle table, a weight region or three factor tables.
  function automatic int entry_index_bits(int sub_log_max);
    return (sub_log_max + 1 > 10) ? sub_log_max + 1 : 10;
  endfunction

endpackage
