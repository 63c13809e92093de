# ============================================================================
# b_slots.sby : B-slot pool proofs at four slots
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc boolector

# The concurrent assertions of the RTL are compiled out, because Yosys reads
# only immediate assertions. They run in Verilator instead.
[script]
read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_skid.sv agl_b_pick.sv agl_b_slots.sv agl_b_slots_fv.sv --top agl_b_slots_fv
prep -top agl_b_slots_fv
async2sync

[files]
../../rtl/include/agl_assert.svh
../../rtl/pkg/agl_pkg.sv
../../rtl/common/agl_skid.sv
../../rtl/front/agl_b_pick.sv
../../rtl/front/agl_b_slots.sv
agl_b_slots_fv.sv
