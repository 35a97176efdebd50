`define FER_ASSERT_SVH
`define FER_ASSERT(name, prop)
`define FER_ASSERT_IMPLY(name, cond, prop)
`define FER_ASSERT_HOLD(name, valid, ready, payload)
`define FER_ASSERT_KNOWN(name, sig)
`define FER_COVER(name, prop)
