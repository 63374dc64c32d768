// MAC merge resets and an underrun in a first fragment on XGMII.

module tb_mac_merge_reset_xgmii;
  mac_bench #(
      .XGMII(1'b1),
      .NAME ("tb_mac_merge_reset_xgmii"),
      .CASES("merge_reset")
  ) u_bench ();
endmodule
