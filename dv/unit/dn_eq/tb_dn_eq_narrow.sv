// Equalizer test with 24 antennas, 8 per cycle

module tb_dn_eq_narrow;
  dn_eq_bench #(
      .NANT(24),
      .NLAYER(4),
      .E(8)
  ) bench ();
endmodule
