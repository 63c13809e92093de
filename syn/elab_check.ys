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

# The slang front end ties an undriven net to x, so the netlist is kept for
# the undriven scan in the Makefile
write_rtlil elab.il
