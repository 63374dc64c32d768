// The MAC hold across a change acceptance whose Tc extends the old cycle.

`timescale 1ns / 1ps

module tb_gate_hold_accept_extension;

  gate_change_bench #(
      .NAME    ("tb_gate_hold_accept_extension"),
      .SCENARIO(4)
  ) u_bench ();

endmodule
