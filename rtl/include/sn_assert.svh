// =============================================================================
// sn_assert.svh : assertion macros used by every module
// =============================================================================
`ifndef SN_ASSERT_SVH
`define SN_ASSERT_SVH

// Assertions are compiled for simulation and stripped for synthesis
`ifndef SYNTHESIS
`define SN_ASSERTIONS_ON
`endif

`ifdef SN_ASSERTIONS_ON

// Concurrent property checked on every clock outside reset
`define SN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("[%0t] %m: %s", $time, `"name`");

// Signal free of X and Z outside reset
`define SN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("[%0t] %m: %s unknown", $time, `"name`");

// Valid held with stable payload until ready
`define SN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
      (valid) && !(ready) |=> (valid) && $stable(payload)) \
    else $error("[%0t] %m: %s dropped or changed before ready", $time, `"name`");

// At most one bit set
`define SN_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("[%0t] %m: %s not one-hot", $time, `"name`");

// Cover point
`define SN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Elaboration-time parameter check
`define SN_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("static check %s failed", `"name`"); \
  end

`else

`define SN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define SN_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define SN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SN_STATIC_ASSERT(name, cond)

`endif

`endif
