"""NoC system tests with one Butterfly-DMC behind memory node 0"""

import importlib.util
import logging
import os
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster

from env import params as param_sets
from env.address import map_line, owner_of, unmap
from env.top_env import Env
from noc.env.memory import MemoryModel
from noc.env.noc_env import (CLK_HIGH_PS, CLK_PERIOD_PS, MEM_INPUTS, PCLK_PERIOD_PS, REG, REQ_INPUTS, ApbRequester,
                             NocEnv, bound_offset, maxlat_offset, table_offset, value_of, viol_cnt_offset)
from noc.model import bound_calc
from noc.model.bound_calc import Composed
from noc.model.mesh import SLOTS, Mesh, Schedule


def load_controller_bound_calc():
    # Load it by its path, because "import model" finds the NoC's model package first
    dv_dir = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    path = os.path.join(dv_dir, "model", "bound_calc.py")
    spec = importlib.util.spec_from_file_location("controller_bound_calc", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


controller_bound_calc = load_controller_bound_calc()

SEED = 20260101
PARAM_SET = "short_timing"
CHANNEL = 0
CHAN_POS = 12
BURST_BYTES = 128
LINE_BYTES = 64
BEAT_BYTES = 16
CLASS_OPEN_READ, CLASS_CLOSED_READ = 0, 1
MAX_CYCLES = 40_000

# Four 2-line reads per requestor fill the controller's 8-line read-return
# buffer, the most the end-to-end bound allows
STREAM_WORKERS = 4

UTILIZATION_TARGET = 0.60
WARM_UP_CYCLES = 400
WINDOW_CYCLES = 3000

HELD_REQUESTOR = 2
HOLD_CYCLES = 4000
HELD_WORKERS = 8
RREADY_STREAM_CYCLES = HOLD_CYCLES + 600
SIDE_BURST_BYTES = 256


class ControllerView:
    """The wrapper as the controller environment expects it: axiR_* names lead to the g_ctrl[R] mirrors"""

    def __init__(self, tb):
        self._tb = tb
        self._scopes = {}

    def __getattr__(self, name):
        if name.startswith("axi") and name[3:4].isdigit() and name[4:5] == "_":
            port = int(name[3])
            if port not in self._scopes:
                self._scopes[port] = self._tb[f"g_ctrl[{port}]"]
            return getattr(self._scopes[port], "axi_" + name[5:])
        return getattr(self._tb, name)


class NocApbView:
    """The NoC register port under the apb_* names that ApbRequester drives"""

    def __init__(self, tb):
        self._tb = tb

    def __getattr__(self, name):
        if name.startswith("apb_"):
            return getattr(self._tb, "noc_" + name)
        return getattr(self._tb, name)


class Detached:
    """Stands in for a master port that the controller answers, so the memory model drives nothing there"""

    def __getattr__(self, name):
        return self

    def __setattr__(self, name, value):
        pass


class MemoryPorts:
    """The wrapper as the memory model indexes it, with master ports 0 to 7 detached"""

    def __init__(self, tb, first_port):
        self._tb = tb
        self._first_port = first_port

    def __getitem__(self, name):
        port = int(name[name.index("[") + 1:name.index("]")])
        return self._tb[name] if port >= self._first_port else Detached()


class MemoryObservation:
    """Valid and ready vectors of the master ports in one cycle, and the fields of a port on demand"""

    FIELDS = NocEnv.MEM_FIELDS

    def __init__(self, vectors, scopes):
        self.mem_valid = {channel: value_of(valid) for channel, (valid, _) in vectors.items()}
        self.mem_ready = {channel: value_of(ready) for channel, (_, ready) in vectors.items()}
        self.scopes = scopes

    def mem_fields(self, channel, port):
        scope = self.scopes[port]
        return {name[len(channel):]: value_of(getattr(scope, "axi_" + name)) for name in self.FIELDS[channel]}


class Burst:
    def __init__(self, req, ch, seq, ident, addr, beats, accepted):
        self.req = req
        self.ch = ch
        self.seq = seq
        self.ident = ident
        self.addr = addr
        self.beats = beats
        self.lines = -(-beats * BEAT_BYTES // LINE_BYTES)
        self.accepted = accepted
        self.seen = 0
        self.flits = []
        self.end = None


class AccessLog:
    """AR and R handshakes at the requestor ports, AR handshakes at the controller ports and RD completions"""

    def __init__(self, env):
        self.env = env
        tb = env.tb
        self.ar = (tb.req_arvalid, tb.req_arready)
        self.r = (tb.req_rvalid, tb.req_rready)
        self.scopes = [tb[f"g_req[{req}]"] for req in range(8)]
        self.open = [dict() for _ in range(8)]
        self.bursts = {(req, ch): [] for req in range(8) for ch in range(4)}
        self.ctrl_ar = [[] for _ in range(8)]
        self.line_done = [[] for _ in range(8)]
        self.disturbed = [True] * 8
        self.rready_low = [0] * 8
        self.rvalid_waiting = [0] * 8
        self.ctrl_r = (tb.mem_rvalid, tb.mem_rready)
        self.ctrl_stalled = [0] * 8
        env.axi_listeners.append(self.controller_event)
        env.add_listener(self.command)

    def sample(self, cycle):
        ar = value_of(self.ar[0]) & value_of(self.ar[1])
        rvalid = value_of(self.r[0])
        rready = value_of(self.r[1])
        stalled = value_of(self.ctrl_r[0]) & ~value_of(self.ctrl_r[1])
        for req in range(8):
            if stalled >> req & 1:
                self.ctrl_stalled[req] += 1
            bit = 1 << req
            if not rready & bit:
                self.rready_low[req] += 1
                if rvalid & bit:
                    self.rvalid_waiting[req] += 1
            if ar & bit:
                self.accept(req, cycle)
            if rvalid & rready & bit:
                self.beat(req, cycle)

    def accept(self, req, cycle):
        scope = self.scopes[req]
        addr = value_of(scope.axi_araddr)
        ident = value_of(scope.axi_arid)
        ch = (addr >> CHAN_POS) & 3
        queue = self.bursts[(req, ch)]
        burst = Burst(req, ch, len(queue), ident, addr, value_of(scope.axi_arlen) + 1, cycle)
        queue.append(burst)
        self.open[req].setdefault(ident, deque()).append(burst)

    def beat(self, req, cycle):
        scope = self.scopes[req]
        ident = value_of(scope.axi_rid)
        pending = self.open[req].get(ident)
        assert pending, f"requestor {req}: R beat with RID {ident} and no read outstanding"
        burst = pending[0]
        burst.seen += 1
        last = value_of(scope.axi_rlast)

        # An R flit closes at its fourth beat or at RLAST
        if burst.seen % 4 == 0 or last:
            burst.flits.append(cycle)
        if last:
            assert burst.seen == burst.beats, (f"requestor {req}: RLAST on beat {burst.seen} of a "
                                               f"{burst.beats}-beat read")
            burst.end = cycle
            pending.popleft()

    def controller_event(self, port, channel, cycle, fields):
        if channel == "ar":
            self.ctrl_ar[port].append(cycle)
        elif channel in ("aw", "w"):
            raise AssertionError(f"controller port {port}: {channel.upper()} handshake in a read-only test")

    def command(self, cycle, phase, command):
        """Completion cycle and class of every read line, per requestor in stream order.

        A read-only stream of one row per bank needs an ACT only after a refresh or for its first access, and
        the generator issues that ACT for its current access, so a line is taken as closed when an ACT to its
        requestor's banks, a PREA or a REF lies between the requestor's previous RD and its own.
        """
        env = self.env
        name = command["cmd"]
        if name in ("PREA", "REF"):
            self.disturbed = [True] * 8
            return
        if name not in ("ACT", "RD"):
            return
        owner = owner_of(env.part, command["bank"])
        if owner is None:
            return
        if name == "ACT":
            self.disturbed[owner] = True
            return
        clock = 4 * cycle + phase + env.params.trddata_en + env.params.tphy_rdlat + 3
        klass = CLASS_CLOSED_READ if self.disturbed[owner] else CLASS_OPEN_READ
        self.line_done[owner].append((clock // 4, klass))
        self.disturbed[owner] = False

    def composed(self, schedule, burst, line_bounds):
        """(latency, bound, terms) of a completed read under the end-to-end bound of the specification"""
        mesh = schedule.mesh
        req, ch = burst.req, burst.ch
        terms = Composed(schedule, mesh.conn(req, ch))
        earlier = self.bursts[(req, ch)][:burst.seq]
        ctrl_ar = self.ctrl_ar[req]
        handshake = ctrl_ar[burst.seq]

        # A: an earlier AR not yet at the controller may still sit in the source queue
        ahead = int(any(index >= len(ctrl_ar) or ctrl_ar[index] > burst.accepted + 1
                        for index in range(len(earlier))))

        # L: lines of this read, and earlier lines not complete at the controller's AR handshake
        done = self.line_done[req]
        first_line = sum(item.lines for item in earlier)
        counted = [line for line in range(first_line) if line >= len(done) or done[line][0] >= handshake]
        counted += range(first_line, first_line + burst.lines)
        lines_bound = sum(line_bounds[done[line][1]] if line < len(done) else max(line_bounds) for line in counted)

        # F: earlier flits of this read, and flits of earlier reads handed over late enough to delay it
        since = burst.accepted - terms.gap - terms.delay - 1
        flits = len(burst.flits) - 1 + sum(1 for item in earlier for cycle in item.flits if cycle > since)

        last_flit = burst.beats - 4 * (len(burst.flits) - 1)
        bound = terms.read(lines_bound, ahead=ahead, flits_ahead=flits, line_beats=4, flit_beats=last_flit)
        return burst.end - burst.accepted, bound, (ahead, len(counted), flits)


class SystemEnv(Env):
    """Controller environment on the system wrapper, with the NoC's requestor ports, memory models and APB"""

    def __init__(self, dut, params, seed=SEED, max_cycles=MAX_CYCLES):
        super().__init__(ControllerView(dut), params, seed=seed, max_cycles=max_cycles)
        self.tb = dut
        self.mesh = Mesh()
        self.noc_apb = ApbRequester(NocApbView(dut))
        self.first_mem_port = self.mesh.num_req
        self.mem = None
        self.access = AccessLog(self)
        self.cycle_listeners.append(self.access.sample)
        self.schedule = None
        self.read_bounds = None

    def _make_masters(self):
        tb = self.tb
        self.axi = []
        for req in range(self.mesh.num_req):
            master = AxiMaster(AxiBus.from_prefix(tb[f"g_req[{req}]"], "axi"), tb.clk, tb.rst_n,
                               reset_active_level=False)
            for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                            master.read_if.ar_channel, master.read_if.r_channel):
                channel.log.setLevel(logging.WARNING)
            logging.getLogger(master.write_if.log.name).setLevel(logging.WARNING)
            logging.getLogger(master.read_if.log.name).setLevel(logging.WARNING)
            self.axi.append(master)

    def _make_apb(self):
        # The APB bus needs the simulator's handles, not the controller view
        self.apb = ApbMaster(ApbBus.from_prefix(self.tb, "apb"), self.tb.pclk, timeout_max=2000, seednum=self.seed)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)

    def _make_memory(self):
        tb = self.tb
        mesh = self.mesh
        self.mem = MemoryModel(MemoryPorts(tb, self.first_mem_port), seed=self.seed)
        for port in range(self.first_mem_port):
            for channel in ("ar", "aw", "w", "r", "b"):
                self.mem.hold(port, channel)
        self.mem.reset()
        self.mem_vectors = {channel: (getattr(tb, f"mem_{channel}valid"), getattr(tb, f"mem_{channel}ready"))
                            for channel in ("ar", "aw", "w", "r", "b")}
        self.mem_scopes = {port: tb[f"g_mem[{port}]"] for port in range(self.first_mem_port, mesh.num_conn)}
        self.cycle_listeners.append(self._sample_memory)
        cocotb.start_soon(self._drive_memory())

    def _sample_memory(self, cycle):
        self.mem.sample(cycle, MemoryObservation(self.mem_vectors, self.mem_scopes), in_reset=self.in_reset)

    async def _drive_memory(self):
        while True:
            await RisingEdge(self.tb.clk)
            self.mem.drive()

    async def start(self):
        """Idle inputs, one core reset for both blocks falling before the first clock edge, then release"""
        tb = self.tb
        for prefix in ("apb_", "noc_apb_"):
            for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
                getattr(tb, prefix + name).value = 0
        for req in range(self.mesh.num_req):
            scope = tb[f"g_req[{req}]"]
            for name in REQ_INPUTS:
                getattr(scope, "axi_" + name).value = 0
        for port in range(self.first_mem_port, self.mesh.num_conn):
            scope = tb[f"g_mem[{port}]"]
            for name in MEM_INPUTS:
                getattr(scope, "axi_" + name).value = 0
        self.phy.prepare()

        # Take both resets low before the first clock edge, since every flop starts at all ones
        self.in_reset = True
        tb.rst_n.value = 1
        tb.presetn.value = 1
        await Timer(100, unit="ps")
        tb.rst_n.value = 0
        tb.presetn.value = 0
        Clock(tb.clk, CLK_PERIOD_PS, unit="ps", period_high=CLK_HIGH_PS).start(start_high=False)
        await Timer(777, unit="ps")
        Clock(tb.pclk, PCLK_PERIOD_PS, unit="ps").start(start_high=False)

        self._make_masters()
        self._make_apb()
        self._make_memory()
        self._main = cocotb.start_soon(self._run())

        # Release the core reset after both blocks have been clocked in reset
        await ClockCycles(tb.clk, 8)
        tb.assertions_on.value = 1
        await RisingEdge(tb.clk)
        tb.rst_n.value = 1
        tb.presetn.value = 1
        self.in_reset = False
        await ClockCycles(tb.pclk, 6)
        await ClockCycles(tb.clk, 16)
        self.log.info("resets released, cycle %d", self.cycle)

    # NoC registers

    async def noc_read(self, offset):
        return await self.noc_apb.transfer(offset)

    async def read_schedule(self):
        """Running schedule from the TABLE and PERIOD registers, checked against the BOUND registers"""
        mesh = self.mesh
        ident = await self.noc_read(REG["ID"])
        assert ident == 0x4E4F4301, f"NoC ID reads 0x{ident:08x}"
        period = await self.noc_read(REG["PERIOD"])
        chan_pos = await self.noc_read(REG["CHAN_POS"])
        assert chan_pos == CHAN_POS, f"CHAN_POS reads {chan_pos}, the test decodes channels at {CHAN_POS}"
        words = [[await self.noc_read(table_offset(node, word)) for word in range(SLOTS // 8)]
                 for node in range(mesh.num_node)]
        schedule = Schedule.from_words(mesh, period, words, name="read back")
        result = bound_calc.check(schedule)
        assert result.passed, f"running schedule refused by the bound calculator: {result}"
        bounds = bound_calc.bounds(schedule)
        registers = [await self.noc_read(bound_offset(flow)) for flow in range(mesh.num_flow)]
        differ = [(flow, seen, want) for flow, (seen, want) in enumerate(zip(registers, bounds)) if seen != want]
        assert not differ, f"NoC BOUND registers differ from the schedule's bounds (flow, register, bound): {differ}"
        self.schedule = schedule
        self.log.info("NoC schedule read back: period %d, flow bounds %d to %d cycles", period, min(bounds),
                      max(bounds))
        return schedule

    async def noc_monitor(self):
        mesh = self.mesh
        maxlat = [await self.noc_read(maxlat_offset(flow)) for flow in range(mesh.num_flow)]
        viol = [await self.noc_read(viol_cnt_offset(flow)) for flow in range(mesh.num_flow)]
        bits = await self.noc_read(REG["VIOL_BITS0"]) | await self.noc_read(REG["VIOL_BITS1"]) << 32
        err = await self.noc_read(REG["ERR"])
        return maxlat, viol, bits, err

    # controller bounds

    async def read_line_bounds(self):
        """Open-read and closed-read bound of every requestor from the controller's BOUND registers"""
        self.read_bounds = []
        for req in range(8):
            self.read_bounds.append([await self.read_reg(f"BOUND[{req}][{klass}]")
                                     for klass in (CLASS_OPEN_READ, CLASS_CLOSED_READ)])
        self.log.info("controller read bounds (open, closed) per requestor: %s", self.read_bounds)


# helpers

async def setup(dut):
    params = param_sets.load(PARAM_SET)
    env = SystemEnv(dut, params)
    await env.start()

    # Read the NoC schedule while the controller initializes
    schedule_task = cocotb.start_soon(env.read_schedule())
    await env.bring_up(bounds=controller_bound_calc.bounds(params))
    await schedule_task
    await env.read_line_bounds()
    return env


def noc_address(ctrl_addr, ch=CHANNEL):
    low = ctrl_addr & ((1 << CHAN_POS) - 1)
    return ((ctrl_addr >> CHAN_POS) << (CHAN_POS + 2)) | (ch << CHAN_POS) | low


def expected_data(env, req, ch, ctrl_addr, length):
    """DRAM contents behind the controller, or the memory model's contents on the other channels"""
    data = bytearray()
    if ch != CHANNEL:
        for offset in range(0, length, BEAT_BYTES):
            word, _ = env.mem.read_word(ch, ctrl_addr + offset)
            data += word.to_bytes(BEAT_BYTES, "little")
        return bytes(data)
    for offset in range(0, length, LINE_BYTES):
        bank, row, col = map_line(env.part[req], ctrl_addr + offset)
        data += env.rank.read_line(bank, row, col)
    return bytes(data)


class Stream:
    """Reads of one requestor to one channel, row hits in row req of its own two banks on channel 0"""

    def __init__(self, env, req, workers, ch=CHANNEL, burst_bytes=BURST_BYTES, first_id=0):
        self.env = env
        self.req = req
        self.ch = ch
        self.burst_bytes = burst_bytes
        self.workers = workers
        self.running = True
        self.done = 0
        self.failed = 0
        self.first_errors = []
        self.tasks = [cocotb.start_soon(self.worker(index, first_id + index)) for index in range(workers)]

    def ctrl_address(self, count):
        mask = self.env.part[self.req]
        if self.ch != CHANNEL:
            return (self.req << 16) + (count * self.burst_bytes) % 16384
        banks = [bank for bank in range(16) if mask >> bank & 1]
        col = (count // len(banks) * (self.burst_bytes // LINE_BYTES)) % 128
        return unmap(mask, banks[count % len(banks)], self.req, col)

    async def worker(self, index, ident):
        env = self.env
        count = index
        while self.running:
            ctrl_addr = self.ctrl_address(count)
            response = await env.axi[self.req].read(noc_address(ctrl_addr, self.ch), self.burst_bytes, arid=ident)
            if response.resp != 0:
                self.error(f"RRESP {response.resp} at channel {self.ch} address 0x{ctrl_addr:x}")
            elif bytes(response.data) != expected_data(env, self.req, self.ch, ctrl_addr, self.burst_bytes):
                self.error(f"wrong data from channel {self.ch} address 0x{ctrl_addr:x}")
            self.done += 1
            count += self.workers

    def error(self, text):
        self.failed += 1
        if len(self.first_errors) < 3:
            self.first_errors.append(text)

    @property
    def errors(self):
        if not self.failed:
            return []
        return [f"requestor {self.req}: {self.failed} of {self.done} reads failed, first {self.first_errors}"]

    async def stop(self):
        self.running = False
        for task in self.tasks:
            await task


def check_composed(env, requestors):
    """Every completed read of the requestors against its end-to-end bound; prints the worst per requestor"""
    access = env.access
    problems = []
    env.log.info("end-to-end read latency per requestor: reads, worst latency, its bound, (A, lines, flits)")
    for req in requestors:
        worst = None
        count = 0
        over = []
        for burst in access.bursts[(req, CHANNEL)]:
            if burst.end is None:
                problems.append(f"requestor {req}: read {burst.seq} accepted in cycle {burst.accepted} never ended")
                continue
            latency, bound, terms = access.composed(env.schedule, burst, env.read_bounds[req])
            count += 1
            if latency > bound:
                over.append(f"read {burst.seq} accepted in cycle {burst.accepted} took {latency} cycles, bound {bound} "
                            f"(A, lines, flits {terms})")
            if worst is None or latency - bound > worst[0] - worst[1]:
                worst = (latency, bound, terms)
        if over:
            problems.append(f"requestor {req}: {len(over)} of {count} reads over their end-to-end bound, "
                            f"first {over[0]}")
        if worst is None:
            problems.append(f"requestor {req}: no read completed")
            continue
        env.log.info("  requestor %d: %4d reads, worst %4d of %4d cycles %s", req, count, *worst)
        print(f"REQUESTOR {req} worst read latency {worst[0]} cycles against its bound {worst[1]} cycles, "
              f"{count} reads")
    return problems


async def check_noc(env, flows_printed):
    """NoC ERR, violations and every flow's MAXLAT against its bound"""
    maxlat, viol, bits, err = await env.noc_monitor()
    bounds = bound_calc.bounds(env.schedule)
    problems = []
    if err:
        problems.append(f"NoC ERR reads 0x{err:x}")
    if bits or any(viol):
        problems.append(f"NoC VIOL_BITS 0x{bits:x}, VIOL_CNT {[(f, n) for f, n in enumerate(viol) if n]}")
    over = [(flow, seen, bound) for flow, (seen, bound) in enumerate(zip(maxlat, bounds)) if seen > bound]
    if over:
        problems.append(f"NoC MAXLAT over the flow bound (flow, MAXLAT, bound): {over}")
    for flow in flows_printed:
        env.log.info("  NoC flow %2d %-12s MAXLAT %3d, bound %3d", flow, env.mesh.flow_name(flow), maxlat[flow],
                     bounds[flow])
    return problems, maxlat


async def check_controller(env):
    counts = [await env.read_reg(f"VIOL_CNT[{req}]") for req in range(8)]
    env.log.info("controller VIOL_CNT per requestor: %s", counts)
    problems = [f"controller VIOL_CNT {counts}"] if any(counts) else []

    # Keep the other findings of the test when the controller environment's own checks fail
    try:
        await env.final_checks()
    except AssertionError as error:
        problems.append(f"controller environment: {error}")
    return problems


def channel_flows(env, requestors):
    mesh = env.mesh
    return [mesh.flow(mesh.conn(req, CHANNEL), response) for req in requestors for response in (False, True)]


# tests

@cocotb.test()
async def test_system_row_hit_read_utilization(dut):
    """Figures: controller data-bus utilization, worst end-to-end read latency against its bound per requestor"""
    env = await setup(dut)
    requestors = range(8)

    env.log.info("eight requestors stream %d-byte row-hit reads to channel 0, %d outstanding each", BURST_BYTES,
                 STREAM_WORKERS)
    streams = [Stream(env, req, STREAM_WORKERS) for req in requestors]
    await ClockCycles(dut.clk, WARM_UP_CYCLES)

    # Measure the data bus as the controller's own utilization test does
    env.rank.mark()
    acts = env.rank.stats["acts"]
    refreshes = env.rank.stats["refreshes"]
    start = env.cycle
    await ClockCycles(dut.clk, WINDOW_CYCLES)
    utilization = env.rank.utilization()
    window = env.cycle - start
    acts = env.rank.stats["acts"] - acts
    refreshes = env.rank.stats["refreshes"] - refreshes

    env.log.info("stopping the streams at cycle %d", env.cycle)
    for stream in streams:
        await stream.stop()
    await ClockCycles(dut.clk, 200)

    env.log.info("data-bus utilization %.1f%% over %d cycles (%d ACT, %d REF in the window), target at least %.0f%%",
                 100 * utilization, window, acts, refreshes, 100 * UTILIZATION_TARGET)
    print(f"UTILIZATION {100 * utilization:.1f}% over {window} cycles, target at least {100 * UTILIZATION_TARGET:.0f}%")

    problems = [error for stream in streams for error in stream.errors]
    problems += check_composed(env, requestors)
    noc_problems, _ = await check_noc(env, channel_flows(env, requestors))
    problems += noc_problems
    problems += await check_controller(env)
    if utilization < UTILIZATION_TARGET:
        problems.append(f"data-bus utilization {100 * utilization:.1f}% is below the {100 * UTILIZATION_TARGET:.0f}% "
                        f"target")
    assert not problems, "\n".join(problems[:40])


@cocotb.test()
async def test_system_rready_held_low(dut):
    """Figures: worst end-to-end read latency against its bound and NoC MAXLAT against the flow bound of the
    requestors that keep RREADY high, while one requestor holds it low and the others also read channels 1 to 3"""
    env = await setup(dut)
    held = HELD_REQUESTOR
    others = [req for req in range(8) if req != held]
    access = env.access

    # Fill the held requestor's NoC buffers and the controller's read-return buffer
    env.log.info("requestor %d holds RREADY low for %d cycles with %d reads outstanding, the others stream", held,
                 HOLD_CYCLES, HELD_WORKERS)
    env.axi[held].read_if.r_channel.pause = True
    await ClockCycles(dut.clk, 2)
    low_before = access.rready_low[held]
    waiting_before = access.rvalid_waiting[held]
    stalled_before = access.ctrl_stalled[held]
    lines_before = len(access.line_done[held])
    victim = Stream(env, held, HELD_WORKERS)
    streams = [Stream(env, req, STREAM_WORKERS) for req in others]

    # Reads to the memory models on channels 1 to 3 share each R port with channel 0
    streams += [Stream(env, req, 1, ch=1 + req % 3, burst_bytes=SIDE_BURST_BYTES, first_id=STREAM_WORKERS)
                for req in others]
    await ClockCycles(dut.clk, HOLD_CYCLES)

    problems = []
    held_low = access.rready_low[held] - low_before
    waiting = access.rvalid_waiting[held] - waiting_before
    stalled = access.ctrl_stalled[held] - stalled_before
    lines = len(access.line_done[held]) - lines_before
    env.log.info("requestor %d: RREADY low for %d cycles, RVALID high in %d of them, %d reads completed", held,
                 held_low, waiting, victim.done)
    env.log.info("controller port %d: %d lines read from DRAM, RVALID high with RREADY low in %d cycles", held,
                 lines, stalled)
    if held_low < HOLD_CYCLES:
        problems.append(f"requestor {held}: RREADY low for only {held_low} cycles")
    if victim.done:
        problems.append(f"requestor {held}: {victim.done} reads completed while RREADY was low")
    if waiting < HOLD_CYCLES // 2:
        problems.append(f"requestor {held}: RVALID high in only {waiting} cycles of the hold, too little back-pressure")

    # The held data must back up into the controller, so that its port, not only the NoC, waits
    if stalled < HOLD_CYCLES // 2:
        problems.append(f"controller port {held}: RVALID high with RREADY low in only {stalled} cycles of the hold")

    # Release and let the held data arrive
    env.axi[held].read_if.r_channel.pause = False
    env.log.info("requestor %d releases RREADY at cycle %d", held, env.cycle)
    await ClockCycles(dut.clk, RREADY_STREAM_CYCLES - HOLD_CYCLES)
    await victim.stop()
    for stream in streams:
        await stream.stop()
    await ClockCycles(dut.clk, 200)
    env.log.info("requestor %d: %d reads arrived with their data checked", held, victim.done)
    side = [stream for stream in streams if stream.ch != CHANNEL]
    env.log.info("channels 1 to 3: %d reads with their data checked, %d bursts seen by the memory models",
                 sum(stream.done for stream in side), env.mem.counts["reads"])
    if not all(stream.done for stream in side):
        problems.append("a requestor completed no read on channels 1 to 3")
    if victim.done < HELD_WORKERS:
        problems.append(f"requestor {held}: only {victim.done} reads completed after the release")

    problems += [error for stream in streams + [victim] for error in stream.errors]
    problems += check_composed(env, others)
    noc_problems, maxlat = await check_noc(env, channel_flows(env, range(8)))
    problems += noc_problems
    for flow in channel_flows(env, others):
        print(f"NOC FLOW {flow} ({env.mesh.flow_name(flow)}) MAXLAT {maxlat[flow]} cycles against its bound "
              f"{bound_calc.bounds(env.schedule)[flow]} cycles")
    problems += await check_controller(env)
    assert not problems, "\n".join(problems[:40])
