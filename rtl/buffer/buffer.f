${AGL_ROOT}/rtl/buffer/agl_line_buffer.sv
