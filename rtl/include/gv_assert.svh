// Assertion macros shared by every module.
`ifndef GV_ASSERT_SVH
`define GV_ASSERT_SVH

`ifndef SYNTHESIS
`define GV_ASSERT_ON
`endif

`ifdef GV_ASSERT_ON

// Concurrent property, checked outside reset
`define GV_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// Signal has no X or Z outside reset
`define GV_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `GV_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid holds and payload stays stable until accepted
`define GV_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `GV_ASSERT_HANDSHAKE_WITHDRAW(name, valid, ready, payload, 1'b0, clk, rst_n)

// As above, but the sender may drop the request in a cycle in which withdraw is high
`define GV_ASSERT_HANDSHAKE_WITHDRAW(name, valid, ready, payload, withdraw, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) || (withdraw))) \
    else $error("%m: %s valid dropped before ready", `"name`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ($stable(payload) || (withdraw))) \
    else $error("%m: %s payload changed before ready", `"name`"); \
  name``_known: assert property (@(posedge clk) disable iff (!(rst_n)) \
    !$isunknown(valid) && (!(valid) || !$isunknown(payload))) \
    else $error("%m: %s unknown valid or payload", `"name`");

// Immediate check for combinational invariants
`define GV_ASSERT_COMB(name, expr, rst_n = rst_ni) \
  always_comb begin \
    if (rst_n === 1'b1) begin \
      name: assert (expr) else $error("%m: %s", `"name`"); \
    end \
  end

`define GV_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define GV_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define GV_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define GV_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define GV_ASSERT_HANDSHAKE_WITHDRAW(name, valid, ready, payload, withdraw, clk = clk_i, rst_n = rst_ni)
`define GV_ASSERT_COMB(name, expr, rst_n = rst_ni)
`define GV_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
