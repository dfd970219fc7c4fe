// Control plane unit test at the smallest build

module tb_dn_cfg_small;

  dn_cfg_test #(
      .NANT(8),
      .NLAYER(2),
      .NRB_MAX(25)
  ) u_test ();

endmodule
