${AGL_ROOT}/rtl/iommu/agl_mmu_walk_pkg.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_walk_grant.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_walk_step.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_walk_nru.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_walker.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_wcache.sv
