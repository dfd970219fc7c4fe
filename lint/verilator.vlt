// Waivers for Verilator

`verilator_config

// Shared definitions
lint_off -rule UNUSEDPARAM -file "*rtl/dn_*pkg.sv"  // Package constants serve every unit, and no single build reads all of them.

// Reciprocal
lint_off -rule UNUSEDSIGNAL -file "*rtl/dn_recip.sv" -match "*'prod'*"  // Only the upper product bits are kept, as the arithmetic specification defines.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dn_recip.sv" -match "*'x_q'*"  // The operand shift register runs to the output stage, one stage past the last read of x.

// Weight bank producer port
lint_off -rule UNUSEDSIGNAL -file "*rtl/dn_wbank_wr_if.sv" -match "*'acq_bank'*"  // The granted bank index is observed by the bank checker and tests; the filter writes through the bank that is in WRITE and needs no index.

// Control plane
lint_off -rule UNUSEDSIGNAL -file "*rtl/dn_seq.sv" -match "*'estimate_busy'*"  // Observed by the validation checker, which asserts that the estimate ends before the result cycle.
