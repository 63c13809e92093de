${AGL_ROOT}/rtl/order/agl_age_matrix.sv
${AGL_ROOT}/rtl/order/agl_wr_contain.sv
${AGL_ROOT}/rtl/order/agl_wr_order.sv
