# ============================================================================
# order.sby : ordering engine proofs at four trackers
# ============================================================================

[tasks]
prove
head
forced
cover

[options]
prove: mode prove
head: mode bmc
head: depth 20
forced: mode bmc
forced: depth 16
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
head: abc bmc3
forced: abc bmc3
cover: smtbmc boolector

# The concurrent assertions of the RTL are compiled out, because Yosys reads
# only immediate assertions. They run in Verilator instead. The head and
# forced tasks check one rule each and are bounded, to depth 20 and 16,
# because abc pdr did not settle either of them in five minutes.
[script]
prove: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_fabric_pkg.sv agl_pick_lowest.sv agl_rr_arb.sv agl_free_list.sv agl_age_matrix.sv agl_wr_contain.sv agl_wr_order.sv agl_wr_order_fv.sv --top agl_wr_order_fv
head: read_slang -D AGL_NO_ASSERT -D ORDER_FV_PART -D ORDER_FV_HEAD_GO -I . agl_pkg.sv agl_fabric_pkg.sv agl_pick_lowest.sv agl_rr_arb.sv agl_free_list.sv agl_age_matrix.sv agl_wr_contain.sv agl_wr_order.sv agl_wr_order_fv.sv --top agl_wr_order_fv
forced: read_slang -D AGL_NO_ASSERT -D ORDER_FV_PART -D ORDER_FV_FORCED -I . agl_pkg.sv agl_fabric_pkg.sv agl_pick_lowest.sv agl_rr_arb.sv agl_free_list.sv agl_age_matrix.sv agl_wr_contain.sv agl_wr_order.sv agl_wr_order_fv.sv --top agl_wr_order_fv
cover: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_fabric_pkg.sv agl_pick_lowest.sv agl_rr_arb.sv agl_free_list.sv agl_age_matrix.sv agl_wr_contain.sv agl_wr_order.sv agl_wr_order_fv.sv --top agl_wr_order_fv
prep -top agl_wr_order_fv
async2sync

[files]
../../rtl/include/agl_assert.svh
../../rtl/pkg/agl_pkg.sv
../../rtl/pkg/agl_fabric_pkg.sv
../../rtl/common/agl_pick_lowest.sv
../../rtl/common/agl_rr_arb.sv
../../rtl/common/agl_free_list.sv
../../rtl/order/agl_age_matrix.sv
../../rtl/order/agl_wr_contain.sv
../../rtl/order/agl_wr_order.sv
agl_wr_order_fv.sv
