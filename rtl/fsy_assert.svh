// Assertion macros

`ifndef FSY_ASSERT_SVH
`define FSY_ASSERT_SVH

// Keep checks in simulation and formal, drop them in synthesis
`ifndef SYNTHESIS
`define FSY_ASSERT_ON
`endif
`ifdef FORMAL
`define FSY_ASSERT_ON
`endif

`ifdef FSY_ASSERT_ON

// Clocked checks, disabled while reset is asserted
`define FSY_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define FSY_ASSERT_NEVER(name, expr, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !(expr));

`define FSY_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define FSY_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Deferred check for combinational modules
`define FSY_ASSERT_COMB(name, expr) \
  name: assert final (expr);

`else

`define FSY_ASSERT(name, prop, clk, rst_n)
`define FSY_ASSERT_NEVER(name, expr, clk, rst_n)
`define FSY_ASSUME(name, prop, clk, rst_n)
`define FSY_COVER(name, prop, clk, rst_n)
`define FSY_ASSERT_COMB(name, expr)

`endif

// Leave the unknown check out of formal, which has no X
`ifndef SYNTHESIS
`ifndef FORMAL
`define FSY_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig));
`define FSY_ASSERT_KNOWN_COMB(name, inputs, outputs) \
  name: assert final ($isunknown(inputs) || !$isunknown(outputs));
`endif
`endif
`ifndef FSY_ASSERT_KNOWN
`define FSY_ASSERT_KNOWN(name, sig, clk, rst_n)
`define FSY_ASSERT_KNOWN_COMB(name, inputs, outputs)
`endif

// Waive the reset read by disable iff, which Verilator counts as a synchronous use
// verilog_format: off
`ifdef VERILATOR
`verilator_config
lint_off -rule SYNCASYNCNET
`verilog
`endif
// verilog_format: on

`endif
