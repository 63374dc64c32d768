// The MAC hold across time steps taken while a gate change is pending.

`timescale 1ns / 1ps

module tb_gate_hold_step_pending;

  gate_change_bench #(
      .NAME    ("tb_gate_hold_step_pending"),
      .SCENARIO(3)
  ) u_bench ();

endmodule
