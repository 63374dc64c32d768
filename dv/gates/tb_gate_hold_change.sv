// The MAC hold across change acceptances, with the same list and another.

`timescale 1ns / 1ps

module tb_gate_hold_change;

  gate_change_bench #(
      .NAME    ("tb_gate_hold_change"),
      .SCENARIO(0)
  ) u_bench ();

endmodule
