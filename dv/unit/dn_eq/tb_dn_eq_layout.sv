// Equalizer test at layout size

module tb_dn_eq_layout;
  dn_eq_bench #(
      .NANT(8),
      .NLAYER(4),
      .E(1)
  ) bench ();
endmodule
