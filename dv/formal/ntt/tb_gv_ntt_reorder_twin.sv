module tb_gv_ntt_reorder_twin;
  import gv_ntt_pkg::*;

  localparam int FIELD_BITS = 64;
  localparam int SUB_LOG_MAX = 6;  // the layout build
  localparam int M_MAX = 1 << SUB_LOG_MAX;
  localparam int COUNT_BITS = 12;
  localparam int TAG_BITS = COUNT_BITS + 1;
  localparam int ROWS_MAX = 6;
  localparam int IDLE_LIMIT = 1000;

  typedef logic [FIELD_BITS-1:0] elem_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic start = 1'b0;
  logic flush = 1'b0;
  logic [LOG_BITS-1:0] log_m = LOG_BITS'(1);
  logic [COUNT_BITS-1:0] track = '0;
  logic in_valid = 1'b0;
  logic in_empty = 1'b0;
  elem_t in_data = '0;

  always #5 clk = !clk;

  gv_ntt_reorder_formal #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX),
      .FLUSH      (1'b1),
      .COUNT_BITS (COUNT_BITS)
  ) u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (start),
      .flush_i   (flush),
      .log_m_i   (log_m),
      .track_i   (track),
      .in_valid_i(in_valid),
      .in_empty_i(in_empty),
      .in_data_i (in_data)
  );

  // SCOREBOARD
  // Every data bit is compared, beyond the tag that the properties check.
  elem_t sent[$];
  int unsigned received;
  int errors = 0;
  longint unsigned checked = 0;

  always @(posedge clk) begin
    if (rst_n && u_harness.out_element && u_harness.open_q) begin
      if (int'(u_harness.source) >= sent.size() || u_harness.out_data !== sent[u_harness.source]) begin
        errors++;
        $error("output %0d: expected %h, seen %h", u_harness.out_count_q,
               (int'(u_harness.source) < sent.size()) ? sent[u_harness.source] : '0, u_harness.out_data);
      end
      checked++;
    end
  end

  // STIMULUS
  function automatic elem_t random_elem();
    return {$urandom(), $urandom()};
  endfunction

  task automatic slot(input logic empty, input elem_t value, input int bubble);
    while ($urandom_range(99) < bubble) begin
      @(posedge clk);
      in_valid <= 1'b0;
      in_data <= random_elem();
    end
    @(posedge clk);
    in_valid <= 1'b1;
    in_empty <= empty;
    in_data <= value;
  endtask

  task automatic wait_idle();
    for (int i = 0; u_harness.busy; i++) begin
      if (i > IDLE_LIMIT) begin
        errors++;
        $error("reorder still busy %0d cycles after the pass", IDLE_LIMIT);
        return;
      end
      @(posedge clk);
    end
  endtask

  // One pass: the lead of empty slots, whole rows, then empty slots, either
  // until every element has left or cut short by a flush.
  task automatic run_pass(input int pass);
    int size, rows, bubble, cut, drain;
    logic epoch;
    size = 1 << $urandom_range(SUB_LOG_MAX, 1);
    rows = $urandom_range(ROWS_MAX, 1);
    bubble = $urandom_range(3) * 20;
    cut = ($urandom_range(3) == 0) ? $urandom_range(rows * size) : -1;
    drain = (cut < 0) ? size + 8 + $urandom_range(size) : $urandom_range(size);

    wait_idle();
    @(posedge clk);
    start <= 1'b1;
    log_m <= LOG_BITS'($clog2(size));
    track <= COUNT_BITS'($urandom_range(rows * size - 1));
    epoch = !u_harness.epoch_q;
    sent.delete();
    @(posedge clk);
    start <= 1'b0;

    for (int i = 0; i < size - 1; i++) slot(1'b1, random_elem(), bubble);
    for (int i = 0; i < rows * size && i != cut; i++) begin
      elem_t value = random_elem();
      value[TAG_BITS-1:0] = {epoch, COUNT_BITS'(i)};
      sent.push_back(value);
      slot(1'b0, value, bubble);
    end
    if (cut < 0 || cut == rows * size) for (int i = 0; i < drain; i++) slot(1'b1, random_elem(), bubble);
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (4) @(posedge clk);
    if (cut < 0 && u_harness.out_count_q != COUNT_BITS'(rows * size)) begin
      errors++;
      $error("pass %0d: %0d of %0d elements left", pass, u_harness.out_count_q, rows * size);
    end

    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
  endtask

  initial begin
    int passes;
    if (!$value$plusargs("passes=%d", passes)) passes = 1000;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int pass = 0; pass < passes; pass++) begin
      run_pass(pass);
      if (pass == passes / 2) begin
        // reset between passes, with the buffer holding a cut pass
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    wait_idle();
    $display("twin: %0d passes, %0d elements checked", passes, checked);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors in %0d checked elements", errors, checked);
    $finish;
  end

endmodule
