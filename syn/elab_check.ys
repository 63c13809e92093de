# ============================================================================
# elab_check.ys : structural checks after elaboration
# ============================================================================

hierarchy -check -top agl_iocb
proc
flatten
opt_clean

# No latch of any kind
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Multiply driven nets and combinational loops
check -assert

# Netlist for the undriven scan
write_rtlil elab.il
