${AGL_ROOT}/rtl/front/agl_axi_front.sv
