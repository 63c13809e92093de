// ============================================================================
// agl_iocb.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package helper functions are used by some units only
lint_off -rule UNUSED -file "*/rtl/pkg/*"

// The synchronizer output is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*/rtl/common/agl_rst_sync.sv"
