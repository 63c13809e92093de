# ============================================================================
# scoreboard.py : port events into the model's checker
# ============================================================================

import logging
import os

import mmu_model as mm
from mmu_check import MmuChecker

DEVICE_MASK = 0xFFFF
RELAXED_SHIFT = 16


class Scoreboard:
    """Hands every handshake the monitors see to the model's checker.

    A reset drops every transaction in flight and returns the registers to
    their reset values, so the model and checker start again over the same
    table memory.
    """

    def __init__(self, env, check=True):
        self.env = env
        self.check = check
        self.records = []
        self.irq_value = 0
        self.generation = 0
        self.aw_log = []
        self.ar_log = []
        self.walk_log = []
        self.down_log = {"aw": [], "ar": [], "b": [], "r": []}
        self.up_log = {"b": [], "r": []}
        self.trace = os.environ.get("AGL_TRACE") == "1"
        self.log = logging.getLogger("cocotb.board")
        self._new_model()

    def _new_model(self):
        params = self.env.params
        self.model = mm.MmuModel(self.env.tables, fault_depth=params["FAULT_DEPTH"],
                                 contain_entries=params["CONTAIN_ENTRIES"])
        self.checker = MmuChecker(self.model)
        self.generation += 1

    # ------------------------------------------------------------------ reset
    def reset(self, cycle):
        self._new_model()

    def reset_released(self, cycle):
        pass

    # ------------------------------------------------------------------ upstream
    def up_aw(self, cycle, fields):
        if self.trace:
            self.log.info("%d up AW %s", cycle, {key: hex(value) for key, value in fields.items()})
        user = fields["user"]
        self.aw_log.append((cycle, fields))
        if self.check:
            self.checker.aw_accepted(cycle, fields["id"], fields["addr"], length=fields["len"],
                                     size=fields["size"], burst=fields["burst"], lock=fields["lock"],
                                     cache=fields["cache"], prot=fields["prot"], qos=fields["qos"],
                                     region=fields["region"], device=user & DEVICE_MASK,
                                     relaxed=user >> RELAXED_SHIFT & 1)

    def up_w(self, cycle, data, strb, last):
        if self.trace:
            self.log.info("%d up W strb %x last %d", cycle, strb, last)
        if self.check:
            self.checker.w_accepted(cycle, data, strb, last)

    def up_ar(self, cycle, fields):
        if self.trace:
            self.log.info("%d up AR %s", cycle, {key: hex(value) for key, value in fields.items()})
        self.ar_log.append((cycle, fields))
        if self.check:
            self.checker.ar_accepted(cycle, fields["id"], fields["addr"], length=fields["len"],
                                     size=fields["size"], burst=fields["burst"], lock=fields["lock"],
                                     cache=fields["cache"], prot=fields["prot"], qos=fields["qos"],
                                     region=fields["region"], device=fields["user"] & DEVICE_MASK)

    def up_b(self, cycle, axi_id, resp):
        if self.trace:
            self.log.info("%d up B id %d resp %d", cycle, axi_id, resp)
        self.up_log["b"].append((cycle, axi_id, resp))
        if self.check:
            self.checker.up_b(cycle, axi_id, resp)

    def up_r(self, cycle, axi_id, data, resp, last):
        if self.trace:
            self.log.info("%d up R id %d resp %d last %d", cycle, axi_id, resp, last)
        if last:
            self.up_log["r"].append((cycle, axi_id, resp))
        if self.check:
            self.checker.up_r(cycle, axi_id, data, resp, last)

    # ------------------------------------------------------------------ downstream
    def down_aw(self, cycle, fields):
        if self.trace:
            self.log.info("%d down AW %s", cycle, {key: hex(value) for key, value in fields.items()})
        self.down_log["aw"].append((cycle, fields))
        if self.check:
            self.checker.down_aw(cycle, fields["id"], fields["addr"], fields["len"], fields["size"],
                                 fields["burst"], lock=fields["lock"], cache=fields["cache"],
                                 prot=fields["prot"], qos=fields["qos"], region=fields["region"],
                                 user=fields["user"])

    def down_ar(self, cycle, fields):
        if self.trace:
            self.log.info("%d down AR %s", cycle, {key: hex(value) for key, value in fields.items()})
        self.down_log["ar"].append((cycle, fields))
        if self.check:
            self.checker.down_ar(cycle, fields["id"], fields["addr"], fields["len"], fields["size"],
                                 fields["burst"], lock=fields["lock"], cache=fields["cache"],
                                 prot=fields["prot"], qos=fields["qos"], region=fields["region"])

    def down_w(self, cycle, data, strb, last):
        if self.trace:
            self.log.info("%d down W strb %x last %d", cycle, strb, last)
        if self.check:
            self.checker.down_w(cycle, data, strb, last)

    def down_b(self, cycle, axi_id, resp):
        if self.trace:
            self.log.info("%d down B id %d resp %d", cycle, axi_id, resp)
        self.down_log["b"].append((cycle, axi_id, resp))
        if self.check:
            self.checker.down_b(cycle, axi_id, resp)

    def down_r(self, cycle, axi_id, data, resp, last):
        if self.trace:
            self.log.info("%d down R id %d resp %d last %d", cycle, axi_id, resp, last)
        if last:
            self.down_log["r"].append((cycle, axi_id, resp))
        if self.check:
            self.checker.down_r(cycle, axi_id, data, resp, last)

    # ------------------------------------------------------------------ walk port
    def walk_ar(self, cycle, slot, address):
        if self.trace:
            self.log.info("%d walk AR slot %d 0x%x", cycle, slot, address)
        self.walk_log.append(("ar", cycle, slot, address))

    def walk_r(self, cycle, slot, address, stamp, resp, data):
        if self.trace:
            self.log.info("%d walk R slot %d 0x%x resp %d", cycle, slot, address, resp)
        self.walk_log.append(("r", cycle, slot, address))

    # ------------------------------------------------------------------ registers and interrupt
    def apb(self, cycle, write, addr, data, strb, prdata, pslverr):
        if self.trace:
            self.log.info("%d APB %s 0x%03x wdata 0x%x strb %x rdata 0x%x err %d", cycle, "W" if write else "R", addr, data, strb, prdata, pslverr)
        if not self.check:
            # Register writes still reach the model, so that its translations know DCT and CTRL
            if write:
                self.model.apb_write(cycle, addr, data, strb, pslverr)
            return
        if write:
            self.checker.apb_write(cycle, addr, data, strb, pslverr)
        else:
            self.checker.apb_read(cycle, addr, prdata, pslverr)

    def irq(self, cycle, value):
        if self.trace:
            self.log.info("%d irq %d", cycle, value)
        self.irq_value = value
        if self.check:
            self.checker.irq(cycle, value)

    def record_read(self, cycle, record):
        self.records.append((cycle, record))

    # ------------------------------------------------------------------ end of test
    def final(self, cycle):
        if self.check:
            self.checker.finish()

    def summary(self):
        return self.checker.summary() if self.check else {}
