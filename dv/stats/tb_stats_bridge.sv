// Statistics unit at the drive bridge size.

`timescale 1ns / 1ps

module tb_stats_bridge;

  tb_stats #(
      .N_LINE_PORTS(2),
      .N_STREAMS   (128),
      .TEST_NAME   ("tb_stats_bridge")
  ) u_test ();

endmodule
