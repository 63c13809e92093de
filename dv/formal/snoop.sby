# ============================================================================
# snoop.sby : snoop unit proofs, four line records and eight answer slots
# ============================================================================

[tasks]
grant
bound
bound_cover
cover

[options]
grant: mode bmc
grant: depth 16
bound: mode prove
bound: depth 18
bound_cover: mode cover
bound_cover: depth 30
cover: mode cover
cover: depth 12

[engines]
grant: abc bmc3
bound: smtbmc yices
bound_cover: smtbmc yices
cover: smtbmc yices

# The concurrent assertions of the RTL are compiled out, because Yosys reads
# only immediate assertions. They run in Verilator instead. The induction
# depth of bound spans the whole life of the watched snoop, arrival to
# deadline, so the invariants of its harness need not speak of timing.
[script]
grant: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_fabric_pkg.sv agl_csr_pkg.sv agl_pick_lowest.sv agl_free_list.sv agl_rr_arb.sv agl_fifo.sv agl_snoop_pkg.sv agl_line_cam.sv agl_snoop_decide.sv agl_snoop_inbound.sv agl_snoop_table.sv agl_snoop_request.sv agl_snoop_events.sv agl_age_phase.sv agl_snoop_hazard.sv agl_snoop_fv.sv --top agl_snoop_fv
bound: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_fabric_pkg.sv agl_fab_tx_credit.sv agl_fab_rx_credit.sv agl_fab_oldest.sv agl_fab_retry.sv agl_fab_engine.sv agl_snoop_decide.sv agl_snoop_decide_fv.sv --top agl_snoop_decide_fv
bound_cover: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_fabric_pkg.sv agl_fab_tx_credit.sv agl_fab_rx_credit.sv agl_fab_oldest.sv agl_fab_retry.sv agl_fab_engine.sv agl_snoop_decide.sv agl_snoop_decide_fv.sv --top agl_snoop_decide_fv
cover: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_fabric_pkg.sv agl_csr_pkg.sv agl_pick_lowest.sv agl_free_list.sv agl_rr_arb.sv agl_fifo.sv agl_snoop_pkg.sv agl_line_cam.sv agl_snoop_decide.sv agl_snoop_inbound.sv agl_snoop_table.sv agl_snoop_request.sv agl_snoop_events.sv agl_age_phase.sv agl_snoop_hazard.sv agl_snoop_fv.sv --top agl_snoop_fv
grant: prep -top agl_snoop_fv
cover: prep -top agl_snoop_fv
bound: prep -top agl_snoop_decide_fv
bound_cover: prep -top agl_snoop_decide_fv
async2sync

[files]
../../rtl/include/agl_assert.svh
../../rtl/pkg/agl_pkg.sv
../../rtl/pkg/agl_fabric_pkg.sv
../../rtl/pkg/agl_csr_pkg.sv
../../rtl/common/agl_pick_lowest.sv
../../rtl/common/agl_free_list.sv
../../rtl/common/agl_rr_arb.sv
../../rtl/common/agl_age_phase.sv
../../rtl/common/agl_fifo.sv
../../rtl/fabric/agl_fab_tx_credit.sv
../../rtl/fabric/agl_fab_rx_credit.sv
../../rtl/fabric/agl_fab_oldest.sv
../../rtl/fabric/agl_fab_retry.sv
../../rtl/fabric/agl_fab_engine.sv
../../rtl/snoop/agl_snoop_pkg.sv
../../rtl/snoop/agl_line_cam.sv
../../rtl/snoop/agl_snoop_decide.sv
../../rtl/snoop/agl_snoop_inbound.sv
../../rtl/snoop/agl_snoop_table.sv
../../rtl/snoop/agl_snoop_request.sv
../../rtl/snoop/agl_snoop_events.sv
../../rtl/snoop/agl_snoop_hazard.sv
agl_snoop_fv.sv
agl_snoop_decide_fv.sv
