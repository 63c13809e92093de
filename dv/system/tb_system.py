# ============================================================================
# tb_system.py : system tests of the IOMMU in front of the bridge
# ============================================================================

import os
from pathlib import Path

import cocotb

import mmu_model as mm
from home import HomeConfig
from memory import TableConfig
from mmu_tables import SIZE_2M, SIZE_4K
from refmodel import (BURST_FIXED, BURST_INCR, BURST_WRAP, LINE_BYTES, RESP_OKAY, RESP_SLVERR,
                      beat_addresses, beat_lanes, burst_rejected, lane_mask, mask_bits)
from system_env import PROT_UNPRIVILEGED, SystemEnv

PAGE = 0x1000
PROT_PRIVILEGED = PROT_UNPRIVILEGED | 1

# Address plan. IOVAs of three-level stage-1 devices stay below 2^39.
NIC_IOVA = 0x0000_4000_0000_0000
DISK_IOVA = 0x0000_0010_0000_0000
ACCEL_IOVA = 0x0000_0030_0000_0000
GUEST_IOVA = 0x0000_0050_0000_0000
IPA_BASE = 0x0000_0010_0000_0000
PA_BASE = 0x0000_0001_0000_0000
DCT_LIMIT = 16

# Devices
NIC = 1
DISK = 2
ACCEL = 3
GUEST = 4

# Flag words carry this marker above the round number
FLAG_MARKER = 0xF1A6_0000_0000_0000
FLAG_BYTES = 8
FLAG_OFFSET = 0x18

HOME_FUNCTIONAL = dict(grant_latency=(10, 90), read_latency=(10, 60), comp_latency=(10, 40), retry_rate=0.05)


# ============================================================================
# Devices and mappings
# ============================================================================

class Device:
    """One device context and its tables. Data IPAs come from one counter
    per environment, so that the IPAs of one VMID never clash."""

    def __init__(self, env, number, s1_levels=4, stage2=None, vmid=0):
        builder = env.builder
        self.env = env
        self.number = number
        self.stage2 = stage2
        self.stage1 = builder.stage1(s1_levels, stage2=stage2) if s1_levels else None
        builder.device(number, stage1=self.stage1, stage2=stage2, vmid=vmid)

    def next_ipa(self):
        env = self.env
        env.data_ipas = getattr(env, "data_ipas", 0) + 1
        return IPA_BASE + env.data_ipas * PAGE

    def map(self, iova, pa, s1=None, s2=None):
        """Map one 4 KiB IOVA page to `pa`, with leaf fields of either stage
        given; returns the IPA of the page."""
        s1 = {"r": 1, "w": 1, "u": 1, "a": 1, "d": 1, **(s1 or {})}
        s2 = {"r": 1, "w": 1, "a": 1, "d": 1, **(s2 or {})}
        if self.stage1 and self.stage2:
            ipa = self.next_ipa()
            self.stage2.map(ipa, pa, SIZE_4K, **s2)
            self.stage1.map(iova, ipa, SIZE_4K, **s1)
            return ipa
        if self.stage1:
            self.stage1.map(iova, pa, SIZE_4K, **s1)
            return pa
        self.stage2.map(iova, pa, SIZE_4K, **s2)
        return iova

    def alias(self, iova, ipa):
        """A second stage-1 page onto an IPA that stage 2 already maps."""
        self.stage1.map(iova, ipa, SIZE_4K, r=1, w=1, u=1, a=1, d=1)


def expect_forward(env, device, iova, pa, write=True):
    """The reference model must translate `iova` to `pa` on today's tables."""
    outcome, _ = env.model.translate_uncached(device, iova, write=write, priv=False)
    if outcome.action != mm.FORWARD or outcome.pa != pa:
        raise AssertionError(f"test tables: device {device} IOVA 0x{iova:x} gives "
                             f"{mm.describe(outcome)}, the test meant 0x{pa:x}")


def burst_beats(rng, addr, length, size, burst, strobes="full"):
    """Random beats of one burst, strobes inside each beat's lanes."""
    beats = []
    for beat_addr in beat_addresses(addr, length, size, burst):
        lanes = lane_mask(*beat_lanes(beat_addr, size))
        if strobes == "full":
            strb = lanes
        elif strobes == "random":
            strb = rng.getrandbits(LINE_BYTES) & lanes
        else:
            strb = lanes if rng.random() < 0.3 else 0
        beats.append((rng.getrandbits(8 * LINE_BYTES), strb))
    return beats


def apply_beats(images, pa, length, size, burst, beats, initial):
    """Fold the beats of one write at `pa` into line images ({line: image})."""
    for beat_addr, (data, strb) in zip(beat_addresses(pa, length, size, burst), beats):
        line = beat_addr // LINE_BYTES
        image = images[line] if line in images else initial(line)
        bits = mask_bits(strb)
        images[line] = (image & ~bits) | (data & bits)


def check_responses(pending, expected, what):
    for index, item in enumerate(pending):
        if item.resp != expected:
            raise AssertionError(f"{what} {index}: response {item.resp}, expected {expected}")


def outcome_counts(env):
    """Settled outcomes of every transaction the IOMMU model has seen."""
    counts = {mm.FORWARD: 0, mm.FAULT: 0, mm.CONTAINED: 0}
    for txn in env.model.writes + env.model.reads:
        if txn.state == mm.LEFT_FORWARDED:
            counts[mm.FORWARD] += 1
        elif isinstance(txn.outcome, mm.Outcome):
            counts[txn.outcome.action] += 1
    return counts


# ============================================================================
# Flag and data
# ============================================================================

class FlagWatch:
    """Watches a flag protocol at the home. Each round writes buffer lines
    and then a strict flag word holding the round number. Whenever the flag
    line changes at the home, and whenever a phantom agent reads a new flag
    value, every buffer line of that round must hold data of that round or a
    later one."""

    def __init__(self, env, flag_pa):
        self.env = env
        self.flag_line = flag_pa // LINE_BYTES
        self.images = {}
        self.rounds = {}
        self.versions = 1
        self.seen_at_home = []
        self.seen_by_agent = []
        self.stopped = False
        if self.round_of(env.home.history.initial(self.flag_line)):
            raise AssertionError("test data: the flag line's initial image already holds a flag word")
        env.watchers.append(self._at_home)

    @staticmethod
    def round_of(image):
        value = (image >> (8 * FLAG_OFFSET)) & ((1 << (8 * FLAG_BYTES)) - 1)
        return value & 0xFFFF if value & ~0xFFFF == FLAG_MARKER else 0

    @staticmethod
    def beat(number, rng):
        """The flag write's one beat: FLAG_BYTES at FLAG_OFFSET."""
        data = rng.getrandbits(8 * LINE_BYTES) & ~(((1 << (8 * FLAG_BYTES)) - 1) << (8 * FLAG_OFFSET))
        data |= (FLAG_MARKER | number) << (8 * FLAG_OFFSET)
        return data, ((1 << FLAG_BYTES) - 1) << FLAG_OFFSET

    def add_round(self, number, lines):
        """Buffer `lines` ({line: image}) written in round `number`."""
        self.rounds[number] = dict(lines)
        for line, image in lines.items():
            self.images.setdefault(line, []).append((number, image))

    def _check_round(self, number, image_of, who):
        for line in self.rounds.get(number, {}):
            image = image_of(line)
            if not any(later >= number and data == image for later, data in self.images[line]):
                raise AssertionError(f"{who} saw flag {number} while buffer line 0x{line:x} "
                                     f"held data older than round {number}")

    def _at_home(self, cycle):
        history = self.env.home.history
        versions = len(history.versions(self.flag_line))
        if versions == self.versions:
            return
        self.versions = versions
        number = self.round_of(history.memory(self.flag_line))
        if number:
            self.seen_at_home.append(number)
            self._check_round(number, history.memory, f"home at cycle {cycle}")

    async def consumer(self, agent=1, gap=(4, 24)):
        """A phantom agent that polls the flag, then reads the buffer it guards."""
        env = self.env
        home = env.home
        seen = 0
        while not self.stopped:
            read = home.phantom_read(self.flag_line, agent)
            await env.until(lambda: read.cycle is not None, 5_000, "phantom read of the flag")
            number = self.round_of(read.image)
            if number < seen:
                raise AssertionError(f"phantom agent saw flag {number} after flag {seen}")
            if number > seen:
                seen = number
                self.seen_by_agent.append(number)
                reads = {line: home.phantom_read(line, agent) for line in self.rounds[number]}
                await env.until(lambda: all(item.cycle is not None for item in reads.values()), 5_000,
                                "phantom reads of the buffer")
                self._check_round(number, lambda line: reads[line].image, f"phantom agent {agent}")
            await env.wait_cycles(env.rng.randint(*gap))


async def flag_setup(env, buffer_pages, bad_page=False):
    """A nested NIC with buffer pages and a flag page, and optionally one
    buffer page whose stage-2 leaf forbids writes, and a disk on pages of its own."""
    nic = Device(env, NIC, 4, env.builder.stage2(4), vmid=1)
    disk = Device(env, DISK, 3)
    layout = {"nic": nic, "buffer": [], "disk": []}

    # Buffer pages are scattered over the physical space
    for index in range(buffer_pages):
        iova = NIC_IOVA + index * PAGE
        pa = PA_BASE + (index * 37 % 64) * PAGE
        nic.map(iova, pa)
        layout["buffer"].append((iova, pa))
    flag_iova = NIC_IOVA + 0x40 * PAGE
    flag_pa = PA_BASE + 0x83 * PAGE
    nic.map(flag_iova, flag_pa)
    layout["flag"] = (flag_iova + 0x40, flag_pa + 0x40)
    if bad_page:
        iova = NIC_IOVA + 0x20 * PAGE
        pa = PA_BASE + 0x90 * PAGE
        layout["bad"] = (iova, pa, nic.map(iova, pa, s2={"w": 0}))
    for index in range(2):
        iova = DISK_IOVA + index * PAGE
        pa = PA_BASE + (0xA0 + index) * PAGE
        disk.map(iova, pa)
        layout["disk"].append((iova, pa))

    await env.regs.setup(env.builder.dct_base, DCT_LIMIT)
    for iova, pa in layout["buffer"] + [(flag_iova, flag_pa)]:
        expect_forward(env, NIC, iova, pa)
    for iova, pa in layout["disk"]:
        expect_forward(env, DISK, iova, pa)
    return layout


def write_round(env, watch, layout, number, pages, buffer_id=1, flag_id=2):
    """One round: a 4-line and a 2-line strict buffer write, then the strict flag."""
    rng = env.rng
    pending = []
    lines = {}
    for (iova, pa), count in zip(pages, (4, 2)):
        start = rng.randrange(0, 64 - count) * LINE_BYTES
        beats = env.full_lines(count)
        pending.append(env.write(iova + start, beats, axi_id=buffer_id, device=NIC))
        for index, (data, _) in enumerate(beats):
            lines[(pa + start) // LINE_BYTES + index] = data
    watch.add_round(number, lines)
    flag = env.write(layout["flag"][0], [watch.beat(number, rng)], axi_id=flag_id, device=NIC)
    return pending, flag


@cocotb.test()
async def test_flag_after_data(dut):
    env = SystemEnv(dut, seed=cocotb.RANDOM_SEED, home=HomeConfig(**HOME_FUNCTIONAL))
    await env.start()

    # Buffer pages outnumber the reduced IOTLB, so some buffer writes walk
    # while the flag behind them hits
    layout = await flag_setup(env, buffer_pages=12)
    watch = FlagWatch(env, layout["flag"][1])
    consumer = cocotb.start_soon(watch.consumer())
    rounds = 16
    buffers = []
    flags = []
    pages = layout["buffer"]
    for number in range(1, rounds + 1):
        chosen = [pages[(2 * number) % len(pages)], pages[(2 * number + 1) % len(pages)]]
        pending, flag = write_round(env, watch, layout, number, chosen)
        buffers += pending
        flags.append(flag)
        await env.wait_cycles(env.rng.randint(0, 60))
    for item in buffers + flags:
        await item.wait()
    await env.wait_cycles(200)
    watch.stopped = True
    await consumer
    await env.finish()

    # Every write is forwarded by the model, and the final images are the stimulus
    check_responses(buffers, RESP_OKAY, "buffer write")
    check_responses(flags, RESP_OKAY, "flag write")
    counts = outcome_counts(env)
    if counts[mm.FAULT] or counts[mm.CONTAINED]:
        raise AssertionError(f"the model settled outcomes {counts}, every write must be forwarded")
    history = env.home.history
    if watch.round_of(history.memory(watch.flag_line)) != rounds:
        raise AssertionError(f"the flag at the home is not round {rounds}")
    for line, images in watch.images.items():
        if history.memory(line) != images[-1][1]:
            raise AssertionError(f"buffer line 0x{line:x} does not hold its last round's data")
    if len(watch.seen_by_agent) < 4:
        raise AssertionError(f"the phantom agent saw only {len(watch.seen_by_agent)} flag values")
    env.log.info("flags seen at the home %s, by the agent %s", watch.seen_at_home, watch.seen_by_agent)


@cocotb.test()
async def test_flag_contained_after_stage2_fault(dut):
    env = SystemEnv(dut, seed=cocotb.RANDOM_SEED, home=HomeConfig(**HOME_FUNCTIONAL))
    await env.start()
    layout = await flag_setup(env, buffer_pages=6, bad_page=True)
    flag_iova, flag_pa = layout["flag"]
    bad_iova, bad_pa, bad_ipa = layout["bad"]
    watch = FlagWatch(env, flag_pa)
    consumer = cocotb.start_soon(watch.consumer())
    fault, _ = env.model.translate_uncached(NIC, bad_iova, write=True, priv=False)
    if fault.action != mm.FAULT or fault.fault.stage != mm.STAGE_2:
        raise AssertionError(f"test tables: the bad page gives {mm.describe(fault)}, not a stage-2 fault")
    expect_forward(env, NIC, bad_iova, bad_pa, write=False)

    # Round 1 passes
    good = layout["buffer"]
    pending, flag = write_round(env, watch, layout, 1, good[0:2])
    for item in pending + [flag]:
        await item.wait()
    check_responses(pending + [flag], RESP_OKAY, "round 1 write")
    flag_versions = len(env.home.history.versions(watch.flag_line))

    # Round 2: the second buffer write faults at stage 2. Once the flag is
    # accepted, a read of the flag and another NIC write follow. The disk
    # runs beside it and must not be held.
    pending, flag = write_round(env, watch, layout, 2, [good[2], (bad_iova, bad_pa)])
    disk = [env.write(iova + 0x80, env.full_lines(2), axi_id=4, device=DISK) for iova, _ in layout["disk"]]
    await env.until(lambda: flag.accepted is not None, 2_000, "acceptance of the flag")
    flag_read = env.read(flag_iova, axi_id=3, device=NIC)
    late_write = env.write(good[3][0], env.full_lines(1), axi_id=1, device=NIC)
    disk.append(env.read(layout["disk"][0][0] + 0x80, length=1, axi_id=5, device=DISK))
    for item in pending + [flag, flag_read, late_write] + disk:
        await item.wait()
    records = await env.regs.drain_records()

    # Responses and the fault record against the IOMMU model
    counts = outcome_counts(env)
    if counts[mm.FAULT] != 1 or counts[mm.CONTAINED] != 3:
        raise AssertionError(f"the model settled outcomes {counts}, the test expects 1 fault and 3 contained")
    check_responses([pending[0]] + disk, RESP_OKAY, "older buffer write or disk transaction")
    check_responses([pending[1], flag, flag_read, late_write], RESP_SLVERR, "faulted or contained transaction")
    if any(data for data, _ in flag_read.data):
        raise AssertionError("the contained read of the flag returned data")
    bad_txn = next(txn for txn in env.model.writes if isinstance(txn.outcome, mm.Outcome)
                   and txn.outcome.action == mm.FAULT)
    exact, _ = env.model.translate_uncached(NIC, bad_txn.addr, write=True, priv=False)
    expected = env.model.record(bad_txn, exact)
    if records != [expected]:
        raise AssertionError(f"fault records {records}, the model gives {expected}")

    # The flag never reached the bridge, so never the home
    if len(env.home.history.versions(watch.flag_line)) != flag_versions:
        raise AssertionError("the contained flag was committed at the home")
    flag_writes = [fields for _, fields in env.link_log["aw"]
                   if fields["addr"] // LINE_BYTES == flag_pa // LINE_BYTES]
    if len(flag_writes) != 1:
        raise AssertionError(f"{len(flag_writes)} flag writes reached the bridge, round 1's only was expected")
    contained = await env.regs.read(mm.REG_EVT_CONTAINED)
    if contained != counts[mm.CONTAINED]:
        raise AssertionError(f"EVT_CONTAINED {contained}, the model gives {counts[mm.CONTAINED]}")
    entry = await env.regs.read(mm.REG_CONT_DEVICE0)
    if entry != mm.CONT_DEVICE_VALID | NIC:
        raise AssertionError(f"CONT_DEVICE0 0x{entry:x}, expected the NIC")

    # Software allows writes at stage 2, which needs no invalidation, and
    # clears the containment. Round 3 goes through the repaired page.
    layout["nic"].stage2.set_pte(bad_ipa, 3, w=1, d=1)
    expect_forward(env, NIC, bad_iova, bad_pa)
    await env.regs.clear_containment(NIC)
    pending, flag = write_round(env, watch, layout, 3, [good[4], (bad_iova, bad_pa)])
    for item in pending + [flag]:
        await item.wait()
    check_responses(pending + [flag], RESP_OKAY, "round 3 write")
    await env.wait_cycles(200)
    watch.stopped = True
    await consumer
    await env.finish()
    if watch.seen_at_home != [1, 3] or 2 in watch.seen_by_agent:
        raise AssertionError(f"flags seen at the home {watch.seen_at_home} and by the agent "
                             f"{watch.seen_by_agent}, flag 2 must never be seen")


# ============================================================================
# Reads behind strict writes
# ============================================================================

def pick_write(rng, iova, pa):
    """A strict write inside the line at `iova`: a full line, random strobes
    or a narrow INCR burst. Returns (addr, pa, length, size, beats)."""
    roll = rng.random()
    if roll < 0.4:
        return iova, pa, 0, 6, burst_beats(rng, iova, 0, 6, BURST_INCR)
    if roll < 0.7:
        return iova, pa, 0, 6, burst_beats(rng, iova, 0, 6, BURST_INCR, strobes="random")
    size = rng.choice((2, 3, 4))
    beats = rng.choice((2, 4))
    offset = rng.randrange(0, LINE_BYTES - beats * (1 << size) + 1, 1 << size)
    return (iova + offset, pa + offset, beats - 1, size,
            burst_beats(rng, iova + offset, beats - 1, size, BURST_INCR))


async def read_behind_writes(env, pairs, rounds, invalidate=None):
    """Each round writes one line through the first IOVA of each pair entry
    and, once the write is accepted, reads it back through every other IOVA
    of the entry. Every read must return the written line."""
    rng = env.rng
    images = {}
    initial = env.home.history.initial
    checked = 0
    for round_number in range(rounds):
        if invalidate is not None and round_number % 2:
            await invalidate()
        pending = []
        lines = list(range(64))
        rng.shuffle(lines)
        for index, (writer, readers, pa_page) in enumerate(pairs):
            offset = lines[index % 64] * LINE_BYTES
            device, iova = writer
            addr, pa, length, size, beats = pick_write(rng, iova + offset, pa_page + offset)
            apply_beats(images, pa, length, size, BURST_INCR, beats, initial)
            write = env.write(addr, beats, size=size, axi_id=rng.randrange(4), device=device)
            expected = images[(pa_page + offset) // LINE_BYTES]

            # The AR and AW sources run apart, so the reads go out once the write is accepted
            await env.until(lambda: write.accepted is not None, 2_000, "acceptance of the write")
            reads = [(env.read(reader_iova + offset, axi_id=4 + rng.randrange(4), device=reader_device),
                      reader_device, reader_iova + offset) for reader_device, reader_iova in readers]
            pending.append((write, reads, expected, (device, addr)))
            if rng.random() < 0.3:
                await env.wait_cycles(rng.randint(1, 30))

        # A line is written again only once every read of it has returned
        for write, reads, expected, (device, addr) in pending:
            await write.wait()
            check_responses([write], RESP_OKAY, "strict write")
            for read, reader_device, reader_addr in reads:
                await read.wait()
                check_responses([read], RESP_OKAY, "read behind the write")
                got = read.data[0][0]
                if got != expected:
                    wrong = [byte for byte in range(LINE_BYTES) if (got ^ expected) >> (8 * byte) & 0xFF]
                    raise AssertionError(
                        f"device {reader_device} read of IOVA 0x{reader_addr:x}, answered at cycle "
                        f"{read.done_cycle}, behind the strict write of device {device} to IOVA 0x{addr:x}, "
                        f"answered at cycle {write.done_cycle}, returned other data in bytes {wrong[:16]}")
                checked += 1
    return checked


@cocotb.test()
async def test_read_behind_strict_write_same_iova(dut):
    env = SystemEnv(dut, seed=cocotb.RANDOM_SEED, home=HomeConfig(**HOME_FUNCTIONAL))
    await env.start()
    nic = Device(env, NIC, 4, env.builder.stage2(4), vmid=1)
    pages = [(NIC_IOVA + index * PAGE, PA_BASE + (index * 29 % 64) * PAGE) for index in range(12)]
    for iova, pa in pages:
        nic.map(iova, pa)
    await env.regs.setup(env.builder.dct_base, DCT_LIMIT)
    for iova, pa in pages:
        expect_forward(env, NIC, iova, pa)

    # The first round meets cold pages, so the read follows the write's walk
    pairs = [((NIC, iova), [(NIC, iova)], pa) for iova, pa in pages]
    checked = await read_behind_writes(env, pairs, rounds=3)
    await env.finish()
    env.log.info("%d reads checked", checked)


@cocotb.test()
async def test_read_behind_strict_write_alias(dut):
    env = SystemEnv(dut, seed=cocotb.RANDOM_SEED, home=HomeConfig(**HOME_FUNCTIONAL))
    await env.start()
    nic = Device(env, NIC, 4, env.builder.stage2(4), vmid=1)
    disk = Device(env, DISK, 3)

    # Each physical page is written through one NIC IOVA and read through a
    # second NIC IOVA onto the same IPA and through a disk IOVA
    pairs = []
    writers = []
    for index in range(3):
        pa = PA_BASE + (0x40 + 3 * index) * PAGE
        write_iova = NIC_IOVA + (0x100 + index) * PAGE
        alias_iova = NIC_IOVA + (0x200 + index) * PAGE
        disk_iova = DISK_IOVA + (0x10 + index) * PAGE
        nic.alias(alias_iova, nic.map(write_iova, pa))
        disk.map(disk_iova, pa)
        pairs.append(((NIC, write_iova), [(NIC, alias_iova), (DISK, disk_iova)], pa))
        writers.append(write_iova)
    await env.regs.setup(env.builder.dct_base, DCT_LIMIT)
    for (_, write_iova), readers, pa in pairs:
        expect_forward(env, NIC, write_iova, pa)
        for device, iova in readers:
            expect_forward(env, device, iova, pa, write=False)

    # The readers' pages are warmed, and the writer's pages are invalidated
    # every other round, so the reads hit while the write ahead of them walks
    warm = [env.read(iova, device=device, axi_id=7) for _, readers, _ in pairs for device, iova in readers]
    for item in warm:
        await item.wait()

    async def invalidate_writers():
        for iova in writers:
            await env.regs.invalidate(mm.INV_DEVICE_IOVA, device=NIC, addr=iova)

    checked = await read_behind_writes(env, pairs, rounds=6, invalidate=invalidate_writers)
    await env.finish()
    env.log.info("%d reads checked", checked)


# ============================================================================
# Random mix
# ============================================================================

def pick_burst(rng, page):
    """Address, AXLEN, AXSIZE and burst type of one burst in the 4 KiB page
    at `page`, and rarely an INCR burst that crosses into the next page."""
    roll = rng.random()
    size = rng.choice((6, 6, 6, 5, 4, 3, 2))
    nbytes = 1 << size
    if roll < 0.015:
        beats = rng.randint(2, 8)
        addr = page + PAGE - nbytes * rng.randint(1, beats - 1)
        return addr, beats - 1, size, BURST_INCR
    if roll < 0.05:
        return page + rng.randrange(0, 512, nbytes), rng.randrange(2), size, BURST_FIXED
    if roll < 0.25:
        beats = rng.choice((2, 4, 8, 16))
        span = beats * nbytes
        window = page + rng.randrange(0, 768, span) // span * span
        return window + rng.randrange(beats) * nbytes, beats - 1, size, BURST_WRAP
    beats = rng.choice((1, 1, 2, 3, 4, 8))
    addr = page + rng.randrange(0, 768)
    if rng.random() < 0.5:
        addr &= ~(nbytes - 1)
    while (addr & ~(nbytes - 1)) + beats * nbytes > page + PAGE:
        beats -= 1
    return addr, max(beats, 1) - 1, size, BURST_INCR


async def random_setup(env):
    """Four devices over a shared pool of physical pages, each with pages
    that fault."""
    builder = env.builder
    shared_stage2 = builder.stage2(4)
    devices = {
        NIC: (Device(env, NIC, 4, shared_stage2, vmid=1), NIC_IOVA),
        DISK: (Device(env, DISK, 3), DISK_IOVA),
        ACCEL: (Device(env, ACCEL, 0, builder.stage2(3), vmid=2), ACCEL_IOVA),
        GUEST: (Device(env, GUEST, 3, shared_stage2, vmid=1), GUEST_IOVA),
    }
    pool = [PA_BASE + (0x200 + 5 * index) * PAGE for index in range(8)]
    rng = env.rng
    pages = {number: [] for number in devices}
    bad = {number: [] for number in devices}
    for number, (device, base) in devices.items():
        for index in range(5):
            iova = base + index * PAGE
            device.map(iova, rng.choice(pool))
            pages[number].append(iova)

    # Faulting pages: a write-protected stage-2 leaf, a hole at stage 1, an
    # accessed bit clear, a read-only stage-1 leaf, a hole at stage 2, and a
    # page that unprivileged accesses may not use
    extra = PA_BASE + 0x300 * PAGE
    devices[NIC][0].map(NIC_IOVA + 8 * PAGE, extra, s2={"w": 0})
    bad[NIC] += [NIC_IOVA + 8 * PAGE, NIC_IOVA + 0x1000 * PAGE]
    devices[DISK][0].map(DISK_IOVA + 8 * PAGE, extra + PAGE, s1={"a": 0})
    devices[DISK][0].map(DISK_IOVA + 9 * PAGE, extra + 2 * PAGE, s1={"w": 0})
    bad[DISK] += [DISK_IOVA + 8 * PAGE, DISK_IOVA + 9 * PAGE]
    bad[ACCEL].append(ACCEL_IOVA + 0x80 * PAGE)
    devices[GUEST][0].map(GUEST_IOVA + 8 * PAGE, extra + 3 * PAGE, s1={"u": 0})
    bad[GUEST].append(GUEST_IOVA + 8 * PAGE)
    await env.regs.setup(builder.dct_base, DCT_LIMIT)
    return pages, bad


async def maintenance(env, state, period=(100, 400)):
    """Software: pops fault records and clears containment now and then,
    while traffic runs. Counters lag their events, and the containment table
    depends on termination edges that no port shows, so both are read only
    once the traffic has drained."""
    rng = env.rng
    while not state["stop"]:
        await env.wait_cycles(rng.randint(*period))
        await env.regs.drain_records()
        if rng.random() < 0.5:
            await env.regs.clear_containment()
        else:
            await env.regs.clear_containment(rng.choice((NIC, DISK, ACCEL, GUEST)))


def expected_images(env):
    """Home line images folded from the upstream stimulus. The k-th write
    forwarded by the IOMMU is the k-th write at the bridge, so each COMMIT
    event at the home names its upstream write; its bytes are taken from
    that write's upstream beats at the PA the IOMMU model gave."""
    forwarded = [txn for txn in env.model.writes if txn.state == mm.LEFT_FORWARDED]
    if len(forwarded) != len(env.ref.writes):
        raise AssertionError(f"{len(forwarded)} writes forwarded, {len(env.ref.writes)} seen at the bridge")
    history = env.home.history
    images = {}
    for line in history.addresses():
        image = history.initial(line)
        for kind, payload in history.events(line):
            if kind == "phantom":
                image = payload
                continue
            txn = forwarded[payload.txn.index]
            if burst_rejected(txn.outcome.pa, txn.length, txn.size, txn.burst):
                raise AssertionError(f"line 0x{line:x} committed by a write the bridge rejects")
            mask = 0
            data = 0
            addresses = beat_addresses(txn.outcome.pa, txn.length, txn.size, txn.burst)
            for beat_addr, (beat_data, strb, _) in zip(addresses, txn.beats):
                if beat_addr // LINE_BYTES == line:
                    bits = mask_bits(strb)
                    data = (data & ~bits) | (beat_data & bits)
                    mask |= strb
            if payload.mask & ~mask:
                raise AssertionError(f"line 0x{line:x} committed bytes that {txn} never wrote")
            bits = mask_bits(payload.mask)
            image = (image & ~bits) | (data & bits)
        images[line] = image
    return images


async def run_random(env, transactions, pages, bad):
    """Random traffic of every device. A few transactions go to pages that
    fault, and each faulting write contains its device until software clears it."""
    rng = env.rng
    state = {"stop": False}
    software = cocotb.start_soon(maintenance(env, state))
    pending = []
    for _ in range(transactions):
        device = rng.choice(list(pages))
        page = rng.choice(bad[device] if rng.random() < 0.06 else pages[device])
        addr, length, size, burst = pick_burst(rng, page)
        prot = PROT_PRIVILEGED if rng.random() < 0.2 else PROT_UNPRIVILEGED
        axi_id = rng.randrange(6)
        if rng.random() < 0.55:
            strobes = rng.choice(("full", "full", "random", "sparse"))
            beats = burst_beats(rng, addr, length, size, burst, strobes)
            pending.append(env.write(addr, beats, size=size, burst=burst, axi_id=axi_id, device=device,
                                     relaxed=int(rng.random() < 0.25), prot=prot))
        else:
            pending.append(env.read(addr, length, size=size, burst=burst, axi_id=axi_id, device=device,
                                    prot=prot))
        if rng.random() < 0.2:
            await env.wait_cycles(rng.randint(1, 40))
        await env.until(lambda: env.up.outstanding < 24, 20_000, "room for more traffic")
    for item in pending:
        await item.wait()
    state["stop"] = True
    await software
    await env.regs.clear_containment()
    await env.finish()
    if await env.regs.read(mm.REG_CONT_STATUS):
        raise AssertionError("CONT_STATUS is not empty after CONT_CLEAR_ALL")

    # Final memory image
    images = expected_images(env)
    history = env.home.history
    for line, image in images.items():
        if history.memory(line) != image:
            raise AssertionError(f"home line 0x{line:x} differs from the image folded from the stimulus")

    # The mix must have reached hits, misses, faults and containment
    counts = outcome_counts(env)
    lookups = await env.regs.read(mm.REG_EVT_LOOKUPS)
    misses = await env.regs.read(mm.REG_EVT_MISSES)
    env.log.info("outcomes %s, %d lookups, %d misses, %d lines at the home", counts, lookups, misses,
                 len(images))
    if not (counts[mm.FAULT] and counts[mm.CONTAINED] and counts[mm.FORWARD] > transactions // 2):
        raise AssertionError(f"outcomes {counts} do not cover forwarding, faults and containment")
    if not 0 < misses < lookups:
        raise AssertionError(f"{lookups} lookups and {misses} misses, the mix needs hits and misses")


@cocotb.test()
async def test_random_mix(dut):
    home = HomeConfig(grant_latency=(2, 100), read_latency=(2, 100), comp_latency=(2, 60), retry_rate=0.05,
                      snoop_rate=0.02)
    env = SystemEnv(dut, seed=cocotb.RANDOM_SEED, home=home, table=TableConfig(latency=(10, 100)),
                    max_cycles=300_000)
    await env.start()
    env.backpressure(b_busy=0.3, r_busy=0.3)
    pages, bad = await random_setup(env)
    await run_random(env, 200, pages, bad)


# ============================================================================
# Bridge targets through the IOMMU
# ============================================================================

LINES = 20_480
BURSTS = LINES * LINE_BYTES // PAGE
PERF_PAGES = 32
WRITE_TARGET = 0.90
READ_TARGET = 0.85


def report(name, figure, target, detail):
    verdict = "PASS" if figure >= target else "FAIL"
    text = (f"{name}: {figure:.3f} lines per cycle, target {target:.2f}, {verdict}\n"
            f"{name}: {detail}\n")
    folder = Path(os.environ.get("AGL_RESULTS_DIR", ".")) / "perf"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / f"{name}.txt").write_text(text)
    return verdict == "PASS", text


async def perf_setup(env):
    """A nested NIC whose 4 KiB stage-1 pages sit in one 2 MiB stage-2 page.
    Every page is read once, so that the measured traffic only hits, and
    from then on the link is checked against the model's translations."""
    stage2 = env.builder.stage2(4)
    nic = Device(env, NIC, 4, stage2, vmid=1)
    ipa_base = IPA_BASE + 0x4000_0000
    pa_base = PA_BASE + 0x4000_0000
    stage2.map(ipa_base, pa_base, SIZE_2M)
    pages = []
    for index in range(PERF_PAGES):
        iova = NIC_IOVA + index * PAGE
        nic.stage1.map(iova, ipa_base + index * PAGE, SIZE_4K)
        pages.append(iova)
    await env.regs.setup(env.builder.dct_base, DCT_LIMIT)
    translations = {}
    for index, iova in enumerate(pages):
        expect_forward(env, NIC, iova, pa_base + index * PAGE)
        translations[iova] = pa_base + index * PAGE
    warm = [env.read(iova, device=NIC, axi_id=index % 16) for index, iova in enumerate(pages)]
    for item in warm:
        await item.wait()
    await env.drain()

    def translate(device, iova, write):
        if device != NIC:
            raise AssertionError(f"device {device} in a run of NIC traffic")
        return translations[iova & ~(PAGE - 1)] | (iova & (PAGE - 1))

    env.light_check(translate)
    return pages


async def misses_since(env, before):
    misses = await env.regs.read(mm.REG_EVT_MISSES)
    if misses != before:
        raise AssertionError(f"{misses - before} IOTLB misses while measuring, the target is taken on hits")


@cocotb.test()
async def test_write_throughput_through_iommu(dut):
    home = HomeConfig(grant_latency=(80, 80), comp_latency=(80, 80))
    env = SystemEnv(dut, seed=cocotb.RANDOM_SEED, home=home, max_cycles=150_000)
    await env.start()
    pages = await perf_setup(env)
    misses = await env.regs.read(mm.REG_EVT_MISSES)
    commits = env.home.stats["commits"]
    env.restart_counts()

    # Strict full-line writes on one ID, 4 KiB bursts
    lines = PAGE // LINE_BYTES
    events = [env.write(pages[index % PERF_PAGES], env.full_lines(lines), axi_id=0, device=NIC)
              for index in range(BURSTS)]
    for event in events:
        await event.wait()
    await env.finish(limit=50_000)
    check_responses(events, RESP_OKAY, "write burst")
    await misses_since(env, misses)

    stats = env.home.stats
    committed = stats["commits"] - commits
    window = stats["last_commit"] - env.first["w"] + 1
    figure = committed / window
    ok, text = report("test_write_throughput_through_iommu", figure, WRITE_TARGET,
                      f"{committed} lines committed in {window} cycles from the first upstream W beat, "
                      f"IOTLB hits on {PERF_PAGES} nested pages, 80-cycle grants, no snoops")
    env.log.info(text)
    if committed < LINES:
        raise AssertionError(f"only {committed} of {LINES} lines committed")
    if not ok:
        raise AssertionError(text)


@cocotb.test()
async def test_read_throughput_through_iommu(dut):
    home = HomeConfig(read_latency=(100, 100))
    env = SystemEnv(dut, seed=cocotb.RANDOM_SEED, home=home, max_cycles=150_000)
    await env.start()
    pages = await perf_setup(env)
    misses = await env.regs.read(mm.REG_EVT_MISSES)
    env.restart_counts()

    # 4 KiB reads spread over 16 IDs
    length = PAGE // LINE_BYTES - 1
    events = [env.read(pages[index % PERF_PAGES], length, axi_id=index % 16, device=NIC)
              for index in range(BURSTS)]
    for event in events:
        await event.wait()
    await env.finish(limit=50_000)
    check_responses(events, RESP_OKAY, "read burst")
    await misses_since(env, misses)

    beats = env.counts["r"]
    window = env.last["r"] - env.first["ar"] + 1
    figure = beats / window
    ok, text = report("test_read_throughput_through_iommu", figure, READ_TARGET,
                      f"{beats} lines returned in {window} cycles from the first upstream AR, "
                      f"16 IDs, IOTLB hits on {PERF_PAGES} nested pages, 100-cycle data latency")
    env.log.info(text)
    if beats < LINES:
        raise AssertionError(f"only {beats} of {LINES} lines returned")
    if not ok:
        raise AssertionError(text)
