// Scheduler testbench top: hold across an acceptance whose extension removes an old hold entry.
module tb_sched_hold_accept_extension;
  sched_bench #(
      .NAME    ("tb_sched_hold_accept_extension"),
      .SCENARIO(13),
      .N_LINE  (2),
      .N_GMII  (1)
  ) bench ();
endmodule
