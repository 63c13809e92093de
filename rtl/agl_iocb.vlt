// ============================================================================
// agl_iocb.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package helper functions are used by some units only
lint_off -rule UNUSED -file "*/rtl/pkg/*"
