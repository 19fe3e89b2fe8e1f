// Slot metadata of the affine addition unit and its error-correcting code.
package gv_padd_pkg;

  import gv_pkg::*;

  // SLOT METADATA
  typedef struct packed {
    slot_kind_e             kind;
    logic [BUCKET_BITS-1:0] bucket;
    logic [ENTRY_BITS-1:0]  entry;
  } slot_info_t;

  localparam int INFO_BITS = $bits(slot_info_t);

  // SEC-DED CODE
  // A Hamming code over the metadata with one overall parity bit on top.
  // Data bit j takes the j-th code position that is not a power of two, and
  // check bit i the position 2^i.
  localparam int SYNDROME_BITS = 6;
  localparam int INFO_CHECK_BITS = SYNDROME_BITS + 1;

  typedef logic [INFO_BITS-1:0][SYNDROME_BITS-1:0] info_columns_t;

  typedef struct packed {
    logic [INFO_CHECK_BITS-1:0] check;
    slot_info_t                 info;
  } info_word_t;

  typedef struct packed {
    slot_info_t info;           // corrected where one bit had flipped
    logic       error;          // any flipped bit, corrected or not
    logic       uncorrectable;
  } info_read_t;

  localparam int INFO_WORD_BITS = $bits(info_word_t);

  function automatic info_columns_t info_columns();
    info_columns_t columns;
    int position;
    position = 2;
    for (int j = 0; j < INFO_BITS; j++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
      columns[j] = SYNDROME_BITS'(position);
    end
    return columns;
  endfunction

  localparam info_columns_t INFO_COLUMNS = info_columns();

  function automatic logic [SYNDROME_BITS-1:0] info_syndrome(input slot_info_t info);
    logic [SYNDROME_BITS-1:0] syndrome;
    syndrome = '0;
    for (int j = 0; j < INFO_BITS; j++) begin
      syndrome = syndrome ^ (INFO_COLUMNS[j] & {SYNDROME_BITS{info[j]}});
    end
    return syndrome;
  endfunction

  function automatic info_word_t info_encode(input slot_info_t info);
    info_word_t word;
    word.info = info;
    word.check[SYNDROME_BITS-1:0] = info_syndrome(info);
    word.check[SYNDROME_BITS] = ^{info, info_syndrome(info)};
    return word;
  endfunction

  // Nonzero where any bit of the word has flipped
  function automatic logic info_error(input info_word_t word);
    return (^word) || (info_syndrome(word.info) != word.check[SYNDROME_BITS-1:0]);
  endfunction

  // An odd word parity is taken as one flipped bit, at the position that the
  // syndrome names. A syndrome of zero or a power of two names a check bit.
  function automatic info_read_t info_decode(input info_word_t word);
    logic [SYNDROME_BITS-1:0] syndrome;
    logic odd;
    logic named;
    info_read_t result;
    syndrome = info_syndrome(word.info) ^ word.check[SYNDROME_BITS-1:0];
    odd = ^word;
    named = 1'b0;
    result.info = word.info;
    for (int j = 0; j < INFO_BITS; j++) begin
      if (syndrome == INFO_COLUMNS[j]) begin
        named = 1'b1;
        if (odd) result.info[j] = !word.info[j];
      end
    end
    result.error = odd || (syndrome != '0);
    result.uncorrectable = odd ? (!named && ((syndrome & (syndrome - 1'b1)) != '0))
                               : (syndrome != '0);
    return result;
  endfunction

endpackage
