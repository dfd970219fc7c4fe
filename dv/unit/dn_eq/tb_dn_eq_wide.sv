// Equalizer test with a whole RE per cycle

module tb_dn_eq_wide;
  dn_eq_bench #(
      .NANT(8),
      .NLAYER(2),
      .E(8)
  ) bench ();
endmodule
