  // Upsets of the engine's RAM words and products, placed by act lines of kind ACT_UPSET.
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
  localparam int UP_CORE_MUL = 16;
  localparam int UP_SCALE_DATA_MUL = 17;
  localparam int UP_SCALE_FACTOR_MUL = 18;
  localparam int UP_CHECK_MUL = 19;
  localparam int UP_CHECK_LANE_MUL = 20;
  localparam int UP_SCALE_OUT_MUL = 21;

  bit checks_held = 1'b0;
  int upsets_applied = 0;

  function automatic void upset_done(input int i, input string what);
    actions[i].done = 1'b1;
    upsets_applied++;
    $display("UPSET job=%0d attempt=%0d cycle=%0d %s", current_seq, attempt, cycle, what);
  endfunction

  // An upset whose job ends before its N-th write or product has missed, and is reported, so
  // that it never lands in a later job.
  function automatic bit upset_missed(input int i);
    if (current_seq == actions[i].seq) return 1'b0;
    mismatch($sformatf("upset %0d of job %0d met too few writes or products before the job ended",
                       i, actions[i].seq));
    actions[i].done = 1'b1;
    return 1'b1;
  endfunction

  // A forced product can leave the field's range, which the design's own assertions refuse, so
  // they are held off until the next descriptor read.
  always @(posedge clk)
    if (checks_held && u_harness.m_arvalid && u_harness.m_arready && u_harness.m_arid == 0) begin
      $asserton(0, u_harness.dut);
      checks_held = 1'b0;
    end

`ifdef GV_NTT_UPSETS
  localparam int UPSET_STAGE = SUB - 1;  // the stage with the longest delay line
  localparam int UPSET_BANK = 3;  // digit 0 of the h tables

  // A data RAM word is flipped two falling edges after the N-th write is seen, when it is in
  // the array and before its earliest read.
`define NTT_RAM_UPSET(NAME, PATH) \
  task automatic upset_``NAME(input int i); \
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
    PATH.u_ram.mem[slot] = PATH.u_ram.mem[slot] ^ actions[i].value; \
    upset_done(i, $sformatf("%s word %0d mask %h", `"NAME`", slot, actions[i].value)); \
    fork \
      watch_``NAME(slot); \
    join_none \
  endtask \
  task automatic watch_``NAME(input int slot); \
    for (int k = 0; k < 100_000 && rst_n; k++) begin \
      @(negedge clk); \
      if (PATH.rvalid_o && (PATH.corrected_o || PATH.uncorrectable_o)) begin \
        $display("NOTE cycle %0d: %s RAM reports a %s read", cycle, `"NAME`", \
                 PATH.corrected_o ? "corrected" : "lost"); \
        break; \
      end \
    end \
  endtask

  // A table word is flipped at once, at the word that the act line names.
`define NTT_TABLE_UPSET(NAME, PATH) \
  task automatic upset_``NAME(input int i); \
    PATH.u_ram.mem[actions[i].nth] = PATH.u_ram.mem[actions[i].nth] ^ actions[i].value; \
    upset_done(i, $sformatf("%s word %0d mask %h", `"NAME`", actions[i].nth, actions[i].value)); \
  endtask

  // A product is forced for one cycle at its N-th valid output. The force is released in the
  // inactive region of the next rising edge, so the following product is not held.
`define NTT_MUL_UPSET(NAME, PATH) \
  task automatic upset_``NAME(input int i); \
    int seen = 0; \
    logic [FE-1:0] value; \
    forever begin \
      @(negedge clk); \
      if (!rst_n || upset_missed(i)) return; \
      if (PATH.out_valid_o) begin \
        seen++; \
        if (seen >= actions[i].nth) break; \
      end \
    end \
    if (!checks_held) $assertoff(0, u_harness.dut); \
    checks_held = 1'b1; \
    value = PATH.product_o ^ actions[i].value[FE-1:0]; \
    upset_done(i, $sformatf("%s product %0d from %h to %h", `"NAME`", seen, PATH.product_o, value)); \
    force PATH.product_o = value; \
    @(posedge clk); \
    #0 release PATH.product_o; \
  endtask

  `NTT_RAM_UPSET(landing, u_harness.dut.u_fetch.u_land.u_ram)
  `NTT_RAM_UPSET(tile, u_harness.dut.u_xpose.u_ram)
  `NTT_RAM_UPSET(delay, u_harness.dut.u_core.g_stage[UPSET_STAGE].u_stage.g_shared.u_ram_delay)
  `NTT_RAM_UPSET(reorder, u_harness.dut.u_core.u_reorder.u_ram_reorder)
  `NTT_TABLE_UPSET(twiddle, u_harness.dut.u_core.g_stage[UPSET_STAGE].u_stage.g_product.u_ram_twiddle)
  `NTT_TABLE_UPSET(factor, u_harness.dut.u_scale.g_table[UPSET_BANK].u_ram)
  `NTT_TABLE_UPSET(factor_w, u_harness.dut.u_scale.g_table[0].u_ram)
  `NTT_TABLE_UPSET(weight, u_harness.dut.u_check.u_weight.g_region[0].u_ram)
  `NTT_RAM_UPSET(wbuf, u_harness.dut.u_store.u_ram)
  `NTT_RAM_UPSET(twiddle_build,
                 u_harness.dut.u_core.g_stage[UPSET_STAGE].u_stage.g_product.u_ram_twiddle)
  `NTT_RAM_UPSET(factor_w_build, u_harness.dut.u_scale.g_table[0].u_ram)
  `NTT_RAM_UPSET(scale_delay, u_harness.dut.u_scale.u_ram_delay)
  `NTT_RAM_UPSET(check_lane, u_harness.dut.u_check.u_ram_lane)
  `NTT_MUL_UPSET(core_mul, u_harness.dut.u_core.g_stage[UPSET_STAGE].u_stage.g_product.u_mul)
  `NTT_MUL_UPSET(scale_data_mul, u_harness.dut.u_scale.g_copy[0].u_copy.u_mul_data)
  `NTT_MUL_UPSET(scale_factor_mul, u_harness.dut.u_scale.g_copy[0].u_copy.u_mul_factor)
  `NTT_MUL_UPSET(check_mul, u_harness.dut.u_check.u_weight.u_mul_in)
  `NTT_MUL_UPSET(check_lane_mul, u_harness.dut.u_check.u_mul_lane)
  `NTT_MUL_UPSET(scale_out_mul, u_harness.dut.u_scale.g_copy[0].u_copy.u_mul_out)

  task automatic apply_upset(input int i);
    case (actions[i].target)
      UP_LANDING: upset_landing(i);
      UP_TILE: upset_tile(i);
      UP_DELAY: upset_delay(i);
      UP_REORDER: upset_reorder(i);
      UP_TWIDDLE: upset_twiddle(i);
      UP_FACTOR: upset_factor(i);
      UP_FACTOR_W: upset_factor_w(i);
      UP_TWIDDLE_BUILD: upset_twiddle_build(i);
      UP_FACTOR_W_BUILD: upset_factor_w_build(i);
      UP_WEIGHT: upset_weight(i);
      UP_WBUF: upset_wbuf(i);
      UP_SCALE_DELAY: upset_scale_delay(i);
      UP_CHECK_LANE: upset_check_lane(i);
      UP_CORE_MUL: upset_core_mul(i);
      UP_SCALE_DATA_MUL: upset_scale_data_mul(i);
      UP_SCALE_FACTOR_MUL: upset_scale_factor_mul(i);
      UP_CHECK_MUL: upset_check_mul(i);
      UP_CHECK_LANE_MUL: upset_check_lane_mul(i);
      UP_SCALE_OUT_MUL: upset_scale_out_mul(i);
      default: begin
        mismatch($sformatf("unknown upset target %0d", actions[i].target));
        actions[i].done = 1'b1;
      end
    endcase
  endtask
`else
  task automatic apply_upset(input int i);
    mismatch("an upset case needs a build with GV_NTT_UPSETS");
    actions[i].done = 1'b1;
  endtask
`endif

  // Upsets wait for their own trigger one at a time, in the order they were armed.
  initial begin : upset_engine
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      foreach (actions[i])
        if (actions[i].kind == ACT_UPSET && actions[i].armed && !actions[i].done &&
            actions[i].due <= cycle)
          apply_upset(i);
    end
  end
