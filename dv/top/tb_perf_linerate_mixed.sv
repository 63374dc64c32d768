// Zero loss at line rate, mixed frame sizes, 2,000 frames per 1G port and 20,000 per 10G port.

module tb_perf_linerate_mixed;
  timeunit 1ns; timeprecision 1ps;
  import tb_top_pkg::*;

  `include "tb_perf_linerate.svh"

  initial run_line_rate("tb_perf_linerate_mixed", 60, 1514);
endmodule
