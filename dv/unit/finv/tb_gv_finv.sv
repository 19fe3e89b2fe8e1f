`timescale 1ns / 1ps

module tb_gv_finv;
  import gv_pkg::*;

`ifdef GV_FINV_BLS
  localparam int FE = gv_curve_pkg::BLS12_381_FIELD_BITS;
  localparam logic [FE-1:0] P = gv_curve_pkg::BLS12_381_P[FE-1:0];
  localparam logic [63:0] P_NINV = gv_curve_pkg::BLS12_381_P_NINV;
  localparam logic [FE-1:0] ONE = gv_curve_pkg::BLS12_381_MONT_ONE[FE-1:0];
  localparam logic [FE-1:0] R2 = gv_curve_pkg::BLS12_381_MONT_R2[FE-1:0];
  localparam logic [FE-1:0] R3 = gv_curve_pkg::BLS12_381_MONT_R3[FE-1:0];
`else
  localparam int FE = gv_curve_pkg::TOY64_FIELD_BITS;
  localparam logic [FE-1:0] P = gv_curve_pkg::TOY64_P[FE-1:0];
  localparam logic [63:0] P_NINV = gv_curve_pkg::TOY64_P_NINV;
  localparam logic [FE-1:0] ONE = gv_curve_pkg::TOY64_MONT_ONE[FE-1:0];
  localparam logic [FE-1:0] R2 = gv_curve_pkg::TOY64_MONT_R2[FE-1:0];
  localparam logic [FE-1:0] R3 = gv_curve_pkg::TOY64_MONT_R3[FE-1:0];
`endif

`ifdef GV_FINV_BATCH_MAX
  localparam int BATCH_MAX = `GV_FINV_BATCH_MAX;
`else
  localparam int BATCH_MAX = 16;
`endif

  localparam int DESIGN_LIMIT = 1300;  // cycles per inversion at 381 bits
  localparam int TIMEOUT = 2_000_000;
  localparam int WIDE = 1024;

  typedef logic [WIDE-1:0] wide_t;

  // DUT AND MULTIPLIER
  logic clk, rst_n;
  logic flush, pass_start;

  logic den_valid, den_ready;
  den_meta_t den_meta;
  logic [FE-1:0] den_value;
  logic inv_valid, inv_ready, inv_idle;
  inv_meta_t inv_meta;
  logic [FE-1:0] inv_value;
  logic sinv_req_valid, sinv_req_ready, sinv_rsp_valid, sinv_rsp_zero;
  logic [FE-1:0] sinv_req_value, sinv_rsp_value;
  logic win_fail, idle;

  logic [FMUL_CLIENTS-1:0] mul_valid, mul_ready, mul_res_valid;
  fmul_ctrl_t [FMUL_CLIENTS-1:0] mul_ctrl;
  logic [FMUL_CLIENTS-1:0][FE-1:0] mul_a, mul_b, mul_c, mul_d;
  logic [FMUL_TAG_BITS-1:0] mul_res_tag;
  logic [FE-1:0] mul_res_data;
  logic mul_idle;

  gv_finv #(
      .FIELD_BITS(FE),
      .BATCH_MAX (BATCH_MAX),
      .P_MOD     (P),
      .MONT_ONE  (ONE),
      .MONT_R3   (R3)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .pass_start_i    (pass_start),
      .den_valid_i     (den_valid),
      .den_ready_o     (den_ready),
      .den_meta_i      (den_meta),
      .den_value_i     (den_value),
      .inv_valid_o     (inv_valid),
      .inv_ready_i     (inv_ready),
      .inv_meta_o      (inv_meta),
      .inv_value_o     (inv_value),
      .inv_idle_o      (inv_idle),
      .sinv_req_valid_i(sinv_req_valid),
      .sinv_req_ready_o(sinv_req_ready),
      .sinv_req_value_i(sinv_req_value),
      .sinv_rsp_valid_o(sinv_rsp_valid),
      .sinv_rsp_value_o(sinv_rsp_value),
      .sinv_rsp_zero_o (sinv_rsp_zero),
      .mulb_req_valid_o(mul_valid[FC_FINV_BACK]),
      .mulb_req_ready_i(mul_ready[FC_FINV_BACK]),
      .mulb_req_ctrl_o (mul_ctrl[FC_FINV_BACK]),
      .mulb_req_a_o    (mul_a[FC_FINV_BACK]),
      .mulb_req_b_o    (mul_b[FC_FINV_BACK]),
      .mulb_req_c_o    (mul_c[FC_FINV_BACK]),
      .mulb_req_d_o    (mul_d[FC_FINV_BACK]),
      .mulb_res_valid_i(mul_res_valid[FC_FINV_BACK]),
      .mulf_req_valid_o(mul_valid[FC_FINV_FWD]),
      .mulf_req_ready_i(mul_ready[FC_FINV_FWD]),
      .mulf_req_ctrl_o (mul_ctrl[FC_FINV_FWD]),
      .mulf_req_a_o    (mul_a[FC_FINV_FWD]),
      .mulf_req_b_o    (mul_b[FC_FINV_FWD]),
      .mulf_req_c_o    (mul_c[FC_FINV_FWD]),
      .mulf_req_d_o    (mul_d[FC_FINV_FWD]),
      .mulf_res_valid_i(mul_res_valid[FC_FINV_FWD]),
      .mul_res_tag_i   (mul_res_tag),
      .mul_res_data_i  (mul_res_data),
      .win_fail_o      (win_fail),
      .idle_o          (idle)
  );

`ifdef GV_FINV_FMUL_RTL
  gv_fmul #(
      .FIELD_BITS(FE),
      .P_MOD     (P),
      .P_NINV    (P_NINV)
  ) u_fmul (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(mul_valid),
      .req_ready_o(mul_ready),
      .req_ctrl_i (mul_ctrl),
      .req_a_i    (mul_a),
      .req_b_i    (mul_b),
      .req_c_i    (mul_c),
      .req_d_i    (mul_d),
      .res_valid_o(mul_res_valid),
      .res_tag_o  (mul_res_tag),
      .res_data_o (mul_res_data),
      .idle_o     (mul_idle)
  );
`else
  tb_fmul_model #(
      .FIELD_BITS(FE),
      .P_MOD     (P),
      .P_NINV    (P_NINV)
  ) u_fmul (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(mul_valid),
      .req_ready_o(mul_ready),
      .req_ctrl_i (mul_ctrl),
      .req_a_i    (mul_a),
      .req_b_i    (mul_b),
      .req_c_i    (mul_c),
      .req_d_i    (mul_d),
      .res_valid_o(mul_res_valid),
      .res_tag_o  (mul_res_tag),
      .res_data_o (mul_res_data),
      .idle_o     (mul_idle)
  );
`endif

  // CLOCK AND CYCLE COUNT
  longint cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // FIELD HELPERS
  function automatic logic [FE-1:0] random_element();
    wide_t value;
    value = '0;
    for (int word = 0; word < (FE + 31) / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    value = value & ((wide_t'(1) << FE) - 1);
    while (value >= wide_t'(P)) value = value - wide_t'(P);
    return (value == '0) ? FE'(1) : value[FE-1:0];
  endfunction

  // den * inv = R^2 for Montgomery forms d*R and d^-1*R
  function automatic bit is_inverse(input logic [FE-1:0] value, input logic [FE-1:0] inverse);
    wide_t product;
    product = (wide_t'(value) * wide_t'(inverse)) % wide_t'(P);
    return product == wide_t'(R2);
  endfunction

  // COMPETING CLIENTS
  // The adder (0) and the reduction (2) outrank the forward lanes, and the
  // adder also outranks the back pass. Ingest (4) ranks last.
  int compete_percent;

  logic [FMUL_CLIENTS-1:0] compete_valid;
  logic [FMUL_CLIENTS-1:0][FMUL_TAG_BITS-1:0] compete_tag;
  logic [FMUL_CLIENTS-1:0][FE-1:0] compete_a, compete_b;

  for (genvar client = 0; client < FMUL_CLIENTS; client++) begin : g_compete
    if (client != FC_FINV_BACK && client != FC_FINV_FWD) begin : g_client
      assign mul_valid[client] = compete_valid[client];
      assign mul_ctrl[client] = '{
              pre: PRE_PASS,
              square: 1'b0,
              post: POST_PASS,
              tag: compete_tag[client]
          };
      assign mul_a[client] = compete_a[client];
      assign mul_b[client] = compete_b[client];
      assign mul_c[client] = '0;
      assign mul_d[client] = '0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          compete_valid[client] <= 1'b0;
          compete_tag[client] <= '0;
          compete_a[client] <= '0;
          compete_b[client] <= '0;
        end else if (!compete_valid[client] || mul_ready[client]) begin
          compete_valid[client] <= ($urandom_range(99) < compete_percent);
          compete_tag[client] <= FMUL_TAG_BITS'($urandom);
          compete_a[client] <= random_element();
          compete_b[client] <= random_element();
        end
      end
    end
  end

  // BATCH SCOREBOARD
  logic [FE-1:0] den_store[BATCH_CTX][BATCH_MAX];
  bit slot_done[BATCH_CTX][BATCH_MAX];
  int batch_size[BATCH_CTX];
  int batch_got[BATCH_CTX];
  bit batch_open[BATCH_CTX];
  longint batch_close_cycle[BATCH_CTX];
  int next_batch;
  int inverses_checked;
  int batches_done;
  int ready_percent;
  longint last_batch_cycles;

  always @(posedge clk) begin
    if (rst_n && inv_valid && flush) fail("inverse offered during flush");
    if (rst_n && inv_valid && inv_ready && !flush) begin
      int batch, slot;
      batch = int'(inv_meta.batch);
      slot  = int'(inv_meta.slot);
      if (batch >= BATCH_CTX || !batch_open[batch]) begin
        fail($sformatf("inverse for batch %0d that is not open", batch));
      end else if (slot >= batch_size[batch]) begin
        fail($sformatf("batch %0d slot %0d beyond size %0d", batch, slot, batch_size[batch]));
      end else if (slot_done[batch][slot]) begin
        fail($sformatf("batch %0d slot %0d inverted twice", batch, slot));
      end else begin
        slot_done[batch][slot] = 1'b1;
        batch_got[batch]++;
        inverses_checked++;
        if (den_store[batch][slot] == '0) begin
          if (inv_value != ONE)
            fail($sformatf("batch %0d slot %0d: zero slot not one", batch, slot));
        end else if (!is_inverse(den_store[batch][slot], inv_value)) begin
          fail($sformatf(
               "batch %0d slot %0d: wrong inverse %0h of %0h",
               batch,
               slot,
               inv_value,
               den_store[batch][slot]
               ));
        end
        if (inv_meta.last != (batch_got[batch] == batch_size[batch])) begin
          fail($sformatf(
               "batch %0d slot %0d: last flag %0b after %0d of %0d",
               batch,
               slot,
               inv_meta.last,
               batch_got[batch],
               batch_size[batch]
               ));
        end
        if (batch_got[batch] == batch_size[batch]) begin
          batch_open[batch] = 1'b0;
          batches_done++;
          last_batch_cycles = cycle - batch_close_cycle[batch];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) inv_ready <= 1'b0;
    else inv_ready <= ($urandom_range(99) < ready_percent);
  end

  // FAIL PULSES
  int fail_pulses;

  always @(posedge clk) begin
    if (rst_n && win_fail) fail_pulses++;
  end

  // REFUSED DENOMINATORS
  // The driver offers a batch only in a context whose inverses have all
  // been taken, so every offer outside a flush must be taken at once.
  int den_refused;

  always @(posedge clk) begin
    if (rst_n && !flush && den_valid && !den_ready) den_refused++;
  end

  // DENOMINATOR DRIVER
  // Drivers change inputs at the falling edge and read ready just before
  // the rising edge, which keeps them free of races in either simulator.
  bit abort_input;
  int gap_percent;

  task automatic send_den(input den_meta_t meta, input logic [FE-1:0] value);
    while ($urandom_range(99) < gap_percent && !abort_input) @(negedge clk);
    if (abort_input) return;
    den_valid = 1'b1;
    den_meta  = den_seal(meta);
    den_value = value;
    forever begin
      bit taken;
      #0.1 taken = den_ready;
      @(negedge clk);
      if (taken || abort_input) break;
    end
    den_valid = 1'b0;
  endtask

  // Slot zero_slot, if not negative, gets a zero denominator.
  task automatic send_batch(input int size, input int zero_slot);
    int batch;
    den_meta_t meta;
    batch = next_batch;
    while (batch_open[batch] && !abort_input) @(negedge clk);
    if (abort_input) return;
    next_batch = (next_batch + 1) % BATCH_CTX;
    for (int slot = 0; slot < size; slot++) begin
      den_store[batch][slot] = (slot == zero_slot) ? '0 : random_element();
      slot_done[batch][slot] = 1'b0;
    end
    batch_size[batch] = size;
    batch_got[batch]  = 0;
    batch_open[batch] = 1'b1;
    for (int slot = 0; slot < size; slot++) begin
      meta = '0;
      meta.kind = DEN_SLOT;
      meta.batch = BATCH_ID_BITS'(batch);
      meta.slot = SLOT_BITS'(slot);
      send_den(meta, den_store[batch][slot]);
      if (abort_input) return;
    end
    meta = '0;
    meta.kind = DEN_CLOSE;
    meta.batch = BATCH_ID_BITS'(batch);
    meta.count = SLOT_COUNT_BITS'(size);
    send_den(meta, '0);
    batch_close_cycle[batch] = cycle;
  endtask

  function automatic int random_size();
    int pick;
    pick = $urandom_range(9);
    if (pick == 0) return 1;
    if (pick < 3) return BATCH_MAX;
    return $urandom_range(BATCH_MAX, 1);
  endfunction

  // SINGLE INVERSIONS
  bit sinv_wait;
  logic [FE-1:0] sinv_sent;
  longint sinv_start_cycle, sinv_latency;
  int sinv_done;

  always @(negedge clk) begin
    if (rst_n && sinv_rsp_valid) begin
      if (!sinv_wait) begin
        fail("single inversion response without request");
      end else if (sinv_sent == '0) begin
        if (!sinv_rsp_zero) fail("zero single inversion not flagged");
      end else if (sinv_rsp_zero || !is_inverse(sinv_sent, sinv_rsp_value)) begin
        fail($sformatf("wrong single inverse %0h of %0h", sinv_rsp_value, sinv_sent));
      end
      sinv_latency = cycle - sinv_start_cycle;
      sinv_wait = 1'b0;
      sinv_done++;
    end
  end

  task automatic single_inversion(input logic [FE-1:0] value);
    sinv_req_valid = 1'b1;
    sinv_req_value = value;
    forever begin
      bit taken;
      #0.1 taken = sinv_req_ready;
      @(negedge clk);
      if (taken) break;
    end
    sinv_req_valid = 1'b0;
    sinv_sent = value;
    sinv_start_cycle = cycle - 1;
    sinv_wait = 1'b1;
    while (sinv_wait) @(negedge clk);
  endtask

  // The other clients stop too, as they would in a flush, so that the
  // multiplier drains.
  task automatic wait_idle(input string what);
    longint start;
    int compete_saved;
    compete_saved = compete_percent;
    compete_percent = 0;
    start = cycle;
    @(negedge clk);
    while (!(idle && mul_idle && !den_valid)) begin
      @(negedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("timeout waiting for idle after %s", what));
        dump_state();
        finish_test();
      end
    end
    compete_percent = compete_saved;
  endtask

  task automatic wait_batches(input string what);
    longint start;
    start = cycle;
    while (batch_open[0] || batch_open[1] || batch_open[2]) begin
      @(negedge clk);
      if (cycle - start > TIMEOUT) begin
        fail($sformatf("timeout waiting for batches after %s", what));
        dump_state();
        finish_test();
      end
    end
  endtask

  task automatic dump_state();
    $display("ctx %p fwd %0d up %0d down %0d pending %p", u_dut.ctx_state_q, u_dut.fwd_ptr_q,
             u_dut.up_ptr_q, u_dut.down_ptr_q, u_dut.fwd_pending_q);
    $display("up state %s down state %s inv busy %0b sinv %0b open %p got %p size %p",
             u_dut.u_up.state_q.name(), u_dut.u_down.state_q.name(), u_dut.inv_busy,
             u_dut.sinv_active_q, batch_open, batch_got, batch_size);
  endtask

  task automatic finish_test();
    $display("tb_gv_finv: %0d bits, BATCH_MAX %0d, %0d inverses in %0d batches, %0d single", FE,
             BATCH_MAX, inverses_checked, batches_done, sinv_done);
    if (errors == 0) $display("PASS");
    else $display("FAIL (%0d errors)", errors);
    $finish;
  endtask

  // SEQUENCE
  int batch_count;
  int expected_fails;
  longint stream_start;
  int stream_inverses;

  initial begin
    if (!$value$plusargs("batches=%d", batch_count)) batch_count = 12;
    cycle = 0;
    errors = 0;
    flush = 1'b0;
    pass_start = 1'b0;
    den_valid = 1'b0;
    den_meta = '0;
    den_value = '0;
    sinv_req_valid = 1'b0;
    sinv_req_value = '0;
    sinv_wait = 1'b0;
    abort_input = 1'b0;
    next_batch = 0;
    compete_percent = 0;
    ready_percent = 100;
    gap_percent = 0;
    expected_fails = 0;
    den_refused = 0;
    for (int batch = 0; batch < BATCH_CTX; batch++) batch_open[batch] = 1'b0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (!idle) fail("not idle after reset");
    pass_start = 1'b1;
    @(negedge clk);
    pass_start = 1'b0;

    // Inversion latency on an idle multiplier, fix-up product included
    single_inversion(random_element());
    $display("tb_gv_finv: single inversion %0d cycles from request to response", sinv_latency);
    if (FE == 381 && sinv_latency > DESIGN_LIMIT) begin
      fail($sformatf("inversion takes %0d cycles, design limit %0d", sinv_latency, DESIGN_LIMIT));
    end
    single_inversion(ONE);
    single_inversion('0);

    // One slot, then one full batch
    send_batch(1, -1);
    wait_batches("single-slot batch");
    send_batch(BATCH_MAX, -1);
    wait_batches("full batch");
    $display("tb_gv_finv: full batch of %0d, close to last inverse %0d cycles", BATCH_MAX,
             last_batch_cycles);

    // Back-to-back full batches, no backpressure: sustained inverse rate
    stream_start = cycle;
    stream_inverses = inverses_checked;
    for (int batch = 0; batch < 4; batch++) send_batch(BATCH_MAX, -1);
    wait_batches("batch stream");
    $display("tb_gv_finv: %0d full batches, %0.3f inverses per cycle", 4,
             real'(inverses_checked - stream_inverses) / real'(cycle - stream_start));

    // Forward lanes starved behind busier clients still take every denominator
    compete_percent = 80;
    stream_start = cycle;
    for (int batch = 0; batch < BATCH_CTX; batch++) send_batch(BATCH_MAX, -1);
    $display("tb_gv_finv: %0d full batches taken in %0d cycles with %0d%% competition", BATCH_CTX,
             cycle - stream_start, compete_percent);
    if (cycle - stream_start > BATCH_CTX * (BATCH_MAX + 2)) begin
      fail($sformatf(
           "%0d full batches took %0d cycles to be accepted", BATCH_CTX, cycle - stream_start));
    end
    wait_batches("starved forward lanes");
    compete_percent = 0;

    // A zero denominator marks the window failed, the batch still completes
    send_batch(BATCH_MAX > 3 ? BATCH_MAX - 2 : 1, BATCH_MAX > 4 ? 2 : 0);
    expected_fails++;
    wait_batches("zero denominator");
    wait_idle("zero denominator");
    if (fail_pulses != expected_fails) begin
      fail($sformatf("%0d fail pulses, expected %0d", fail_pulses, expected_fails));
    end

    // Random traffic with competition, backpressure and single inversions
    compete_percent = 30;
    ready_percent = 60;
    gap_percent = 30;
    fork
      begin
        for (int batch = 0; batch < batch_count; batch++) send_batch(random_size(), -1);
      end
      begin
        for (int count = 0; count < 4; count++) begin
          repeat ($urandom_range(4000, 200)) @(negedge clk);
          single_inversion(random_element());
        end
      end
    join
    wait_batches("random traffic");
    wait_idle("random traffic");

    // Flush with batches in flight, then traffic again
    fork
      begin
        for (int batch = 0; batch < 3; batch++) send_batch(random_size(), -1);
      end
      begin
        repeat ($urandom_range(BATCH_MAX * 3, 20)) @(negedge clk);
        abort_input = 1'b1;
      end
    join
    flush = 1'b1;
    den_valid = 1'b0;
    @(negedge clk);
    wait_idle("flush");
    flush = 1'b0;
    abort_input = 1'b0;
    for (int batch = 0; batch < BATCH_CTX; batch++) batch_open[batch] = 1'b0;
    next_batch = 0;
    @(negedge clk);

    for (int batch = 0; batch < batch_count / 2 + 1; batch++) send_batch(random_size(), -1);
    single_inversion(random_element());
    wait_batches("traffic after flush");
    wait_idle("traffic after flush");

    if (fail_pulses != expected_fails) begin
      fail($sformatf("%0d fail pulses, expected %0d", fail_pulses, expected_fails));
    end
    if (!inv_idle) fail("inv_idle low at the end");
    if (den_refused != 0) fail($sformatf("%0d denominator offers refused", den_refused));
    finish_test();
  end

  initial begin
    #(TIMEOUT * 5.0);
    fail("global timeout");
    finish_test();
  end

endmodule
