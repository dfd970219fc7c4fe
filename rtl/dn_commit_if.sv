// Commit request, validation and apply

interface dn_commit_if;
  import dn_pkg::*;

  // Request and locked shadow copy
  logic start;
  dn_slot_cfg_t shadow;

  // Validation result
  logic done;
  logic ok;
  logic [3:0] code;
  logic [ALLOC_W-1:0] alloc_idx;
  dn_slot_drv_t derived;
  logic [ESTIMATE_W-1:0] estimate;

  // Apply at the boundary
  logic pending;
  logic apply;
  logic boundary;

  modport cfg(
      output start,
      output shadow,
      output pending,
      input done,
      input ok,
      input code,
      input alloc_idx,
      input derived,
      input estimate,
      input apply,
      input boundary
  );

  modport seq(
      input start,
      input shadow,
      output done,
      output ok,
      output code,
      output alloc_idx,
      output derived,
      output estimate
  );

  modport slot(input pending, output apply, output boundary);
endinterface
