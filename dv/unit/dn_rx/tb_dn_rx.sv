// Symbol buffer test at 32 antennas, two beats per RE

module tb_dn_rx;
  dn_rx_bench #(
      .NANT(32),
      .NRB_MAX(25)
  ) bench ();
endmodule
