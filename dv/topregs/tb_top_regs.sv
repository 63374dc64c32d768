// Register map of the cell switch, checked at the AXI4-Lite port of the top.

module tb_top_regs;
  timeunit 1ns; timeprecision 1ps;

  localparam string TB_NAME = "tb_top_regs";
  localparam int VARIANT_CODE = 0;
  localparam int N_GMII = 8;
  localparam int N_XGMII = 2;
  localparam int N_LINE = N_GMII + N_XGMII;
  localparam int N_CELLS = 4096;
  localparam int N_QENTRIES = 4096;
  localparam int N_STREAMS = 1024;
  localparam int N_STREAM_SETS = 1024;
  localparam int N_LANES = 2 * N_LINE + 1;

  `include "topregs_cell_harness.svh"

  `include "topregs_axil.svh"
  `include "topregs_checks.svh"
  `include "topregs_sequence.svh"
endmodule
