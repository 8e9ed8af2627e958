// =============================================================================
// mtn_formal_assert.svh
// Empty assertion macros for the proof front end
// =============================================================================

// Read ahead of the RTL in one compilation unit. The front end of the proof
// rejects sequence operators, so the concurrent checks of the RTL are left
// out here and the proof asserts its own flags from the wrapper.

`define MTN_ASSERT_SVH

`define MTN_ASSERT(name, prop)
`define MTN_ASSUME(name, prop)
`define MTN_COVER(name, prop)
`define MTN_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define MTN_ASSERT_KNOWN(name, sig)
