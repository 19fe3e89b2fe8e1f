  // Upset targets are filled in once the engine's instance names are known.
  task automatic apply_upset(input int i);
    mismatch($sformatf("upset target %0d is not known to the testbench", actions[i].target));
    actions[i].done = 1'b1;
  endtask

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
