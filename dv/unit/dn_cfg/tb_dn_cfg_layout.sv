// Control plane unit test at the layout size

module tb_dn_cfg_layout;

  dn_cfg_test #(
      .NANT(8),
      .NLAYER(4),
      .NRB_MAX(25),
      .EQ_ANT_PER_CYCLE(1),
      .GRAM_MACS(1),
      .FILT_MACS(1),
      .INV_II(64),
      .WHT_MACS(8),
      .CINV_MACS(4)
  ) u_test ();

endmodule
