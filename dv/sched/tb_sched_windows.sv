// Scheduler testbench top: long windows, bounds of the usable windows and holds (CR-3, TR-2, TR-3).
module tb_sched_windows;
  sched_bench #(
      .NAME    ("tb_sched_windows"),
      .SCENARIO(6),
      .N_LINE  (2),
      .N_GMII  (1)
  ) bench ();
endmodule
