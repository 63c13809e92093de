# ============================================================================
# tb_budget.py : mix target with single-line writes and a long COMP
# ============================================================================

import cocotb

from tb_perf import mix_run


# Each single-line AW holds its B slot for the grant, commit and COMP latencies
@cocotb.test()
async def test_mix_throughput_single_long_comp(dut):
    await mix_run(dut, "test_mix_throughput_single_long_comp", single=True, comp_latency=150)
