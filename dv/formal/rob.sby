# ============================================================================
# rob.sby : read reorder buffer proofs at small sizes
# ============================================================================

[tasks]
order
bound_small
cover

[options]
order: mode prove
bound_small: mode prove
cover: mode cover
cover: depth 16

[engines]
order: abc pdr
bound_small: abc pdr
cover: smtbmc yices

# The concurrent assertions of the RTL are compiled out, because Yosys reads
# only immediate assertions. They run in Verilator instead. bound_small
# proves the delivery bound at two trackers, where 6 is the smallest bound
# that holds. At four trackers abc pdr does not settle the bound within half
# an hour, so that size is left out.
[script]
order: read_slang -D AGL_NO_ASSERT -D ROB_FV_ORDER_ONLY -I . agl_pkg.sv agl_pick_lowest.sv agl_rr_arb.sv agl_fifo.sv agl_rd_rob.sv agl_rd_rob_fv.sv --top agl_rd_rob_fv
bound_small: read_slang -D AGL_NO_ASSERT -D ROB_FV_BOUND_ONLY -G RD_TRACKERS=2 -G HEAD_BOUND=6 -I . agl_pkg.sv agl_pick_lowest.sv agl_rr_arb.sv agl_fifo.sv agl_rd_rob.sv agl_rd_rob_fv.sv --top agl_rd_rob_fv
cover: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_pick_lowest.sv agl_rr_arb.sv agl_fifo.sv agl_rd_rob.sv agl_rd_rob_fv.sv --top agl_rd_rob_fv
prep -top agl_rd_rob_fv
memory_map
async2sync

[files]
../../rtl/include/agl_assert.svh
../../rtl/pkg/agl_pkg.sv
../../rtl/common/agl_pick_lowest.sv
../../rtl/common/agl_rr_arb.sv
../../rtl/common/agl_fifo.sv
../../rtl/read/agl_rd_rob.sv
agl_rd_rob_fv.sv
