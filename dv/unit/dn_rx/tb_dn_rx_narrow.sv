// Symbol buffer test at 24 antennas, two beats per RE

module tb_dn_rx_narrow;
  dn_rx_bench #(
      .NANT(24),
      .NRB_MAX(25)
  ) bench ();
endmodule
