${AGL_ROOT}/rtl/snoop/agl_snoop_hazard.sv
