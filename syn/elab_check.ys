# ============================================================================
# elab_check.ys : structural checks after elaboration
# ============================================================================

# The hierarchy is checked against the top named by the caller
proc
flatten
opt_clean

# No latch of any kind
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Multiply driven nets and combinational loops
check -assert

# Netlist for the undriven scan
write_rtlil elab.il
