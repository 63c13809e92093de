# ============================================================================
# tb_iommu_review.py : the design review cases I1 to I6
# ============================================================================

import cocotb

import mmu_model as mm
from iommu_env import MmuEnv
from layout import PAGE, PROT_PRIV, PROT_USER, Layout, access, check_access, expect, require
from memory import RESP_OKAY, RESP_SLVERR, MemoryConfig, TableConfig

LIMIT = 64
S1, S2 = mm.STAGE_1, mm.STAGE_2


async def start(dut, offset=0, memory=None, table=None, limit=LIMIT, **kwargs):
    memory = memory or MemoryConfig(read_latency=(10, 30), write_latency=(10, 30))
    table = table or TableConfig(latency=(8, 24))
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED + offset, memory=memory, table=table, **kwargs)
    await env.start(limit=limit)
    return env, Layout(env)


async def wait_all(pendings):
    for pending in pendings:
        await pending.wait()


# ============================================================================
# I1: R mux with interleaved downstream beats
# ============================================================================

@cocotb.test()
async def test_i1_interleaved_read_faults(dut):
    busy = {"aw": 0.0, "w": 0.0, "b": 0.0, "ar": 0.0, "r": 0.6}
    memory = MemoryConfig(read_latency=(20, 60), write_latency=(10, 30), busy=busy, interleave=True)
    env, layout = await start(dut, memory=memory)
    rng = env.rng
    layout.device(1, s1_levels=4)
    layout.device(2, s1_levels=4, fsup=1)
    mapped = [0x1000_0000 + index * PAGE for index in range(8)]
    for page in mapped:
        layout.map(1, page)
    unmapped = 0x2000_0000

    # Long forwarded bursts and faulting reads on the same two IDs, in every order
    pendings = []
    expected = []
    for round_index in range(6):
        for axi_id in rng.sample((1, 2), 2):
            length = rng.choice((63, 31, 15))
            pendings.append(env.read(rng.choice(mapped), length, axi_id=axi_id, device=1))
            expected.append(RESP_OKAY)
            pendings.append(env.read(unmapped + round_index * PAGE, rng.choice((0, 3, 7)), axi_id=axi_id, device=2))
            expected.append(RESP_SLVERR)
        if round_index % 2:
            await env.wait_cycles(rng.randrange(5, 60))
    await wait_all(pendings)
    for pending, resp in zip(pendings, expected):
        require(pending.resp == resp, f"read on ID {pending.axi_id} answered {pending.resp}, expected {resp}")
    await env.finish()


# ============================================================================
# I2: fill of a full IOTLB meets a lookup that hits the victim
# ============================================================================

@cocotb.test()
async def test_i2_fill_meets_hit(dut):
    env, layout = await start(dut, table=TableConfig(latency=(1, 4)),
                              memory=MemoryConfig(read_latency=(4, 12), write_latency=(4, 12)), limit=256)
    rng = env.rng
    entries = env.params["TLB_ENTRIES"]

    # Two pages per device, so the devices hold more pages than the IOTLB has entries
    devices = list(range(1, entries + 5))
    for device in devices:
        layout.device(device, s1_levels=3)

    # Every device maps the same IOVA to its own page, so a wrong entry shows as a wrong PA
    iova = 0x3000_0000
    for device in devices:
        layout.map(device, iova)
        layout.map(device, iova + PAGE)

    # A few hot devices hit while the rest miss and fill a full IOTLB
    hot = devices[:entries // 2]
    pendings = []
    for index in range(max(240, 12 * entries)):
        device = rng.choice(hot) if rng.random() < 0.6 else rng.choice(devices)
        page = iova + rng.randrange(2) * PAGE + rng.randrange(0, PAGE, 64)
        if rng.random() < 0.5:
            pendings.append(env.read(page, axi_id=rng.randrange(8), device=device))
        else:
            pendings.append(env.write(page, axi_id=rng.randrange(8), device=device))
        if len(pendings) % 64 == 0:
            await env.wait_cycles(rng.randrange(1, 20))
    await wait_all(pendings)
    require(all(pending.resp == RESP_OKAY for pending in pendings), "an access to a mapped page faulted")
    await env.finish()


# ============================================================================
# I3: a walk ending in the cycle of an invalidation command
# ============================================================================

@cocotb.test()
async def test_i3_walk_ends_in_command_cycle(dut):
    env, layout = await start(dut, table=TableConfig(latency=(12, 12)))
    stage1, _ = layout.device(1, s1_levels=4)
    base = 0x4000_0000
    offsets = range(0, 24)
    pages = [base + (index + 1) * 8 * PAGE for index in range(len(offsets))]
    layout.map(1, base)
    for page in pages:
        layout.map(1, page)

    # Warm the context and pointer caches so the walk is a single leaf read
    await access(env, False, 1, base)
    await env.regs.write("INV_DEVICE", 1)
    await env.regs.write("INV_ADDR_HI", 0)

    for offset, page in zip(offsets, pages):
        leaf_line = stage1.entry_pa(page, 3) & ~63
        new_pa = layout.pa()
        state = {"seen": None, "sent": False}
        served_before = len(env.walk.served)
        await env.regs.write("INV_ADDR_LO", page & 0xFFFF_F000)

        # Change the leaf once the walk has read it, then send the command `offset` cycles later
        def watch(cycle, fire, state=state, leaf_line=leaf_line, new_pa=new_pa, page=page, offset=offset,
                  served_before=served_before):
            if state["seen"] is None:
                if any(address == leaf_line for _, _, address in env.walk.served[served_before:]):
                    state["seen"] = cycle
                    stage1.set_pte(page, 3, ppn=new_pa >> 12)
            elif not state["sent"] and cycle >= state["seen"] + offset:
                env.apb.write_nowait(mm.REG_INV_CMD, mm.INV_DEVICE_IOVA)
                state["sent"] = True

        env.watchers.append(watch)
        pending = env.read(page, axi_id=offset % 4, device=1)
        await env.until(lambda: state["sent"], 3000, "walk read of the leaf")
        await pending.wait()
        await env.apb.wait()
        env.watchers.remove(watch)
        begin = env.cycle
        while (await env.regs.read("INV_STATUS")) & mm.INV_BUSY:
            require(env.cycle - begin < 2000, "command did not complete")
        await env.regs.write("INV_STATUS", mm.INV_DONE)

        # After completion the page must go to its new PA
        outcome, _ = expect(env, 1, page)
        before = len(env.board.down_log["ar"])
        require(await access(env, False, 1, page, axi_id=5) == RESP_OKAY, "read after the command faulted")
        address = env.board.down_log["ar"][before][1]["addr"]
        require(address == outcome.pa == new_pa,
                f"offset {offset}: read after completion went to 0x{address:x}, tables say 0x{new_pa:x}")
    await env.finish()


# ============================================================================
# I4: held BREADY or RREADY and a younger local response of the same ID
# ============================================================================

async def held_then_fault(env, write, delay):
    """X on ID 7 and Z on ID 3 forwarded, the ready held, then Y on ID 7 faults."""
    up = env.up
    hold = {"b": True} if write else {"r": True}
    release = {"b": False} if write else {"r": False}
    issue = env.write if write else env.read
    up.hold(**hold)
    z = issue(0x5000_0000, axi_id=3, device=1)
    x = issue(0x5000_1000, axi_id=7, device=1)
    await env.wait_cycles(delay)
    y = issue(0x5900_0000, axi_id=7, device=1)
    await env.wait_cycles(80)
    up.hold(**release)
    await wait_all((z, x, y))
    require((z.resp, x.resp, y.resp) == (RESP_OKAY, RESP_OKAY, RESP_SLVERR),
            f"responses Z {z.resp} X {x.resp} Y {y.resp}")
    require(x.done_cycle < y.done_cycle, f"younger SLVERR on ID 7 at cycle {y.done_cycle} passed X at {x.done_cycle}")
    await env.regs.drain_records()
    if write:
        await env.regs.clear_containment(1)


async def i4_run(dut, write):
    memory = MemoryConfig(read_latency=(30, 30), write_latency=(30, 30))
    env, layout = await start(dut, memory=memory)
    layout.device(1, s1_levels=4)
    layout.map(1, 0x5000_0000)
    layout.map(1, 0x5000_1000)
    await access(env, False, 1, 0x5000_0000)
    await access(env, False, 1, 0x5000_1000)
    for delay in (0, 1, 2, 5, 10, 20, 28, 30, 32, 35, 40, 60):
        await held_then_fault(env, write, delay)
    await env.finish()


@cocotb.test()
async def test_i4_b_held_younger_fault(dut):
    await i4_run(dut, write=True)


@cocotb.test()
async def test_i4_r_held_younger_fault(dut):
    await i4_run(dut, write=False)


# ============================================================================
# I5: a terminated write contains its device
# ============================================================================

async def i5_setup(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4, s2_levels=4)
    stage1, _ = layout.devices[1]
    data_page = 0x6000_0000
    flag_page = 0x6100_0000
    layout.map(1, flag_page)

    # The data page is mapped at stage 1 only, so its write faults at stage 2
    stage1.map(data_page, layout.ipa())
    return env, layout, data_page, flag_page


async def data_then_flag(env, data_page, flag_page, data_relaxed, flag_relaxed, axi_id=0):
    down_before = len(env.board.down_log["aw"])
    data = env.write(data_page, 3, axi_id=axi_id, device=1, relaxed=data_relaxed)
    flag = env.write(flag_page, axi_id=axi_id + 1, device=1, relaxed=flag_relaxed)
    read = env.read(flag_page, axi_id=axi_id + 2, device=1)
    await wait_all((data, flag, read))
    require(data.resp == RESP_SLVERR, "data write to a page without a stage-2 mapping forwarded")
    require(flag.resp == RESP_SLVERR, "flag write of a contained device was not terminated")
    if not data_relaxed:
        require(read.resp == RESP_SLVERR, "read behind a terminated strict write was not terminated")
    require(len(env.board.down_log["aw"]) == down_before, "a write of the contained device went downstream")
    records = await env.regs.drain_records()
    require(len(records) == 1 and records[0].cause == mm.CAUSE_TRANSLATION and records[0].stage == S2,
            f"records {records}, expected one stage-2 translation fault")


@cocotb.test()
async def test_i5_data_then_flag_strict(dut):
    env, layout, data_page, flag_page = await i5_setup(dut)
    require(await access(env, True, 1, flag_page) == RESP_OKAY, "flag page write before any fault")
    await data_then_flag(env, data_page, flag_page, 0, 0)
    status = await env.regs.read("CONT_STATUS")
    require(status == 1, f"CONT_STATUS 0x{status:x} with device 1 contained")
    require(await env.regs.read("CONT_DEVICE0") == (1 << 31 | 1), "CONT_DEVICE0 does not hold device 1")
    await env.regs.clear_containment(1)
    await data_then_flag(env, data_page, flag_page, 0, 1)
    await env.regs.clear_containment(1)
    await env.finish()


@cocotb.test()
async def test_i5_data_then_flag_relaxed(dut):
    env, layout, data_page, flag_page = await i5_setup(dut)
    await data_then_flag(env, data_page, flag_page, 1, 0)
    await env.regs.clear_containment(1)
    await data_then_flag(env, data_page, flag_page, 1, 1)
    await env.regs.clear_containment(1)
    await env.finish()


@cocotb.test()
async def test_i5_clear(dut):
    env, layout, data_page, flag_page = await i5_setup(dut)
    layout.device(2, s1_levels=4)
    layout.map(2, flag_page)
    await data_then_flag(env, data_page, flag_page, 0, 0)

    # Another device is never held by a contained one
    require(await access(env, True, 2, flag_page) == RESP_OKAY, "device 2 held by device 1's containment")

    # Still contained until the clear, free after it
    require(await access(env, True, 1, flag_page) == RESP_SLVERR, "contained device forwarded before the clear")
    await env.regs.clear_containment(3)
    require(await access(env, False, 1, flag_page) == RESP_SLVERR, "clear of another device freed device 1")
    await env.regs.clear_containment(1)
    require(await env.regs.read("CONT_STATUS") == 0, "CONT_STATUS not empty after the clear")
    require(await access(env, True, 1, flag_page) == RESP_OKAY, "device 1 still contained after its clear")
    require(await access(env, False, 1, flag_page) == RESP_OKAY, "device 1 reads still contained after its clear")

    # A clear under traffic: accesses after it proceed
    data = env.write(data_page, axi_id=4, device=1)
    await data.wait()
    pendings = [env.write(flag_page + 64 * index, axi_id=5, device=1) for index in range(6)]
    await env.wait_cycles(3)
    await env.regs.clear_containment(1)
    pendings += [env.write(flag_page + 64 * index, axi_id=5, device=1) for index in range(6, 9)]
    await wait_all(pendings)
    require(all(pending.resp == RESP_OKAY for pending in pendings[-3:]), "writes accepted after the clear terminated")
    await env.finish()


@cocotb.test()
async def test_i5_table_full(dut):
    env, layout = await start(dut)
    entries = env.params["CONTAIN_ENTRIES"]
    page = 0x6200_0000
    for device in range(1, entries + 4):
        layout.device(device, s1_levels=4)
        layout.map(device, page)

    # Fill the table, then one more containment sets the fallback for every device
    for device in range(1, entries + 1):
        require(await access(env, True, device, page + PAGE) == RESP_SLVERR, "write to an unmapped page forwarded")
    status = await env.regs.read("CONT_STATUS")
    require(status == (1 << entries) - 1, f"CONT_STATUS 0x{status:x} with a full table")
    free = entries + 2
    require(await access(env, True, free, page) == RESP_OKAY, "device outside a full table held")
    require(await access(env, True, entries + 1, page + PAGE) == RESP_SLVERR, "write to an unmapped page forwarded")
    status = await env.regs.read("CONT_STATUS")
    require(status & mm.CONT_ALL, f"CONT_STATUS 0x{status:x}, no fallback with the table full")
    require(await access(env, True, free, page) == RESP_SLVERR, "fallback does not hold every device")
    require(await access(env, False, free + 1, page) == RESP_SLVERR, "fallback does not hold reads")

    # A clear by device leaves the fallback; only the clear of all ends it
    await env.regs.clear_containment(1)
    require(await access(env, True, free, page) == RESP_SLVERR, "clear by device ended the fallback")
    await env.regs.clear_containment()
    require(await env.regs.read("CONT_STATUS") == 0, "CONT_STATUS not empty after the clear of all")
    require(await access(env, True, free, page) == RESP_OKAY, "device held after the clear of all")
    require(await access(env, True, 1, page) == RESP_OKAY, "device 1 held after the clear of all")
    await env.regs.drain_records()

    # With the table full, the fallback also holds transactions of other devices that were
    # accepted after the faulting write and are still queued behind it when it is terminated
    for device in range(1, entries + 1):
        require(await access(env, True, device, page + PAGE) == RESP_SLVERR, "write to an unmapped page forwarded")
    fault = env.write(page + 2 * PAGE, axi_id=1, device=entries + 1)
    behind = [env.write(page + 64 * index, axi_id=2, device=free) for index in range(2)]
    behind.append(env.read(page, axi_id=3, device=free + 1))
    for pending in [fault] + behind:
        await pending.wait()
    require(fault.resp == RESP_SLVERR, "write to an unmapped page forwarded")
    require([pending.resp for pending in behind] == [RESP_SLVERR] * 3,
            f"transactions queued behind the write that set the fallback answered {[p.resp for p in behind]}")
    await env.regs.clear_containment()
    await env.regs.drain_records()
    await env.finish()


# ============================================================================
# I6: permission failures on an IOTLB hit walk again
# ============================================================================

async def i6_cases(env, layout, device, fsup):
    base = 0x7000_0000 + device * 0x10_0000
    layout.device(device, s1_levels=4, s2_levels=4, fsup=fsup)
    cases = [
        (True, PROT_PRIV, dict(s1=dict(d=0)), (mm.CAUSE_ACCESS, S1, 3)),
        (True, PROT_PRIV, dict(s1=dict(w=0, d=0)), (mm.CAUSE_PERMISSION, S1, 3)),
        (False, PROT_USER, dict(s1=dict(u=0)), (mm.CAUSE_PERMISSION, S1, 3)),
        (True, PROT_USER, dict(s1=dict(u=0)), (mm.CAUSE_PERMISSION, S1, 3)),
        (True, PROT_PRIV, dict(s2=dict(d=0)), (mm.CAUSE_ACCESS, S2, 3)),
        (True, PROT_PRIV, dict(s2=dict(w=0, d=0)), (mm.CAUSE_PERMISSION, S2, 3)),
    ]
    for index, (write, prot, fields, want) in enumerate(cases):
        page = base + index * PAGE
        layout.map(device, page, **fields)

        # The warming read fills an entry whose permissions then fail
        await check_access(env, False, device, page, prot=PROT_PRIV)
        walks = env.walk.reads
        outcome = await check_access(env, write, device, page, axi_id=1, prot=prot, want=want)
        require(outcome.suppressed == bool(fsup), "setup: suppress bit not as the test meant")
        require(env.walk.reads > walks, f"case {index}: failed hit did not walk again")


@cocotb.test()
async def test_i6_permission_after_warm(dut):
    env, layout = await start(dut)
    await i6_cases(env, layout, 1, 0)
    await env.finish()


@cocotb.test()
async def test_i6_suppressed_after_warm(dut):
    env, layout = await start(dut)
    await i6_cases(env, layout, 2, 1)
    require(await env.regs.fault_count() == 0, "suppressed device left records")
    await env.finish()


@cocotb.test()
async def test_i6_upgrade_without_invalidation(dut):
    env, layout = await start(dut)
    stage1, stage2 = layout.device(1, s1_levels=4, s2_levels=4)
    page = 0x7800_0000
    layout.map(1, page, s1=dict(d=0))
    layout.map(1, page + PAGE, s2=dict(w=0, d=0))
    layout.map(1, page + 2 * PAGE, s1=dict(u=0))

    await check_access(env, False, 1, page)
    await check_access(env, True, 1, page, want=(mm.CAUSE_ACCESS, S1, 3))
    stage1.set_pte(page, 3, d=1)
    await check_access(env, True, 1, page)

    await check_access(env, False, 1, page + PAGE)
    await check_access(env, True, 1, page + PAGE, want=(mm.CAUSE_PERMISSION, S2, 3))
    ipa = stage1.read_pte(page + PAGE, 3).address
    stage2.set_pte(ipa, 3, w=1, d=1)
    await check_access(env, True, 1, page + PAGE)

    await check_access(env, False, 1, page + 2 * PAGE, prot=PROT_PRIV)
    await check_access(env, False, 1, page + 2 * PAGE, prot=PROT_USER, want=(mm.CAUSE_PERMISSION, S1, 3))
    stage1.set_pte(page + 2 * PAGE, 3, u=1)
    await check_access(env, False, 1, page + 2 * PAGE, prot=PROT_USER)
    await env.finish()
