// Assertion macros shared by every module of the design.
`ifndef ABR_ASSERT_SVH
`define ABR_ASSERT_SVH

// Labels are UpperCamelCase with an _A suffix (BudgetFits_A). Synthesis and
// the formal flow define ABR_SYNTH, which empties every macro.
`ifdef ABR_SYNTH

`define ABR_ASSERT(label, prop)
`define ABR_ASSERT_CLK(label, clk, rst_n, prop)

`else

// Core clock, core reset
`define ABR_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"label`");

// Any other clock or reset, such as the TAP's
`define ABR_ASSERT_CLK(label, clk, rst_n, prop) \
  label : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"label`");

`endif

`endif
