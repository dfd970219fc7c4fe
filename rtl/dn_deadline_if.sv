// Oldest waiting symbol near its late release

interface dn_deadline_if;
  import dn_pkg::*;

  logic urgent;
  logic [SLOT_W-1:0] slot;

  modport rx(output urgent, output slot);

  modport hin(input urgent, input slot);
endinterface
