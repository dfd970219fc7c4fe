// Configuration and slot context broadcast

interface dn_cfg_if;
  import dn_pkg::*;

  // Table copies and their derived values
  dn_slot_cfg_t active;
  dn_slot_cfg_t previous;
  dn_slot_drv_t active_drv;
  dn_slot_drv_t previous_drv;
  logic [LEAD_W-1:0] intake_lead;

  // Slot timing
  dn_slot_ctx_t cur;
  dn_slot_ctx_t prev;
  logic boundary;

  modport cfg(output active, output previous, output active_drv, output previous_drv, output intake_lead);

  modport slot(output cur, output prev, output boundary);

  modport timing(input cur, input boundary);

  modport user(
      input active,
      input previous,
      input active_drv,
      input previous_drv,
      input intake_lead,
      input cur,
      input prev,
      input boundary
  );
endinterface
