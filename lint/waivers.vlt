// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

`verilator_config

// The DPD-1 wrapper leaves the coupler select of the shared core open, because
// a one-element build has no switch to drive.
lint_off -rule PINCONNECTEMPTY -file "*/nsd_dpd1.sv"
