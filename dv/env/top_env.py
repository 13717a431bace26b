"""Cocotb environment around bfy_dmc_top.

API
    env = Env(dut, params, seed=1, train_en=True, max_cycles=200_000)
        Builds the clocks, eight cocotbext-axi AxiMasters (env.axi[r]),
        the cocotbext-apb ApbMaster (env.apb), the PHY model (env.rank,
        env.phy), the DFI checker (env.checker) and one scoreboard per port
        (env.sb[r]), all fed from one monitor on the falling edge of clk.
        env.cycle is the current cycle number, the same count the PHY model
        and every monitor use. Cycles past max_cycles fail the test
        (the cycle watchdog).
    await env.start()                      clocks, monitor, both resets
    await env.bring_up(bounds=None)        program the set, INIT_START, wait INIT_DONE
    await env.write_reg(name, value, expect_error=False)
        A CTRL write that clears DRAIN_REQ also passes its first and its
        completion cycle to the checker, which places reconfiguration PREAs
        from them.
    await env.write_drain_only(name, value, expect_error=False)
        Drain-only registers while drained: waits until no refresh falls
        due soon, because STATUS.DRAINED is clear while one is pending.
    await env.read_reg(name) -> int
    await env.wait_status(bit, value=1, limit=50_000)
    await env.drain(), await env.undrain()
    await env.core_reset(cycles=8), await env.apb_reset(cycles=4)
    await env.reinitialize(bounds=None)    core reset, fresh scoreboards, bring-up
    env.adopt_dram_contents()              scoreboards restart from the DRAM model's contents
    await env.cycles(n)                    wait n cycles of clk
    await env.wait_for_cycle(c)            wait for the end of cycle c
    env.add_listener(f), env.add_event_listener(f)
        Extra command and event consumers, for example the reference model:
        f(cycle, phase, command) and f(cycle, name, phase).
    env.axi_listeners
        Callables f(port, channel, cycle, fields) for every AXI handshake
        (channel "aw", "w", "b", "ar", "r"; fields as passed to the scoreboard).
    env.cycle_listeners
        Callables f(cycle) called once per cycle after that cycle's DFI
        commands and AXI handshakes have been passed on.
    env.final_checks(check_dram=True)      scoreboards, checker, PHY, monitor registers
    env.summary() -> text
"""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiMaster

from . import regs
from .address import owner_of, unmap
from .dfi_checker import DfiChecker
from .phy_model import DramRank, PhyModel, background_line
from .scoreboard import PortScoreboard

CLK_PERIOD_PS = 2728
PCLK_PERIOD_PS = 10000
NUM_PORTS = 8


class _PortMonitor:
    """Samples the five channel handshakes of one AXI port"""

    def __init__(self, dut, port, sink):
        prefix = f"axi{port}_"

        def handle(name):
            return getattr(dut, prefix + name)

        self.port = port
        self.sink = sink
        self.aw = (handle("awvalid"), handle("awready"), handle("awid"), handle("awaddr"), handle("awlen"), handle("awsize"), handle("awburst"))
        self.w = (handle("wvalid"), handle("wready"), handle("wdata"), handle("wstrb"), handle("wlast"))
        self.b = (handle("bvalid"), handle("bready"), handle("bid"), handle("bresp"))
        self.ar = (handle("arvalid"), handle("arready"), handle("arid"), handle("araddr"), handle("arlen"), handle("arsize"), handle("arburst"))
        self.r = (handle("rvalid"), handle("rready"), handle("rid"), handle("rdata"), handle("rresp"), handle("rlast"))

    def sample(self, cycle):
        sink = self.sink
        port = self.port
        for channel, signals in (("aw", self.aw), ("w", self.w), ("b", self.b), ("ar", self.ar), ("r", self.r)):
            if signals[0].value == 1 and signals[1].value == 1:
                fields = [int(signal.value) for signal in signals[2:]]
                if channel in ("aw", "ar"):
                    fields[2] += 1
                sink(port, channel, cycle, fields)


class Env:
    def __init__(self, dut, params, seed=1, train_en=True, max_cycles=200_000, ref_limit_cyc=None, log_axi=False):
        self.dut = dut
        self.params = params
        self.seed = seed
        self.rng = random.Random(seed)
        self.train_en = train_en
        self.max_cycles = max_cycles
        self.log = logging.getLogger("cocotb.env")
        self.log.setLevel(logging.INFO)
        self.cycle = 0
        self.part = list(params.part)

        self.rank = DramRank(params)
        self.phy = PhyModel(dut, self.rank, dut.clk)
        self.checker = DfiChecker(params, part=self.part, train_en=train_en, ref_limit_cyc=ref_limit_cyc)
        self.phy.listeners.append(self.checker.feed)
        self.phy.event_listeners.append(self.checker.event)
        self.checker.watch_releases = True
        self.drain_req = False
        self._release_watch = None

        self.sb = [PortScoreboard(r, self.part[r], background=background_line) for r in range(NUM_PORTS)]
        self.rank.on_fault = self._read_fault
        self.axi_listeners = []
        self.cycle_listeners = []
        self.monitors = [_PortMonitor(dut, r, self._axi_event) for r in range(NUM_PORTS)]
        self.axi = []
        self.apb = None
        self.in_reset = False
        self._main = None

        if not log_axi:
            for name in ("cocotb.apb_host", "cocotb.apb_host.apb"):
                logging.getLogger(name).setLevel(logging.WARNING)

    # plumbing

    def add_listener(self, listener):
        self.phy.listeners.append(listener)

    def add_event_listener(self, listener):
        self.phy.event_listeners.append(listener)

    def _axi_event(self, port, channel, cycle, fields):
        sb = self.sb[port]
        if channel == "aw":
            sb.on_aw(cycle, *fields)
        elif channel == "w":
            sb.on_w(cycle, *fields)
        elif channel == "b":
            sb.on_b(cycle, *fields)
        elif channel == "ar":
            sb.on_ar(cycle, *fields)
        else:
            sb.on_r(cycle, fields[0], fields[1], fields[2], fields[3])
        for listener in self.axi_listeners:
            listener(port, channel, cycle, fields)

    def _read_fault(self, clock, bank, row, col_burst):
        port = owner_of(self.part, bank)
        if port is None:
            return
        line = unmap(self.part[port], bank, row, col_burst)
        self.log.info("PHY fault on the RD at clock %d: port %d line 0x%x must end SLVERR", clock, port, line)
        self.sb[port].expect_line_error(line)

    def _make_masters(self):
        dut = self.dut
        self.axi = []
        for r in range(NUM_PORTS):
            logging.getLogger(f"cocotb.{dut._name}.axi{r}").setLevel(logging.WARNING)
            master = AxiMaster(AxiBus.from_prefix(dut, f"axi{r}"), dut.clk, dut.rst_n, reset_active_level=False)
            self.axi.append(master)
            logging.getLogger(master.write_if.log.name).setLevel(logging.WARNING)
            logging.getLogger(master.read_if.log.name).setLevel(logging.WARNING)
            for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                            master.read_if.ar_channel, master.read_if.r_channel):
                channel.log.setLevel(logging.WARNING)

    def _make_apb(self):
        self.apb = ApbMaster(ApbBus.from_prefix(self.dut, "apb"), self.dut.pclk, timeout_max=2000, seednum=self.seed)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)

    async def _run(self):
        phy = self.phy
        monitors = self.monitors
        while True:
            await FallingEdge(self.dut.clk)
            phy.step()
            self.cycle = phy.cycle
            for monitor in monitors:
                monitor.sample(self.cycle)
            for listener in self.cycle_listeners:
                listener(self.cycle)
            if self.cycle > self.max_cycles:
                raise AssertionError(f"cycle watchdog: test still running after {self.max_cycles} cycles")

    # start and resets

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_PS, unit="ps").start())
        await Timer(777, unit="ps")
        cocotb.start_soon(Clock(dut.pclk, PCLK_PERIOD_PS, unit="ps").start())

        dut.rst_n.value = 0
        dut.presetn.value = 0
        dut.dfi_rddata.value = 0
        dut.dfi_rddata_valid.value = 0
        dut.dfi_init_complete.value = 0
        dut.dfi_train_done.value = 0
        self._make_masters()
        self._make_apb()
        self.phy.prepare()
        self._main = cocotb.start_soon(self._run())

        await ClockCycles(dut.pclk, 4)
        await ClockCycles(dut.clk, 4)
        dut.presetn.value = 1
        dut.rst_n.value = 1
        await ClockCycles(dut.pclk, 4)
        await ClockCycles(dut.clk, 4)
        self.log.info("resets released at cycle %d", self.cycle)

    def adopt_dram_contents(self):
        """Scoreboards take the DRAM model's present contents as the starting image of every port."""
        snapshot = {location: bytes(line) for location, line in self.rank.storage.items()}

        def background(bank, row, col_burst):
            line = snapshot.get((bank, row, col_burst))
            return line if line is not None else background_line(bank, row, col_burst)

        for sb in self.sb:
            sb.forget()
            sb.background = background

    async def core_reset(self, cycles=8):
        self.log.info("core reset asserted at cycle %d", self.cycle)
        self.in_reset = True
        self.drain_req = False
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        for sb in self.sb:
            sb.reset()
        self.adopt_dram_contents()
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.log.info("core reset released at cycle %d", self.cycle)

        # The core leaves reset through its synchronizer, and APB transfers before then end PSLVERR.
        await ClockCycles(self.dut.clk, 16)

    async def reinitialize(self, bounds=None):
        """Core reset, fresh scoreboards and a new bring-up, for a second run in one test."""
        await self.core_reset()
        self.sb = [PortScoreboard(r, self.part[r]) for r in range(NUM_PORTS)]
        self.adopt_dram_contents()
        await self.bring_up(bounds=bounds)

    async def apb_reset(self, cycles=4, release=True):
        self.log.info("APB reset asserted at cycle %d", self.cycle)
        self.dut.presetn.value = 0
        if self._release_watch is not None:
            self._release_watch.cancel()
            self._release_watch = None
        self.apb._restart()
        self.apb.clear()
        self.apb._idle.set()
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
            getattr(self.apb.bus, name).value = 0
        await ClockCycles(self.dut.pclk, cycles)
        if release:
            self.dut.presetn.value = 1
        self.log.info("APB reset released at cycle %d", self.cycle)

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_for_cycle(self, target):
        """Return at the rising edge that ends cycle target, whatever clock phase the caller is in."""
        while self.cycle < target:
            await RisingEdge(self.dut.clk)

    # registers

    async def write_reg(self, name, value, expect_error=False):
        drain = (value >> regs.CTRL_DRAIN_REQ) & 1
        if name == "CTRL" and self.drain_req and not drain and not expect_error:
            self._release_watch = cocotb.start_soon(self._time_release())
        await self.apb.write(regs.offset(name), value, error_expected=expect_error)
        if name == "CTRL" and not expect_error:
            self.drain_req = bool(drain)

    async def _time_release(self):
        """Pass the first cycle with apb_psel high and the completion cycle of a CTRL write to the checker"""
        dut = self.dut
        address = regs.offset("CTRL")

        # A pclk edge falls in the cycle that ends at the next rising edge of clk.
        def now():
            return self.cycle + int(dut.clk.value)

        def ours():
            return int(dut.apb_psel.value) and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) == address

        # Find the setup phase, which began at the call when the first edge shows the access phase
        previous = now()
        while True:
            await RisingEdge(dut.pclk)
            await ReadOnly()
            if ours():
                break
            previous = now()
        first = previous if int(dut.apb_penable.value) else now()
        self.checker.release_start(first)

        # Find the edge that completes the access phase
        while True:
            complete = ours() and int(dut.apb_penable.value) and int(dut.apb_pready.value)
            await RisingEdge(dut.pclk)
            if complete:
                break
            await ReadOnly()
        done = now()
        self.checker.release_done(done)
        self._release_watch = None
        self.log.info("CTRL write clearing DRAIN_REQ in cycles %d to %d", first, done)

    async def read_reg(self, name, expect_error=False):
        return await self.apb.read(regs.offset(name), error_expected=expect_error)

    async def wait_status(self, bit, value=1, limit=50_000):
        start = self.cycle
        while True:
            status = await self.read_reg("STATUS")
            if ((status >> bit) & 1) == value:
                return status
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS bit {bit} not {value} after {limit} cycles (STATUS 0x{status:x})")
            await ClockCycles(self.dut.clk, 20)

    def ctrl_value(self, init_start=False, drain=False, mon_clear=False):
        value = (1 << regs.CTRL_MON_EN) | (int(self.train_en) << regs.CTRL_TRAIN_EN)
        value |= int(init_start) << regs.CTRL_INIT_START
        value |= int(drain) << regs.CTRL_DRAIN_REQ
        value |= int(mon_clear) << regs.CTRL_MON_CLEAR
        return value

    def next_refresh_due(self):
        checker = self.checker
        if checker.t0_low is None:
            return None
        return checker._due_cycle(checker.t0_low, checker.refs_done + 1)

    async def refresh_quiet(self, margin=150):
        """Wait until no refresh falls due within margin cycles."""
        while True:
            due = self.next_refresh_due()
            if due is None or due - self.cycle > margin:
                return
            done = self.checker.refs_done
            while self.checker.refs_done == done:
                await ClockCycles(self.dut.clk, 8)
            await ClockCycles(self.dut.clk, self.params.tRFC // 4 + 8)

    async def write_drain_only(self, name, value, expect_error=False):
        # STATUS.DRAINED drops while a refresh is pending, so a drain-only write then ends PSLVERR.
        await self.refresh_quiet()
        await self.write_reg(name, value, expect_error=expect_error)

    async def program(self, params=None):
        params = params or self.params
        for name, value in params.register_writes():
            await self.write_reg(name, value)

    async def program_bounds(self, bounds):
        for r in range(NUM_PORTS):
            for klass in range(4):
                await self.write_reg(f"BOUND[{r}][{klass}]", bounds[r][klass])

    async def bring_up(self, bounds=None, program=True):
        start = self.cycle
        ident = await self.read_reg("ID")
        assert ident == regs.ID_VALUE, f"ID reads 0x{ident:08x}"
        if program:
            self.log.info("programming %s", self.params.name)
            await self.program()
        if bounds is not None:
            await self.program_bounds(bounds)
        self.checker.set_train_en(self.train_en)
        await self.write_reg("CTRL", self.ctrl_value(init_start=True))
        await self.wait_status(regs.STATUS_INIT_DONE, limit=4 * (self.params.T_RESET_CYC + self.params.T_CKE_CYC) + 20_000)
        self.log.info("initialization done at cycle %d, %d cycles after bring-up began", self.cycle, self.cycle - start)

    async def drain(self):
        await self.write_reg("CTRL", self.ctrl_value(drain=True))
        await self.wait_status(regs.STATUS_DRAINED)

    async def undrain(self):
        await self.write_reg("CTRL", self.ctrl_value())
        await self.wait_status(regs.STATUS_RESEQ_BUSY, value=0)

    async def set_partition(self, part):
        """Rewrite the partition table while drained; contents of every port become unknown."""
        for r, mask in enumerate(part):
            await self.write_drain_only(f"PART[{r}]", mask)
        self.part = list(part)
        self.checker.set_partition(part)
        for r, sb in enumerate(self.sb):
            sb.set_mask(part[r])
        self.adopt_dram_contents()

    # checks

    async def monitor_registers(self):
        values = {name: await self.read_reg(name) for name in ("ERR", "VIOL", "STATUS", "REF_MAX", "IRQ_STATUS")}
        values["VIOL_CNT"] = [await self.read_reg(f"VIOL_CNT[{r}]") for r in range(NUM_PORTS)]
        values["MAXLAT"] = [[await self.read_reg(f"MAXLAT[{r}][{k}]") for k in range(4)] for r in range(NUM_PORTS)]
        return values

    async def final_checks(self, check_dram=True, expect_err=0, expect_viol=0):
        for sb in self.sb:
            sb.final_check(self.cycle)
            if check_dram:
                sb.check_dram(self.rank)
        self.checker.finish(self.cycle)
        values = await self.monitor_registers()
        self.log.info(self.summary())
        self.log.info("ERR 0x%x VIOL 0x%x REF_MAX %d IRQ %d MAXLAT %s", values["ERR"], values["VIOL"], values["REF_MAX"], values["IRQ_STATUS"], values["MAXLAT"])

        problems = []
        for sb in self.sb:
            if sb.error_count:
                problems.append(sb.report())
            if not sb.idle():
                problems.append(f"port {sb.port}: bursts still outstanding at the end")
        if self.checker.error_count:
            problems.append(self.checker.report())
        if self.rank.error_count:
            problems.append(self.rank.report())
        if values["ERR"] != expect_err:
            problems.append(f"ERR reads 0x{values['ERR']:x}, expected 0x{expect_err:x}")
        if values["VIOL"] != expect_viol:
            problems.append(f"VIOL reads 0x{values['VIOL']:x}, expected 0x{expect_viol:x} (VIOL_CNT {values['VIOL_CNT']})")
        assert not problems, "\n".join(problems)
        return values

    def summary(self):
        reads = sum(sb.counts["reads"] for sb in self.sb)
        writes = sum(sb.counts["writes"] for sb in self.sb)
        checked = sum(sb.counts["checked_bytes"] for sb in self.sb)
        return (f"cycle {self.cycle}: {reads} read and {writes} write bursts, {checked} bytes checked, "
                f"DFI {self.phy.command_count} commands, {self.rank.stats['reads']} RD, {self.rank.stats['writes']} WR, "
                f"{self.checker.stats['refreshes']} REF, checker errors {self.checker.error_count}, PHY errors {self.rank.error_count}")
