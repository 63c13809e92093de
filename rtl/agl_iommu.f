+incdir+${AGL_ROOT}/rtl/include
${AGL_ROOT}/rtl/iommu/agl_mmu_pkg.sv
${AGL_ROOT}/rtl/iommu/agl_mmu_csr_pkg.sv
-f ${AGL_ROOT}/rtl/common/common.f
-f ${AGL_ROOT}/rtl/iommu/queue.f
-f ${AGL_ROOT}/rtl/iommu/walk.f
-f ${AGL_ROOT}/rtl/iommu/control.f
${AGL_ROOT}/rtl/iommu/agl_iommu.sv
