# ============================================================================
# tb_control.py : registers, errors, containment, quiesce and reset tests
# ============================================================================

import json
import os
import random
import warnings
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from cocotbext.axi import AxiBurstType

from env import NODE_ID, Env
from home import (BRIDGE_RX_CREDITS, DATI_READ_DATA, OUTBOUND, REQ_CANCEL, REQ_GRANT_FULL, REQ_GRANT_PART,
                  REQ_READ, RSPA_ERROR, SNP_CANCELLED, SNP_RELEASED, Grant, HomeConfig)
from home_faults import HELD, FaultHome, FaultRefModel
from refmodel import BURST_INCR, LINE_BYTES, RESP_OKAY, RESP_SLVERR
from regs import HDR

# ============================================================================
# Register map from the C header
# ============================================================================

REGISTERS = [name[:-len("_OFFSET")] for name in HDR if name.endswith("_OFFSET")]


def offset(name):
    return HDR[f"{name}_OFFSET"]


def field(value, register, name):
    return (value & HDR[f"{register}_{name}_MASK"]) >> HDR[f"{register}_{name}_SHIFT"]


ERR_BIT = {kind: HDR[f"ERR_STATUS_{kind}_MASK"]
           for kind in ("FABRIC", "POISON", "RETRY_LIMIT", "TIMEOUT", "LOG_OVERFLOW")}
ERR_TYPE = {kind: HDR[f"ERR_TYPE_{kind}"] for kind in ("FABRIC", "POISON", "RETRY_LIMIT", "TIMEOUT")}
ERR_ALL = sum(ERR_BIT.values())
STATUS_IDLE = (HDR["STATUS_WR_IDLE_MASK"] | HDR["STATUS_RD_IDLE_MASK"]
               | HDR["STATUS_LINK_UP_MASK"])

# Sizes of the default build
SIZE_DEFAULTS = {"WR_TRACKERS": 128, "RD_TRACKERS": 128, "LINE_RECORDS": 256,
                 "B_SLOTS": 256, "AR_QUEUE": 128}

# Outputs held low in reset
RESET_QUIET = ("s_axi_awready", "s_axi_wready", "s_axi_bvalid", "s_axi_arready", "s_axi_rvalid",
               "apb_pready", "reqw_valid", "reqr_valid", "rsps_valid", "dato_valid",
               "snp_crd", "rspa_crd", "rspc_crd", "dati_crd", "bridge_link_active",
               "quiesce_ack", "irq")

HANDSHAKES = (("aw", "s_axi_awvalid", "s_axi_awready"), ("w", "s_axi_wvalid", "s_axi_wready"),
              ("b", "s_axi_bvalid", "s_axi_bready"), ("ar", "s_axi_arvalid", "s_axi_arready"),
              ("r", "s_axi_rvalid", "s_axi_rready"))
LANES = ("reqw_valid", "reqr_valid", "snp_valid", "rsps_valid", "rspa_valid", "rspc_valid",
         "dato_valid", "dati_valid")

FAST_HOME = dict(grant_latency=(4, 12), read_latency=(4, 12), comp_latency=(4, 12))


def build_cfg_expected():
    text = os.environ.get("AGL_BUILD_PARAMS")
    if not text:
        raise AssertionError("AGL_BUILD_PARAMS is not set, so BUILD_CFG cannot be checked")
    params = {**SIZE_DEFAULTS, **json.loads(text)}
    value = (params["MERGE_EN"] << HDR["BUILD_CFG_MERGE_EN_SHIFT"]
             | params["RELAXED_EN"] << HDR["BUILD_CFG_RELAXED_EN_SHIFT"])
    for name in SIZE_DEFAULTS:
        value |= (params[name].bit_length() - 1) << HDR[f"BUILD_CFG_{name}_SHIFT"]
    return value, params


# ============================================================================
# Cycle watch
# ============================================================================

class Watch:
    """Counts handshakes and APB completions, and runs per-cycle checks.

    Sampling is on the falling edge, where every signal holds its value for
    the cycle that ends at the next rising edge.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.count = Counter()
        self.last = {}
        self.apb = []
        self.setup = None
        self.checks = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue
            for name, valid, ready in HANDSHAKES:
                if int(getattr(dut, valid).value) and int(getattr(dut, ready).value):
                    self.count[name] += 1
                    self.last[name] = self.cycle
            for lane in LANES:
                if int(getattr(dut, lane).value):
                    self.count[lane] += 1
            if int(dut.apb_psel.value) and not int(dut.apb_penable.value):
                self.setup = self.cycle
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value):
                self.apb.append({"cycle": self.cycle, "addr": int(dut.apb_paddr.value),
                                 "write": int(dut.apb_pwrite.value),
                                 "slverr": int(dut.apb_pslverr.value),
                                 "rdata": int(dut.apb_prdata.value),
                                 "wait": self.cycle - (self.setup or 0) - 1})
            for check in self.checks:
                check(self)


# ============================================================================
# Environment
# ============================================================================

class Control:
    def __init__(self, dut, seed, config=None, max_cycles=40_000):
        self.dut = dut
        self.env = Env(dut, seed, config or HomeConfig(), max_cycles=max_cycles)
        env = self.env
        env.ref = FaultRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
        env.home = FaultHome(dut, env.ref, env.home.cfg, seed, NODE_ID, bool(env.merge_en), env.log)
        env.home.trace = env.trace
        self.rng = random.Random(seed * 7 + 3)
        self.watch = None

    @property
    def home(self):
        return self.env.home

    @property
    def ref(self):
        return self.env.ref

    async def start(self):
        await self.env.start()
        self.watch = Watch(self.dut)
        await self.until(lambda: int(self.dut.bridge_link_active.value), 50, "link active")
        await self.cycles(20)

    async def cycles(self, count):
        await self.env.wait_cycles(count)

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        if not condition():
            raise AssertionError(f"{what}: not reached within {limit} cycles")

    # Registers
    async def read_reg(self, name, error=False, address=None):
        address = offset(name) if address is None else address
        self.env.log.info("APB read 0x%03x", address)
        data = await self.env.apb.read(address, error_expected=error)
        return int.from_bytes(data, "little")

    async def write_reg(self, name, value, strb=0xF, error=False, address=None):
        address = offset(name) if address is None else address
        self.env.log.info("APB write 0x%03x 0x%08x strobes 0x%x", address, value, strb)
        await self.env.apb.write(address, value, strb=strb, error_expected=error)

    async def expect(self, name, value, mask=0xFFFFFFFF):
        seen = await self.read_reg(name)
        if (seen & mask) != (value & mask):
            raise AssertionError(f"{name} reads 0x{seen:08x}, expected 0x{value & mask:08x}"
                                 + ("" if mask == 0xFFFFFFFF else f" under mask 0x{mask:08x}"))
        return seen

    async def status(self, name):
        return field(await self.read_reg("STATUS"), "STATUS", name)

    async def pop_log(self):
        info = await self.read_reg("ERR_LOG_INFO")
        low = await self.read_reg("ERR_LOG_ADDR_LO")
        high = await self.read_reg("ERR_LOG_ADDR_HI")
        await self.write_reg("ERR_LOG_POP", 1)
        return {"valid": field(info, "ERR_LOG_INFO", "VALID"),
                "type": field(info, "ERR_LOG_INFO", "TYPE"),
                "id": field(info, "ERR_LOG_INFO", "ID"),
                "tag": field(info, "ERR_LOG_INFO", "TAG"),
                "addr": (field(high, "ERR_LOG_ADDR_HI", "ADDR") << 32)
                | field(low, "ERR_LOG_ADDR_LO", "ADDR")}

    async def expect_log(self, kind, axi_id, tag, addr):
        entry = await self.pop_log()
        want = {"valid": 1, "type": ERR_TYPE[kind], "id": axi_id, "tag": tag,
                "addr": addr & ~(LINE_BYTES - 1)}
        if entry != want:
            raise AssertionError(f"error log entry {fmt(entry)}, expected {fmt(want)}")

    def irq(self):
        return int(self.dut.irq.value)

    # AXI
    def data(self, size=LINE_BYTES):
        return self.rng.randbytes(size)

    def write_nowait(self, addr, data=None, awid=0, relaxed=False, burst=AxiBurstType.INCR, size=6):
        return self.env.axi_write.init_write(addr, data if data is not None else self.data(),
                                             awid=awid, burst=burst, size=size,
                                             user=int(relaxed))

    def read_nowait(self, addr, length=LINE_BYTES, arid=0, burst=AxiBurstType.INCR, size=6):
        return self.env.axi_read.init_read(addr, length, arid=arid, burst=burst, size=size)

    async def wait_resp(self, event, limit=5_000, what="response"):
        await self.until(event.is_set, limit, what)
        return response(event)

    async def write_line(self, addr, data=None, awid=0, relaxed=False, burst=AxiBurstType.INCR, size=6):
        return await self.wait_resp(self.write_nowait(addr, data, awid, relaxed, burst, size),
                                    what=f"B for write 0x{addr:x}")

    async def read_line(self, addr, length=LINE_BYTES, arid=0, burst=AxiBurstType.INCR, size=6):
        return await self.wait_resp(self.read_nowait(addr, length, arid, burst, size),
                                    what=f"R for read 0x{addr:x}")

    async def accepted(self, channel, count, limit=200):
        await self.until(lambda: self.watch.count[channel] >= count, limit,
                         f"{count} {channel.upper()} handshakes")

    def granted(self, line):
        state = self.home.lines.get(line)
        return (state is not None and state.grant is not None
                and state.grant.state == "granted" and state.grant.sent_cycle is not None)

    async def finish(self, limit=20_000):
        if self.home.holding():
            raise AssertionError("the test ended with messages still withheld")
        await self.env.finish(limit)
        if self.home.crd_tokens:
            raise AssertionError(f"{self.home.crd_tokens} credit grants neither used nor returned")


def response(event):
    with warnings.catch_warnings():
        warnings.simplefilter("ignore", DeprecationWarning)
        return int(event.data.resp)


def fmt(entry):
    return "{" + ", ".join(f"{key}={value:#x}" for key, value in entry.items()) + "}"


def check(condition, message):
    if not condition:
        raise AssertionError(message)


def line_of(addr):
    return addr // LINE_BYTES


async def open_test(dut, config=None, max_cycles=40_000, **home):
    cfg = config or HomeConfig(**home)
    control = Control(dut, int(os.environ.get("COCOTB_RANDOM_SEED", "1")), cfg, max_cycles)
    await control.start()
    return control


# ============================================================================
# Registers
# ============================================================================

@cocotb.test()
async def test_registers_access(dut):
    ctl = await open_test(dut)
    cfg, params = build_cfg_expected()

    # Reset values
    await ctl.expect("ID", HDR["ID_RESET"])
    await ctl.expect("BUILD_CFG", cfg)
    if params == {**SIZE_DEFAULTS, "MERGE_EN": 1, "RELAXED_EN": 1}:
        check(cfg == HDR["BUILD_CFG_RESET"], "default build: header BUILD_CFG reset value differs")
    for name in ("CTRL", "ERR_STATUS", "IRQ_ENABLE", "TIMEOUT", "RETRY_LIMIT", "ERR_LOG_COUNT",
                 "ERR_LOG_INFO", "ERR_LOG_ADDR_LO", "ERR_LOG_ADDR_HI", "SCRATCH"):
        await ctl.expect(name, HDR[f"{name}_RESET"])
    await ctl.expect("ERR_LOG_POP", 0)
    await ctl.expect("CONTAIN_FIRST", 0)
    await ctl.expect("CONTAIN_LAST", 0)
    await ctl.expect("STATUS", STATUS_IDLE)

    # SCRATCH strobe patterns
    model = 0
    for strb in range(16):
        value = ctl.rng.getrandbits(32)
        await ctl.write_reg("SCRATCH", value, strb=strb)
        lanes = sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)
        model = (model & ~lanes) | (value & lanes)
        await ctl.expect("SCRATCH", model)

    # Other RW fields and strobes
    fields = {"IRQ_ENABLE": 0x1F, "TIMEOUT": HDR["TIMEOUT_PRESCALE_MASK"],
              "RETRY_LIMIT": HDR["RETRY_LIMIT_LIMIT_MASK"]}
    for name, mask in fields.items():
        await ctl.write_reg(name, 0xFFFFFFFF)
        await ctl.expect(name, mask)
        await ctl.write_reg(name, 0, strb=0x1)
        await ctl.expect(name, mask & ~0xFF)
        await ctl.write_reg(name, 0xA5A5A5A5, strb=0x3)
        await ctl.expect(name, 0xA5A5 & mask)
        await ctl.write_reg(name, 0x00000000, strb=0x0)
        await ctl.expect(name, 0xA5A5 & mask)
        await ctl.write_reg(name, HDR[f"{name}_RESET"])
        await ctl.expect(name, HDR[f"{name}_RESET"])

    # CTRL bits
    quiesce = HDR["CTRL_QUIESCE_MASK"]
    clear = HDR["CTRL_CONTAIN_CLEAR_MASK"]
    await ctl.write_reg("CTRL", quiesce | clear)
    await ctl.expect("CTRL", quiesce)
    await ctl.until(lambda: int(dut.quiesce_ack.value), 100, "quiesce_ack on an idle bridge")
    await ctl.expect("STATUS", STATUS_IDLE | HDR["STATUS_QUIESCE_ACK_MASK"])
    await ctl.write_reg("CTRL", 0, strb=0x2)
    await ctl.expect("CTRL", quiesce)
    await ctl.write_reg("CTRL", 0)
    await ctl.expect("CTRL", 0)
    await ctl.until(lambda: not int(dut.quiesce_ack.value), 20, "quiesce_ack drop")
    await ctl.expect("STATUS", STATUS_IDLE)
    check(await ctl.status("CONTAIN_OPEN") == 0, "a clear with no window open set CONTAIN_OPEN")

    # W1C and idle interrupt
    await ctl.write_reg("IRQ_ENABLE", 0x1F)
    await ctl.write_reg("ERR_STATUS", 0xFFFFFFFF)
    await ctl.expect("ERR_STATUS", 0)
    await ctl.cycles(3)
    check(ctl.irq() == 0, "irq_o set with ERR_STATUS clear")

    # Empty error log
    await ctl.write_reg("ERR_LOG_POP", 0xFFFFFFFF)
    await ctl.expect("ERR_LOG_COUNT", 0)
    await ctl.expect("ERR_LOG_INFO", 0)

    # Read-only registers
    for name in ("ID", "BUILD_CFG", "ERR_LOG_COUNT", "ERR_LOG_INFO", "CONTAIN_FIRST",
                 "CONTAIN_LAST"):
        before = await ctl.read_reg(name)
        await ctl.write_reg(name, ~before & 0xFFFFFFFF)
        await ctl.expect(name, before)

    await ctl.write_reg("SCRATCH", 0x5EED0042)

    # Unmapped offsets
    mapped = {offset(name) for name in REGISTERS}
    unmapped = [address for address in (0x040, 0x044, 0x07C, 0x100, 0x43C, 0x800, 0xFFC)
                if address not in mapped]
    for address in unmapped:
        seen = await ctl.read_reg("SCRATCH", error=True, address=address)
        last = ctl.watch.apb[-1]
        check(last["addr"] == address and last["slverr"] == 1,
              f"read of unmapped 0x{address:03x} gave no PSLVERR")
        check(seen == 0, f"read of unmapped 0x{address:03x} returned 0x{seen:08x}")
        await ctl.write_reg("SCRATCH", 0xFFFFFFFF, error=True, address=address)
        last = ctl.watch.apb[-1]
        check(last["addr"] == address and last["slverr"] == 1,
              f"write of unmapped 0x{address:03x} gave no PSLVERR")
    await ctl.expect("SCRATCH", 0x5EED0042)
    await ctl.expect("IRQ_ENABLE", 0x1F)
    await ctl.expect("TIMEOUT", HDR["TIMEOUT_RESET"])
    await ctl.expect("CTRL", 0)

    # Mapped offsets and access timing
    for record in ctl.watch.apb:
        if record["addr"] & ~3 in mapped:
            check(record["slverr"] == 0, f"PSLVERR on mapped offset 0x{record['addr']:03x}")
        check(record["wait"] == ctl.watch.apb[0]["wait"],
              f"{record['wait']} wait states at 0x{record['addr']:03x}, "
              f"{ctl.watch.apb[0]['wait']} on the first access")

    # AXI still flows
    addr = 0x0000_0004_0000
    check(await ctl.write_line(addr) == RESP_OKAY, "write after register tests")
    check(await ctl.read_line(addr) == RESP_OKAY, "read after register tests")
    await ctl.finish()

    # Byte offset in PADDR
    check(await ctl.read_reg("SCRATCH", address=offset("SCRATCH") + 2) == 0x5EED0042,
          "SCRATCH at a byte offset of 2 reads differently")


@cocotb.test()
async def test_link_up_waits_for_peer(dut):
    ctl = await open_test(dut, link_delay=HELD, **FAST_HOME)
    home = ctl.home
    write_addr = 0x0000_0900_0000
    read_addr = 0x0000_0900_1000

    # Peer link low
    # The home withholds its answers until the bridge's initial credits are in. Its
    # credit-return bound counts those as returns, so an early answer fails the bound.
    check(int(dut.bridge_link_active.value) == 1, "fab_link_active_o low after reset")
    check(int(dut.home_link_active.value) == 0, "the home did not hold its link low")
    check(await ctl.status("LINK_UP") == 0, "LINK_UP set while fab_link_active_i is low")
    home.inject(line_of(write_addr), "hold")
    home.inject(line_of(read_addr), "hold", read=True)
    write = ctl.write_nowait(write_addr, awid=2)
    read = ctl.read_nowait(read_addr, arid=3)
    await ctl.cycles(300)
    check(await ctl.status("LINK_UP") == 0, "LINK_UP set while fab_link_active_i is low")
    check(not write.is_set() and not read.is_set(), "B or R before the home raised its link")
    check(sum(home.returned.values()) == 0,
          f"credits returned before the home raised its link: {home.returned}")

    # Peer link raised
    home.raise_link()
    raised = home.now + 1
    await ctl.until(lambda: int(dut.home_link_active.value), 10, "home link active")
    await ctl.cycles(4)
    check(await ctl.status("LINK_UP") == 1, "LINK_UP low after fab_link_active_i rose")
    await ctl.until(lambda: all(home.returned[lane] >= BRIDGE_RX_CREDITS for lane in OUTBOUND),
                    100, "initial credits after link-up")

    # The read waits behind the strict write, so its request can come after the first release
    for _ in range(2_000):
        home.release()
        if write.is_set() and read.is_set():
            break
        await ctl.cycles(1)
    ctl.env.log.info("link raised in cycle %d, write request in cycle %s, read request in cycle %s",
                     raised, home.request_cycle(line_of(write_addr)),
                     home.request_cycle(line_of(read_addr), read=True))
    check(await ctl.wait_resp(write) == RESP_OKAY, "write held over the link-up")
    check(await ctl.wait_resp(read) == RESP_OKAY, "read held over the link-up")
    check(await ctl.write_line(read_addr, awid=2) == RESP_OKAY, "write after link-up")
    check(await ctl.read_line(read_addr, arid=3) == RESP_OKAY, "read after link-up")
    check(await ctl.status("LINK_UP") == 1, "LINK_UP fell while the link stayed up")
    await ctl.finish()


# ============================================================================
# Error cases
# ============================================================================

@cocotb.test()
async def test_error_on_write_grant(dut):
    ctl = await open_test(dut)
    await ctl.write_reg("IRQ_ENABLE", 0x1F)
    addr = 0xA5A5_0001_2340
    line = line_of(addr)

    ctl.home.inject(line, "error")
    ctl.ref.plan_write(addr, RESP_SLVERR, commit=False)
    check(await ctl.write_line(addr, awid=0x5C) == RESP_SLVERR, "B after ERROR is not SLVERR")
    await ctl.cycles(5)
    check(not ctl.home.commit_of(line), "a line that got ERROR was committed")

    # Sticky bit, irq_o and W1C
    await ctl.expect("ERR_STATUS", ERR_BIT["FABRIC"])
    check(ctl.irq() == 1, "irq_o low with FABRIC set and enabled")
    await ctl.write_reg("IRQ_ENABLE", 0x1F & ~ERR_BIT["FABRIC"])
    await ctl.cycles(3)
    check(ctl.irq() == 0, "irq_o high with FABRIC masked")
    await ctl.write_reg("IRQ_ENABLE", 0x1F)
    await ctl.write_reg("ERR_STATUS", 0)
    await ctl.write_reg("ERR_STATUS", ERR_ALL & ~ERR_BIT["FABRIC"])
    await ctl.expect("ERR_STATUS", ERR_BIT["FABRIC"])
    await ctl.cycles(3)
    check(ctl.irq() == 1, "irq_o dropped on a W1C of other bits")
    await ctl.write_reg("ERR_STATUS", ERR_BIT["FABRIC"])
    await ctl.expect("ERR_STATUS", 0)
    await ctl.cycles(3)
    check(ctl.irq() == 0, "irq_o still high after W1C")

    # Log entry
    await ctl.expect("ERR_LOG_COUNT", 1)
    await ctl.expect_log("FABRIC", 0x5C, ctl.home.tag_of(line), addr)
    await ctl.expect("ERR_LOG_COUNT", 0)
    info = await ctl.read_reg("ERR_LOG_INFO")
    check(field(info, "ERR_LOG_INFO", "VALID") == 0, "ERR_LOG_INFO valid with an empty log")

    # Containment window
    check(await ctl.status("CONTAIN_OPEN") == 1, "containment not open after a failed strict write")
    await ctl.expect("CONTAIN_FIRST", 1)
    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    check(await ctl.status("CONTAIN_OPEN") == 0, "containment still open after the clear")
    await ctl.expect("CONTAIN_LAST", 1)

    # Same line again
    check(await ctl.write_line(addr, awid=0x5C) == RESP_OKAY, "write after the clear")
    check(await ctl.read_line(addr, arid=0x5C) == RESP_OKAY, "read back after the clear")
    await ctl.finish()


@cocotb.test()
async def test_error_on_read(dut):
    ctl = await open_test(dut)
    await ctl.write_reg("IRQ_ENABLE", ERR_BIT["FABRIC"])
    addr = 0x0000_7777_0080
    line = line_of(addr)

    ctl.home.inject(line, "error", read=True)
    ctl.ref.plan_read(addr, RESP_SLVERR, "zero")
    check(await ctl.read_line(addr, length=LINE_BYTES, arid=0x33, size=5) == RESP_SLVERR,
          "R after ERROR is not SLVERR")
    await ctl.cycles(5)
    check(ctl.irq() == 1, "irq_o low after a read error")
    await ctl.expect("ERR_STATUS", ERR_BIT["FABRIC"])
    await ctl.expect("ERR_LOG_COUNT", 1)
    tag = ctl.home.tag_of(line, read=True)
    check(tag is not None and tag & 0x100, "the home saw no READ for the line")
    await ctl.expect_log("FABRIC", 0x33, tag, addr)
    check(await ctl.status("CONTAIN_OPEN") == 0, "a read error opened containment")

    # Normal traffic afterwards
    check(await ctl.read_line(addr, arid=0x33) == RESP_OKAY, "second read of the line")
    check(await ctl.write_line(addr + LINE_BYTES, awid=1) == RESP_OKAY, "write after a read error")
    await ctl.finish()


@cocotb.test()
async def test_comp_with_error(dut):
    ctl = await open_test(dut)
    await ctl.write_reg("IRQ_ENABLE", ERR_BIT["FABRIC"])
    addr = 0x0000_0123_4500
    line = line_of(addr)

    ctl.home.inject(line, "comp_error")
    ctl.ref.plan_write(addr, RESP_SLVERR, commit=True)
    check(await ctl.write_line(addr, awid=0x41) == RESP_SLVERR, "B after COMP error is not SLVERR")
    check(len(ctl.home.commit_of(line)) == 1, "the line was not committed exactly once")
    await ctl.cycles(5)
    check(ctl.irq() == 1, "irq_o low after COMP with error")
    await ctl.expect("ERR_STATUS", ERR_BIT["FABRIC"])
    await ctl.expect("ERR_LOG_COUNT", 1)
    await ctl.expect_log("FABRIC", 0x41, ctl.home.commit_of(line)[0]["tag"], addr)
    check(await ctl.status("CONTAIN_OPEN") == 0, "a committed line opened containment")

    # Normal traffic afterwards
    check(await ctl.read_line(addr) == RESP_OKAY, "read of the committed line")
    check(await ctl.write_line(addr + LINE_BYTES) == RESP_OKAY, "strict write after COMP error")
    await ctl.finish()


@cocotb.test()
async def test_poison_on_read_data(dut):
    ctl = await open_test(dut)
    await ctl.write_reg("IRQ_ENABLE", ERR_BIT["POISON"])
    addr = 0x0000_0055_6600
    line = line_of(addr)
    check(await ctl.write_line(addr) == RESP_OKAY, "setup write")

    ctl.home.inject(line, "poison", read=True)
    ctl.ref.plan_read(addr, RESP_SLVERR, "home")
    check(await ctl.read_line(addr, arid=0x07) == RESP_SLVERR, "poisoned READ_DATA gave no SLVERR")
    await ctl.cycles(5)
    check(ctl.irq() == 1, "irq_o low after poison")
    await ctl.expect("ERR_STATUS", ERR_BIT["POISON"])
    await ctl.expect_log("POISON", 0x07, ctl.home.tag_of(line, read=True), addr)
    check(await ctl.read_line(addr, arid=0x07) == RESP_OKAY, "clean read after poison")
    await ctl.finish()


@cocotb.test()
async def test_poison_on_grant_data(dut):
    ctl = await open_test(dut)
    check(ctl.env.merge_en, "this test needs the merge engine")
    await ctl.write_reg("IRQ_ENABLE", ERR_BIT["POISON"])
    addr = 0x0000_0099_0040
    line = line_of(addr)

    # Partial line, poisoned GRANT_DATA
    ctl.home.inject(line, "poison")
    ctl.ref.plan_write(addr + 16, RESP_SLVERR, commit=True)
    check(await ctl.write_line(addr + 16, ctl.data(24), awid=0x12) == RESP_SLVERR,
          "poisoned GRANT_DATA gave no B SLVERR")
    commits = ctl.home.commit_of(line)
    check(len(commits) == 1, "the merged line was not committed exactly once")
    check(commits[0]["poison"] == 1, "the merged line was committed without poison")
    check(commits[0]["mask"] == (1 << LINE_BYTES) - 1, "the merged line was not committed whole")
    await ctl.cycles(5)
    check(ctl.irq() == 1, "irq_o low after poisoned GRANT_DATA")
    await ctl.expect("ERR_STATUS", ERR_BIT["POISON"])
    await ctl.expect_log("POISON", 0x12, commits[0]["tag"], addr)
    check(await ctl.status("CONTAIN_OPEN") == 0, "a committed poisoned line opened containment")
    check(await ctl.write_line(addr + LINE_BYTES) == RESP_OKAY, "strict write after poison")
    await ctl.finish()


@cocotb.test()
async def test_retry_limit_and_reissue(dut):
    ctl = await open_test(dut, credit_grant_delay=(10, 30))
    await ctl.write_reg("IRQ_ENABLE", ERR_BIT["RETRY_LIMIT"])
    addr = 0x0000_0031_0000
    line = line_of(addr)

    # Limit of zero
    await ctl.write_reg("RETRY_LIMIT", 0)
    ctl.home.inject(line, "retry_fail")
    ctl.ref.plan_write(addr, RESP_SLVERR, commit=False)
    check(await ctl.write_line(addr, awid=0x21) == RESP_SLVERR, "B past the retry limit is not SLVERR")
    await ctl.until(lambda: ctl.home.crd_returns == 1, 200, "CRD_RETURN for the failed line")
    check(not ctl.home.commit_of(line), "a line past the retry limit was committed")
    await ctl.cycles(5)
    check(ctl.irq() == 1, "irq_o low after the retry limit")
    await ctl.expect("ERR_STATUS", ERR_BIT["RETRY_LIMIT"])
    await ctl.expect_log("RETRY_LIMIT", 0x21, ctl.home.tag_of(line), addr)
    check(await ctl.status("CONTAIN_OPEN") == 1, "the retry limit did not open containment")
    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    await ctl.write_reg("ERR_STATUS", ERR_ALL)

    # Limit of one
    await ctl.write_reg("RETRY_LIMIT", 1)
    before = len(ctl.home.requests)
    ctl.home.inject(line, "retry")
    check(await ctl.write_line(addr, awid=0x21) == RESP_OKAY, "one RETRY under a limit of one failed")
    requests = [request for request in ctl.home.requests[before:] if request[3] == line]
    check([request[4] for request in requests] == [0, 1],
          f"expected a request and one credited reissue, saw {requests}")
    check(ctl.home.crd_returns == 1, "a used credit grant came back as CRD_RETURN")
    await ctl.expect("ERR_STATUS", 0)

    # Reads under the same two limits
    read_addr = 0x0000_0031_8000
    read_line = line_of(read_addr)
    await ctl.write_reg("RETRY_LIMIT", 0)
    ctl.home.inject(read_line, "retry", read=True)
    ctl.ref.plan_read(read_addr, RESP_SLVERR, "any")
    check(await ctl.read_line(read_addr, arid=0x22) == RESP_SLVERR,
          "R past the retry limit is not SLVERR")
    await ctl.until(lambda: ctl.home.crd_returns == 2, 200, "CRD_RETURN for the failed read")
    await ctl.cycles(5)
    await ctl.expect("ERR_STATUS", ERR_BIT["RETRY_LIMIT"])
    await ctl.expect_log("RETRY_LIMIT", 0x22, ctl.home.tag_of(read_line, read=True), read_addr)
    check(await ctl.status("CONTAIN_OPEN") == 0, "a failed read opened containment")
    await ctl.write_reg("RETRY_LIMIT", 1)
    before = len(ctl.home.requests)
    ctl.home.inject(read_line, "retry", read=True)
    check(await ctl.read_line(read_addr, arid=0x22) == RESP_OKAY, "one read RETRY under a limit of one")
    requests = [request for request in ctl.home.requests[before:] if request[3] == read_line]
    check([request[4] for request in requests] == [0, 1],
          f"expected a READ and one credited reissue, saw {requests}")
    await ctl.finish()


@cocotb.test()
async def test_late_response_after_timeout(dut):
    ctl = await open_test(dut, **FAST_HOME)
    await ctl.write_reg("IRQ_ENABLE", ERR_BIT["TIMEOUT"])
    home = ctl.home

    # Timeouts disabled
    await ctl.write_reg("TIMEOUT", 0)
    addr = 0x0000_0200_0000
    home.inject(line_of(addr), "hold")
    pending = ctl.write_nowait(addr)
    await ctl.cycles(600)
    check(not pending.is_set(), "a write timed out with TIMEOUT at zero")
    home.release()
    check(await ctl.wait_resp(pending) == RESP_OKAY, "held write after release")

    # The partial line gets GRANT_DATA late in merge builds, and a plain GRANT otherwise
    for prescale, partial in ((31, False), (63, True)):
        await ctl.write_reg("TIMEOUT", prescale)
        addr += 0x1000
        line = line_of(addr)
        start_addr = addr + 8 if partial else addr
        home.inject(line, "hold")
        ctl.ref.plan_write(start_addr, RESP_SLVERR, commit=False)
        pending = ctl.write_nowait(start_addr, ctl.data(24 if partial else LINE_BYTES), awid=0x61)
        await ctl.until(lambda: home.request_cycle(line) is not None, 200, "grant request")
        start = ctl.watch.cycle
        await ctl.until(pending.is_set, 10 * (prescale + 1), "timeout of a held grant")
        elapsed = ctl.watch.cycle - start
        period = prescale + 1
        check(3 * period - 2 <= elapsed <= 4 * period + 30,
              f"TIMEOUT {prescale}: B after {elapsed} cycles, expected {3 * period} to {4 * period}")
        check(response(pending) == RESP_SLVERR, "timed-out write is not SLVERR")
        await ctl.cycles(5)
        check(ctl.irq() == 1, "irq_o low after a timeout")
        await ctl.expect("ERR_STATUS", ERR_BIT["TIMEOUT"])
        await ctl.expect_log("TIMEOUT", 0x61, home.tag_of(line), addr)
        await ctl.write_reg("ERR_STATUS", ERR_ALL)
        check(await ctl.status("CONTAIN_OPEN") == 1, "a timed-out write did not open containment")
        await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])

        # Slot reuse during the orphan
        cancels = len(home.cancels)
        events = [ctl.write_nowait(0x0000_0300_0000 + prescale * 0x10000 + index * LINE_BYTES,
                                   awid=index % 4) for index in range(72)]
        events += [ctl.read_nowait(0x0000_0300_0000 + prescale * 0x10000 + index * LINE_BYTES,
                                   arid=8) for index in range(0, 72, 9)]
        for event in events:
            check(await ctl.wait_resp(event) == RESP_OKAY, "new traffic during an orphan")

        # The same-line write is issued after the new traffic, because it heads the
        # ordering engine while it waits for the orphan and would stall everything behind it.
        follow = ctl.write_nowait(addr, awid=0x62)
        await ctl.cycles(100)
        check(not follow.is_set(), "a same-line write finished before the late GRANT")
        check(len([request for request in home.requests if request[3] == line]) == 1,
              "a same-line request was sent while the orphan held the line")

        # Late GRANT
        home.release()
        await ctl.until(lambda: len(home.cancels) > cancels, 200, "CANCEL of the late GRANT")
        check([msg["addr"] for msg in home.cancels[cancels:]] == [line],
              "the late GRANT was not answered by exactly one CANCEL of its line")
        check(await ctl.wait_resp(follow) == RESP_OKAY, "same-line write after the orphan ended")

    # Late COMP
    await ctl.write_reg("TIMEOUT", 31)
    addr = 0x0000_0400_0000
    line = line_of(addr)
    home.inject(line, "hold_comp")
    ctl.ref.plan_write(addr, RESP_SLVERR, commit=True, complete=False)
    check(await ctl.write_line(addr, awid=0x63) == RESP_SLVERR, "late COMP gave no SLVERR")
    check(len(home.commit_of(line)) == 1, "the line whose COMP was late was not committed")
    await ctl.cycles(5)
    await ctl.expect_log("TIMEOUT", 0x63, home.commit_of(line)[0]["tag"], addr)
    check(await ctl.status("CONTAIN_OPEN") == 0, "a committed line opened containment")
    events = [ctl.write_nowait(0x0000_0500_0000 + index * LINE_BYTES, awid=5) for index in range(72)]
    for event in events:
        check(await ctl.wait_resp(event) == RESP_OKAY, "new traffic while a COMP is late")
    follow = ctl.write_nowait(addr, awid=0x63)
    await ctl.cycles(100)
    check(not follow.is_set(), "a same-line write finished before the late COMP")
    check(len(home.commit_of(line)) == 1, "a same-line commit went out before the late COMP")
    check(len([request for request in home.requests if request[3] == line]) == 1,
          "a same-line request was sent before the late COMP")
    home.release()
    check(await ctl.wait_resp(follow) == RESP_OKAY, "same-line write after the late COMP")

    # Late READ_DATA
    addr = 0x0000_0600_0000
    line = line_of(addr)
    home.inject(line, "hold", read=True)
    ctl.ref.plan_read(addr, RESP_SLVERR, "any")
    check(await ctl.read_line(addr, arid=0x64) == RESP_SLVERR, "timed-out read is not SLVERR")
    await ctl.cycles(5)
    late_tag = home.tag_of(line, read=True)
    await ctl.expect_log("TIMEOUT", 0x64, late_tag, addr)
    # Same ID as the timed-out read, which has left its ID list
    events = [ctl.read_nowait(0x0000_0700_0000 + index * LINE_BYTES, arid=(0, 1, 2, 0x64)[index % 4])
              for index in range(40)]
    for event in events:
        check(await ctl.wait_resp(event, 1_000) == RESP_OKAY, "reads while READ_DATA is late")

    # Every other tracker busy
    # The new reads are held at the home with timeouts off, so each keeps its tracker. One
    # read more than the free trackers is issued, so a freed dead tracker would take its tag.
    _, params = build_cfg_expected()
    trackers = params["RD_TRACKERS"]
    await ctl.write_reg("TIMEOUT", 0)
    first_request = len(home.requests)
    base = 0x0000_0710_0000
    for index in range(trackers):
        home.inject(line_of(base + index * LINE_BYTES), "hold", read=True)
    events = [ctl.read_nowait(base + index * LINE_BYTES, arid=index % 8) for index in range(trackers)]

    def new_reads():
        return [request for request in home.requests[first_request:] if request[1] == REQ_READ]

    await ctl.until(lambda: len(new_reads()) >= trackers - 1, 2_000, "READ on every free tracker")
    await ctl.cycles(100)
    tags = [request[2] for request in new_reads()]
    check(late_tag not in tags, f"tag {late_tag:#x} was reused while its READ_DATA was late")
    check(len(tags) == trackers - 1 and len(set(tags)) == trackers - 1,
          f"{len(tags)} READ with {len(set(tags))} tags while one of {trackers} trackers "
          "waits for late data")
    check(not any(event.is_set() for event in events), "R for a read whose READ_DATA is held")

    # Late data first
    # The dead tracker frees only now, and the last read must not see the old line.
    check(home.release_tag("dati", late_tag), "no withheld READ_DATA for the timed-out read")
    await ctl.until(lambda: len(new_reads()) == trackers, 200, "READ on the freed tracker")
    await ctl.cycles(40)
    check(not any(event.is_set() for event in events), "R for a read whose READ_DATA is held")
    home.release()
    for event in events:
        check(await ctl.wait_resp(event) == RESP_OKAY, "read behind the late READ_DATA")
    check(await ctl.read_line(addr, arid=0x64) == RESP_OKAY, "read after late READ_DATA")
    await ctl.finish()


@cocotb.test()
async def test_timeout_while_retried(dut):
    ctl = await open_test(dut, credit_grant_delay=(400, 400), **FAST_HOME)
    home = ctl.home
    await ctl.write_reg("TIMEOUT", 31)
    write_addr = 0x0000_0610_0000
    read_addr = 0x0000_0610_1000
    write_line = line_of(write_addr)
    read_line = line_of(read_addr)

    # Both requests are retried and keep ageing while the credit grants are late. The
    # read goes first, because a read stamped behind the failing write never reaches the fabric.
    home.inject(write_line, "retry")
    home.inject(read_line, "retry", read=True)
    ctl.ref.plan_write(write_addr)
    ctl.ref.plan_read(read_addr, RESP_SLVERR, "any")
    read = ctl.read_nowait(read_addr, arid=6)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)
    write = ctl.write_nowait(write_addr, awid=6)
    check(await ctl.wait_resp(write, 300) == RESP_SLVERR, "retried write did not time out")
    check(await ctl.wait_resp(read, 300) == RESP_SLVERR, "retried read did not time out")
    check(home.crd_tokens == 0 and home.stats["retries"] == 2,
          f"{home.stats['retries']} RETRY and {home.crd_tokens} credit grants before the timeouts")
    await ctl.cycles(5)
    entries = [await ctl.pop_log() for _ in range(2)]
    check(all(entry["type"] == ERR_TYPE["TIMEOUT"] for entry in entries),
          f"timeouts logged as {[fmt(entry) for entry in entries]}")

    # Each credit grant is spent on a reissue whose answer is discarded
    await ctl.until(lambda: len([request for request in home.requests if request[4]]) == 2, 600,
                    "credited reissues")
    await ctl.cycles(60)
    requests = {line: [request[4] for request in home.requests if request[3] == line]
                for line in (write_line, read_line)}
    check(requests == {write_line: [0, 1], read_line: [0, 1]},
          f"requests per line {requests}, expected one request and one credited reissue each")
    check(home.crd_returns == 0, "a credit grant came back instead of being spent")
    check([msg["addr"] for msg in home.cancels] == [write_line],
          "the grant of the reissued write was not cancelled exactly once")
    check(not home.commit_of(write_line), "the timed-out write was committed")

    # Both lines work again
    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    check(await ctl.write_line(write_addr, awid=6) == RESP_OKAY, "write after the reissue")
    check(await ctl.read_line(read_addr, arid=6) == RESP_OKAY, "read after the reissue")
    await ctl.finish()


@cocotb.test()
async def test_read_timeout_stays_dead(dut):
    ctl = await open_test(dut, **FAST_HOME)
    home = ctl.home
    prescale = 15
    period = prescale + 1
    timeout_span = 4 * period
    await ctl.write_reg("TIMEOUT", prescale)
    check(await ctl.status("RD_IDLE") == 1, "RD_IDLE low before any read")

    # R beat record
    beats = []

    def record(watch):
        signals = watch.dut
        if int(signals.s_axi_rvalid.value) and int(signals.s_axi_rready.value):
            beats.append({"cycle": watch.cycle, "id": int(signals.s_axi_rid.value),
                          "data": signals.s_axi_rdata.value.to_unsigned(),
                          "resp": int(signals.s_axi_rresp.value),
                          "last": int(signals.s_axi_rlast.value)})

    ctl.watch.checks.append(record)

    # Withheld READ_DATA
    dead_id = 0x21
    dead_addr = 0x0000_0620_0000
    dead_line = line_of(dead_addr)
    home.inject(dead_line, "hold", read=True)
    ctl.ref.plan_read(dead_addr, RESP_SLVERR, "zero")
    ar_count = ctl.watch.count["ar"]
    dead = ctl.read_nowait(dead_addr, arid=dead_id)
    await ctl.accepted("ar", ar_count + 1)
    ar_cycle = ctl.watch.last["ar"]
    check(await ctl.wait_resp(dead, 10 * timeout_span) == RESP_SLVERR,
          "the read with withheld READ_DATA is not SLVERR")
    await ctl.cycles(5)
    check(len(beats) == 1, f"{len(beats)} R beats for one timed-out single-beat read")
    timeout_beat = beats[0]
    check(timeout_beat["id"] == dead_id and timeout_beat["resp"] == RESP_SLVERR
          and timeout_beat["last"] == 1 and timeout_beat["data"] == 0,
          f"timed-out read answered by R beat {timeout_beat}, expected SLVERR, RLAST and zero data")
    elapsed = timeout_beat["cycle"] - ar_cycle
    check(3 * period - 2 <= elapsed <= timeout_span + 30,
          f"timed-out R {elapsed} cycles after AR, expected {3 * period} to {timeout_span}")
    dead_tag = home.tag_of(dead_line, read=True)
    check(dead_tag is not None, "the home saw no READ for the withheld line")

    # One timeout logged
    await ctl.expect("ERR_LOG_COUNT", 1)
    await ctl.expect("ERR_STATUS", ERR_BIT["TIMEOUT"])
    info = await ctl.read_reg("ERR_LOG_INFO")
    check(field(info, "ERR_LOG_INFO", "TYPE") == ERR_TYPE["TIMEOUT"]
          and field(info, "ERR_LOG_INFO", "ID") == dead_id
          and field(info, "ERR_LOG_INFO", "TAG") == dead_tag,
          f"first log entry 0x{info:08x} is not the timeout of tag {dead_tag:#x}")
    await ctl.write_reg("ERR_STATUS", ERR_ALL)
    check(await ctl.status("RD_IDLE") == 0,
          "RD_IDLE high while the timed-out tracker waits for its late READ_DATA")

    # Late data pattern
    # Every line the test reads is touched first, so the pattern can be checked
    # against the whole memory image before the late message is released.
    base = 0x0000_0630_0000
    rounds = 10
    ids = (dead_id, dead_id, dead_id, 0x22, 0x22, 0x07, 0x07)
    plan = [[base + (index * len(ids) + slot) * LINE_BYTES for slot in range(len(ids))]
            for index in range(rounds + 2)]
    for line_addr in [dead_addr] + [addr for group in plan for addr in group]:
        home.history.memory(line_of(line_addr))
    late_data = int.from_bytes(bytes(range(0xC0, 0x100)), "little")
    used = {image for line_addr in home.history.addresses()
            for image in home.history.versions(line_addr)}
    check(late_data not in used and late_data != 0, "late data pattern matches a line image")
    check(home.rewrite_held("dati", dead_tag, late_data),
          "no withheld READ_DATA for the timed-out read")

    async def read_round(group, what):
        first = len(beats)
        events = [ctl.read_nowait(addr, arid=arid) for addr, arid in zip(group, ids)]
        for event in events:
            check(await ctl.wait_resp(event, 2_000) == RESP_OKAY, f"read {what} is not OKAY")
        await ctl.cycles(5)
        seen = beats[first:]
        for arid in set(ids):
            want = [home.history.initial(line_of(addr))
                    for addr, read_id in zip(group, ids) if read_id == arid]
            got = [beat["data"] for beat in seen if beat["id"] == arid]
            check(got == want, f"ID {arid:#x} {what}: R data out of AR order or not its own")
        check(len(seen) == len(group), f"{len(seen)} R beats for {len(group)} reads {what}")
        check(all(beat["resp"] == RESP_OKAY and beat["last"] == 1 for beat in seen),
              f"R beats {what} carry an error or miss RLAST")

    # Live reads while the response stays withheld
    for index in range(rounds):
        start = ctl.watch.cycle
        await read_round(plan[index], f"in round {index} while READ_DATA is late")
        await ctl.until(lambda: ctl.watch.cycle - start >= timeout_span, timeout_span + 10,
                        "end of the round")
        await ctl.expect("ERR_LOG_COUNT", 1)
        await ctl.expect("ERR_STATUS", 0)
        check(await ctl.status("RD_IDLE") == 0,
              f"RD_IDLE high in round {index} while the timed-out tracker is held")
        check(len(beats) == 1 + len(ids) * (index + 1), "stray R beat while READ_DATA is late")
    held_for = ctl.watch.cycle - timeout_beat["cycle"]
    check(held_for >= 8 * timeout_span,
          f"READ_DATA withheld only {held_for} cycles, under eight timeout periods")

    # Late READ_DATA
    count = len(beats)
    check(home.release_tag("dati", dead_tag), "the withheld READ_DATA was lost")
    await ctl.cycles(100)
    check(len(beats) == count, f"{len(beats) - count} R beats after the late READ_DATA")
    check(await ctl.status("RD_IDLE") == 1, "RD_IDLE low after the late READ_DATA arrived")
    await ctl.expect("ERR_LOG_COUNT", 1)
    await ctl.expect("ERR_STATUS", 0)

    # Reads afterwards
    await read_round(plan[rounds], "after the late READ_DATA")
    await read_round(plan[rounds + 1], "on the second pass after the late READ_DATA")
    check(await ctl.read_line(dead_addr, arid=dead_id) == RESP_OKAY,
          "read of the timed-out line after its late READ_DATA")
    check(beats[-1]["data"] == home.history.initial(dead_line),
          "the timed-out line reads back other data than its own")
    check(all(beat["data"] != late_data for beat in beats), "late READ_DATA reached an R beat")
    await ctl.expect_log("TIMEOUT", dead_id, dead_tag, dead_addr)
    await ctl.expect("ERR_LOG_COUNT", 0)
    await ctl.finish()


@cocotb.test()
async def test_error_log_overflow(dut):
    ctl = await open_test(dut)
    await ctl.write_reg("IRQ_ENABLE", ERR_BIT["LOG_OVERFLOW"])
    ctl.home.error_delay = (3, 3)
    base = 0x0000_0808_0000
    count = 10
    for index in range(count):
        addr = base + index * 0x1000
        ctl.home.inject(line_of(addr), "error", read=True)
        ctl.ref.plan_read(addr, RESP_SLVERR, "zero")
        check(await ctl.read_line(addr, arid=index) == RESP_SLVERR, f"read error {index}")
    await ctl.cycles(5)
    depth = HDR["ERR_LOG_DEPTH"]
    await ctl.expect("ERR_LOG_COUNT", depth)
    await ctl.expect("ERR_STATUS", ERR_BIT["FABRIC"] | ERR_BIT["LOG_OVERFLOW"])
    check(ctl.irq() == 1, "irq_o low with LOG_OVERFLOW enabled")

    # Oldest eight entries
    for index in range(depth):
        addr = base + index * 0x1000
        await ctl.expect_log("FABRIC", index, ctl.home.tag_of(line_of(addr), read=True), addr)
    await ctl.expect("ERR_LOG_COUNT", 0)
    await ctl.write_reg("ERR_STATUS", ERR_BIT["LOG_OVERFLOW"])
    await ctl.expect("ERR_STATUS", ERR_BIT["FABRIC"])
    await ctl.cycles(3)
    check(ctl.irq() == 0, "irq_o high after LOG_OVERFLOW cleared")
    await ctl.finish()


@cocotb.test()
async def test_error_log_same_cycle(dut):
    ctl = await open_test(dut, **FAST_HOME)
    home = ctl.home
    comp_addr = 0x0000_0909_0000
    error_addr = 0x0000_0909_1000
    poison_addr = 0x0000_0909_2000

    # COMP with error, read ERROR and poisoned READ_DATA leave the home together
    home.inject(line_of(comp_addr), "hold_comp_error")
    home.inject(line_of(error_addr), "hold_error", read=True)
    home.inject(line_of(poison_addr), "hold_poison", read=True)
    ctl.ref.plan_write(comp_addr, RESP_SLVERR, commit=True)
    ctl.ref.plan_read(error_addr, RESP_SLVERR, "zero")
    ctl.ref.plan_read(poison_addr, RESP_SLVERR, "home")
    write = ctl.write_nowait(comp_addr, awid=1)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 1)
    failed_read = ctl.read_nowait(error_addr, arid=2)
    poisoned_read = ctl.read_nowait(poison_addr, arid=3)
    await ctl.until(lambda: len(home.held) == 3, 300, "three withheld messages")
    together = []
    ctl.watch.checks.append(lambda watch: together.append(watch.cycle) if all(
        int(getattr(dut, lane).value) for lane in ("rspa_valid", "rspc_valid", "dati_valid"))
        else None)
    home.release()
    check(await ctl.wait_resp(write) == RESP_SLVERR, "write whose COMP has an error")
    check(await ctl.wait_resp(failed_read) == RESP_SLVERR, "read that got ERROR")
    check(await ctl.wait_resp(poisoned_read) == RESP_SLVERR, "read that got poison")
    check(together, "the three messages did not arrive in one cycle")

    # Three entries, in any order
    await ctl.cycles(5)
    await ctl.expect("ERR_LOG_COUNT", 3)
    await ctl.expect("ERR_STATUS", ERR_BIT["FABRIC"] | ERR_BIT["POISON"])
    want = {(ERR_TYPE["FABRIC"], 1, home.commit_of(line_of(comp_addr))[0]["tag"], comp_addr),
            (ERR_TYPE["FABRIC"], 2, home.tag_of(line_of(error_addr), read=True), error_addr),
            (ERR_TYPE["POISON"], 3, home.tag_of(line_of(poison_addr), read=True), poison_addr)}
    seen = set()
    for _ in range(3):
        entry = await ctl.pop_log()
        check(entry["valid"] == 1, "log entry not valid")
        seen.add((entry["type"], entry["id"], entry["tag"], entry["addr"]))
    check(seen == want, f"log holds {sorted(seen)}, expected {sorted(want)}")
    await ctl.finish()


@cocotb.test()
async def test_errors_under_traffic(dut):
    ctl = await open_test(dut, snoop_rate=0.02, retry_rate=0.05, **FAST_HOME)
    home = ctl.home
    rng = ctl.rng
    await ctl.write_reg("IRQ_ENABLE", ERR_BIT["FABRIC"])
    write_base = 0x0000_3000_0000
    read_base = 0x0000_3800_0000
    count = 120
    comp_errors = set(rng.sample(range(count), 3))
    read_faults = dict(zip(rng.sample(range(0, count, 2), 3), ("error", "error", "poison")))
    want = set()
    events = []

    # Writes of one to four lines, one COMP error each in three of them
    for index in range(count):
        addr = write_base + index * 0x400
        lines = rng.randint(1, 4)
        awid = rng.randrange(8)
        if index in comp_errors:
            line = line_of(addr) + rng.randrange(lines)
            home.inject(line, "comp_error")
            ctl.ref.plan_write(addr, RESP_SLVERR, commit=True)
            want.add(("comp", awid, line))
        relaxed = bool(ctl.env.relaxed_en) and rng.random() < 0.3
        events.append(ctl.write_nowait(addr, ctl.data(lines * LINE_BYTES), awid, relaxed))

        # Reads of fresh lines, which may fail, and of lines written before
        arid = rng.randrange(8)
        if index % 2 == 0:
            read_addr = read_base + index * 0x1000
            action = read_faults.get(index)
            if action:
                home.inject(line_of(read_addr), action, read=True)
                ctl.ref.plan_read(read_addr, RESP_SLVERR, "zero" if action == "error" else "home")
                want.add((action, arid, line_of(read_addr)))
            events.append(ctl.read_nowait(read_addr, LINE_BYTES, arid))
        else:
            events.append(ctl.read_nowait(write_base + rng.randrange(index) * 0x400,
                                          2 * LINE_BYTES, arid))
    for event in events:
        await ctl.wait_resp(event, 20_000, "traffic with errors")
    await ctl.cycles(10)

    # One log entry per error, no overflow
    check(ctl.irq() == 1, "irq_o low with FABRIC set")
    await ctl.expect("ERR_STATUS", ERR_BIT["FABRIC"] | ERR_BIT["POISON"])
    await ctl.expect("ERR_LOG_COUNT", len(want))
    expected = set()
    for kind, axi_id, line in want:
        if kind == "comp":
            expected.add((ERR_TYPE["FABRIC"], axi_id, home.commit_of(line)[0]["tag"], line * LINE_BYTES))
        else:
            expected.add((ERR_TYPE["FABRIC" if kind == "error" else "POISON"], axi_id,
                          home.tag_of(line, read=True), line * LINE_BYTES))
    seen = set()
    for _ in range(len(want)):
        entry = await ctl.pop_log()
        seen.add((entry["type"], entry["id"], entry["tag"], entry["addr"]))
    check(seen == expected, f"log holds {sorted(seen)}, expected {sorted(expected)}")
    check(home.stats["retries"] > 0 and home.stats["snoops"] > 0, "no retries or snoops happened")
    await ctl.finish()


# ============================================================================
# Containment
# ============================================================================

@cocotb.test()
async def test_contain_clear_with_writes_waiting(dut):
    ctl = await open_test(dut, grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10))
    home = ctl.home
    lines = {name: 0x0000_0C00_0000 + index * 0x1000 for index, name in enumerate("ABCDEFGH")}

    # Sequence 1
    check(await ctl.write_line(lines["A"]) == RESP_OKAY, "first strict write")

    # Sequences 2 and 3, read stamped 3
    home.inject(line_of(lines["B"]), "hold_error")
    ctl.ref.plan_write(lines["B"])
    ctl.ref.plan_write(lines["C"])
    ctl.ref.plan_read(lines["C"], RESP_SLVERR, "zero")
    failing = ctl.write_nowait(lines["B"], awid=1)
    younger = ctl.write_nowait(lines["C"], awid=2)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 2)
    stamped = ctl.read_nowait(lines["C"], arid=3)
    await ctl.until(lambda: ctl.granted(line_of(lines["C"])), 300, "grant of the younger write")
    await ctl.cycles(20)
    check(not home.commit_of(line_of(lines["C"])), "a strict write passed an older uncommitted one")
    check(not (failing.is_set() or younger.is_set() or stamped.is_set()),
          "a response came before the ERROR")

    home.release()
    check(await ctl.wait_resp(failing) == RESP_SLVERR, "failing write")
    check(await ctl.wait_resp(younger) == RESP_SLVERR, "younger strict write in the window")
    check(await ctl.wait_resp(stamped) == RESP_SLVERR, "read stamped in the window")
    check(any(msg["addr"] == line_of(lines["C"]) for msg in home.cancels),
          "the granted younger write sent no CANCEL")
    check(await ctl.status("CONTAIN_OPEN") == 1, "containment not open")
    await ctl.expect("CONTAIN_FIRST", 2)

    # Relaxed write in the window
    check(await ctl.write_line(lines["H"], relaxed=True) == RESP_OKAY, "relaxed write in the window")

    # Clear while sequence 4 waits
    home.inject(line_of(lines["D"]), "hold")
    ctl.ref.plan_write(lines["D"])
    ctl.ref.plan_read(lines["D"], RESP_SLVERR, "zero")
    waiting = ctl.write_nowait(lines["D"], awid=1)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 1)
    waiting_read = ctl.read_nowait(lines["D"], arid=4)
    await ctl.until(lambda: home.request_cycle(line_of(lines["D"])) is not None, 200, "request")
    await ctl.cycles(20)
    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    check(await ctl.status("CONTAIN_OPEN") == 0, "containment open after the clear")
    await ctl.expect("CONTAIN_LAST", 4)

    # Traffic after the clear
    fresh_read = ctl.read_nowait(lines["F"], arid=5)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)
    after = ctl.write_nowait(lines["E"], awid=6)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 1)
    behind = ctl.read_nowait(lines["E"], arid=7)
    check(await ctl.write_line(lines["G"], awid=8, relaxed=True) == RESP_OKAY, "relaxed write")
    await ctl.cycles(20)
    early = [name for name, event in (("write 4", waiting), ("read after clear", fresh_read),
                                      ("write 5", after), ("read stamped 5", behind))
             if event.is_set()]
    check(not early, f"{early} answered while strict write 4 waits for its grant")

    home.release()
    check(await ctl.wait_resp(waiting) == RESP_SLVERR, "strict write numbered up to the clear")
    check(await ctl.wait_resp(waiting_read) == RESP_SLVERR, "read stamped before the clear")
    check(await ctl.wait_resp(fresh_read) == RESP_OKAY, "read accepted after the clear")
    check(await ctl.wait_resp(after) == RESP_OKAY, "strict write accepted after the clear")
    check(await ctl.wait_resp(behind) == RESP_OKAY, "read behind the new strict write")
    for name in "BCD":
        check(not home.commit_of(line_of(lines[name])), f"failed line {name} was committed")
    check(any(msg["addr"] == line_of(lines["D"]) for msg in home.cancels),
          "the late grant of a window line got no CANCEL")
    await ctl.finish()


@cocotb.test()
async def test_read_after_contain_clear(dut):
    ctl = await open_test(dut, grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10))
    home = ctl.home
    env = ctl.env
    base = 0x0000_0C80_0000
    check(await ctl.write_line(base) == RESP_OKAY, "first strict write")

    # Older reads held on R
    env.axi_read.r_channel.pause = True
    older = [ctl.read_nowait(base + 0x10000 + index * 0x1000, 16 * LINE_BYTES, arid=1)
             for index in range(4)]
    await ctl.accepted("ar", ctl.watch.count["ar"] + 4)

    # Sequence 2 and a read stamped 2
    failed_addr = base + 0x1000
    stamped_addr = base + 0x2000
    home.inject(line_of(failed_addr), "hold_error")
    ctl.ref.plan_write(failed_addr)
    failing = ctl.write_nowait(failed_addr, awid=2)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 1)
    ctl.ref.plan_read(stamped_addr, RESP_SLVERR, "zero")
    stamped = ctl.read_nowait(stamped_addr, arid=2)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)
    await ctl.cycles(20)
    home.release()
    check(await ctl.wait_resp(failing) == RESP_SLVERR, "failing strict write")
    check(await ctl.status("CONTAIN_OPEN") == 1, "containment not open")
    check(not stamped.is_set(), "a read completed while R was held")

    # Clear with the read waiting
    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    await ctl.expect("CONTAIN_FIRST", 2)
    await ctl.expect("CONTAIN_LAST", 2)
    after_read = ctl.read_nowait(base + 0x3000, arid=3)
    await ctl.accepted("ar", ctl.watch.count["ar"] + 1)
    after_write = ctl.write_nowait(base + 0x4000, awid=3)
    check(await ctl.wait_resp(after_write) == RESP_OKAY, "strict write after the clear")
    env.axi_read.r_channel.pause = False
    for event in older:
        check(await ctl.wait_resp(event) == RESP_OKAY, "read older than the window")
    check(await ctl.wait_resp(stamped) == RESP_SLVERR, "read stamped in the window, held at the clear")
    check(await ctl.wait_resp(after_read) == RESP_OKAY, "read accepted after the clear")
    check(not home.commit_of(line_of(failed_addr)), "the failed line was committed")
    await ctl.finish()


@cocotb.test()
async def test_contain_retried_line(dut):
    ctl = await open_test(dut, grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10),
                          credit_grant_delay=(400, 400))
    home = ctl.home
    failed_addr = 0x0000_0B00_0000
    retried_addr = 0x0000_0B00_1000
    retried_line = line_of(retried_addr)

    # Sequence 2 is retried and waits for its credit grant when sequence 1 fails
    home.inject(line_of(failed_addr), "hold_error")
    home.inject(retried_line, "retry")
    ctl.ref.plan_write(failed_addr)
    ctl.ref.plan_write(retried_addr)
    failing = ctl.write_nowait(failed_addr, awid=1)
    retried = ctl.write_nowait(retried_addr, awid=2)
    await ctl.until(lambda: home.stats["retries"] == 1, 200, "RETRY of sequence 2")
    await ctl.cycles(20)
    home.release()
    check(await ctl.wait_resp(failing) == RESP_SLVERR, "failing strict write")
    check(await ctl.wait_resp(retried, 1_000) == RESP_SLVERR, "retried line in the window")
    await ctl.cycles(100)

    # The credit grant is either returned unused, or used by a reissue whose grant is cancelled
    requests = [request for request in home.requests if request[3] == retried_line]
    cancels = [msg for msg in home.cancels if msg["addr"] == retried_line]
    returned = [request[4] for request in requests] == [0] and home.crd_returns == 1 and not cancels
    reissued = ([request[4] for request in requests] == [0, 1] and home.crd_returns == 0
                and len(cancels) == 1)
    check(returned or reissued, f"contained retried line: requests {requests}, "
                                f"{home.crd_returns} CRD_RETURN, {len(cancels)} CANCEL")
    ctl.env.log.info("contained retried line %s", "returned its credit grant" if returned
                     else "reissued and cancelled its grant")
    check(not home.commit_of(retried_line), "the contained line was committed")

    # Its record has ended, so the line takes a new write
    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    if returned:
        ctl.ref.drop(retried_line, "containment", ctl.env.cycle)
    check(await ctl.write_line(retried_addr, awid=2) == RESP_OKAY, "same-line write after the clear")
    await ctl.finish()


@cocotb.test()
async def test_snoop_meets_queued_cancel(dut):
    ctl = await open_test(dut, grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10),
                          rx_depth=2)
    home = ctl.home
    failed_addr = 0x0000_0B80_0000
    granted_addr = 0x0000_0B80_1000
    granted_line = line_of(granted_addr)

    # The two requests spend both REQ.W credits, and none come back
    home.cfg.starve.add("reqw")
    home.cfg.starve_until = 1 << 40
    home.inject(line_of(failed_addr), "hold_error")
    ctl.ref.plan_write(failed_addr)
    ctl.ref.plan_write(granted_addr)
    failing = ctl.write_nowait(failed_addr, awid=1)
    granted = ctl.write_nowait(granted_addr, awid=2)
    await ctl.until(lambda: ctl.granted(granted_line), 300, "grant of sequence 2")

    # Containment fails the granted line, whose CANCEL cannot leave
    home.release()
    check(await ctl.wait_resp(failing) == RESP_SLVERR, "failing strict write")
    check(await ctl.wait_resp(granted) == RESP_SLVERR, "granted strict write in the window")
    await ctl.cycles(20)
    check(not home.cancels, "a CANCEL left without a REQ.W credit")

    # Snoop, then return the credits
    home.snoop_line(granted_line)
    await ctl.until(lambda: home.snoop_responses, 40, "answer to the snoop")
    status = home.snoop_responses[0][2]
    await ctl.cycles(20)
    home.cfg.starve.discard("reqw")
    home.cfg.starve_until = 0
    await ctl.cycles(60)
    cancels = [msg for msg in home.cancels if msg["addr"] == granted_line]

    # A queued CANCEL is dropped for CANCELLED, a presented one leaves after RELEASED
    if status == 1:
        check(not cancels, "CANCEL sent after CANCELLED, so the grant was released twice")
    else:
        check(len(cancels) == 1, f"RELEASED with {len(cancels)} CANCEL messages afterwards")
    ctl.env.log.info("snoop answer %s", "CANCELLED" if status else "RELEASED with CANCEL")
    check(not home.commit_of(granted_line), "the contained line was committed")
    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    if status == 1:
        ctl.ref.drop(granted_line, "CANCELLED", ctl.env.cycle)
    check(await ctl.write_line(granted_addr, awid=2) == RESP_OKAY, "same-line write afterwards")
    await ctl.finish()


@cocotb.test()
async def test_second_contain_window(dut):
    ctl = await open_test(dut, **FAST_HOME)
    home = ctl.home
    base = 0x0000_0CC0_0000
    clear = HDR["CTRL_CONTAIN_CLEAR_MASK"]

    # First window, sequence 1 only
    home.inject(line_of(base), "error")
    ctl.ref.plan_write(base)
    check(await ctl.write_line(base) == RESP_SLVERR, "sequence 1")
    await ctl.expect("CONTAIN_FIRST", 1)
    await ctl.write_reg("CTRL", clear)
    await ctl.expect("CONTAIN_LAST", 1)
    check(await ctl.write_line(base + 0x1000) == RESP_OKAY, "sequence 2")

    # Second window from sequence 3, with sequence 4 and a read inside it
    home.inject(line_of(base + 0x2000), "error")
    ctl.ref.plan_write(base + 0x2000)
    check(await ctl.write_line(base + 0x2000) == RESP_SLVERR, "sequence 3")
    check(await ctl.status("CONTAIN_OPEN") == 1, "second window not open")
    await ctl.expect("CONTAIN_FIRST", 3)
    ctl.ref.plan_write(base + 0x3000)
    check(await ctl.write_line(base + 0x3000) == RESP_SLVERR, "sequence 4 in the second window")
    ctl.ref.plan_read(base + 0x1000, RESP_SLVERR, "zero")
    check(await ctl.read_line(base + 0x1000) == RESP_SLVERR, "read stamped 4")
    await ctl.write_reg("CTRL", clear)
    check(await ctl.status("CONTAIN_OPEN") == 0, "second window still open")
    await ctl.expect("CONTAIN_FIRST", 3)
    await ctl.expect("CONTAIN_LAST", 4)

    # The epoch has toggled twice, and reads and writes proceed
    check(await ctl.read_line(base + 0x1000) == RESP_OKAY, "read after the second clear")
    check(await ctl.write_line(base + 0x4000) == RESP_OKAY, "sequence 5")
    check(await ctl.read_line(base + 0x4000) == RESP_OKAY, "read of sequence 5")
    for addr in (base, base + 0x2000, base + 0x3000):
        check(not home.commit_of(line_of(addr)), f"failed line 0x{addr:x} was committed")
    await ctl.finish()


@cocotb.test()
async def test_error_inside_burst(dut):
    ctl = await open_test(dut, grant_latency=(8, 12), read_latency=(5, 10), comp_latency=(5, 10))
    home = ctl.home
    addr = 0x0000_0CE0_0000
    lines = [line_of(addr) + index for index in range(4)]

    # The second line of a four-line strict burst gets ERROR, the first commits
    home.error_delay = (2, 2)
    home.inject(lines[1], "error")
    ctl.ref.plan_write(addr, RESP_SLVERR, commit=[True, False, False, False])
    ctl.ref.plan_read(addr + 2 * LINE_BYTES, RESP_SLVERR, "zero")
    burst = ctl.write_nowait(addr, ctl.data(4 * LINE_BYTES), awid=4)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 1)
    stamped = ctl.read_nowait(addr + 2 * LINE_BYTES, arid=4)
    check(await ctl.wait_resp(burst) == RESP_SLVERR, "burst with a failed line")
    check(await ctl.wait_resp(stamped) == RESP_SLVERR, "read stamped at the burst")
    check(len(home.commit_of(lines[0])) == 1, "the line ahead of the failure did not commit")
    for line in lines[1:]:
        check(not home.commit_of(line), f"line 0x{line:x} at or behind the failure committed")
    check(await ctl.status("CONTAIN_OPEN") == 1, "containment not open")
    await ctl.expect("CONTAIN_FIRST", 1)
    await ctl.expect_log("FABRIC", 4, home.tag_of(lines[1]), addr + LINE_BYTES)

    # After the clear the same lines take a new burst
    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    check(await ctl.write_line(addr, ctl.data(4 * LINE_BYTES), awid=4) == RESP_OKAY,
          "burst after the clear")
    check(await ctl.read_line(addr, 4 * LINE_BYTES, arid=4) == RESP_OKAY, "read of the new burst")
    await ctl.finish()


@cocotb.test()
async def test_relaxed_fail_then_strict_flag(dut):
    ctl = await open_test(dut, grant_latency=(5, 10), read_latency=(5, 10), comp_latency=(5, 10))
    home = ctl.home
    data_addr = 0x0000_0D00_0000
    flag_addr = 0x0000_0D00_1000

    home.inject(line_of(data_addr), "hold_error")
    ctl.ref.plan_write(data_addr)
    ctl.ref.plan_write(flag_addr)
    ctl.ref.plan_read(flag_addr, RESP_SLVERR, "zero")
    data = ctl.write_nowait(data_addr, awid=1, relaxed=True)
    flag = ctl.write_nowait(flag_addr, awid=2)
    await ctl.accepted("aw", ctl.watch.count["aw"] + 2)
    reader = ctl.read_nowait(flag_addr, arid=3)
    await ctl.until(lambda: ctl.granted(line_of(flag_addr)), 300, "grant of the flag")
    await ctl.cycles(20)
    check(not home.commit_of(line_of(flag_addr)), "the flag committed ahead of its data")

    home.release()
    check(await ctl.wait_resp(data) == RESP_SLVERR, "failed relaxed data write")
    check(await ctl.wait_resp(flag) == RESP_SLVERR, "strict flag behind failed data")
    check(await ctl.wait_resp(reader) == RESP_SLVERR, "read of the flag behind failed data")
    check(not home.commit_of(line_of(flag_addr)), "the flag became visible without its data")
    check(await ctl.status("CONTAIN_OPEN") == 1, "containment not open")
    await ctl.expect("CONTAIN_FIRST", 1)

    await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    check(await ctl.write_line(data_addr, relaxed=True) == RESP_OKAY, "data write after the clear")
    check(await ctl.write_line(flag_addr) == RESP_OKAY, "flag write after the clear")
    check(await ctl.read_line(flag_addr) == RESP_OKAY, "flag read after the clear")
    await ctl.finish()


# ============================================================================
# Rejected bursts and reuse of a failed line
# ============================================================================

@cocotb.test()
async def test_rejected_bursts_then_read(dut):
    ctl = await open_test(dut)
    addr = 0x0000_0E00_0000
    line = line_of(addr)

    check(await ctl.write_line(addr, ctl.data(2 * LINE_BYTES), awid=4, burst=AxiBurstType.FIXED)
          == RESP_SLVERR, "FIXED write is not SLVERR")
    check(await ctl.read_line(addr, 2 * LINE_BYTES, arid=4) == RESP_OKAY,
          "read behind a FIXED write")
    ctl.ref.plan_read(addr, RESP_SLVERR, "zero")
    check(await ctl.read_line(addr, 2 * LINE_BYTES, arid=4, burst=AxiBurstType.FIXED)
          == RESP_SLVERR, "FIXED read is not SLVERR")
    check(not any(request[3] == line and request[1] != 5 for request in ctl.home.requests),
          "a rejected write reached the fabric")
    check(not ctl.home.commit_of(line), "a rejected write was committed")
    await ctl.expect("ERR_STATUS", 0)
    await ctl.expect("ERR_LOG_COUNT", 0)
    check(await ctl.status("CONTAIN_OPEN") == 0, "a rejected burst opened containment")
    check(await ctl.write_line(addr + LINE_BYTES, awid=4) == RESP_OKAY, "strict write after FIXED")
    await ctl.finish()


@cocotb.test()
async def test_error_then_same_line_write(dut):
    ctl = await open_test(dut, **FAST_HOME)
    check(ctl.env.relaxed_en, "this test needs relaxed ordering")
    home = ctl.home
    await ctl.write_reg("TIMEOUT", 31)

    # A relaxed follower runs while the window is open, so no clear is needed first.
    for index, action in enumerate(("error", "retry_fail", "hold")):
        addr = 0x0000_0F00_0000 + index * 0x1000
        line = line_of(addr)
        await ctl.write_reg("RETRY_LIMIT", 0 if action == "retry_fail" else 8)
        home.inject(line, action)
        ctl.ref.plan_write(addr)
        first = ctl.write_nowait(addr, awid=1)
        second = ctl.write_nowait(addr, awid=2, relaxed=True)
        check(await ctl.wait_resp(first) == RESP_SLVERR, f"{action}: first write")
        if action == "hold":
            await ctl.cycles(30)
            check(not second.is_set(), "hold: the follower passed the orphan")
            home.release()
        check(await ctl.wait_resp(second, 2_000) == RESP_OKAY, f"{action}: same-line write")
        check(len(home.commit_of(line)) == 1, f"{action}: expected one commit of the line")
        await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
    await ctl.until(lambda: home.crd_returns == 1, 200, "CRD_RETURN of the failed line")
    await ctl.finish()


# ============================================================================
# Quiesce
# ============================================================================

async def quiesce_case(dut, by_register, write_count):
    ctl = await open_test(dut, grant_latency=(40, 80), snoop_rate=0.2, enforce_snoop_bound=True)
    home = ctl.home
    env = ctl.env
    dut.quiesce_req.value = 0

    # AW accepted, W held
    env.axi_write.w_channel.pause = True
    env.axi_write.w_channel.queue_occupancy_limit = -1
    writes = [ctl.write_nowait(0x0000_1000_0000 + index * 0x400, ctl.data(4 * LINE_BYTES),
                               awid=index % 3) for index in range(write_count)]
    reads = [ctl.read_nowait(0x0000_1000_0000 + index * 0x400, 2 * LINE_BYTES, arid=4)
             for index in range(3)]
    await ctl.until(lambda: ctl.watch.count["aw"] >= 1 and ctl.watch.count["ar"] == 3, 200,
                    "AW and AR acceptance")
    await ctl.cycles(20)
    taken = ctl.watch.count["aw"]
    if write_count <= 2:
        check(taken == write_count, f"{taken} of {write_count} AWs accepted with W held")

    # Request quiesce
    if by_register:
        await ctl.write_reg("CTRL", HDR["CTRL_QUIESCE_MASK"])
    else:
        dut.quiesce_req.value = 1
    requested = ctl.watch.cycle
    state = {"blocked": False}
    snoops = home.stats["snoops"]

    def no_acceptance(watch):
        if watch.cycle - requested > 3 and not state["blocked"]:
            if watch.last.get("aw", 0) > requested + 3 or watch.last.get("ar", 0) > requested + 3:
                raise AssertionError(f"cycle {watch.cycle}: AW or AR accepted during quiesce")

    def ack_only_when_drained(watch):
        if int(dut.quiesce_ack.value) and not state["blocked"]:
            if (any(ctl.ref.b_pending.values()) or any(ctl.ref.r_pending.values())
                    or home.busy()):
                raise AssertionError(f"cycle {watch.cycle}: quiesce_ack with traffic in flight")

    def w_after_aw(watch):
        if watch.count["w"] > 4 * watch.count["aw"]:
            raise AssertionError(f"cycle {watch.cycle}: W beat {watch.count['w']} taken with "
                                 f"{watch.count['aw']} AWs of four beats accepted")

    ctl.watch.checks += [no_acceptance, ack_only_when_drained, w_after_aw]
    check(ctl.watch.count["aw"] == taken, "AW accepted while quiesce was being requested")
    w_before = ctl.watch.count["w"]
    await ctl.cycles(5)
    env.axi_write.w_channel.pause = False

    # Drain with new AR waiting
    late_read = ctl.read_nowait(0x0000_1100_0040, arid=7)
    await ctl.until(lambda: int(dut.quiesce_ack.value), 3_000, "quiesce_ack")
    check(ctl.watch.count["w"] - w_before == 4 * taken,
          f"{ctl.watch.count['w'] - w_before} W beats taken during quiesce, expected {4 * taken}")
    for event in writes[:taken] + reads:
        check(event.is_set(), "quiesce_ack before every accepted transfer was answered")
        check(response(event) == RESP_OKAY, "a transfer failed across quiesce")
    check(home.stats["snoops"] > snoops, "no snoop was answered while quiescing")
    waiting = writes[taken:] + [late_read]
    check(not any(event.is_set() for event in waiting), "a new transfer ran during quiesce")
    status = await ctl.read_reg("STATUS")
    for name in ("QUIESCE_ACK", "WR_IDLE", "RD_IDLE"):
        check(field(status, "STATUS", name) == 1, f"STATUS.{name} clear while quiesced")
    await ctl.cycles(30)
    check(int(dut.quiesce_ack.value) == 1, "quiesce_ack dropped while requested")
    check(not any(event.is_set() for event in waiting), "a new transfer ran during quiesce")

    # Release
    state["blocked"] = True
    if by_register:
        await ctl.write_reg("CTRL", 0)
    else:
        dut.quiesce_req.value = 0
    await ctl.until(lambda: not int(dut.quiesce_ack.value), 10, "quiesce_ack drop")
    for event in waiting:
        check(await ctl.wait_resp(event) == RESP_OKAY, "transfer held by quiesce")
    check(await ctl.status("QUIESCE_ACK") == 0, "STATUS.QUIESCE_ACK set after release")
    await ctl.finish()


@cocotb.test()
async def test_quiesce_by_pin(dut):
    await quiesce_case(dut, by_register=False, write_count=2)


@cocotb.test()
async def test_quiesce_by_register(dut):
    await quiesce_case(dut, by_register=True, write_count=2)


@cocotb.test()
async def test_quiesce_with_aw_waiting(dut):
    await quiesce_case(dut, by_register=False, write_count=6)


# ============================================================================
# Quiesce request meeting the address channels
# ============================================================================

# A request episode is measured in rising edges. Sample k is taken at the falling edge
# before edge k, so it holds the values that edge k samples.
ACK_EARLIEST = 2
ACK_AFTER_DRAIN = 16
QUIESCE_OFFSETS = (0, 1, 2, 3)


class QuiesceProbe:
    """Per-edge record of the ports that the quiesce rules name, and the checks on them."""

    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.register = 0
        self.request = []
        self.ack = []
        self.awready = []
        self.arready = []
        self.awvalid = []
        self.events = {name: [] for name in ("aw", "ar", "w", "b", "r", "rlast", "reqw_grant",
                                              "reqw", "reqr", "dato", "snp", "rsps", "cancelled",
                                              "rspc", "read_data", "apb")}
        self.aw_beats = []
        self.apb_reads = []
        self.access = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        ctrl = offset("CTRL")
        quiesce_bit = HDR["CTRL_QUIESCE_MASK"]
        while True:
            await FallingEdge(dut.clk)
            self.edge += 1
            edge = self.edge
            in_reset = not int(dut.rst_n.value)

            # Register source, set by the CTRL write that completes at this edge
            psel = int(dut.apb_psel.value)
            penable = int(dut.apb_penable.value)
            if psel and penable and self.access is None:
                self.access = (edge, int(dut.quiesce_ack.value))
            if psel and penable and int(dut.apb_pready.value):
                self.events["apb"].append(edge)
                address = int(dut.apb_paddr.value) & ~3
                if int(dut.apb_pwrite.value):
                    if address == ctrl and int(dut.apb_pstrb.value) & 1:
                        self.register = int(dut.apb_pwdata.value) & quiesce_bit
                else:
                    self.apb_reads.append((address, self.access[0], self.access[1],
                                           int(dut.apb_prdata.value)))
                self.access = None
            self.request.append(int(dut.quiesce_req.value) | int(bool(self.register)))
            self.ack.append(0 if in_reset else int(dut.quiesce_ack.value))
            self.awready.append(0 if in_reset else int(dut.s_axi_awready.value))
            self.arready.append(0 if in_reset else int(dut.s_axi_arready.value))
            self.awvalid.append(0 if in_reset else int(dut.s_axi_awvalid.value))
            if in_reset:
                continue

            # AXI handshakes
            if int(dut.s_axi_awvalid.value) and int(dut.s_axi_awready.value):
                self.events["aw"].append(edge)
                self.aw_beats.append((edge, int(dut.s_axi_awlen.value) + 1))
            if int(dut.s_axi_arvalid.value) and int(dut.s_axi_arready.value):
                self.events["ar"].append(edge)
            if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
                self.events["w"].append(edge)
            if int(dut.s_axi_bvalid.value) and int(dut.s_axi_bready.value):
                self.events["b"].append(edge)
            if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
                self.events["r"].append(edge)
                if int(dut.s_axi_rlast.value):
                    self.events["rlast"].append(edge)

            # Fabric lanes
            if int(dut.reqw_valid.value):
                self.events["reqw"].append(edge)
                if int(dut.reqw_op.value) in (REQ_GRANT_FULL, REQ_GRANT_PART):
                    self.events["reqw_grant"].append(edge)
            if int(dut.reqr_valid.value):
                self.events["reqr"].append(edge)
            if int(dut.dato_valid.value):
                self.events["dato"].append(edge)
            if int(dut.snp_valid.value):
                self.events["snp"].append(edge)
            if int(dut.rsps_valid.value):
                self.events["rsps"].append(edge)
                if int(dut.rsps_status.value) == SNP_CANCELLED:
                    self.events["cancelled"].append(edge)
            if int(dut.rspc_valid.value):
                self.events["rspc"].append(edge)
            if int(dut.dati_valid.value) and int(dut.dati_op.value) == DATI_READ_DATA:
                self.events["read_data"].append(edge)

    def level(self, edge):
        return self.request[edge - 1] if edge >= 1 else 0

    def ack_at(self, edge):
        return self.ack[edge - 1]

    def count(self, name, first, last):
        return len([edge for edge in self.events[name] if first <= edge <= last])

    def episodes(self):
        """(R, D) of every request; D is None while the request is still high."""
        found = []
        rise = None
        for edge in range(1, self.edge + 1):
            if self.level(edge) and rise is None:
                rise = edge
            elif not self.level(edge) and rise is not None:
                found.append((rise, edge))
                rise = None
        if rise is not None:
            found.append((rise, None))
        return found

    def check_always(self):
        """Rules that hold in every cycle, whatever the request."""
        problems = []
        for edge in range(1, self.edge + 1):
            if self.ack_at(edge) and (self.awready[edge - 1] or self.arready[edge - 1]):
                problems.append(f"edge {edge}: quiesce_ack_o high with AWREADY or ARREADY high")
                break
        beats = 0
        taken = iter(self.aw_beats)
        pending = next(taken, None)
        for edge in self.events["w"]:
            while pending is not None and pending[0] <= edge:
                beats += pending[1]
                pending = next(taken, None)
            if self.count("w", 1, edge) > beats:
                problems.append(f"edge {edge}: W beat taken beyond the beats of the AWs accepted")
                break
        for edge in range(1, self.edge + 1):
            if self.ack_at(edge) and any(edge in self.events[name] for name in ("reqw", "reqr", "dato")):
                problems.append(f"edge {edge}: REQ.W, REQ.R or DAT.O sent while quiesce_ack_o was high")
                break
        for edge in self.events["cancelled"]:
            if self.ack_at(edge):
                problems.append(f"edge {edge}: snoop answered CANCELLED while quiesce_ack_o was high")
        return problems

    def check_episode(self, rise, drop):
        """Rules of one request from its edge R to its edge D."""
        problems = []
        what = f"request R={rise} D={drop}"
        end = drop if drop is not None else self.edge

        # No AW or AR after R, readies low from R+1 to D
        for name in ("aw", "ar"):
            late = [edge for edge in self.events[name] if rise < edge <= end]
            if late:
                problems.append(f"{what}: {name.upper()} accepted at edge {late[0]}")
        low = [edge for edge in range(rise + 1, end + 1)
               if self.awready[edge - 1] or self.arready[edge - 1]]
        if low:
            problems.append(f"{what}: AWREADY or ARREADY sampled high at edge {low[0]}")

        # Acknowledge edges
        high = [edge for edge in range(rise, end + 1) if self.ack_at(edge)]
        if not high:
            return problems, None
        risen = high[0] - 1
        if risen < rise + ACK_EARLIEST:
            problems.append(f"{what}: acknowledge rose at edge {risen}, before R+{ACK_EARLIEST}")
        gaps = [edge for edge in range(high[0], end + 1) if not self.ack_at(edge)]
        if gaps:
            problems.append(f"{what}: acknowledge fell at edge {gaps[0] - 1} while requested")
        if drop is not None and drop + 1 <= self.edge and self.ack_at(drop + 1):
            problems.append(f"{what}: acknowledge still sampled high at D+1")

        # Drain conditions at the edge the acknowledge rose
        aw_before = self.count("aw", 1, rise)
        ar_before = self.count("ar", 1, rise)
        beats = sum(count for edge, count in self.aw_beats if edge <= rise)
        drained = {
            "W beats": (self.count("w", 1, risen), beats),
            "B handshakes": (self.count("b", 1, risen), aw_before),
            "last R beats": (self.count("rlast", 1, risen), ar_before),
            "COMP per COMMIT": (self.count("rspc", 1, risen), self.count("dato", 1, risen)),
            "READ_DATA per READ": (self.count("read_data", 1, risen), self.count("reqr", 1, risen)),
            "grant requests ended": (self.count("dato", 1, risen) + self.count("cancelled", 1, risen),
                                     self.count("reqw_grant", 1, risen)),
            "snoops answered": (self.count("rsps", 1, risen - 1), self.count("snp", 1, risen - 1)),
        }
        for name, (seen, needed) in drained.items():
            if seen != needed:
                problems.append(f"{what}: acknowledge rose at edge {risen} with {name} {seen} of {needed}")

        # Rise no later than 16 edges after the last drain event
        last = max([edge for name in ("w", "b", "r", "rspc", "read_data", "rsps", "snp", "dato", "reqw", "reqr")
                    for edge in self.events[name] if edge <= risen] + [0])
        if risen > max(last + ACK_AFTER_DRAIN, rise + ACK_EARLIEST):
            problems.append(f"{what}: acknowledge rose at edge {risen}, the last drain event was at {last}")
        return problems, risen

    def first_after(self, name, edge):
        return next((seen for seen in self.events[name] if seen > edge), None)


class QuiesceBench:
    """Raw AW and W sources and a paused AR source, so a test sets the cycle each one starts."""

    def __init__(self, ctl):
        self.ctl = ctl
        self.env = ctl.env
        self.dut = ctl.dut
        self.probe = QuiesceProbe(ctl.dut)
        self.writes = []
        self.reads = []
        self.failures = []

    def note(self, condition, message):
        """A failed check is kept, so the later rounds still run."""
        if not condition:
            self.env.log.error(message)
            self.failures.append(message)

    def hold_address(self):
        self.env.raw.aw.pause = True
        self.env.axi_read.ar_channel.pause = True

    def release_address(self):
        self.env.raw.aw.pause = False
        self.env.axi_read.ar_channel.pause = False

    def write(self, addr, beats, awid):
        """Full-line burst of `beats` lines, expected OKAY."""
        data = self.env.beats_for(addr, beats - 1, 6, BURST_INCR)
        event = self.env.raw_write(awid, addr, beats - 1, 6, BURST_INCR, data)
        self.writes.append((event, addr))
        return event

    def read(self, addr, lines, arid):
        event = self.ctl.read_nowait(addr, lines * LINE_BYTES, arid=arid)
        self.reads.append((event, addr))
        return event

    async def request(self, source, level):
        # The pin changes just after a rising edge, as the sources drive, so the probe's next
        # sample shows the value that the next edge samples
        if source == "pin":
            await RisingEdge(self.dut.clk)
            self.dut.quiesce_req.value = level
        else:
            await self.ctl.write_reg("CTRL", HDR["CTRL_QUIESCE_MASK"] if level else 0)

    async def finish(self):
        for event, addr in self.writes:
            check(await event.wait() == RESP_OKAY, f"write 0x{addr:x} across quiesce")
        for event, addr in self.reads:
            check(await self.ctl.wait_resp(event, 5_000, f"R for read 0x{addr:x}") == RESP_OKAY,
                  f"read 0x{addr:x} across quiesce")
        self.failures += self.probe.check_always()
        await self.ctl.finish()
        check(not self.failures, f"{len(self.failures)} checks failed: " + " | ".join(self.failures[:12]))


async def quiesce_bench(dut, **home):
    cfg = HomeConfig(**home)
    ctl = Control(dut, int(os.environ.get("COCOTB_RANDOM_SEED", "1")), cfg)
    ctl.env.writer_kind = "raw"
    await ctl.start()
    dut.quiesce_req.value = 0
    return QuiesceBench(ctl)


async def start_together(bench, source, lead, apb_latency):
    """Start AW and AR, and raise the request so that R comes `lead` edges after their first edge.

    Returns the edge R seen by the probe.
    """
    probe = bench.probe
    dut = bench.dut

    # Actions just after the probe's sample. Sources released there, and the pin, drive from
    # the next rising edge, so both show at the next sample. A register write started there
    # completes apb_latency edges on.
    start = probe.edge + 4
    actions = {start: ["address"]}
    request_at = start + 1 + lead - (apb_latency if source == "register" else 1)
    actions.setdefault(request_at, []).append("request")
    for when in sorted(actions):
        while probe.edge < when:
            await after_sample(dut)
        for action in actions[when]:
            if action == "address":
                bench.release_address()
            else:
                cocotb.start_soon(bench.request(source, 1))
    await bench.ctl.until(lambda: any(probe.level(edge) for edge in range(start, probe.edge + 1)),
                          50, "quiesce request sampled")
    return next(edge for edge in range(start, probe.edge + 1) if probe.level(edge))


async def after_sample(dut):
    await FallingEdge(dut.clk)
    await Timer(1, unit="ps")


async def measure_apb_latency(bench):
    """Edges from a register write started just after a sample to its completing edge."""
    probe = bench.probe
    await after_sample(bench.dut)
    start = probe.edge
    await bench.ctl.write_reg("SCRATCH", 0)
    return probe.events["apb"][-1] - start


async def drop_request(bench, source, rise):
    """Drop the request and return its edge D."""
    probe = bench.probe
    await after_sample(bench.dut)
    await bench.request(source, 0)
    await bench.ctl.until(lambda: not probe.level(probe.edge), 20, "request drop sampled")
    return next(drop for seen, drop in probe.episodes() if seen == rise)


async def end_episode(bench, source, rise, what):
    """Drop the request, check that waiting AW and AR go at D+1, and check the episode."""
    probe = bench.probe
    drop = await drop_request(bench, source, rise)
    await bench.ctl.cycles(4)
    bench.note(probe.first_after("aw", rise) == drop + 1,
               f"{what}: first AW after D={drop} at {probe.first_after('aw', rise)}")
    bench.note(probe.first_after("ar", rise) == drop + 1,
               f"{what}: first AR after D={drop} at {probe.first_after('ar', rise)}")
    for event, _ in bench.writes + bench.reads:
        await event.wait()
    problems, risen = probe.check_episode(rise, drop)
    bench.note(risen is not None, f"{what}: no acknowledge in R={rise} D={drop}")
    bench.failures += [f"{what}: {problem}" for problem in problems]


@cocotb.test()
async def test_quiesce_request_meets_valid(dut):
    bench = await quiesce_bench(dut, grant_latency=(10, 30), read_latency=(10, 30), snoop_rate=0.1,
                                enforce_snoop_bound=True)
    ctl = bench.ctl
    probe = bench.probe
    latency = await measure_apb_latency(bench)
    base = 0x0000_1200_0000
    rounds = 0
    for source in ("pin", "register"):
        for lead in QUIESCE_OFFSETS:
            region = base + rounds * 0x10_0000
            rounds += 1
            what = f"{source}, request {lead} edges after the first AW and AR"

            # Six one-line writes and six reads wait at the sources, then start together. Each
            # write has one W beat, so W keeps up with AW.
            bench.hold_address()
            for index in range(6):
                bench.write(region + index * 0x400, 1, awid=index % 3)
                bench.read(region + 0x8000 + index * 0x400, 2, arid=4 + index % 2)
            await ctl.cycles(10)
            first_aw = len(probe.events["aw"])
            first_ar = len(probe.events["ar"])
            rise = await start_together(bench, source, lead, latency)
            await ctl.cycles(4)

            # AWREADY and ARREADY are free until R, so one AW and one AR go at every edge
            aws = probe.events["aw"][first_aw:]
            ars = probe.events["ar"][first_ar:]
            bench.note(aws == list(range(rise - lead, rise + 1)),
                  f"{what}: AW handshakes at {aws}, R={rise}, AWVALID {probe.awvalid[rise - 4:rise + 4]} "
                  f"AWREADY {probe.awready[rise - 4:rise + 4]} from edge {rise - 3}")
            bench.note(ars == list(range(rise - lead, rise + 1)), f"{what}: AR handshakes at {ars}, R={rise}")

            # Drain, then the acknowledge holds while requested
            await ctl.until(lambda: int(dut.quiesce_ack.value), 3_000, f"{what}: quiesce_ack")
            status = await ctl.read_reg("STATUS")
            _, _, ack, rdata = probe.apb_reads[-1]
            bench.note(field(rdata, "STATUS", "QUIESCE_ACK") == ack,
                  f"{what}: STATUS.QUIESCE_ACK reads {field(rdata, 'STATUS', 'QUIESCE_ACK')}, "
                  f"quiesce_ack_o was {ack} in the first access cycle")
            bench.note(field(status, "STATUS", "WR_IDLE") and field(status, "STATUS", "RD_IDLE"),
                  f"{what}: STATUS not idle while acknowledged")
            await ctl.cycles(30)

            # Release, the waiting AW and AR go at D+1
            await end_episode(bench, source, rise, what)
    await bench.finish()


@cocotb.test()
async def test_quiesce_ack_waits_for_inputs(dut):
    bench = await quiesce_bench(dut, grant_latency=(10, 30), read_latency=(10, 30))
    ctl = bench.ctl
    env = ctl.env
    probe = bench.probe
    latency = await measure_apb_latency(bench)
    base = 0x0000_1300_0000
    rounds = 0
    for source in ("pin", "register"):
        for lead in (0, 1):
            region = base + rounds * 0x10_0000
            rounds += 1

            # One four-line AW with its W beats held back and one read with R held, then a
            # second AW and AR that the request must keep waiting
            bench.hold_address()
            env.raw.w.pause = True
            env.axi_read.r_channel.pause = True
            write = bench.write(region, 4, awid=1)
            read = bench.read(region + 0x8000, 2, arid=2)
            await ctl.cycles(10)
            first_aw = len(probe.events["aw"])
            first_ar = len(probe.events["ar"])
            first_w = len(probe.events["w"])
            rise = await start_together(bench, source, lead, latency)
            what = f"{source}, request {lead} edges after the AW and AR"
            later_write = bench.write(region + 0x1000, 1, awid=3)
            later_read = bench.read(region + 0x9000, 1, arid=3)
            await ctl.cycles(4)
            bench.note(probe.events["aw"][first_aw:] == [rise - lead],
                  f"{what}: AW handshakes {probe.events['aw'][first_aw:]}, R={rise}")
            bench.note(probe.events["ar"][first_ar:] == [rise - lead],
                  f"{what}: AR handshakes {probe.events['ar'][first_ar:]}, R={rise}")

            # Neither held input lets the acknowledge rise
            await ctl.cycles(80)
            bench.note(not any(probe.ack_at(edge) for edge in range(rise, probe.edge + 1)),
                  f"{what}: quiesce_ack_o rose with the W beats held back")
            bench.note(len(probe.events["w"]) == first_w, f"{what}: W beat taken while WVALID was low")
            env.raw.w.pause = False
            await ctl.until(lambda: write.event.is_set(), 2_000, f"{what}: B of the held write")
            w_taken = probe.events["w"][-1]
            bench.note(len(probe.events["w"]) - first_w == 4, f"{what}: {len(probe.events['w']) - first_w} "
                                                         f"W beats taken during quiesce, expected 4")
            await ctl.cycles(60)
            bench.note(not any(probe.ack_at(edge) for edge in range(rise, probe.edge + 1)),
                  f"{what}: quiesce_ack_o rose with R held")
            env.axi_read.r_channel.pause = False
            await ctl.until(lambda: read.is_set(), 2_000, f"{what}: R of the held read")
            await ctl.until(lambda: int(dut.quiesce_ack.value), 200, f"{what}: quiesce_ack")
            bench.note(not later_write.event.is_set() and not later_read.is_set(),
                  f"{what}: a transfer offered after R ran during quiesce")
            bench.note(w_taken > rise, f"{what}: the held W beats were taken before R")
            await ctl.cycles(20)

            # Drop, the later AW and AR go at D+1
            await end_episode(bench, source, rise, what)
    await bench.finish()


# ============================================================================
# AW acceptance ahead of its W beats
# ============================================================================

# Well below the B slots of every build, so only the AW input stage holds AWREADY low
AW_AHEAD = 8
AW_BEATS = 4
AW_WAITING = 3
W_HELD_CYCLES = 40


async def release_beats(bench, count):
    """Let the next `count` queued W beats go, then hold WVALID low again."""
    source = bench.env.raw.w
    left = source.count() - count
    source.pause = False
    while source.count() > left:
        await RisingEdge(bench.dut.clk)
        await Timer(1, unit="ps")
    source.pause = True


@cocotb.test()
async def test_aw_ready_with_w_held(dut):
    bench = await quiesce_bench(dut, **FAST_HOME)
    ctl = bench.ctl
    env = ctl.env
    probe = bench.probe
    base = 0x0000_1400_0000

    # Four-line AWs back to back while WVALID stays low
    bench.hold_address()
    env.raw.w.pause = True
    for index in range(AW_AHEAD):
        bench.write(base + index * 0x400, AW_BEATS, awid=index % 4)
    await ctl.cycles(10)
    first_aw = len(probe.events["aw"])
    first_w = len(probe.events["w"])
    await after_sample(dut)
    start = probe.edge
    bench.release_address()

    # Three AWs on consecutive edges, then none while W is held
    await ctl.cycles(W_HELD_CYCLES)
    held = probe.events["aw"][first_aw:]
    bench.note(held == list(range(start + 1, start + 1 + AW_WAITING)),
               f"AW handshakes at {held} with W held, expected {AW_WAITING} from edge {start + 1} "
               f"and none up to edge {probe.edge}")

    # One burst's W beats at a time, with gaps
    last_beats = []
    for index in range(AW_AHEAD):
        await after_sample(dut)
        await release_beats(bench, AW_BEATS)
        taken = AW_BEATS * (index + 1)
        await ctl.until(lambda: len(probe.events["w"]) - first_w >= taken, 200,
                        f"W beats of burst {index}")
        last_beats.append(probe.events["w"][first_w + taken - 1])
        await ctl.cycles(ctl.rng.randint(3, 12))

    # Each later AW goes at the second edge after the last W beat of the AW three before it
    aws = probe.events["aw"][first_aw:]
    expected = (list(range(start + 1, start + 1 + AW_WAITING))
                + [edge + 2 for edge in last_beats[:AW_AHEAD - AW_WAITING]])
    bench.note(aws == expected, f"AW handshakes at {aws}, expected {expected}, last W beats at {last_beats}")

    # AWREADY is low exactly while three accepted AWs wait for the walker to
    # see their last W beat, one edge after its handshake
    beats = probe.events["w"][first_w:]
    for edge in range(start + 1, probe.edge + 1):
        waiting = (len([seen for seen in aws if seen < edge])
                   - len([seen for seen in beats if seen < edge - 1]) // AW_BEATS)
        if probe.awready[edge - 1] != int(waiting < AW_WAITING):
            bench.note(False, f"edge {edge}: AWREADY {probe.awready[edge - 1]} with {waiting} accepted AWs "
                              f"waiting for W beats, AW handshakes {aws}, last W beats {last_beats}")
            break

    # Every write completes against the reference model
    await bench.finish()


# ============================================================================
# Reset
# ============================================================================

@cocotb.test()
async def test_reset_under_traffic(dut):
    ctl = await open_test(dut, snoop_rate=0.05, grant_latency=(10, 40), read_latency=(10, 40))
    env = ctl.env
    watch = ctl.watch

    # Registers away from reset
    await ctl.write_reg("SCRATCH", 0xDEADBEEF)
    await ctl.write_reg("IRQ_ENABLE", 0x1F)
    await ctl.write_reg("TIMEOUT", 0x123)
    await ctl.write_reg("RETRY_LIMIT", 3)
    addr = 0x0000_2000_0000
    ctl.home.inject(line_of(addr), "error", read=True)
    ctl.ref.plan_read(addr, RESP_SLVERR, "zero")
    check(await ctl.read_line(addr) == RESP_SLVERR, "read error before reset")
    await ctl.cycles(5)
    check(ctl.irq() == 1, "irq_o low before reset")

    # Traffic on every channel
    for index in range(24):
        ctl.write_nowait(0x0000_2100_0000 + index * 0x400, ctl.data(4 * LINE_BYTES), awid=index % 5)
        ctl.read_nowait(0x0000_2200_0000 + index * 0x400, 2 * LINE_BYTES, arid=index % 4)
    start = Counter(watch.count)
    await ctl.cycles(120)
    moved = {name: watch.count[name] - start[name] for name in
             ("aw", "w", "b", "ar", "r") + LANES}
    idle = [name for name, count in moved.items() if count == 0]
    check(not idle, f"no traffic on {idle} before reset")
    check(not env.axi_write.idle() and not env.axi_read.idle(), "traffic drained before reset")

    # Reset between clock edges
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await Timer(100, unit="ps")
    quiet_outputs(dut, "right after reset assertion")
    for _ in range(6):
        await RisingEdge(dut.clk)
        await ReadOnly()
        quiet_outputs(dut, "in reset")
    await FallingEdge(dut.clk)

    # Fresh checker
    env.ref = FaultRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
    env.home.ref = env.ref
    dut.rst_n.value = 1

    # The logic leaves reset on the second edge with rst_n high. Values are read
    # after each edge settles, so they hold for the cycle that follows it.
    await RisingEdge(dut.clk)
    await ReadOnly()
    quiet_outputs(dut, "after the first edge with rst_n high")
    await FallingEdge(dut.clk)
    first_addr = 0x0000_2300_0000
    first_write = ctl.write_nowait(first_addr, awid=9)
    first_read = ctl.read_nowait(first_addr + 0x1000, arid=9)
    apb_count = len(watch.apb)
    env.apb.read_nowait(offset("SCRATCH"))

    presented = {}
    accepted = {}
    for edge in range(2, 9):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name, valid, ready in (("aw", "s_axi_awvalid", "s_axi_awready"),
                                   ("ar", "s_axi_arvalid", "s_axi_arready"),
                                   ("apb", "apb_psel", "apb_pready")):
            if int(getattr(dut, valid).value):
                presented.setdefault(name, edge)
                complete = int(getattr(dut, ready).value)
                if name == "apb":
                    complete = complete and int(dut.apb_penable.value)
                if complete:
                    accepted.setdefault(name, edge)
    await FallingEdge(dut.clk)
    for name in ("aw", "ar", "apb"):
        check(presented.get(name) == 2,
              f"{name} was first presented after edge {presented.get(name)}, not after edge 2")
    check(accepted.get("aw", 99) <= 4, f"AW accepted in the cycle after edge {accepted.get('aw')}")
    check(accepted.get("ar", 99) <= 4, f"AR accepted in the cycle after edge {accepted.get('ar')}")
    normal = 3 + watch.apb[0]["wait"]
    check(accepted.get("apb") == normal,
          f"APB access completed after edge {accepted.get('apb')}, a normal access after {normal}")
    await env.apb.wait()
    check(len(watch.apb) > apb_count and watch.apb[apb_count]["rdata"] == 0
          and watch.apb[apb_count]["slverr"] == 0, "SCRATCH did not read zero after reset")

    check(await ctl.wait_resp(first_write) == RESP_OKAY, "write in the first cycle after reset")
    check(await ctl.wait_resp(first_read) == RESP_OKAY, "read in the first cycle after reset")

    # Reset values
    await ctl.until(lambda: int(dut.bridge_link_active.value), 20, "link active after reset")
    for name in ("CTRL", "ERR_STATUS", "IRQ_ENABLE", "TIMEOUT", "RETRY_LIMIT", "ERR_LOG_COUNT",
                 "ERR_LOG_INFO", "ERR_LOG_ADDR_LO", "ERR_LOG_ADDR_HI", "SCRATCH"):
        await ctl.expect(name, HDR[f"{name}_RESET"])
    await ctl.expect("CONTAIN_FIRST", 0)
    await ctl.expect("STATUS", STATUS_IDLE)
    check(ctl.irq() == 0, "irq_o set after reset")

    # Traffic after reset
    events = [ctl.write_nowait(0x0000_2400_0000 + index * LINE_BYTES, awid=index % 3)
              for index in range(16)]
    events += [ctl.read_nowait(0x0000_2400_0000 + index * LINE_BYTES, arid=index % 3)
               for index in range(16)]
    for event in events:
        check(await ctl.wait_resp(event) == RESP_OKAY, "traffic after reset")
    await ctl.finish()


@cocotb.test()
async def test_reset_clears_contain_and_quiesce(dut):
    ctl = await open_test(dut, **FAST_HOME)
    env = ctl.env
    addr = 0x0000_2800_0000

    # Open window, log entry and quiesce before reset
    ctl.home.inject(line_of(addr), "error")
    ctl.ref.plan_write(addr)
    check(await ctl.write_line(addr) == RESP_SLVERR, "failing strict write")
    check(await ctl.status("CONTAIN_OPEN") == 1, "containment not open")
    await ctl.write_reg("CTRL", HDR["CTRL_QUIESCE_MASK"])
    await ctl.until(lambda: int(dut.quiesce_ack.value), 100, "quiesce_ack")

    # Reset while idle
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        quiet_outputs(dut, "in reset")
    await FallingEdge(dut.clk)
    env.ref = FaultRefModel(relaxed_en=bool(env.relaxed_en), merge_en=bool(env.merge_en))
    env.home.ref = env.ref
    dut.rst_n.value = 1
    await ctl.until(lambda: int(dut.bridge_link_active.value), 20, "link active after reset")
    await ctl.cycles(20)

    # Nothing survives, and sequence 1 after reset is outside any window
    await ctl.expect("CTRL", 0)
    await ctl.expect("STATUS", STATUS_IDLE)
    await ctl.expect("CONTAIN_FIRST", 0)
    await ctl.expect("ERR_LOG_COUNT", 0)
    await ctl.expect("ERR_STATUS", 0)
    check(int(dut.quiesce_ack.value) == 0, "quiesce_ack set after reset")
    check(await ctl.write_line(addr, awid=1) == RESP_OKAY, "strict write 1 after reset")
    check(await ctl.read_line(addr, arid=1) == RESP_OKAY, "read after reset")
    await ctl.finish()


def quiet_outputs(dut, when):
    loud = [name for name in RESET_QUIET if int(getattr(dut, name).value) != 0]
    if loud:
        raise AssertionError(f"{when}: {loud} not low")


# ============================================================================
# Snoops and the last drain event under quiesce
# ============================================================================

# SNP arrival to SNP_RSP, while DAT.O and RSP.S have credits
SNOOP_BOUND = 16
# One tick every 16 cycles, so a withheld answer times out after 48 to 64 cycles
DRAIN_PRESCALE = 15
# Probe events that can end a drain condition. An SNP arrival is not one of them.
DRAIN_EVENTS = ("w", "b", "r", "reqw", "reqr", "dato", "rsps")


class PausedHome(FaultHome):
    """Home that can leave REQ.W unread for a while, as a home holding the head of that lane may."""

    def reset(self):
        super().reset()
        self.reqw_paused = False

    def _process_reqw(self):
        if not self.reqw_paused:
            super()._process_reqw()


class FabricLog:
    """Fabric messages with their tags, one sample per edge.

    It is started in the same step as a QuiesceProbe, so both number the edges alike.
    """

    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.ack = []
        self.snoops = []
        self.answers = []
        self.cancels = []
        self.inbound = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.edge += 1
            edge = self.edge
            if not int(dut.rst_n.value):
                self.ack.append(0)
                continue
            self.ack.append(int(dut.quiesce_ack.value))
            if int(dut.snp_valid.value):
                self.snoops.append((edge, int(dut.snp_stag.value), int(dut.snp_addr.value)))
            if int(dut.rsps_valid.value):
                self.answers.append((edge, int(dut.rsps_stag.value), int(dut.rsps_status.value)))
            if int(dut.reqw_valid.value) and int(dut.reqw_op.value) == REQ_CANCEL:
                self.cancels.append((edge, int(dut.reqw_tag.value), int(dut.reqw_addr.value)))
            if int(dut.rspa_valid.value):
                self.inbound.append((edge, "rspa", int(dut.rspa_op.value), int(dut.rspa_tag.value)))
            if int(dut.rspc_valid.value):
                self.inbound.append((edge, "rspc", int(dut.rspc_status.value), int(dut.rspc_tag.value)))
            if int(dut.dati_valid.value):
                self.inbound.append((edge, "dati", int(dut.dati_op.value), int(dut.dati_tag.value)))

    def ack_at(self, edge):
        return self.ack[edge - 1]

    def answer_to(self, stag, after):
        return next(((edge, status) for edge, seen, status in self.answers if seen == stag and edge > after),
                    (None, None))

    def arrival_of(self, stag, after):
        return next((edge for edge, seen, _ in self.snoops if seen == stag and edge > after), None)


async def quiesce_control(dut, home_class=FaultHome, max_cycles=40_000, **home):
    cfg = HomeConfig(**home)
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    ctl = Control(dut, seed, cfg, max_cycles)
    env = ctl.env
    if home_class is not FaultHome:
        env.home = home_class(dut, env.ref, cfg, seed, NODE_ID, bool(env.merge_en), env.log)
        env.home.trace = env.trace
    await ctl.start()
    dut.quiesce_req.value = 0
    bench = QuiesceBench(ctl)
    log = FabricLog(dut)
    return ctl, bench, log


async def raise_request(bench, source):
    """Raise the request and return its edge R."""
    probe = bench.probe
    await after_sample(bench.dut)
    await bench.request(source, 1)
    await bench.ctl.until(lambda: probe.level(probe.edge), 20, "quiesce request sampled")
    return probe.episodes()[-1][0]


def send_snoop(home, line):
    """Snoop a line from the home, whether or not the home holds it granted, and return the snoop tag."""
    state = home.line(line)
    check(state.snoop is None, f"line 0x{line:x} already has a snoop outstanding")
    grant = state.grant
    if grant is None or grant.state != "granted":
        grant = Grant(home.link, 0, REQ_GRANT_FULL, home.now)
    home._snoop(line, grant, "test")
    check(state.snoop is not None, f"no snoop tag free for line 0x{line:x}")
    return state.snoop.stag


async def snoop_lines(ctl, log, lines, what):
    """Snoop every line at once and return (line, arrival, answer, status) of each."""
    start = log.edge
    stags = [send_snoop(ctl.home, line) for line in lines]
    await ctl.until(lambda: all(log.answer_to(stag, start)[0] is not None for stag in stags), 100,
                    f"{what}: answers to {len(stags)} snoops")
    found = []
    for line, stag in zip(lines, stags):
        arrival = log.arrival_of(stag, start)
        answer, status = log.answer_to(stag, arrival)
        found.append((line, arrival, answer, status))
    return found


def check_quiesced_snoops(bench, log, found, what):
    """Section 9.1 answers are RELEASED and the acknowledge stays high, within the bound of section 6."""
    for line, arrival, answer, status in found:
        name = f"{what}: snoop of line 0x{line:x} at edge {arrival}"
        bench.note(answer is not None, f"{name} never answered")
        if answer is None:
            continue
        bench.note(status == SNP_RELEASED, f"{name} answered CANCELLED while quiesce_ack_o was high")
        bench.note(answer - arrival <= SNOOP_BOUND,
                   f"{name} answered after {answer - arrival} cycles, over {SNOOP_BOUND}")
        low = [edge for edge in range(arrival, answer + 1) if not log.ack_at(edge)]
        bench.note(not low, f"{name} answered at edge {answer}, quiesce_ack_o sampled low at edge {low[:1]}")
        bench.ctl.env.log.info("%s: answered %s after %d cycles", name,
                               "RELEASED" if status == SNP_RELEASED else "CANCELLED", answer - arrival)


def ack_episode(bench, log, rise, drop, what):
    """Check one request's acknowledge and return the edge it rose at and the last drain event before it."""
    probe = bench.probe
    samples = min(len(probe.ack), len(log.ack))
    check(samples and probe.ack[:samples] == log.ack[:samples],
          "the fabric log and the quiesce probe number their edges apart")
    end = drop if drop is not None else samples
    high = [edge for edge in range(rise, end + 1) if log.ack_at(edge)]
    if not high:
        bench.note(False, f"{what}: no acknowledge between R={rise} and D={drop}")
        return None, None
    risen = high[0] - 1
    bench.note(risen >= rise + ACK_EARLIEST, f"{what}: acknowledge rose at edge {risen}, R={rise}")
    gaps = [edge for edge in range(high[0], end + 1) if not log.ack_at(edge)]
    bench.note(not gaps, f"{what}: acknowledge sampled low at edge {gaps[:1]} while requested, D={drop}")
    if drop is not None:
        bench.note(not log.ack_at(drop + 1), f"{what}: acknowledge still sampled high at D+1={drop + 1}")

    # Every snoop sampled before the rise is answered before it
    for arrival, stag, _ in log.snoops:
        if arrival < risen:
            answer, _ = log.answer_to(stag, arrival)
            bench.note(answer is not None and answer < risen,
                       f"{what}: snoop of edge {arrival} answered at edge {answer}, acknowledge rose at {risen}")

    # No later than 16 edges after the last drain event
    edges = [edge for name in DRAIN_EVENTS for edge in probe.events[name] if edge <= risen]
    edges += [edge for edge, *_ in log.inbound if edge <= risen]
    last = max(edges + [0])
    bench.note(risen <= max(last + ACK_AFTER_DRAIN, rise + ACK_EARLIEST),
               f"{what}: acknowledge rose at edge {risen}, {risen - last} edges after the last drain event")
    return risen, last


@cocotb.test()
async def test_snoop_while_quiesced(dut):
    ctl, bench, log = await quiesce_control(dut, PausedHome, snoop_bound=SNOOP_BOUND,
                                            enforce_snoop_bound=True, **FAST_HOME)
    home = ctl.home
    base = 0x0000_1500_0000
    for round_index, source in enumerate(("pin", "register")):
        region = base + round_index * 0x10_0000
        what = f"{source} request"

        # Traffic that ends before the request
        done_addr = region + 0x4000
        events = [ctl.write_nowait(done_addr + index * LINE_BYTES, awid=3) for index in range(4)]
        events += [ctl.read_nowait(done_addr + index * LINE_BYTES, arid=3) for index in range(4)]
        for event in events:
            check(await ctl.wait_resp(event) == RESP_OKAY, f"{what}: traffic before the request")

        # A failing head and a granted younger strict line, which containment cancels
        failed_addr = region
        cancelled_addr = region + 0x1000
        failed_line = line_of(failed_addr)
        cancelled_line = line_of(cancelled_addr)
        home.inject(failed_line, "hold_error")
        ctl.ref.plan_write(failed_addr)
        ctl.ref.plan_write(cancelled_addr)
        failing = ctl.write_nowait(failed_addr, awid=1)
        cancelled = ctl.write_nowait(cancelled_addr, awid=2)
        await ctl.until(lambda: ctl.granted(cancelled_line) and home.held, 300,
                        f"{what}: grant of the younger line and the withheld ERROR")

        # The home leaves REQ.W unread, so it still holds the line granted after its CANCEL left
        home.reqw_paused = True
        rise = await raise_request(bench, source)
        home.release()
        check(await ctl.wait_resp(failing) == RESP_SLVERR, f"{what}: failing strict write")
        check(await ctl.wait_resp(cancelled) == RESP_SLVERR, f"{what}: contained strict write")
        await ctl.until(lambda: int(dut.quiesce_ack.value), 500, f"{what}: quiesce_ack")
        await ctl.cycles(2)
        cancels = [edge for edge, _, line in log.cancels if line == cancelled_line]
        check(len(cancels) == 1, f"{what}: {len(cancels)} CANCEL messages for the contained line")
        check(ctl.granted(cancelled_line), f"{what}: the home took the CANCEL while REQ.W was paused")

        # Snoops while acknowledged: the line the home still holds granted, the line that got
        # ERROR, a line whose grant ended with its COMP, and a line never requested. A home that
        # keeps section 3.6 sends only the first, and the others check the answer that section 6
        # gives when no grant is held.
        never_line = line_of(region + 0x8000)
        lines = [cancelled_line, failed_line, line_of(done_addr), never_line]
        found = await snoop_lines(ctl, log, lines, what)
        await ctl.cycles(10)
        found += await snoop_lines(ctl, log, list(reversed(lines)), f"{what}, second batch")
        check_quiesced_snoops(bench, log, found, what)

        # The home takes the CANCEL, which ends the grant that RELEASED left live
        home.reqw_paused = False
        await ctl.until(lambda: not ctl.granted(cancelled_line), 50, f"{what}: CANCEL taken by the home")
        await ctl.cycles(20)

        # Drop, then the acknowledge rules of the whole request
        drop = await drop_request(bench, source, rise)
        await ctl.cycles(4)
        risen, last = ack_episode(bench, log, rise, drop, what)
        if risen is not None:
            bench.note(cancels[0] <= risen, f"{what}: acknowledge rose at edge {risen}, before the CANCEL "
                                            f"left at edge {cancels[0]}")
            ctl.env.log.info("%s: R=%d, CANCEL at edge %d, acknowledge rose at edge %d, %d edges after the "
                             "last drain event at edge %d, D=%d", what, rise, cancels[0], risen, risen - last,
                             last, drop)

        # Traffic again, the contained line included
        await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
        await ctl.write_reg("ERR_STATUS", ERR_ALL)
        check(await ctl.write_line(cancelled_addr, awid=2) == RESP_OKAY, f"{what}: write after the drop")
        check(await ctl.read_line(failed_addr, arid=2) == RESP_OKAY, f"{what}: read after the drop")
    await bench.finish()


@cocotb.test()
async def test_quiesce_ack_after_fabric_events(dut):
    ctl, bench, log = await quiesce_control(dut, snoop_bound=SNOOP_BOUND, enforce_snoop_bound=True,
                                            **FAST_HOME)
    home = ctl.home
    await ctl.write_reg("TIMEOUT", DRAIN_PRESCALE)
    base = 0x0000_1600_0000
    measured = []
    episode = 0
    for source in ("pin", "register"):
        for kind in ("COMP", "CANCEL", "SNP_RSP"):
            addr = base + episode * 0x1000
            line = line_of(addr)
            awid = 0x20 + episode
            episode += 1
            what = f"{source} request, last drain event {kind}"

            # A late COMP ends a committed line's orphan record, and a late GRANT is answered by
            # CANCEL. With a snoop in the cycle of that GRANT, the snoop answer comes last.
            if kind == "COMP":
                home.inject(line, "hold_comp")
                ctl.ref.plan_write(addr, RESP_SLVERR, commit=True, complete=False)
            else:
                home.inject(line, "hold")
                ctl.ref.plan_write(addr, RESP_SLVERR, commit=False)
            write = ctl.write_nowait(addr, awid=awid)
            check(await ctl.wait_resp(write, 1_000) == RESP_SLVERR, f"{what}: B after the timeout")
            rise = await raise_request(bench, source)

            # The orphan waits for its late answer, so no acknowledge yet
            await ctl.cycles(60)
            check(not any(log.ack_at(edge) for edge in range(rise, log.edge + 1)),
                  f"{what}: acknowledge while the orphan record waits for its late answer")
            if kind == "SNP_RSP":
                home.cfg.cancel_snoop_lines.add(line)
            released = log.edge
            sent = home.release()
            check(sent == int(kind == "COMP"), f"{what}: {sent} withheld messages sent")
            await ctl.until(lambda: int(dut.quiesce_ack.value), 200, f"{what}: quiesce_ack")
            await ctl.cycles(10)

            # The named event
            status = None
            if kind == "COMP":
                tag = home.commit_of(line)[0]["tag"]
                edges = [edge for edge, lane, _, seen in log.inbound
                         if lane == "rspc" and seen == tag and edge > released]
            elif kind == "CANCEL":
                edges = [edge for edge, _, seen in log.cancels if seen == line and edge > released]
            else:
                answers = [(edge, answer) for edge, _, answer in log.answers if edge > released]
                edges = [edge for edge, _ in answers]
                status = answers[0][1] if answers else None
            check(len(edges) == 1, f"{what}: {len(edges)} {kind} messages after the release")
            event = edges[0]

            drop = await drop_request(bench, source, rise)
            await ctl.cycles(4)
            risen, last = ack_episode(bench, log, rise, drop, what)
            if risen is not None:
                bench.note(last == event, f"{what}: the last drain event was at edge {last}, "
                                          f"the {kind} at edge {event}")
                bench.note(event <= risen <= event + ACK_AFTER_DRAIN,
                           f"{what}: acknowledge rose at edge {risen}, the {kind} was at edge {event}")
                measured.append((what, risen - event))
                ctl.env.log.info("%s: R=%d, %s at edge %d, acknowledge rose at edge %d (%d edges after), D=%d",
                                 what, rise, kind, event, risen, risen - event, drop)

            # Outcome of the late answer
            if kind == "COMP":
                check(await ctl.status("CONTAIN_OPEN") == 0, f"{what}: a committed line opened containment")
                await ctl.expect_log("TIMEOUT", awid, home.commit_of(line)[0]["tag"], addr)
            else:
                if status == SNP_CANCELLED:
                    check(not [seen for _, _, seen in log.cancels if seen == line],
                          f"{what}: CANCEL sent after CANCELLED")
                    ctl.ref.drop(line, "CANCELLED", ctl.env.cycle)
                if kind == "SNP_RSP":
                    ctl.env.log.info("%s: snoop answer %s", what,
                                     "CANCELLED" if status == SNP_CANCELLED else "RELEASED")
                check(await ctl.status("CONTAIN_OPEN") == 1, f"{what}: a timed-out request opened no window")
                await ctl.expect_log("TIMEOUT", awid, home.tag_of(line), addr)
                await ctl.write_reg("CTRL", HDR["CTRL_CONTAIN_CLEAR_MASK"])
            await ctl.write_reg("ERR_STATUS", ERR_ALL)
            check(await ctl.write_line(addr, awid=awid) == RESP_OKAY, f"{what}: same-line write afterwards")

    ctl.env.log.info("acknowledge rise after the last drain event, in edges: %s",
                     ", ".join(f"{what} {count}" for what, count in measured))
    await bench.finish()


# ============================================================================
# Error status and error log races
# ============================================================================

# Edges from a withheld message reaching the port to the completing edge of the APB write
RACE_OFFSETS = range(-3, 13)
# Error log depth (section 8.1)
LOG_ENTRIES = 8


async def race(ctl, bench, log, lane, address, value, lead):
    """Send the one withheld message, and complete an APB write `lead` edges after it reaches the port.

    A message released just after sample k reaches the port at edge k+1, and a write queued just
    after sample k completes at edge k+3. Returns the offset as measured at the ports.
    """
    probe = bench.probe
    await after_sample(ctl.dut)
    start = probe.edge
    release_at = start + 3 + max(0, -lead)
    steps = sorted([(release_at, "release"), (release_at - 2 + lead, "write")])
    for when, action in steps:
        while probe.edge < when:
            await after_sample(ctl.dut)
        if action == "release":
            check(ctl.home.release() == 1, "not exactly one withheld message to send")
        else:
            ctl.env.apb.write_nowait(address, value)
    await ctl.env.apb.wait()
    await ctl.cycles(2)
    arrival = next((edge for edge, seen, *_ in log.inbound if seen == lane and edge > start), None)
    check(arrival is not None, f"the withheld {lane} message did not reach the port")
    measured = probe.events["apb"][-1] - arrival
    if measured != lead:
        ctl.env.log.warning("APB write %d edges after the %s message, %d intended", measured, lane, lead)
    return measured


def one_switch(bench, outcomes, before, after, what):
    """Outcomes ordered by offset start at `before`, end at `after`, and change exactly once."""
    ordered = [outcomes[key] for key in sorted(outcomes)]
    changes = [(key, outcomes[key]) for key, previous in zip(sorted(outcomes)[1:], ordered)
               if outcomes[key] != previous]
    table = ", ".join(f"{key}:{outcomes[key]}" for key in sorted(outcomes))
    bench.note(ordered[0] == before and ordered[-1] == after and len(changes) == 1,
               f"{what}: expected one change from {before} to {after}, offsets gave {table}")
    bench.ctl.env.log.info("%s by offset: %s", what, table)


async def withheld_read_error(ctl, addr, arid):
    """A read whose ERROR the home withholds until released."""
    home = ctl.home
    home.inject(line_of(addr), "hold_error", read=True)
    ctl.ref.plan_read(addr, RESP_SLVERR, "zero")
    event = ctl.read_nowait(addr, arid=arid)
    await ctl.until(lambda: len(home.held) == 1, 300, f"withheld ERROR for read 0x{addr:x}")
    return event


def log_entry(kind, axi_id, tag, addr):
    return {"valid": 1, "type": ERR_TYPE[kind], "id": axi_id, "tag": tag, "addr": addr & ~(LINE_BYTES - 1)}


async def fill_log(ctl, log, base):
    """Fill an empty error log with read errors, and return its entries, oldest first."""
    home = ctl.home
    start = log.edge
    addrs = [base + index * 0x1000 for index in range(LOG_ENTRIES)]
    events = []
    for index, addr in enumerate(addrs):
        home.inject(line_of(addr), "error", read=True)
        ctl.ref.plan_read(addr, RESP_SLVERR, "zero")
        events.append(ctl.read_nowait(addr, arid=index))
    for event in events:
        check(await ctl.wait_resp(event) == RESP_SLVERR, "read error filling the log")
    await ctl.cycles(10)
    by_tag = {home.tag_of(line_of(addr), read=True): (index, addr) for index, addr in enumerate(addrs)}
    order = [tag for edge, lane, op, tag in log.inbound
             if edge > start and lane == "rspa" and op == RSPA_ERROR and tag in by_tag]
    check(sorted(order) == sorted(by_tag), f"ERROR tags {order} at the port, READ tags {sorted(by_tag)}")
    await ctl.expect("ERR_LOG_COUNT", LOG_ENTRIES)
    return [log_entry("FABRIC", by_tag[tag][0], tag, by_tag[tag][1]) for tag in order]


async def pop_all(ctl):
    count = await ctl.read_reg("ERR_LOG_COUNT")
    entries = [await ctl.pop_log() for _ in range(count)]
    await ctl.expect("ERR_LOG_COUNT", 0)
    return count, entries


@cocotb.test()
async def test_status_clear_race(dut):
    ctl, bench, log = await quiesce_control(dut, max_cycles=60_000, **FAST_HOME)
    home = ctl.home
    home.error_delay = (3, 3)
    await ctl.write_reg("IRQ_ENABLE", ERR_ALL)
    status_reg = offset("ERR_STATUS")
    fabric = ERR_BIT["FABRIC"]
    overflow = ERR_BIT["LOG_OVERFLOW"]
    base = 0x0000_1700_0000

    # W1C of FABRIC swept across the ERROR that sets it
    outcomes = {}
    for index, lead in enumerate(RACE_OFFSETS):
        addr = base + index * 0x1000
        what = f"FABRIC cleared {lead} edges after the ERROR"
        event = await withheld_read_error(ctl, addr, arid=0x10 + index)
        measured = await race(ctl, bench, log, "rspa", status_reg, fabric, lead)
        check(await ctl.wait_resp(event) == RESP_SLVERR, f"{what}: read that got ERROR")
        await ctl.cycles(10)
        status = await ctl.read_reg("ERR_STATUS")
        bench.note(status & ~fabric == 0, f"{what}: ERR_STATUS 0x{status:02x}")
        bench.note(ctl.irq() == int(status != 0), f"{what}: irq_o {ctl.irq()} with ERR_STATUS 0x{status:02x}")

        # The entry is pushed whatever the write
        count, entries = await pop_all(ctl)
        want = log_entry("FABRIC", 0x10 + index, home.tag_of(line_of(addr), read=True), addr)
        bench.note(count == 1 and entries == [want],
                   f"{what}: log held {[fmt(entry) for entry in entries]}, expected {fmt(want)}")
        outcomes[measured] = "set" if status & fabric else "clear"
        await ctl.write_reg("ERR_STATUS", ERR_ALL)
    one_switch(bench, outcomes, "set", "clear", "FABRIC after its own clear")

    # W1C of every other bit, LOG_OVERFLOW among them, swept across an ERROR that meets a full log
    fill = await fill_log(ctl, log, base + 0x10_0000)
    await ctl.write_reg("ERR_STATUS", ERR_ALL)
    outcomes = {}
    for index, lead in enumerate(RACE_OFFSETS):
        addr = base + 0x20_0000 + index * 0x1000
        what = f"bits other than FABRIC cleared {lead} edges after the ERROR"
        event = await withheld_read_error(ctl, addr, arid=0x30 + index)
        measured = await race(ctl, bench, log, "rspa", status_reg, ERR_ALL & ~fabric, lead)
        check(await ctl.wait_resp(event) == RESP_SLVERR, f"{what}: read that got ERROR")
        await ctl.cycles(10)
        status = await ctl.read_reg("ERR_STATUS")
        bench.note(status & fabric, f"{what}: FABRIC lost, ERR_STATUS 0x{status:02x}")
        bench.note(status & ~(fabric | overflow) == 0, f"{what}: ERR_STATUS 0x{status:02x}")
        bench.note(ctl.irq() == 1, f"{what}: irq_o low with ERR_STATUS 0x{status:02x}")
        count = await ctl.read_reg("ERR_LOG_COUNT")
        bench.note(count == LOG_ENTRIES, f"{what}: ERR_LOG_COUNT {count} with a full log")
        outcomes[measured] = "set" if status & overflow else "clear"
        await ctl.write_reg("ERR_STATUS", ERR_ALL)
    one_switch(bench, outcomes, "set", "clear", "LOG_OVERFLOW after its own clear")

    # The full log kept its first entries
    count, entries = await pop_all(ctl)
    bench.note(count == LOG_ENTRIES and entries == fill,
               f"log held {[fmt(entry) for entry in entries]}, expected {[fmt(entry) for entry in fill]}")
    await bench.finish()


@cocotb.test()
async def test_err_log_push_pop_full(dut):
    ctl, bench, log = await quiesce_control(dut, max_cycles=150_000, **FAST_HOME)
    home = ctl.home
    home.error_delay = (3, 3)
    pop_reg = offset("ERR_LOG_POP")
    overflow = ERR_BIT["LOG_OVERFLOW"]
    base = 0x0000_1800_0000
    point = 0

    # One kind of event per lane: ERROR on RSP.A, COMP with error on RSP.C, poison on DAT.I
    for kind, lane, log_type in (("read ERROR", "rspa", "FABRIC"), ("COMP error", "rspc", "FABRIC"),
                                 ("poisoned READ_DATA", "dati", "POISON")):
        outcomes = {}
        for lead in RACE_OFFSETS:
            region = base + point * 0x10_0000
            point += 1
            what = f"pop {lead} edges after a {kind} into a full log"
            fill = await fill_log(ctl, log, region)

            # The event, withheld at the home
            addr = region + 0x8000
            line = line_of(addr)
            axi_id = 0x40 + point % 0x40
            if lane == "rspc":
                home.inject(line, "hold_comp_error")
                ctl.ref.plan_write(addr, RESP_SLVERR, commit=True)
                event = ctl.write_nowait(addr, awid=axi_id)
            else:
                home.inject(line, "hold_error" if lane == "rspa" else "hold_poison", read=True)
                ctl.ref.plan_read(addr, RESP_SLVERR, "zero" if lane == "rspa" else "home")
                event = ctl.read_nowait(addr, arid=axi_id)
            await ctl.until(lambda: len(home.held) == 1, 300, f"{what}: withheld message")

            measured = await race(ctl, bench, log, lane, pop_reg, 1, lead)
            check(await ctl.wait_resp(event) == RESP_SLVERR, f"{what}: transfer of the event")
            await ctl.cycles(10)
            tag = home.commit_of(line)[0]["tag"] if lane == "rspc" else home.tag_of(line, read=True)
            new = log_entry(log_type, axi_id, tag, addr)
            status = await ctl.read_reg("ERR_STATUS")
            count, entries = await pop_all(ctl)

            # Pushed after the pop, or dropped by the full log before it
            seen = (count, entries, status & overflow)
            if seen == (LOG_ENTRIES, fill[1:] + [new], 0):
                outcomes[measured] = "pushed"
            elif seen == (LOG_ENTRIES - 1, fill[1:], overflow):
                outcomes[measured] = "dropped"
            else:
                outcomes[measured] = "neither"
                bench.note(False, f"{what}: count {count}, LOG_OVERFLOW {int(bool(status & overflow))}, "
                                  f"log {[fmt(entry) for entry in entries]}, first entries "
                                  f"{[fmt(entry) for entry in fill]}, new {fmt(new)}")
            bench.note(status & ERR_BIT[log_type], f"{what}: ERR_STATUS 0x{status:02x} lacks {log_type}")
            await ctl.write_reg("ERR_STATUS", ERR_ALL)
        one_switch(bench, outcomes, "pushed", "dropped", f"{kind} against a pop of a full log")
    await bench.finish()
