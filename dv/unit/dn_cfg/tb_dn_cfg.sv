// Control plane unit test at full size

module tb_dn_cfg;

  dn_cfg_test #(
      .NANT(32),
      .NLAYER(8),
      .NRB_MAX(273)
  ) u_test ();

endmodule
