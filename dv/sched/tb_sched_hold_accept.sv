// Scheduler testbench top: hold through a change acceptance, and a request during a preparation.
module tb_sched_hold_accept;
  sched_bench #(
      .NAME    ("tb_sched_hold_accept"),
      .SCENARIO(10),
      .N_LINE  (2),
      .N_GMII  (1)
  ) bench ();
endmodule
