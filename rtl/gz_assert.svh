// Assertion macros shared by every module; they vanish in synthesis.
`ifndef GZ_ASSERT_SVH
`define GZ_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion on clk_i, disabled in reset
`define GZ_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");

// Signal must be known outside reset whenever its qualifier is high
`define GZ_ASSERT_KNOWN_IF(name, sig, cond) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (cond) |-> !$isunknown(sig)) \
    else $error("%m: %s failed", `"name`");

// Two signals never high together
`define GZ_ASSERT_MUTEX(name, a, b) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !((a) && (b))) \
    else $error("%m: %s failed", `"name`");

// Elaboration-time check on parameters
`define GZ_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s failed", `"name`"); \
  end

`define GZ_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define GZ_ASSERT(name, prop)
`define GZ_ASSERT_KNOWN_IF(name, sig, cond)
`define GZ_ASSERT_MUTEX(name, a, b)
`define GZ_ASSERT_INIT(name, cond)
`define GZ_COVER(name, prop)

`endif

`endif
