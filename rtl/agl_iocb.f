+incdir+${AGL_ROOT}/rtl/include
${AGL_ROOT}/rtl/pkg/agl_pkg.sv
${AGL_ROOT}/rtl/pkg/agl_fabric_pkg.sv
${AGL_ROOT}/rtl/pkg/agl_csr_pkg.sv
${AGL_ROOT}/rtl/common/agl_rst_sync.sv
${AGL_ROOT}/rtl/common/agl_fifo.sv
${AGL_ROOT}/rtl/common/agl_skid.sv
${AGL_ROOT}/rtl/common/agl_rr_arb.sv
${AGL_ROOT}/rtl/common/agl_free_list.sv
${AGL_ROOT}/rtl/common/agl_ram_1r1w.sv
${AGL_ROOT}/rtl/front/agl_axi_front.sv
${AGL_ROOT}/rtl/order/agl_wr_order.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_hazard.sv
${AGL_ROOT}/rtl/read/agl_rd_engine.sv
${AGL_ROOT}/rtl/fabric/agl_fab_engine.sv
${AGL_ROOT}/rtl/merge/agl_merge.sv
${AGL_ROOT}/rtl/buffer/agl_line_buffer.sv
${AGL_ROOT}/rtl/csr/agl_csr.sv
${AGL_ROOT}/rtl/top/agl_iocb.sv
