// Inverter programs at INV_II 1

module tb_dn_inv_psize;
  dn_inv_psize_bench #(.INV_II(1)) u_bench ();
endmodule
