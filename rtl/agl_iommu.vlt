// ============================================================================
// agl_iommu.vlt : IOMMU Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package constants and types are used by some units only
lint_off -rule UNUSED -file "*/rtl/iommu/agl_mmu_pkg.sv"
lint_off -rule UNUSED -file "*/rtl/iommu/agl_mmu_csr_pkg.sv"
lint_off -rule UNUSED -file "*/rtl/iommu/agl_mmu_walk_pkg.sv"

// The synchronizer output is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*/rtl/common/agl_rst_sync.sv"

// A unit linted as its own top drives both its flops' asynchronous reset and
// its assertions' disable condition from the rst_ni port. Inside the block that
// net is the synchronizer output waived above.
lint_off -rule SYNCASYNCNET -file "*/rtl/iommu/agl_mmu_*.sv" -match "*'rst_ni'"

// The lookup key stage of the walker reads only its step's fields of the
// whole slot state and line
lint_off -rule UNUSEDSIGNAL -file "*/rtl/iommu/agl_mmu_walk_step.sv" -match "*'key_*"
