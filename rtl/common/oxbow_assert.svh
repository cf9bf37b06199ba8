// oxbow_assert.svh: assertion macros used by every oxbow-monitor module.
// Concurrent SVA for simulation; empty under SYNTHESIS so Yosys and the
// OpenROAD flow read the same files. Formal harnesses use immediate asserts.
`ifndef OXBOW_ASSERT_SVH
`define OXBOW_ASSERT_SVH

`ifndef SYNTHESIS

// Property holds at every clock edge outside reset.
`define OXB_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

// Antecedent implies consequent in the same cycle.
`define OXB_ASSERT_IMPL(name, ante, cons, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (ante) |-> (cons)) \
    else $error("%m: %s failed", `"name`");

// Antecedent implies consequent one cycle later.
`define OXB_ASSERT_NEXT(name, ante, cons, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (ante) |=> (cons)) \
    else $error("%m: %s failed", `"name`");

// No X or Z on a signal outside reset.
`define OXB_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `OXB_ASSERT(name, !$isunknown(sig), clk, rst_n)

// At most one bit set.
`define OXB_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `OXB_ASSERT(name, $onehot0(sig), clk, rst_n)

// Value held while a condition holds from one cycle to the next.
`define OXB_ASSERT_STABLE(name, cond, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    (cond) && $past(cond) |-> $stable(sig)) \
    else $error("%m: %s failed", `"name`");

// Cover point.
`define OXB_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define OXB_ASSERT(name, prop, clk, rst_n)
`define OXB_ASSERT_IMPL(name, ante, cons, clk, rst_n)
`define OXB_ASSERT_NEXT(name, ante, cons, clk, rst_n)
`define OXB_ASSERT_KNOWN(name, sig, clk, rst_n)
`define OXB_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define OXB_ASSERT_STABLE(name, cond, sig, clk, rst_n)
`define OXB_COVER(name, prop, clk, rst_n)

`endif

`endif
