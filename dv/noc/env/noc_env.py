"""Cocotb environment around the NoC testbench wrapper"""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Lock, RisingEdge, Timer
from cocotb.types import LogicArray
from cocotbext.axi import AxiBus, AxiMaster

from noc.model import bound_calc
from noc.model.flit import VALID_BIT
from noc.model.mesh import Mesh
from noc.model.noc_model import ModelChecker, NocModel

from .link_checker import LinkChecker
from .memory import MemoryModel

CLK_PERIOD_PS = 2727
CLK_HIGH_PS = 1363
PCLK_PERIOD_PS = 10006
CHANNELS = ("ar", "aw", "w", "b", "r")

# inputs of the wrapper's port scopes
REQ_INPUTS = ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos", "awvalid",
              "wdata", "wstrb", "wlast", "wvalid", "bready", "arid", "araddr", "arlen", "arsize", "arburst", "arlock",
              "arcache", "arprot", "arqos", "arvalid", "rready")
MEM_INPUTS = ("awready", "wready", "bid", "bresp", "bvalid", "arready", "rid", "rdata", "rresp", "rlast", "rvalid")

# register offsets
REG = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "ERR": 0x00C, "CHECK_INFO": 0x010, "COLL_INFO": 0x014,
    "PERIOD": 0x018, "CHAN_POS": 0x01C, "VIOL_BITS0": 0x020, "VIOL_BITS1": 0x024,
}
CTRL_RUN, CTRL_MON_EN, CTRL_MON_CLEAR = 1 << 0, 1 << 1, 1 << 2
CTRL_IE_CHECK, CTRL_IE_COLL, CTRL_IE_VIOL = 1 << 8, 1 << 9, 1 << 10
STATUS_RUNNING, STATUS_IDLE, STATUS_CHECK_BUSY = 1, 2, 4
ERR_CHECK, ERR_COLL = 1, 2


def table_offset(node, word):
    return 0x100 + 16 * node + 4 * word


def bound_offset(flow):
    return 0x200 + 4 * flow


def maxlat_offset(flow):
    return 0x300 + 4 * flow


def viol_cnt_offset(flow):
    return 0x400 + 4 * flow


def mesh_of(dut):
    """Mesh of the build, from the widths of the top's requestor and master port arrays"""
    num_req = len(dut.req_arvalid)
    num_conn = len(dut.mem_arvalid)
    nx = num_conn // num_req
    return Mesh(nx, num_req // nx + 1)


def scope_of(parent, name, index):
    # Verilator names a generate scope "g_req[3]" under its parent, and cocotb 2 finds it by that string only
    return parent[f"{name}[{index}]"]


def value_of(handle):
    # cocotb 2 keeps the simulator's bit string and converts it only here. A value with X or Z bits raises
    # ValueError unless COCOTB_RESOLVE_X is set, and the runner removes that variable for the simulator.
    value = handle.value
    return value.to_unsigned() if isinstance(value, LogicArray) else int(value)


class Observation:
    """One cycle of the ports and observation points, fields read on demand"""

    def __init__(self, env):
        self.env = env
        self.req_valid = {}
        self.req_ready = {}
        self.mem_valid = {}
        self.mem_ready = {}
        self.local_in = None
        self.local_out = None
        self.outputs = None
        self.slots = None

    def req_fields(self, channel, req):
        return self.env.read_fields(self.env.req_handles[req], channel, self.env.REQ_FIELDS[channel])

    def mem_fields(self, channel, port):
        return self.env.read_fields(self.env.mem_handles[port], channel, self.env.MEM_FIELDS[channel])


class ApbRequester:
    """APB4 requester that changes its outputs at falling pclk edges.

    cocotbext-apb drops PSEL in the rising-edge callback of the completing edge, and under Verilator the
    bridge's checker then sees PREADY with PSEL low at that edge. Driving and sampling half a cycle away from
    the edge keeps the APB rules exact.
    """

    def __init__(self, dut, timeout=4000, cycle_of=None):
        self.dut = dut
        self.timeout = timeout
        self.lock = Lock()
        self.cycle_of = cycle_of or (lambda: 0)
        self.window = None

    async def transfer(self, offset, value=0, write=False, expect_error=False):
        dut = self.dut
        async with self.lock:
            # Setup phase, then access phase until PREADY
            await FallingEdge(dut.pclk)
            before = self.cycle_of()
            dut.apb_paddr.value = offset
            dut.apb_pwrite.value = int(write)
            dut.apb_pwdata.value = value if write else 0
            dut.apb_pstrb.value = 0xF if write else 0
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            await FallingEdge(dut.pclk)
            dut.apb_penable.value = 1
            waited = 0
            while not int(dut.apb_pready.value):
                waited += 1
                if waited > self.timeout:
                    raise AssertionError(f"APB {'write' if write else 'read'} of 0x{offset:x}: PREADY low for "
                                         f"{self.timeout} pclk cycles")
                await FallingEdge(dut.pclk)
            data = int(dut.apb_prdata.value)
            error = int(dut.apb_pslverr.value)

            # End the transfer after the completing edge
            await FallingEdge(dut.pclk)
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0

            # Keep the core cycles that can hold the transfer's core cycle, one cycle wide at each end
            self.window = (before + 1, self.cycle_of() + 1)
        if error != int(expect_error):
            raise AssertionError(f"APB {'write' if write else 'read'} of 0x{offset:x}: PSLVERR {error}, expected "
                                 f"{int(expect_error)}")
        return data


class NocEnv:
    """Clocks, resets, AXI masters, memory models, APB, model, link checker and watchdog"""

    REQ_FIELDS = {
        "ar": ("araddr", "arid", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos"),
        "aw": ("awaddr", "awid", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos"),
        "w": ("wdata", "wstrb", "wlast"),
        "b": ("bid", "bresp"),
        "r": ("rid", "rdata", "rresp", "rlast"),
    }
    MEM_FIELDS = REQ_FIELDS

    def __init__(self, dut, schedule, seed=1, max_cycles=60_000, read_latency=2, write_latency=2, chan_pos=12):
        self.dut = dut
        self.top = dut.u_top
        self.mesh = mesh_of(dut)
        self.schedule = schedule
        self.seed = seed
        self.rng = random.Random(seed)
        self.max_cycles = min(max_cycles, int(os.environ.get("NOC_CYCLE_LIMIT", max_cycles)))
        self.log = logging.getLogger("cocotb.noc_env")
        self.log.setLevel(logging.INFO)
        self.cycle = 0
        self.bound_regs = bound_calc.bounds(schedule)
        self.model = NocModel(self.mesh, schedule, self.bound_regs, chan_pos=chan_pos)
        self.checker = ModelChecker(self.model)
        self.links = LinkChecker(self.mesh, schedule)
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.mem = None
        self.axi = []
        self.apb = None
        self.in_reset = True
        self.start_window = False
        self.start_lower = 0
        self.restart_cycle = None
        self.previous_slot = None
        self.period_pending = None
        self.cycle_listeners = []
        self.reset_checks = 0
        self.ready_during_reset = []
        self.walk_end = None

    # signal access

    def read_fields(self, handles, channel, names):
        fields = {}
        for name in names:
            fields[name[len(channel):]] = value_of(handles[name])
        return fields

    def _handles(self):
        top = self.dut
        mesh = self.mesh
        self.req_handles = []
        for req in range(mesh.num_req):
            scope = scope_of(top, "g_req", req)
            self.req_handles.append({name: getattr(scope, "axi_" + name)
                                     for names in self.REQ_FIELDS.values() for name in names})
        self.mem_handles = []
        for port in range(mesh.num_conn):
            scope = scope_of(top, "g_mem", port)
            self.mem_handles.append({name: getattr(scope, "axi_" + name)
                                     for names in self.MEM_FIELDS.values() for name in names})
        self.vectors = {}
        for channel in CHANNELS:
            valid_req = f"req_{channel}valid"
            ready_req = f"req_{channel}ready"
            self.vectors[("req", channel)] = (getattr(top, valid_req), getattr(top, ready_req))
            self.vectors[("mem", channel)] = (getattr(top, f"mem_{channel}valid"), getattr(top, f"mem_{channel}ready"))
        nodes = [scope_of(self.top, "g_node", node) for node in range(mesh.num_node)]
        self.router_out = [node.u_router.router_link_flit for node in nodes]
        self.router_in = [node.u_router.link_router_flit for node in nodes]
        self.slot_handles = [node.inj_slot for node in nodes]

    def observe(self):
        obs = Observation(self)
        for channel in CHANNELS:
            valid, ready = self.vectors[("req", channel)]
            obs.req_valid[channel] = value_of(valid)
            obs.req_ready[channel] = value_of(ready)
            valid, ready = self.vectors[("mem", channel)]
            obs.mem_valid[channel] = value_of(valid)
            obs.mem_ready[channel] = value_of(ready)
        mask = (1 << 600) - 1
        obs.outputs = []
        obs.local_out = []
        for handle in self.router_out:
            value = value_of(handle)
            ports = [(value >> (600 * port)) & mask for port in range(5)] if value else [0] * 5
            obs.outputs.append(ports)
            obs.local_out.append(ports[0] if ports[0] >> VALID_BIT & 1 else 0)
        obs.local_in = [value_of(handle) & mask for handle in self.router_in]
        obs.slots = [value_of(handle) for handle in self.slot_handles]
        return obs

    # start and resets

    async def start(self):
        dut = self.dut
        await self.power_on()
        Clock(dut.pclk, PCLK_PERIOD_PS, unit="ps").start(start_high=False)
        self._handles()
        self.mem = MemoryModel(dut, num_req=self.mesh.num_req, num_ch=self.mesh.num_ch, seed=self.seed,
                               read_latency=self.read_latency, write_latency=self.write_latency)
        self.mem.reset()
        self.axi = []
        for req in range(self.mesh.num_req):
            master = AxiMaster(AxiBus.from_prefix(scope_of(dut, "g_req", req), "axi"), dut.clk, dut.rst_n,
                               reset_active_level=False)
            for name in (master.write_if.log.name, master.read_if.log.name):
                logging.getLogger(name).setLevel(logging.WARNING)
            for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                            master.read_if.ar_channel, master.read_if.r_channel):
                channel.log.setLevel(logging.WARNING)
            self.axi.append(master)
        self.apb = ApbRequester(dut, cycle_of=lambda: self.cycle)
        cocotb.start_soon(self._run())
        cocotb.start_soon(self._drive())
        await ClockCycles(dut.clk, 6)

        # Turn the checker modules on once both clocks have run with the resets asserted
        await ClockCycles(dut.pclk, 2)
        dut.assertions_on.value = 1
        await self.release_core()
        dut.presetn.value = 1
        await ClockCycles(dut.pclk, 6)
        self.log.info("resets released, first core cycle %d", self.first_core_cycle)

    async def power_on(self):
        """Idle inputs, then a falling edge of both resets before the first clock edge.

        The runner starts every variable at all ones (+verilator+rand+reset+1), so that every reset synchronizer
        output falls with its input and every flop with an asynchronous reset is cleared before its first clock
        edge. With random values a synchronizer that starts low never falls, and the checkers of the flops behind
        it fail at that first edge, although in silicon an asserted reset clears them at once.
        """
        dut = self.dut
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, "apb_" + name).value = 0
        for req in range(self.mesh.num_req):
            port = scope_of(dut, "g_req", req)
            for name in REQ_INPUTS:
                getattr(port, "axi_" + name).value = 0
        for index in range(self.mesh.num_conn):
            port = scope_of(dut, "g_mem", index)
            for name in MEM_INPUTS:
                getattr(port, "axi_" + name).value = 0
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await Timer(100, unit="ps")
        dut.rst_n.value = 0
        dut.presetn.value = 0
        Clock(dut.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_HIGH_PS).start(start_high=False)
        await Timer(777, unit="ps")

    async def release_core(self, before_first_cycle=None):
        """Release rst_n after a rising edge; the first core cycle begins at the second edge with it high.

        before_first_cycle runs at the falling edge of the cycle before the first core cycle, so that an AXI
        source unpaused there presents its transfer from the first core cycle on.
        """
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)
        self.first_core_cycle = self.cycle + 2
        self.model.reset(self.first_core_cycle)
        self.checker = ModelChecker(self.model)
        self.links.reset()
        await RisingEdge(self.dut.clk)
        if before_first_cycle is not None:
            await FallingEdge(self.dut.clk)
            before_first_cycle()
        await RisingEdge(self.dut.clk)
        self.in_reset = False

    async def core_reset(self, cycles=6, during=None, before_first_cycle=None):
        """Core reset of the given length; during runs while rst_n is low, after the masters have flushed"""
        self.log.info("core reset asserted at cycle %d", self.cycle)
        self.in_reset = True
        self.walk_end = None
        self.dut.rst_n.value = 0
        self.schedule = self.model.schedule = self.reset_schedule
        self.links.schedule = self.reset_schedule
        self.model.chan_pos = 12
        self.bound_regs = bound_calc.bounds(self.reset_schedule)
        self.model.bound_regs = list(self.bound_regs)
        self.model.mon_en = True
        await ClockCycles(self.dut.clk, 2)
        if during is not None:
            during()
        await ClockCycles(self.dut.clk, max(cycles - 2, 1))
        await self.release_core(before_first_cycle)
        self.log.info("core reset released, first core cycle %d", self.first_core_cycle)

    async def apb_reset(self, cycles=4, first_read=None, limit=64):
        """presetn pulse. With first_read, presetn rises together with the setup phase of a read of that offset,
        driven here directly; returns (PRDATA, PSLVERR, PREADY of every pclk cycle up to completion)."""
        dut = self.dut
        dut.presetn.value = 0
        await ClockCycles(dut.pclk, cycles)
        if first_read is None:
            dut.presetn.value = 1
            await ClockCycles(dut.pclk, 4)
            return None

        # Setup phase in the first pclk cycle with presetn high, then the access phase until PREADY
        await FallingEdge(dut.pclk)
        async with self.apb.lock:
            dut.presetn.value = 1
            dut.apb_psel.value = 1
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0
            dut.apb_paddr.value = first_read
            dut.apb_pstrb.value = 0
            await FallingEdge(dut.pclk)
            dut.apb_penable.value = 1
            ready = []
            while True:
                ready.append(int(dut.apb_pready.value))
                if ready[-1]:
                    break
                if len(ready) > limit:
                    raise AssertionError(f"read of 0x{first_read:x} started with the presetn release: PREADY low "
                                         f"for {limit} pclk cycles")
                await FallingEdge(dut.pclk)
            data = int(dut.apb_prdata.value)
            error = int(dut.apb_pslverr.value)
            await FallingEdge(dut.pclk)
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_paddr.value = 0
        await ClockCycles(dut.pclk, 2)
        return data, error, ready

    @property
    def reset_schedule(self):
        from .schedules import reset_schedule
        return reset_schedule(self.mesh)

    # cycle loop

    async def _drive(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.mem.drive()

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            cycle = self.cycle
            obs = self.observe()
            if self.in_reset:
                self.check_quiet(cycle, obs)
                self.mem.sample(cycle, obs, in_reset=True)
            else:
                self.anchor(cycle, obs.slots[0])
                self.checker.feed(cycle, obs)
                self.links.feed(cycle, obs.outputs, obs.local_in, obs.slots)
                self.mem.sample(cycle, obs)
            for listener in self.cycle_listeners:
                listener(cycle, obs)
            if cycle > self.max_cycles:
                raise AssertionError(f"cycle watchdog: test still running after {self.max_cycles} cycles")

    def check_quiet(self, cycle, obs):
        """Every ready and valid output is low while the core is in reset"""
        if int(self.dut.rst_n.value):
            return
        self.reset_checks += 1
        for channel in ("ar", "aw", "w"):
            if obs.req_ready[channel] or obs.mem_valid[channel]:
                self.ready_during_reset.append(f"cycle {cycle}: req_{channel}ready or mem_{channel}valid high in reset")
        for channel in ("r", "b"):
            if obs.req_valid[channel] or obs.mem_ready[channel]:
                self.ready_during_reset.append(f"cycle {cycle}: req_{channel}valid or mem_{channel}ready high in reset")

    def anchor(self, cycle, slot):
        """Follow the slot counters, and take the new schedule where a start restarts them"""
        model = self.model
        previous, self.previous_slot = self.previous_slot, slot
        if self.start_window and slot == 0 and cycle >= self.start_lower:
            schedule, chan_pos = self.start_schedule
            if model.schedule is not schedule or model.slot(cycle) != 0:
                model.schedule = schedule
                if chan_pos is not None:
                    model.chan_pos = chan_pos
                model.slot_origin = cycle
                self.restart_cycle = cycle
            return
        if model.slot(cycle) == slot:
            return

        # A PERIOD write takes effect at once, and the counters go on counting to the new period
        pending = self.period_pending
        if pending is not None and previous is not None:
            follows = 0 if previous >= pending.period - 1 else previous + 1
            if slot == follows:
                model.schedule = pending
                model.slot_origin = cycle - slot
                self.period_pending = None
                return
        model.error(cycle, f"slot counter reads {slot}, the model expects {model.slot(cycle)}")
        model.slot_origin = cycle - slot

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"{what} not reached within {limit} cycles")
            await ClockCycles(self.dut.clk, 1)

    # registers

    async def write_reg(self, offset, value, expect_error=False):
        await self.apb.transfer(offset, value, write=True, expect_error=expect_error)

    async def read_reg(self, offset, expect_error=False):
        return await self.apb.transfer(offset, expect_error=expect_error)

    async def write_ctrl(self, value, expect_error=False):
        """CTRL write; the model leaves acceptance unpredicted while RUN may change"""
        model = self.model
        was_running = model.running
        running = bool(value & CTRL_RUN)
        model.mon_en_pending = bool(value & CTRL_MON_EN)
        if running != was_running and not expect_error:
            model.run_unknown()
            if running:
                self.start_window = True
        await self.write_reg(REG["CTRL"], value, expect_error)
        if value & CTRL_MON_CLEAR and not expect_error:
            model.clear_monitor()
        model.mon_en = bool(value & CTRL_MON_EN) if not expect_error else model.mon_en
        if not running and not expect_error and not self.inside_walk(value):
            model.stop()

    def inside_walk(self, value):
        """True for a CTRL write with RUN 0 that lands inside the checker walk of a start, which leaves the start
        alone; such a write that may land on either side of the walk's end fails the test"""
        if self.walk_end is None:
            return False
        first, last = self.apb.window
        earliest, latest = self.walk_end
        if last <= earliest:
            self.log.info("CTRL write 0x%x in cycles %d to %d, inside the walk ending in %d to %d", value, first,
                          last, earliest, latest)
            return True
        if first <= latest:
            raise AssertionError(f"CTRL write 0x{value:x} in cycles {first} to {last} may land inside or after the "
                                 f"walk ending in cycles {earliest} to {latest}")
        self.walk_end = None
        return False

    def walk_cycles(self, period):
        """E - W of a start: the checker takes one cycle per slot and node, then two more"""
        return self.mesh.num_node * period + 2

    async def stop(self):
        await self.write_ctrl(CTRL_MON_EN)

    async def wait_status(self, mask, value, limit=20_000):
        start = self.cycle
        while True:
            status = await self.read_reg(REG["STATUS"])
            if status & mask == value:
                return status
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS 0x{status:x}: bits 0x{mask:x} not 0x{value:x} after {limit} cycles")
            await ClockCycles(self.dut.clk, 16)

    async def load_schedule(self, schedule, bounds=None, chan_pos=None):
        """Stop, wait for idle, write tables, period and bounds while stopped and idle"""
        await self.stop()
        await self.wait_status(STATUS_IDLE, STATUS_IDLE)
        for node in range(self.mesh.num_node):
            for word, value in enumerate(schedule.table_words(node)):
                await self.write_reg(table_offset(node, word), value)
        if schedule.period != self.model.schedule.period:
            self.period_pending = schedule
            self.links.expect_period(schedule)
        await self.write_reg(REG["PERIOD"], schedule.period)
        if chan_pos is not None:
            await self.write_reg(REG["CHAN_POS"], chan_pos)
        bounds = bounds or bound_calc.bounds(schedule)
        for flow, bound in enumerate(bounds):
            if bound != self.bound_regs[flow]:
                await self.write_reg(bound_offset(flow), bound)
        self.bound_regs = list(bounds)
        self.model.bound_regs = list(bounds)
        self.pending = (schedule, chan_pos)

    async def run(self, expect_pass=True):
        """RUN=1 while stopped and idle; on a pass the model and checker take the new schedule"""
        await self.write_start(expect_pass)
        return await self.finish_start(expect_pass)

    async def write_start(self, expect_pass=True):
        """CTRL write of RUN=1 in core cycle W; notes the window of the walk's end E and of T0 = E + 4"""
        schedule, chan_pos = getattr(self, "pending", (self.schedule, None))
        if expect_pass:
            self.links.allow_restart(schedule)

        # The counters restart at T0 = W + walk, with W inside the CTRL write
        walk = self.start_walk = self.walk_cycles(schedule.period) + 4
        self.start_schedule = (schedule, chan_pos)
        self.start_lower = self.cycle + walk if expect_pass else float("inf")
        self.restart_cycle = None
        await self.write_ctrl(CTRL_RUN | CTRL_MON_EN)
        self.start_write_cycles = self.apb.window
        first, last = self.start_write_cycles
        self.walk_end = (first + walk - 4, last + walk - 4)
        self.start_upper = last + walk
        return self.start_write_cycles

    async def finish_start(self, expect_pass=True):
        """Waits for the walk's end and, on a pass, for the start"""
        schedule, chan_pos = self.start_schedule
        upper = self.start_upper
        status = await self.wait_status(STATUS_CHECK_BUSY, 0)
        if expect_pass:
            await self.wait_status(STATUS_RUNNING, STATUS_RUNNING)
            await self.wait_for(lambda: self.cycle > upper + 1, upper + 2 - self.cycle + 8, "end of the start window")
            self.take_schedule()
            self.log.info("start of schedule %s written in cycles %d to %d, slot counters restarted in cycle %s",
                          schedule.name, *self.start_write_cycles, self.restart_cycle)
            if self.restart_cycle is None or self.restart_cycle > upper:
                self.model.error(self.cycle, f"slot counters restarted in cycle {self.restart_cycle}, expected in "
                                             f"{self.start_lower} to {upper} (T0 = W + {self.start_walk})")
        else:
            self.model.stop()
            self.links.restart_allowed = False
        self.start_window = False
        self.walk_end = None
        return status

    def take_schedule(self):
        """The model and checker follow the started schedule, running"""
        schedule, chan_pos = self.start_schedule
        self.schedule = schedule
        self.model.schedule = schedule
        if chan_pos is not None:
            self.model.chan_pos = chan_pos
        self.model.running = True
        self.model.run_known = True

    # end of test

    async def drain(self, limit=20_000):
        await self.wait_for(lambda: self.model.idle(), limit, "model idle")
        await ClockCycles(self.dut.clk, 40)

    async def monitor_registers(self):
        maxlat = [await self.read_reg(maxlat_offset(flow)) for flow in range(self.mesh.num_flow)]
        viol = [await self.read_reg(viol_cnt_offset(flow)) for flow in range(self.mesh.num_flow)]
        bits = await self.read_reg(REG["VIOL_BITS0"])

        # Read the second word only where flows 32 to 63 exist, because a smaller mesh refuses it with PSLVERR
        if self.mesh.num_flow > 32:
            bits |= await self.read_reg(REG["VIOL_BITS1"]) << 32
        return maxlat, viol, bits

    def latency_table(self):
        """(flow, flits, latency, bound) per flow, for the flit closest to the bound of the schedule it was
        sent under"""
        rows = []
        bounds = {id(self.schedule): bound_calc.bounds(self.schedule)}
        for flow in range(self.mesh.num_flow):
            worst, worst_bound = 0, bounds[id(self.schedule)][flow]
            for latency, schedule in self.model.flow_sent[flow]:
                bound = bounds.setdefault(id(schedule), bound_calc.bounds(schedule))[flow]
                if worst == 0 or latency * worst_bound > worst * bound:
                    worst, worst_bound = latency, bound
            rows.append((flow, len(self.model.flow_sent[flow]), worst, worst_bound))
        return rows

    def over_bound(self):
        return [(flow, worst, bound) for flow, count, worst, bound in self.latency_table() if bound and worst > bound]

    async def final_checks(self, check_monitor=True, expect_err=0):
        """Drain, then fail on every report"""
        await self.drain()
        problems = []
        problems += self.model.errors
        problems += self.links.errors
        problems += self.ready_during_reset
        over = self.over_bound()
        if over:
            problems.append(f"flits over their flow bound (flow, latency, bound): {over}")
        err = await self.read_reg(REG["ERR"])
        if err != expect_err:
            problems.append(f"ERR reads 0x{err:x}, expected 0x{expect_err:x}")
        if check_monitor:
            maxlat, viol, bits = await self.monitor_registers()
            if maxlat != self.model.maxlat:
                diff = [(flow, seen, want) for flow, (seen, want) in enumerate(zip(maxlat, self.model.maxlat))
                        if seen != want]
                problems.append(f"MAXLAT differs from the model (flow, register, model): {diff[:8]}")
            if viol != self.model.viol_cnt:
                diff = [(flow, seen, want) for flow, (seen, want) in enumerate(zip(viol, self.model.viol_cnt))
                        if seen != want]
                problems.append(f"VIOL_CNT differs from the model (flow, register, model): {diff[:8]}")
            want_bits = sum(1 << flow for flow, count in enumerate(self.model.viol_cnt) if count)
            if bits != want_bits:
                problems.append(f"VIOL_BITS 0x{bits:x}, expected 0x{want_bits:x}")
        self.log.info(self.summary())

        # Log every report, because the assertion message shows only the first ones
        for problem in problems:
            self.log.error("%s", problem)
        assert not problems, "\n".join(problems[:40])

    def summary(self):
        counts = self.checker.counts
        sent = sum(len(latencies) for latencies in self.model.flow_latency)
        return (f"cycle {self.cycle}: {sent} payload flits, {counts['sends']} sends and {counts['arrivals']} arrivals "
                f"matched, {counts['req_beats']} R beats and {counts['mem_beats']} W beats checked; "
                f"{self.links.summary()}; model errors {len(self.model.errors)}")
