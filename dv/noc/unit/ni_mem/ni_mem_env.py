"""Testbench of the memory NI: AXI RAM models on the masters, the cycle model
standing in for the network and the requestors, and a shadow memory per
master for the expected read data."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiSlave, AxiSlaveWrite
from cocotbext.axi.sparse_memory import SparseMemory

import ni_mem_model as nm

# Not a multiple of 4 KB, so that a legal burst can straddle the end.
RAM_SIZE = 2**21 + 0x800
BEAT_BYTES = 16
ADDR_NAMES = ("addr", "id", "len", "size", "burst", "lock", "cache", "prot", "qos")
ADDR_WIDTHS = dict(nm.ADDR_FIELDS)


def field(vector, index, width):
    return (vector >> (index * width)) & nm.mask(width)


class WindowMemory:
    """Memory behind one master. An access past its end fails, and the AXI
    slave model answers it with SLVERR."""

    def __init__(self, size):
        self.mem = SparseMemory(size)

    async def read(self, address, length):
        return self.mem.read(address, length)

    async def write(self, address, data):
        self.mem.write(address, data)


class NiMemEnv:
    def __init__(self, dut, seed=1, channel=0, own_read=()):
        self.dut = dut
        self.log = dut._log
        self.random = random.Random(seed)
        self.model = nm.NiMemModel(channel, log=self.log)
        self.cycle = 0
        self.reset_left = 0
        self.on_release = None
        self.backlog = [[] for _ in range(nm.NUM_REQ)]
        self.shadow = [dict() for _ in range(nm.NUM_REQ)]
        self.rams = []
        for index in range(nm.NUM_REQ):
            bus = AxiBus.from_prefix(dut.g_mst[index], "axi")
            target = WindowMemory(RAM_SIZE)
            if index in own_read:
                # the test drives this master's AR and R channels itself
                self.rams.append(AxiSlaveWrite(bus.write, dut.clk, dut.rst_n, target=target,
                                               reset_active_level=False))
            else:
                self.rams.append(AxiSlave(bus, dut.clk, dut.rst_n, target=target,
                                          reset_active_level=False))
        for ram in self.rams:
            for side in (getattr(ram, "write_if", None), getattr(ram, "read_if", None), ram):
                if side is not None and hasattr(side, "log"):
                    side.log.setLevel(logging.WARNING)
        self.watchdog = None

    # setup
    async def start(self, reset_cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        dut.router_ni_flit.value = 0
        dut.regs_ni_table.value = self.model.schedule.table_bits()
        dut.regs_ni_period.value = nm.PERIOD
        dut.regs_ni_start.value = 0
        dut.regs_ni_mon_en.value = 1
        dut.regs_ni_bound.value = self.model.schedule.bound_bits()
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        self.reset_left = reset_cycles
        cocotb.start_soon(self.run())
        await self.cycles(reset_cycles + 1)

    def reset(self, cycles=3):
        self.reset_left = cycles
        self.backlog = [[] for _ in range(nm.NUM_REQ)]

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # per-cycle loop
    async def run(self):
        dut = self.dut
        released = False
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.reset_left > 0:
                self.reset_left -= 1
                rst_value = 0
                released = False
            else:
                rst_value = 1
                if not released:
                    released = True
                    if self.on_release is not None:
                        self.on_release()
                        self.on_release = None
            dut.rst_n.value = rst_value
            self.feed()
            arrival = self.model.arrivals.get(self.cycle)
            dut.router_ni_flit.value = arrival[1] if arrival is not None else 0
            await ReadOnly()
            self.model.step(self.cycle, self.sample(rst_value))
            if self.watchdog is not None and self.cycle > self.watchdog:
                self.model.fail(self.cycle, "cycle watchdog expired")
                self.watchdog = None

    def sample(self, rst_n):
        dut = self.dut
        sample = nm.Sample()
        sample.rst_n = rst_n
        sample.slot = int(dut.ni_regs_slot.value)
        sample.idle = int(dut.ni_regs_idle.value)
        sample.flit_out = int(dut.ni_router_flit.value)
        sample.viol = int(dut.ni_regs_viol_inc.value)
        vec = {}
        for name in ("ni_mem_arvalid", "mem_ni_arready", "ni_mem_awvalid", "mem_ni_awready",
                     "ni_mem_wvalid", "mem_ni_wready", "ni_mem_wlast", "mem_ni_rvalid",
                     "ni_mem_rready", "mem_ni_rlast", "mem_ni_rid", "mem_ni_bvalid",
                     "ni_mem_bready"):
            vec[name] = int(getattr(dut, name).value)
        ar_fields = self.addr_vectors("ar") if vec["ni_mem_arvalid"] else None
        aw_fields = self.addr_vectors("aw") if vec["ni_mem_awvalid"] else None
        if vec["ni_mem_wvalid"]:
            vec["ni_mem_wdata"] = int(dut.ni_mem_wdata.value)
            vec["ni_mem_wstrb"] = int(dut.ni_mem_wstrb.value)
        if vec["mem_ni_rvalid"]:
            vec["mem_ni_rdata"] = int(dut.mem_ni_rdata.value)
            vec["mem_ni_rresp"] = int(dut.mem_ni_rresp.value)
        if vec["mem_ni_bvalid"]:
            vec["mem_ni_bid"] = int(dut.mem_ni_bid.value)
            vec["mem_ni_bresp"] = int(dut.mem_ni_bresp.value)
        for index in range(nm.NUM_REQ):
            master = nm.MasterSample()
            master.arvalid = field(vec["ni_mem_arvalid"], index, 1)
            master.arready = field(vec["mem_ni_arready"], index, 1)
            master.awvalid = field(vec["ni_mem_awvalid"], index, 1)
            master.awready = field(vec["mem_ni_awready"], index, 1)
            master.wvalid = field(vec["ni_mem_wvalid"], index, 1)
            master.wready = field(vec["mem_ni_wready"], index, 1)
            master.wlast = field(vec["ni_mem_wlast"], index, 1)
            master.rvalid = field(vec["mem_ni_rvalid"], index, 1)
            master.rready = field(vec["ni_mem_rready"], index, 1)
            master.rlast = field(vec["mem_ni_rlast"], index, 1)
            master.rid = field(vec["mem_ni_rid"], index, nm.ID_W)
            master.bvalid = field(vec["mem_ni_bvalid"], index, 1)
            master.bready = field(vec["ni_mem_bready"], index, 1)
            if master.arvalid:
                master.ar = {name: field(ar_fields[name], index, ADDR_WIDTHS[name])
                             for name in ADDR_NAMES}
            if master.awvalid:
                master.aw = {name: field(aw_fields[name], index, ADDR_WIDTHS[name])
                             for name in ADDR_NAMES}
            if master.wvalid:
                master.wdata = field(vec["ni_mem_wdata"], index, nm.DATA_W)
                master.wstrb = field(vec["ni_mem_wstrb"], index, nm.STRB_W)
            if master.rvalid:
                master.rdata = field(vec["mem_ni_rdata"], index, nm.DATA_W)
                master.rresp = field(vec["mem_ni_rresp"], index, nm.RESP_W)
            if master.bvalid:
                master.bid = field(vec["mem_ni_bid"], index, nm.ID_W)
                master.bresp = field(vec["mem_ni_bresp"], index, nm.RESP_W)
            sample.master.append(master)
        return sample

    def addr_vectors(self, prefix):
        dut = self.dut
        return {name: int(getattr(dut, f"ni_mem_{prefix}{name}").value) for name in ADDR_NAMES}

    # requestor stimulus, at most 16 reads and 16 writes outstanding each
    def feed(self):
        for req, backlog in enumerate(self.backlog):
            while backlog:
                kind, args = backlog[0]
                queue = self.model.reads[req] if kind == "read" else self.model.writes[req]
                limit = nm.RD_OUTSTANDING if kind == "read" else nm.WR_OUTSTANDING
                if len(queue) >= limit:
                    break
                backlog.pop(0)
                if kind == "read":
                    self.model.read(req, **args)
                else:
                    self.model.write(req, **args)

    def read(self, req, addr, length, rid, **extra):
        expect = []
        for beat in range(length):
            word = addr + BEAT_BYTES * beat
            if word + BEAT_BYTES > RAM_SIZE:
                expect.append((0, nm.SLVERR))
                continue
            data = 0
            for byte in range(BEAT_BYTES):
                data |= self.shadow[req].get(word + byte, 0) << (8 * byte)
            expect.append((data, nm.OKAY))
        args = {"addr": addr, "length": length, "rid": rid, "expect": expect}
        args.update(extra)
        self.backlog[req].append(("read", args))
        return args["expect"]

    def write(self, req, addr, length, wid, strobe_all=False, **extra):
        beats = []
        resp = nm.OKAY
        for beat in range(length):
            data = self.random.getrandbits(nm.DATA_W)
            strb = nm.mask(nm.STRB_W) if strobe_all else self.random.getrandbits(nm.STRB_W)
            word = addr + BEAT_BYTES * beat
            beats.append((data, strb))
            if word + BEAT_BYTES > RAM_SIZE:
                resp = nm.SLVERR
                continue
            for byte in range(BEAT_BYTES):
                if strb >> byte & 1:
                    self.shadow[req][word + byte] = (data >> (8 * byte)) & 0xFF
        args = {"addr": addr, "beats": beats, "wid": wid, "expect_resp": resp}
        args.update(extra)
        self.backlog[req].append(("write", args))
        return resp

    def busy(self):
        model = self.model
        if any(self.backlog) or model.outstanding() or model.arrivals:
            return True
        return any(conn.src[sub] for conn in model.conn for sub in range(3)) or not model.idle()

    async def drain(self, limit=200000):
        # let the cycle loop take the last requests first
        await self.cycles(2)
        start = self.cycle
        while self.busy():
            if self.cycle - start > limit:
                self.model.fail(self.cycle, f"traffic did not drain within {limit} cycles")
                return
            if len(self.model.errors) > 50:
                return
            await RisingEdge(self.dut.clk)
        await self.cycles(4)

    def check(self):
        self.log.info("cycles with R held by a full queue %(rready_low)d, B held %(bready_low)d, "
                      "response slots waiting for a credit %(credit_wait)d, full W buffer "
                      "%(w_buffer_full)d", self.model.stats)
        errors = self.model.errors
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
