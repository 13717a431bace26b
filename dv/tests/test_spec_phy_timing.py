"""DFI data timing after a latency rewrite, and the CTRL write crossing"""

import random

import cocotb
from cocotb.triggers import ClockCycles

from env import params as param_sets
from env import regs
from env.address import owner_of, unmap
from env.top_env import Env
from tb_common import LINE, SEED, CommandLog, bound_table, line_addr, pattern, run_traffic, setup

# New latencies on the reset set, with tphy_wrlat + tphy_wrdata kept at or below CWL (16)
REWRITES = {
    "wrlat": {"tphy_wrlat": 9},
    "wrdata": {"tphy_wrdata": 0},
    "rddata_en": {"trddata_en": 24},
    "rdlat": {"tphy_rdlat": 3},
    "write_pair": {"tphy_wrlat": 9, "tphy_wrdata": 6},
    "read_pair": {"trddata_en": 13, "tphy_rdlat": 14},
}

PORTS = (0, 3, 5, 6)
ROWS = 32


class DataTimingWatch:
    """DFI data pins against the latencies the test programmed, from arm() on.

    Every WR must carry the full line the test wrote to its address, so the
    test writes each line once with every strobe set.
    """

    def __init__(self, env):
        self.env = env
        self.latency = None
        self.rows = [None] * 16
        self.written = {}
        self.wr_enable = set()
        self.wr_data = {}
        self.rd_enable = set()
        self.counts = {"RD": 0, "WR": 0, "clocks": 0, "data clocks": 0}
        self.problems = []
        env.add_listener(self.feed)
        env.cycle_listeners.append(self.sample)

    def arm(self, latency):
        self.latency = dict(latency)

    def _fail(self, text):
        if len(self.problems) < 30:
            self.problems.append(text)

    def feed(self, cycle, phase, command):
        name = command["cmd"]
        clock = 4 * cycle + phase
        if name == "ACT":
            self.rows[command["bank"]] = command["row"]
        elif name == "PRE":
            self.rows[command["bank"]] = None
        elif name == "PREA":
            self.rows = [None] * 16
        if self.latency is None or name not in ("RD", "WR"):
            return
        self.counts[name] += 1
        latency = self.latency
        if name == "RD":
            self.rd_enable.update(range(clock + latency["trddata_en"], clock + latency["trddata_en"] + 4))
            return

        # Find the line the WR carries from the row open in its bank
        bank = command["bank"]
        port = owner_of(self.env.part, bank)
        row = self.rows[bank]
        line = None
        if port is not None and row is not None:
            line = self.written.get((port, unmap(self.env.part[port], bank, row, command["col"] >> 3)))
        if line is None:
            self._fail(f"clock {clock}: WR to bank {bank} row {row} column {command['col']}, not a line the test wrote")
            return
        enable = clock + latency["tphy_wrlat"]
        self.wr_enable.update(range(enable, enable + 4))
        for beat in range(4):
            self.wr_data[enable + latency["tphy_wrdata"] + beat] = int.from_bytes(line[16 * beat:16 * beat + 16], "little")

    def sample(self, cycle):
        if self.latency is None or self.env.in_reset:
            return
        dut = self.env.dut
        wrdata_en = int(dut.dfi_wrdata_en.value)
        rddata_en = int(dut.dfi_rddata_en.value)
        data = int(dut.dfi_wrdata.value)
        mask = int(dut.dfi_wrdata_mask.value)
        for phase in range(4):
            clock = 4 * cycle + phase
            self.counts["clocks"] += 1
            want = clock in self.wr_enable
            self.wr_enable.discard(clock)
            if (wrdata_en >> phase) & 1 != want:
                self._fail(f"clock {clock}: dfi_wrdata_en {(wrdata_en >> phase) & 1}, expected {int(want)}")
            want = clock in self.rd_enable
            self.rd_enable.discard(clock)
            if (rddata_en >> phase) & 1 != want:
                self._fail(f"clock {clock}: dfi_rddata_en {(rddata_en >> phase) & 1}, expected {int(want)}")

            # Compare the write data, or zero on a clock without write data
            word = (data >> (128 * phase)) & ((1 << 128) - 1)
            masked = (mask >> (16 * phase)) & 0xFFFF
            expected = 0
            if clock in self.wr_data:
                expected = self.wr_data.pop(clock)
                self.counts["data clocks"] += 1
            if word != expected or masked:
                self._fail(f"clock {clock}: dfi_wrdata 0x{word:032x} mask 0x{masked:04x}, expected 0x{expected:032x} mask 0")

    def pending(self):
        return len(self.wr_enable) + len(self.rd_enable) + len(self.wr_data)


async def line_traffic(env, watch, rng, rounds):
    """Whole-line writes to fresh addresses on every port of PORTS, then reads of them and of unwritten lines"""
    used = set()

    def fresh(port):
        while True:
            lines = rng.choice((1, 2))
            addr = line_addr(env, port, rng.randrange(2), rng.randrange(ROWS), rng.randrange(128 - lines + 1))
            keys = {(port, addr + LINE * k) for k in range(lines)}
            if not keys & used:
                used.update(keys)
                return addr, lines

    async def port_rounds(port):
        master = env.axi[port]
        problems = []
        for _ in range(rounds):
            bursts = []
            for _ in range(rng.choice((2, 3, 4))):
                addr, lines = fresh(port)
                data = pattern(rng, lines * LINE)
                for k in range(lines):
                    watch.written[(port, addr + LINE * k)] = data[LINE * k:LINE * (k + 1)]
                bursts.append((addr, data))
            writes = [cocotb.start_soon(master.write(addr, data)) for addr, data in bursts]
            idle = [fresh(port) for _ in range(2)]
            reads = [cocotb.start_soon(master.read(addr, lines * LINE)) for addr, lines in idle]
            for task in writes + reads:
                await task
            reads = [cocotb.start_soon(master.read(addr, len(data))) for addr, data in bursts]
            for (addr, data), task in zip(bursts, reads):
                response = await task
                if response.data != data:
                    problems.append(f"port {port} address 0x{addr:x}: read data differs from the data written")
        return problems

    tasks = [cocotb.start_soon(port_rounds(port)) for port in PORTS]
    problems = []
    for task in tasks:
        problems += await task
    return problems


@cocotb.test()
@cocotb.parametrize(rewrite=list(REWRITES))
async def test_latency_rewrite(dut, rewrite):
    """One DFI latency register (or a pair) rewritten while drained, then reads and writes at the new latencies."""
    env = await setup(dut, "ddr4_2933_jedec", max_cycles=30_000)
    watch = DataTimingWatch(env)
    rng = random.Random(SEED + len(rewrite))
    problems = await line_traffic(env, watch, rng, 1)

    changes = REWRITES[rewrite]
    old = env.params
    new = old.copy(**changes)
    env.log.info("drain, then rewrite %s", ", ".join(f"{name} {old.dfi[name]} to {value}" for name, value in changes.items()))
    await env.drain()
    for name, value in changes.items():
        await env.write_drain_only(param_sets.DFI_REGS[param_sets.DFI_NAMES.index(name)], value)
    env.params = new
    env.checker.set_params(new)
    await env.program_bounds(bound_table(new))
    for name in param_sets.DFI_NAMES:
        if env.rank.latency(name) != new.dfi[name]:
            problems.append(f"the PHY model runs {name} {env.rank.latency(name)}, the register holds {new.dfi[name]}")
    watch.arm(new.dfi)
    await env.undrain()

    env.log.info("reads and writes on ports %s at %s", PORTS, new.dfi)
    problems += await line_traffic(env, watch, rng, 3)
    await ClockCycles(dut.clk, 40)
    env.log.info("after the rewrite: %d RD and %d WR, %d DFI clocks watched, %d of them with write data",
                 watch.counts["RD"], watch.counts["WR"], watch.counts["clocks"], watch.counts["data clocks"])
    problems += watch.problems
    if watch.pending():
        problems.append(f"{watch.pending()} expected data clocks never came")
    if watch.counts["RD"] < 8 * len(PORTS) or watch.counts["WR"] < 8 * len(PORTS):
        problems.append(f"stimulus: only {watch.counts['RD']} RD and {watch.counts['WR']} WR after the rewrite")
    try:
        await env.final_checks()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "\n".join(problems[:40])


class ApbWatch:
    """Every APB transfer with the cycles in which it was first presented and last seen ready"""

    def __init__(self, env):
        self.env = env
        self.transfers = []
        self.current = None
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        dut = self.env.dut
        select = dut.apb_psel.value == 1
        enable = dut.apb_penable.value == 1
        current = self.current
        if current is not None and current["done"] is not None and not (select and enable):
            self.transfers.append(current)
            current = self.current = None
        if current is None and select:
            current = self.current = {"presented": cycle, "done": None, "write": dut.apb_pwrite.value == 1,
                                      "addr": int(dut.apb_paddr.value) & 0xFFC, "data": int(dut.apb_pwdata.value)}
        if current is not None and select and enable and dut.apb_pready.value == 1:
            current["done"] = cycle
            current["error"] = dut.apb_pslverr.value == 1

    def ctrl_writes(self, since=0):
        return [t for t in self.transfers if t["write"] and t["addr"] == regs.offset("CTRL") and t["presented"] >= since]


def handshake_cycle(transfer):
    """Latest cycle of the APB handshake, which completes at a pclk edge after the last ready sample"""
    return transfer["done"] + 1


def wait_end(cycle, wait):
    """First cycle e with 4 e >= 4 cycle + wait and e >= cycle + 1"""
    return max(-(-(4 * cycle + wait) // 4), cycle + 1)


@cocotb.test()
async def test_ctrl_write_crossing(dut):
    """dfi_init_start rises and reconfiguration PREAs within the window of the CTRL write that starts them."""
    params = param_sets.load("short_timing")
    env = Env(dut, params, seed=SEED, max_cycles=30_000)
    await env.start()
    apb = ApbWatch(env)
    log = CommandLog(env)
    rises = []
    pins = []

    def on_event(cycle, name, phase):
        if name == "init_start":
            rises.append(cycle)
        elif name in ("reset_n_rise", "cke_rise"):
            pins.append(f"dfi_{name[:-5]} 0b{int(getattr(dut, 'dfi_' + name[:-5]).value):04b} in cycle {cycle}")

    env.add_event_listener(on_event)
    problems = []

    def judge_init(what, since):
        writes = [t for t in apb.ctrl_writes(since) if t["data"] & (1 << regs.CTRL_INIT_START) and not t["error"]]
        if len(writes) != 1 or len(rises) != count + 1:
            problems.append(f"{what}: {len(writes)} accepted INIT_START writes and {len(rises) - count} rises")
            return
        # Expect the rise two cycles after the core cycle, which follows the first cycle and comes by the handshake
        low, high = writes[0]["presented"] + 2, handshake_cycle(writes[0]) + 2
        env.log.info("%s: CTRL write presented in cycle %d, last ready in %d, dfi_init_start rises in %d",
                     what, writes[0]["presented"], writes[0]["done"], rises[-1])
        if not low <= rises[-1] <= high:
            problems.append(f"{what}: dfi_init_start rises in cycle {rises[-1]}, outside {low} to {high}")

    env.log.info("first initialization")
    count = len(rises)
    await env.bring_up(bounds=bound_table(params))
    judge_init("first initialization", 0)

    # Log the phases, which the PHY model requires alike on every phase
    env.log.info("rises of the first initialization: %s", ", ".join(pins))
    await run_traffic(env, range(8), 6, seed=901, limit_cycles=10_000)

    env.log.info("second initialization while drained")
    await env.drain()
    await env.refresh_quiet(margin=300)
    count = len(rises)
    since = env.cycle
    await env.write_reg("CTRL", env.ctrl_value(init_start=True, drain=True))
    env.adopt_dram_contents()
    await env.wait_status(regs.STATUS_INIT_DONE, limit=20_000)
    judge_init("second initialization", since)
    await env.undrain()

    env.log.info("refused INIT_START while the ports are open")
    count = len(rises)
    await env.write_reg("CTRL", env.ctrl_value(init_start=True), expect_error=True)
    await ClockCycles(dut.clk, 100)
    if len(rises) != count:
        problems.append("dfi_init_start rose after a refused INIT_START")

    accepted = {}
    env.axi_listeners.append(lambda port, channel, cycle, fields: accepted.setdefault(port, cycle) if channel == "ar" else None)
    for what, register, value in (("partition", "PART[2]", env.part[2]), ("mode register", "MR[1]", params.mr[1])):
        env.log.info("reconfiguration after a %s write, with reads waiting on every port", what)
        await env.drain()
        await env.write_drain_only(register, value)
        env.checker.arm_reconfig(register.startswith("MR"))
        accepted.clear()
        reads = [cocotb.start_soon(env.axi[port].read(line_addr(env, port, 0, 3, 5), LINE)) for port in range(8)]
        await ClockCycles(dut.clk, 20)
        if accepted:
            problems.append(f"{what}: AR accepted while drained on ports {sorted(accepted)}")
        await env.refresh_quiet(margin=300)
        since = env.cycle
        await env.undrain()
        for task in reads:
            await task

        # Expect PREA in cycle S + 3, where S follows the write's first cycle and comes no later than its handshake
        write = apb.ctrl_writes(since)[-1]
        low, high = write["presented"] + 4, handshake_cycle(write) + 3
        prea = [clock for clock, _ in log.of("PREA", since=4 * since)]
        mrs = [clock for clock, _ in log.of("MRS", since=4 * since)]
        end = wait_end(mrs[-1] // 4, params.tMOD) if mrs else wait_end(prea[0] // 4, params.tRP) if prea else None
        env.log.info("%s: CTRL write presented in cycle %d, last ready in %d, PREA at clock %s (window cycles %d to %d), "
                     "%d MRS, end in cycle %s, first AR accepted in cycle %s", what, write["presented"], write["done"],
                     prea[:1], low, high, len(mrs), end, min(accepted.values(), default=None))
        if len(prea) != 1 or prea[0] % 4 or not low <= prea[0] // 4 <= high:
            problems.append(f"{what}: PREA at clocks {prea}, expected one at phase 0 of a cycle from {low} to {high}")
            continue
        if bool(mrs) != register.startswith("MR"):
            problems.append(f"{what}: {len(mrs)} MRS")
        early = {port: cycle for port, cycle in accepted.items() if cycle < end}
        if len(accepted) != 8 or early:
            problems.append(f"{what}: ARs accepted in cycles {accepted}, the reconfiguration ends in cycle {end}")

    try:
        await env.final_checks()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "\n".join(problems[:40])
