${AGL_ROOT}/rtl/read/agl_rd_arq.sv
${AGL_ROOT}/rtl/read/agl_rd_track.sv
${AGL_ROOT}/rtl/read/agl_rd_rob.sv
${AGL_ROOT}/rtl/read/agl_rd_engine.sv
