"""Register access rules, interrupt and latency monitor of the interface specification"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env import params as param_sets
from env import regs
from env.address import owned_banks, unmap
from env.top_env import Env
from model_common import model_setup, settle
from tb_common import LINE, SEED, CommandLog, TrafficPort, bound_table, setup, wait_until

ERR_PART = 1 << regs.ERR_PART
ERR_REF_LATE = 1 << regs.ERR_REF_LATE
IRQ_SETTLE_CYCLES = 8
STROBES = (0x0, 0x1, 0x7, 0xE, 0x8)
ALIAS_PROBES = ("ID", "CTRL", "ERR", "REF_LIMIT", "TIMING[0]", "MR[0]", "PART[0]", "BOUND[0][0]", "MAXLAT[0][0]", "VIOL_CNT[0]")
STROBE_REGISTERS = ("REF_LIMIT", "TIMING[0]", "MR[1]", "BOUND[3][2]")


class RawApb:
    """APB transfers that return PSLVERR instead of raising, for checks against the register rules"""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    async def transfer(self, write, address, data=0, strobe=0xF, protection=0):
        dut = self.dut

        # The master reports idle one edge before it clears the bus, so wait for that edge to pass.
        await self.env.apb.wait()
        await RisingEdge(dut.pclk)
        await RisingEdge(dut.pclk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data if write else 0
        dut.apb_pstrb.value = strobe if write else 0
        dut.apb_pprot.value = protection
        await RisingEdge(dut.pclk)
        dut.apb_penable.value = 1
        for _ in range(2000):
            await FallingEdge(dut.pclk)
            if int(dut.apb_pready.value):
                break
        else:
            raise AssertionError(f"APB transfer to 0x{address:03x} got no pready in 2000 pclk cycles")
        error = int(dut.apb_pslverr.value)
        value = int(dut.apb_prdata.value)
        await RisingEdge(dut.pclk)

        # Leave the bus as the master leaves it, because its reads do not drive pwrite.
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"apb_{name}").value = 0
        return value, error

    async def read(self, address):
        return await self.transfer(False, address)

    async def write(self, address, data, strobe=0xF, protection=0):
        _, error = await self.transfer(True, address, data, strobe, protection)
        return error


class RegisterCheck:
    """Collects the differences between APB answers and the register rules"""

    def __init__(self, env):
        self.env = env
        self.apb = RawApb(env)
        self.problems = []
        self.transfers = 0

    async def read(self, name, expected=None):
        value, error = await self.apb.read(regs.offset(name))
        self.transfers += 1
        if error:
            self.problems.append(f"read of {name} ended with PSLVERR")
        elif expected is not None and value != expected:
            self.problems.append(f"{name} reads 0x{value:x}, expected 0x{expected:x}")
        return value

    async def write(self, name, value, refused, why, strobe=0xF, address=None):
        error = await self.apb.write(regs.offset(name) if address is None else address, value, strobe)
        self.transfers += 1
        if error != refused:
            self.problems.append(f"write of 0x{value:x} to {name} ({why}) {'ended with' if error else 'without'} PSLVERR, "
                                 f"expected {'PSLVERR' if refused else 'OKAY'}")
        return error

    async def irq(self, expected, why):
        await ClockCycles(self.env.dut.clk, IRQ_SETTLE_CYCLES)
        pin = int(self.env.dut.irq.value)
        status = await self.read("IRQ_STATUS")
        if pin != expected or status != expected:
            self.problems.append(f"{why}: irq {pin}, IRQ_STATUS {status}, expected {expected}")


def gap_edges(words):
    """First, middle and last word of every run of unmapped words"""
    runs = []
    for address in words:
        if runs and address == runs[-1][-1] + 4:
            runs[-1].append(address)
        else:
            runs.append([address])
    return sorted({run[index] for run in runs for index in (0, len(run) // 2, -1)})


def outside_bit(mask):
    return 1 << mask.bit_length() if mask.bit_length() < 32 else None


def other_value(name, value):
    """A legal value of a drain-only register other than value, so that a refused write that lands shows"""
    if name.startswith("PART"):
        return 0
    for flip in (1, 2, 4, 8):
        candidate = value ^ flip
        if not candidate & ~regs.FIELDS[name] and candidate >= regs.MINIMUM[name]:
            return candidate
    raise ValueError(f"no other legal value of {name} near 0x{value:x}")


@cocotb.test()
async def test_access_rules_before_init(dut):
    """Read-only, unmapped and reserved addresses, fields, minimums, strobes, W1C and W1P before the first initialization, and writes during it."""
    env = Env(dut, param_sets.load("ddr4_2933_jedec"), seed=SEED)
    await env.start()
    check = RegisterCheck(env)

    # The master's idle flag is first set by a transfer of its own, and the raw transfers wait on it.
    assert await env.read_reg("ID") == regs.ID_VALUE

    env.log.info("read-only registers refuse writes and keep their value")
    for name in regs.NAMES:
        if regs.ACCESS[name] == "RO":
            await check.write(name, regs.RESET[name] ^ 1, True, "read-only")
            await check.read(name, regs.RESET[name])

    env.log.info("words that address no register end with PSLVERR")
    unmapped = gap_edges(regs.unmapped_words())
    unmapped += [regs.offset(name) + high for name in ALIAS_PROBES for high in (0x400, 0x800, 0xC00)]
    for address in unmapped:
        _, error = await check.apb.read(address)
        error_write = await check.apb.write(address, 0)
        check.transfers += 2
        if not error or not error_write:
            check.problems.append(f"unmapped word 0x{address:03x}: read PSLVERR {error}, write PSLVERR {error_write}")
    env.log.info("%d unmapped words tried", len(unmapped))

    env.log.info("address bits 1:0 are ignored")
    for low in (1, 2, 3):
        value, error = await check.apb.read(regs.offset("ID") + low)
        if error or value != regs.ID_VALUE:
            check.problems.append(f"read of ID at 0x{low:03x}: 0x{value:x}, PSLVERR {error}")
    await check.write("REF_LIMIT", 0x1234, False, "through address bits 1:0 set", address=regs.offset("REF_LIMIT") + 3)
    await check.read("REF_LIMIT", 0x1234)
    await check.write("REF_LIMIT", regs.RESET["REF_LIMIT"], False, "restore")

    env.log.info("pprot is ignored")
    for protection in range(8):
        error = await check.apb.write(regs.offset("BOUND[6][1]"), protection, protection=protection)
        value, read_error = await check.apb.transfer(False, regs.offset("BOUND[6][1]"), protection=protection)
        check.transfers += 2
        if error or read_error or value != protection:
            check.problems.append(f"pprot {protection}: write PSLVERR {error}, read PSLVERR {read_error}, read 0x{value:x}")
    await check.write("BOUND[6][1]", regs.RESET["BOUND[6][1]"], False, "restore")

    env.log.info("every writable register: bits outside the fields, the full field, minimums and strobes")
    for name in regs.NAMES:
        if regs.ACCESS[name] != "RW" or name == "CTRL" or name.startswith("PART"):
            continue
        mask = regs.FIELDS[name]
        reset = regs.RESET[name]

        # Make every refused value differ from the reset value in each field bit, because a write that lands anyway must show.
        for bit in (outside_bit(mask), 1 << 31):
            if bit is not None:
                await check.write(name, (reset ^ mask) | bit, True, "bit outside the fields")
        for strobe in STROBES if name in STROBE_REGISTERS else STROBES[2:3]:
            await check.write(name, reset ^ mask, True, f"pstrb 0x{strobe:x}", strobe=strobe)
        await check.read(name, reset)
        if regs.MINIMUM[name]:
            await check.write(name, regs.MINIMUM[name] - 1, True, "below the minimum")
            await check.read(name, reset)
            await check.write(name, regs.MINIMUM[name], False, "at the minimum")
            await check.read(name, regs.MINIMUM[name])
        await check.write(name, mask, False, "every field bit")
        await check.read(name, mask)
        await check.write(name, reset, False, "restore")

    env.log.info("CTRL: bits outside the fields, W1P bits read zero")
    ctrl = regs.RESET["CTRL"]
    await check.write("CTRL", ctrl | 0x20, True, "bit outside the fields")
    await check.read("CTRL", ctrl)
    await check.write("CTRL", ctrl | (1 << regs.CTRL_MON_CLEAR), False, "MON_CLEAR")
    await check.read("CTRL", ctrl)
    await check.write("CTRL", ctrl & ~(1 << regs.CTRL_MON_EN), False, "MON_EN clear")
    await check.read("CTRL", ctrl & ~(1 << regs.CTRL_MON_EN))
    await check.write("CTRL", ctrl, False, "restore")

    env.log.info("PART checks in order: strobes and outside bits come before the PART rules")
    part = list(param_sets.RESET_PART)
    overlap = part[0] | part[1]
    await check.write("PART[0]", overlap, True, "overlapping, pstrb 0x7", strobe=0x7)
    await check.write("PART[0]", overlap | 1 << 16, True, "overlapping, bit 16")
    await check.read("ERR", 0)
    await check.write("PART[0]", overlap, True, "overlapping")
    await check.read("ERR", ERR_PART)
    await check.read("PART[0]", part[0])

    env.log.info("ERR is write-one-to-clear, and irq follows ERR and ERR_IRQ_EN")
    await check.irq(1, "ERR.PART set, every ERR enable set")
    await check.write("ERR", 0, False, "zero")
    await check.write("ERR", ERR_PART ^ 0xF, False, "the other bits")
    await check.write("ERR", ERR_PART | 0x10, True, "bit outside the fields")
    await check.write("VIOL", 0x100, True, "bit outside the fields")
    await check.read("ERR", ERR_PART)
    await check.write("ERR_IRQ_EN", 0xF ^ ERR_PART, False, "ERR.PART enable clear")
    await check.irq(0, "ERR.PART set, its enable clear")
    await check.read("ERR", ERR_PART)
    await check.write("ERR_IRQ_EN", ERR_PART, False, "only ERR.PART enabled")
    await check.irq(1, "ERR.PART set and enabled")
    await check.write("VIOL_IRQ_EN", 0, False, "no VIOL enable")
    await check.irq(1, "ERR.PART set and enabled, no VIOL enable")
    await check.write("ERR", ERR_PART, False, "clear ERR.PART")
    await check.read("ERR", 0)
    await check.irq(0, "ERR clear")

    env.log.info("PART bank counts before the first initialization")
    await check.write("PART[7]", 0, False, "give up both banks")
    await check.write("PART[0]", part[0] | part[7] & -part[7], True, "three banks")
    await check.read("ERR", ERR_PART)
    await check.write("ERR", ERR_PART, False, "clear ERR.PART")
    await check.write("PART[0]", part[0] | part[7], False, "four banks")
    await check.read("PART[0]", part[0] | part[7])
    await check.write("PART[0]", part[0], False, "restore")
    await check.write("PART[7]", part[7], False, "restore")
    await check.read("ERR", 0)

    env.log.info("every register is back at its reset value")
    restored = {"VIOL_IRQ_EN": 0, "ERR_IRQ_EN": ERR_PART}
    for name in regs.NAMES:
        await check.read(name, restored.get(name, regs.RESET[name]))

    env.log.info("INIT_START and drain-only writes during the first initialization")
    await env.program()
    env.checker.set_train_en(env.train_en)
    await env.write_reg("CTRL", env.ctrl_value(init_start=True))
    await env.wait_status(regs.STATUS_INIT_BUSY, limit=2000)
    await check.write("CTRL", env.ctrl_value(init_start=True), True, "INIT_START while initializing")
    await check.write("tRCD", env.params.tRCD + 1, True, "drain-only while initializing")
    await check.write("PART[0]", part[0] | part[1], True, "overlapping, drain-only while initializing")
    await check.read("tRCD", env.params.tRCD)
    await check.read("ERR", 0)
    await check.read("CTRL", env.ctrl_value())
    await env.wait_status(regs.STATUS_INIT_DONE, limit=20_000)
    if env.checker.stats["init_sequences"] != 1:
        check.problems.append(f"{env.checker.stats['init_sequences']} initializations, expected one")
    env.log.info("%d APB transfers, %d problems", check.transfers, len(check.problems))
    assert not check.problems, "\n".join(check.problems[:60])
    await env.final_checks()


# Cycles allowed between a STATUS bit changing in the core and the APB read that can see it
STATUS_LAG = 12


async def check_ref_pending(env, check, refreshes, drained=False):
    """Poll STATUS around refreshes and judge REF_PENDING where the read lies clearly inside or outside a pending time

    While drained, STATUS.DRAINED must be the inverse of REF_PENDING.
    """
    checker = env.checker
    p = env.params
    samples = []
    windows = []
    for _ in range(refreshes):
        while env.next_refresh_due() - env.cycle < 60:
            await ClockCycles(env.dut.clk, 40)
        due = env.next_refresh_due()
        done = checker.refs_done
        await env.wait_for_cycle(due - 60)
        ref_end = None
        while ref_end is None or env.cycle < ref_end + 60:
            start = env.cycle
            value = await check.read("STATUS")
            samples.append((start, env.cycle, value))
            if ref_end is None and checker.refs_done != done:
                ref_end = -(-(checker.last_ref + p.tRFC) // 4)
        windows.append((due, ref_end))

    decided = {0: 0, 1: 0}
    for start, end, value in samples:
        inside = any(due <= start - STATUS_LAG and end < ref_end for due, ref_end in windows)
        outside = all(end + STATUS_LAG < due or start - STATUS_LAG >= ref_end for due, ref_end in windows)
        if inside or outside:
            decided[int(inside)] += 1
            pending = (value >> regs.STATUS_REF_PENDING) & 1
            if pending != int(inside):
                check.problems.append(f"STATUS read in cycles {start} to {end} has REF_PENDING {pending}, "
                                      f"pending times {windows}")
            if drained and (value >> regs.STATUS_DRAINED) & 1 != int(outside):
                check.problems.append(f"STATUS read in cycles {start} to {end} while drained has DRAINED "
                                      f"{(value >> regs.STATUS_DRAINED) & 1}, pending times {windows}")
    env.log.info("pending times %s, %d reads judged pending and %d judged not pending", windows, decided[1], decided[0])
    if decided[0] < refreshes or decided[1] < refreshes:
        check.problems.append(f"stimulus missed: only {decided} STATUS reads fell clearly inside or outside a pending time")


@cocotb.test()
async def test_writes_while_running(dut):
    """Drain-only registers refuse writes while traffic runs, other registers take them, a refused INIT_START refuses the whole CTRL write, STATUS.REF_PENDING and DRAINED follow the pending time, and other timing writes arm no reconfiguration."""
    env = await setup(dut, "ddr4_2933_jedec")
    check = RegisterCheck(env)
    log = CommandLog(env)
    traffic = [TrafficPort(env, port, random.Random(600 + port), 30, write_rate=0.3).start() for port in (0, 3, 6)]
    await ClockCycles(dut.clk, 100)

    env.log.info("drain-only registers while the controller runs")
    values = {}
    for name in sorted(regs.DRAIN_ONLY, key=regs.offset):
        values[name] = await check.read(name)
        await check.write(name, other_value(name, values[name]), True, "drain-only while running")
    await check.write("PART[0]", env.part[0] | env.part[1], True, "overlapping, while running")
    await check.write("PART[7]", 0x7, True, "three banks, while running")
    for name, value in values.items():
        await check.read(name, value)
    await check.read("ERR", 0)

    env.log.info("registers that are not drain-only while the controller runs")
    table = bound_table(env.params)
    for name, value in (("REF_LIMIT", 0xFFFE), ("ERR_IRQ_EN", 0x7), ("VIOL_IRQ_EN", 0x7F), ("BOUND[5][2]", table[5][2] + 1)):
        await check.write(name, value, False, "while running")
        await check.read(name, value)
    for name, value in (("REF_LIMIT", 0xFFFF), ("ERR_IRQ_EN", 0xF), ("VIOL_IRQ_EN", 0xFF), ("BOUND[5][2]", table[5][2])):
        await check.write(name, value, False, "restore")

    env.log.info("a refused INIT_START refuses the whole CTRL write")
    ctrl = env.ctrl_value()
    await check.write("CTRL", ctrl | 1 << regs.CTRL_INIT_START | 1 << regs.CTRL_DRAIN_REQ, True, "INIT_START and DRAIN_REQ")
    await check.read("CTRL", ctrl)
    await check.write("CTRL", (ctrl | 1 << regs.CTRL_INIT_START) & ~(1 << regs.CTRL_MON_EN), True, "INIT_START, MON_EN clear")
    await check.read("CTRL", ctrl)
    status = await check.read("STATUS")
    if status & (1 << regs.STATUS_DRAINED) or not status & (1 << regs.STATUS_INIT_DONE):
        check.problems.append(f"STATUS 0x{status:x} after the refused CTRL writes")
    for port in traffic:
        await port.join()

    env.log.info("STATUS.REF_PENDING polled across two refreshes")
    await check_ref_pending(env, check, refreshes=2)

    env.log.info("drain-only registers while drained")
    await env.drain()
    await check_ref_pending(env, check, refreshes=1, drained=True)
    for name in ("tRCD", "tRAS", "tFAW", "TPHY_RDLAT", "TIMING[20]"):
        await env.refresh_quiet()
        value = await check.read(name)
        await check.write(name, value, False, "drain-only while drained")

    # Expect no PREA of the undrain's own and no MRS, because none of these registers arms a reconfiguration
    since = 4 * env.cycle
    await env.undrain()
    until = 4 * env.cycle
    await ClockCycles(dut.clk, 20)
    refs = {clock for clock, _ in log.of("REF", since)}
    prea = [clock for clock, _ in log.of("PREA", since) if clock < until and -(-(clock + env.params.tRP) // 4) * 4 not in refs]
    mrs = [clock for clock, _ in log.of("MRS", since) if clock < until]
    if prea or mrs:
        check.problems.append(f"undrain after writes to timing registers other than CL and CWL: PREA at {prea}, MRS at {mrs}")
    traffic = [TrafficPort(env, port, random.Random(610 + port), 10, write_rate=0.3).start() for port in range(8)]
    for port in traffic:
        await port.join()
    assert not check.problems, "\n".join(check.problems[:60])
    await env.final_checks()


def mixed_bounds(table):
    """Bounds that leave some classes unchecked, some tight and some zero, different per requestor"""
    bounds = []
    for req in range(8):
        row = []
        for klass in range(4):
            choice = (req + 3 * klass) % 5
            row.append([0xFFFF, 0, table[req][klass] // 3, table[req][klass] // 6, 6][choice])
        bounds.append(row)
    return bounds


async def check_monitor(env, probe, bounds, check):
    """MAXLAT, VIOL_CNT, REF_MAX and VIOL against the reference model; returns the expected VIOL"""
    check.problems += await probe.check_monitor(bounds)
    counts = probe.model.violations(bounds, upto=env.cycle)
    expected_viol = sum(1 << req for req in range(8) if counts[req])
    await check.read("VIOL", expected_viol)
    env.log.info("model: violations per requestor %s, VIOL 0x%02x", counts, expected_viol)
    return expected_viol, counts


@cocotb.test()
async def test_monitor_bounds_per_class(dut):
    """Bounds per requestor and class against the reference model, VIOL and its interrupt mask, MON_CLEAR and W1C."""
    env, probe, _ = await model_setup(dut, "ddr4_2933_jedec")
    check = RegisterCheck(env)
    bounds = mixed_bounds(bound_table(env.params))
    env.log.info("bounds %s", bounds)
    await env.program_bounds(bounds)
    await check.write("VIOL_IRQ_EN", 0x0F, False, "requestors 0 to 3")

    env.log.info("random traffic on every port")
    traffic = [TrafficPort(env, port, random.Random(620 + port), 16, hit_rate=0.5, write_rate=0.35).start() for port in range(8)]
    for port in traffic:
        await port.join()
    assert await settle(env, probe), "the model still holds accesses after the traffic"
    if probe.mismatch_count:
        check.problems.append(probe.report())
    viol, counts = await check_monitor(env, probe, bounds, check)
    classes = {access.klass for access in probe.model.completed}
    if len(classes) != 4 or not any(counts) or sum(counts) >= len(probe.model.completed):
        check.problems.append(f"classes seen {sorted(classes)}, violations {counts} of {len(probe.model.completed)} accesses: "
                              f"the stimulus missed the mixed case")
    await check.irq(int(bool(viol & 0x0F)), f"VIOL 0x{viol:02x}, VIOL_IRQ_EN 0x0f")
    await check.write("VIOL_IRQ_EN", 0xF0, False, "requestors 4 to 7")
    await check.irq(int(bool(viol & 0xF0)), f"VIOL 0x{viol:02x}, VIOL_IRQ_EN 0xf0")

    env.log.info("MON_CLEAR clears MAXLAT, VIOL_CNT and REF_MAX, and leaves VIOL")
    await env.refresh_quiet(margin=400)
    await check.write("CTRL", env.ctrl_value(mon_clear=True), False, "MON_CLEAR")
    await check.read("REF_MAX", 0)
    for req in range(8):
        await check.read(f"VIOL_CNT[{req}]", 0)
        for klass in range(4):
            await check.read(f"MAXLAT[{req}][{klass}]", 0)
    await check.read("VIOL", viol)
    await check.read("CTRL", env.ctrl_value())

    env.log.info("VIOL bits clear one at a time")
    await check.write("VIOL_IRQ_EN", 0xFF, False, "every requestor")
    remaining = viol
    for req in range(8):
        if not viol & (1 << req):
            continue
        await check.write("VIOL", (1 << req) | (~viol & 0xFF), False, f"clear requestor {req}")
        remaining &= ~(1 << req)
        await check.read("VIOL", remaining)
        await check.irq(int(bool(remaining)), f"VIOL 0x{remaining:02x}")
    await env.program_bounds(bound_table(env.params))
    assert not check.problems, "\n".join(check.problems[:60])
    await env.final_checks()


async def access_after_due(env, probe, port, row):
    """Closed read of one line issued right after a refresh falls due; returns the read task and its model access"""
    while env.next_refresh_due() - env.cycle < 40:
        await ClockCycles(env.dut.clk, 50)
    due = env.next_refresh_due()
    await env.wait_for_cycle(due)
    count = len(probe.model.accesses)
    mask = env.part[port]
    task = cocotb.start_soon(env.axi[port].read(unmap(mask, owned_banks(mask)[0], row, 7), LINE))
    await wait_until(env, lambda: any(access.req == port and access.start is not None
                                      for access in probe.model.accesses[count:]), 200, "the access's start")
    access = next(access for access in probe.model.accesses[count:] if access.req == port)
    env.log.info("refresh due in cycle %d, %s", due, access)
    return task, access


@cocotb.test()
async def test_monitor_enable_and_bound_in_flight(dut):
    """A latency at its bound is not counted and one over it is, MON_EN gates counting, an excess while it is clear is never counted, and a BOUND write takes effect at once."""
    env, probe, calculated = await model_setup(dut, "ddr4_2933_jedec")
    check = RegisterCheck(env)
    closed_read = regs.CLASS_CLOSED_RD
    quiet = env.ctrl_value() & ~(1 << regs.CTRL_MON_EN)
    rng = random.Random(630)

    env.log.info("a row-hit read at exactly its bound, then one cycle over it")
    port = 5
    mask = env.part[port]
    addr = unmap(mask, owned_banks(mask)[0], 60, 3)
    bounds = list(calculated[port])
    counted = 0
    for step in ("measure", "at", "over"):
        if step != "measure":
            bounds[regs.CLASS_OPEN_RD] = hit_latency - (step == "over")
            await env.write_reg(f"BOUND[{port}][{regs.CLASS_OPEN_RD}]", bounds[regs.CLASS_OPEN_RD])
        await env.refresh_quiet(margin=300)
        before = len(probe.model.completed)
        await env.axi[port].read(addr, LINE)
        await env.axi[port].read(addr, LINE)
        accesses = [access for access in probe.model.completed[before:] if access.req == port]
        env.log.info("%s: %s", step, accesses)
        hit = accesses[-1]
        if hit.klass != regs.CLASS_OPEN_RD:
            check.problems.append(f"stimulus missed: the second read is not an open read, {hit}")
        if step == "measure":
            hit_latency = hit.latency
            continue
        if hit.latency != hit_latency:
            check.problems.append(f"stimulus missed: row-hit latency {hit.latency}, {hit_latency} before")
        counted += sum(1 for access in accesses if access.latency > bounds[access.klass])
        await check.read(f"VIOL_CNT[{port}]", counted)
        await check.read("VIOL", int(bool(counted)) << port)
    await check.write("VIOL", 1 << port, False, "clear")
    await env.write_reg(f"BOUND[{port}][{regs.CLASS_OPEN_RD}]", calculated[port][regs.CLASS_OPEN_RD])

    env.log.info("traffic with MON_EN clear and bounds of 0 on requestor 1")
    await check.write("CTRL", quiet, False, "MON_EN clear")
    for klass in range(4):
        await env.write_reg(f"BOUND[1][{klass}]", 0)
    runner = TrafficPort(env, 1, random.Random(631), 10, write_rate=0.4).start()
    await runner.join()
    assert await settle(env, probe)
    await check.read("VIOL", 0)
    await check.read("VIOL_CNT[1]", 0)
    maxlat = probe.model.maxlat()
    for klass in range(4):
        await check.read(f"MAXLAT[1][{klass}]", maxlat[1][klass])

    env.log.info("the same traffic with MON_EN set")
    await check.write("CTRL", env.ctrl_value(), False, "MON_EN set")
    enabled = env.cycle
    runner = TrafficPort(env, 1, random.Random(632), 10, write_rate=0.4).start()
    await runner.join()
    assert await settle(env, probe)
    counted = sum(1 for access in probe.model.completed if access.req == 1 and access.start > enabled and access.latency > 0)
    await check.read("VIOL_CNT[1]", min(counted, 0xFFFF))
    await check.read("VIOL", 1 << 1)
    await check.write("VIOL", 1 << 1, False, "clear")
    for klass in range(4):
        await env.write_reg(f"BOUND[1][{klass}]", calculated[1][klass])

    env.log.info("an access whose bound is passed while MON_EN is clear, with MON_EN set again before it completes")
    await env.write_reg(f"BOUND[2][{closed_read}]", 10)
    await check.write("CTRL", quiet, False, "MON_EN clear")
    task, access = await access_after_due(env, probe, 2, 300 + rng.randrange(100))
    await env.wait_for_cycle(access.start + 40)
    await check.write("CTRL", env.ctrl_value(), False, "MON_EN set")
    enabled = env.cycle
    await task
    assert await settle(env, probe)
    env.log.info("MON_EN set in cycle %d, the access started in cycle %d and completed in cycle %d, latency %d",
                 enabled, access.start, access.completion, access.latency)
    if not (access.klass == closed_read and access.start + 10 < enabled < access.completion):
        check.problems.append(f"stimulus missed: {access}, MON_EN set in cycle {enabled}")
    await check.read("VIOL_CNT[2]", 0)
    await check.read("VIOL", 0)
    await check.read(f"MAXLAT[2][{closed_read}]", access.latency)
    await env.write_reg(f"BOUND[2][{closed_read}]", calculated[2][closed_read])

    env.log.info("a BOUND write below the age of an access in flight")
    irq_rise = []

    def watch_irq(cycle):
        if not irq_rise and int(dut.irq.value):
            irq_rise.append(cycle)

    env.cycle_listeners.append(watch_irq)
    task, access = await access_after_due(env, probe, 3, 500 + rng.randrange(100))
    await env.wait_for_cycle(access.start + 40)
    written = env.cycle
    await check.write(f"BOUND[3][{closed_read}]", 20, False, "below the age")
    done = env.cycle
    await task
    assert await settle(env, probe)
    env.cycle_listeners.remove(watch_irq)
    env.log.info("BOUND written in cycles %d to %d, access %s, irq rose in cycle %s", written, done, access,
                 irq_rise[0] if irq_rise else None)
    if not (access.klass == closed_read and done + 4 < access.completion):
        check.problems.append(f"stimulus missed: {access}, BOUND written in cycles {written} to {done}")
    if not irq_rise or not written < irq_rise[0] < access.completion:
        check.problems.append(f"irq rose in cycle {irq_rise[0] if irq_rise else None}, expected after the BOUND write in cycle "
                              f"{written} and before the access completed in cycle {access.completion}")
    await check.read("VIOL_CNT[3]", 1)
    await check.read("VIOL", 1 << 3)
    await check.read(f"MAXLAT[3][{closed_read}]", access.latency)
    await check.write("VIOL", 1 << 3, False, "clear")
    await env.write_reg(f"BOUND[3][{closed_read}]", calculated[3][closed_read])

    # keep the remaining traffic inside the bounds
    runner = TrafficPort(env, 4, rng, 8).start()
    await runner.join()
    assert not check.problems, "\n".join(check.problems[:60])
    await env.final_checks()


class RefreshLog:
    """Due-to-REF delay of every refresh, from the DFI checker's schedule"""

    def __init__(self, env):
        self.env = env
        self.delays = []
        env.add_listener(self.feed)

    def feed(self, cycle, phase, command):
        checker = self.env.checker
        if command["cmd"] == "REF" and checker.t0_low is not None:
            due = checker._due_cycle(checker.t0_low, checker.refs_done)
            self.delays.append((cycle, cycle - due))

    async def wait(self, count, limit):
        target = len(self.delays) + count
        await wait_until(self.env, lambda: len(self.delays) >= target, limit, f"{count} more refreshes")


@cocotb.test()
async def test_ref_limit_and_ref_max(dut):
    """ERR.REF_LATE against REF_LIMIT, its interrupt enable, and REF_MAX against the due-to-REF delays on DFI."""
    env = await setup(dut, "short_timing")
    check = RegisterCheck(env)
    log = RefreshLog(env)
    period = env.params.tREFI // 4 + 200

    env.log.info("REF_LIMIT at the delay of a refresh on an idle controller, then one below it")
    await log.wait(1, period)
    idle = log.delays[-1][1]
    await check.write("REF_LIMIT", idle, False, "the idle delay")
    since = len(log.delays)
    await log.wait(2, 2 * period)
    delays = [delay for _, delay in log.delays[since:]]
    env.log.info("idle due-to-REF delay %d cycles, next delays %s", idle, delays)
    if idle < 1 or idle not in delays:
        check.problems.append(f"stimulus missed: idle delays {idle} then {delays}, no refresh at exactly REF_LIMIT")
    await check.read("ERR", ERR_REF_LATE if any(delay > idle for delay in delays) else 0)
    await check.write("REF_LIMIT", idle - 1, False, "one below the idle delay")
    since = len(log.delays)
    await log.wait(1, period)
    delays = [delay for _, delay in log.delays[since:]]
    await check.read("ERR", ERR_REF_LATE if any(delay > idle - 1 for delay in delays) else 0)
    await check.irq(1, "ERR.REF_LATE set and enabled")
    await check.write("ERR_IRQ_EN", 0xF ^ ERR_REF_LATE, False, "ERR.REF_LATE enable clear")
    await check.irq(0, "ERR.REF_LATE set, its enable clear")
    await check.write("ERR_IRQ_EN", 0xF, False, "restore")
    traffic = [TrafficPort(env, port, random.Random(640 + port), 40, write_rate=0.3, hit_rate=0.2).start() for port in range(8)]

    env.log.info("REF_LIMIT at the largest delay seen so far")
    await log.wait(1, period)
    limit = max(delay for _, delay in log.delays)
    await check.write("REF_LIMIT", limit, False, "largest delay seen")
    await check.write("ERR", ERR_REF_LATE, False, "clear")
    since = len(log.delays)
    await log.wait(3, 3 * period)
    later = [delay for _, delay in log.delays[since:]]
    await check.read("ERR", ERR_REF_LATE if any(delay > limit for delay in later) else 0)
    env.log.info("REF_LIMIT %d, later delays %s", limit, later)

    env.log.info("REF_MAX holds the largest delay since the bring-up")
    await log.wait(1, period)
    await ClockCycles(dut.clk, 4)
    expected = env.checker.stats["ref_delay_max"]
    await check.read("REF_MAX", expected)
    env.log.info("due-to-REF delays %s, largest %d", [delay for _, delay in log.delays], expected)
    await check.write("ERR", 0xF, False, "clear")
    await check.write("REF_LIMIT", 0xFFFF, False, "restore")
    await env.refresh_quiet(margin=100)
    await check.write("CTRL", env.ctrl_value(mon_clear=True), False, "MON_CLEAR")
    await check.read("REF_MAX", 0)
    since = len(log.delays)
    await log.wait(1, period)
    await ClockCycles(dut.clk, 4)
    await check.read("REF_MAX", max(delay for _, delay in log.delays[since:]))
    for port in traffic:
        await port.join()
    assert not check.problems, "\n".join(check.problems[:60])
    await env.final_checks(check_dram=False)
