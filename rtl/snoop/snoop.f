${AGL_ROOT}/rtl/snoop/agl_line_cam.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_decide.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_hazard.sv
