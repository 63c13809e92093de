# ============================================================================
# test_mmu_model.py : pytest tests of the IOMMU reference model
# ============================================================================

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mmu_check import MmuChecker  # noqa: E402
from mmu_model import (  # noqa: E402
    CAUSE_ACCESS, CAUSE_ADDRESS_SIZE, CAUSE_CONTEXT, CAUSE_CROSS_4K, CAUSE_DEVICE_RANGE,
    CAUSE_DISABLED, CAUSE_PERMISSION, CAUSE_TRANSLATION, CAUSE_WALK_ERROR, CONT_ALL,
    CONT_DEVICE_VALID, CONTAINED_OUTCOME, CTRL_BYPASS, CTRL_ENABLE, CTRL_FAULT_IRQ_EN,
    FAULT, FLT_OVERFLOW, FORWARD, ID_VALUE, INV_ALL, INV_BUSY, INV_DEVICE, INV_DEVICE_IOVA,
    INV_DONE, INV_SYNC, INV_VMID, INV_VMID_IPA, REG_CONT_CLEAR, REG_CONT_CLEAR_ALL,
    REG_CONT_DEVICE0, REG_CONT_STATUS, REG_CTRL, REG_DCT_BASE_HI, REG_DCT_BASE_LO, REG_DCT_LIMIT,
    REG_EVT_CONTAINED, REG_EVT_FAULTS, REG_EVT_LOOKUPS, REG_FLT_POP, REG_FLT_STATUS, REG_ID,
    REG_INV_ADDR_HI, REG_INV_ADDR_LO, REG_INV_CMD, REG_INV_DEVICE, REG_INV_STATUS, REG_INV_VMID,
    STAGE_1, STAGE_2, STAGE_NONE, BURST_WRAP, CheckError, Command, FaultRecord, MmuModel,
    candidate_covers, faulted, forwarded, record_from_registers, record_registers)
from mmu_tables import (  # noqa: E402
    MODE_3LEVEL, MODE_4LEVEL, MODE_RESERVED, PTE_RESERVED_MASK, RESP_DECERR, RESP_OKAY,
    RESP_SLVERR, SIZE_1G, SIZE_2M, SIZE_4K, Context, Pte, TableBuilder, TableMemory)

GIB = 1 << 30
MIB = 1 << 20

# ============================================================================
# Bench
# ============================================================================


class Bench:
    """Model, checker and tables, driven one event per cycle."""

    def __init__(self, ctrl=CTRL_ENABLE, limit=64, **sizes):
        self.memory = TableMemory()
        self.tables = TableBuilder(self.memory)
        self.model = MmuModel(self.memory, **sizes)
        self.check = MmuChecker(self.model)
        self.cycle = 0
        base = self.tables.dct_base
        self.reg(REG_DCT_BASE_LO, base & 0xFFFF_FFFF)
        self.reg(REG_DCT_BASE_HI, base >> 32)
        self.reg(REG_DCT_LIMIT, limit)
        self.reg(REG_CTRL, ctrl)

        # A table base change needs ALL before the new value alone is used
        self.flush()

    def tick(self, count=1):
        self.cycle += count
        return self.cycle

    def reg(self, addr, data, pslverr=0):
        self.check.apb_write(self.tick(), addr, data, 0xF, pslverr)

    def read_reg(self, addr, value):
        self.check.apb_read(self.tick(), addr, value, 0)

    def aw(self, addr, device=0, axi_id=0, cycle=None, **fields):
        return self.check.aw_accepted(cycle or self.tick(), axi_id, addr, device=device, **fields)

    def ar(self, addr, device=0, axi_id=0, cycle=None, **fields):
        return self.check.ar_accepted(cycle or self.tick(), axi_id, addr, device=device, **fields)

    def only(self, txn):
        outcomes = self.model.outcomes(txn)
        assert len(outcomes) == 1, outcomes
        return next(iter(outcomes))

    def record(self, txn):
        return self.model.record(txn, self.only(txn))

    def expect(self, txn, outcome):
        """Check the one allowed outcome, then carry the transaction through to its
        response, and clear the containment a faulting write leaves behind."""
        assert self.only(txn) == outcome
        if txn.write:
            self.data(txn)
        if outcome.action == FORWARD:
            self.forward(txn)
            if txn.write:
                self.finish_write(txn)
            else:
                self.finish_read(txn)
            return
        self.terminate(txn)
        if txn.write:
            self.check.up_b(self.tick(), txn.axi_id, RESP_SLVERR)
            self.reg(REG_CONT_CLEAR, txn.device)
        else:
            self.local_read(txn)

    def flush(self):
        self.invalidate(INV_ALL)
        self.complete()
        self.reg(REG_INV_STATUS, INV_DONE)

    def data(self, txn):
        for beat in range(txn.length + 1):
            self.check.w_accepted(self.tick(), txn.serial * 1000 + beat, (1 << 64) - 1, beat == txn.length)

    def forward(self, txn, pa=None, cycle=None, **changes):
        pa = self.only(txn).pa if pa is None else pa
        fields = dict(axi_id=txn.axi_id, length=txn.length, size=txn.size, burst=txn.burst,
                      lock=txn.lock, cache=txn.cache, prot=txn.prot, qos=txn.qos, region=txn.region)
        fields.update(changes)
        if txn.write:
            return self.check.down_aw(cycle or self.tick(), addr=pa, user=txn.relaxed, **fields)
        return self.check.down_ar(cycle or self.tick(), addr=pa, **fields)

    def finish_write(self, txn, resp=RESP_OKAY):
        for beat in range(txn.length + 1):
            data, strb, last = txn.beats[beat]
            self.check.down_w(self.tick(), data, strb, last)
        self.check.down_b(self.tick(), txn.axi_id, resp)
        self.check.up_b(self.tick(), txn.axi_id, resp)

    def finish_read(self, txn, resp=RESP_OKAY):
        for beat in range(txn.length + 1):
            self.check.down_r(self.tick(), txn.axi_id, 0x1234 + beat, resp, beat == txn.length)
        for beat in range(txn.length + 1):
            self.check.up_r(self.tick(), txn.axi_id, 0x1234 + beat, resp, beat == txn.length)

    def local_read(self, txn):
        for beat in range(txn.length + 1):
            self.check.up_r(self.tick(), txn.axi_id, 0, RESP_SLVERR, beat == txn.length)

    def terminate(self, txn, cycle=None):
        self.check.terminated(txn, cycle or self.tick())

    def invalidate(self, kind, device=0, vmid=0, addr=0):
        self.reg(REG_INV_DEVICE, device)
        self.reg(REG_INV_VMID, vmid)
        self.reg(REG_INV_ADDR_LO, addr & 0xFFFF_F000)
        self.reg(REG_INV_ADDR_HI, addr >> 32)
        self.reg(REG_INV_CMD, kind)
        return self.model.commands[-1]

    def complete(self):
        self.read_reg(REG_INV_STATUS, INV_DONE)


def flat(levels=4, device=1, **fields):
    bench = Bench()
    stage1 = bench.tables.stage1(levels)
    bench.tables.device(device, stage1=stage1, **fields)
    return bench, stage1


def nested(levels1=4, levels2=4, device=1, vmid=5, **fields):
    bench = Bench()
    stage2 = bench.tables.stage2(levels2)
    stage1 = bench.tables.stage1(levels1, stage2=stage2)
    bench.tables.device(device, stage1=stage1, stage2=stage2, vmid=vmid, **fields)
    return bench, stage1, stage2


# ============================================================================
# Encodings
# ============================================================================

def test_pte_round_trip():
    rng = random.Random(1)
    for _ in range(500):
        value = rng.getrandbits(64)
        pte = Pte.decode(value)
        assert pte.encode() == value
    pte = Pte(v=1, r=1, w=0, u=1, a=1, d=0, ppn=0xABCDE)
    assert pte.encode() == (0xABCDE << 12) | 0b011011
    assert Pte.decode(1 << 6).reserved == 1 << 6
    assert Pte.decode(1 << 48).reserved == 1 << 48
    assert PTE_RESERVED_MASK == 0xFFFF_0000_0000_0FC0


def test_context_round_trip():
    rng = random.Random(2)
    for _ in range(200):
        words = [rng.getrandbits(64) for _ in range(8)]
        assert Context.decode(words).encode() == words
    context = Context(v=1, s1_mode=MODE_4LEVEL, s2_mode=MODE_3LEVEL, fsup=1, vmid=0x1234,
                      s1_root=0x12_3456_7000, s2_root=0xFFFF_FFFF_F000)
    words = context.encode()
    assert words[0] == 1 | 2 << 1 | 1 << 3 | 1 << 5 | 0x1234 << 16
    assert words[1] == 0x12_3456_7000 and words[2] == 0xFFFF_FFFF_F000
    assert not Context.decode(words).malformed
    assert Context.decode([words[0] | 1 << 6] + words[1:]).malformed
    assert Context.decode([words[0] | 1 << 40] + words[1:]).malformed
    assert Context.decode(words[:1] + [words[1] | 1] + words[2:]).malformed
    assert Context.decode(words[:2] + [words[2] | 1 << 50] + words[3:]).malformed
    assert Context.decode(words[:7] + [1]).malformed
    assert Context(s1_mode=MODE_RESERVED).malformed


def test_fault_record_registers_round_trip():
    record = FaultRecord(CAUSE_PERMISSION, STAGE_2, 3, 1, 0, 0xA5, 0xBEEF, 0xFEDC_BA98_7654_3210,
                         0x8765_4321_0FED)
    assert record_from_registers(record_registers(record)) == record


# ============================================================================
# Translation
# ============================================================================

@pytest.mark.parametrize("levels", [3, 4])
def test_stage1_only_4k(levels):
    bench, stage1 = flat(levels)
    stage1.map(0x1234_5000, 0x9_8765_4000)
    txn = bench.ar(0x1234_5678, device=1)
    assert bench.only(txn) == forwarded(0x9_8765_4678)
    bench.forward(txn)
    bench.finish_read(txn)
    bench.check.finish()


@pytest.mark.parametrize("size,page", [(SIZE_2M, 2 * MIB), (SIZE_1G, GIB)])
def test_superpages(size, page):
    bench, stage1 = flat(4)
    stage1.map(0x40_0000_0000, 0x1_0000_0000 + 0 * page, size)
    offset = page - 64
    txn = bench.ar(0x40_0000_0000 + offset, device=1)
    assert bench.only(txn) == forwarded(0x1_0000_0000 + offset)
    tlb = bench.model.cache_candidates("tlb")
    assert [candidate.grain for candidate in tlb] == [size]


def test_nested_cold_walk_reads_25():
    bench, stage1, stage2 = nested(4, 4)
    for table in range(40):
        stage2.map(bench.tables._next_ipa + table * 4096, 0, SIZE_4K)
    stage1.map(0x7000_1000, 0x20_0000)
    stage2.map(0x20_0000, 0x5555_5000)
    outcome, reads = bench.model.translate_uncached(1, 0x7000_1040)
    assert outcome == forwarded(0x5555_5040)
    assert len(reads) == 25
    assert reads[0] == bench.tables.context_address(1)


def test_nested_combined_page_size():
    bench, stage1, stage2 = nested(4, 4)
    stage1.map(0xC000_0000, 0x4000_0000, SIZE_1G)
    stage2.map(0x4000_0000, 0x8_0000_0000, SIZE_2M)
    stage2.map(0x4020_0000, 0x9_0000_0000, SIZE_2M)
    first = bench.ar(0xC000_0100, device=1)
    second = bench.ar(0xC020_0100, device=1)
    assert bench.only(first) == forwarded(0x8_0000_0100)
    assert bench.only(second) == forwarded(0x9_0000_0100)
    sizes = {candidate.grain for candidate in bench.model.cache_candidates("tlb")}
    assert sizes == {SIZE_2M}


def test_three_level_stage2_with_four_level_stage1():
    bench, stage1, stage2 = nested(4, 3)
    stage1.map(0x1000, 0x3000)
    stage2.map(0x3000, 0xAB_C000)
    assert bench.only(bench.aw(0x1008, device=1)) == forwarded(0xAB_C008)


def test_stage1_off_stage2_on():
    bench = Bench()
    stage2 = bench.tables.stage2(4)
    bench.tables.device(2, stage2=stage2, vmid=9)
    stage2.map(0x5000, 0x7_7000)
    assert bench.only(bench.ar(0x5010, device=2)) == forwarded(0x7_7010)
    txn = bench.ar(0x1_0000_0000_5010, device=2)
    assert bench.only(txn) == faulted(CAUSE_ADDRESS_SIZE, STAGE_2, 0, 0x1_0000_0000_5010)


def test_both_stages_off_passes_address():
    bench = Bench()
    bench.tables.device(3)
    assert bench.only(bench.ar(0xFFFF_1234_5678, device=3)) == forwarded(0xFFFF_1234_5678)
    assert bench.only(bench.ar(1 << 48, device=3)) == faulted(CAUSE_ADDRESS_SIZE, STAGE_NONE, 0)


# ============================================================================
# Faults and records
# ============================================================================

def test_device_range_and_context_faults():
    bench, stage1 = flat(4, fsup=1)
    txn = bench.ar(0x1000, device=64, axi_id=3)
    assert bench.record(txn) == FaultRecord(CAUSE_DEVICE_RANGE, 0, 0, 0, 0, 3, 64, 0x1000, 0)
    bench.tables.write_context(2, Context(v=0))
    assert bench.only(bench.ar(0x1000, device=2)) == faulted(CAUSE_CONTEXT)
    bench.tables.write_context(4, Context(v=1, s1_mode=MODE_RESERVED))
    assert bench.only(bench.ar(0x1000, device=4)) == faulted(CAUSE_CONTEXT)
    bench.tables.write_context(5, Context(v=1, reserved=(0, 0, 0, 0, 0, 0, 0, 1 << 63)))
    assert bench.only(bench.ar(0x1000, device=5)) == faulted(CAUSE_CONTEXT)
    bench.tables.write_context(6, Context(v=1, fsup=1, reserved=(1 << 6,) + (0,) * 7))
    assert bench.record(bench.ar(0x1000, device=6)).cause == CAUSE_CONTEXT


def test_walk_errors_at_each_stage():
    bench, stage1, stage2 = nested(4, 4)
    stage1.map(0x6000, 0x9000)
    stage2.map(0x9000, 0x12_3000)
    bench.memory.set_error(bench.tables.context_address(1), RESP_DECERR)
    bench.expect(bench.ar(0x6000, device=1), faulted(CAUSE_WALK_ERROR))
    bench.memory.clear_error(bench.tables.context_address(1))

    pte_pa = stage1.entry_pa(0x6000, 2)
    bench.memory.set_error(pte_pa, 1)
    bench.expect(bench.ar(0x6000, device=1), faulted(CAUSE_WALK_ERROR, STAGE_1, 2))
    bench.memory.clear_error(pte_pa)
    bench.expect(bench.ar(0x6000, device=1), forwarded(0x12_3000))
    bench.flush()

    leaf_pa = stage2.entry_pa(0x9000, 3)
    bench.memory.set_error(leaf_pa, RESP_SLVERR)
    txn = bench.aw(0x6010, device=1, prot=1)
    assert bench.record(txn) == FaultRecord(CAUSE_WALK_ERROR, STAGE_2, 3, 1, 1, 0, 1, 0x6010, 0x9010)


def test_translation_faults_stage1():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    cases = [
        (dict(v=0), 3),
        (dict(reserved=1 << 7), 3),
        (dict(reserved=1 << 50), 3),
        (dict(r=0, w=1), 3),
    ]
    for change, level in cases:
        stage1.map(0x1000, 0x2000)
        stage1.set_pte(0x1000, level, **change)
        bench.flush()
        bench.expect(bench.ar(0x1000, device=1), faulted(CAUSE_TRANSLATION, STAGE_1, level))
    stage1.map(0x1000, 0x2000)
    stage1.set_pte(0x1000, 3, r=0, w=0)
    bench.flush()
    bench.expect(bench.ar(0x1000, device=1), faulted(CAUSE_TRANSLATION, STAGE_1, 3))
    stage1.set_pte(0x1000, 0, r=1)
    bench.flush()
    bench.expect(bench.ar(0x1000, device=1), faulted(CAUSE_TRANSLATION, STAGE_1, 0))


def test_misaligned_superpages():
    bench, stage1 = flat(4)
    stage1.map(0x4000_0000, 0x1000, SIZE_1G, aligned=False)
    stage1.map(0x8020_0000, 0x20_1000, SIZE_2M, aligned=False)
    stage1.map(0x80A0_0000, 0x20_0000, SIZE_2M)
    assert bench.only(bench.ar(0x4000_0000, device=1)) == faulted(CAUSE_TRANSLATION, STAGE_1, 1)
    assert bench.only(bench.ar(0x8020_0000, device=1)) == faulted(CAUSE_TRANSLATION, STAGE_1, 2)
    assert bench.only(bench.ar(0x80A0_0040, device=1)) == forwarded(0x20_0040)


def test_permission_access_and_dirty_rules():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000, r=1, w=0, u=1)
    stage1.map(0x3000, 0x4000, r=1, w=1, d=0)
    stage1.map(0x5000, 0x6000, a=0)
    stage1.map(0x7000, 0x8000, u=0)
    bench.expect(bench.ar(0x1000, device=1), forwarded(0x2000))
    bench.expect(bench.aw(0x1000, device=1), faulted(CAUSE_PERMISSION, STAGE_1, 3))
    bench.expect(bench.ar(0x3000, device=1), forwarded(0x4000))
    bench.expect(bench.aw(0x3000, device=1), faulted(CAUSE_ACCESS, STAGE_1, 3))
    bench.expect(bench.ar(0x5000, device=1), faulted(CAUSE_ACCESS, STAGE_1, 3))
    bench.expect(bench.ar(0x7000, device=1, prot=0), faulted(CAUSE_PERMISSION, STAGE_1, 3))
    bench.expect(bench.ar(0x7000, device=1, prot=1), forwarded(0x8000))


def test_stage2_ignores_u_and_needs_r_for_tables():
    bench, stage1, stage2 = nested(4, 4)
    stage1.map(0x1000, 0x10_0000)
    stage2.map(0x10_0000, 0x20_0000, u=0)
    bench.expect(bench.ar(0x1000, device=1, prot=0), forwarded(0x20_0000))
    level, table_ipa, table_pa = stage1.tables(0x1000)[2]
    entry_ipa = stage1.entry_address(0x1000, 2)
    stage2.map(table_ipa, table_pa, r=0, w=0, a=1)
    bench.flush()
    bench.expect(bench.ar(0x1000, device=1), faulted(CAUSE_TRANSLATION, STAGE_2, 3, entry_ipa))
    stage2.map(table_ipa, table_pa, r=0, w=1)
    bench.flush()
    bench.expect(bench.ar(0x1000, device=1), faulted(CAUSE_TRANSLATION, STAGE_2, 3, entry_ipa))


def test_stage2_table_permission_fault():
    bench, stage1, stage2 = nested(4, 4)
    stage1.map(0x1000, 0x10_0000)
    stage2.map(0x10_0000, 0x20_0000)
    _, table_ipa, table_pa = stage1.tables(0x1000)[1]
    entry_ipa = stage1.entry_address(0x1000, 1)
    stage2.map(table_ipa, table_pa, r=0, w=0, u=1, a=1)
    stage2.set_pte(table_ipa, 3, r=0, w=0, ppn=0, v=1)
    stage2.write_pte(table_ipa, 3, Pte(v=1, r=0, w=0, u=1, a=1, ppn=1 << 20).encode())
    bench.expect(bench.ar(0x1000, device=1), faulted(CAUSE_TRANSLATION, STAGE_2, 3, entry_ipa))
    stage2.write_pte(table_ipa, 3, Pte(v=1, r=0, w=0, u=1, a=1, ppn=table_pa >> 12).encode())
    stage2.map(table_ipa, table_pa, r=1, w=0, a=0)
    bench.flush()
    bench.expect(bench.ar(0x1000, device=1), faulted(CAUSE_ACCESS, STAGE_2, 3, entry_ipa))
    stage2.write_pte(table_ipa, 3, Pte(v=1, r=0, w=0, u=1, a=1, ppn=table_pa >> 12).encode())
    bench.flush()
    bench.expect(bench.ar(0x1000, device=1), faulted(CAUSE_TRANSLATION, STAGE_2, 3, entry_ipa))


def test_stage2_final_faults_report_ipa():
    bench, stage1, stage2 = nested(4, 4)
    stage1.map(0x1000, 0x10_0000)
    stage2.map(0x10_0000, 0x20_0000, w=1, d=0)
    txn = bench.aw(0x1040, device=1, axi_id=9)
    assert bench.record(txn) == FaultRecord(CAUSE_ACCESS, STAGE_2, 3, 1, 0, 9, 1, 0x1040, 0x10_0040)
    bench3, s1, s2 = nested(4, 3)
    s1.map(0x2000, 0xFF_0000_0000)
    assert bench3.only(bench3.ar(0x2010, device=1)) == faulted(CAUSE_ADDRESS_SIZE, STAGE_2, 1, 0xFF_0000_0010)


def test_address_size_stage1_and_stage2_level():
    bench, stage1 = flat(3)
    assert bench.only(bench.ar(1 << 39, device=1)) == faulted(CAUSE_ADDRESS_SIZE, STAGE_1, 1)
    bench4, stage14 = flat(4)
    assert bench4.only(bench4.ar(1 << 48, device=1)) == faulted(CAUSE_ADDRESS_SIZE, STAGE_1, 0)


def test_suppress_bit():
    bench, stage1 = flat(4, fsup=1)
    stage1.map(0x1000, 0x2000, w=0)
    txn = bench.aw(0x1000, device=1)
    outcome = bench.only(txn)
    assert outcome.action == FAULT and outcome.suppressed
    assert bench.model.record(txn, outcome) is None
    bench.expect(txn, outcome)
    crossing = bench.ar(0xFC0, device=1, length=1, size=6)
    assert bench.record(crossing).cause == CAUSE_CROSS_4K
    far = bench.ar(0x1000, device=100)
    assert bench.record(far).cause == CAUSE_DEVICE_RANGE


def test_crossing_check():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    assert bench.only(bench.ar(0x1FC0, device=1, length=0, size=6)) == forwarded(0x2FC0)
    assert bench.only(bench.ar(0x1FC0, device=1, length=1, size=6)) == faulted(CAUSE_CROSS_4K)
    assert bench.only(bench.ar(0x1FFF, device=1, length=0, size=6)) == forwarded(0x2FFF)
    assert bench.only(bench.ar(0x1F00, device=1, length=3, size=6)) == forwarded(0x2F00)
    assert bench.only(bench.ar(0x1FC0, device=1, length=3, size=6, burst=BURST_WRAP)) == forwarded(0x2FC0)
    assert bench.only(bench.ar(0x1000, device=1, length=63, size=6)) == forwarded(0x2000)


def test_bypass_and_abort():
    bench = Bench(ctrl=CTRL_BYPASS)
    assert bench.only(bench.ar(0x1234_5678_9ABC)) == forwarded(0x1234_5678_9ABC)
    assert bench.only(bench.ar(1 << 48 | 0x40)) == faulted(CAUSE_ADDRESS_SIZE)
    assert bench.only(bench.ar(0xFC0, length=1)) == faulted(CAUSE_CROSS_4K)
    bench.reg(REG_CTRL, 0)
    txn = bench.aw(0x40, device=7, axi_id=2)
    assert bench.record(txn) == FaultRecord(CAUSE_DISABLED, 0, 0, 1, 0, 2, 7, 0x40, 0)
    same_cycle = bench.ar(0x40, cycle=bench.cycle + 1)
    bench.reg(REG_CTRL, CTRL_BYPASS)
    assert bench.only(same_cycle) == forwarded(0x40)


# ============================================================================
# Design review cases
# ============================================================================

def test_i6_write_after_warming_read_reports_exact_fault():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000, w=1, d=0)
    read = bench.ar(0x1000, device=1)
    bench.forward(read)
    bench.finish_read(read)
    write = bench.aw(0x1000, device=1)
    assert bench.model.outcomes(write) == {faulted(CAUSE_ACCESS, STAGE_1, 3)}


def test_i6_suppressed_device_gets_no_record():
    bench, stage1 = flat(4, fsup=1)
    stage1.map(0x1000, 0x2000, w=0)
    read = bench.ar(0x1000, device=1)
    bench.forward(read)
    write = bench.aw(0x1000, device=1)
    assert bench.only(write) == faulted(CAUSE_PERMISSION, STAGE_1, 3, suppressed=True)


def test_i6_upgrade_without_invalidation_passes():
    bench, stage1, stage2 = nested(4, 4)
    stage1.map(0x1000, 0x10_0000, w=0)
    stage2.map(0x10_0000, 0x20_0000, w=0)
    read = bench.ar(0x1000, device=1)
    bench.forward(read)
    stage1.set_pte(0x1000, 3, w=1, d=1)
    stage2.set_pte(0x10_0000, 3, w=1, d=1)
    write = bench.aw(0x1000, device=1)
    assert bench.model.outcomes(write) == {forwarded(0x20_0000)}


def test_i4_local_response_waits_for_older_forwarded_b():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    good = bench.aw(0x1000, device=1, axi_id=7)
    bad = bench.aw(0x9000, device=2, axi_id=7)
    bench.data(good)
    bench.data(bad)
    bench.forward(good)
    bench.terminate(bad)
    bench.check.down_w(bench.tick(), *good.beats[0])
    bench.check.down_b(bench.tick(), 7, RESP_OKAY)
    with pytest.raises(CheckError, match="overtook|is 2, expected 0"):
        bench.check.up_b(bench.tick(), 7, RESP_SLVERR)


def test_i4_correct_order_passes_for_b_and_r():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    good = bench.aw(0x1000, device=1, axi_id=7)
    bad = bench.aw(0x9000, device=1, axi_id=7)
    bench.data(good)
    bench.data(bad)
    bench.forward(good)
    bench.terminate(bad)
    bench.finish_write(good)
    bench.check.up_b(bench.tick(), 7, RESP_SLVERR)
    read = bench.ar(0x1000, device=5, axi_id=7)
    assert bench.only(read) == faulted(CAUSE_CONTEXT)
    bench.terminate(read)
    bench.local_read(read)


def test_i4_local_read_overtakes_forwarded_read():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    good = bench.ar(0x1000, device=1, axi_id=4)
    bad = bench.ar(0x1000, device=9, axi_id=4)
    bench.forward(good)
    bench.terminate(bad)
    with pytest.raises(CheckError, match="overtook"):
        bench.check.up_r(bench.tick(), 4, 0, RESP_SLVERR, 1)


def test_i1_mux_switches_inside_a_burst_between_ids():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    long_read = bench.ar(0x1000, device=1, axi_id=1, length=3)
    local = bench.ar(0x1000, device=9, axi_id=2, length=1)
    younger = bench.ar(0x1040, device=1, axi_id=2)
    bench.forward(long_read)
    bench.terminate(local)
    bench.forward(younger)
    check = bench.check
    check.down_r(bench.tick(), 1, 0xA0, RESP_OKAY, 0)
    check.up_r(bench.tick(), 1, 0xA0, RESP_OKAY, 0)
    check.down_r(bench.tick(), 2, 0xB0, RESP_OKAY, 1)
    check.up_r(bench.tick(), 2, 0, RESP_SLVERR, 0)
    check.down_r(bench.tick(), 1, 0xA1, RESP_OKAY, 0)
    check.up_r(bench.tick(), 1, 0xA1, RESP_OKAY, 0)
    with pytest.raises(CheckError):
        check.up_r(bench.tick(), 2, 0xB0, RESP_OKAY, 1)


def test_i1_interleaved_order_accepted():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    long_read = bench.ar(0x1000, device=1, axi_id=1, length=1)
    local = bench.ar(0x1000, device=9, axi_id=2, length=1)
    younger = bench.ar(0x1040, device=1, axi_id=2)
    bench.forward(long_read)
    bench.terminate(local)
    bench.forward(younger)
    check = bench.check
    check.down_r(bench.tick(), 1, 0xA0, RESP_OKAY, 0)
    check.down_r(bench.tick(), 2, 0xB0, RESP_OKAY, 1)
    check.up_r(bench.tick(), 2, 0, RESP_SLVERR, 0)
    check.up_r(bench.tick(), 1, 0xA0, RESP_OKAY, 0)
    check.up_r(bench.tick(), 2, 0, RESP_SLVERR, 1)
    check.up_r(bench.tick(), 2, 0xB0, RESP_OKAY, 1)
    check.down_r(bench.tick(), 1, 0xA1, RESP_OKAY, 1)
    check.up_r(bench.tick(), 1, 0xA1, RESP_OKAY, 1)
    check.finish()


# ============================================================================
# Containment
# ============================================================================

def contain_bench():
    bench, stage1 = flat(4)
    for device in range(2, 12):
        bench.tables.device(device, stage1=stage1)
    stage1.map(0x1000, 0x2000)
    stage1.map(0x3000, 0x4000)
    return bench, stage1


def test_i5_strict_data_then_flag():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1)
    flag = bench.aw(0x1000, device=1)
    reader = bench.ar(0x3000, device=1)
    other = bench.aw(0x3000, device=2)
    bench.data(data)
    bench.data(flag)
    bench.data(other)
    bench.terminate(data)
    assert bench.model.outcomes(flag) == {CONTAINED_OUTCOME}
    assert bench.model.outcomes(reader) == {CONTAINED_OUTCOME}
    with pytest.raises(CheckError):
        bench.forward(flag, pa=0x2000)
    bench.terminate(flag)
    bench.terminate(reader)
    assert bench.only(other) == forwarded(0x4000)
    bench.forward(other)
    bench.read_reg(REG_EVT_CONTAINED, 2)
    bench.read_reg(REG_EVT_FAULTS, 1)
    bench.read_reg(REG_CONT_STATUS, 1)
    bench.read_reg(REG_CONT_DEVICE0, CONT_DEVICE_VALID | 1)


def test_read_gate_holds_reads_behind_strict_writes():
    bench, _ = contain_bench()
    write = bench.aw(0x1000, device=2)
    reader = bench.ar(0x3000, device=1)
    with pytest.raises(CheckError, match="waited for"):
        bench.forward(reader)
    bench.forward(write)
    with pytest.raises(CheckError, match="still in the AW queue"):
        bench.forward(reader, cycle=write.leave_cycle)
    bench.forward(reader, cycle=write.leave_cycle + 1)


def test_relaxed_write_does_not_hold_reads():
    bench, _ = contain_bench()
    bench.aw(0x1000, device=2, relaxed=1)
    reader = bench.ar(0x3000, device=1)
    bench.forward(reader)


def test_i5_strict_fault_read_reported_termination():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1)
    reader = bench.ar(0x3000, device=1)
    bench.terminate(data)
    with pytest.raises(CheckError):
        bench.forward(reader, pa=0x4000)


def test_same_cycle_aw_is_older_than_ar():
    bench, _ = contain_bench()
    cycle = bench.tick()
    write = bench.aw(0x1000, device=1, cycle=cycle)
    read = bench.ar(0x3000, device=1, cycle=cycle)
    with pytest.raises(CheckError, match="waited for"):
        bench.forward(read)
    bench.forward(write)
    bench.forward(read, cycle=write.leave_cycle + 1)


def test_relaxed_fault_holds_younger_reads():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1, relaxed=1)
    late = bench.ar(0x1000, device=1)
    other = bench.ar(0x3000, device=2)
    assert bench.model.outcomes(late) == {forwarded(0x2000), CONTAINED_OUTCOME}
    bench.terminate(data)
    assert bench.model.outcomes(late) == {CONTAINED_OUTCOME}
    with pytest.raises(CheckError):
        bench.forward(late, pa=0x2000)
    bench.terminate(late)
    assert bench.only(other) == forwarded(0x4000)
    bench.forward(other)


def test_relaxed_fault_same_cycle_read_is_contained():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1, relaxed=1)
    read = bench.ar(0x3000, device=1)
    bench.terminate(data, cycle=bench.cycle + 3)
    assert bench.model.outcomes(read) == {CONTAINED_OUTCOME}
    with pytest.raises(CheckError):
        bench.forward(read, pa=0x4000, cycle=data.leave_cycle)


def test_read_forwarded_ahead_of_relaxed_fault_is_an_error():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1, relaxed=1)
    read = bench.ar(0x3000, device=1)
    bench.forward(read, pa=0x4000)
    with pytest.raises(CheckError, match="faulted and contains it"):
        bench.terminate(data)


def test_read_forwarded_ahead_of_unseen_relaxed_fault_is_an_error():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1, relaxed=1)
    read = bench.ar(0x3000, device=1)
    bench.forward(read, pa=0x4000)
    bench.data(data)
    with pytest.raises(CheckError, match="faulted and contains it"):
        bench.check.up_b(bench.tick(), 0, RESP_SLVERR)


def test_record_passes_unseen_contained_write():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1)
    held = bench.aw(0x1000, device=1)
    other = bench.aw(0x9000, device=2)
    data_record = bench.record(data)
    other_record = bench.record(other)
    for txn in (data, held, other):
        bench.data(txn)
    bench.terminate(data)
    assert bench.model.outcomes(held) == {CONTAINED_OUTCOME}
    bench.check.fault_record(bench.tick(), data_record)
    bench.check.fault_record(bench.tick(), other_record)
    assert held.outcome == CONTAINED_OUTCOME
    assert other.outcome.action == FAULT
    with pytest.raises(CheckError):
        bench.check.fault_record(bench.tick(), other_record)


def test_record_cannot_pass_queued_forwarding_write():
    bench, _ = contain_bench()
    mapped = bench.aw(0x1000, device=2)
    faulting = bench.aw(0x9000, device=3)
    record = bench.record(faulting)
    bench.data(mapped)
    bench.data(faulting)
    with pytest.raises(CheckError):
        bench.check.fault_record(bench.tick(), record)


def test_clear_releases_later_transactions_only():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1)
    before = bench.aw(0x1000, device=1)
    bench.terminate(data)
    bench.reg(REG_CONT_CLEAR, 1)
    clear_cycle = bench.cycle
    at_clear = bench.aw(0x1000, device=1, cycle=clear_cycle)
    after = bench.aw(0x3000, device=1)
    assert bench.model.outcomes(before) == {CONTAINED_OUTCOME}
    assert bench.model.outcomes(at_clear) == {forwarded(0x2000)}
    assert bench.model.outcomes(after) == {forwarded(0x4000)}
    bench.read_reg(REG_CONT_STATUS, 0)


def test_full_table_falls_back_to_all_devices():
    bench, _ = contain_bench()
    faulting = []
    for device in range(2, 11):
        write = bench.aw(0x9000 + device * 0x1000, device=device)
        faulting.append(write)
    for write in faulting:
        bench.terminate(write)
    bench.read_reg(REG_CONT_STATUS, 0xFF | CONT_ALL)
    stranger = bench.aw(0x1000, device=1)
    assert bench.model.outcomes(stranger) == {CONTAINED_OUTCOME}
    bench.reg(REG_CONT_CLEAR, 2)
    still = bench.aw(0x1000, device=1)
    assert bench.model.outcomes(still) == {CONTAINED_OUTCOME}
    bench.read_reg(REG_CONT_STATUS, 0xFE | CONT_ALL)
    bench.reg(REG_CONT_CLEAR_ALL, 0)
    free = bench.aw(0x1000, device=1)
    assert bench.model.outcomes(free) == {forwarded(0x2000)}
    bench.read_reg(REG_CONT_STATUS, 0)


def small_table_bench():
    bench = Bench(contain_entries=2)
    stage1 = bench.tables.stage1(4)
    for device in range(1, 8):
        bench.tables.device(device, stage1=stage1)
    stage1.map(0x1000, 0x2000)
    stage1.map(0x3000, 0x4000)
    return bench


def fill_table_across_clear_all(bench, seen):
    """Faults of devices 2 and 3 and a CONT_CLEAR_ALL, then a fault of device 4.
    With `seen` False the first two terminations are revealed only by their B
    after the clear, so either side of the clear is allowed for them."""
    first = bench.aw(0x9000, device=2, axi_id=2)
    second = bench.aw(0xA000, device=3, axi_id=3)
    bench.data(first)
    bench.data(second)
    bench.reg(REG_CONT_CLEAR_ALL, 0)
    if seen:
        bench.terminate(first)
        bench.terminate(second)
    bench.check.up_b(bench.tick(), 2, RESP_SLVERR)
    bench.check.up_b(bench.tick(), 3, RESP_SLVERR)
    third = bench.aw(0xB000, device=4, axi_id=4)
    same = bench.aw(0x1000, device=2, axi_id=5)
    stranger = bench.aw(0x3000, device=5, axi_id=6)
    bench.terminate(third)
    return same, stranger


def test_fallback_open_when_entries_may_predate_clear_all():
    bench = small_table_bench()
    same, stranger = fill_table_across_clear_all(bench, seen=False)
    assert bench.model.outcomes(same) == {forwarded(0x2000), CONTAINED_OUTCOME}
    assert bench.model.outcomes(stranger) == {forwarded(0x4000), CONTAINED_OUTCOME}
    bench.forward(same, pa=0x2000)
    bench.forward(stranger, pa=0x4000)


def test_fallback_certain_when_entries_follow_clear_all():
    bench = small_table_bench()
    same, stranger = fill_table_across_clear_all(bench, seen=True)
    assert bench.model.outcomes(same) == {CONTAINED_OUTCOME}
    assert bench.model.outcomes(stranger) == {CONTAINED_OUTCOME}
    with pytest.raises(CheckError):
        bench.forward(stranger, pa=0x4000)


def test_contained_write_does_not_contain_again():
    bench, _ = contain_bench()
    data = bench.aw(0x9000, device=1)
    again = bench.aw(0xA000, device=1)
    bench.terminate(data)
    bench.terminate(again)
    bench.reg(REG_CONT_CLEAR, 1)
    after = bench.aw(0x1000, device=1)
    assert bench.model.outcomes(after) == {forwarded(0x2000)}


# ============================================================================
# Invalidation
# ============================================================================

def matching(kind, candidate, **operands):
    command = Command(0, kind, operands.get("device", 0), operands.get("vmid", 0),
                      operands.get("addr", 0), 0, 0)
    return command.matches(candidate)


def test_invalidation_match_rules():
    bench, stage1, stage2 = nested(4, 4, device=1, vmid=5)
    stage1.map(0x20_1000, 0x10_0000)
    stage2.map(0x10_0000, 0x20_0000)
    bench.ar(0x20_1000, device=1)
    candidates = {kind: bench.model.cache_candidates(kind) for kind in ("ctx", "s1", "s2", "tlb")}
    assert all(candidates.values())
    tlb = candidates["tlb"][0]
    s1 = [c for c in candidates["s1"] if c.grain == 2][0]
    s2 = [c for c in candidates["s2"] if candidate_covers(c, 0x10_0000)][0]
    ctx = candidates["ctx"][0]
    assert all(matching(INV_ALL, c) for c in (tlb, s1, s2, ctx))
    assert [matching(INV_VMID, c, vmid=5) for c in (tlb, s1, s2, ctx)] == [True, True, True, False]
    assert not matching(INV_VMID, tlb, vmid=6)
    assert [matching(INV_DEVICE, c, device=1) for c in (tlb, s1, s2, ctx)] == [True, True, False, True]
    assert [matching(INV_DEVICE_IOVA, c, device=1, addr=0x20_1FFF) for c in (tlb, s1, s2, ctx)] == \
        [True, True, False, False]
    assert not matching(INV_DEVICE_IOVA, tlb, device=1, addr=0x20_2000)
    assert matching(INV_DEVICE_IOVA, s1, device=1, addr=0x20_2000)
    assert not matching(INV_DEVICE_IOVA, s1, device=1, addr=0x40_0000)
    assert not matching(INV_DEVICE_IOVA, tlb, device=2, addr=0x20_1000)
    assert [matching(INV_VMID_IPA, c, vmid=5, addr=0x10_0FFF) for c in (tlb, s1, s2, ctx)] == \
        [True, True, True, False]
    assert not matching(INV_VMID_IPA, s2, vmid=5, addr=0x10_1000)
    assert not any(matching(INV_SYNC, c) for c in (tlb, s1, s2, ctx))


def test_stale_translation_allowed_until_invalidation_completes():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    warm = bench.ar(0x1000, device=1)
    bench.forward(warm)
    bench.finish_read(warm)
    stage1.map(0x1000, 0x5000)
    stale = bench.ar(0x1000, device=1)
    assert bench.model.outcomes(stale) == {forwarded(0x2000), forwarded(0x5000)}
    bench.forward(stale, pa=0x2000)
    bench.finish_read(stale)
    old = bench.ar(0x1000, device=1)
    bench.invalidate(INV_DEVICE_IOVA, device=1, addr=0x1000)
    new = bench.ar(0x1000, device=1)
    assert bench.model.outcomes(new) == {forwarded(0x5000)}
    assert forwarded(0x2000) in bench.model.outcomes(old)
    bench.forward(old, pa=0x2000)
    bench.finish_read(old)
    bench.complete()
    later = bench.ar(0x1000, device=1)
    with pytest.raises(CheckError):
        bench.forward(later, pa=0x2000)


def test_completion_before_old_response_is_an_error():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    read = bench.ar(0x1000, device=1)
    bench.forward(read)
    bench.invalidate(INV_SYNC)
    with pytest.raises(CheckError, match="before the response"):
        bench.complete()


def test_old_transaction_may_not_use_removed_entry_after_completion():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    bench.expect(bench.ar(0x1000, device=1), forwarded(0x2000))
    stage1.map(0x1000, 0x5000)
    old = bench.ar(0x1000, device=1)
    bench.invalidate(INV_DEVICE_IOVA, device=1, addr=0x1000)
    assert bench.model.outcomes(old) == {forwarded(0x2000), forwarded(0x5000)}
    bench.complete()
    with pytest.raises(CheckError):
        bench.forward(old, pa=0x2000)
    bench.forward(old, pa=0x5000)


def test_old_transaction_using_removed_entry_must_respond_before_completion():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    bench.expect(bench.ar(0x1000, device=1), forwarded(0x2000))
    stage1.map(0x1000, 0x5000)
    old = bench.ar(0x1000, device=1)
    bench.invalidate(INV_DEVICE_IOVA, device=1, addr=0x1000)
    bench.forward(old, pa=0x2000)
    with pytest.raises(CheckError, match="removed"):
        bench.complete()


def test_vmid_ipa_kills_stage2_entry():
    bench, stage1, stage2 = nested(4, 4)
    stage1.map(0x1000, 0x10_0000)
    stage2.map(0x10_0000, 0x20_0000)
    warm = bench.ar(0x1000, device=1)
    bench.forward(warm)
    bench.finish_read(warm)
    stage2.map(0x10_0000, 0x30_0000)
    racing = bench.ar(0x1000, device=1)
    assert bench.model.outcomes(racing) == {forwarded(0x20_0000), forwarded(0x30_0000)}
    bench.forward(racing, pa=0x30_0000)
    bench.finish_read(racing)
    bench.invalidate(INV_VMID_IPA, vmid=5, addr=0x10_0000)
    bench.complete()
    after = bench.ar(0x1000, device=1)
    assert bench.model.outcomes(after) == {forwarded(0x30_0000)}


def test_table_change_during_walk_mixes_levels():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    txn = bench.ar(0x1000, device=1)
    stage1.map(0x1000, 0x7000)
    assert bench.model.outcomes(txn) == {forwarded(0x2000), forwarded(0x7000)}


def test_invalidation_registers():
    bench = Bench()
    issued = len(bench.model.commands)
    bench.reg(REG_INV_CMD, 0, pslverr=1)
    bench.reg(REG_INV_CMD, 7, pslverr=1)
    assert len(bench.model.commands) == issued
    bench.invalidate(INV_SYNC)
    values, _ = bench.model.apb_read(bench.tick(), REG_INV_STATUS)
    assert values == {INV_BUSY, INV_DONE}
    assert bench.model.apb_write(bench.tick(), REG_INV_CMD, INV_SYNC, pslverr=1) == {False, True}
    bench.read_reg(REG_INV_STATUS, INV_DONE)
    bench.reg(REG_INV_STATUS, INV_DONE)
    bench.read_reg(REG_INV_STATUS, 0)


# ============================================================================
# Registers
# ============================================================================

def test_dct_limit_edges():
    bench = Bench(limit=0x1_FFFF)
    bench.tables.write_context(0xFFFF, Context(v=1))
    assert bench.only(bench.ar(0x40, device=0xFFFF)) == forwarded(0x40)
    bench.reg(REG_DCT_LIMIT, 5)
    bench.flush()
    assert bench.only(bench.ar(0x40, device=5)) == faulted(CAUSE_DEVICE_RANGE)
    bench.tables.write_context(0, Context(v=1))
    bench.reg(REG_DCT_LIMIT, 0)
    racing = bench.ar(0x40, device=0)
    assert bench.model.outcomes(racing) == {forwarded(0x40), faulted(CAUSE_DEVICE_RANGE)}
    bench.expect(bench.ar(0x40, device=5), faulted(CAUSE_DEVICE_RANGE))


def test_table_base_change_allows_either_until_all_completes():
    bench = Bench()
    bench.tables.write_context(1, Context(v=1))
    other = 0x0000_7E00_0000
    bench.tables.write_context(1, Context(v=0), dct_base=other)
    bench.reg(REG_DCT_BASE_LO, other)
    txn = bench.ar(0x40, device=1)
    assert bench.model.outcomes(txn) == {forwarded(0x40), faulted(CAUSE_CONTEXT)}
    bench.terminate(txn)
    bench.local_read(txn)
    bench.flush()
    assert bench.model.outcomes(bench.ar(0x40, device=1)) == {faulted(CAUSE_CONTEXT)}


def test_register_reset_values_and_errors():
    memory = TableMemory()
    model = MmuModel(memory)
    for addr in (REG_CTRL, REG_DCT_BASE_LO, REG_DCT_BASE_HI, REG_DCT_LIMIT, REG_FLT_STATUS,
                 REG_INV_DEVICE, REG_INV_VMID, REG_INV_ADDR_LO, REG_INV_ADDR_HI, REG_INV_STATUS,
                 REG_CONT_STATUS, REG_EVT_LOOKUPS, REG_EVT_FAULTS, REG_EVT_CONTAINED):
        assert model.apb_read(0, addr) == ({0}, False), hex(addr)
    assert model.apb_read(0, REG_ID) == ({ID_VALUE}, False)
    assert model.apb_read(0, 0x0FC) == ({0}, True)
    assert model.apb_write(1, REG_ID, 5) == {True}
    assert model.apb_write(1, REG_CONT_STATUS, 5) == {True}
    assert model.apb_write(1, REG_EVT_LOOKUPS, 5) == {True}
    assert model.apb_write(1, 0x100, 5) == {True}
    assert model.apb_write(1, REG_DCT_BASE_LO, 0x1234_5678) == {False}
    assert model.apb_read(2, REG_DCT_BASE_LO) == ({0x1234_5000}, False)
    model.apb_write(3, REG_DCT_BASE_LO, 0xFFFF_FFFF, strb=0b0100)
    assert model.apb_read(4, REG_DCT_BASE_LO) == ({0x12FF_5000}, False)
    model.apb_write(5, REG_CTRL, 0xFF)
    assert model.apb_read(6, REG_CTRL) == ({0xF}, False)
    with pytest.raises(CheckError):
        model.apb_read(7, REG_CTRL, prdata=0xFF)


def test_fault_queue_overflow_and_counts():
    bench = Bench(ctrl=CTRL_FAULT_IRQ_EN, fault_depth=4)
    writes = [bench.ar(0x40 * index, axi_id=index) for index in range(6)]
    for write in writes:
        bench.terminate(write)
    bench.read_reg(REG_FLT_STATUS, 4 | FLT_OVERFLOW)
    assert bench.model.irq_allowed(bench.cycle) == {1}
    for expected in (0, 1, 2, 4):
        record = bench.model.record(writes[expected], faulted(CAUSE_DISABLED))
        if expected == 4:
            record = record._replace(axi_id=3, iova=0xC0)
        for addr, value in record_registers(record).items():
            bench.read_reg(addr, value)
        bench.check.apb_write(bench.tick(), REG_FLT_POP, 1)
    bench.reg(REG_FLT_STATUS, FLT_OVERFLOW)
    bench.read_reg(REG_FLT_STATUS, 0)
    bench.read_reg(REG_EVT_FAULTS, 6)


def test_fault_record_checked_in_channel_order():
    bench = Bench(ctrl=0)
    first = bench.aw(0x40, axi_id=1, device=1)
    second = bench.aw(0x80, axi_id=2, device=2)
    read = bench.ar(0xC0, axi_id=3)
    for txn in (first, second, read):
        bench.terminate(txn)
    bench.check.fault_record(bench.tick(), bench.record(read))
    with pytest.raises(CheckError, match="not the next record"):
        bench.check.fault_record(bench.tick(), bench.record(second))
    bench.check.fault_record(bench.tick(), bench.record(first))
    wrong = bench.record(second)._replace(level=2)
    with pytest.raises(CheckError, match="not the next record"):
        bench.check.fault_record(bench.tick(), wrong)


def test_lookup_counter_range():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    read = bench.ar(0x1000, device=1)
    bench.ar(0xFC0, device=1, length=1)
    values, _ = bench.model.apb_read(bench.tick(), REG_EVT_LOOKUPS)
    assert values == {0, 1}
    bench.forward(read)
    bench.read_reg(REG_EVT_LOOKUPS, 1)


# ============================================================================
# Checker catches wrong observations
# ============================================================================

def test_checker_rejects_wrong_address():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    txn = bench.aw(0x1000, device=1)
    with pytest.raises(CheckError, match="0x3000 is not an allowed outcome"):
        bench.forward(txn, pa=0x3000)


def test_checker_rejects_wrong_attribute():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    txn = bench.ar(0x1000, device=1, cache=3)
    with pytest.raises(CheckError, match="attributes"):
        bench.forward(txn, cache=2)


def test_checker_rejects_wrong_awuser():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    txn = bench.aw(0x1000, device=1, relaxed=1)
    with pytest.raises(CheckError, match="AWUSER"):
        bench.check.down_aw(bench.tick(), txn.axi_id, 0x2000, 0, 6, 1, user=0)


def test_checker_rejects_forwarding_a_fault():
    bench, stage1 = flat(4)
    txn = bench.ar(0x1000, device=1)
    with pytest.raises(CheckError):
        bench.forward(txn, pa=0x1000)


def test_checker_rejects_terminating_a_good_transaction():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    txn = bench.aw(0x1000, device=1)
    with pytest.raises(CheckError, match="terminated"):
        bench.terminate(txn)


def test_checker_rejects_out_of_order_issue():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    stage1.map(0x3000, 0x4000)
    first = bench.aw(0x1000, device=1)
    second = bench.aw(0x3000, device=1)
    with pytest.raises(CheckError):
        bench.forward(second)


def test_checker_rejects_wrong_write_data():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    txn = bench.aw(0x1000, device=1, length=1)
    bench.data(txn)
    bench.forward(txn)
    data, strb, last = txn.beats[0]
    with pytest.raises(CheckError, match="data differs"):
        bench.check.down_w(bench.tick(), data ^ 1, strb, last)


def test_checker_rejects_beats_of_a_dropped_write():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    dropped = bench.aw(0x9000, device=2)
    bench.data(dropped)
    bench.terminate(dropped)
    with pytest.raises(CheckError, match="no forwarded AW"):
        bench.check.down_w(bench.tick(), *dropped.beats[0])


def test_checker_rejects_wrong_local_read_data():
    bench = Bench(ctrl=0)
    txn = bench.ar(0x40, axi_id=1, length=1)
    bench.terminate(txn)
    with pytest.raises(CheckError):
        bench.check.up_r(bench.tick(), 1, 0, RESP_SLVERR, 1)


def test_checker_rejects_local_b_before_drain():
    bench = Bench(ctrl=0)
    txn = bench.aw(0x40, axi_id=1, length=3)
    bench.check.w_accepted(bench.tick(), 0, 1, 0)
    bench.terminate(txn)
    with pytest.raises(CheckError, match="drained"):
        bench.check.up_b(bench.tick(), 1, RESP_SLVERR)


def test_checker_rejects_wrong_response_code():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    txn = bench.aw(0x1000, device=1)
    bench.data(txn)
    bench.forward(txn)
    bench.check.down_w(bench.tick(), *txn.beats[0])
    bench.check.down_b(bench.tick(), 0, RESP_DECERR)
    with pytest.raises(CheckError):
        bench.check.up_b(bench.tick(), 0, RESP_OKAY)


def test_checker_rejects_wrong_irq():
    bench = Bench(ctrl=CTRL_FAULT_IRQ_EN)
    with pytest.raises(CheckError):
        bench.check.irq(bench.tick(), 1)


def test_checker_finish_catches_missing_response():
    bench, stage1 = flat(4)
    stage1.map(0x1000, 0x2000)
    txn = bench.ar(0x1000, device=1)
    bench.forward(txn)
    with pytest.raises(CheckError, match="never got"):
        bench.check.finish()


# ============================================================================
# Random run against the uncached walk
# ============================================================================

def test_random_mappings_match_uncached_walk():
    rng = random.Random(7)
    bench, stage1, stage2 = nested(4, 4)
    pages = {}
    for index in range(40):
        iova = rng.randrange(1, 1 << 20) << 12
        ipa = rng.randrange(1, 1 << 20) << 12
        pa = rng.randrange(1, 1 << 30) << 12
        if iova in pages or ipa in {value[0] for value in pages.values()}:
            continue
        stage1.map(iova, ipa, r=1, w=rng.random() < 0.7, u=1, d=1)
        stage2.map(ipa, pa, r=1, w=1, d=rng.random() < 0.8)
        pages[iova] = (ipa, pa)
    for _ in range(200):
        iova = rng.choice(list(pages)) | rng.randrange(0, 4096, 64)
        write = rng.random() < 0.5
        txn = bench.aw(iova, device=1) if write else bench.ar(iova, device=1)
        expected, _ = bench.model.translate_uncached(1, iova, write, False)
        assert bench.model.outcomes(txn) == {expected}
        if expected.action == FORWARD:
            bench.forward(txn)
        else:
            bench.terminate(txn)
        if write:
            bench.data(txn)
            if expected.action == FORWARD:
                bench.finish_write(txn)
            else:
                bench.check.up_b(bench.tick(), 0, RESP_SLVERR)
                break
        elif expected.action == FORWARD:
            bench.finish_read(txn)
        else:
            bench.local_read(txn)
