// The stream gates stepped to just before an entry end, at the drive bridge sizes.

`timescale 1ns / 1ps

module tb_psfp_bridge_step_ends;

  tb_psfp #(
      .NAME     ("tb_psfp_bridge_step_ends"),
      .N_STREAMS(128),
      .N_GATES  (8),
      .N_METERS (32),
      .AGE_W    (32),
      .STEP_ENDS(1'b1)
  ) u_bench ();

endmodule
