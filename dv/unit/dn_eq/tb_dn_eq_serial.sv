// Equalizer test at one antenna per cycle

module tb_dn_eq_serial;
  dn_eq_bench #(
      .NANT(8),
      .NLAYER(2),
      .E(1)
  ) bench ();
endmodule
