${AGL_ROOT}/rtl/csr/agl_err_log.sv
${AGL_ROOT}/rtl/csr/agl_csr.sv
