// Property macros of the proof harnesses
`ifndef QAE_FV_SVH
`define QAE_FV_SVH

// Yosys proves immediate assertions and clocked ones of a single expression
// only, so the proof form spells the implication out as an immediate check of
// the current state. A clocked check would see the state one step late and
// cost every induction an extra step. Simulation keeps the |-> form, and there
// the stimulus rules of a proof are checked like any other property.
`ifdef FORMAL

`define QAE_FV_ASSERT(name, cond, prop) \
  always_comb begin \
    if (rst_ni) name: assert (!(cond) || (prop)); \
  end

`define QAE_FV_ASSUME(name, cond, prop) \
  always_comb begin \
    if (rst_ni) name: assume (!(cond) || (prop)); \
  end

`else

`define QAE_FV_ASSERT(name, cond, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (cond) |-> (prop)) \
    else begin \
      $display("TEST FAILED: property %s", `"name`"); \
      $fatal(1); \
    end

`define QAE_FV_ASSUME(name, cond, prop) `QAE_FV_ASSERT(name, cond, prop)

`endif

// Reachability, which shows that the properties are not passed vacuously
`define QAE_FV_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`endif
