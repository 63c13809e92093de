# ============================================================================
# tb_iommu_faults.py : one directed test per fault cause
# ============================================================================

from dataclasses import replace

import cocotb

import mmu_model as mm
from iommu_env import MmuEnv
from layout import (PAGE, PROT_DEFAULT, PROT_PRIV, PROT_USER, Layout, access, check_access, expect, require,
                    require_cause)
from memory import BURST_WRAP, RESP_DECERR, RESP_OKAY, RESP_SLVERR, MemoryConfig, TableConfig
from mmu_tables import Context, SIZE_1G, SIZE_2M, SIZE_4K, pte_value

LIMIT = 64
FAST_MEMORY = MemoryConfig(read_latency=(10, 30), write_latency=(10, 30))
FAST_TABLES = TableConfig(latency=(8, 24))
S1, S2 = mm.STAGE_1, mm.STAGE_2


async def start(dut, offset=0, limit=LIMIT, **kwargs):
    kwargs.setdefault("memory", FAST_MEMORY)
    kwargs.setdefault("table", FAST_TABLES)
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED + offset, **kwargs)
    await env.start(limit=limit)
    return env, Layout(env)


async def both(env, device, iova, want=None, axi_id=0, prot=PROT_DEFAULT):
    """A read and a write of one page, each checked with its record."""
    await check_access(env, False, device, iova, axi_id=axi_id, prot=prot, want=want)
    await check_access(env, True, device, iova, axi_id=axi_id + 1, prot=prot, want=want)


# ============================================================================
# Device table
# ============================================================================

@cocotb.test()
async def test_device_range(dut):
    env, layout = await start(dut, limit=4)
    layout.device(3, s1_levels=4)
    iova = 0x4000_0000
    layout.map(3, iova)
    await both(env, 3, iova)
    for device in (4, 5, 0x100, 0xFFFF):
        reads = env.walk.reads
        await both(env, device, iova, want=(mm.CAUSE_DEVICE_RANGE,))
        require(env.walk.reads == reads, f"device {device} out of range read the walk port")

    # A limit of zero puts every device out of range
    await env.regs.write("DCT_LIMIT", 0)
    await env.regs.invalidate(mm.INV_ALL)
    await both(env, 3, iova, want=(mm.CAUSE_DEVICE_RANGE,))

    # 65536 covers every device ID, and a larger value acts as 65536
    layout.device(0xFFFF, s1_levels=3)
    layout.map(0xFFFF, iova)
    for limit in (0x1_0000, 0x1_FFFF):
        await env.regs.write("DCT_LIMIT", limit)
        await env.regs.invalidate(mm.INV_ALL)
        await both(env, 0xFFFF, iova)
        await both(env, 3, iova)
    await env.finish()


@cocotb.test()
async def test_context_invalid(dut):
    env, layout = await start(dut)
    layout.device(5, s1_levels=4)
    iova = 0x1234_5000
    layout.map(5, iova)
    env.builder.write_context(6, Context(v=0, s1_mode=2, s1_root=env.builder.read_context(5).s1_root))
    await both(env, 6, iova, want=(mm.CAUSE_CONTEXT, mm.STAGE_NONE, 0))
    await both(env, 5, iova)

    # Invalid contexts are never cached, so a context made valid is used at once
    env.builder.write_context(6, env.builder.read_context(5))
    await both(env, 6, iova)
    await env.finish()


@cocotb.test()
async def test_context_malformed(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4)
    iova = 0x7000_0000
    layout.map(1, iova)
    good = env.builder.read_context(1)
    cases = [
        dict(s1_mode=3),
        dict(s2_mode=3),
        dict(reserved=(1 << 6, 0, 0, 0, 0, 0, 0, 0)),
        dict(reserved=(1 << 40, 0, 0, 0, 0, 0, 0, 0)),
        dict(reserved=(0, 0x800, 0, 0, 0, 0, 0, 0)),
        dict(reserved=(0, 1 << 60, 0, 0, 0, 0, 0, 0)),
        dict(reserved=(0, 0, 1, 0, 0, 0, 0, 0)),
        dict(reserved=(0, 0, 0, 1 << 17, 0, 0, 0, 0)),
        dict(reserved=(0, 0, 0, 0, 0, 0, 0, 1 << 63)),
    ]
    device = 10
    for fields in cases:
        env.builder.write_context(device, replace(good, **fields))
        await both(env, device, iova, want=(mm.CAUSE_CONTEXT, mm.STAGE_NONE, 0))
        device += 1

    # Root fields of a stage that is off are not reserved
    env.builder.write_context(device, replace(good, s2_root=0xFFFF_FFFF_F000))
    await both(env, device, iova)
    await env.finish()


# ============================================================================
# Walk-port errors
# ============================================================================

@cocotb.test()
async def test_walk_error_context(dut):
    env, layout = await start(dut)
    iova = 0x2000_0000
    for device, resp in ((2, RESP_SLVERR), (3, RESP_DECERR)):
        layout.device(device, s1_levels=3)
        layout.map(device, iova)
        env.tables.set_error(env.builder.context_address(device), resp)
        await both(env, device, iova, want=(mm.CAUSE_WALK_ERROR, mm.STAGE_NONE, 0))

        # Errors are never cached, so the next access reads the context again
        env.tables.clear_error(env.builder.context_address(device))
        await both(env, device, iova)
    await env.finish()


@cocotb.test()
async def test_walk_error_stage1(dut):
    env, layout = await start(dut)
    device = 4
    stage1, _ = layout.device(device, s1_levels=4)
    base = 0x10_0000_0000
    for index, level in enumerate((0, 1, 2, 3)):
        for resp in (RESP_SLVERR, RESP_DECERR):
            iova = base + (index * 2 + (resp == RESP_DECERR)) * (1 << 39)
            layout.map(device, iova)
            line = stage1.entry_pa(iova, level)
            env.tables.set_error(line, resp)
            await both(env, device, iova, want=(mm.CAUSE_WALK_ERROR, S1, level))
            env.tables.clear_error(line)
            await both(env, device, iova)
    await env.finish()


@cocotb.test()
async def test_walk_error_stage2(dut):
    env, layout = await start(dut)

    # Stage 2 alone: the final translation
    stage1, stage2 = layout.device(7, s2_levels=4)
    for level in (0, 1, 2, 3):
        iova = (level + 1) * (1 << 39) + 0x5000
        layout.map(7, iova)
        line = stage2.entry_pa(iova, level)
        env.tables.set_error(line, RESP_SLVERR if level % 2 else RESP_DECERR)
        await both(env, 7, iova, want=(mm.CAUSE_WALK_ERROR, S2, level))
        env.tables.clear_error(line)
        await both(env, 7, iova)

    # Nested: a stage-2 read for a stage-1 table address, then for the final IPA
    stage1, stage2 = layout.device(8, s1_levels=4, s2_levels=4)
    iova = 0x3_0000_0000
    layout.map(8, iova)
    table_ipa = stage1.tables(iova)[2][1]
    line = stage2.entry_pa(table_ipa, 3)
    env.tables.set_error(line, RESP_SLVERR)
    await both(env, 8, iova, want=(mm.CAUSE_WALK_ERROR, S2, 3))
    env.tables.clear_error(line)
    await both(env, 8, iova)

    iova2 = 0x3_0040_0000
    layout.map(8, iova2)
    leaf = stage1.read_pte(iova2, 3)
    line = stage2.entry_pa(leaf.address, 2)
    env.tables.set_error(line, RESP_DECERR)
    await env.regs.invalidate(mm.INV_ALL)
    await both(env, 8, iova2, want=(mm.CAUSE_WALK_ERROR, S2, 2))
    env.tables.clear_error(line)
    await both(env, 8, iova2)
    await env.finish()


# ============================================================================
# Page table entries
# ============================================================================

def set_leaf(table, iova, level, **fields):
    table.set_pte(iova, level, **fields)


@cocotb.test()
async def test_translation_pte_cases(dut):
    env, layout = await start(dut)
    stage1, _ = layout.device(1, s1_levels=4)
    _, stage2 = layout.device(2, s2_levels=4)
    space = 1 << 39

    async def case(device, table, stage, index, level, size, **fields):
        iova = (index + 1) * space + 0x20_0000 * index
        layout.map(device, iova, **({"s1_size": size} if stage == S1 else {"s2_size": size}))
        set_leaf(table, iova, level, **fields)
        await both(env, device, iova, want=(mm.CAUSE_TRANSLATION, stage, level))

    for device, table, stage in ((1, stage1, S1), (2, stage2, S2)):
        await case(device, table, stage, 0, 3, SIZE_4K, v=0)
        await case(device, table, stage, 1, 3, SIZE_4K, reserved=1 << 7)
        await case(device, table, stage, 2, 3, SIZE_4K, reserved=1 << 50)
        await case(device, table, stage, 3, 3, SIZE_4K, r=0, w=1)
        await case(device, table, stage, 4, 3, SIZE_4K, r=0, w=0)
        await case(device, table, stage, 5, 2, SIZE_2M, ppn=0x20_0001)
        await case(device, table, stage, 6, 1, SIZE_1G, ppn=0x4_0100)
        await case(device, table, stage, 7, 2, SIZE_4K, v=0)

        # Leaf at level 0
        iova = 9 * space
        layout.map(device, iova)
        table.write_pte(iova, 0, pte_value(0x10, r=1, w=1, u=1, a=1, d=1))
        await both(env, device, iova, want=(mm.CAUSE_TRANSLATION, stage, 0))
    await env.finish()


@cocotb.test()
async def test_permission_cases(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4)
    layout.device(2, s2_levels=3)
    layout.device(3, s1_levels=4, s2_levels=4)
    page = 0x4000_0000

    # Stage 1: write to a read-only page, unprivileged access to a page without U
    layout.map(1, page, s1=dict(w=0, d=0))
    await check_access(env, False, 1, page)
    await check_access(env, True, 1, page, want=(mm.CAUSE_PERMISSION, S1, 3))
    layout.map(1, page + PAGE, s1=dict(u=0))
    await check_access(env, False, 1, page + PAGE, prot=PROT_PRIV)
    await check_access(env, False, 1, page + PAGE, prot=PROT_USER, want=(mm.CAUSE_PERMISSION, S1, 3))
    await check_access(env, True, 1, page + PAGE, prot=PROT_USER, want=(mm.CAUSE_PERMISSION, S1, 3))

    # Stage 2: write to a read-only page; U is ignored
    layout.map(2, page, s2=dict(w=0, d=0))
    await check_access(env, True, 2, page, want=(mm.CAUSE_PERMISSION, S2, 3))
    layout.map(2, page + PAGE, s2=dict(u=0))
    await check_access(env, False, 2, page + PAGE, prot=PROT_USER)
    await check_access(env, True, 2, page + PAGE, prot=PROT_USER)

    # Nested: each stage on its own
    layout.map(3, page, s1=dict(w=0, d=0))
    await check_access(env, True, 3, page, want=(mm.CAUSE_PERMISSION, S1, 3))
    layout.map(3, page + PAGE, s2=dict(w=0, d=0))
    await check_access(env, True, 3, page + PAGE, want=(mm.CAUSE_PERMISSION, S2, 3))
    layout.map(3, page + 2 * PAGE, s2=dict(u=0))
    await check_access(env, True, 3, page + 2 * PAGE, prot=PROT_USER)
    await env.finish()


@cocotb.test()
async def test_access_cases(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=3)
    layout.device(2, s2_levels=4)
    layout.device(3, s1_levels=3, s2_levels=3)
    page = 0x2000_0000
    for device, stage in ((1, S1), (2, S2), (3, S1), (3, S2)):
        key = "s1" if stage == S1 else "s2"
        base = page + device * 0x10_0000 + stage * 0x1_0000
        layout.map(device, base, **{key: dict(a=0)})
        await check_access(env, False, device, base, want=(mm.CAUSE_ACCESS, stage, 3))
        await check_access(env, True, device, base, want=(mm.CAUSE_ACCESS, stage, 3))
        layout.map(device, base + PAGE, **{key: dict(d=0)})
        await check_access(env, False, device, base + PAGE)
        await check_access(env, True, device, base + PAGE, want=(mm.CAUSE_ACCESS, stage, 3))

        # A superpage leaf reports its own level
        big = base + 0x4000_0000 * (stage + 1)
        layout.map(device, big, **{("s1_size" if stage == S1 else "s2_size"): SIZE_2M, key: dict(a=0)})
        await check_access(env, False, device, big, want=(mm.CAUSE_ACCESS, stage, 2))
    await env.finish()


# ============================================================================
# Address size, 4 KiB crossing, disabled
# ============================================================================

@cocotb.test()
async def test_address_size_stages(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4)
    layout.device(2, s1_levels=3)
    layout.device(3, s2_levels=3)
    layout.device(4, s2_levels=4)
    layout.device(5)
    stage1, stage2 = layout.device(6, s1_levels=4, s2_levels=3)

    await both(env, 1, 1 << 48, want=(mm.CAUSE_ADDRESS_SIZE, S1, 0))
    await both(env, 1, 1 << 63, want=(mm.CAUSE_ADDRESS_SIZE, S1, 0))
    await both(env, 2, 1 << 39, want=(mm.CAUSE_ADDRESS_SIZE, S1, 1))
    await both(env, 3, 1 << 40, want=(mm.CAUSE_ADDRESS_SIZE, S2, 1))
    await both(env, 4, 1 << 52, want=(mm.CAUSE_ADDRESS_SIZE, S2, 0))
    await both(env, 5, 1 << 50, want=(mm.CAUSE_ADDRESS_SIZE, mm.STAGE_NONE, 0))
    await both(env, 5, 0x0000_FFFF_FFFF_F000)

    # Nested: stage 1 maps the IOVA to an IPA past the 39-bit stage-2 input
    iova = 0x5000_0000
    stage1.map(iova, 1 << 40, SIZE_4K)
    await both(env, 6, iova, want=(mm.CAUSE_ADDRESS_SIZE, S2, 1))
    await env.finish()


@cocotb.test()
async def test_address_size_bypass(dut):
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED, memory=FAST_MEMORY, table=FAST_TABLES)
    await env.start(enable=False, bypass=True)
    for iova in (0x1000, 0x0000_FFFF_FFFF_FFC0, 0x1234_5678_9AC0):
        for write in (False, True):
            require(await access(env, write, 9, iova) == RESP_OKAY, f"bypass access to 0x{iova:x} faulted")
    for iova in (1 << 48, 1 << 63, 0xFFFF_0000_0000_0000):
        for write in (False, True):
            require(await access(env, write, 9, iova) == RESP_SLVERR, f"bypass access to 0x{iova:x} forwarded")
            records = await env.regs.drain_records()
            require(len(records) == 1 and records[0].cause == mm.CAUSE_ADDRESS_SIZE
                    and records[0].stage == mm.STAGE_NONE and records[0].iova == iova,
                    f"bypass address size record {records}")
            if write:
                await env.regs.clear_containment(9)
    await env.finish()


@cocotb.test()
async def test_cross_4k(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4)
    page = 0x6000_0000
    layout.map(1, page)
    layout.map(1, page + PAGE)

    # INCR bursts that cross, and ones that end exactly at the boundary
    crossing = [(page + PAGE - 64, 1, 6), (page + PAGE - 4, 1, 3), (page + 0x800, 63, 6),
                (page + PAGE - 2, 1, 1), (page + 0xFC1, 1, 6)]
    inside = [(page + PAGE - 64, 0, 6), (page, 63, 6), (page + PAGE - 8, 1, 2), (page + 0xFC1, 0, 6)]
    for addr, length, size in crossing:
        for write in (False, True):
            pending = (env.write(addr, length, axi_id=2, device=1, size=size) if write
                       else env.read(addr, length, axi_id=2, device=1, size=size))
            await pending.wait()
            require(pending.resp == RESP_SLVERR, f"crossing burst 0x{addr:x} len {length} size {size} answered {pending.resp}")
            records = await env.regs.drain_records()
            require(len(records) == 1 and records[0].cause == mm.CAUSE_CROSS_4K and records[0].iova == addr,
                    f"crossing burst record {records}")
            if write:
                await env.regs.clear_containment(1)
    for addr, length, size in inside:
        pending = env.read(addr, length, axi_id=3, device=1, size=size)
        await pending.wait()
        require(pending.resp == RESP_OKAY, f"burst inside one page 0x{addr:x} answered {pending.resp}")

    # WRAP never crosses
    pending = env.read(page + PAGE - 64, 7, axi_id=4, device=1, size=3, burst=BURST_WRAP)
    await pending.wait()
    require(pending.resp == RESP_OKAY, "WRAP burst at the end of a page faulted")

    # Checked in bypass too
    await env.regs.enable(enable=False, bypass=True)
    pending = env.read(page + PAGE - 64, 1, axi_id=5, device=1)
    await pending.wait()
    require(pending.resp == RESP_SLVERR, "crossing burst forwarded in bypass")
    records = await env.regs.drain_records()
    require([record.cause for record in records] == [mm.CAUSE_CROSS_4K], f"bypass crossing record {records}")
    await env.finish()


@cocotb.test()
async def test_disabled(dut):
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED, memory=FAST_MEMORY, table=FAST_TABLES)
    await env.start(enable=False)
    layout = Layout(env)
    layout.device(1, s1_levels=4)
    page = 0x1000_0000
    layout.map(1, page)
    for write in (False, True):
        require(await access(env, write, 1, page, axi_id=6) == RESP_SLVERR, "access with translation off forwarded")
        records = await env.regs.drain_records()
        require(len(records) == 1 and records[0].cause == mm.CAUSE_DISABLED and records[0].write == int(write),
                f"disabled record {records}")

    # The faulted write contains device 1 until the clear
    await env.regs.set_dct(env.builder.dct_base, LIMIT)
    await env.regs.enable()
    require(await access(env, False, 1, page) == RESP_SLVERR, "contained device forwarded")
    require(await env.regs.drain_records() == [], "contained transaction left a record")
    await env.regs.clear_containment(1)
    require(await access(env, False, 1, page) == RESP_OKAY, "translation after the clear faulted")
    await env.finish()


# ============================================================================
# Fault queue
# ============================================================================

@cocotb.test()
async def test_fault_queue_overflow(dut):
    env, layout = await start(dut)
    depth = env.params["FAULT_DEPTH"]
    layout.device(1, s1_levels=4)
    unmapped = 0x7700_0000
    pendings = [env.read(unmapped + index * PAGE, axi_id=index % 4, device=1) for index in range(depth + 3)]
    for pending in pendings:
        await pending.wait()
        require(pending.resp == RESP_SLVERR, "read of an unmapped page forwarded")
    status = await env.regs.read("FLT_STATUS")
    require(status & 0x1F == depth and status & mm.FLT_OVERFLOW, f"FLT_STATUS 0x{status:x} after {depth + 3} faults")
    records = await env.regs.drain_records()
    require([record.iova for record in records] == [unmapped + index * PAGE for index in range(depth)],
            f"records kept after overflow: {[hex(record.iova) for record in records]}")

    # OVERFLOW stays until written one, and the interrupt follows it
    await env.regs.enable(fault_irq=True)
    await env.wait_cycles(4)
    require(int(dut.irq.value) == 1, "interrupt low with OVERFLOW set and its enable on")

    # A zero written to OVERFLOW, and the same bit written to another register, leave it set
    await env.regs.write("FLT_STATUS", 0)
    await env.regs.write("INV_DEVICE", mm.FLT_OVERFLOW)
    status = await env.regs.read("FLT_STATUS")
    require(status & mm.FLT_OVERFLOW, f"FLT_STATUS 0x{status:x}, OVERFLOW cleared by a write of zero or of "
            f"another register")
    await env.regs.write("FLT_STATUS", mm.FLT_OVERFLOW)
    status = await env.regs.read("FLT_STATUS")
    require(status == 0, f"FLT_STATUS 0x{status:x} after the overflow clear")
    await env.wait_cycles(4)
    require(int(dut.irq.value) == 0, "interrupt still high after the queue emptied")
    await env.finish()


@cocotb.test()
async def test_suppressed_records(dut):
    env, layout = await start(dut)
    layout.device(2, s1_levels=4, s2_levels=4, fsup=1)
    page = 0x3300_0000
    layout.map(2, page, s1=dict(w=0, d=0))
    faults = await env.regs.read("EVT_FAULTS")
    for write in (False, True):
        outcome, _ = expect(env, 2, page + PAGE, write)
        require_cause(outcome, mm.CAUSE_TRANSLATION, S1, 3)
        require(outcome.suppressed, "setup: model does not suppress the record")
        require(await access(env, write, 2, page + PAGE) == RESP_SLVERR, "unmapped page forwarded")
        if write:
            await env.regs.clear_containment(2)
    await check_access(env, True, 2, page, want=(mm.CAUSE_PERMISSION, S1, 3))
    require(await env.regs.drain_records() == [], "suppressed faults left records")
    after = await env.regs.read("EVT_FAULTS")
    require(after - faults == 3, f"EVT_FAULTS counted {after - faults} suppressed faults, expected 3")

    # Faults before a good context are always recorded
    env.tables.set_error(env.builder.context_address(2), RESP_SLVERR)
    await env.regs.invalidate(mm.INV_DEVICE, device=2)
    await check_access(env, False, 2, page, want=(mm.CAUSE_WALK_ERROR, mm.STAGE_NONE, 0))
    await env.finish()
