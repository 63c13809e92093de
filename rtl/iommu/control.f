${AGL_ROOT}/rtl/iommu/agl_mmu_wroute.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_resp_count.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_resp_local.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_resp_chan.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_resp.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_csr_faults.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_csr_contain.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_csr_inv.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_csr.sv
