// COVER POINT
// Counts the cycles in which the condition holds out of reset, and prints the
// count when the run ends, so that every log carries its own figures. The
// cover property is there for the simulator's own cover report.
`define BSLC_COVER(label, cond) \
  int unsigned cover_``label = 0; \
  always @(posedge clk) if (rst_n === 1'b1 && ((cond) === 1'b1)) cover_``label <= cover_``label + 1; \
  c_``label : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) (cond)); \
  final $display("COVER %s.%s %0d", COVER_UNIT, `"label`", cover_``label);
