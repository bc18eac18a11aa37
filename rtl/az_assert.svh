// Assertion macros

`ifndef AZ_ASSERT_SVH
`define AZ_ASSERT_SVH

`ifndef SYNTHESIS
`define AZ_ASSERT(label, clk, rst_n, prop) \
  label: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"label`");

`define AZ_ASSUME(label, clk, rst_n, prop) \
  label: assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define AZ_COVER(label, clk, rst_n, prop) \
  label: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Check a property from the first clock after reset ends
`define AZ_ASSERT_INIT(label, clk, rst_n, prop) \
  label: assert property (@(posedge clk) (rst_n) |-> (prop)) \
    else $error("%m: %s", `"label`");
`else
`define AZ_ASSERT(label, clk, rst_n, prop)
`define AZ_ASSUME(label, clk, rst_n, prop)
`define AZ_COVER(label, clk, rst_n, prop)
`define AZ_ASSERT_INIT(label, clk, rst_n, prop)
`endif

`endif
