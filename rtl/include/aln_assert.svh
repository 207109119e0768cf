// Assertion macros, off in synthesis
`ifndef ALN_ASSERT_SVH
`define ALN_ASSERT_SVH

`ifndef SYNTHESIS
`define ALN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");
`define ALN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");
`define ALN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`else
`define ALN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define ALN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define ALN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

// Handshake stability: payload holds while valid waits for ready
`define ALN_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `ALN_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`endif
