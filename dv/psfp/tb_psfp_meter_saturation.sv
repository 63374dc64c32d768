// Flow meters with a short meter clock, so that the elapsed count saturates.

`timescale 1ns / 1ps

module tb_psfp_meter_saturation;

  tb_psfp_meter_extremes #(
      .NAME     ("tb_psfp_meter_saturation"),
      .AGE_W    (18),
      .LONG_IDLE(1 << 19)
  ) u_bench ();

endmodule
