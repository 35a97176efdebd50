`ifndef FER_ASSERT_SVH
`define FER_ASSERT_SVH

// concurrent assertions, clocked on clk_i and off during reset
`ifndef FER_NO_ASSERT
`define FER_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

`define FER_ASSERT_IMPLY(name, cond, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (cond) |-> (prop)) \
    else $error("%m: %s", `"name`");

// a valid that is not taken holds its payload
`define FER_ASSERT_HOLD(name, valid, ready, payload) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

`define FER_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define FER_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define FER_ASSERT(name, prop)
`define FER_ASSERT_IMPLY(name, cond, prop)
`define FER_ASSERT_HOLD(name, valid, ready, payload)
`define FER_ASSERT_KNOWN(name, sig)
`define FER_COVER(name, prop)
`endif

`endif
