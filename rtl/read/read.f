${AGL_ROOT}/rtl/read/agl_rd_engine.sv
