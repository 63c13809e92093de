# ============================================================================
# free_list.sby : index pool proofs at four and eight entries
# ============================================================================

[tasks]
prove4
prove8
cover4

[options]
prove4: mode prove
prove8: mode prove
cover4: mode cover
cover4: depth 14

[engines]
prove4: abc pdr
prove8: abc pdr
cover4: smtbmc boolector

# The concurrent assertions of the RTL are compiled out, because Yosys reads
# only immediate assertions. They run in Verilator instead.
[script]
prove4: read_slang -D AGL_NO_ASSERT -I . agl_pick_lowest.sv agl_free_list.sv agl_free_list_fv.sv --top agl_free_list_fv -G ENTRIES=4
prove8: read_slang -D AGL_NO_ASSERT -I . agl_pick_lowest.sv agl_free_list.sv agl_free_list_fv.sv --top agl_free_list_fv -G ENTRIES=8
cover4: read_slang -D AGL_NO_ASSERT -I . agl_pick_lowest.sv agl_free_list.sv agl_free_list_fv.sv --top agl_free_list_fv -G ENTRIES=4
prep -top agl_free_list_fv
async2sync

[files]
../../rtl/include/agl_assert.svh
../../rtl/common/agl_pick_lowest.sv
../../rtl/common/agl_free_list.sv
agl_free_list_fv.sv
