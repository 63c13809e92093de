${AGL_ROOT}/rtl/common/agl_rst_sync.sv
${AGL_ROOT}/rtl/common/agl_pick_lowest.sv
${AGL_ROOT}/rtl/common/agl_age_phase.sv
${AGL_ROOT}/rtl/common/agl_fifo.sv
${AGL_ROOT}/rtl/common/agl_skid.sv
${AGL_ROOT}/rtl/common/agl_rr_arb.sv
${AGL_ROOT}/rtl/common/agl_free_list.sv
${AGL_ROOT}/rtl/common/agl_ram_1r1w.sv
