# ============================================================================
# tb_iommu_invalidate.py : invalidation commands and their completion
# ============================================================================

import cocotb

import mmu_model as mm
from iommu_env import MmuEnv
from layout import PAGE, Layout, access, expect, require
from memory import DN_AR, RESP_OKAY, MemoryConfig, TableConfig
from mmu_tables import Context, SIZE_2M, SIZE_4K

LIMIT = 64
FAST_MEMORY = MemoryConfig(read_latency=(30, 60), write_latency=(30, 60))
FAST_TABLES = TableConfig(latency=(8, 24))


async def start(dut, offset=0, **kwargs):
    kwargs.setdefault("memory", FAST_MEMORY)
    kwargs.setdefault("table", FAST_TABLES)
    env = MmuEnv(dut, seed=cocotb.RANDOM_SEED + offset, **kwargs)
    await env.start(limit=LIMIT)
    return env, Layout(env)


async def read_page(env, device, iova, axi_id=0):
    """One read; returns (walk-port reads it caused, downstream address)."""
    before = env.walk.reads
    down = len(env.board.down_log["ar"])
    resp = await access(env, False, device, iova, axi_id=axi_id)
    require(resp == RESP_OKAY, f"read dev {device} 0x{iova:x} answered {resp}")
    log = env.board.down_log["ar"]
    require(len(log) == down + 1, f"read dev {device} 0x{iova:x} was not forwarded once")
    return env.walk.reads - before, log[-1][1]["addr"]


async def uses_new_tables(env, device, iova):
    """The access after completion goes where the tables now say."""
    outcome, _ = expect(env, device, iova)
    require(outcome.action == mm.FORWARD, f"setup: model predicts {mm.describe(outcome)}")
    walks, address = await read_page(env, device, iova)
    require(address == outcome.pa, f"dev {device} 0x{iova:x} went to 0x{address:x} after the command, "
            f"the tables say 0x{outcome.pa:x}")
    require(walks > 0, f"dev {device} 0x{iova:x} hit a cache entry that the command removes")


class Background:
    """Reads of pages that a command does not touch, running while it is busy."""

    def __init__(self, env, pages):
        self.env = env
        self.pages = pages
        self.pendings = []
        self.running = True
        self.window = None
        self.forwarded_in_window = 0
        env.watchers.append(self.watch)

    def watch(self, cycle, fire):
        if self.window is not None and fire & DN_AR:
            self.forwarded_in_window += 1

    async def run(self):
        env = self.env
        while self.running:
            device, iova = env.rng.choice(self.pages)
            self.pendings.append(env.read(iova + env.rng.randrange(0, PAGE, 64), axi_id=8 + device, device=device))
            await env.wait_cycles(env.rng.randrange(1, 4))

    async def command(self, kind, **operands):
        """Run one command with traffic flowing; forwarding must go on while it is busy."""
        env = self.env
        task = cocotb.start_soon(self.run())
        await env.wait_cycles(20)
        self.window = env.cycle
        self.forwarded_in_window = 0
        await env.regs.invalidate(kind, **operands)
        busy_cycles = env.cycle - self.window
        self.window = None
        self.running = False
        await task
        for pending in self.pendings:
            await pending.wait()
            require(pending.resp == RESP_OKAY, "background read faulted")
        require(self.forwarded_in_window > 0,
                f"no background read forwarded in the {busy_cycles} cycles the command took")
        self.running = True
        self.pendings = []


async def warm(env, pages):
    for device, iova in pages:
        await read_page(env, device, iova)


# ============================================================================
# One test per command
# ============================================================================

@cocotb.test()
async def test_inv_all(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4)
    stage1, stage2 = layout.device(2, s1_levels=4, s2_levels=4)
    pages = [(1, 0x1000_0000), (1, 0x1000_1000), (2, 0x2000_0000), (2, 0x2000_1000)]
    for device, iova in pages:
        layout.map(device, iova)
    layout.device(3, s1_levels=3)
    layout.map(3, 0x2100_0000)
    await warm(env, pages)
    background = Background(env, [(3, 0x2100_0000)])

    # New stage-1 leaf for device 1, new stage-2 leaf for device 2
    layout.devices[1][0].set_pte(0x1000_0000, 3, ppn=layout.pa() >> 12)
    ipa = stage1.read_pte(0x2000_1000, 3).address
    stage2.set_pte(ipa, 3, ppn=layout.pa() >> 12)
    await background.command(mm.INV_ALL)
    for device, iova in pages:
        await uses_new_tables(env, device, iova)
    await env.finish()


@cocotb.test()
async def test_inv_vmid(dut):
    env, layout = await start(dut)
    _, shared = layout.device(1, s2_levels=4, vmid=5)
    layout.device(2, s1_levels=3, s2=shared, vmid=5)
    layout.device(3, s2_levels=4, vmid=6)
    pages = [(1, 0x3000_0000), (2, 0x3100_0000), (3, 0x3000_0000)]
    for device, iova in pages:
        layout.map(device, iova)
    await warm(env, pages)
    background = Background(env, [(3, 0x3000_0000)])

    shared.set_pte(0x3000_0000, 3, ppn=layout.pa() >> 12)
    await background.command(mm.INV_VMID, vmid=5)
    await uses_new_tables(env, 1, 0x3000_0000)
    await uses_new_tables(env, 2, 0x3100_0000)
    await env.finish()


@cocotb.test()
async def test_inv_device(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4)
    layout.device(2, s1_levels=4)
    pages = [(1, 0x4000_0000), (2, 0x4000_0000)]
    for device, iova in pages:
        layout.map(device, iova)
    await warm(env, pages)
    background = Background(env, [(2, 0x4000_0000)])

    # Device 1 moves to a new stage-1 table with another mapping
    builder = env.builder
    replacement = builder.stage1(4)
    replacement.map(0x4000_0000, layout.pa(), SIZE_4K)
    old = builder.read_context(1)
    builder.write_context(1, Context(v=1, s1_mode=old.s1_mode, vmid=old.vmid, s1_root=replacement.root))
    await background.command(mm.INV_DEVICE, device=1)
    await uses_new_tables(env, 1, 0x4000_0000)
    await env.finish()


@cocotb.test()
async def test_inv_device_iova(dut):
    env, layout = await start(dut)
    stage1, _ = layout.device(1, s1_levels=4)
    layout.device(2, s1_levels=4)
    small_page = 0x5000_0000
    big_page = 0x5040_0000
    layout.map(1, small_page)
    layout.map(1, small_page + PAGE)
    layout.map(1, big_page, s1_size=SIZE_2M)
    layout.map(2, small_page)
    pages = [(1, small_page), (1, small_page + PAGE), (1, big_page + 0x1_2340), (2, small_page)]
    await warm(env, pages)
    background = Background(env, [(1, small_page + PAGE), (2, small_page)])

    stage1.set_pte(small_page, 3, ppn=layout.pa() >> 12)
    await background.command(mm.INV_DEVICE_IOVA, device=1, addr=small_page + 0x40)
    await uses_new_tables(env, 1, small_page)

    # An IOVA inside a 2 MiB entry removes the whole entry
    stage1.set_pte(big_page, 2, ppn=layout.pa(SIZE_2M) >> 12)
    await background.command(mm.INV_DEVICE_IOVA, device=1, addr=big_page + 0x1F_F000)
    await uses_new_tables(env, 1, big_page + 0x1_2340)
    await env.finish()


@cocotb.test()
async def test_inv_vmid_ipa(dut):
    env, layout = await start(dut)
    stage1, stage2 = layout.device(1, s1_levels=4, s2_levels=4, vmid=7)
    layout.device(2, s2_levels=4, vmid=8)
    pages = [(1, 0x6000_0000), (1, 0x6000_1000), (2, 0x6000_0000)]
    for device, iova in pages:
        layout.map(device, iova)
    await warm(env, pages)
    background = Background(env, [(2, 0x6000_0000)])

    ipa = stage1.read_pte(0x6000_0000, 3).address
    stage2.set_pte(ipa, 3, ppn=layout.pa() >> 12)
    await background.command(mm.INV_VMID_IPA, vmid=7, addr=ipa + 0x80)
    await uses_new_tables(env, 1, 0x6000_0000)

    # Every IOTLB entry of the VMID goes, so the other page walks again too
    await uses_new_tables(env, 1, 0x6000_1000)
    await env.finish()


# ============================================================================
# Completion, sync and rejected commands
# ============================================================================

async def busy_for(env, cycles):
    """INV_STATUS.BUSY stays set for at least `cycles` cycles."""
    begin = env.cycle
    while env.cycle - begin < cycles:
        status = await env.regs.read("INV_STATUS")
        require(status & mm.INV_BUSY, f"command completed at cycle {env.cycle} while a response it waits for was held")


@cocotb.test()
async def test_inv_sync_drains(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4)
    page = 0x7000_0000
    for index in range(4):
        layout.map(1, page + index * PAGE)
    await warm(env, [(1, page + index * PAGE) for index in range(4)])

    # Responses held downstream keep a sync busy
    env.down.held["r"] = True
    env.down.held["b"] = True
    pendings = [env.read(page + index * PAGE, 3, axi_id=index, device=1) for index in range(4)]
    pendings += [env.write(page + index * PAGE, 1, axi_id=index, device=1) for index in range(4)]
    await env.until(lambda: env.counts["dn_ar"] >= 8 and env.counts["dn_aw"] >= 4, 2000, "forwarding")
    await env.regs.write("INV_CMD", mm.INV_SYNC)
    await busy_for(env, 150)
    env.down.held["b"] = False
    await busy_for(env, 100)

    # A response in the upstream output register is not yet delivered
    env.up.hold(r=True)
    env.down.held["r"] = False
    await env.until(lambda: env.counts["dn_r"] >= 5, 2000, "downstream read data")
    await busy_for(env, 50)
    env.up.hold(r=False)
    for pending in pendings:
        await pending.wait()
    begin = env.cycle
    while (await env.regs.read("INV_STATUS")) & mm.INV_BUSY:
        require(env.cycle - begin < 500, "sync did not complete after every response was delivered")
    require((await env.regs.read("INV_STATUS")) & mm.INV_DONE, "DONE not set at completion")
    await env.regs.write("INV_STATUS", mm.INV_DONE)
    require(await env.regs.read("INV_STATUS") == 0, "DONE not cleared by writing one")
    await env.finish()


@cocotb.test()
async def test_inv_busy_rejects(dut):
    env, layout = await start(dut)
    layout.device(1, s1_levels=4)
    page = 0x7100_0000
    layout.map(1, page)
    await read_page(env, 1, page)

    env.down.held["r"] = True
    pending = env.read(page, axi_id=3, device=1)
    await env.until(lambda: env.counts["dn_ar"] >= 2, 2000, "forwarding")
    await env.regs.write("INV_CMD", mm.INV_SYNC)
    require(await env.regs.read("INV_STATUS") & mm.INV_BUSY, "sync not busy with a read held")
    await env.regs.write("INV_CMD", mm.INV_ALL, error=True)
    await env.regs.write("INV_CMD", mm.INV_SYNC, error=True)
    env.down.held["r"] = False
    await pending.wait()
    begin = env.cycle
    while (await env.regs.read("INV_STATUS")) & mm.INV_BUSY:
        require(env.cycle - begin < 500, "sync did not complete")

    # The rejected ALL never ran, so the IOTLB entry still hits
    await env.regs.write("INV_STATUS", mm.INV_DONE)
    walks, _ = await read_page(env, 1, page)
    require(walks == 0, "a command rejected with PSLVERR removed an IOTLB entry")
    await env.finish()


@cocotb.test()
async def test_inv_reserved_command(dut):
    env, layout = await start(dut, offset=1)
    layout.device(1, s1_levels=4)
    page = 0x7200_0000
    layout.map(1, page)
    await read_page(env, 1, page)
    for command in (0, 7):
        await env.regs.write("INV_CMD", command, error=True)
        require(await env.regs.read("INV_STATUS") == 0, f"reserved command {command} started")
    walks, _ = await read_page(env, 1, page)
    require(walks == 0, "a reserved command removed an IOTLB entry")

    # Interrupt on completion, with its enable
    await env.regs.enable(inv_irq=True)
    await env.regs.invalidate(mm.INV_SYNC)
    await env.regs.write("INV_CMD", mm.INV_SYNC)
    begin = env.cycle
    while (await env.regs.read("INV_STATUS")) & mm.INV_BUSY:
        require(env.cycle - begin < 500, "sync did not complete")
    await env.wait_cycles(3)
    require(int(dut.irq.value) == 1, "no interrupt on invalidation completion")
    await env.regs.write("INV_STATUS", mm.INV_DONE)
    await env.wait_cycles(3)
    require(int(dut.irq.value) == 0, "interrupt still high after DONE was cleared")
    await env.finish()
