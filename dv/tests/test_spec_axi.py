"""AXI port rules of the interface specification"""

import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event
from cocotbext.axi import AxiProt, AxiResp
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd

from env import regs
from env.address import (FIXED, INCR, LINE_BYTES, PAGE_BYTES, RESERVED, WRAP, beat_addresses, beat_lanes, capacity,
                         owned_banks, unmap)
from env.scoreboard import LineChecker
from env.write_buffer import WriteBufferMonitor
from tb_common import (CommandLog, bound_table, clear_backpressure, pattern, random_pause, set_backpressure, setup,
                       wait_until)

BEAT_BYTES = 16
ID_COUNT = 64


class RawPort:
    """Bursts with any field values and strobes on one port, answered through the master's own response tracking"""

    def __init__(self, env, port, sideband=None):
        self.env = env
        self.port = port
        self.master = env.axi[port]
        self.sideband = sideband
        self.backlog = {}
        self.pumps = {}

    def _ignored_fields(self, request, prefix):
        """Random cache, protection and QoS values, which the port ignores"""
        if self.sideband is not None:
            for name, bits in (("cache", 4), ("prot", 3), ("qos", 4)):
                setattr(request, prefix + name, self.sideband.getrandbits(bits))

    def _push(self, channel, items):
        """Send items on a channel in order from a background task, so that a full channel queue never blocks the caller"""
        queue = self.backlog.setdefault(id(channel), deque())
        queue.extend(items)
        pump = self.pumps.get(id(channel))
        if pump is None or pump.done():
            self.pumps[id(channel)] = cocotb.start_soon(self._pump(channel, queue))

    @staticmethod
    async def _pump(channel, queue):
        while queue:
            await channel.send(queue.popleft())

    def write(self, awid, addr, size, burst, beats, lock=0, last=None):
        """Queue an AW and its W beats, given as (data, strobe) pairs; returns the event set at B

        last, when given, lists the WLAST value of every beat.
        """
        wif = self.master.write_if
        done = Event()
        aw = wif.aw_channel._transaction_obj()
        aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst, aw.awlock = awid, addr, len(beats) - 1, size, burst, lock
        self._ignored_fields(aw, "aw")
        wif.in_flight_operations += 1
        wif._idle.clear()
        wif.active_id[awid] += 1
        wif.tag_context_manager.start_cmd(awid, AxiWriteRespCmd(addr, len(beats) << size, size, len(beats),
                                                                AxiProt.NONSECURE, [len(beats)], done))
        self._push(wif.aw_channel, [aw])
        beats_out = []
        for index, (data, strobe) in enumerate(beats):
            w = wif.w_channel._transaction_obj()
            w.wdata, w.wstrb = data, strobe
            w.wlast = int(index == len(beats) - 1) if last is None else last[index]
            beats_out.append(w)
        self._push(wif.w_channel, beats_out)
        return done

    def read(self, arid, addr, length, size, burst, lock=0):
        """Queue an AR; returns the event set at the last R beat"""
        rif = self.master.read_if
        done = Event()
        ar = rif.ar_channel._transaction_obj()
        ar.arid, ar.araddr, ar.arlen, ar.arsize, ar.arburst, ar.arlock = arid, addr, length - 1, size, burst, lock
        self._ignored_fields(ar, "ar")
        rif.in_flight_operations += 1
        rif._idle.clear()
        rif.active_id[arid] += 1
        rif.tag_context_manager.start_cmd(arid, AxiReadRespCmd(addr, length << size, size, length, AxiProt.NONSECURE,
                                                               [length], done))
        self._push(rif.ar_channel, [ar])
        return done


def random_beats(rng, addr, length, size, burst, density=0.6):
    """W beats with random data and random strobes on the active byte lanes only"""
    beats = []
    for beat in beat_addresses(addr, length, size, burst):
        strobe = 0
        for lane in beat_lanes(beat, size):
            if rng.random() < density:
                strobe |= 1 << lane
        beats.append((rng.getrandbits(128), strobe))
    return beats


def full_beats(rng, addr, length, size, burst):
    return random_beats(rng, addr, length, size, burst, density=1.0)


async def wait_events(env, events, limit, what):
    start = env.cycle
    for event in events:
        while not event.is_set():
            if env.cycle - start > limit:
                raise AssertionError(f"{what}: responses still missing after {limit} cycles")
            await ClockCycles(env.dut.clk, 8)
    return [event.data.resp for event in events]


async def finish(env, checker, **kwargs):
    checker.finish(env.cycle)
    env.log.info(checker.report())
    values = await env.final_checks(**kwargs)
    assert not checker.error_count, checker.report()
    return values


@cocotb.test()
async def test_narrow_unaligned_strobes(dut):
    """Sparse strobes, narrow and unaligned INCR and WRAP bursts, and 4 KB crossings over reused buffer lines."""
    env = await setup(dut, "ddr4_2933_jedec")
    checker = LineChecker(env)
    rng = random.Random(501)
    port = 2
    raw = RawPort(env, port)
    mask = env.part[port]
    page = unmap(mask, owned_banks(mask)[1], 21, 0)

    env.log.info("fill one 4 KB page with known data, so every later write lands on older contents")
    assert (await env.axi[port].write(page, pattern(rng, PAGE_BYTES))).resp == AxiResp.OKAY

    env.log.info("sparse-strobe writes of every beat size, unaligned starts, INCR and WRAP")
    events = []
    for trial in range(48):
        size = rng.randrange(5)
        nbytes = 1 << size
        if rng.random() < 0.35:
            length = rng.choice((2, 4, 8, 16))
            start = page + rng.randrange(PAGE_BYTES // nbytes) * nbytes
            burst = WRAP
        else:
            length = rng.randrange(1, 24)
            start = page + rng.randrange(PAGE_BYTES - 256) + rng.randrange(nbytes)
            burst = INCR
        events.append(raw.write(trial % ID_COUNT, start, size, burst, random_beats(rng, start, length, size, burst)))
        if len(events) % 6 == 0:
            events.append(raw.read(trial % ID_COUNT, start - start % LINE_BYTES, 8, 4, INCR))
    responses = await wait_events(env, events, 20_000, "sparse-strobe bursts")
    assert set(responses) == {AxiResp.OKAY}, f"responses {sorted(set(responses))}"

    env.log.info("INCR bursts that cross the 4 KB boundary and wrap inside the page")
    events = []
    for size in range(5):
        nbytes = 1 << size
        length = min(256, 3 * LINE_BYTES // nbytes + 5)
        start = page + PAGE_BYTES - 2 * LINE_BYTES + 3 * nbytes
        events.append(raw.write(40 + size, start, size, INCR, random_beats(rng, start, length, size, INCR, density=0.8)))
        events.append(raw.read(40 + size, start, length, size, INCR))
    responses = await wait_events(env, events, 20_000, "crossing bursts")
    assert set(responses) == {AxiResp.OKAY}, f"responses {sorted(set(responses))}"

    env.log.info("read the whole page back with full and narrow bursts")
    for size in (4, 2, 0):
        nbytes = 1 << size
        events = [raw.read(size, page + offset, 256 // nbytes, size, INCR)
                  for offset in range(0, PAGE_BYTES, 256)]
        await wait_events(env, events, 20_000, "read back")
    await finish(env, checker)


@cocotb.test()
async def test_wrap_line_order(dut):
    """WRAP bursts from every start beat take their lines in first-touch order, reads and writes."""
    env = await setup(dut, "short_timing")
    checker = LineChecker(env)
    rng = random.Random(502)
    port = 5
    raw = RawPort(env, port)
    mask = env.part[port]
    base = unmap(mask, owned_banks(mask)[0], 9, 8)

    for length in (2, 4, 8, 16):
        for size in (4, 3):
            total = length << size
            events = []
            for start_beat in range(length):
                start = base + (start_beat << size)
                events.append(raw.write(start_beat, start, size, WRAP, full_beats(rng, start, length, size, WRAP)))
                events.append(raw.read(start_beat, start, length, size, WRAP))
            env.log.info("WRAP of %d beats of %d bytes (%d bytes) from every start beat: %d bursts", length, 1 << size, total,
                         len(events))
            responses = await wait_events(env, events, 20_000, f"WRAP {length}x{1 << size}")
            assert set(responses) == {AxiResp.OKAY}, f"responses {sorted(set(responses))}"
    env.log.info("%d RD and %d WR paired with their lines", checker.stats["rd"], checker.stats["wr"])
    await finish(env, checker)


def error_cases(env, port):
    """(name, address, beats, AxSIZE, burst type, lock, expected response) for one port"""
    mask = env.part[port]
    inside = unmap(mask, owned_banks(mask)[0], 30, 0)
    top = capacity(mask)
    page = inside - inside % PAGE_BYTES
    return [
        ("two lines", inside + 0x80, 8, 4, INCR, 0, AxiResp.OKAY),
        ("FIXED", inside + 0x40, 4, 4, FIXED, 0, AxiResp.SLVERR),
        ("narrow unaligned", inside + 0x103, 9, 2, INCR, 0, AxiResp.OKAY),
        ("beyond the capacity", top + 0x40, 4, 4, INCR, 0, AxiResp.DECERR),
        ("reserved burst type", inside, 2, 4, RESERVED, 0, AxiResp.SLVERR),
        ("exclusive", inside + 0x200, 4, 4, INCR, 1, AxiResp.OKAY),
        ("WRAP of 3 beats", inside, 3, 4, WRAP, 0, AxiResp.SLVERR),
        ("32-byte beats", inside, 2, 5, INCR, 0, AxiResp.SLVERR),
        ("FIXED beyond the capacity", top, 2, 4, FIXED, 0, AxiResp.DECERR),
        ("page revisit", page + 0x10, 256, 4, INCR, 0, AxiResp.SLVERR),
        ("WRAP of 16 beats", inside + 0x330, 16, 4, WRAP, 0, AxiResp.OKAY),
    ]


@cocotb.test()
async def test_error_bursts_keep_order(dut):
    """Error bursts between normal ones, with many IDs and random back-pressure, are answered in AR and AW order."""
    env = await setup(dut, "ddr4_2933_jedec")
    checker = LineChecker(env)
    log = CommandLog(env)
    rng = random.Random(503)
    port = 6
    raw = RawPort(env, port)
    set_backpressure(env, random.Random(504), busy=0.5, ports=[port])
    cases = error_cases(env, port)
    expected = []
    events = []

    for round_index in range(4):
        order = list(cases)
        rng.shuffle(order)
        env.log.info("round %d: %s", round_index, ", ".join(name for name, *_ in order))
        for index, (name, addr, length, size, burst, lock, resp) in enumerate(order):
            ident = (ID_COUNT - 1 - index - 11 * round_index) % ID_COUNT
            beats = full_beats(rng, addr, length, size, burst) if burst != FIXED else \
                [(rng.getrandbits(128), 0xFFFF)] * length
            events.append(raw.write(ident, addr, size, burst, beats, lock=lock))
            events.append(raw.read(ident ^ 0x15, addr, length, size, burst, lock=lock))
            expected += [(name, resp), (name, resp)]
        responses = await wait_events(env, events, 40_000, f"round {round_index}")
        wrong = [f"{name}: {seen.name}, expected {want.name}" for (name, want), seen in zip(expected, responses) if seen != want]
        assert not wrong, "\n".join(wrong)
    clear_backpressure(env)

    env.log.info("%d bursts without DRAM access answered, %d RD and %d WR paired, %d DFI commands",
                 checker.stats["no_access"], checker.stats["rd"], checker.stats["wr"], len(log.commands))
    assert checker.stats["no_access"] >= 4 * 2 * 6, "fewer answers without DRAM access than bursts sent"
    await finish(env, checker)


@cocotb.test()
async def test_read_outstanding_limit(dut):
    """With RREADY low a port holds 8 read bursts, error bursts included, and 8 read-return lines, a WRAP burst's first line until its last beat."""
    env = await setup(dut, "ddr4_2933_jedec")
    checker = LineChecker(env)
    log = CommandLog(env)
    rng = random.Random(505)
    port = 3
    raw = RawPort(env, port)
    master = env.axi[port]
    mask = env.part[port]
    bank = owned_banks(mask)[1]

    def port_rds(since):
        return [clock for clock, command in log.of("RD", since) if command["bank"] in owned_banks(mask)]

    cases = [
        ("single-line reads", [(unmap(mask, bank, 40, 2 * index), 4, 4, INCR) for index in range(12)], 8, 8),
        ("FIXED reads", [(unmap(mask, bank, 40, index), 4, 4, FIXED) for index in range(12)], 8, 0),
        ("four-line reads", [(unmap(mask, bank, 41, 4 * index), 16, 4, INCR) for index in range(3)], 3, 8),
        ("WRAP reads back to their first line", [(unmap(mask, bank, 43, 4 * index) + 0x20, 16, 4, WRAP) for index in range(4)], 4, 8),
    ]
    problems = []
    for name, bursts, accepted_limit, rd_limit in cases:
        master.read_if.r_channel.pause = True
        reads = env.sb[port].counts["reads"]
        since = 4 * env.cycle
        events = [raw.read(index, addr, length, size, burst) for index, (addr, length, size, burst) in enumerate(bursts)]
        await ClockCycles(dut.clk, 600)
        accepted = env.sb[port].counts["reads"] - reads
        rds = len(port_rds(since))
        env.log.info("%s with RREADY low: %d of %d ARs accepted, %d RD on DFI", name, accepted, len(bursts), rds)
        if accepted != accepted_limit:
            problems.append(f"{name}: {accepted} ARs accepted with RREADY low, expected {accepted_limit}")
        if rds != rd_limit:
            problems.append(f"{name}: {rds} RDs on DFI with RREADY low, expected {rd_limit} (read-return buffer of 8 lines)")

        # Release RREADY slowly, so that every freed return line is taken again at once.
        master.read_if.r_channel.set_pause_generator(random_pause(random.Random(name), 0.7))
        master.read_if.r_channel.pause = False
        await wait_events(env, events, 20_000, name)
        master.read_if.r_channel.clear_pause_generator()

    env.log.info("W beats offered before their AW")
    master.write_if.aw_channel.pause = True
    beats = env.sb[port].counts["w_beats"]
    start = unmap(mask, bank, 44, 0)
    events = [raw.write(index, start + index * LINE_BYTES, 4, INCR, full_beats(rng, start, 4, 4, INCR)) for index in range(2)]
    await ClockCycles(dut.clk, 100)
    if env.sb[port].counts["w_beats"] != beats:
        problems.append(f"{env.sb[port].counts['w_beats'] - beats} W beats accepted before their AW")
    master.write_if.aw_channel.pause = False
    await wait_events(env, events, 20_000, "writes with late AW")

    env.log.info("write error bursts with BREADY low")
    master.write_if.b_channel.pause = True
    writes = env.sb[port].counts["writes"]
    start = unmap(mask, bank, 42, 0)
    events = [raw.write(index, start, 4, FIXED, [(rng.getrandbits(128), 0xFFFF)] * 2) for index in range(12)]
    await ClockCycles(dut.clk, 600)
    accepted = env.sb[port].counts["writes"] - writes
    env.log.info("FIXED writes with BREADY low: %d of 12 AWs accepted", accepted)
    if accepted != 8:
        problems.append(f"FIXED writes: {accepted} AWs accepted with BREADY low, expected 8")
    master.write_if.b_channel.pause = False
    await wait_events(env, events, 20_000, "FIXED writes")
    assert not problems, "\n".join(problems)
    await finish(env, checker)


class AwReadyWatch:
    """AWREADY of an open port against the count of write bursts outstanding at the start of each cycle"""

    def __init__(self, env, port, limit=8):
        self.env = env
        self.port = port
        self.limit = limit
        self.signal = getattr(env.dut, f"axi{port}_awready")
        self.accepted = 0
        self.answered = 0
        self.outstanding = 0
        self.problems = []
        self.cycles = 0
        self.full = 0
        env.axi_listeners.append(self.on_axi)
        env.cycle_listeners.append(self.on_cycle)

    def on_axi(self, port, channel, cycle, fields):
        if port == self.port and channel == "aw":
            self.accepted += 1
        elif port == self.port and channel == "b":
            self.answered += 1

    def on_cycle(self, cycle):
        ready = int(self.signal.value)
        expected = int(self.outstanding < self.limit)
        self.cycles += 1
        self.full += self.outstanding >= self.limit
        if ready != expected:
            self.problems.append(f"cycle {cycle}: AWREADY {ready} with {self.outstanding} write bursts outstanding")
        self.outstanding = self.accepted - self.answered

    def stop(self):
        self.env.axi_listeners.remove(self.on_axi)
        self.env.cycle_listeners.remove(self.on_cycle)


@cocotb.test()
async def test_error_beats_wait_on_full_buffer(dut):
    """W beats of bursts without DRAM access wait while all 8 write-buffer lines are taken, and AWREADY follows only the outstanding count."""
    env = await setup(dut, "write_latency_max")
    checker = LineChecker(env)
    rng = random.Random(506)
    port = 0
    raw = RawPort(env, port)
    monitor = WriteBufferMonitor(env, port)
    monitor.arm()
    awready = AwReadyWatch(env, port)
    mask = env.part[port]
    banks = owned_banks(mask)

    # Row misses on alternating banks keep the WRs slower than the W channel.
    events = []
    for index in range(60):
        bank = banks[index % 2]
        addr = unmap(mask, bank, 100 + index, (2 * index) % 120)
        if index % 5 == 4:
            burst, size, length = rng.choice(((FIXED, 4, 4), (WRAP, 4, 3), (RESERVED, 4, 2), (INCR, 5, 2)))
            events.append(raw.write(index % ID_COUNT, addr, size, burst, [(rng.getrandbits(128), 0xFFFF)] * length))
        else:
            events.append(raw.write(index % ID_COUNT, addr, 4, INCR, full_beats(rng, addr, 8, 4, INCR)))
    responses = await wait_events(env, events, 40_000, "writes")
    monitor.arm(False)
    awready.stop()
    buffer = monitor.buffer
    env.log.info(buffer.report())
    env.log.info("AWREADY judged in %d cycles, %d with 8 writes outstanding", awready.cycles, awready.full)
    problems = list(awready.problems[:20])
    if not awready.full:
        problems.append("no cycle with 8 write bursts outstanding")
    if buffer.error_count:
        problems.append(buffer.report())
    if not buffer.stats["none_beats_full"]:
        problems.append("no W beat of a burst without DRAM access met a full write buffer")
    if responses.count(AxiResp.SLVERR) != 12:
        problems.append(f"{responses.count(AxiResp.SLVERR)} SLVERR answers, expected 12")
    assert not problems, "\n".join(problems)
    await finish(env, checker)


@cocotb.test()
async def test_partition_sizes(dut):
    """Ports owning 16, 8, 4 and scattered banks: placement, capacity edges and DECERR of ports without banks."""
    env = await setup(dut, "short_timing")
    checker = LineChecker(env)
    rng = random.Random(507)
    tables = [
        ("one port owns every bank", [0xFFFF] + [0] * 7),
        ("two ports of 8 banks", [0x00FF, 0xFF00] + [0] * 6),
        ("scattered masks", [0x8421, 0x0000, 0x4812, 0x0204, 0x1040, 0x0008, 0x0080, 0x2000]),
    ]
    problems = []
    for name, part in tables:
        env.log.info("partition table: %s %s", name, [f"0x{mask:04x}" for mask in part])
        await env.drain()
        await env.set_partition([0] * 8)
        await env.set_partition(part)
        await env.program_bounds(bound_table(env.params, part))
        await env.undrain()

        events = []
        raws = {port: RawPort(env, port) for port in range(8)}
        for port, mask in enumerate(part):
            raw = raws[port]
            top = capacity(mask)
            if not mask:
                events.append((port, AxiResp.DECERR, raw.read(1, 0, 4, 4, INCR)))
                events.append((port, AxiResp.DECERR, raw.write(2, 0x40, 4, INCR, full_beats(rng, 0x40, 4, 4, INCR))))
                continue

            # lines in every owned bank, the first and last lines of the space, and the first line beyond it
            for bank in owned_banks(mask):
                addr = unmap(mask, bank, rng.randrange(1 << 16), rng.randrange(128))
                events.append((port, AxiResp.OKAY, raw.write(3, addr, 4, INCR, full_beats(rng, addr, 4, 4, INCR))))
                events.append((port, AxiResp.OKAY, raw.read(4, addr, 4, 4, INCR)))
            for addr in (0, top - 2 * LINE_BYTES):
                events.append((port, AxiResp.OKAY, raw.write(5, addr, 4, INCR, full_beats(rng, addr, 8, 4, INCR))))
                events.append((port, AxiResp.OKAY, raw.read(6, addr, 8, 4, INCR)))
            if top < 1 << 33:
                events.append((port, AxiResp.DECERR, raw.read(7, top, 4, 4, INCR)))
                events.append((port, AxiResp.DECERR, raw.write(8, top + 0x80, 4, INCR, full_beats(rng, top, 4, 4, INCR))))
        await wait_events(env, [event for _, _, event in events], 40_000, name)
        for port, want, event in events:
            if event.data.resp != want:
                problems.append(f"{name}: port {port} answered {event.data.resp.name}, expected {want.name}")
        for sb in env.sb:
            sb.check_dram(env.rank)
    assert not problems, "\n".join(problems)
    await finish(env, checker)


@cocotb.test()
async def test_eight_ports_mixed_bursts(dut):
    """Every port at once with random INCR, WRAP, narrow, sparse-strobe and error bursts, random cache, protection and QoS values, under back-pressure."""
    env = await setup(dut, "ddr4_2933_jedec")
    checker = LineChecker(env)
    rng = random.Random(508)
    set_backpressure(env, random.Random(509), busy=0.3)

    async def port_traffic(port, seed, count):
        local = random.Random(seed)
        raw = RawPort(env, port, sideband=random.Random(seed + 1))
        mask = env.part[port]
        banks = owned_banks(mask)
        pending = []
        for index in range(count):
            bank = local.choice(banks)
            row = local.randrange(6)
            base = unmap(mask, bank, row, local.randrange(96))
            kind = local.random()
            ident = local.randrange(ID_COUNT)
            if kind < 0.08:
                burst, size, length = local.choice(((FIXED, 4, 2), (WRAP, 4, 5), (INCR, 6, 1)))
                addr = base
            elif kind < 0.12:
                burst, size, length, addr = INCR, 4, 4, capacity(mask) + base % PAGE_BYTES
            elif kind < 0.35:
                size = local.randrange(5)
                burst, length = WRAP, local.choice((2, 4, 8, 16))
                addr = base + (local.randrange(16) << size)
            else:
                size = local.choice((4, 4, 3, 2, 0))
                burst, length = INCR, local.randrange(1, 20)
                addr = base + local.randrange(LINE_BYTES)
            if local.random() < 0.5:
                pending.append(raw.write(ident, addr, size, burst, random_beats(local, addr, length, size, burst)))
            else:
                pending.append(raw.read(ident, addr, length, size, burst))
            if len(pending) >= 6:
                await wait_events(env, pending[:1], 20_000, f"port {port}")
                pending.pop(0)
        await wait_events(env, pending, 20_000, f"port {port}")

    tasks = [cocotb.start_soon(port_traffic(port, rng.getrandbits(32), 30)) for port in range(8)]
    for task in tasks:
        await task
    clear_backpressure(env)
    await wait_until(env, lambda: all(sb.idle() for sb in env.sb), 5_000, "every port idle")
    env.log.info(env.summary())
    await finish(env, checker)


@cocotb.test()
async def test_wlast_ignored(dut):
    """WLAST is not used: bursts end after their length whatever WLAST says, normal and error bursts alike."""
    env = await setup(dut, "short_timing")
    checker = LineChecker(env)
    rng = random.Random(510)
    port = 7
    raw = RawPort(env, port)
    env.sb[port].check_wlast = False
    mask = env.part[port]
    base = unmap(mask, owned_banks(mask)[1], 11, 16)
    problems = []

    cases = [
        ("WLAST never set", base, 8, 4, INCR, [0] * 8, AxiResp.OKAY),
        ("WLAST on every beat", base + 0x100, 6, 4, INCR, [1] * 6, AxiResp.OKAY),
        ("WLAST on the first beat", base + 0x204, 12, 2, INCR, [1] + [0] * 11, AxiResp.OKAY),
        ("WRAP, WLAST on beat 2", base + 0x330, 4, 4, WRAP, [0, 0, 1, 0], AxiResp.OKAY),
        ("FIXED, WLAST never set", base, 4, 4, FIXED, [0] * 4, AxiResp.SLVERR),
        ("beyond the capacity, WLAST on every beat", capacity(mask) + 0x40, 3, 4, INCR, [1] * 3, AxiResp.DECERR),
    ]
    events = []
    for name, addr, length, size, burst, last, resp in cases:
        env.log.info("%s: %d beats of %d bytes", name, length, 1 << size)
        events.append((name, resp, raw.write(len(events), addr, size, burst, random_beats(rng, addr, length, size, burst, 0.9), last=last)))
        events.append((name, resp, raw.write(len(events), addr, size, burst, full_beats(rng, addr, length, size, burst))))
        events.append((name, resp, raw.read(len(events), addr, length, size, burst)))
    await wait_events(env, [event for _, _, event in events], 20_000, "bursts with WLAST driven wrong")
    for name, want, event in events:
        if event.data.resp != want:
            problems.append(f"{name}: answered {event.data.resp.name}, expected {want.name}")
    assert not problems, "\n".join(problems)
    await finish(env, checker)


@cocotb.test()
async def test_ready_low_during_reconfiguration(dut):
    """Every AXI ready output stays low while a reconfiguration runs, with requests waiting on every port."""
    env = await setup(dut, "ddr4_2933_jedec")
    checker = LineChecker(env)
    log = CommandLog(env)
    rng = random.Random(511)
    p = env.params
    problems = []
    readies = [getattr(dut, f"axi{port}_{name}") for port in range(8) for name in ("awready", "wready", "arready")]

    for name, register, value in (("mode register", "MR[1]", p.mr[1]), ("partition", "PART[3]", env.part[3])):
        env.log.info("%s write while drained, then requests on every port", name)
        await env.drain()
        await env.write_drain_only(register, value)
        tasks = []
        for port in range(8):
            mask = env.part[port]
            addr = unmap(mask, owned_banks(mask)[0], 50 + port, rng.randrange(120))
            tasks.append(cocotb.start_soon(env.axi[port].write(addr, pattern(rng, LINE_BYTES))))
            tasks.append(cocotb.start_soon(env.axi[port].read(addr + LINE_BYTES, LINE_BYTES)))
        await ClockCycles(dut.clk, 40)

        # Watch the ready outputs from before the CTRL write that clears DRAIN_REQ, because the core
        # acts on the write several cycles before the APB transfer ends.
        high = []

        def watch(cycle):
            if not high and any(int(signal.value) for signal in readies):
                high.append(cycle)

        since = 4 * env.cycle
        env.cycle_listeners.append(watch)
        await env.write_reg("CTRL", env.ctrl_value())
        await env.wait_status(regs.STATUS_RESEQ_BUSY, value=0)
        for task in tasks:
            await task
        env.cycle_listeners.remove(watch)

        # Leave out a refresh PREA, which a REF follows at the first phase 0 after its tRP
        refs = {clock for clock, _ in log.of("REF", since)}
        prea = [(clock, command) for clock, command in log.of("PREA", since) if -(-(clock + p.tRP) // 4) * 4 not in refs]
        mrs = log.of("MRS", since)
        if not prea:
            problems.append(f"{name}: no PREA after DRAIN_REQ was cleared")
            continue

        # Take the reconfiguration's end as the first cycle whose phase 0 is at or after the end of its last wait
        end = -(-(mrs[-1][0] + p.tMOD) // 4) if mrs else -(-(prea[0][0] + p.tRP) // 4)
        env.log.info("%s: PREA at clock %d, %d MRS, reconfiguration over by cycle %d, first ready in cycle %s",
                     name, prea[0][0], len(mrs), end, high[0] if high else None)
        if not high or high[0] < end:
            problems.append(f"{name}: a ready output was high in cycle {high[0] if high else None}, "
                            f"before the reconfiguration ended in cycle {end}")
    assert not problems, "\n".join(problems)
    await finish(env, checker)
