// XOFF refresh while preempting on GMII.

module tb_mac_xoff_preempt_gmii;
  mac_bench #(
      .XGMII(1'b0),
      .NAME ("tb_mac_xoff_preempt_gmii"),
      .CASES("xoff_preempt")
  ) u_bench ();
endmodule
