// Change requests refused while a change is prepared or pending.

`timescale 1ns / 1ps

module tb_gate_change_refused;

  gate_change_bench #(
      .NAME    ("tb_gate_change_refused"),
      .SCENARIO(2)
  ) u_bench ();

endmodule
