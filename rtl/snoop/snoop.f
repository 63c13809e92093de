${AGL_ROOT}/rtl/snoop/agl_snoop_pkg.sv
${AGL_ROOT}/rtl/snoop/agl_line_cam.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_decide.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_inbound.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_table.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_request.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_events.sv
${AGL_ROOT}/rtl/snoop/agl_snoop_hazard.sv
