// Control plane unit test at the smallest build

module tb_dn_cfg_small;

  dn_cfg_test #(
      .NANT(8),
      .NLAYER(2),
      .NRB_MAX(25),
      .EQ_ANT_PER_CYCLE(2),
      .GRAM_MACS(2),
      .FILT_MACS(4),
      .INV_II(8),
      .WHT_MACS(4),
      .CINV_MACS(4)
  ) u_test ();

endmodule
