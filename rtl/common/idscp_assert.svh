// idscp_assert.svh: shared assertion macros of the Idaho-SCP RTL.
// Every module states its invariants with these macros. Concurrent properties are sampled on the
// rising edge of the given clock and disabled while the active-low reset is asserted. Under
// SYNTHESIS (synthesis and the elaboration checks) the run-time macros expand to nothing; the
// elaboration check IDSCP_STATIC_ASSERT stays in every flow.
// A combinational module without a clock states its invariants with IDSCP_ASSERT_FINAL(name,
// cond, msg), used in the module body: a deferred immediate assertion (assert final) in an
// always_comb of its own, failing with the message msg (a string literal). The language defers
// it to the end of the time step, after the values have settled; Verilator evaluates it as an
// immediate assertion each time the block runs, after the logic that drives its operands. There
// is no reset or valid to qualify it: cond must hold for every input value.
`ifndef IDSCP_ASSERT_SVH
`define IDSCP_ASSERT_SVH

// Elaboration-time check, used inside a module body (it becomes a generate block).
`define IDSCP_STATIC_ASSERT(name, cond, msg) \
  if (!(cond)) begin : name \
    $fatal(1, msg); \
  end

`ifndef SYNTHESIS

`define IDSCP_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define IDSCP_ASSUME(name, prop, clk, rst_n) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %m failed");

`define IDSCP_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// No X or Z on a signal outside reset.
`define IDSCP_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `IDSCP_ASSERT(name, !$isunknown(sig), clk, rst_n)

// At most one bit set.
`define IDSCP_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `IDSCP_ASSERT(name, $onehot0(sig), clk, rst_n)

// Exactly one bit set.
`define IDSCP_ASSERT_ONEHOT(name, sig, clk, rst_n) \
  `IDSCP_ASSERT(name, $onehot(sig), clk, rst_n)

// Valid/ready handshake: once valid is raised it stays up with a stable payload until accepted.
`define IDSCP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  `IDSCP_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(payload)), clk, rst_n)

// Implication shorthand: antecedent implies consequent in the same cycle.
`define IDSCP_ASSERT_IMPLY(name, ante, cons, clk, rst_n) \
  `IDSCP_ASSERT(name, (ante) |-> (cons), clk, rst_n)

// Deferred immediate check of a combinational module (no clock, no reset).
`define IDSCP_ASSERT_FINAL(name, cond, msg) \
  always_comb begin \
    name : assert final (cond) \
    else $error("assertion %m failed: %s", msg); \
  end

`else

`define IDSCP_ASSERT(name, prop, clk, rst_n)
`define IDSCP_ASSUME(name, prop, clk, rst_n)
`define IDSCP_COVER(name, prop, clk, rst_n)
`define IDSCP_ASSERT_KNOWN(name, sig, clk, rst_n)
`define IDSCP_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define IDSCP_ASSERT_ONEHOT(name, sig, clk, rst_n)
`define IDSCP_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define IDSCP_ASSERT_IMPLY(name, ante, cons, clk, rst_n)
`define IDSCP_ASSERT_FINAL(name, cond, msg)

`endif

`endif
