`ifndef FK_ASSERT_SVH
`define FK_ASSERT_SVH

// assertions are left out of synthesis
`ifndef SYNTHESIS
`define FK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define FK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `FK_ASSERT(name, !$isunknown(sig), clk, rst_n)

// payload held and valid kept until accepted
`define FK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `FK_ASSERT(name``_hold, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`define FK_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $error("%m: %s", `"name`"); \
  end
`else
`define FK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define FK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define FK_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define FK_ASSERT_INIT(name, prop)
`endif

`endif
