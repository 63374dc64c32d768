// The stream gates stepped to just before an entry end, alone.

`timescale 1ns / 1ps

module tb_psfp_step_ends;

  tb_psfp #(
      .NAME     ("tb_psfp_step_ends"),
      .STEP_ENDS(1'b1)
  ) u_bench ();

endmodule
