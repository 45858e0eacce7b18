// Assertion macros used in every module
`ifndef QAE_ASSERT_SVH
`define QAE_ASSERT_SVH

// Concurrent assertions are compiled out for synthesis and for Yosys reads.
`ifndef SYNTHESIS
`ifndef YOSYS

// Property holds on every clock edge out of reset
`define QAE_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed", `"name`");

// Signal has no X or Z bits out of reset
`define QAE_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `QAE_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid/ready: held valid stays valid and keeps its payload until taken
`define QAE_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_stable: assert property (@(posedge clk) disable iff (!rst_n) \
    (valid && !ready) |=> (valid && $stable(payload))) \
    else $error("handshake %s dropped or changed", `"name`");

// At most one bit set
`define QAE_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `QAE_ASSERT(name, $onehot0(sig), clk, rst_n)

// Cover point
`define QAE_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`else
`define QAE_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define QAE_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define QAE_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define QAE_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define QAE_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif
`else
`define QAE_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define QAE_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define QAE_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define QAE_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define QAE_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
