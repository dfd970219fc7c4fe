// Inverter programs at INV_II 8

module tb_dn_inv_psize8;
  dn_inv_psize_bench #(.INV_II(8)) u_bench ();
endmodule
