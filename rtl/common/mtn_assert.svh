// =============================================================================
// mtn_assert.svh
// Assertion macros shared by every module
// =============================================================================

`ifndef MTN_ASSERT_SVH
`define MTN_ASSERT_SVH

// Every module names its clock clk_i and its reset rst_ni, so the macros
// take them implicitly. Synthesis defines SYNTHESIS and sees none of them.
`ifndef SYNTHESIS

`define MTN_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %s failed in %m", `"name`");

`define MTN_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assumption %s failed in %m", `"name`");

`define MTN_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// A valid that is not taken holds its payload until the ready
`define MTN_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name``_hold : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> (valid) && $stable(payload)) \
    else $error("handshake %s dropped or changed in %m", `"name`");

`define MTN_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%s unknown in %m", `"name`");

`else

`define MTN_ASSERT(name, prop)
`define MTN_ASSUME(name, prop)
`define MTN_COVER(name, prop)
`define MTN_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define MTN_ASSERT_KNOWN(name, sig)

`endif

`endif
