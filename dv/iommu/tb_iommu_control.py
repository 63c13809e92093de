# ============================================================================
# tb_iommu_control.py : control changes, full queues, errors and reset under traffic
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

import mmu_model as mm
from iommu_env import RESET_CYCLES, MmuEnv
from layout import PAGE, Layout, access, expect, require
from memory import APB, DN_AR, DN_AW, RESP_DECERR, RESP_OKAY, RESP_SLVERR, UP_AR, UP_AW, UP_W, MemoryConfig, TableConfig

LIMIT = 64


async def start(dut, offset=0, memory=None, table=None, limit=LIMIT, enable=True, **kwargs):
    memory = memory or MemoryConfig(read_latency=(10, 30), write_latency=(10, 30))
    table = table or TableConfig(latency=(8, 24))
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED + offset, memory=memory, table=table, **kwargs)
    await env.start(limit=limit, enable=enable)
    return env, Layout(env)


class Traffic:
    """Background reads and writes over a set of (device, page) pairs."""

    def __init__(self, env, pages, ids=8, write_share=0.5, relaxed_share=0.2, gap=(0, 3)):
        self.env = env
        self.pages = pages
        self.ids = ids
        self.write_share = write_share
        self.relaxed_share = relaxed_share
        self.gap = gap
        self.pendings = []
        self.running = True

    def one(self):
        env = self.env
        rng = env.rng
        device, page = rng.choice(self.pages)
        length = rng.choice((0, 0, 1, 3, 7))
        addr = page + rng.randrange(0, PAGE - 64 * (length + 1) + 1, 64)
        axi_id = rng.randrange(self.ids)
        if rng.random() < self.write_share:
            pending = env.write(addr, length, axi_id=axi_id, device=device,
                                relaxed=rng.random() < self.relaxed_share)
        else:
            pending = env.read(addr, length, axi_id=axi_id, device=device)
        self.pendings.append(pending)

    async def run(self, count):
        env = self.env
        for _ in range(count):
            if not self.running:
                break
            self.one()
            low, high = self.gap
            if high:
                await env.wait_cycles(env.rng.randint(low, high))
            elif env.up.aw.count() + env.up.ar.count() > 16:
                await env.wait_cycles(1)

    async def wait(self):
        for pending in self.pendings:
            await pending.wait()


# ============================================================================
# Control changes under traffic
# ============================================================================

async def toggle_run(dut, values, clear_each=False):
    env, layout = await start(dut)
    pages = []
    for device in (1, 2, 3):
        layout.device(device, s1_levels=4 if device != 2 else None, s2_levels=4 if device != 1 else None)
        for index in range(4):
            page = 0x0100_0000 + device * 0x10_0000 + index * PAGE
            layout.map(device, page)
            pages.append((device, page))
    traffic = Traffic(env, pages, gap=(0, 2))
    task = cocotb.start_soon(traffic.run(300))
    for round_index in range(10):
        await env.wait_cycles(env.rng.randrange(20, 80))
        value = values[round_index % len(values)]
        await env.regs.write("CTRL", value)
        if clear_each:
            await env.regs.clear_containment()
            await env.regs.drain_records()
    await task
    await traffic.wait()
    await env.regs.clear_containment()
    await env.finish()


@cocotb.test()
async def test_enable_under_traffic(dut):
    await toggle_run(dut, (mm.CTRL_BYPASS, mm.CTRL_ENABLE | mm.CTRL_BYPASS, mm.CTRL_ENABLE))


@cocotb.test()
async def test_bypass_under_traffic(dut):
    await toggle_run(dut, (mm.CTRL_BYPASS, 0), clear_each=True)


@cocotb.test()
async def test_abort_under_traffic(dut):
    await toggle_run(dut, (0, mm.CTRL_ENABLE), clear_each=True)


# ============================================================================
# Full queues
# ============================================================================

@cocotb.test()
async def test_full_queues(dut):
    busy = {"aw": 0.85, "w": 0.5, "b": 0.5, "ar": 0.85, "r": 0.5}
    memory = MemoryConfig(read_latency=(60, 120), write_latency=(60, 120), busy=busy)
    env, layout = await start(dut, memory=memory)
    outstanding = env.params["OUTSTANDING"]
    layout.device(1, s1_levels=4)
    pages = [0x0200_0000 + index * PAGE for index in range(4)]
    for page in pages:
        layout.map(1, page)
    for page in pages:
        await access(env, False, 1, page)

    # Upstream ready must drop while the queues are full, and forwarding stays under OUTSTANDING
    samples = {"aw_low": 0, "ar_low": 0, "most": {True: 0, False: 0}}
    model_txns = env.model

    def watch(cycle, fire):
        if int(dut.s_axi_awvalid.value) and not int(dut.s_axi_awready.value):
            samples["aw_low"] += 1
        if int(dut.s_axi_arvalid.value) and not int(dut.s_axi_arready.value):
            samples["ar_low"] += 1

        # The count only grows at a downstream address handshake
        for write, bit in ((True, DN_AW), (False, DN_AR)):
            if not fire & bit:
                continue
            queue = model_txns.writes if write else model_txns.reads
            live = sum(1 for txn in queue[-4 * outstanding - 40:]
                       if txn.state == mm.LEFT_FORWARDED and not txn.responded)
            samples["most"][write] = max(samples["most"][write], live)

    env.watchers.append(watch)
    traffic = Traffic(env, [(1, page) for page in pages], ids=16, gap=(0, 0))
    await traffic.run(min(6 * outstanding + 40, 400))
    await traffic.wait()

    # Terminated transactions fill the local response path while RREADY and BREADY are held
    env.up.hold(b=True, r=True)
    faulting = [env.read(0x0300_0000, 3, axi_id=index % 4, device=1) for index in range(12)]
    faulting += [env.write(0x0300_0000, 1, axi_id=index % 4, device=1) for index in range(12)]
    await env.wait_cycles(300)
    env.up.hold(b=False, r=False)
    for pending in faulting:
        await pending.wait()
        require(pending.resp == RESP_SLVERR, "access to an unmapped page forwarded")
    env.watchers.remove(watch)
    require(samples["aw_low"] > 0 and samples["ar_low"] > 0,
            f"upstream ready never dropped with the queues full ({samples})")
    for write in (True, False):
        require(samples["most"][write] <= outstanding,
                f"{samples['most'][write]} forwarded {'writes' if write else 'reads'} unanswered, limit {outstanding}")
    await env.regs.clear_containment()
    await env.finish()


# ============================================================================
# Walk-port errors under traffic
# ============================================================================

@cocotb.test()
async def test_walk_errors_under_traffic(dut):
    busy = {"aw": 0.2, "w": 0.2, "b": 0.2, "ar": 0.2, "r": 0.2}
    env, layout = await start(dut, memory=MemoryConfig(read_latency=(5, 40), write_latency=(5, 40), busy=busy),
                              table=TableConfig(latency=(4, 40), arready_busy=0.3, r_busy=0.3))
    rng = env.rng
    pages = []
    lines = []
    for device in (1, 2, 3, 4):
        stage1, stage2 = layout.device(device, s1_levels=4 if device % 2 else None, s2_levels=4 if device > 1 else None)
        lines.append(env.builder.context_address(device))
        for index in range(3):
            page = 0x0400_0000 + index * 0x20_0000
            layout.map(device, page)
            pages.append((device, page))
            table = stage1 or stage2
            lines.append(table.entry_pa(page, 3))
            lines.append(table.entry_pa(page, 2))
    traffic = Traffic(env, pages, gap=(0, 4))
    task = cocotb.start_soon(traffic.run(240))

    # Each error stays long enough for walks to meet it, and few enough change while one
    # transaction waits that the model can follow every version of the tables
    for _ in range(12):
        await env.wait_cycles(rng.randrange(40, 120))
        line = rng.choice(lines)
        env.tables.set_error(line, rng.choice((RESP_SLVERR, RESP_DECERR)))
        if rng.random() < 0.5:
            await env.regs.invalidate(rng.choice((mm.INV_ALL, mm.INV_SYNC)))
        await env.wait_cycles(rng.randrange(40, 120))
        env.tables.clear_error(line)
        await env.regs.clear_containment()
        await env.regs.drain_records()
    await task
    await traffic.wait()
    await env.regs.clear_containment()
    await env.finish()


# ============================================================================
# Reset
# ============================================================================

@cocotb.test()
async def test_reset_under_traffic(dut):
    env, layout = await start(dut, table=TableConfig(latency=(4, 40)))
    pages = []
    for device in (1, 2):
        layout.device(device, s1_levels=4, s2_levels=4 if device == 2 else None)
        for index in range(4):
            page = 0x0500_0000 + index * PAGE
            layout.map(device, page)
            pages.append((device, page))
    for round_index in range(3):
        traffic = Traffic(env, pages, gap=(0, 1))
        task = cocotb.start_soon(traffic.run(60))
        await env.wait_cycles(env.rng.randrange(40, 160))
        await env.apb.wait()
        traffic.running = False
        await env.reset()
        await task

        # Registers are back at reset values, so the test programs them again
        await env.wait_cycles(2)
        require(await env.regs.read("CTRL") == 0, "CTRL not reset")
        require(await env.regs.read("CONT_STATUS") == 0, "containment not reset")
        require(await env.regs.fault_count() == 0, "fault queue not reset")
        await env.regs.set_dct(env.builder.dct_base, LIMIT)
        await env.regs.enable()
        traffic = Traffic(env, pages, gap=(0, 2))
        await traffic.run(40)
        await traffic.wait()
        require(all(pending.resp == RESP_OKAY for pending in traffic.pendings), "access after reset faulted")
    await env.finish()


@cocotb.test()
async def test_reset_with_local_responses(dut):
    env, layout = await start(dut, table=TableConfig(latency=(4, 40)))
    env.backpressure(b_busy=0.5, r_busy=0.5)
    mapped = []
    for device in (1, 2):
        layout.device(device, s1_levels=4, s2_levels=4 if device == 2 else None)
        for index in range(4):
            page = 0x0500_0000 + index * PAGE
            layout.map(device, page)
            mapped.append((device, page))

    # Device 3 has a stage-1 root and no mapping, so every transaction of it is terminated
    layout.device(3, s1_levels=3)
    unmapped = [(3, 0x0700_0000 + index * PAGE) for index in range(2)]

    for round_index in range(4):
        forwarded = Traffic(env, mapped, ids=4, gap=(0, 2))
        terminated = Traffic(env, unmapped, ids=4, gap=(2, 8))
        tasks = [cocotb.start_soon(forwarded.run(60)), cocotb.start_soon(terminated.run(20))]
        await env.wait_cycles(env.rng.randrange(40, 160))
        await env.apb.wait()
        forwarded.running = False
        terminated.running = False
        await env.reset()
        for task in tasks:
            await task

        await env.wait_cycles(2)
        await env.regs.set_dct(env.builder.dct_base, LIMIT)
        await env.regs.enable()
        forwarded = Traffic(env, mapped, ids=4, gap=(0, 2))
        terminated = Traffic(env, unmapped, ids=4, gap=(1, 6))
        tasks = [cocotb.start_soon(forwarded.run(50)), cocotb.start_soon(terminated.run(15))]
        for task in tasks:
            await task
        await forwarded.wait()
        await terminated.wait()
        require(forwarded.pendings and terminated.pendings, f"round {round_index}: no traffic after reset")
        require(all(pending.resp == RESP_OKAY for pending in forwarded.pendings),
                f"round {round_index}: an access to a mapped page failed after reset")
        require(all(pending.resp == RESP_SLVERR for pending in terminated.pendings),
                f"round {round_index}: an access to an unmapped page was not terminated after reset")
    await env.finish()


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED, upstream="pins")
    await env.start(enable=False)
    fired = {"aw": None, "w": None, "ar": None, "apb": None}

    def watch(cycle, fire):
        for name, bit in (("aw", UP_AW), ("w", UP_W), ("ar", UP_AR)):
            if fire & bit and fired[name] is None:
                fired[name] = cycle
                getattr(dut, f"s_axi_{name}valid").value = 0
        if fire & APB and fired["apb"] is None:
            fired["apb"] = cycle
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0

    env.watchers.append(watch)
    for round_index in range(2):
        for name in fired:
            fired[name] = None
        dut.rst_n.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)

        # The transfer is presented in the first cycle with reset released
        dut.s_axi_awid.value = 3
        dut.s_axi_awaddr.value = 0x1000
        dut.s_axi_awlen.value = 0
        dut.s_axi_awsize.value = 6
        dut.s_axi_awburst.value = 1
        for name in ("awlock", "awcache", "awprot", "awqos", "awregion"):
            getattr(dut, f"s_axi_{name}").value = 0
        dut.s_axi_awuser.value = 5
        dut.s_axi_wdata.value = 0x1234
        dut.s_axi_wstrb.value = (1 << 64) - 1
        dut.s_axi_wlast.value = 1
        dut.s_axi_arid.value = 4
        dut.s_axi_araddr.value = 0x2000
        dut.s_axi_arlen.value = 0
        dut.s_axi_arsize.value = 6
        dut.s_axi_arburst.value = 1
        for name in ("arlock", "arcache", "arprot", "arqos", "arregion"):
            getattr(dut, f"s_axi_{name}").value = 0
        dut.s_axi_aruser.value = 5
        dut.s_axi_awvalid.value = 1
        dut.s_axi_wvalid.value = 1
        dut.s_axi_arvalid.value = 1

        # An APB read of ID, its setup phase in the same first cycle
        dut.apb_paddr.value = mm.REG_ID
        dut.apb_pwrite.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.rst_n.value = 1
        released = env.cycle
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1

        # AWREADY, ARREADY and PREADY rise no later than the fourth rising edge with reset high.
        # WREADY also waits for its write to leave the AW queue, so only its acceptance is checked.
        await env.until(lambda: all(value is not None for value in fired.values()), 40, "first transfers")
        for name in ("aw", "ar"):
            require(fired[name] - released <= 5,
                    f"{name.upper()} accepted {fired[name] - released} edges after reset, limit 5")
        require(fired["apb"] - released <= 5, f"APB access from the first cycle completed "
                f"{fired['apb'] - released} edges after reset, limit 5")
        await env.until(lambda: env.counts["b"] >= round_index + 1 and env.counts["r"] >= round_index + 1, 400,
                        "responses after reset")

        # With translation off after reset the write faults as disabled. The read faults too, or
        # is contained by the write when both were accepted in one cycle.
        records = await env.regs.drain_records()
        kinds = sorted((record.write, record.cause) for record in records)
        require(kinds in ([(1, mm.CAUSE_DISABLED)], [(0, mm.CAUSE_DISABLED), (1, mm.CAUSE_DISABLED)]),
                f"records after reset {records}")
        status = await env.regs.read("CONT_STATUS")
        require(status == 1, f"CONT_STATUS 0x{status:x}, the disabled write contains device 5")
    await env.finish()


# ============================================================================
# Walk sharing and ordering
# ============================================================================

@cocotb.test()
async def test_two_misses_same_page(dut):
    env, layout = await start(dut, table=TableConfig(latency=(30, 30)))
    layout.device(1, s1_levels=4, s2_levels=4)
    layout.device(2, s1_levels=3)
    page = 0x0600_0000

    # Two misses of one page, in one cycle or a few apart, on both channels and on one. Each gets
    # the outcome of its own walk, so a write behind a read of a read-only page faults on its own.
    kinds = [(False, True), (True, False), (False, False), (True, True)]
    leaves = [dict(), dict(s1=dict(w=0, d=0)), dict(s1=dict(d=0)), None]
    index = 0
    for device in (1, 2):
        for fields in leaves:
            for first, second in kinds:
                for gap in (0, 2, 6):
                    iova = page + index * 0x20_0000
                    index += 1
                    if fields is not None:
                        layout.map(device, iova, **fields)
                    pendings = []
                    expected = []
                    for number, write in enumerate((first, second)):
                        address = iova + 0x40 * (number + 1)
                        outcome, _ = expect(env, device, address, write)
                        expected.append(RESP_OKAY if outcome.action == mm.FORWARD else RESP_SLVERR)

                    # A faulting write contains the device, so the other transaction's response is
                    # left to the checker, which knows the acceptance edges
                    if any(write and resp == RESP_SLVERR for write, resp in zip((first, second), expected)):
                        expected = [resp if write else None for write, resp in zip((first, second), expected)]
                    for number, write in enumerate((first, second)):
                        address = iova + 0x40 * (number + 1)
                        issue = env.write if write else env.read
                        pendings.append(issue(address, axi_id=number + 1, device=device))
                        if gap:
                            await env.wait_cycles(gap)
                    for pending, resp in zip(pendings, expected):
                        await pending.wait()
                        require(resp is None or pending.resp == resp,
                                f"dev {device} 0x{iova:x}: response {pending.resp}, its own walk gives {resp}")
                    await env.regs.drain_records()
                    await env.regs.clear_containment()
    await env.finish()


@cocotb.test()
async def test_read_behind_strict_write(dut):
    env, layout = await start(dut, table=TableConfig(latency=(60, 60)))
    layout.device(1, s1_levels=4)
    layout.device(2, s1_levels=4)
    hot = 0x0700_0000
    layout.map(2, hot)
    await access(env, False, 2, hot)
    for relaxed in (0, 1, 0, 1):
        cold = 0x0800_0000 + env.rng.randrange(1, 1 << 20) * PAGE
        layout.map(1, cold)

        # The hot page is read again first, so its IOTLB entry is there whatever fills came before
        await access(env, False, 2, hot)
        before_aw = len(env.board.down_log["aw"])
        before_ar = len(env.board.down_log["ar"])
        before_walk = len(env.walk.log)
        write = env.write(cold, axi_id=1, device=1, relaxed=relaxed)
        read = env.read(hot, axi_id=2, device=2)
        await write.wait()
        await read.wait()
        aw_cycle = env.board.down_log["aw"][before_aw][0]
        ar_cycle = env.board.down_log["ar"][before_ar][0]
        walk_reads = env.walk.log[before_walk:]
        if relaxed:
            # A relaxed write holds the read only until its walk has given its translation
            require(walk_reads, "the relaxed write to a cold page made no walk read")
            walk_end = walk_reads[-1][0] + 60
            require(ar_cycle >= walk_end, f"read forwarded at {ar_cycle} before the older relaxed write's "
                    f"translation was known at {walk_end}")
            require(ar_cycle <= aw_cycle + 2, f"read held at {ar_cycle} behind the relaxed write forwarded "
                    f"at {aw_cycle}")
        else:
            require(ar_cycle > aw_cycle, f"read forwarded at {ar_cycle} ahead of the older strict write at {aw_cycle}")
    await env.finish()
