${AGL_ROOT}/rtl/merge/agl_merge.sv
