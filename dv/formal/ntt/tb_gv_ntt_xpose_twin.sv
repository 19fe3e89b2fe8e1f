module tb_gv_ntt_xpose_twin;
  import gv_ntt_pkg::*;

  localparam int FIELD_BITS = 64;
  localparam int SUB_LOG_MAX = 6;
  localparam int SLOT_BITS = 13;
  localparam int TAG_BITS = SLOT_BITS + 1;
  localparam int IDLE_LIMIT = 2000;

  // source matrix shapes (log_x, log_y): tiles 16 x 16, 16 x 8 and 8 x 16
  localparam int SHAPES = 6;
  localparam int SHAPE_X[SHAPES] = '{4, 4, 3, 6, 5, 3};
  localparam int SHAPE_Y[SHAPES] = '{4, 3, 4, 6, 3, 5};

  typedef logic [FIELD_BITS-1:0] elem_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic start = 1'b0;
  logic flush = 1'b0;
  logic [LOG_BITS-1:0] log_x = LOG_BITS'(4);
  logic [LOG_BITS-1:0] log_y = LOG_BITS'(4);
  logic [SLOT_BITS-1:0] count = '0;
  logic [SLOT_BITS-1:0] track = '0;
  logic in_valid = 1'b0;
  logic in_empty = 1'b0;
  elem_t in_data = '0;

  always #5 clk = !clk;

  gv_ntt_xpose_formal #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX),
      .TILE_LOG   ($clog2(TILE_SIDE)),
      .FLUSH      (1'b1),
      .SLOT_BITS  (SLOT_BITS)
  ) u_harness (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (start),
      .flush_i   (flush),
      .log_x_i   (log_x),
      .log_y_i   (log_y),
      .count_i   (count),
      .track_i   (track),
      .in_valid_i(in_valid),
      .in_empty_i(in_empty),
      .in_data_i (in_data)
  );

  // SCOREBOARD
  // Every data bit is compared, beyond the tag that the properties check.
  elem_t sent[$];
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
    for (int i = 0; !u_harness.idle; i++) begin
      if (i > IDLE_LIMIT) begin
        errors++;
        $error("transposer not idle %0d cycles after the flush", IDLE_LIMIT);
        return;
      end
      @(posedge clk);
    end
  endtask

  // One pass of whole polynomials, then empty slots, either until done_o or
  // cut short by a flush.
  task automatic run_pass(input int pass);
    int shape, size, total, bubble, cut, limit;
    logic epoch;
    shape = $urandom_range(SHAPES - 1);
    size = 1 << (SHAPE_X[shape] + SHAPE_Y[shape]);
    total = size * $urandom_range((size > 1024) ? 1 : 3, 1);
    bubble = $urandom_range(3) * 20;
    cut = ($urandom_range(4) == 0) ? $urandom_range(total) : -1;

    wait_idle();
    @(posedge clk);
    start <= 1'b1;
    log_x <= LOG_BITS'(SHAPE_X[shape]);
    log_y <= LOG_BITS'(SHAPE_Y[shape]);
    count <= SLOT_BITS'(total);
    track <= SLOT_BITS'($urandom_range(total - 1));
    epoch = !u_harness.epoch_q;
    sent.delete();
    @(posedge clk);
    start <= 1'b0;

    for (int i = 0; i < total && i != cut; i++) begin
      elem_t value = random_elem();
      value[TAG_BITS-1:0] = {epoch, SLOT_BITS'(i)};
      sent.push_back(value);
      slot(1'b0, value, bubble);
    end
    if (cut < 0 || cut == total) begin
      limit = 2 * size + 64;
      for (int i = 0; !u_harness.done; i++) begin
        if (i > limit) begin
          errors++;
          $error("pass %0d: no done_o within %0d empty slots", pass, limit);
          break;
        end
        slot(1'b1, random_elem(), bubble);
      end
    end
    @(posedge clk);
    in_valid <= 1'b0;
    if (cut >= 0) repeat ($urandom_range(64)) @(posedge clk);
    if (cut < 0 && u_harness.out_count_q != SLOT_BITS'(total)) begin
      errors++;
      $error("pass %0d: %0d of %0d elements left", pass, u_harness.out_count_q, total);
    end

    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
  endtask

  initial begin
    int passes;
    if (!$value$plusargs("passes=%d", passes)) passes = 200;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int pass = 0; pass < passes; pass++) begin
      run_pass(pass);
      if (pass == passes / 2) begin
        // reset between passes, with a tile of the last pass still inside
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
