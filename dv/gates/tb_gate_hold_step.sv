// The MAC hold across time steps that land near a hold rise.

`timescale 1ns / 1ps

module tb_gate_hold_step;

  gate_change_bench #(
      .NAME    ("tb_gate_hold_step"),
      .SCENARIO(1)
  ) u_bench ();

endmodule
