// Statistics unit at the cell switch size.

`timescale 1ns / 1ps

module tb_stats_full;

  tb_stats #(
      .N_LINE_PORTS(10),
      .N_STREAMS   (1024),
      .TEST_NAME   ("tb_stats_full")
  ) u_test ();

endmodule
