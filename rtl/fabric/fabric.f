${AGL_ROOT}/rtl/fabric/agl_fab_tx_credit.sv
${AGL_ROOT}/rtl/fabric/agl_fab_rx_credit.sv
${AGL_ROOT}/rtl/fabric/agl_fab_oldest.sv
${AGL_ROOT}/rtl/fabric/agl_fab_retry.sv
${AGL_ROOT}/rtl/fabric/agl_fab_engine.sv
