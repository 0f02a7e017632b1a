// Assertion macros shared by every module
`ifndef ADC_ASSERT_SVH
`define ADC_ASSERT_SVH

`ifndef SYNTHESIS

// Property checked on every clock while out of reset
`define ADC_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Condition that must never hold
`define ADC_NEVER(name, cond) \
  `ADC_ASSERT(name, !(cond))

// Payload known while valid
`define ADC_KNOWN(name, valid, data) \
  `ADC_ASSERT(name, (valid) |-> !$isunknown(data))

// Valid held and payload stable until ready
`define ADC_HANDSHAKE(name, valid, ready, data) \
  `ADC_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(data)))

// Coverage point
`define ADC_COVER(name, cond) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (cond));

`else

`define ADC_ASSERT(name, prop)
`define ADC_NEVER(name, cond)
`define ADC_KNOWN(name, valid, data)
`define ADC_HANDSHAKE(name, valid, ready, data)
`define ADC_COVER(name, cond)

`endif

`endif
