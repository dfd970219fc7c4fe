// Intake close of one slot, broadcast down the weight path

interface dn_close_if;
  import dn_pkg::*;

  logic valid;
  logic [SLOT_W-1:0] slot;
  logic [EPOCH_W-1:0] epoch;
  logic [GIDX_W:0] count;
  logic [GIDX_W:0] cov;

  modport hin(output valid, output slot, output epoch, output count, output cov);

  modport user(input valid, input slot, input epoch, input count, input cov);
endinterface
