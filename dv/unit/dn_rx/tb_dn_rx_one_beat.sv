// Symbol buffer test at 16 antennas, one beat per RE

module tb_dn_rx_one_beat;
  dn_rx_bench #(
      .NANT(16),
      .NRB_MAX(25)
  ) bench ();
endmodule
