module tb_gv_fmul;
  import gv_pkg::*;

  `include "tb_curve.svh"

  localparam logic [FIELD_BITS-1:0] P_MOD = CURVE_P[FIELD_BITS-1:0];
  localparam logic [FIELD_BITS-1:0] MONT_ONE = CURVE_ONE[FIELD_BITS-1:0];
  localparam int CB = container_bits(FIELD_BITS);
  localparam int LATENCY = fmul_latency(FIELD_BITS);
  localparam int WIDE_BITS = 2 * CB + 8;
  localparam int CLIENTS = FMUL_CLIENTS;
  localparam int COMBOS = 3 * 2 * 5;
  localparam int EDGES = 8;
  localparam int MAX_CYCLES = 200000;
  localparam int LOAD_PERCENT[4] = '{15, 40, 75, 100};

  typedef logic [FIELD_BITS-1:0] elem_t;
  typedef logic [WIDE_BITS-1:0] wide_t;

  typedef struct {
    fmul_ctrl_t ctrl;
    elem_t a;
    elem_t b;
    elem_t c;
    elem_t d;
  } request_t;

  typedef struct {
    int client;
    logic [FMUL_TAG_BITS-1:0] tag;
    elem_t data;
    request_t request;
  } expect_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [CLIENTS-1:0] req_valid, req_ready, res_valid;
  fmul_ctrl_t [CLIENTS-1:0] req_ctrl;
  logic [CLIENTS-1:0][FIELD_BITS-1:0] req_a, req_b, req_c, req_d;
  logic [FMUL_TAG_BITS-1:0] res_tag;
  elem_t res_data;
  logic idle;

  always #5 clk = ~clk;

  gv_fmul #(
      .FIELD_BITS(FIELD_BITS),
      .P_MOD     (P_MOD),
      .P_NINV    (CURVE_NINV)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_ctrl_i (req_ctrl),
      .req_a_i    (req_a),
      .req_b_i    (req_b),
      .req_c_i    (req_c),
      .req_d_i    (req_d),
      .res_valid_o(res_valid),
      .res_tag_o  (res_tag),
      .res_data_o (res_data),
      .idle_o     (idle)
  );

  // REFERENCE ARITHMETIC
  function automatic elem_t mod_mul(input elem_t x, input elem_t y);
    return elem_t'((wide_t'(x) * wide_t'(y)) % wide_t'(P_MOD));
  endfunction

  function automatic elem_t mod_add(input elem_t x, input elem_t y);
    return elem_t'((wide_t'(x) + wide_t'(y)) % wide_t'(P_MOD));
  endfunction

  function automatic elem_t mod_sub(input elem_t x, input elem_t y);
    return elem_t'((wide_t'(x) + wide_t'(P_MOD) - wide_t'(y)) % wide_t'(P_MOD));
  endfunction

  function automatic elem_t mod_pow(input elem_t base, input elem_t exponent);
    elem_t result;
    result = elem_t'(1);
    for (int i = FIELD_BITS - 1; i >= 0; i--) begin
      result = mod_mul(result, result);
      if (exponent[i]) result = mod_mul(result, base);
    end
    return result;
  endfunction

  elem_t r_mod, r_inv;

  function automatic elem_t model(input request_t r);
    elem_t a_eff, b_eff, m;
    case (r.ctrl.pre)
      PRE_ADD: a_eff = mod_add(r.a, r.c);
      PRE_SUB: a_eff = mod_sub(r.a, r.c);
      default: a_eff = r.a;
    endcase
    b_eff = r.ctrl.square ? a_eff : r.b;
    m = mod_mul(mod_mul(a_eff, b_eff), r_inv);
    case (r.ctrl.post)
      POST_ADD: return mod_add(m, r.d);
      POST_SUB: return mod_sub(m, r.d);
      POST_RSUB: return mod_sub(r.d, m);
      POST_TRIPLE: return mod_add(mod_add(m, m), m);
      default: return m;
    endcase
  endfunction

  // STIMULUS
  elem_t edge_value[EDGES];

  localparam int RANDOM_WORDS = (FIELD_BITS + 95) / 32;

  function automatic elem_t random_bits();
    logic [32*RANDOM_WORDS-1:0] value;
    for (int i = 0; i < RANDOM_WORDS; i++) value[32*i+:32] = $urandom;
    return elem_t'(value);
  endfunction

  function automatic elem_t random_element();
    logic [32*RANDOM_WORDS-1:0] value;
    for (int i = 0; i < RANDOM_WORDS; i++) value[32*i+:32] = $urandom;
    return elem_t'(value % (32 * RANDOM_WORDS)'(P_MOD));
  endfunction

  // Random indices are drawn into a variable first, because a simulator may
  // evaluate an index expression once for every word of a wide select.
  function automatic elem_t pick_edge();
    int index;
    index = $urandom % EDGES;
    return edge_value[index];
  endfunction

  function automatic elem_t pick_operand(input int edge_percent);
    if (($urandom % 100) < edge_percent) return pick_edge();
    return random_element();
  endfunction

  // Operands the operation does not read get arbitrary bits, even above p.
  function automatic request_t make_request(input int combo, input elem_t a, input elem_t b,
                                            input elem_t c, input elem_t d);
    request_t r;
    r.ctrl.pre = fmul_pre_e'(combo / 10);
    r.ctrl.square = ((combo / 5) % 2) == 1;
    r.ctrl.post = fmul_post_e'(combo % 5);
    r.ctrl.tag = FMUL_TAG_BITS'($urandom);
    r.a = a;
    r.b = r.ctrl.square ? random_bits() : b;
    r.c = (r.ctrl.pre == PRE_PASS) ? random_bits() : c;
    r.d = (r.ctrl.post inside {POST_ADD, POST_SUB, POST_RSUB}) ? d : random_bits();
    return r;
  endfunction

  function automatic request_t random_request(input int edge_percent);
    return make_request(
        $urandom % COMBOS,
        pick_operand(
            edge_percent
        ),
        pick_operand(
            edge_percent
        ),
        pick_operand(
            edge_percent
        ),
        pick_operand(
            edge_percent)
    );
  endfunction

  // CLIENT STATE
  request_t directed[CLIENTS] [$];
  request_t current [CLIENTS];
  logic [CLIENTS-1:0] holding = '0, taken = '0;
  int valid_percent[CLIENTS];
  bit random_traffic;
  int edge_percent;

  // SCOREBOARD
  expect_t expected[int];
  int cycle, since_reset, errors, checked;
  int combo_seen [ COMBOS];
  int client_seen[CLIENTS];
  int accepted_in_window, window_cycles;
  bit in_reset = 1'b1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic check_outputs();
    if (idle !== (expected.num() == 0)) begin
      fail($sformatf("idle %b with %0d results in flight", idle, expected.num()));
    end
    if (expected.exists(cycle)) begin
      expect_t e;
      e = expected[cycle];
      if (res_valid !== CLIENTS'(1 << e.client)) begin
        fail($sformatf("res_valid %b, expected client %0d", res_valid, e.client));
      end
      if (res_tag !== e.tag) fail($sformatf("tag %h, expected %h", res_tag, e.tag));
      if (res_data !== e.data) begin
        fail($sformatf(
             "pre %0d square %0d post %0d a %h b %h c %h d %h: result %h, expected %h",
             e.request.ctrl.pre,
             e.request.ctrl.square,
             e.request.ctrl.post,
             e.request.a,
             e.request.b,
             e.request.c,
             e.request.d,
             res_data,
             e.data
             ));
      end
      expected.delete(cycle);
      checked++;
    end else if (res_valid !== '0) begin
      fail($sformatf("unexpected result on %b", res_valid));
    end
  endtask

  task automatic drive_requests();
    for (int k = 0; k < CLIENTS; k++) begin
      if (taken[k]) holding[k] = 1'b0;
      if (!holding[k] && !in_reset && ($urandom % 100) < valid_percent[k]) begin
        if (directed[k].size() > 0) begin
          current[k] = directed[k].pop_front();
          holding[k] = 1'b1;
        end else if (random_traffic) begin
          current[k] = random_request(edge_percent);
          holding[k] = 1'b1;
        end
      end
      req_valid[k] = holding[k];
      if (holding[k]) begin
        req_ctrl[k] = current[k].ctrl;
        req_a[k] = current[k].a;
        req_b[k] = current[k].b;
        req_c[k] = current[k].c;
        req_d[k] = current[k].d;
      end else begin
        req_ctrl[k] = fmul_ctrl_t'($bits(fmul_ctrl_t)'($urandom));
        req_a[k] = random_bits();
        req_b[k] = random_bits();
        req_c[k] = random_bits();
        req_d[k] = random_bits();
      end
    end
  endtask

  task automatic note_acceptances();
    logic higher;
    higher = 1'b0;
    taken  = '0;
    for (int k = 0; k < CLIENTS; k++) begin
      if (in_reset && req_ready[k] !== 1'b0) fail($sformatf("ready %0d high in reset", k));
      if (!in_reset && since_reset > 1 && req_ready[k] !== !higher) begin
        fail($sformatf("ready %0d is %b with a higher client valid %b", k, req_ready[k], higher));
      end
      higher = higher | req_valid[k];
      if (req_valid[k] && req_ready[k]) begin
        expect_t e;
        int combo;
        if (taken != '0) fail("two requests accepted in one cycle");
        taken[k] = 1'b1;
        e.client = k;
        e.tag = current[k].ctrl.tag;
        e.request = current[k];
        e.data = model(current[k]);
        expected[cycle+LATENCY] = e;
        combo = 10 * int'(current[k].ctrl.pre) + 5 * int'(current[k].ctrl.square) +
            int'(current[k].ctrl.post);
        combo_seen[combo]++;
        client_seen[k]++;
      end
    end
    if (taken != '0) accepted_in_window++;
    window_cycles++;
  endtask

  // CYCLE PROCESS
  // Outputs are checked and requests driven at the falling edge, and the
  // handshake is sampled just after, once ready has settled.
  always @(negedge clk) begin
    cycle++;
    since_reset++;
    check_outputs();
    drive_requests();
    #1;
    note_acceptances();
    if (in_reset && (idle !== 1'b1 || res_valid !== '0)) fail("busy or result in reset");
    if (cycle > MAX_CYCLES) begin
      $display("FAIL: no end after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Phase changes happen while the clock is high, away from the cycle process.
  task automatic run_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  function automatic bit directed_pending();
    for (int k = 0; k < CLIENTS; k++) begin
      if (directed[k].size() > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 4 * LATENCY) begin
      run_cycles(1);
      if (holding != '0 || expected.num() != 0 || directed_pending()) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic set_traffic(input int percent, input bit random, input int edges);
    for (int k = 0; k < CLIENTS; k++) valid_percent[k] = percent;
    random_traffic = random;
    edge_percent   = edges;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    in_reset = 1'b1;
    expected.delete();
    holding = '0;
    taken   = '0;
    for (int k = 0; k < CLIENTS; k++) directed[k].delete();
    run_cycles(cycles);
    rst_n = 1'b1;
    in_reset = 1'b0;
    since_reset = 0;
  endtask

  // PHASES
  initial begin
    int full_rate_percent;

    $display("tb_gv_fmul: %s, FIELD_BITS %0d, latency %0d", CURVE_NAME, FIELD_BITS, LATENCY);

    r_mod = elem_t'((wide_t'(1) << CB) % wide_t'(P_MOD));
    r_inv = mod_pow(r_mod, P_MOD - elem_t'(2));
    if (mod_mul(r_mod, r_inv) != elem_t'(1) || r_mod != MONT_ONE) begin
      $display("FAIL: reference constants inconsistent");
      $fatal(1);
    end

    edge_value[0] = '0;
    edge_value[1] = elem_t'(1);
    edge_value[2] = P_MOD - elem_t'(1);
    edge_value[3] = MONT_ONE;
    edge_value[4] = P_MOD - elem_t'(2);
    edge_value[5] = elem_t'(2);
    edge_value[6] = P_MOD >> 1;
    edge_value[7] = mod_sub('0, MONT_ONE);

    // a real falling edge, so that a random start state is reset at once
    #1 rst_n = 1'b0;
    set_traffic(0, 1'b0, 0);
    run_cycles(1);
    apply_reset(4);

    // every combination on every edge pair, spread over the clients
    set_traffic(70, 1'b0, 0);
    for (int combo = 0; combo < COMBOS; combo++) begin
      for (int i = 0; i < EDGES; i++) begin
        for (int j = 0; j < EDGES; j++) begin
          directed[(combo+i+j)%CLIENTS].push_back(
              make_request(combo, edge_value[i], edge_value[j], pick_edge(), pick_edge()));
        end
      end
    end
    drain();
    $display("directed edges done, %0d results", checked);

    // random traffic at several loads
    foreach (valid_percent[k]) valid_percent[k] = 0;
    for (int load = 0; load < 4; load++) begin
      set_traffic(LOAD_PERCENT[load], 1'b1, 20);
      for (int k = 0; k < CLIENTS; k++) valid_percent[k] = LOAD_PERCENT[load] - 5 * k;
      run_cycles(1200);
    end
    set_traffic(0, 1'b0, 0);
    drain();
    $display("random traffic done, %0d results", checked);

    // every client valid in every cycle
    set_traffic(100, 1'b1, 10);
    run_cycles(LATENCY);
    accepted_in_window = 0;
    window_cycles = 0;
    run_cycles(1000);
    full_rate_percent = 100 * accepted_in_window / window_cycles;
    if (accepted_in_window != window_cycles) begin
      fail($sformatf("full load took %0d requests in %0d cycles", accepted_in_window, window_cycles
           ));
    end
    $display("full load: %0d requests in %0d cycles", accepted_in_window, window_cycles);

    // reset with results in flight, then traffic again
    apply_reset(3);
    set_traffic(60, 1'b1, 20);
    run_cycles(800);
    set_traffic(0, 1'b0, 0);
    drain();

    for (int combo = 0; combo < COMBOS; combo++) begin
      if (combo_seen[combo] == 0) fail($sformatf("operation combination %0d never issued", combo));
    end
    for (int k = 0; k < CLIENTS; k++) begin
      if (client_seen[k] == 0) fail($sformatf("client %0d never accepted", k));
    end
    $display("results checked %0d, per client %0d %0d %0d %0d %0d, full load %0d%%", checked,
             client_seen[0], client_seen[1], client_seen[2], client_seen[3], client_seen[4],
             full_rate_percent);
    if (errors == 0 && checked > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
