// Symbol buffer test at layout size, one beat per RE

module tb_dn_rx_layout;
  dn_rx_bench #(
      .NANT(8),
      .NRB_MAX(25)
  ) bench ();
endmodule
