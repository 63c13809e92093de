${AGL_ROOT}/rtl/order/agl_wr_order.sv
