// Property forms shared by simulation and the formal runs
// The formal front end takes only immediate assertions, so under FORMAL each
// property is an immediate assert or assume in a clocked block. Simulation
// gets the same expression as a concurrent assertion, and an assumption of
// the formal run becomes an assertion on the unit's neighbours.

`ifndef ATC_FV_DEFS_SVH
`define ATC_FV_DEFS_SVH

`ifdef FORMAL
`define ATC_ASSERT(name, expr) \
  always_ff @(posedge clk) if (rst_n) name: assert (expr);
`define ATC_ASSUME(name, expr) \
  always_ff @(posedge clk) if (rst_n) name: assume (expr);
`else
`define ATC_ASSERT(name, expr) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (expr));
`define ATC_ASSUME(name, expr) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (expr));
`endif

`endif
