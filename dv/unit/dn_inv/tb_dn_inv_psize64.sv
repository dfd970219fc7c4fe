// Inverter programs at four layers and INV_II 64

module tb_dn_inv_psize64;
  dn_inv_psize_bench #(
      .NLAYER(4),
      .INV_II(64)
  ) u_bench ();
endmodule
