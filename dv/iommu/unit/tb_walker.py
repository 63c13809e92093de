# ============================================================================
# tb_walker.py : unit tests of the table walker and walk caches
# ============================================================================

import cocotb

from mmu_model import (
    CAUSE_ACCESS,
    CAUSE_ADDRESS_SIZE,
    CAUSE_CONTEXT,
    CAUSE_DEVICE_RANGE,
    CAUSE_PERMISSION,
    CAUSE_TRANSLATION,
    CAUSE_WALK_ERROR,
    INV_ALL,
    INV_DEVICE,
    INV_DEVICE_IOVA,
    INV_SYNC,
    INV_VMID,
    INV_VMID_IPA,
    describe,
)
from mmu_tables import (
    PAGE_BYTES,
    RESP_DECERR,
    RESP_EXOKAY,
    RESP_SLVERR,
    SIZE_1G,
    SIZE_2M,
    SIZE_4K,
    SIZE_BYTES,
    LEAF_LEVEL,
    Context,
    Pte,
    TableBuilder,
)
from unit_common import expect, signal_int, write_figure
from walker_bench import CHANNELS, READ_OVERHEAD, TABLE_LATENCY, Request, WalkerBench, started


# ============================================================================
# Table layouts
# ============================================================================

IDENTITY_BASE = 0x4000_0000
IPA_BASE = 0x1_0000_0000
PA_BASE = 0x20_0000_0000


def compact_nested(bench, device, vmid, s1_levels=4, s2_levels=4, fsup=0):
    """Stage-1 tables reached through one 1 GiB stage-2 leaf, so that a warm
    walk needs few stage-2 TLB entries."""
    stage2 = bench.builder.stage2(s2_levels)
    stage1 = bench.builder.stage1(s1_levels)
    stage2.map(IDENTITY_BASE, IDENTITY_BASE, SIZE_1G, r=1, w=0, u=0, a=1, d=0)
    bench.builder.device(device, stage1, stage2, vmid=vmid, fsup=fsup)
    return stage1, stage2


def nested(bench, device, vmid, s1_levels=4, s2_levels=4, fsup=0):
    """Stage-1 tables at IPAs, each mapped by its own 4 KiB stage-2 leaf."""
    stage2 = bench.builder.stage2(s2_levels)
    stage1 = bench.builder.stage1(s1_levels, stage2=stage2)
    bench.builder.device(device, stage1, stage2, vmid=vmid, fsup=fsup)
    return stage1, stage2


async def clean(bench):
    """Every walk cache entry removed, so the next walk starts cold."""
    await bench.settle_all()
    bench.command(INV_ALL)
    await bench.run(3)
    bench.caches.exact = True


async def expect_walk(bench, channel, device, iova, write=None, priv=True, reads=None):
    walk = await bench.walk(channel, device, iova, write, priv)
    if reads is not None:
        expect(len(walk.reads) == reads, f"{walk.request}: {len(walk.reads)} walk reads, expected {reads}")
    return walk


# ============================================================================
# Tests: faults
# ============================================================================

@cocotb.test()
async def device_range(dut):
    bench = await started(dut, "device_range")
    for device in (0, 3, 4, 65535):
        bench.builder.write_context(device, Context())
    for limit, device, cause in ((4, 3, None), (4, 4, CAUSE_DEVICE_RANGE), (4, 65535, CAUSE_DEVICE_RANGE),
                                 (0, 0, CAUSE_DEVICE_RANGE), (1 << 16, 65535, None), (0x1FFFF, 65535, None),
                                 (0x1FFFF, 0, None)):
        bench.set_dct(bench.builder.dct_base, limit)
        await clean(bench)
        walk = await bench.walk("ar", device, 0x1234_5000)
        expected = bench.model.translate_uncached(device, 0x1234_5000)[0]
        expect((expected.fault.cause if expected.fault else None) == cause,
               f"bench: limit {limit} device {device} gives {describe(expected)}")
        if cause == CAUSE_DEVICE_RANGE:
            expect(not walk.reads, f"limit {limit} device {device}: {len(walk.reads)} reads for a device out of range")
    await bench.finish()


CONTEXT_CASES = [
    ("valid clear", dict(v=0)),
    ("word 0 bit 6", dict(reserved=(1 << 6, 0, 0, 0, 0, 0, 0, 0))),
    ("word 0 bit 15", dict(reserved=(1 << 15, 0, 0, 0, 0, 0, 0, 0))),
    ("word 0 bit 40", dict(reserved=(1 << 40, 0, 0, 0, 0, 0, 0, 0))),
    ("word 1 bit 0", dict(reserved=(0, 1, 0, 0, 0, 0, 0, 0))),
    ("word 1 bit 50", dict(reserved=(0, 1 << 50, 0, 0, 0, 0, 0, 0))),
    ("word 2 bit 11", dict(reserved=(0, 0, 1 << 11, 0, 0, 0, 0, 0))),
    ("word 2 bit 63", dict(reserved=(0, 0, 1 << 63, 0, 0, 0, 0, 0))),
] + [(f"word {word} bit {word * 7}", dict(reserved=tuple((1 << (word * 7)) if index == word else 0
                                                             for index in range(8)))) for word in range(3, 8)] + [
    ("stage-1 mode 3", dict(s1_mode=3)),
    ("stage-2 mode 3", dict(s2_mode=3)),
    ("mode 3 with suppress", dict(s1_mode=3, fsup=1)),
]


@cocotb.test()
async def context_faults(dut):
    bench = await started(dut, "context_faults")
    for device, (label, fields) in enumerate(CONTEXT_CASES, start=10):
        bench.builder.write_context(device, Context(**fields))
        for _ in range(2):
            walk = await expect_walk(bench, "aw", device, 0x8000, reads=1)
            expect(walk.result["cause"] == CAUSE_CONTEXT, f"{label}: cause {walk.result['cause']}")

    # the root of a stage that is off is ignored
    bench.builder.write_context(40, Context(s1_root=0xDEAD_B000, s2_root=0xBEEF_C000, fsup=1))
    walk = await expect_walk(bench, "ar", 40, 0x1_2345_6000)
    expect(walk.result["ok"], "a context with the roots of stages that are off set did not translate")
    await bench.finish()


async def error_cases(bench, cases):
    """Each case: (label, device, iova, line address, expected stage, level)."""
    for label, device, iova, line, stage, level in cases:
        for resp in (RESP_SLVERR, RESP_DECERR, RESP_EXOKAY):
            await clean(bench)
            bench.memory.set_error(line, resp)
            expected = bench.model.translate_uncached(device, iova, False, True)[0]
            expect(expected.fault is not None and (expected.fault.cause, expected.fault.stage, expected.fault.level)
                   == (CAUSE_WALK_ERROR, stage, level), f"bench: {label} gives {describe(expected)}")
            walk = await bench.walk("ar", device, iova, write=False)
            expect(walk.result["cause"] == CAUSE_WALK_ERROR, f"{label}: cause {walk.result['cause']}")
            bench.memory.clear_error(line)

            # errors are never cached, so the access walks again and passes
            walk = await bench.walk("aw", device, iova, write=False)
            expect(walk.result["ok"] and line & ~63 in walk.reads,
                   f"{label}: the access after the error did not read the line again and pass")


@cocotb.test()
async def walk_error_context(dut):
    bench = await started(dut, "walk_error_context")
    stage1, stage2 = nested(bench, 5, 1)
    stage1.map(0x40_0000, 0x8000_0000, SIZE_4K)
    stage2.map(0x8000_0000, 0x1_0000_0000, SIZE_4K)
    await error_cases(bench, [("context read", 5, 0x40_0000, bench.builder.context_address(5), 0, 0)])
    await bench.finish()


@cocotb.test()
async def walk_error_stage1(dut):
    bench = await started(dut, "walk_error_stage1")
    cases = []
    for device, levels in ((6, 4), (7, 3)):
        stage1 = bench.builder.stage1(levels)
        bench.builder.device(device, stage1)
        iova = 0x12_3456_7000
        stage1.map(iova, 0x9000_0000, SIZE_4K)
        for level in range(stage1.start_level, 4):
            cases.append((f"{levels}-level stage 1 level {level}", device, iova, stage1.entry_pa(iova, level), 1,
                          level))
    await error_cases(bench, cases)
    await bench.finish()


@cocotb.test()
async def walk_error_stage2_table(dut):
    bench = await started(dut, "walk_error_stage2_table")
    cases = []
    for device, s2_levels in ((8, 4), (9, 3)):
        stage1, stage2 = nested(bench, device, device, 4, s2_levels)
        iova = 0x5_0000_0000
        stage1.map(iova, 0x8000_0000, SIZE_4K)
        stage2.map(0x8000_0000, 0x3_0000_0000, SIZE_2M)
        root_ipa = stage1.entry_address(iova, 0)
        for level in range(stage2.start_level, 4):
            cases.append((f"{s2_levels}-level stage 2 of the stage-1 root, level {level}", device, iova,
                          stage2.entry_pa(root_ipa, level), 2, level))

        # a later table: the stage-2 walk of the level-3 table of stage 1
        table_ipa = stage1.entry_address(iova, 3)
        cases.append((f"{s2_levels}-level stage 2 of the stage-1 level-3 table", device, iova,
                      stage2.entry_pa(table_ipa, 3), 2, 3))
    await error_cases(bench, cases)
    await bench.finish()


@cocotb.test()
async def walk_error_stage2_final(dut):
    bench = await started(dut, "walk_error_stage2_final")
    cases = []
    for device, s2_levels, final_ipa in ((11, 4, 0x4000_0000_0000), (12, 3, 0x20_0000_0000)):
        stage1, stage2 = nested(bench, device, device, 3, s2_levels)
        iova = 0x4_0000_3000
        stage1.map(iova, final_ipa, SIZE_4K)
        stage2.map(final_ipa, 0x5_0000_0000, SIZE_4K)
        for level in range(stage2.start_level, 4):
            cases.append((f"{s2_levels}-level stage 2 of the final IPA, level {level}", device, iova + 0x18,
                          stage2.entry_pa(final_ipa, level), 2, level))
    await error_cases(bench, cases)
    for walk in bench.finished:
        if walk.result["cause"] == CAUSE_WALK_ERROR:
            expect(walk.result["ipa_final"] == 1 and walk.result["ipa"] & 0xFFF == 0x18,
                   f"{walk.request}: final-IPA walk error IPA 0x{walk.result['ipa']:x} ipa_final "
                   f"{walk.result['ipa_final']}")
    await bench.finish()


def fault_check(bench, label, device, iova, write, priv, cause, stage, level):
    expected = bench.model.translate_uncached(device, iova, write, priv)[0]
    got = (expected.fault.cause, expected.fault.stage, expected.fault.level) if expected.fault else None
    want = (cause, stage, level) if cause else None
    expect(got == want, f"bench: {label} gives {describe(expected)}, meant {want}")


async def run_fault_cases(bench, cases):
    """Each case: (label, setup returning (device, iova), write, priv, cause, stage, level)."""
    for label, setup, write, priv, cause, stage, level in cases:
        await clean(bench)
        device, iova = setup()
        fault_check(bench, label, device, iova, write, priv, cause, stage, level)
        await bench.walk("aw" if write else "ar", device, iova, write, priv)


class Fresh:
    """A new device with its own tables for every case."""

    def __init__(self, bench):
        self.bench = bench
        self.device = 100

    def stage1_only(self, levels, size=SIZE_4K, **leaf):
        bench = self.bench
        self.device += 1
        stage1 = bench.builder.stage1(levels)
        bench.builder.device(self.device, stage1)
        iova = 0x7_8000_0000 + 0x12_3000 if levels == 4 else 0x1_8000_0000 + 0x12_3000
        out = {SIZE_4K: 0x6_0000_0000, SIZE_2M: 0x6_0020_0000, SIZE_1G: 0x6_4000_0000}[size]
        stage1.map(iova, out, size, **leaf)
        return self.device, iova, stage1

    def stage2_only(self, levels, size=SIZE_4K, **leaf):
        bench = self.bench
        self.device += 1
        stage2 = bench.builder.stage2(levels)
        bench.builder.device(self.device, stage2=stage2, vmid=self.device)
        ipa = 0x3_4000_0000 + 0x45_6000
        out = {SIZE_4K: 0x6_0000_0000, SIZE_2M: 0x6_0020_0000, SIZE_1G: 0x6_4000_0000}[size]
        stage2.map(ipa, out, size, **leaf)
        return self.device, ipa, stage2


def build_translation_cases(bench):
    fresh = Fresh(bench)
    cases = []
    for stage in (1, 2):
        for levels in (3, 4):
            make = fresh.stage1_only if stage == 1 else fresh.stage2_only
            start = 0 if levels == 4 else 1
            for level in range(start, 4):
                for label, fields in (("V clear", dict(v=0)), ("reserved bit 6", dict(reserved=1 << 6)),
                                      ("reserved bit 60", dict(reserved=1 << 60)),
                                      ("W without R", dict(r=0, w=1))):
                    def setup(make=make, levels=levels, level=level, fields=fields):
                        device, address, table = make(levels)
                        table.set_pte(address, level, **fields)
                        return device, address
                    cases.append((f"stage {stage} {levels}-level level {level} {label}", setup, False, True,
                                  CAUSE_TRANSLATION, stage, level))

            def pointer_last(make=make, levels=levels):
                device, address, table = make(levels)
                table.set_pte(address, 3, r=0, w=0)
                return device, address
            cases.append((f"stage {stage} {levels}-level pointer at level 3", pointer_last, False, True,
                          CAUSE_TRANSLATION, stage, 3))
            if levels == 4:
                def leaf_top(make=make):
                    device, address, table = make(4)
                    table.set_pte(address, 0, r=1)
                    return device, address
                cases.append((f"stage {stage} leaf at level 0", leaf_top, False, True, CAUSE_TRANSLATION, stage, 0))
            for size, level, low in ((SIZE_1G, 1, 0x4000), (SIZE_2M, 2, 0x1000)):
                def superpage(make=make, levels=levels, size=size, level=level, low=low):
                    device, address, table = make(levels, size)
                    table.set_pte(address, level, ppn=table.read_pte(address, level).ppn | (low >> 12))
                    return device, address
                cases.append((f"stage {stage} {levels}-level misaligned leaf at level {level}", superpage, False,
                              True, CAUSE_TRANSLATION, stage, level))
    return cases


@cocotb.test()
async def translation_cases(dut):
    bench = await started(dut, "translation_cases")
    await run_fault_cases(bench, build_translation_cases(bench))
    await bench.finish()


def permission_and_access_cases(bench, kind):
    fresh = Fresh(bench)
    cases = []

    def stage1(levels, size, **leaf):
        def setup():
            device, address, _ = fresh.stage1_only(levels, size, **leaf)
            return device, address
        return setup

    def stage2(levels, size, **leaf):
        def setup():
            device, address, _ = fresh.stage2_only(levels, size, **leaf)
            return device, address
        return setup

    level_of = {SIZE_4K: 3, SIZE_2M: 2, SIZE_1G: 1}
    for size in (SIZE_4K, SIZE_2M, SIZE_1G):
        level = level_of[size]
        if kind == "permission":
            cases += [
                (f"stage 1 write to a read-only {size} leaf", stage1(4, size, w=0), True, True,
                 CAUSE_PERMISSION, 1, level),
                (f"stage 1 unprivileged read without U, {size} leaf", stage1(3, size, u=0), False, False,
                 CAUSE_PERMISSION, 1, level),
                (f"stage 1 privileged read without U, {size} leaf", stage1(4, size, u=0), False, True, None, 0, 0),
                (f"stage 2 write to a read-only {size} leaf", stage2(4, size, w=0), True, True,
                 CAUSE_PERMISSION, 2, level),
                (f"stage 2 unprivileged read without U, {size} leaf", stage2(3, size, u=0), False, False,
                 None, 0, 0),
            ]
        else:
            cases += [
                (f"stage 1 read with A clear, {size} leaf", stage1(4, size, a=0), False, True, CAUSE_ACCESS, 1,
                 level),
                (f"stage 1 write with D clear, {size} leaf", stage1(3, size, d=0), True, True, CAUSE_ACCESS, 1,
                 level),
                (f"stage 1 read with D clear, {size} leaf", stage1(4, size, d=0), False, True, None, 0, 0),
                (f"stage 2 read with A clear, {size} leaf", stage2(3, size, a=0), False, True, CAUSE_ACCESS, 2,
                 level),
                (f"stage 2 write with D clear, {size} leaf", stage2(4, size, d=0), True, True, CAUSE_ACCESS, 2,
                 level),
                (f"stage 2 read with D clear, {size} leaf", stage2(4, size, d=0), False, True, None, 0, 0),
                (f"stage 1 write with A clear and W clear, {size} leaf", stage1(4, size, a=0, w=0), True, True,
                 CAUSE_ACCESS, 1, level),
            ]

    # stage-2 leaves behind stage-1 table addresses
    def nested_table(**leaf):
        def setup():
            fresh.device += 1
            stage1, stage2 = nested(bench, fresh.device, fresh.device)
            iova = 0x3_0000_5000
            stage1.map(iova, 0x8000_0000, SIZE_4K)
            stage2.map(0x8000_0000, 0x9_0000_0000, SIZE_4K)
            table_ipa = stage1.entry_address(iova, 2) & ~(PAGE_BYTES - 1)
            stage2.set_pte(table_ipa, 3, **leaf)
            return fresh.device, iova
        return setup

    if kind == "permission":
        cases.append(("stage 2 leaf of a stage-1 table without U, unprivileged", nested_table(u=0), False, False,
                      None, 0, 0))
        cases.append(("stage 2 leaf of a stage-1 table without W, for a write", nested_table(w=0, d=0), True,
                      True, None, 0, 0))
    else:
        cases.append(("stage 2 leaf of a stage-1 table with A clear", nested_table(a=0), False, True,
                      CAUSE_ACCESS, 2, 3))
        cases.append(("pointer with A, D and U clear", stage1(4, SIZE_4K), False, False, None, 0, 0))
    return cases


@cocotb.test()
async def permission_cases(dut):
    bench = await started(dut, "permission_cases")
    await run_fault_cases(bench, permission_and_access_cases(bench, "permission"))
    await bench.finish()


@cocotb.test()
async def access_cases(dut):
    bench = await started(dut, "access_cases")
    await run_fault_cases(bench, permission_and_access_cases(bench, "access"))
    await bench.finish()


@cocotb.test()
async def address_size_cases(dut):
    bench = await started(dut, "address_size_cases")
    fresh = Fresh(bench)
    cases = []

    def stage1(levels, iova):
        def setup():
            device, _, _ = fresh.stage1_only(levels)
            return device, iova
        return setup

    def stage2(levels, ipa):
        def setup():
            device, _, _ = fresh.stage2_only(levels)
            return device, ipa
        return setup

    def both_off(iova):
        def setup():
            fresh.device += 1
            bench.builder.write_context(fresh.device, Context(fsup=1))
            return fresh.device, iova
        return setup

    def table_ipa_too_wide():
        def setup():
            fresh.device += 1
            builder = TableBuilder(bench.memory, table_base=0x7800_0000 + fresh.device * 0x10_0000,
                                   table_ipa_base=0x100_0000_0000)
            stage2 = bench.builder.stage2(3)
            stage1 = builder.stage1(4)
            bench.builder.device(fresh.device, stage2=stage2, s1_mode=stage1.mode,
                                 s1_root=0x100_0000_0000, vmid=fresh.device)
            return fresh.device, 0x5000
        return setup

    def final_ipa_too_wide():
        def setup():
            fresh.device += 1
            stage1, stage2 = nested(bench, fresh.device, fresh.device, 4, 3)
            stage1.map(0x6000, 0x80_0000_0000, SIZE_4K)
            return fresh.device, 0x6123
        return setup

    cases += [
        ("stage 1 three-level, IOVA bit 39", stage1(3, 1 << 39 | 0x1000), False, True, CAUSE_ADDRESS_SIZE, 1, 1),
        ("stage 1 three-level, IOVA bit 63", stage1(3, 1 << 63 | 0x1000), False, True, CAUSE_ADDRESS_SIZE, 1, 1),
        ("stage 1 four-level, IOVA bit 48", stage1(4, 1 << 48 | 0x2000), True, True, CAUSE_ADDRESS_SIZE, 1, 0),
        ("stage 2 three-level, IPA bit 39", stage2(3, 1 << 39 | 0x3000), False, True, CAUSE_ADDRESS_SIZE, 2, 1),
        ("stage 2 four-level, IPA bit 48", stage2(4, 1 << 48 | 0x3000), False, True, CAUSE_ADDRESS_SIZE, 2, 0),
        ("stage 2 four-level, IPA bit 63", stage2(4, 1 << 63 | 0x3000), False, True, CAUSE_ADDRESS_SIZE, 2, 0),
        ("both stages off, IOVA bit 48", both_off(1 << 48 | 0x4000), False, True, CAUSE_ADDRESS_SIZE, 0, 0),
        ("both stages off, IOVA bit 47", both_off(1 << 47 | 0x4000), False, True, None, 0, 0),
        ("stage-1 root IPA above the stage-2 width", table_ipa_too_wide(), False, True, CAUSE_ADDRESS_SIZE, 2, 1),
        ("final IPA above the stage-2 width", final_ipa_too_wide(), False, True, CAUSE_ADDRESS_SIZE, 2, 1),
    ]
    await run_fault_cases(bench, cases)
    suppressed = [walk for walk in bench.finished
                  if walk.result["cause"] == CAUSE_ADDRESS_SIZE and walk.result["stage"] == 0]
    expect(len(suppressed) == 1 and suppressed[0].result["suppress"] == 1,
           "the stage-0 ADDRESS_SIZE fault of a context with FSUP was not suppressed")
    await bench.finish()


# ============================================================================
# Tests: translations and the walk port
# ============================================================================

@cocotb.test()
async def nested_page_sizes(dut):
    bench = await started(dut, "nested_page_sizes")
    rng = bench.rng
    device = 200
    combined = {}
    for s1_levels in (3, 4):
        for s2_levels in (3, 4):
            for s1_size in (SIZE_4K, SIZE_2M, SIZE_1G):
                for s2_size in (SIZE_4K, SIZE_2M, SIZE_1G):
                    device += 1
                    stage1, stage2 = nested(bench, device, device, s1_levels, s2_levels)
                    iova = 0x2_4000_0000 + 0x15_3000 + rng.randrange(0, 0x1000, 8)
                    ipa = {SIZE_4K: 0x1_0123_4000, SIZE_2M: 0x1_0120_0000, SIZE_1G: 0x1_4000_0000}[s1_size]
                    flags1 = dict(w=rng.randint(0, 1), u=rng.randint(0, 1), d=rng.randint(0, 1))
                    flags2 = dict(w=rng.randint(0, 1), u=rng.randint(0, 1), d=rng.randint(0, 1))
                    stage1.map(iova, ipa, s1_size, **flags1)
                    stage2.map(ipa | (iova & (SIZE_BYTES[s1_size] - 1)), 0x40_0000_0000 + 0xC000_0000, s2_size,
                               **flags2)
                    await clean(bench)
                    walk = await bench.walk("ar", device, iova, write=False)
                    expect(walk.result["ok"], f"{walk.request}: sizes {s1_size}/{s2_size} did not translate")
                    expect(walk.result["size"] == min(s1_size, s2_size),
                           f"{walk.request}: combined size {walk.result['size']}")
                    combined[(s1_size, s2_size)] = walk.result["size"]
                    write = flags1["w"] and flags1["d"] and flags2["w"] and flags2["d"]
                    walk = await bench.walk("aw", device, iova, write=True, priv=not flags1["u"])
                    expect(bool(walk.result["ok"]) == bool(write), f"{walk.request}: write outcome "
                           f"{walk.result['ok']} with flags {flags1} {flags2}")
    write_figure("nested_page_sizes", "\n".join(f"stage 1 size {key[0]}, stage 2 size {key[1]}: broadcast size "
                                                f"{value}" for key, value in sorted(combined.items())))
    await bench.finish()


@cocotb.test()
async def cold_nested_reads(dut):
    bench = await started(dut, "cold_nested_reads", limit=20000)
    bench.latency = (TABLE_LATENCY, TABLE_LATENCY)
    stage1, stage2 = nested(bench, 3, 7)
    iova = 0x9876_5432_1000
    stage1.map(iova, 0x12_3456_7000, SIZE_4K)
    stage2.map(0x12_3456_7000, 0x3_0000_0000, SIZE_4K)
    await clean(bench)
    walk = await bench.walk("ar", 3, iova, write=False)
    reads = walk.read_cycles
    expect(walk.result["ok"], f"{walk.request}: cold nested walk did not translate")
    expect(len(reads) <= 25 and walk.reads == walk.request.model_reads,
           f"cold nested walk made {len(reads)} reads, the reference model lists {len(walk.request.model_reads)}")

    # each read's share of the walk beyond the table latency, from the grant or
    # the previous read's data to this read's data
    marks = [walk.start] + [read["r"] for read in reads]
    added = [later - earlier - TABLE_LATENCY for earlier, later in zip(marks, marks[1:])]
    tail = walk.done - marks[-1]
    total = walk.done - walk.start
    bound = len(reads) * (TABLE_LATENCY + READ_OVERHEAD)
    figure = [f"reads {len(reads)}, walk {total} cycles at table latency {TABLE_LATENCY}, "
              f"bound {len(reads)} x ({TABLE_LATENCY} + {READ_OVERHEAD}) = {bound}",
              f"cycles added per read: max {max(added)}, mean {sum(added) / len(added):.2f}, "
              f"last read to broadcast {tail}"]
    write_figure("cold_nested_reads", "\n".join(figure))
    expect(max(added) <= READ_OVERHEAD, f"a walk read added {max(added)} cycles to the table latency, "
           f"limit {READ_OVERHEAD}: {added}")
    expect(total <= bound, f"cold nested walk took {total} cycles, bound {bound}")
    await bench.finish()


# ============================================================================
# Tests: grants and joins
# ============================================================================

def simple_device(bench, device, vmid=0, pages=()):
    """Compact nested tables with 4 KiB stage-1 pages in one 2 MiB stage-2 page."""
    stage1, stage2 = compact_nested(bench, device, vmid or device)
    for number, iova in enumerate(pages):
        stage1.map(iova, IPA_BASE + number * PAGE_BYTES, SIZE_4K)
    if pages:
        stage2.map(IPA_BASE, PA_BASE + device * SIZE_BYTES[SIZE_2M], SIZE_2M)
    return stage1, stage2


@cocotb.test()
async def joins_current_epoch(dut):
    bench = await started(dut, "joins_current_epoch")
    bench.latency = (20, 20)
    simple_device(bench, 1, pages=(0x10_0000, 0x20_0000))
    simple_device(bench, 2, pages=(0x10_0000,))

    # same cycle on both channels, then a few cycles apart, then other offsets
    bench.request("aw", 1, 0x10_0040)
    bench.request("ar", 1, 0x10_0f00)
    bench.request("ar", 1, 0x10_0800, delay=6)
    bench.request("aw", 1, 0x10_0008, write=False, priv=False, delay=9)
    await bench.settle_all()
    first = bench.walks[-1]
    expect(len(bench.finished) == 1 and len(first.followers) == 3,
           f"{len(bench.finished)} walks and {len(first.followers)} followers for one page, expected 1 and 3")

    # another page or another device never joins
    bench.request("aw", 1, 0x20_0000)
    bench.request("ar", 2, 0x10_0000, delay=3)
    bench.request("ar", 1, 0x20_0010, delay=5)
    await bench.settle_all()
    expect(len(bench.finished) == 3, f"{len(bench.finished)} walks, expected 3")
    write_figure("joins_current_epoch", f"walks {len(bench.finished)}, joins {bench.joins}")
    await bench.finish()


@cocotb.test()
async def no_join_requests(dut):
    bench = await started(dut, "no_join_requests")
    bench.latency = (20, 20)
    simple_device(bench, 1, pages=(0x10_0000,))
    bench.request("aw", 1, 0x10_0040)
    bench.request("ar", 1, 0x10_0040, no_join=True, delay=4)
    bench.request("ar", 1, 0x10_0080, delay=8)
    await bench.settle_all()
    expect(len(bench.finished) == 2 and bench.joins == 1,
           f"{len(bench.finished)} walks and {bench.joins} joins, expected 2 and 1")
    await bench.finish()


@cocotb.test()
async def old_epoch_walk(dut):
    bench = await started(dut, "old_epoch_walk")
    bench.latency = (12, 12)
    simple_device(bench, 1, pages=(0x10_0000,))
    await clean(bench)

    # a command while the walk runs: a later request of the page walks itself
    old = bench.request("aw", 1, 0x10_0000)
    await bench.run(20)
    bench.command(INV_SYNC)
    await bench.run(3)
    expect(old.walk is not None and old.walk.done < 0, "bench: the first walk ended before the command")
    late = bench.request("ar", 1, 0x10_0040)
    await bench.settle_all()
    expect(late.walk is not old.walk, "a request joined a walk of the old epoch")

    # the old walk fills nothing: after ALL during a walk, the next walk is cold again
    await clean(bench)
    cold = await bench.walk("ar", 1, 0x10_0000, write=False)
    cold_reads = len(cold.reads)
    await clean(bench)
    old = bench.request("aw", 1, 0x10_0000)
    await bench.run(30)
    bench.command(INV_ALL)
    await bench.settle_all()
    expect(old.walk.flipped, "bench: the command did not run during the walk")
    bench.caches.exact = True
    again = await bench.walk("ar", 1, 0x10_0100, write=False)
    expect(len(again.reads) == cold_reads,
           f"walk after an old-epoch walk made {len(again.reads)} reads, a cold walk makes {cold_reads}")
    await bench.finish()


@cocotb.test()
async def broadcast_cycle_request(dut):
    bench = await started(dut, "broadcast_cycle_request")
    bench.latency = (6, 6)
    simple_device(bench, 1, pages=(0x10_0000,))
    await clean(bench)
    first = bench.request("aw", 1, 0x10_0000)
    late = Request(-1, "ar", 1, 0x10_0020, False, True)
    state = {"sent": False}

    def present_on_broadcast(now):
        if state["sent"] or first.walk is None:
            return
        if signal_int(bench.dut.done_valid_o) and signal_int(bench.dut.done_slot_o) == first.walk.slot:
            late.seq = bench.seq
            bench.seq += 1
            late.not_before = now
            bench.queues["ar"].appendleft(late)
            bench.presented["ar"] = late
            state["sent"] = True

    bench.on_settle = present_on_broadcast
    await bench.settle_all()
    bench.on_settle = None
    expect(state["sent"] and late.granted == first.walk.done,
           f"bench: the request was not granted in the broadcast cycle ({late.granted}, {first.walk.done})")
    expect(late.walk is not first.walk and late.walk.start == first.walk.done,
           "a request in the cycle of its walk's broadcast joined that walk")
    await bench.finish()


@cocotb.test()
async def follower_kinds(dut):
    bench = await started(dut, "follower_kinds")
    bench.latency = (15, 15)
    stage1, stage2 = simple_device(bench, 1)
    stage1.map(0x30_0000, IPA_BASE, SIZE_4K, w=0, u=0)
    stage2.map(IPA_BASE, PA_BASE, SIZE_2M)
    stage1.map(0x31_0000, IPA_BASE + 0x40_0000, SIZE_4K)
    stage2.map(IPA_BASE + 0x40_0000, PA_BASE + 0x40_0000, SIZE_2M, w=0)
    await clean(bench)

    # a write faults at stage 1: a read follower walks again, a write follower shares the fault
    writer = bench.request("aw", 1, 0x30_0010, write=True)
    reader = bench.request("ar", 1, 0x30_0020, write=False, delay=3)
    second = bench.request("aw", 1, 0x30_0030, write=True, delay=4)
    unpriv = bench.request("ar", 1, 0x30_0040, write=False, priv=False, delay=5)
    await bench.settle_all()
    expect(reader.final is not None and isinstance(reader.final, Request) and reader.final.final["ok"],
           "the read follower of a faulted write did not walk again and translate")
    expect(second.final is not None and second.final is writer.final, "the write follower did not share the fault")
    expect(isinstance(unpriv.final, Request) and unpriv.final.final["cause"] == CAUSE_PERMISSION,
           "the unprivileged follower did not walk again")

    # a final-IPA fault at stage 2 carries each follower's own offset
    writer = bench.request("aw", 1, 0x31_0100, write=True)
    other = bench.request("aw", 1, 0x31_0ab8, write=True, delay=2)
    await bench.settle_all()
    expect(writer.final["ipa_final"] == 1 and writer.final["stage"] == 2,
           f"stage-2 write fault broadcast {writer.final}")
    expect(other.final is writer.final, "the second write did not follow the first")
    await bench.finish()


@cocotb.test()
async def grant_order(dut):
    bench = await started(dut, "grant_order", limit=40000)
    rng = bench.rng
    bench.latency = (30, 60)
    pages = [0x100_0000 + number * 0x1000 for number in range(64)]
    simple_device(bench, 1, pages=pages)
    for number, page in enumerate(pages):
        channel = rng.choice(CHANNELS)
        bench.request(channel, 1, page, delay=number // 8)
    await bench.settle_all(30000)
    write_figure("grant_order", f"walks {len(bench.finished)}, cycles with both queues waiting and a slot free "
                 f"{bench.contended}")
    expect(bench.contended >= 5, f"only {bench.contended} cycles with both queues waiting for a free slot")
    await bench.finish()


# ============================================================================
# Tests: walk caches and invalidation
# ============================================================================

@cocotb.test()
async def walk_cache_reuse(dut):
    bench = await started(dut, "walk_cache_reuse")
    figures = []
    stage1, stage2 = simple_device(bench, 1, vmid=3, pages=(0x40_0000, 0x40_1000, 0x40_2000))
    await clean(bench)
    cold = await bench.walk("ar", 1, 0x40_0000, write=False)
    warm = await bench.walk("ar", 1, 0x40_1000, write=False)
    expect(warm.exact and not warm.overlapped, "bench: the warm walk was not checked exactly")
    expect(len(warm.reads) in (1, 2), f"a neighbouring page took {len(warm.reads)} walk reads: "
           f"{[hex(address) for address in warm.reads]}")
    figures.append(f"compact tables: cold {len(cold.reads)} reads, neighbouring page {len(warm.reads)}")

    # standard nested tables, stage-2 pages of 2 MiB: the warm state needs
    # five stage-2 TLB entries
    if bench.sizes["s2"] >= 5:
        stage1, stage2 = nested(bench, 2, 4)
        for number in range(3):
            stage1.map(0x80_0000 + number * 0x1000, 0x2_0000_0000 + number * 0x1000, SIZE_4K)
        stage2.map(0x2_0000_0000, 0x30_0000_0000, SIZE_2M)
        await clean(bench)
        cold = await bench.walk("ar", 2, 0x80_0000, write=False)
        warm = await bench.walk("ar", 2, 0x80_1000, write=False)
        expect(len(warm.reads) in (1, 2), f"a neighbouring page took {len(warm.reads)} walk reads: "
               f"{[hex(address) for address in warm.reads]}")
        figures.append(f"nested tables: cold {len(cold.reads)} reads, neighbouring page {len(warm.reads)}")
    write_figure("walk_cache_reuse", "\n".join(figures))
    await bench.finish()


async def warm_two_devices(bench):
    """Device 1 (VMID 1) nested through the compact layout, device 2 (VMID 2)
    with stage 2 only. Where the stage-1 walk cache has room, device 1 also
    walks a page under another level-1 entry. Returns the pages to walk after
    the command."""
    stage1, stage2 = compact_nested(bench, 1, 1)
    pages = [0x40_0000 + number * 0x1000 for number in range(4)]
    for number, page in enumerate(pages):
        ipa = IPA_BASE + (number % 2) * SIZE_BYTES[SIZE_2M] + (number // 2) * 0x1000
        stage1.map(page, ipa, SIZE_4K)
    wide = bench.sizes["s1"] >= 5
    if wide:
        pages += [0x8040_0000, 0x8040_1000]
        stage1.map(pages[4], IPA_BASE + 0x8000, SIZE_4K)
        stage1.map(pages[5], IPA_BASE + 0x9000, SIZE_4K)
    stage2.map(IPA_BASE, PA_BASE, SIZE_2M)
    stage2.map(IPA_BASE + SIZE_BYTES[SIZE_2M], PA_BASE + SIZE_BYTES[SIZE_2M], SIZE_2M)
    stage2_b = bench.builder.stage2(4)
    bench.builder.device(2, stage2=stage2_b, vmid=2)
    stage2_b.map(0x5_0000_0000, 0x6_0000_0000, SIZE_2M)
    await clean(bench)
    warm = [pages[0], pages[1]] + ([pages[4]] if wide else [])
    for page in warm:
        await bench.walk("ar", 1, page, write=False)
    await bench.walk("ar", 2, 0x5_0000_0000, write=False)
    expect(bench.caches.exact, "bench: the warm state does not fit the walk caches")
    after = [("device 1 page 2", 1, pages[2]), ("device 1 page 3", 1, pages[3])]
    if wide:
        after.append(("device 1 other level-1 entry", 1, pages[5]))
    return after + [("device 2", 2, 0x5_0000_1000)]


async def invalidate_and_walk(bench, name, kind, device=0, vmid=0, addr=0):
    after = await warm_two_devices(bench)
    bench.command(kind, device, vmid, addr)
    await bench.run(3)
    figures = []
    for label, device_of, page in after:
        walk = await bench.walk("ar", device_of, page, write=False)
        expect(walk.exact and not walk.overlapped and not walk.flipped,
               f"bench: the reads of {walk.request} were not checked exactly")
        figures.append(f"{label}: {len(walk.reads)} reads")
    write_figure(name, "\n".join(figures))
    await bench.finish()


@cocotb.test()
async def invalidate_all(dut):
    bench = await started(dut, "invalidate_all")
    await invalidate_and_walk(bench, "invalidate_all", INV_ALL)


@cocotb.test()
async def invalidate_vmid(dut):
    bench = await started(dut, "invalidate_vmid")
    await invalidate_and_walk(bench, "invalidate_vmid", INV_VMID, vmid=1)


@cocotb.test()
async def invalidate_device(dut):
    bench = await started(dut, "invalidate_device")
    await invalidate_and_walk(bench, "invalidate_device", INV_DEVICE, device=1)


@cocotb.test()
async def invalidate_device_iova(dut):
    bench = await started(dut, "invalidate_device_iova")
    await invalidate_and_walk(bench, "invalidate_device_iova", INV_DEVICE_IOVA, device=1, addr=0x40_0000 | 0xABC)


@cocotb.test()
async def invalidate_vmid_ipa(dut):
    bench = await started(dut, "invalidate_vmid_ipa")
    await invalidate_and_walk(bench, "invalidate_vmid_ipa", INV_VMID_IPA, vmid=1, addr=IPA_BASE + 0x1234)


@cocotb.test()
async def invalidate_sync(dut):
    bench = await started(dut, "invalidate_sync")
    await invalidate_and_walk(bench, "invalidate_sync", INV_SYNC)


@cocotb.test()
async def command_cycle_walk_end(dut):
    bench = await started(dut, "command_cycle_walk_end")
    bench.latency = (4, 4)
    stage2 = bench.builder.stage2(4)
    bench.builder.device(5, stage2=stage2, vmid=9)
    ipa = 0x2_3456_7000
    old_pa, new_pa = 0x7_0000_0000, 0x7_1000_0000
    stage2.map(ipa, old_pa, SIZE_4K)
    leaf_line = stage2.entry_pa(ipa, 3) & ~63
    state = {"release": None}
    bench.hold_read = lambda read, now: (read["address"] == leaf_line and state["release"] is not None
                                         and now < state["release"])

    # the cycles from the last read to the broadcast, with nothing cached
    await clean(bench)
    walk = await bench.walk("ar", 5, ipa, write=False)
    lag = walk.done - walk.read_cycles[-1]["r"]
    figures = [f"last read to broadcast {lag} cycles"]

    # the command swept across the end of a walk that read the old leaf
    for offset in range(-4, 3):
        await clean(bench)
        stage2.set_pte(ipa, 3, ppn=old_pa >> 12)
        state["release"] = 1 << 40
        request = bench.request("ar", 5, ipa, write=False)
        await bench.run_until(lambda: request.walk is not None and request.walk.reads
                              and request.walk.reads[-1] == leaf_line, 200, "leaf read issued")
        release = bench.now + 3
        state["release"] = release
        end = release + lag
        stage2.set_pte(ipa, 3, ppn=new_pa >> 12)
        bench.command(INV_VMID_IPA, vmid=9, addr=ipa, at=end + offset)
        await bench.settle_all()
        expect(request.walk.read_cycles[-1]["r"] == release and request.walk.done == end,
               f"bench: offset {offset}: the walk ended at {request.walk.done}, not at {end}")
        after = await bench.walk("ar", 5, ipa, write=False)
        page = after.result["ppn"] << 12
        figures.append(f"command {offset:+d} cycles from the broadcast: next walk {len(after.reads)} reads, "
                       f"page 0x{page:x}")
        expect(page == new_pa, f"offset {offset}: the walk after the command used the old leaf (page 0x{page:x})")
    bench.hold_read = None
    write_figure("command_cycle_walk_end", "\n".join(figures))
    await bench.finish()


@cocotb.test()
async def fill_backpressure(dut):
    bench = await started(dut, "fill_backpressure")
    rng = bench.rng
    bench.latency = (1, 20)
    bench.fill_ready = lambda cycle: rng.random() < 0.3
    bench.ar_ready = lambda cycle: rng.random() < 0.7
    bench.exact_mode = False
    pages = [0x200_0000 + number * 0x1000 for number in range(48)]
    simple_device(bench, 1, pages=pages[:24])
    simple_device(bench, 2, pages=pages[24:])
    for number, page in enumerate(pages):
        bench.request(rng.choice(CHANNELS), 1 if number < 24 else 2, page | rng.randrange(0, 0x1000, 8),
                      write=False, delay=rng.randint(0, 40))
    await bench.settle_all()
    matched = bench.check_fills()
    write_figure("fill_backpressure", f"walks {len(bench.finished)}, fills {len(bench.fills)}, matched {matched}")
    expect(matched == len([walk for walk in bench.finished if walk.expect.ok]), "a successful walk had no fill")
    await bench.finish()


# ============================================================================
# Tests: random walks
# ============================================================================

GIGA = SIZE_BYTES[SIZE_1G]


class World:
    """Devices of every kind with random pages, for the random walks."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.mapped = {}
        self.other = {}
        self.leaves = []
        builder = bench.builder
        bench.set_dct(builder.dct_base, 12)

        shared1, shared2 = compact_nested(bench, 1, 1)
        self.pages(1, shared1, shared2, 0, 4)
        stage1 = bench.builder.stage1(4)
        builder.device(8, stage1, shared2, vmid=1)
        self.pages(8, stage1, shared2, 16, 3)
        stage1, stage2 = nested(bench, 2, 2, 4, 3)
        self.pages(2, stage1, stage2, 0, 4)
        stage1 = builder.stage1(3)
        builder.device(3, stage1)
        self.pages(3, stage1, None, 0, 3)
        stage2 = builder.stage2(4)
        builder.device(4, stage2=stage2, vmid=4)
        self.pages(4, None, stage2, 0, 3)
        stage1, stage2 = nested(bench, 7, 7, 3, 4, fsup=1)
        self.pages(7, stage1, stage2, 0, 3)
        builder.write_context(5, Context(fsup=1))
        self.mapped[5] = [0x1234_5000, 0xFFFF_FFFF_F000]
        self.other[5] = [1 << 48 | 0x1000]

        # devices that always fault, and walk-port errors on fixed lines
        builder.write_context(6, Context(s1_mode=3))
        builder.write_context(10, Context())
        bench.memory.set_error(builder.context_address(10), RESP_SLVERR)
        self.other[6] = [0x1000]
        self.other[10] = [0x6000]
        self.other[20] = [0x5000]
        for device in (2, 3, 7):
            address = self.mapped[device].pop(self.rng.randrange(len(self.mapped[device])))
            self.other[device].append(address)
            reads = bench.model.translate_uncached(device, address)[1]
            bench.memory.set_error(reads[-1], self.rng.choice([RESP_SLVERR, RESP_DECERR]))

    def pages(self, device, stage1, stage2, first, count):
        rng = self.rng
        mapped, other = [], []
        vmid = self.bench.builder.read_context(device).vmid
        for number in range(first, first + count * 2, 2):
            iova = (number + 2) * GIGA + rng.randrange(0, 512) * 0x20_0000 + rng.randrange(0, 512) * 0x1000
            ipa_region = IPA_BASE + number * GIGA
            pa_region = 0x100_0000_0000 + device * 64 * GIGA + number * GIGA
            s1_size = rng.choice([SIZE_4K, SIZE_4K, SIZE_2M, SIZE_1G])
            s2_size = rng.choice([SIZE_4K, SIZE_2M, SIZE_2M, SIZE_1G])
            flags = dict(w=int(rng.random() < 0.9), u=int(rng.random() < 0.8), a=int(rng.random() < 0.95),
                         d=int(rng.random() < 0.9))
            if stage1 is not None:
                ipa = ipa_region + (iova & (GIGA - 1) & ~(SIZE_BYTES[s1_size] - 1))
                stage1.map(iova, ipa, s1_size, **flags)
                ipa |= iova & (SIZE_BYTES[s1_size] - 1) & ~0xFFF
            else:
                ipa = iova
                pa_region = 0x100_0000_0000 + device * 64 * GIGA + (iova & ~(GIGA - 1))
            if stage2 is not None:
                flags2 = dict(w=int(rng.random() < 0.9), a=int(rng.random() < 0.95), d=int(rng.random() < 0.9))
                stage2.map(ipa, pa_region + (ipa & (GIGA - 1) & ~(SIZE_BYTES[s2_size] - 1)), s2_size, **flags2)
            mapped.append(iova)
            # entry addresses are taken now, because a later change can cut the path
            leaf = dict(device=device, vmid=vmid, iova=iova, ipa=ipa, s1_leaf=None, s1_pointer=None, s2_leaf=None)
            if stage1 is not None:
                leaf["s1_leaf"] = stage1.entry_pa(iova, LEAF_LEVEL[s1_size])
                if LEAF_LEVEL[s1_size] > stage1.start_level:
                    leaf["s1_pointer"] = stage1.entry_pa(iova, LEAF_LEVEL[s1_size] - 1)
            if stage2 is not None:
                leaf["s2_leaf"] = stage2.entry_pa(ipa, LEAF_LEVEL[s2_size])
            self.leaves.append(leaf)

            # a page beside it, mapped by a superpage only, and one never mapped
            other.append(iova + 0x1000)
            other.append(iova + 0x40_0000_0000 if stage1 is not None and stage1.levels == 4 else iova + GIGA)
        self.mapped[device] = mapped
        self.other[device] = other

    def pick(self):
        table = self.mapped if self.rng.random() < 0.75 else self.other
        device = self.rng.choice(sorted(table))
        address = self.rng.choice(table[device]) | self.rng.randrange(0, 0x1000, 4)
        return device, address


@cocotb.test()
async def random_walks(dut):
    bench = await started(dut, "random_walks", limit=120000)
    rng = bench.rng
    world = World(bench)
    bench.exact_mode = False
    bench.latency = lambda cycle: (1, rng.choice([2, 10, 40]))
    bench.ar_ready = lambda cycle: rng.random() < 0.7
    bench.fill_ready = lambda cycle: rng.random() < 0.7
    bench.request_gap = 0.3
    for number in range(400):
        device, address = world.pick()
        channel = rng.choice(CHANNELS)
        repeat = rng.randint(1, 3) if rng.random() < 0.3 else 1
        for _ in range(repeat):
            bench.request(channel, device, address | rng.randrange(0, 0x1000, 8), write=rng.random() < 0.4,
                          priv=rng.random() < 0.85, no_join=rng.random() < 0.1, delay=number // 2)
            channel = rng.choice(CHANNELS)
    commands = 0
    while any(bench.queues.values()):
        if rng.random() < 0.01 and bench.now + 1 not in bench.commands:
            kind = rng.choice([INV_ALL, INV_VMID, INV_DEVICE, INV_DEVICE_IOVA, INV_VMID_IPA, INV_SYNC])
            device, address = world.pick()
            bench.command(kind, device, rng.choice([1, 2, 4, 7, 9]), address, at=bench.now + 1)
            commands += 1
        await bench.cycle()
    await bench.settle_all(40000)
    faults = sum(1 for walk in bench.finished if not walk.expect.ok)
    causes = sorted({walk.expect.cause for walk in bench.finished if not walk.expect.ok})
    write_figure("random_walks", f"walks {len(bench.finished)}, faulted {faults} (causes {causes}), joins "
                 f"{bench.joins} ({bench.full_joins} with every slot busy), commands {commands}, walk reads "
                 f"{bench.handshakes}")
    expect(len(bench.finished) > 200 and 20 < faults < len(bench.finished) - 50 and bench.joins > 10,
           f"too little variety: {len(bench.finished)} walks, {faults} faults, {bench.joins} joins")
    await bench.finish()


@cocotb.test()
async def reset_under_traffic(dut):
    bench = await started(dut, "reset_under_traffic")
    rng = bench.rng
    bench.latency = (5, 30)
    pages = [0x300_0000 + number * 0x1000 for number in range(16)]
    simple_device(bench, 1, pages=pages)
    for page in pages:
        bench.request(rng.choice(CHANNELS), 1, page, write=False, delay=rng.randint(0, 10))
    await bench.run(60)
    expect(bench.live and bench.reads, "bench: no walk or read in flight when reset is asserted")
    await bench.reset_pulse(3)

    # a new bench: walks, reads and walk cache entries are gone, so the first walk is cold
    fresh = WalkerBench(dut, "reset_under_traffic after reset")
    fresh.now = bench.now
    pages = [0x300_0000 + number * 0x1000 for number in range(4)]
    simple_device(fresh, 1, pages=pages)
    cold = await fresh.walk("ar", 1, pages[0], write=False)
    expect(cold.exact and not cold.overlapped, "bench: the first walk after reset was not checked exactly")
    for page in pages[1:]:
        fresh.request(rng.choice(CHANNELS), 1, page, write=False)
    await fresh.finish()


def random_change(bench, world):
    """One table entry changed as software would, with the command that covers it."""
    rng = bench.rng
    leaf = rng.choice(world.leaves)
    kind = rng.choice(["stage1 leaf", "stage1 pointer", "stage2 leaf", "context"])
    if kind == "stage1 leaf" and leaf["s1_leaf"] is not None:
        address = leaf["s1_leaf"]
        command = (INV_DEVICE_IOVA, leaf["device"], 0, leaf["iova"])
    elif kind == "stage1 pointer" and leaf["s1_pointer"] is not None:
        address = leaf["s1_pointer"]
        bench.change(address, bench.memory.read64(address) ^ 1, (INV_DEVICE, leaf["device"]))
        return kind
    elif kind == "stage2 leaf" and leaf["s2_leaf"] is not None:
        address = leaf["s2_leaf"]
        command = (INV_VMID_IPA, 0, leaf["vmid"], leaf["ipa"])
    else:
        kind = "context"
        address = bench.builder.context_address(leaf["device"])
        bench.change(address, bench.memory.read64(address) ^ (1 << 5), (INV_DEVICE, leaf["device"]))
        return kind
    pte = Pte.decode(bench.memory.read64(address))
    flip = rng.choice([{"w": 1 - pte.w}, {"u": 1 - pte.u}, {"a": 1 - pte.a}, {"d": 1 - pte.d}, {"v": 1 - pte.v},
                       {"ppn": pte.ppn ^ (1 << rng.randint(18, 30))}])
    values = {name: getattr(pte, name) for name in ("v", "r", "w", "u", "a", "d", "ppn", "reserved")}
    values.update(flip)
    bench.change(address, Pte(**values).encode(), command)
    return kind


@cocotb.test()
async def random_table_changes(dut):
    bench = await started(dut, "random_table_changes", limit=120000)
    rng = bench.rng
    world = World(bench)
    bench.exact_mode = False
    bench.latency = lambda cycle: (1, rng.choice([2, 10, 30]))
    bench.ar_ready = lambda cycle: rng.random() < 0.8
    bench.fill_ready = lambda cycle: rng.random() < 0.8
    bench.request_gap = 0.3
    for number in range(400):
        device, address = world.pick()
        bench.request(rng.choice(CHANNELS), device, address, write=rng.random() < 0.4, priv=rng.random() < 0.85,
                      no_join=rng.random() < 0.1, delay=number // 2)
    kinds = {}
    next_change = 10
    while any(bench.queues.values()):
        if bench.window is None and not bench.commands and bench.grants >= next_change:
            kind = random_change(bench, world)
            kinds[kind] = kinds.get(kind, 0) + 1
            next_change = bench.grants + rng.randint(8, 20)
        await bench.cycle()
    await bench.settle_all(40000)
    changed = sum(1 for walk in bench.finished if walk.changed)
    write_figure("random_table_changes", f"walks {len(bench.finished)}, changes {bench.changes} {kinds}, walks "
                 f"across a change {changed}")
    expect(bench.changes >= 15 and len(kinds) == 4, f"too few table changes: {kinds}")
    await bench.finish()

