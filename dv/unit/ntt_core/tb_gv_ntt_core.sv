`ifndef GV_NTT_FIELD_BITS
`define GV_NTT_FIELD_BITS 64
`endif
`ifndef GV_NTT_SUB_LOG_MAX
`define GV_NTT_SUB_LOG_MAX 6
`endif

module tb_gv_ntt_core;
  import gv_ntt_pkg::*;

  localparam int FIELD_BITS = `GV_NTT_FIELD_BITS;
  localparam int SUB_LOG_MAX = `GV_NTT_SUB_LOG_MAX;
  localparam int M_MAX = 1 << SUB_LOG_MAX;
  localparam int DRAIN_LIMIT = 4 * M_MAX + 4096;  // empty slots before a pass counts as hung
  localparam int IDLE_LIMIT = 4096;  // cycles from a flush or reset to idle
  localparam int READ_LIMIT = 64;  // cycles from a table read to its data
  localparam int FLUSH_GRACE = 1;  // edges after a flush in which an element may still leave
  localparam longint unsigned WATCHDOG = 64'd200_000_000;

  localparam int MODE_RUN = 0;
  localparam int MODE_FLUSH = 1;
  localparam int MODE_RESET = 2;

  typedef logic [FIELD_BITS-1:0] elem_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic start = 1'b0;
  pass_cfg_t cfg = '0;
  logic flush = 1'b0;
  logic idle;
  logic in_valid = 1'b0;
  logic in_empty = 1'b0;
  elem_t in_data = '0;
  logic out_valid, out_empty;
  elem_t out_data;
  logic tbl_we = 1'b0;
  table_ref_t tbl_wref = '0;
  elem_t tbl_wdata = '0;
  logic tbl_re = 1'b0;
  table_ref_t tbl_rref = '0;
  logic tbl_rvalid, tbl_rcorrected, tbl_rlost;
  elem_t tbl_rdata;
  pass_err_t err;
  logic ecc_corrected;

  always #5 clk = ~clk;

  gv_ntt_core #(
      .FIELD_BITS (FIELD_BITS),
      .SUB_LOG_MAX(SUB_LOG_MAX)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .start_i         (start),
      .cfg_i           (cfg),
      .flush_i         (flush),
      .idle_o          (idle),
      .in_valid_i      (in_valid),
      .in_empty_i      (in_empty),
      .in_data_i       (in_data),
      .out_valid_o     (out_valid),
      .out_empty_o     (out_empty),
      .out_data_o      (out_data),
      .tbl_we_i        (tbl_we),
      .tbl_wref_i      (tbl_wref),
      .tbl_wdata_i     (tbl_wdata),
      .tbl_re_i        (tbl_re),
      .tbl_rref_i      (tbl_rref),
      .tbl_rvalid_o    (tbl_rvalid),
      .tbl_rdata_o     (tbl_rdata),
      .tbl_rcorrected_o(tbl_rcorrected),
      .tbl_rlost_o     (tbl_rlost),
      .err_o           (err),
      .ecc_corrected_o (ecc_corrected)
  );

  // TEST STATE
  elem_t twiddle[$];
  elem_t expected[$];  // outputs of the running pass in natural order
  longint unsigned entered[$];  // cycle in which each element of the pass entered
  longint unsigned slot_cycles[$];  // cycle of every input slot of the pass
  longint slot_latency = -1;  // cycles from an input slot to its output slot
  longint latency;
  longint unsigned fill;
  int unsigned got;
  longint unsigned in_slots;
  longint unsigned out_slots;
  longint unsigned cycle;
  logic pass_open = 1'b0;  // outputs are checked against expected
  logic quiet = 1'b0;  // no element may leave
  int flush_edges;
  string stimulus = "reset";
  longint unsigned total_elements;
  int passes_run;

  // table read-back
  elem_t read_want[$];
  longint unsigned read_issued[$];
  longint read_latency = -1;

  task automatic fail(input string expected_text, input string seen_text);
    $display("TEST FAILED: %s, expected %s, seen %s", stimulus, expected_text, seen_text);
    $finish;
  endtask

  function automatic string position(input int unsigned index);
    int unsigned size = 1 << cfg.log_m;
    return $sformatf("row %0d element %0d", index / size, index % size);
  endfunction

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("the test to end", "the watchdog expire");

    if (rst_n) begin
      if (err != '0) fail("no pass error", $sformatf("err_o %b", err));
      if (ecc_corrected) fail("no corrected word", "ecc_corrected_o");
      if (tbl_rcorrected || tbl_rlost) fail("a clean table read", "a corrected or lost word");

      if (in_valid) begin
        in_slots <= in_slots + 1;
        slot_cycles.push_back(cycle);
      end
      if (out_valid) begin
        if (out_slots + 1 > in_slots + (in_valid ? 1 : 0))
          fail($sformatf("at most %0d output slots", in_slots), "one more");
        out_slots <= out_slots + 1;
      end

      // element k of row r leaves in output slot r * M + k + 2M - 1, and
      // every slot a fixed number of cycles after it came in, whatever the size
      if (out_valid && pass_open && flush_edges == 0 && out_slots < slot_cycles.size()) begin
        latency = longint'(cycle - slot_cycles[out_slots]);
        fill = (longint'(2) << cfg.log_m) - 1;
        if (slot_latency < 0) slot_latency = latency;
        else if (latency != slot_latency)
          fail($sformatf("output slot %0d %0d cycles after its input", out_slots, slot_latency),
               $sformatf("%0d cycles", latency));
        if (!out_empty && out_slots != got + fill)
          fail($sformatf("%s in output slot %0d", position(got), got + fill), $sformatf("slot %0d", out_slots));
        if (out_empty && out_slots >= fill && out_slots - fill < entered.size())
          fail($sformatf("%s in output slot %0d", position(int'(out_slots - fill)), out_slots), "an empty slot");
      end

      if (flush) flush_edges <= flush_edges + 1;
      if (out_valid && !out_empty) begin
        if (quiet || flush_edges > FLUSH_GRACE) fail("no element", $sformatf("element %h", out_data));
        else if (!pass_open || got >= expected.size())
          fail($sformatf("%0d elements", expected.size()), $sformatf("an extra element %h", out_data));
        else if (out_data !== expected[got])
          fail($sformatf("%s = %h", position(got), expected[got]), $sformatf("%h", out_data));
        got <= got + 1;
      end

      // an element inside the core for two cycles or more keeps it busy
      if (pass_open && flush_edges == 0 && got < entered.size() && entered[got] + 2 <= cycle && idle)
        fail($sformatf("idle_o low while %s is inside", position(got)), "idle_o high");

      if (tbl_rvalid) begin
        if (read_want.size() == 0) fail("no table read data", $sformatf("data %h", tbl_rdata));
        else begin
          if (read_latency < 0) read_latency = longint'(cycle - read_issued[0]);
          if (longint'(cycle - read_issued[0]) != read_latency)
            fail($sformatf("read data %0d cycles after the read", read_latency),
                 $sformatf("%0d cycles", cycle - read_issued[0]));
          if (tbl_rdata !== read_want[0])
            fail($sformatf("table word %h", read_want[0]), $sformatf("%h", tbl_rdata));
          void'(read_want.pop_front());
          void'(read_issued.pop_front());
        end
      end
    end
  end

  // TABLE PORT
  function automatic table_ref_t table_ref(input table_e id, input int bank, input int addr);
    table_ref_t ref_value;
    ref_value.table_id = id;
    ref_value.bank = TABLE_BANK_BITS'(bank);
    ref_value.addr = TABLE_ADDR_BITS'(addr);
    return ref_value;
  endfunction

  function automatic elem_t random_elem();
    elem_t value;
    for (int i = 0; i < FIELD_BITS; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  task automatic write_entry(input table_ref_t ref_value, input elem_t value);
    @(posedge clk);
    tbl_we <= 1'b1;
    tbl_wref <= ref_value;
    tbl_wdata <= value;
  endtask

  // Stage tables, then writes to the other units' tables on the same banks
  // and addresses, which the core must ignore.
  task automatic load_tables();
    int index = 0;
    stimulus = "twiddle table load";
    for (int stage = 0; stage < SUB_LOG_MAX; stage++)
      for (int i = 0; i < (1 << stage); i++) begin
        write_entry(table_ref(TBL_TWIDDLE, stage, i), twiddle[index]);
        index++;
      end
    for (int stage = 0; stage < SUB_LOG_MAX; stage++)
      for (int k = 0; k < 4; k++) begin
        int addr = $urandom_range((1 << stage) - 1);
        write_entry(table_ref(TBL_FACTOR, stage, addr), random_elem());
        write_entry(table_ref(TBL_WEIGHT, stage, addr), random_elem());
      end
    @(posedge clk);
    tbl_we <= 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Every stage word read back through the scrub port, with reads for the
  // other units mixed in that must get no answer.
  task automatic check_tables();
    int index = 0;
    stimulus = "twiddle table read-back";
    for (int stage = 0; stage < SUB_LOG_MAX; stage++)
      for (int i = 0; i < (1 << stage); i++) begin
        @(posedge clk);
        if ($urandom_range(7) == 0) begin
          tbl_re <= 1'b1;
          tbl_rref <= table_ref($urandom_range(1) ? TBL_FACTOR : TBL_WEIGHT, stage, i);
          @(posedge clk);
        end
        tbl_re <= 1'b1;
        tbl_rref <= table_ref(TBL_TWIDDLE, stage, i);
        read_want.push_back(twiddle[index]);
        read_issued.push_back(cycle + 1);
        index++;
        if ($urandom_range(3) == 0) begin
          @(posedge clk);
          tbl_re <= 1'b0;
        end
      end
    @(posedge clk);
    tbl_re <= 1'b0;
    for (int wait_cycles = 0; read_want.size() != 0; wait_cycles++) begin
      if (wait_cycles > READ_LIMIT) fail($sformatf("%0d more read answers", read_want.size()), "none");
      @(posedge clk);
    end
    repeat (READ_LIMIT) @(posedge clk);
  endtask

  // PASS CONTROL
  function automatic pass_cfg_t make_cfg(input int log_m, input logic inverse, input int count);
    pass_cfg_t value;
    // fields that the core does not use get random values
    value = '0;
    value.src = {$urandom(), $urandom()};
    value.dst = {$urandom(), $urandom()};
    value.base = factor_base_e'($urandom_range(3));
    value.exp_shift = LOG_BITS'($urandom_range(24));
    value.w_shift = LOG_BITS'($urandom_range(24));
    value.id = PASS_ONE;
    value.first = 1'b1;
    value.transpose = 1'b0;
    value.count = COUNT_BITS'(count);
    value.log_n = LOG_BITS'(log_m);
    value.log_m = LOG_BITS'(log_m);
    value.inverse = inverse;
    return value;
  endfunction

  task automatic wait_idle(input string after);
    for (int wait_cycles = 0; !idle; wait_cycles++) begin
      if (wait_cycles > IDLE_LIMIT) fail($sformatf("idle_o within %0d cycles of the %s", IDLE_LIMIT, after), "none");
      @(posedge clk);
    end
  endtask

  task automatic slot(input logic empty, input elem_t value, input int bubble);
    while ($urandom_range(99) < bubble) begin
      @(posedge clk);
      in_valid <= 1'b0;
      in_empty <= 1'b0;
      in_data <= random_elem();
    end
    @(posedge clk);
    in_valid <= 1'b1;
    in_empty <= empty;
    in_data <= empty ? random_elem() : value;
  endtask

  task automatic do_flush();
    @(posedge clk);
    in_valid <= 1'b0;
    flush <= 1'b1;
    repeat ($urandom_range(2)) @(posedge clk);
    @(posedge clk);
    flush <= 1'b0;
    @(posedge clk);
    wait_idle("flush");
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    pass_open = 1'b0;
    repeat ($urandom_range(4, 1)) @(negedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    quiet = 1'b1;
    wait_idle("reset");
  endtask

  task automatic run_pass(input int mode, input int log_m, input int inverse, input int rows,
                          input int bubble, input int cut, input elem_t inputs[$]);
    int size = 1 << log_m;
    int total = rows * size;
    int limit = (mode == MODE_RUN) ? total : cut;
    string direction = inverse ? "inverse" : "forward";

    stimulus = $sformatf("pass %0d: %s, log_m %0d, %0d rows, %0d%% bubbles", passes_run, direction, log_m,
                         rows, bubble);
    if (mode == MODE_FLUSH) stimulus = {stimulus, $sformatf(", flushed after %0d elements", cut)};
    if (mode == MODE_RESET) stimulus = {stimulus, $sformatf(", reset after %0d elements", cut)};

    // start
    @(posedge clk);
    start <= 1'b1;
    cfg <= make_cfg(log_m, inverse[0], total);
    got = 0;
    in_slots = 0;
    out_slots = 0;
    flush_edges = 0;
    entered.delete();
    slot_cycles.delete();
    quiet = 1'b0;
    pass_open = 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat ($urandom_range(3)) @(posedge clk);

    // elements, rows back to back
    for (int index = 0; index < limit; index++) begin
      slot(1'b0, inputs[index], bubble);
      entered.push_back(cycle + 1);
    end

    if (mode == MODE_RESET) begin
      repeat ($urandom_range(size)) @(posedge clk);
      do_reset();
      load_tables();
      passes_run++;
      return;
    end

    if (mode == MODE_FLUSH) begin
      @(posedge clk);
      in_valid <= 1'b0;
      repeat ($urandom_range(size)) @(posedge clk);
      do_flush();
      quiet = 1'b1;
      passes_run++;
      return;
    end

    // empty slots until every element has left
    for (int count = 0; got < total; count++) begin
      if (count > DRAIN_LIMIT)
        fail($sformatf("%0d elements within %0d empty slots", total, DRAIN_LIMIT),
             $sformatf("%0d", got));
      slot(1'b1, '0, bubble);
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat ($urandom_range(16)) @(posedge clk);
    do_flush();
    if (got != total) fail($sformatf("%0d elements", total), $sformatf("%0d", got));
    quiet = 1'b1;
    total_elements += total;
    passes_run++;
  endtask

  // CASE FILE
  initial begin
    string path, word;
    int fd, code, bits, sub, count, mode, log_m, inverse, rows, bubble, cut;
    elem_t value;
    elem_t inputs[$];

    if (!$value$plusargs("data=%s", path)) fail("a +data= folder", "none");
    fd = $fopen({path, "/vectors.txt"}, "r");
    if (fd == 0) fail($sformatf("%s/vectors.txt", path), "no file");

    // Reset falls before the first clock edge, so that flops with a random
    // start value are reset before any RAM check samples them.
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    wait_idle("reset");

    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) fail("an end line", "the end of the vector file");
      case (word)
        "cfg": begin
          code = $fscanf(fd, "%d %d", bits, sub);
          if (code != 2 || bits != FIELD_BITS || sub != SUB_LOG_MAX)
            fail($sformatf("vectors for FIELD_BITS %0d, SUB_LOG_MAX %0d", FIELD_BITS, SUB_LOG_MAX),
                 $sformatf("%0d, %0d", bits, sub));
        end
        "twiddle": begin
          code = $fscanf(fd, "%d", count);
          if (code != 1 || count != M_MAX - 1) fail($sformatf("%0d stage words", M_MAX - 1), $sformatf("%0d", count));
          for (int i = 0; i < count; i++) begin
            code = $fscanf(fd, "%h", value);
            if (code != 1) fail("a stage word", "a short twiddle line");
            twiddle.push_back(value);
          end
          load_tables();
          check_tables();
        end
        "pass": begin
          code = $fscanf(fd, "%d %d %d %d %d %d", mode, log_m, inverse, rows, bubble, cut);
          if (code != 6 || log_m < 1 || log_m > SUB_LOG_MAX) fail("a pass line", word);
          inputs.delete();
          expected.delete();
          for (int i = 0; i < rows << log_m; i++) begin
            code = $fscanf(fd, "%h", value);
            if (code != 1) fail("an input element", "a short pass");
            inputs.push_back(value);
          end
          for (int i = 0; i < rows << log_m; i++) begin
            code = $fscanf(fd, "%h", value);
            if (code != 1) fail("an expected element", "a short pass");
            expected.push_back(value);
          end
          run_pass(mode, log_m, inverse, rows, bubble, cut, inputs);
        end
        "end": begin
          stimulus = "final table read-back";
          check_tables();
          $display("METRIC ntt_core passes %0d elements %0d cycles %0d latency %0d", passes_run, total_elements,
               cycle, slot_latency);
          $display("TEST PASSED");
          $finish;
        end
        default: fail("a keyword", word);
      endcase
    end
  end

endmodule
