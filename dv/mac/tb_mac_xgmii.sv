// Port MAC test on XGMII.

module tb_mac_xgmii;
  mac_bench #(
      .XGMII(1'b1),
      .NAME ("tb_mac_xgmii")
  ) u_bench ();
endmodule
