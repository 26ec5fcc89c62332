// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

`verilator_config

// The DPD-1 wrapper leaves the coupler select of the shared core open, because
// a one-element build has no switch to drive.
lint_off -rule PINCONNECTEMPTY -file "*/nsd_dpd1.sv"

// The sample bus field "abort" matches a word that the generated C++ model
// reserves. The name is kept because it is the field's proper name, and the
// clash only concerns the simulator's own output.
lint_off -rule SYMRSVDWORD -file "*/nsd_pkg.sv" -match "*abort*"
