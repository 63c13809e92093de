${AGL_ROOT}/rtl/iommu/agl_mmu_txq_pkg.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_tlb.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_txq_age.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_txq_walk.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_txq_issue.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_txq.sv
