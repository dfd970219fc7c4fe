// Control plane unit test at the layout size

module tb_dn_cfg_layout;

  dn_cfg_test #(
      .NANT(8),
      .NLAYER(4),
      .NRB_MAX(25),
      .EQ_ANT_PER_CYCLE(4),
      .GRAM_MACS(4),
      .FILT_MACS(16),
      .INV_II(8)
  ) u_test ();

endmodule
