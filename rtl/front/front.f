${AGL_ROOT}/rtl/front/agl_burst_split.sv
${AGL_ROOT}/rtl/front/agl_b_pick.sv
${AGL_ROOT}/rtl/front/agl_b_slots.sv
${AGL_ROOT}/rtl/front/agl_axi_front.sv
