+incdir+${AGL_ROOT}/rtl/include
${AGL_ROOT}/rtl/pkg/agl_pkg.sv
${AGL_ROOT}/rtl/pkg/agl_fabric_pkg.sv
${AGL_ROOT}/rtl/pkg/agl_csr_pkg.sv
-f ${AGL_ROOT}/rtl/common/common.f
-f ${AGL_ROOT}/rtl/front/front.f
-f ${AGL_ROOT}/rtl/order/order.f
-f ${AGL_ROOT}/rtl/snoop/snoop.f
-f ${AGL_ROOT}/rtl/read/read.f
-f ${AGL_ROOT}/rtl/fabric/fabric.f
-f ${AGL_ROOT}/rtl/merge/merge.f
-f ${AGL_ROOT}/rtl/buffer/buffer.f
-f ${AGL_ROOT}/rtl/csr/csr.f
${AGL_ROOT}/rtl/top/agl_iocb.sv
