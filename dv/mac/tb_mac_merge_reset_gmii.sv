// MAC merge resets and an underrun in a first fragment on GMII.

module tb_mac_merge_reset_gmii;
  mac_bench #(
      .XGMII(1'b0),
      .NAME ("tb_mac_merge_reset_gmii"),
      .CASES("merge_reset")
  ) u_bench ();
endmodule
