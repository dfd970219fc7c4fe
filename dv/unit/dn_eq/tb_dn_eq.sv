// Equalizer test at full size

module tb_dn_eq;
  dn_eq_bench #(
      .NANT(32),
      .NLAYER(8),
      .E(16)
  ) bench ();
endmodule
