${AGL_ROOT}/rtl/fabric/agl_fab_engine.sv
