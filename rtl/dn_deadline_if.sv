// Oldest waiting symbols near their late release

interface dn_deadline_if;
  import dn_pkg::*;

  // One entry for each slot context that can hold waiting REs
  localparam int SLOTS = 2;

  logic [SLOTS-1:0] urgent;
  logic [SLOTS-1:0][SLOT_W-1:0] slot;

  modport rx(output urgent, output slot);

  modport hin(input urgent, input slot);
endinterface
