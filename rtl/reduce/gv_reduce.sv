// Bucket memory with SEC-DED, its port arbiter, and the window reduction.
module gv_reduce
  import gv_pkg::*;
  import gv_reduce_pkg::*;
#(
    parameter int FIELD_BITS = 381,
    parameter int WINDOW_BITS = 13,
    parameter logic [FIELD_BITS-1:0] P_MOD = '1,
    parameter logic [FIELD_BITS-1:0] MONT_ONE = '0,
    parameter logic [FIELD_BITS-1:0] B_MONT = '0,
    parameter logic [FIELD_BITS-1:0] B3_MONT = '0
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      flush_i,
    input logic      pass_start_i,
    input pass_cfg_t pass_cfg_i,

    // SCHEDULER READS
    input  logic                             brd_valid_i,
    output logic                             brd_ready_o,
    input  logic           [BUCKET_BITS-1:0] brd_bucket_i,
    output logic                             brd_rsp_valid_o,
    output bkt_rd_status_t                   brd_rsp_status_o,
    output logic           [ FIELD_BITS-1:0] brd_rsp_x_o,
    output logic           [ FIELD_BITS-1:0] brd_rsp_y_o,

    // BUCKET WRITES
    input  logic                         swr_valid_i,
    output logic                         swr_ready_o,
    input  bkt_wr_op_e                   swr_op_i,
    input  logic       [BUCKET_BITS-1:0] swr_bucket_i,
    input  logic       [ FIELD_BITS-1:0] swr_x_i,
    input  logic       [ FIELD_BITS-1:0] swr_y_i,
    input  logic                         pwr_valid_i,
    output logic                         pwr_ready_o,
    input  logic       [BUCKET_BITS-1:0] pwr_bucket_i,
    input  logic       [ FIELD_BITS-1:0] pwr_x_i,
    input  logic       [ FIELD_BITS-1:0] pwr_y_i,
    output logic                         landed_valid_o,
    output logic       [BUCKET_BITS-1:0] landed_bucket_o,

    input logic accum_done_i,
    input logic ingest_fail_i,
    input logic sched_fail_i,
    input logic finv_fail_i,
    input logic padd_fail_i,

    // MULTIPLIER CLIENT
    output logic                           mul_req_valid_o,
    input  logic                           mul_req_ready_i,
    output fmul_ctrl_t                     mul_req_ctrl_o,
    output logic       [   FIELD_BITS-1:0] mul_req_a_o,
    output logic       [   FIELD_BITS-1:0] mul_req_b_o,
    output logic       [   FIELD_BITS-1:0] mul_req_c_o,
    output logic       [   FIELD_BITS-1:0] mul_req_d_o,
    input  logic                           mul_res_valid_i,
    input  logic       [FMUL_TAG_BITS-1:0] mul_res_tag_i,
    input  logic       [   FIELD_BITS-1:0] mul_res_data_i,

    // SINGLE INVERSION
    output logic                  sinv_req_valid_o,
    input  logic                  sinv_req_ready_i,
    output logic [FIELD_BITS-1:0] sinv_req_value_o,
    input  logic                  sinv_rsp_valid_i,
    input  logic [FIELD_BITS-1:0] sinv_rsp_value_i,
    input  logic                  sinv_rsp_zero_i,

    // SCRUBBING AND ECC EVENTS
    input  logic        scrub_enable_i,
    input  logic [31:0] scrub_interval_i,
    output logic        ecc_corrected_o,
    output logic        ecc_uncorrectable_o,

    // WINDOW RESULT
    output logic                         win_done_o,
    output win_status_e                  win_status_o,
    output logic        [FIELD_BITS-1:0] result_x_o,
    output logic        [FIELD_BITS-1:0] result_y_o,
    output logic                         result_inf_o,
    output logic                         total_changed_o,
    output logic                         idle_o
);

  `include "gv_assert.svh"

  localparam int FE = FIELD_BITS;
  localparam int BUCKETS = num_buckets(WINDOW_BITS);
  localparam int INDEX_BITS_W = WINDOW_BITS - 1;
  localparam int SEGMENTS = (BUCKETS < 32) ? BUCKETS : 32;
  localparam int BW = (2 * FE + ECC_DATA_BITS - 1) / ECC_DATA_BITS;  // 64-bit words per entry
  localparam int ENTRY_BITS_W = BW * ECC_WORD_BITS;
  localparam int DATA_PAD_BITS = BW * ECC_DATA_BITS;
  // Occupancy lookup in three steps of at most 64 inputs
  localparam int OCC_BITS0 = (INDEX_BITS_W < 6) ? INDEX_BITS_W : 6;
  localparam int OCC_BITS1 = (INDEX_BITS_W - OCC_BITS0 < 6) ? INDEX_BITS_W - OCC_BITS0 : 6;
  localparam int OCC_BITS2 = INDEX_BITS_W - OCC_BITS0 - OCC_BITS1;
  localparam int OCC_WORDS1 = BUCKETS >> OCC_BITS0;
  localparam int OCC_WORDS2 = OCC_WORDS1 >> OCC_BITS1;
  localparam int ECC_BACKLOG_BITS = 8;
  localparam int ECC_WORD_COUNT_BITS = $clog2(BW + 1);
  // Scrub scan over the occupancy bits, one word of up to 64 buckets a step
  localparam int SCAN_BITS = (INDEX_BITS_W < 7) ? INDEX_BITS_W - 1 : 6;  // two words at least
  localparam int SCAN_WIDTH = 1 << SCAN_BITS;
  localparam int SCAN_WORDS = BUCKETS >> SCAN_BITS;
  localparam int WORD_BITS = (SCAN_WORDS > 1) ? $clog2(SCAN_WORDS) : 1;
  localparam int WORD_LOW_BITS = (WORD_BITS < 6) ? WORD_BITS : 6;
  localparam int WORD_GROUPS = (SCAN_WORDS + (1 << WORD_LOW_BITS) - 1) >> WORD_LOW_BITS;

  // The reduction takes only the pass flags, and B3_MONT has no use here yet.
  logic unused_cfg;
  assign unused_cfg = ^{pass_cfg_i.point_base, pass_cfg_i.scalar_base, pass_cfg_i.count,
                        pass_cfg_i.window, pass_cfg_i.check_curve, B3_MONT};

  typedef enum logic [1:0] {
    ACC_READ,
    ACC_SET,
    ACC_CLEAR,
    ACC_SCRUB   // corrected data, occupancy unchanged
  } access_e;

  typedef enum logic [1:0] {
    SRC_SCHED,
    SRC_ENGINE,
    SRC_SCRUB
  } source_e;

  typedef struct packed {
    logic                    valid;
    access_e                 kind;
    source_e                 source;
    logic [THREAD_BITS-1:0]  thread;
    logic [INDEX_BITS_W-1:0] bucket;
  } access_t;

  // PORT READY
  // Write-backs first, then scheduler writes, scheduler reads, the
  // scrubber, and last the reduction's reads.
  logic active_q;
  logic fetch_valid, fetch_ready;
  logic [BUCKET_BITS-1:0] fetch_bucket;
  logic [THREAD_BITS-1:0] fetch_thread;
  logic scrub_valid, scrub_ready, scrub_write;
  logic [INDEX_BITS_W-1:0] scrub_bucket_q;
  logic [2*FE-1:0] scrub_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  assign pwr_ready_o = active_q && !flush_i;
  assign swr_ready_o = active_q && !flush_i && !pwr_valid_i;
  assign brd_ready_o = active_q && !flush_i && !pwr_valid_i && !swr_valid_i;
  assign scrub_ready = active_q && !flush_i && !pwr_valid_i && !swr_valid_i && !brd_valid_i;
  assign fetch_ready = scrub_ready && !scrub_valid;

  // GRANT
  access_t grant;
  logic [2*FE-1:0] grant_data;

  always_comb begin
    grant = '0;
    grant_data = {pwr_y_i, pwr_x_i};
    if (pwr_valid_i && pwr_ready_o) begin
      grant.valid  = 1'b1;
      grant.kind   = ACC_SET;
      grant.bucket = INDEX_BITS_W'(pwr_bucket_i);
    end else if (swr_valid_i && swr_ready_o) begin
      grant.valid  = 1'b1;
      grant.kind   = (swr_op_i == BW_CLEAR) ? ACC_CLEAR : ACC_SET;
      grant.bucket = INDEX_BITS_W'(swr_bucket_i);
      grant_data   = {swr_y_i, swr_x_i};
    end else if (brd_valid_i && brd_ready_o) begin
      grant.valid  = 1'b1;
      grant.kind   = ACC_READ;
      grant.bucket = INDEX_BITS_W'(brd_bucket_i);
    end else if (scrub_valid && scrub_ready) begin
      grant.valid  = 1'b1;
      grant.kind   = scrub_write ? ACC_SCRUB : ACC_READ;
      grant.source = SRC_SCRUB;
      grant.bucket = scrub_bucket_q;
      grant_data   = scrub_data_q;
    end else if (fetch_valid && fetch_ready) begin
      grant.valid  = 1'b1;
      grant.kind   = ACC_READ;
      grant.source = SRC_ENGINE;
      grant.thread = fetch_thread;
      grant.bucket = INDEX_BITS_W'(fetch_bucket);
    end
  end

  // STAGE A: ENCODE
  access_t a_q, b_q, c_q, d_q, e_q;
  logic [DATA_PAD_BITS-1:0] a_data_q;
  logic [ENTRY_BITS_W-1:0] b_entry;
  logic [BUCKETS-1:0] occupied_q;
  logic e_occupied;
  logic [BUCKETS-1:0] counted_q;

  always_ff @(posedge clk_i) begin
    a_data_q <= DATA_PAD_BITS'(grant_data);
  end

  for (genvar k = 0; k < BW; k++) begin : g_encode
    gv_secded_enc u_enc (
        .clk_i (clk_i),
        .data_i(a_data_q[k*ECC_DATA_BITS+:ECC_DATA_BITS]),
        .word_o(b_entry[k*ECC_WORD_BITS+:ECC_WORD_BITS])
    );
  end

  // STAGE B: BUCKET RAM
  logic ram_req;
  logic [ENTRY_BITS_W-1:0] ram_rdata;

  // The occupancy bit is known only at stage D, so every read goes to the
  // RAM and an empty entry's data is dropped at the response.
  assign ram_req = b_q.valid && !flush_i && (b_q.kind != ACC_CLEAR);

  gv_ram_1rw #(
      .WIDTH(ENTRY_BITS_W),
      .DEPTH(BUCKETS)
  ) u_bucket_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (b_q.kind inside {ACC_SET, ACC_SCRUB}),
      .addr_i (b_q.bucket),
      .wdata_i(b_entry),
      .rdata_o(ram_rdata)
  );

  // OCCUPANCY
  // Every pass starts with every bucket empty.
  // The clear is written word by word to keep each constant small.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < OCC_WORDS1; w++) occupied_q[w*(1<<OCC_BITS0)+:(1<<OCC_BITS0)] <= '0;
    end else if (pass_start_i || flush_i) begin
      for (int w = 0; w < OCC_WORDS1; w++) occupied_q[w*(1<<OCC_BITS0)+:(1<<OCC_BITS0)] <= '0;
    end else if (b_q.valid && b_q.kind == ACC_SET) begin
      occupied_q[b_q.bucket] <= 1'b1;
    end else if (b_q.valid && b_q.kind == ACC_CLEAR) begin
      occupied_q[b_q.bucket] <= 1'b0;
    end
  end

  // ACCESS PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q <= '0;
      b_q <= '0;
      c_q <= '0;
      d_q <= '0;
      e_q <= '0;
    end else if (flush_i) begin
      a_q <= '0;
      b_q <= '0;
      c_q <= '0;
      d_q <= '0;
      e_q <= '0;
    end else begin
      a_q <= grant;
      b_q <= a_q;
      c_q <= b_q;
      d_q <= c_q;
      e_q <= d_q;
    end
  end

  // OCCUPANCY AND COUNTED LOOKUP
  // The row is sampled at stage A, as a single-cycle lookup would be. Bit 0
  // of each entry is the occupancy and bit 1 the counted flag.
  typedef logic [1:0] lookup_t;

  lookup_t [OCC_WORDS1-1:0] occ_level1_q;
  lookup_t [OCC_WORDS2-1:0] occ_level2_q;
  lookup_t d_lookup_q, e_lookup_q;

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < OCC_WORDS1; w++) begin
      occ_level1_q[w] <= {
        counted_q[w*(1<<OCC_BITS0)+int'(a_q.bucket[OCC_BITS0-1:0])],
        occupied_q[w*(1<<OCC_BITS0)+int'(a_q.bucket[OCC_BITS0-1:0])]
      };
    end
  end

  if (OCC_BITS1 > 0) begin : g_occ_level1
    always_ff @(posedge clk_i) begin
      for (int v = 0; v < OCC_WORDS2; v++) begin
        occ_level2_q[v] <= occ_level1_q[v*(1<<OCC_BITS1)+int'(b_q.bucket[OCC_BITS0+:OCC_BITS1])];
      end
    end
  end else begin : g_occ_pass1
    always_ff @(posedge clk_i) occ_level2_q <= occ_level1_q;
  end

  if (OCC_BITS2 > 0) begin : g_occ_level2
    always_ff @(posedge clk_i) begin
      d_lookup_q <= occ_level2_q[c_q.bucket[OCC_BITS0+OCC_BITS1+:OCC_BITS2]];
    end
  end else begin : g_occ_pass2
    always_ff @(posedge clk_i) d_lookup_q <= occ_level2_q[0];
  end

  always_ff @(posedge clk_i) e_lookup_q <= d_lookup_q;

  assign e_occupied = e_lookup_q[0];

  // LANDED WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_valid_o  <= 1'b0;
      landed_bucket_o <= '0;
    end else begin
      landed_valid_o  <= b_q.valid && !flush_i && (b_q.kind inside {ACC_SET, ACC_CLEAR});
      landed_bucket_o <= BUCKET_BITS'(b_q.bucket);
    end
  end

  // STAGES C AND D: DECODE
  logic [DATA_PAD_BITS-1:0] e_data;
  logic [BW-1:0] e_corrected, e_uncorrectable;

  for (genvar k = 0; k < BW; k++) begin : g_decode
    gv_secded_dec u_dec (
        .clk_i          (clk_i),
        .word_i         (ram_rdata[k*ECC_WORD_BITS+:ECC_WORD_BITS]),
        .data_o         (e_data[k*ECC_DATA_BITS+:ECC_DATA_BITS]),
        .corrected_o    (e_corrected[k]),
        .uncorrectable_o(e_uncorrectable[k])
    );
  end

  // STAGE E: RESPONSES
  logic e_read, e_unc;

  assign e_read = e_q.valid && (e_q.kind == ACC_READ);

  logic unused_response;
  assign unused_response = ^{e_q.bucket, fetch_bucket};

  if (DATA_PAD_BITS > 2 * FE) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^e_data[DATA_PAD_BITS-1:2*FE];
  end
  assign e_unc = e_occupied && (|e_uncorrectable);

  logic [2*FE-1:0] e_point;

  assign e_point = e_occupied ? e_data[2*FE-1:0] : '0;

  assign brd_rsp_valid_o = e_read && (e_q.source == SRC_SCHED);
  assign brd_rsp_status_o = '{occupied: e_occupied, uncorrectable: e_unc};
  assign brd_rsp_x_o = e_point[FE-1:0];
  assign brd_rsp_y_o = e_point[2*FE-1:FE];

  // ECC EVENTS
  // Each stored entry is counted once, at the first read that finds an error
  // in it, and a write of the bucket stores a new entry. The flag updates
  // happen at stage E in access order. Because the flag is sampled at stage
  // A, the updates of the four accesses ahead are applied from a history.
  typedef struct packed {
    logic                    valid;
    logic                    value;
    logic [INDEX_BITS_W-1:0] bucket;
  } flag_event_t;

  localparam int FLAG_HISTORY = 4;

  flag_event_t e_event;
  flag_event_t [FLAG_HISTORY-1:0] flag_history_q;
  logic e_found, e_counted, e_count;

  assign e_found = e_read && e_occupied && ((|e_corrected) || (|e_uncorrectable));

  always_comb begin
    e_counted = e_lookup_q[1];
    for (int i = FLAG_HISTORY - 1; i >= 0; i--) begin
      if (flag_history_q[i].valid && flag_history_q[i].bucket == e_q.bucket) begin
        e_counted = flag_history_q[i].value;
      end
    end
  end

  assign e_count = e_found && !e_counted;

  always_comb begin
    e_event = '0;
    e_event.bucket = e_q.bucket;
    if (e_q.valid && !flush_i && (e_q.kind inside {ACC_SET, ACC_CLEAR, ACC_SCRUB})) begin
      e_event.valid = 1'b1;
      e_event.value = 1'b0;
    end else if (e_found && !flush_i) begin
      e_event.valid = 1'b1;
      e_event.value = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < OCC_WORDS1; w++) counted_q[w*(1<<OCC_BITS0)+:(1<<OCC_BITS0)] <= '0;
      flag_history_q <= '0;
    end else begin
      if (e_event.valid) counted_q[e_event.bucket] <= e_event.value;
      flag_history_q <= {flag_history_q[FLAG_HISTORY-2:0], e_event};
    end
  end

  // One read can correct several words, and the host counts one event per
  // cycle, so the words wait in a backlog that pays out one pulse a cycle.
  // The backlog saturates, which only a storm of upsets can reach.
  logic [ECC_WORD_COUNT_BITS-1:0] corr_words_q, unc_words_q;
  logic [ECC_BACKLOG_BITS-1:0] corr_backlog_q, unc_backlog_q;

  function automatic logic [ECC_BACKLOG_BITS-1:0] backlog_next(
      input logic [ECC_BACKLOG_BITS-1:0] backlog, input logic [ECC_WORD_COUNT_BITS-1:0] words);
    logic [ECC_BACKLOG_BITS:0] sum;
    sum = (ECC_BACKLOG_BITS + 1)'(backlog) + (ECC_BACKLOG_BITS + 1)'(words) -
        (ECC_BACKLOG_BITS + 1)'(backlog != '0);
    return sum[ECC_BACKLOG_BITS] ? '1 : sum[ECC_BACKLOG_BITS-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_words_q <= '0;
      unc_words_q <= '0;
      corr_backlog_q <= '0;
      unc_backlog_q <= '0;
    end else begin
      corr_words_q <= e_count ? ECC_WORD_COUNT_BITS'($countones(e_corrected)) : '0;
      unc_words_q <= e_count ? ECC_WORD_COUNT_BITS'($countones(e_uncorrectable)) : '0;
      corr_backlog_q <= backlog_next(corr_backlog_q, corr_words_q);
      unc_backlog_q <= backlog_next(unc_backlog_q, unc_words_q);
    end
  end

  assign ecc_corrected_o = (corr_backlog_q != '0);
  assign ecc_uncorrectable_o = (unc_backlog_q != '0);

  // SCRUBBER
  // The scheduler's busy bits are not visible here, so busy buckets are
  // scrubbed too. That is safe because a write-back only restores what the
  // last write left, and any write or pass start after the scrub read
  // cancels it.
  typedef enum logic [2:0] {
    SC_WAIT,
    SC_LOOK,
    SC_SELECT,
    SC_PICK,
    SC_READ,
    SC_RESPONSE,
    SC_WRITE
  } scrub_state_e;

  scrub_state_e scrub_state_q;
  logic [31:0] scrub_elapsed_q;
  logic [WORD_BITS-1:0] scan_word_q;
  logic [SCAN_BITS-1:0] scan_low_q;
  logic [WORD_BITS:0] scan_steps_q;
  logic [WORD_GROUPS-1:0][SCAN_WIDTH-1:0] scan_group_q;
  logic [SCAN_WIDTH-1:0] scan_bits_q, scan_masked;
  logic [SCAN_BITS-1:0] scan_first;
  logic scan_found, scrub_stale_q, scrub_granted, scrub_rsp_valid, scrub_repair;
  logic scan_wrap;

  // occupancy word at the scan pointer, in two mux steps
  always_ff @(posedge clk_i) begin
    for (int g = 0; g < WORD_GROUPS; g++) begin
      scan_group_q[g] <= occupied_q[((g<<WORD_LOW_BITS)+int'(scan_word_q[WORD_LOW_BITS-1:0]))*
          SCAN_WIDTH+:SCAN_WIDTH];
    end
  end

  if (WORD_GROUPS > 1) begin : g_scan_groups
    always_ff @(posedge clk_i) begin
      scan_bits_q <= scan_group_q[scan_word_q[WORD_BITS-1:WORD_LOW_BITS]];
    end
  end else begin : g_scan_group
    always_ff @(posedge clk_i) scan_bits_q <= scan_group_q[0];
  end

  // lowest occupied bucket at or above the pointer
  always_comb begin
    scan_masked = scan_bits_q & ({SCAN_WIDTH{1'b1}} << scan_low_q);
    scan_found  = |scan_masked;
    scan_first  = '0;
    for (int i = SCAN_WIDTH - 1; i >= 0; i--) begin
      if (scan_masked[i]) scan_first = SCAN_BITS'(i);
    end
  end

  assign scan_wrap = (scan_word_q == WORD_BITS'(SCAN_WORDS - 1));
  assign scrub_valid = (scrub_state_q == SC_READ && scrub_enable_i) ||
      (scrub_state_q == SC_WRITE && !scrub_stale_q);
  assign scrub_write = (scrub_state_q == SC_WRITE);
  assign scrub_granted = scrub_valid && scrub_ready;
  assign scrub_rsp_valid = e_read && (e_q.source == SRC_SCRUB);
  assign scrub_repair = e_occupied && (|e_corrected) && !(|e_uncorrectable) && !scrub_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_state_q <= SC_WAIT;
      scrub_elapsed_q <= '0;
      scrub_bucket_q <= '0;
      scrub_stale_q <= 1'b0;
      scan_word_q <= '0;
      scan_low_q <= '0;
      scan_steps_q <= '0;
    end else begin
      if (scrub_granted && !scrub_write) scrub_elapsed_q <= '0;
      else if (scrub_elapsed_q != '1) scrub_elapsed_q <= scrub_elapsed_q + 1'b1;

      // Any write of the bucket after the read, or a new pass, cancels the
      // write-back.
      if (grant.valid && (grant.kind inside {ACC_SET, ACC_CLEAR}) &&
          (grant.bucket == scrub_bucket_q)) begin
        scrub_stale_q <= 1'b1;
      end
      if (pass_start_i) scrub_stale_q <= 1'b1;

      if (flush_i) begin
        scrub_state_q <= SC_WAIT;
      end else begin
        case (scrub_state_q)
          SC_WAIT: begin
            if (scrub_enable_i && (scrub_elapsed_q >= scrub_interval_i)) begin
              scan_steps_q  <= '0;
              scrub_state_q <= SC_LOOK;
            end
          end

          SC_LOOK:   scrub_state_q <= SC_SELECT;
          SC_SELECT: scrub_state_q <= SC_PICK;

          // One sweep over every word at most, then wait a full interval
          SC_PICK: begin
            if (!scrub_enable_i) begin
              scrub_state_q <= SC_WAIT;
            end else if (scan_found) begin
              scrub_bucket_q <= {scan_word_q, scan_first};
              scrub_state_q  <= SC_READ;
            end else begin
              scan_word_q  <= scan_wrap ? '0 : scan_word_q + 1'b1;
              scan_low_q   <= '0;
              scan_steps_q <= scan_steps_q + 1'b1;
              if (scan_steps_q == (WORD_BITS + 1)'(SCAN_WORDS - 1)) begin
                scrub_elapsed_q <= '0;
                scrub_state_q   <= SC_WAIT;
              end else begin
                scrub_state_q <= SC_LOOK;
              end
            end
          end

          SC_READ: begin
            if (!scrub_enable_i) begin
              scrub_state_q <= SC_WAIT;
            end else if (scrub_ready) begin
              scrub_stale_q <= pass_start_i;
              {scan_word_q, scan_low_q} <= scrub_bucket_q + 1'b1;
              scrub_state_q <= SC_RESPONSE;
            end
          end

          SC_RESPONSE: begin
            if (scrub_rsp_valid) scrub_state_q <= scrub_repair ? SC_WRITE : SC_WAIT;
          end

          SC_WRITE: begin
            if (scrub_stale_q || scrub_ready) scrub_state_q <= SC_WAIT;
          end

          default: scrub_state_q <= SC_WAIT;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_rsp_valid) scrub_data_q <= e_data[2*FE-1:0];
  end

  // PASS STATE
  logic reducing_q, fail_q, engine_fail, engine_perm, engine_finish, engine_idle, engine_inf;
  logic total_changed_q, engine_total_changed;
  logic [FE-1:0] engine_x, engine_y;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reducing_q <= 1'b0;
      fail_q <= 1'b0;
    end else if (flush_i || pass_start_i) begin
      reducing_q <= 1'b0;
      fail_q <= 1'b0;
    end else begin
      if (accum_done_i) reducing_q <= 1'b1;
      if (engine_finish) reducing_q <= 1'b0;
      if (ingest_fail_i || sched_fail_i || finv_fail_i || padd_fail_i || engine_fail || (e_read && e_unc))
        fail_q <= 1'b1;
    end
  end

  // REDUCTION ENGINE
  gv_reduce_engine #(
      .FIELD_BITS (FIELD_BITS),
      .WINDOW_BITS(WINDOW_BITS),
      .SEGMENTS   (SEGMENTS),
      .P_MOD      (P_MOD),
      .MONT_ONE   (MONT_ONE),
      .B_MONT     (B_MONT)
  ) u_engine (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .flush_i                  (flush_i),
      .start_i                  (accum_done_i && !flush_i),
      .total_init_i             (pass_cfg_i.total_init),
      .convert_i                (pass_cfg_i.convert),
      .restore_i                (pass_cfg_i.restore),
      .reject_i                 (fail_q),
      .fetch_valid_o            (fetch_valid),
      .fetch_ready_i            (fetch_ready),
      .fetch_bucket_o           (fetch_bucket),
      .fetch_thread_o           (fetch_thread),
      .fetch_rsp_valid_i        (e_read && (e_q.source == SRC_ENGINE)),
      .fetch_rsp_thread_i       (e_q.thread),
      .fetch_rsp_occupied_i     (e_occupied),
      .fetch_rsp_uncorrectable_i(e_unc),
      .fetch_rsp_x_i            (e_point[FE-1:0]),
      .fetch_rsp_y_i            (e_point[2*FE-1:FE]),
      .mul_req_valid_o          (mul_req_valid_o),
      .mul_req_ready_i          (mul_req_ready_i),
      .mul_req_ctrl_o           (mul_req_ctrl_o),
      .mul_req_a_o              (mul_req_a_o),
      .mul_req_b_o              (mul_req_b_o),
      .mul_req_c_o              (mul_req_c_o),
      .mul_req_d_o              (mul_req_d_o),
      .mul_res_valid_i          (mul_res_valid_i),
      .mul_res_tag_i            (mul_res_tag_i),
      .mul_res_data_i           (mul_res_data_i),
      .sinv_req_valid_o         (sinv_req_valid_o),
      .sinv_req_ready_i         (sinv_req_ready_i),
      .sinv_req_value_o         (sinv_req_value_o),
      .sinv_rsp_valid_i         (sinv_rsp_valid_i),
      .sinv_rsp_value_i         (sinv_rsp_value_i),
      .sinv_rsp_zero_i          (sinv_rsp_zero_i),
      .fail_o                   (engine_fail),
      .perm_o                   (engine_perm),
      .finish_o                 (engine_finish),
      .result_x_o               (engine_x),
      .result_y_o               (engine_y),
      .result_inf_o             (engine_inf),
      .total_changed_o          (engine_total_changed),
      .idle_o                   (engine_idle)
  );

  // TOTAL CHANGE
  // Only a pass start clears it, so that the job controller still reads it
  // after the flush of a timed-out pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_changed_q <= 1'b0;
    end else if (pass_start_i) begin
      total_changed_q <= 1'b0;
    end else if (engine_total_changed) begin
      total_changed_q <= 1'b1;
    end
  end

  assign total_changed_o = total_changed_q;

  // WINDOW RESULT
  // A failed retry is a permanent fault, and so is a conversion that failed
  // its check twice in a window that was otherwise accepted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_done_o   <= 1'b0;
      win_status_o <= WIN_OK;
      result_inf_o <= 1'b0;
    end else begin
      win_done_o <= engine_finish && !flush_i;
      if (engine_finish) begin
        if (fail_q || engine_fail) win_status_o <= pass_cfg_i.retry ? WIN_PERM : WIN_FAILED;
        else win_status_o <= engine_perm ? WIN_PERM : WIN_OK;
        result_inf_o <= engine_inf;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (engine_finish) begin
      result_x_o <= engine_x;
      result_y_o <= engine_y;
    end
  end

  // Scrub accesses are left out, because the scrubber drops its write-back
  // on a pass start and runs whether or not a pass is active.
  logic pipe_busy;

  assign pipe_busy = (a_q.valid && a_q.source != SRC_SCRUB) || (b_q.valid && b_q.source != SRC_SCRUB) ||
      (c_q.valid && c_q.source != SRC_SCRUB) || (d_q.valid && d_q.source != SRC_SCRUB) ||
      (e_q.valid && e_q.source != SRC_SCRUB);

  assign idle_o = engine_idle && !reducing_q && !pipe_busy && (corr_words_q == '0) &&
      (unc_words_q == '0) && (corr_backlog_q == '0) && (unc_backlog_q == '0);

  // ASSERTIONS
  `GV_ASSERT_HANDSHAKE(reduce_pwr, pwr_valid_i, pwr_ready_o, {pwr_bucket_i, pwr_x_i, pwr_y_i})
  // The scheduler withdraws a bucket write that waits behind a write-back on a flush.
  `GV_ASSERT_HANDSHAKE_WITHDRAW(reduce_swr, swr_valid_i, swr_ready_o, {swr_op_i, swr_bucket_i,
                                                                       swr_x_i, swr_y_i}, flush_i)
  // The scheduler withdraws a waiting bucket read on a flush or a pass start.
  `GV_ASSERT_HANDSHAKE_WITHDRAW(reduce_brd, brd_valid_i, brd_ready_o, brd_bucket_i,
                                flush_i || pass_start_i)
  `GV_ASSERT(reduce_pwr_lands, (pwr_valid_i && pwr_ready_o && !flush_i) |-> ##3 (flush_i || $past
                               (flush_i) || $past(flush_i, 2)
                               || (landed_valid_o && landed_bucket_o == $past(pwr_bucket_i, 3))))
  `GV_ASSERT(reduce_swr_lands, (swr_valid_i && swr_ready_o && !flush_i) |-> ##3 (flush_i || $past
                               (flush_i) || $past(flush_i, 2)
                               || (landed_valid_o && landed_bucket_o == $past(swr_bucket_i, 3))))
  `GV_ASSERT(reduce_landed_is_write, landed_valid_o |-> ($past(pwr_valid_i && pwr_ready_o, 3)
                                     || $past(swr_valid_i && swr_ready_o, 3)))
  `GV_ASSERT(reduce_pwr_range, pwr_valid_i |-> int'(pwr_bucket_i) < BUCKETS)
  `GV_ASSERT(reduce_swr_range, swr_valid_i |-> int'(swr_bucket_i) < BUCKETS)
  `GV_ASSERT(reduce_brd_range, brd_valid_i |-> int'(brd_bucket_i) < BUCKETS)
  `GV_ASSERT(reduce_read_after_accum, fetch_valid |-> reducing_q)
  `GV_ASSERT(reduce_no_accum_traffic, reducing_q |-> !(pwr_valid_i || swr_valid_i || brd_valid_i))
  `GV_ASSERT(reduce_pwr_reduced, pwr_valid_i |-> (pwr_x_i < P_MOD && pwr_y_i < P_MOD))
  `GV_ASSERT(reduce_swr_reduced,
             (swr_valid_i && swr_op_i == BW_SET) |-> (swr_x_i < P_MOD && swr_y_i < P_MOD))
  `GV_ASSERT(
      reduce_result_reduced,
      (win_done_o && pass_cfg_i.convert && !result_inf_o) |-> (result_x_o < P_MOD && result_y_o < P_MOD))
  `GV_ASSERT(reduce_no_rejected_inversion, sinv_req_valid_o |-> !fail_q)
  `GV_ASSERT(reduce_scrub_idle_port, scrub_granted |-> !(pwr_valid_i || swr_valid_i || brd_valid_i))
  `GV_ASSERT(reduce_scrub_fresh, (scrub_granted && scrub_write) |-> !scrub_stale_q)
  `GV_ASSERT(reduce_scrub_one_read, (scrub_granted && !scrub_write) |-> (scrub_state_q == SC_READ))
  `GV_ASSERT(reduce_scrub_rsp_expected, scrub_rsp_valid |-> (scrub_state_q == SC_RESPONSE))
  `GV_ASSERT_KNOWN(reduce_scrub_known, {scrub_valid, scrub_state_q})
  `GV_ASSERT_KNOWN(reduce_rsp_known, {brd_rsp_valid_o, landed_valid_o, win_done_o})

endmodule
