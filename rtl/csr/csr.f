${AGL_ROOT}/rtl/csr/agl_csr.sv
