// Assertion macros of Autun-QCU
`ifndef AQ_ASSERT_SVH
`define AQ_ASSERT_SVH

// Assertions are left out of synthesis and of the formal harness reads
`ifndef SYNTHESIS
`define AQ_ASSERTIONS_ON
`endif

`ifdef AQ_ASSERTIONS_ON

// Concurrent property, checked out of reset
`define AQ_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

// Signal carries no X or Z out of reset
`define AQ_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `AQ_ASSERT(name, !$isunknown(sig), clk, rst_n)

// At most one bit set
`define AQ_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `AQ_ASSERT(name, $onehot0(sig), clk, rst_n)

// Valid held until ready, payload stable meanwhile
`define AQ_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  `AQ_ASSERT(name``_held, (valid) && !(ready) |=> (valid), clk, rst_n) \
  `AQ_ASSERT(name``_stable, (valid) && !(ready) |=> $stable(payload), clk, rst_n)

// Cover point
`define AQ_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Elaboration-time check
`define AQ_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("static assertion %s failed", `"name`"); \
  end

`else

`define AQ_ASSERT(name, prop, clk, rst_n)
`define AQ_ASSERT_KNOWN(name, sig, clk, rst_n)
`define AQ_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define AQ_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define AQ_COVER(name, prop, clk, rst_n)
`define AQ_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("static assertion %s failed", `"name`"); \
  end

`endif

`endif
