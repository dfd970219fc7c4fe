// Symbol buffer test of a slot number that comes round while a symbol waits

module tb_dn_rx_wrap;
  dn_rx_bench #(
      .NANT(32),
      .NRB_MAX(25),
      .WRAP(1'b1)
  ) bench ();
endmodule
