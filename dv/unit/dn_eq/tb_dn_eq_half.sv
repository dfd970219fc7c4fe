// Equalizer test with 8 antennas and 4 layers, 4 antennas per cycle

module tb_dn_eq_half;
  dn_eq_bench #(
      .NANT(8),
      .NLAYER(4),
      .E(4)
  ) bench ();
endmodule
