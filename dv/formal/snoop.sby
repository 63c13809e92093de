# ============================================================================
# snoop.sby : snoop and hazard unit proofs at four line records
# ============================================================================

[tasks]
grant
bound
cover

[options]
grant: mode prove
bound: mode prove
cover: mode cover
cover: depth 20

[engines]
grant: abc pdr
bound: abc pdr
cover: smtbmc yices

# The concurrent assertions of the RTL are compiled out, because Yosys reads
# only immediate assertions. They run in Verilator instead.
[script]
grant: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_fabric_pkg.sv agl_csr_pkg.sv agl_pick_lowest.sv agl_free_list.sv agl_rr_arb.sv agl_snoop_pkg.sv agl_line_cam.sv agl_snoop_decide.sv agl_snoop_inbound.sv agl_snoop_table.sv agl_snoop_request.sv agl_snoop_events.sv agl_snoop_hazard.sv agl_snoop_fv.sv --top agl_snoop_fv
bound: read_slang -D AGL_NO_ASSERT -D AGL_FV_BOUND -I . agl_pkg.sv agl_fabric_pkg.sv agl_csr_pkg.sv agl_pick_lowest.sv agl_free_list.sv agl_rr_arb.sv agl_snoop_pkg.sv agl_line_cam.sv agl_snoop_decide.sv agl_snoop_inbound.sv agl_snoop_table.sv agl_snoop_request.sv agl_snoop_events.sv agl_snoop_hazard.sv agl_snoop_fv.sv --top agl_snoop_fv
cover: read_slang -D AGL_NO_ASSERT -I . agl_pkg.sv agl_fabric_pkg.sv agl_csr_pkg.sv agl_pick_lowest.sv agl_free_list.sv agl_rr_arb.sv agl_snoop_pkg.sv agl_line_cam.sv agl_snoop_decide.sv agl_snoop_inbound.sv agl_snoop_table.sv agl_snoop_request.sv agl_snoop_events.sv agl_snoop_hazard.sv agl_snoop_fv.sv --top agl_snoop_fv
prep -top agl_snoop_fv
async2sync

[files]
../../rtl/include/agl_assert.svh
../../rtl/pkg/agl_pkg.sv
../../rtl/pkg/agl_fabric_pkg.sv
../../rtl/pkg/agl_csr_pkg.sv
../../rtl/common/agl_pick_lowest.sv
../../rtl/common/agl_free_list.sv
../../rtl/common/agl_rr_arb.sv
../../rtl/snoop/agl_snoop_pkg.sv
../../rtl/snoop/agl_line_cam.sv
../../rtl/snoop/agl_snoop_decide.sv
../../rtl/snoop/agl_snoop_inbound.sv
../../rtl/snoop/agl_snoop_table.sv
../../rtl/snoop/agl_snoop_request.sv
../../rtl/snoop/agl_snoop_events.sv
../../rtl/snoop/agl_snoop_hazard.sv
agl_snoop_fv.sv
