  // Upsets of the engine's RAM words and products, placed by act lines of kind ACT_UPSET.
  // The act line's address field is the unit: the stage counted down from the top stage, the
  // scaling copy, the factor bank counted from digit 0 of the h tables, or the weight region.
  // Inner paths are compiled only with GV_NTT_UPSETS, for the build that the upset cases use.
  localparam int UP_LANDING = 0;
  localparam int UP_TILE = 1;
  localparam int UP_DELAY = 2;
  localparam int UP_REORDER = 3;
  localparam int UP_TWIDDLE = 4;
  localparam int UP_FACTOR = 5;
  localparam int UP_WEIGHT = 6;
  localparam int UP_WBUF = 7;
  localparam int UP_SCALE_DELAY = 8;
  localparam int UP_CHECK_LANE = 9;
  localparam int UP_FACTOR_W = 10;
  localparam int UP_TWIDDLE_BUILD = 11;
  localparam int UP_FACTOR_W_BUILD = 12;
  localparam int UP_DELAY_DIFF = 13;
  localparam int UP_FACTOR_BUILD = 14;
  localparam int UP_WEIGHT_BUILD = 15;
  localparam int UP_CORE_MUL = 16;
  localparam int UP_SCALE_DATA_MUL = 17;
  localparam int UP_SCALE_FACTOR_MUL = 18;
  localparam int UP_CHECK_MUL = 19;
  localparam int UP_CHECK_LANE_MUL = 20;
  localparam int UP_SCALE_OUT_MUL = 21;
  localparam int UP_SETUP_MUL = 22;
  localparam int UP_BUILD_STUCK = 23;

  localparam int UP_H_BANK = 3;  // digit 0 of the h tables
  localparam int UP_FACTOR_BANKS = 9;
  localparam int UP_WEIGHT_REGIONS = 2;
  localparam int UP_MUL_LATENCY = gv_ntt_pkg::mont_latency(FE);
  // Same rule as the core stage: spans from this one up keep one delay RAM, shorter ones two.
  localparam int UP_SHARED_MIN_SPAN = 6 + gv_pkg::MODADD_LATENCY;

  bit checks_held = 1'b0;
  int upsets_applied = 0;
  bit upset_census = $test$plusargs("upset_census");  // count writes and products of every place
  int upset_flip_bit[int];  // bit index of a campaign upset, by action, for words past 256 bits

  // The running upset, handed to the hook of its place
  int upset_slot = -1;
  bit upset_busy = 1'b0;
  bit upset_claimed = 1'b0;
  event upset_go;

  function automatic void upset_done(input int i, input string what);
    actions[i].done = 1'b1;
    upsets_applied++;
    $display("UPSET job=%0d attempt=%0d cycle=%0d %s", current_seq, attempt, cycle, what);
  endfunction

  // An upset of a job whose record is written before its N-th write or product has missed, and
  // is reported, so that it never lands in a later job. An upset of the reset-time build misses
  // once the first job starts.
  function automatic bit upset_missed(input int i);
    if (actions[i].seq < 0 ? current_seq < 0 : !job_end.exists(actions[i].seq)) return 1'b0;
    mismatch($sformatf("upset %0d of job %0d met too few writes or products before the job ended",
                       i, actions[i].seq));
    actions[i].done = 1'b1;
    return 1'b1;
  endfunction

  function automatic bit upset_mine(input int target, input int unit);
    return upset_slot >= 0 && actions[upset_slot].target == target &&
        int'(actions[upset_slot].addr) == unit;
  endfunction

  // A forced product can leave the field's range, which the assertions of the units that carry
  // field values refuse, so their assert directives are held off until the next descriptor read.
  // Their cover directives and every other unit's assertions stay on, so that a record reason
  // reached through the upset is counted.
  // The control arguments are literals, because Verilator takes no constant names there: 4 is
  // off and 3 on, 15 every concurrent, immediate and deferred assertion, and 1 the assert
  // directive alone. Verilator ignores the scopes and holds every assert directive.
  function automatic void hold_range_checks();
    if (checks_held) return;
    $assertcontrol(4, 15, 1, 0, u_harness.dut.u_scale,
                   u_harness.dut.u_core, u_harness.dut.u_check, u_harness.dut.u_setup);
    checks_held = 1'b1;
  endfunction

  always @(posedge clk)
    if (checks_held && u_harness.m_arvalid && u_harness.m_arready && u_harness.m_arid == 0) begin
      $assertcontrol(3, 15, 1, 0, u_harness.dut.u_scale,
                     u_harness.dut.u_core, u_harness.dut.u_check, u_harness.dut.u_setup);
      checks_held = 1'b0;
    end

  // The host's write that clears STATUS.PFAULT, seen the cycle before it takes effect
  function automatic bit pfault_clear_seen();
    return s_wvalid && s_wready && s_awaddr == AXIL_ADDR_BITS'(header("REG_STATUS")) &&
        (s_wdata & header("STATUS_PFAULT")) != 0;
  endfunction

  // CAMPAIGN TRIAL
  // +upset=TARGET,UNIT,NTH,BIT adds one upset counted from the release of the first reset, for
  // job 0. +upset_census prints the number of writes or products of every place at the end.
  initial begin : upset_plusargs
    string text;
    action_t act;
    int target, unit, nth, bit_index;
    if ($value$plusargs("upset=%s", text)) begin
      if ($sscanf(text, "%d,%d,%d,%d", target, unit, nth, bit_index) != 4)
        finish_test($sformatf("bad +upset=%s", text));
      act.kind = ACT_UPSET;
      act.seq = 0;
      act.event_kind = EV_RESET;
      act.pass = 0;
      act.delay = 0;
      act.addr = unit;
      act.value = '0;
      act.value[bit_index] = 1'b1;
      act.target = target;
      act.nth = nth;
      act.armed = 1'b0;
      act.done = 1'b0;
      act.due = 0;
      actions.push_back(act);
      upset_flip_bit[actions.size()-1] = bit_index;
    end
  end

`ifdef GV_NTT_UPSETS
  // A data RAM word is flipped two falling edges after the N-th write is seen, when it is in
  // the array and before its earliest read.
`define NTT_RAM_UPSET(TARGET, UNIT, LABEL, PATH) \
  task automatic upset_ram(input int i); \
    int seen = 0; \
    int slot; \
    forever begin \
      @(negedge clk); \
      if (!rst_n || upset_missed(i)) return; \
      if (PATH.we_i) begin \
        seen++; \
        if (seen >= actions[i].nth) begin \
          slot = int'(PATH.waddr_i); \
          break; \
        end \
      end \
    end \
    repeat (2) @(negedge clk); \
    if (upset_flip_bit.exists(i)) \
      PATH.u_ram.mem[slot][upset_flip_bit[i]] = !PATH.u_ram.mem[slot][upset_flip_bit[i]]; \
    else PATH.u_ram.mem[slot] = PATH.u_ram.mem[slot] ^ actions[i].value; \
    upset_done(i, $sformatf("%s word %0d %s", LABEL, slot, upset_flip_bit.exists(i) ? \
                            $sformatf("bit %0d", upset_flip_bit[i]) : \
                            $sformatf("mask %h", actions[i].value))); \
    fork \
      watch_ram(slot); \
    join_none \
  endtask \
  task automatic watch_ram(input int slot); \
    for (int k = 0; k < 100_000 && rst_n; k++) begin \
      @(negedge clk); \
      if (PATH.rvalid_o && (PATH.corrected_o || PATH.uncorrectable_o)) begin \
        $display("NOTE cycle %0d: %s RAM reports a %s read", cycle, LABEL, \
                 PATH.corrected_o ? "corrected" : "lost"); \
        break; \
      end \
    end \
  endtask \
  initial forever begin \
    @(upset_go); \
    if (upset_mine(TARGET, UNIT)) begin \
      upset_claimed = 1'b1; \
      upset_ram(upset_slot); \
      upset_busy = 1'b0; \
    end \
  end \
  longint unsigned census_events = 0; \
  initial \
    if (upset_census) \
      forever begin \
        @(negedge clk); \
        if (!rst_n) census_events = 0; \
        else if (PATH.we_i) census_events++; \
      end \
  final if (upset_census) \
    $display("PLACE target=%0d unit=%0d events=%0d bits=%0d name=%s", TARGET, UNIT, \
             census_events, $bits(PATH.u_ram.mem[0]), LABEL);

  // A table word is flipped at once, at the word that the act line names.
`define NTT_TABLE_UPSET(TARGET, UNIT, LABEL, PATH) \
  initial forever begin \
    @(upset_go); \
    if (upset_mine(TARGET, UNIT)) begin \
      automatic int i = upset_slot; \
      upset_claimed = 1'b1; \
      PATH.u_ram.mem[actions[i].nth] = PATH.u_ram.mem[actions[i].nth] ^ actions[i].value; \
      upset_done(i, $sformatf("%s word %0d mask %h", LABEL, actions[i].nth, actions[i].value)); \
      upset_busy = 1'b0; \
    end \
  end

  // A product is forced for one cycle at its N-th valid output that meets WHEN. The force is
  // released in the inactive region of the next rising edge, so the following product is not
  // held.
`define NTT_MUL_UPSET(TARGET, UNIT, LABEL, PATH, WHEN) \
  task automatic upset_mul(input int i); \
    int seen = 0; \
    logic [FE-1:0] value; \
    forever begin \
      @(negedge clk); \
      if (!rst_n || upset_missed(i)) return; \
      if (PATH.out_valid_o && (WHEN)) begin \
        seen++; \
        if (seen >= actions[i].nth) break; \
      end \
    end \
    hold_range_checks(); \
    value = PATH.product_o ^ actions[i].value[FE-1:0]; \
    upset_done(i, $sformatf("%s product %0d from %h to %h", LABEL, seen, PATH.product_o, value)); \
    force PATH.product_o = value; \
    @(posedge clk); \
    #0 release PATH.product_o; \
  endtask \
  initial forever begin \
    @(upset_go); \
    if (upset_mine(TARGET, UNIT)) begin \
      upset_claimed = 1'b1; \
      upset_mul(upset_slot); \
      upset_busy = 1'b0; \
    end \
  end \
  longint unsigned census_events = 0; \
  initial \
    if (upset_census) \
      forever begin \
        @(negedge clk); \
        if (!rst_n) census_events = 0; \
        else if (PATH.out_valid_o && (WHEN)) census_events++; \
      end \
  final if (upset_census) \
    $display("PLACE target=%0d unit=%0d events=%0d bits=%0d name=%s", TARGET, UNIT, \
             census_events, FE, LABEL);

  // A copy's build products all disagree from the arming until the host's N-th write that
  // clears STATUS.PFAULT, so that every build of a compared table fails in that time.
`define NTT_STUCK_UPSET(TARGET, UNIT, LABEL, PATH, WHEN) \
  task automatic upset_stuck(input int i); \
    int clears = 0; \
    int spoiled = 0; \
    logic [FE-1:0] value; \
    upset_done(i, $sformatf("%s stuck until PFAULT is cleared %0d times", LABEL, actions[i].nth)); \
    while (clears < actions[i].nth && rst_n) begin \
      @(negedge clk); \
      if (pfault_clear_seen()) begin \
        clears++; \
        $display("NOTE cycle %0d: PFAULT clear %0d, %0d build products spoiled so far", cycle, \
                 clears, spoiled); \
        @(posedge clk); \
        continue; \
      end \
      if (PATH.out_valid_o && (WHEN)) begin \
        spoiled++; \
        hold_range_checks(); \
        value = PATH.product_o ^ actions[i].value[FE-1:0]; \
        force PATH.product_o = value; \
        @(posedge clk); \
        #0 release PATH.product_o; \
      end \
    end \
    $display("NOTE cycle %0d: %s fault removed after %0d spoiled products", cycle, LABEL, \
             spoiled); \
  endtask \
  initial forever begin \
    @(upset_go); \
    if (upset_mine(TARGET, UNIT)) begin \
      automatic int i = upset_slot; \
      upset_claimed = 1'b1; \
      upset_busy = 1'b0; \
      upset_stuck(i); \
    end \
  end

  function automatic string up_bank_name(input int bank);
    return $sformatf("%s digit %0d", bank < 3 ? "w" : bank < 6 ? "h" : "h^-1", bank % 3);
  endfunction

  // CORE STAGES
  for (genvar s = 0; s < SUB; s++) begin : g_up_stage
    localparam int UNIT = SUB - 1 - s;

    if ((1 << s) >= UP_SHARED_MIN_SPAN) begin : g_shared
      if (1) begin : g_delay
        `NTT_RAM_UPSET(UP_DELAY, UNIT, $sformatf("stage %0d delay", s),
                       u_harness.dut.u_core.g_stage[s].u_stage.g_shared.u_ram_delay)
      end
    end else begin : g_split
      if (1) begin : g_first
        `NTT_RAM_UPSET(UP_DELAY, UNIT, $sformatf("stage %0d first operand", s),
                       u_harness.dut.u_core.g_stage[s].u_stage.g_split.u_ram_first)
      end
      if (1) begin : g_diff
        `NTT_RAM_UPSET(UP_DELAY_DIFF, UNIT, $sformatf("stage %0d difference", s),
                       u_harness.dut.u_core.g_stage[s].u_stage.g_split.u_ram_diff)
      end
    end

    if (s > 0) begin : g_product
      if (1) begin : g_twiddle
        `NTT_TABLE_UPSET(UP_TWIDDLE, UNIT, $sformatf("stage %0d twiddle", s),
                         u_harness.dut.u_core.g_stage[s].u_stage.g_product.u_ram_twiddle)
      end
      if (1) begin : g_twiddle_build
        `NTT_RAM_UPSET(UP_TWIDDLE_BUILD, UNIT, $sformatf("stage %0d twiddle", s),
                       u_harness.dut.u_core.g_stage[s].u_stage.g_product.u_ram_twiddle)
      end
      if (1) begin : g_mul
        `NTT_MUL_UPSET(UP_CORE_MUL, UNIT, $sformatf("stage %0d butterfly", s),
                       u_harness.dut.u_core.g_stage[s].u_stage.g_product.u_mul, 1'b1)
      end
    end
  end

  // FACTOR TABLES
  // Unit u of the factor targets is bank (3 + u) mod 9, so that unit 0 stays digit 0 of the h
  // tables. The w targets name the bank itself.
  for (genvar b = 0; b < UP_FACTOR_BANKS; b++) begin : g_up_bank
    localparam int UNIT = (b + UP_FACTOR_BANKS - UP_H_BANK) % UP_FACTOR_BANKS;

    if (1) begin : g_table
      `NTT_TABLE_UPSET(UP_FACTOR, UNIT, {up_bank_name(b), " table"},
                       u_harness.dut.u_scale.g_table[b].u_ram)
    end
    if (1) begin : g_build
      `NTT_RAM_UPSET(UP_FACTOR_BUILD, UNIT, {up_bank_name(b), " table"},
                     u_harness.dut.u_scale.g_table[b].u_ram)
    end
    if (b < 3) begin : g_w
      if (1) begin : g_table
        `NTT_TABLE_UPSET(UP_FACTOR_W, b, {up_bank_name(b), " table"},
                         u_harness.dut.u_scale.g_table[b].u_ram)
      end
      if (1) begin : g_build
        `NTT_RAM_UPSET(UP_FACTOR_W_BUILD, b, {up_bank_name(b), " table build"},
                       u_harness.dut.u_scale.g_table[b].u_ram)
      end
    end
  end

  // WEIGHTS
  for (genvar r = 0; r < UP_WEIGHT_REGIONS; r++) begin : g_up_weight

    if (1) begin : g_table
      `NTT_TABLE_UPSET(UP_WEIGHT, r, $sformatf("weight region %0d", r),
                       u_harness.dut.u_check.u_weight.g_region[r].u_ram)
    end
    if (1) begin : g_build
      `NTT_RAM_UPSET(UP_WEIGHT_BUILD, r, $sformatf("weight region %0d", r),
                     u_harness.dut.u_check.u_weight.g_region[r].u_ram)
    end
  end

  // SCALING COPIES
  for (genvar c = 0; c < 2; c++) begin : g_up_copy

    if (1) begin : g_data
      `NTT_MUL_UPSET(UP_SCALE_DATA_MUL, c, $sformatf("scaling copy %0d data", c),
                     u_harness.dut.u_scale.g_copy[c].u_copy.u_mul_data, 1'b1)
    end
    if (1) begin : g_factor
      `NTT_MUL_UPSET(UP_SCALE_FACTOR_MUL, c, $sformatf("scaling copy %0d factor", c),
                     u_harness.dut.u_scale.g_copy[c].u_copy.u_mul_factor, 1'b1)
    end
    if (1) begin : g_out
      `NTT_MUL_UPSET(UP_SCALE_OUT_MUL, c, $sformatf("scaling copy %0d output", c),
                     u_harness.dut.u_scale.g_copy[c].u_copy.u_mul_out, 1'b1)
    end
    if (1) begin : g_setup
      `NTT_MUL_UPSET(UP_SETUP_MUL, c, $sformatf("scaling copy %0d build", c),
                     u_harness.dut.u_scale.g_copy[c].u_copy.u_mul_factor,
                     u_harness.dut.u_scale.g_copy[c].u_copy.build_q[UP_MUL_LATENCY+1])
    end
    if (1) begin : g_stuck
      `NTT_STUCK_UPSET(UP_BUILD_STUCK, c, $sformatf("scaling copy %0d build", c),
                       u_harness.dut.u_scale.g_copy[c].u_copy.u_mul_factor,
                       u_harness.dut.u_scale.g_copy[c].u_copy.build_q[UP_MUL_LATENCY+1])
    end
  end

  // SINGLE RAMS AND PRODUCTS
  if (1) begin : g_up_landing
    `NTT_RAM_UPSET(UP_LANDING, 0, "landing", u_harness.dut.u_fetch.u_land.u_ram)
  end
  if (1) begin : g_up_tile
    `NTT_RAM_UPSET(UP_TILE, 0, "tile", u_harness.dut.u_xpose.u_ram)
  end
  if (1) begin : g_up_reorder
    `NTT_RAM_UPSET(UP_REORDER, 0, "reorder", u_harness.dut.u_core.u_reorder.u_ram_reorder)
  end
  if (1) begin : g_up_wbuf
    `NTT_RAM_UPSET(UP_WBUF, 0, "write buffer", u_harness.dut.u_store.u_ram)
  end
  if (1) begin : g_up_scale_delay
    `NTT_RAM_UPSET(UP_SCALE_DELAY, 0, "scaling delay", u_harness.dut.u_scale.u_ram_delay)
  end
  if (1) begin : g_up_check_lane
    `NTT_RAM_UPSET(UP_CHECK_LANE, 0, "checksum lane", u_harness.dut.u_check.u_ram_lane)
  end
  if (1) begin : g_up_check_mul
    `NTT_MUL_UPSET(UP_CHECK_MUL, 0, "checksum input", u_harness.dut.u_check.u_weight.u_mul_in,
                   1'b1)
  end
  if (1) begin : g_up_check_lane_mul
    `NTT_MUL_UPSET(UP_CHECK_LANE_MUL, 0, "checksum Horner", u_harness.dut.u_check.u_mul_lane,
                   1'b1)
  end

  localparam bit UPSET_HOOKS = 1'b1;
`else
  localparam bit UPSET_HOOKS = 1'b0;
`endif

  // Upsets wait for their own trigger one at a time, in the order they were armed, and each is
  // taken by the hook of its place.
  initial begin : upset_engine
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      foreach (actions[i])
        if (actions[i].kind == ACT_UPSET && actions[i].armed && !actions[i].done &&
            actions[i].due <= cycle) begin
          if (!UPSET_HOOKS) begin
            mismatch("an upset case needs a build with GV_NTT_UPSETS");
            actions[i].done = 1'b1;
            continue;
          end
          upset_slot = i;
          upset_busy = 1'b1;
          upset_claimed = 1'b0;
          ->upset_go;
          #0;
          if (!upset_claimed) begin
            mismatch($sformatf("no upset place of target %0d unit %0d", actions[i].target,
                               actions[i].addr));
            actions[i].done = 1'b1;
            upset_busy = 1'b0;
          end
          wait (!upset_busy);
          upset_slot = -1;
        end
    end
  end

  // HUNG UNIT
  // An act line of kind ACT_HANG holds the checksum unit's idle report low from its trigger
  // until the host's NTH write that clears STATUS.PFAULT, so that a flush cannot end.
  localparam int ACT_HANG = 6;

`ifdef GV_NTT_UPSETS
  task automatic hang_unit(input int i);
    int clears = 0;
    $display("NOTE cycle %0d: checksum unit hung until PFAULT is cleared %0d times", cycle,
             actions[i].nth);
    force u_harness.dut.check_idle = 1'b0;
    while (clears < actions[i].nth && rst_n) begin
      @(negedge clk);
      if (pfault_clear_seen()) begin
        clears++;
        @(posedge clk);
      end
    end
    release u_harness.dut.check_idle;
    $display("NOTE cycle %0d: checksum unit released", cycle);
  endtask
`endif

  initial begin : hang_engine
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      foreach (actions[i])
        if (actions[i].kind == ACT_HANG && actions[i].armed && !actions[i].done &&
            actions[i].due <= cycle) begin
          actions[i].done = 1'b1;
`ifdef GV_NTT_UPSETS
          hang_unit(i);
`else
          mismatch("a hung unit needs a build with GV_NTT_UPSETS");
`endif
        end
    end
  end
