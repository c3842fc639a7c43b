// Assertion macros shared by every module.
`ifndef CTDC_ASSERT_SVH
`define CTDC_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef CTDC_NO_ASSERT
`define CTDC_ASSERTIONS_ON
`endif
`endif

`ifdef CTDC_ASSERTIONS_ON

// Concurrent assertion on clk_i, off while rst_ni is low.
`define CTDC_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");

// Cover point on clk_i, off while rst_ni is low.
`define CTDC_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Signal never unknown out of reset.
`define CTDC_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s unknown", `"name`");

`else

`define CTDC_ASSERT(name, prop)
`define CTDC_COVER(name, prop)
`define CTDC_ASSERT_KNOWN(name, sig)

`endif

`endif
