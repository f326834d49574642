// Assertion macros shared by every unit.
`ifndef INU_ASSERT_SVH
`define INU_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion on clk_i, disabled while rst_ni is low
`define INU_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");

// Signal never X or Z outside reset
`define INU_ASSERT_KNOWN(name, sig) \
  `INU_ASSERT(name, !$isunknown(sig))

// A valid that is not taken stays up with its payload unchanged
`define INU_ASSERT_HOLD(name, valid, ready, data) \
  `INU_ASSERT(name, ((valid) && !(ready)) |=> ((valid) && $stable(data)))

// Immediate assertion for combinational checks, active outside reset
`define INU_ASSERT_I(name, expr) \
  always_comb begin \
    if (rst_ni === 1'b1) begin \
      name : assert (expr) else $error("%m: %s", `"name`"); \
    end \
  end

`define INU_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Concurrent assertion on clk_i for a module without a reset, checked on every edge. Registers
// start at random values, so a property may rely only on what the last two edges loaded.
`define INU_ASSERT_NO_RESET(name, prop) \
  name : assert property (@(posedge clk_i) (prop)) \
    else $error("%m: %s", `"name`");

`else

`define INU_ASSERT(name, prop)
`define INU_ASSERT_KNOWN(name, sig)
`define INU_ASSERT_HOLD(name, valid, ready, data)
`define INU_ASSERT_I(name, expr)
`define INU_COVER(name, prop)
`define INU_ASSERT_NO_RESET(name, prop)

`endif

`endif
