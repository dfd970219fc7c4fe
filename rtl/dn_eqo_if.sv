// Equalized REs to the output formatter

interface dn_eqo_if;
  import dn_pkg::*;

  logic valid;
  logic ready;
  logic [AXIS_OUT_W-1:0] data;
  dn_out_user_t user;
  logic last;

  modport eq(output valid, input ready, output data, output user, output last);

  modport out(input valid, output ready, input data, input user, input last);
endinterface
