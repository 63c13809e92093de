// ============================================================================
// agl_assert.svh : concurrent assertion and cover macros
// ============================================================================

`ifndef AGL_ASSERT_SVH
`define AGL_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef AGL_NO_ASSERT

// Checked on every clock outside reset
`define AGL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

// Value must be known whenever the qualifier holds
`define AGL_ASSERT_KNOWN(name, qual, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) \
    ((qual) |-> !$isunknown(sig))) \
    else $error("%m: %s", `"name`");

// Valid held until ready, payload stable meanwhile
`define AGL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold : assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready) |=> (valid))) \
    else $error("%m: %s", `"name``_hold`"); \
  name``_stable : assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready) |=> $stable(payload))) \
    else $error("%m: %s", `"name``_stable`");

`define AGL_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

`else

`define AGL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define AGL_ASSERT_KNOWN(name, qual, sig, clk = clk_i, rst_n = rst_ni)
`define AGL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define AGL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif
`else

`define AGL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define AGL_ASSERT_KNOWN(name, qual, sig, clk = clk_i, rst_n = rst_ni)
`define AGL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define AGL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
