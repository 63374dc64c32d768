// XOFF refresh while preempting on XGMII.

module tb_mac_xoff_preempt_xgmii;
  mac_bench #(
      .XGMII(1'b1),
      .NAME ("tb_mac_xoff_preempt_xgmii"),
      .CASES("xoff_preempt")
  ) u_bench ();
endmodule
