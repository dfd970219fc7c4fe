// Equalizer test at layout size, one antenna per cycle

module tb_dn_eq_layout_serial;
  dn_eq_bench #(
      .NANT(8),
      .NLAYER(4),
      .E(1)
  ) bench ();
endmodule
