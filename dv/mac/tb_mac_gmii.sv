// Port MAC test on GMII.

module tb_mac_gmii;
  mac_bench #(
      .XGMII(1'b0),
      .NAME ("tb_mac_gmii")
  ) u_bench ();
endmodule
