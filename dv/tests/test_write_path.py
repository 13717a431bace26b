"""Write data path at the top level"""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from env import params as param_sets
from env.address import bank_group, owned_banks, unmap
from env.write_buffer import BUFFER_LINES, WriteBufferMonitor
from model_common import model_checks, model_setup
from tb_common import LINE, CommandLog, bound_table, pattern, run_traffic, setup, wait_until
from test_reset import closed_outputs, dfi_not_reset

SPACING_CASES = {"ccd4": "write_two_groups", "ccd10": "write_two_groups_ccd10"}
LATENCY_CASES = {"max": "write_latency_max", "min": "write_latency_min"}


class PortEvents:
    """Handshake cycles of one port, with optional per-event callbacks"""

    def __init__(self, env, port):
        self.port = port
        self.w = []
        self.w_last = []
        self.ar = []
        self.aw = []
        self.watchers = []
        env.axi_listeners.append(self.feed)

    def feed(self, port, channel, cycle, fields):
        if port != self.port:
            return
        if channel == "w":
            self.w.append(cycle)
            if fields[2]:
                self.w_last.append(cycle)
        elif channel == "ar":
            self.ar.append(cycle)
        elif channel == "aw":
            self.aw.append(cycle)
        for watcher in list(self.watchers):
            watcher(channel, cycle, fields)


def port_commands(log, env, port, name, since):
    banks = owned_banks(env.part[port])
    return [(clock, command) for clock, command in log.of(name, since) if command["bank"] in banks]


def earliest_wr(params, log, previous_clock, bank):
    """Earliest clock of a WR whose access is current from the cycle of its port's previous WR

    The FIFO entry waits two cycles after the previous command of the
    requestor, then the WR must meet tRCD of its bank and the rank rules
    against every RD and WR already on DFI.
    """
    p = params
    group = bank_group(bank)
    clock = 4 * (previous_clock // 4 + 2)
    for other, command in log.commands:
        if other > previous_clock:
            break
        name = command["cmd"]
        if name in ("RD", "WR"):
            same = bank_group(command["bank"]) == group
            clock = max(clock, other + (p.tCCD_L if same else p.tCCD_S))
        if name == "RD":
            clock = max(clock, other + p.tRTW)
        if name == "ACT" and command["bank"] == bank:
            clock = max(clock, other + p.tRCD)
    return clock


def merge(old, offset, data):
    line = bytearray(old)
    line[offset:offset + len(data)] = data
    return bytes(line)


@cocotb.test()
@cocotb.parametrize(case=list(SPACING_CASES))
async def test_write_spacing_two_groups(dut, case):
    """Held WRs of one port to banks in two groups must follow at the FIFO entry and tCCD_S spacing."""
    env, probe, bounds = await model_setup(dut, SPACING_CASES[case])
    p = env.params
    port = 0
    log = CommandLog(env)
    events = PortEvents(env, port)
    rng = random.Random(f"spacing-{case}")
    bank_a, bank_b = owned_banks(env.part[port])
    assert bank_group(bank_a) != bank_group(bank_b), f"partition {env.part[port]:#x} keeps port {port} in one bank group"
    env.log.info("port %d owns bank %d (group %d) and bank %d (group %d), tCCD_S %d, tCCD_L %d", port, bank_a,
                 bank_group(bank_a), bank_b, bank_group(bank_b), p.tCCD_S, p.tCCD_L)

    # open row 5 of bank B, then keep clear of refresh
    mask = env.part[port]
    await env.axi[port].write(unmap(mask, bank_b, 5, 0), pattern(rng, LINE))
    await env.refresh_quiet(margin=800)

    # Row 3 of bank A is opened just ahead of the row miss to row 9, whose
    # PRE then waits for tRAS and write recovery while the lines behind it
    # fill the port's window.
    plan = [(bank_a, 3, 0), (bank_a, 9, 1)]
    for col in range(1, 6):
        plan += [(bank_b, 5, col), (bank_a, 9, col + 1)]
    data = [pattern(rng, LINE) for _ in plan]
    since = 4 * env.cycle
    lasts_before = len(events.w_last)
    env.log.info("launching %d one-line writes at cycle %d", len(plan), env.cycle)
    tasks = [cocotb.start_soon(env.axi[port].write(unmap(mask, bank, row, col), line))
             for (bank, row, col), line in zip(plan, data)]
    for task in tasks:
        response = await task
        assert response.resp == 0, f"bresp {response.resp}"

    # pair every WR with its line
    wrs = port_commands(log, env, port, "WR", since)
    assert len(wrs) == len(plan), f"{len(wrs)} WRs on DFI for {len(plan)} lines"
    w_last = events.w_last[lasts_before:lasts_before + len(plan)]
    problems = []
    for index, ((clock, command), (bank, _, col)) in enumerate(zip(wrs, plan)):
        if command["bank"] != bank or command["col"] >> 3 != col:
            problems.append(f"WR {index} at clock {clock} to bank {command['bank']} column burst {command['col'] >> 3}, "
                            f"expected bank {bank} column burst {col} (stream order)")

    # check the spacing of WRs whose line was waiting in its generator
    checked = 0
    spacings = []
    for index in range(1, len(plan)):
        previous, _ = wrs[index - 1]
        clock, command = wrs[index]
        spacings.append(clock - previous)
        if w_last[index] + 3 > previous // 4:
            continue
        if any(other > previous and other_command["bank"] == command["bank"]
               for other, other_command in log.of("ACT", since) + log.of("PRE", since)):
            continue
        if log.of("REF", since) or log.of("PREA", since):
            continue
        checked += 1
        expected = earliest_wr(p, log, previous, command["bank"])
        if clock != expected:
            problems.append(f"WR {index} (bank {command['bank']}, data complete in cycle {w_last[index]}) at clock {clock}, "
                            f"{clock - previous} after the previous WR at clock {previous}; expected clock {expected}, "
                            f"{expected - previous} after it")
    env.log.info("WR clocks %s, spacings %s, %d held pairs checked", [clock for clock, _ in wrs], spacings, checked)
    if checked < 4:
        problems.append(f"only {checked} WRs had their line waiting when the previous WR issued; the row miss did not hold the port")

    # read every line back
    for (bank, row, col), line in zip(plan, data):
        response = await env.axi[port].read(unmap(mask, bank, row, col), LINE)
        if response.resp != 0 or bytes(response.data) != line:
            problems.append(f"read of bank {bank} row {row} column burst {col} returned resp {response.resp} and other data")

    problems += await model_checks(env, probe, bounds, f"write_spacing_{case}")
    await env.final_checks()
    assert not problems, "\n".join(problems)


@cocotb.test()
@cocotb.parametrize(set_name=param_sets.SETS)
async def test_read_right_after_write(dut, set_name):
    """AR one cycle before, with, and one cycle after the last W beat of a write to the same line."""
    env, probe, bounds = await model_setup(dut, set_name)
    port = 0
    mask = env.part[port]
    master = env.axi[port]
    events = PortEvents(env, port)
    rng = random.Random(f"read-after-write-{set_name}")
    shapes = {"line": (0, LINE, 0), "partial": (8, 40, 0), "two_lines": (0, 2 * LINE, 1)}
    problems = []
    trial = 0

    for offset in (-1, 0, 1):
        for state in ("hit", "miss"):
            for shape, (start, length, target) in shapes.items():
                trial += 1
                bank = owned_banks(mask)[trial % 2]
                row = 20 + trial
                col = 2 * trial
                base = unmap(mask, bank, row, col)
                lines = 2 if shape == "two_lines" else 1

                # write the old contents and set the bank's row
                old = pattern(rng, lines * LINE)
                await master.write(base, old)
                other_row = row + 1 if state == "miss" else row
                await master.read(unmap(mask, bank, other_row, col + 4), LINE)

                # Hold the read's AR until the W beat that puts it at the wanted offset from the last W beat.
                new = pattern(rng, length)
                beats = -(-(start % 16 + length) // 16)
                release_beat = beats - 2 + offset
                seen = []

                def watch(channel, cycle, fields, seen=seen, release_beat=release_beat):
                    if channel != "w":
                        return
                    seen.append(cycle)
                    if len(seen) == release_beat + 1:
                        master.read_if.ar_channel.pause = False

                master.read_if.ar_channel.pause = True
                ar_before = len(events.ar)
                target_addr = base + target * LINE
                read = cocotb.start_soon(master.read(target_addr, LINE))
                events.watchers.append(watch)
                write = cocotb.start_soon(master.write(base + start, new))
                write_response = await write
                read_response = await read
                events.watchers.remove(watch)
                master.read_if.ar_channel.pause = False

                ar_cycle = events.ar[ar_before]
                last_w = seen[-1]
                name = f"trial {trial} ({shape}, row {state}, AR offset {offset:+d})"
                if len(seen) != beats or seen != list(range(seen[0], seen[0] + beats)):
                    problems.append(f"{name}: W beats in cycles {seen}, not {beats} back to back")
                    continue
                if ar_cycle - last_w != offset:
                    problems.append(f"{name}: AR in cycle {ar_cycle}, last W beat in cycle {last_w}; stimulus missed its offset")
                    continue

                # An AR before the last W beat lets the read line enter the stream first.
                written = merge(old, start, new)
                expected = old if offset < 0 else written
                expected = expected[target * LINE:(target + 1) * LINE]
                seen_data = bytes(read_response.data)
                if write_response.resp != 0 or read_response.resp != 0:
                    problems.append(f"{name}: bresp {write_response.resp}, rresp {read_response.resp}")
                elif seen_data != expected:
                    kind = "old" if seen_data == old[target * LINE:(target + 1) * LINE] else \
                        "new" if seen_data == written[target * LINE:(target + 1) * LINE] else "other"
                    problems.append(f"{name}: AR in cycle {ar_cycle}, last W beat in cycle {last_w}, read returned the "
                                    f"{kind} data, expected the {'old' if offset < 0 else 'new'} data")
                else:
                    env.log.info("%s: AR cycle %d, last W cycle %d, %s data as expected", name, ar_cycle, last_w,
                                 "old" if offset < 0 else "new")

    problems += await model_checks(env, probe, bounds, f"read_after_write_{set_name}")
    await env.final_checks()
    assert not problems, "\n".join(problems)


class UniqueLines:
    """Random full-line write bursts of one port, each line written once"""

    def __init__(self, env, port, rng, hit_rate):
        self.env = env
        self.port = port
        self.rng = rng
        self.hit_rate = hit_rate
        self.used = set()
        self.open_rows = {}
        self.written = {}

    def next_burst(self):
        mask = self.env.part[self.port]
        while True:
            bank = self.rng.choice(owned_banks(mask))
            if bank in self.open_rows and self.rng.random() < self.hit_rate:
                row = self.open_rows[bank]
            else:
                row = self.rng.randrange(1, 200)
            lines = self.rng.choice((1, 1, 2, 3))
            col = self.rng.randrange(128 - lines + 1)
            keys = [(bank, row, col + k) for k in range(lines)]
            if not any(key in self.used for key in keys):
                break
        self.used.update(keys)
        self.open_rows[bank] = row
        data = pattern(self.rng, lines * LINE)
        for k, key in enumerate(keys):
            self.written[key] = data[k * LINE:(k + 1) * LINE]
        return unmap(mask, bank, row, col), data

    async def worker(self, count):
        master = self.env.axi[self.port]
        for _ in range(count):
            addr, data = self.next_burst()
            response = await master.write(addr, data)
            assert response.resp == 0, f"port {self.port}: bresp {response.resp} at 0x{addr:x}"

    async def read_back(self):
        mask = self.env.part[self.port]
        wrong = []
        for (bank, row, col), line in sorted(self.written.items()):
            response = await self.env.axi[self.port].read(unmap(mask, bank, row, col), LINE)
            if response.resp != 0 or bytes(response.data) != line:
                wrong.append(f"port {self.port}: line at bank {bank} row {row} column burst {col} reads back wrong "
                             f"(resp {response.resp})")
        return wrong


@cocotb.test()
@cocotb.parametrize(latency=list(LATENCY_CASES))
async def test_write_buffer_full(dut, latency):
    """Write buffers held full while WRs wait for their data clocks, at the largest and smallest write latencies."""
    env, probe, bounds = await model_setup(dut, LATENCY_CASES[latency])
    p = env.params
    ports = (0, 1)
    monitors = {port: WriteBufferMonitor(env, port) for port in ports}
    for monitor in monitors.values():
        monitor.arm()
    env.log.info("tphy_wrlat %d, tphy_wrdata %d: a line's last data clock is %d clocks after its WR",
                 p.tphy_wrlat, p.tphy_wrdata, p.tphy_wrlat + p.tphy_wrdata + 3)

    # Row misses dominate, so WRs drain slower than the W channel fills the buffer.
    writers = {port: UniqueLines(env, port, random.Random(f"buffer-{latency}-{port}"), hit_rate=0.3) for port in ports}
    tasks = [cocotb.start_soon(writers[port].worker(30)) for port in ports for _ in range(4)]
    for task in tasks:
        await task
    for monitor in monitors.values():
        monitor.arm(False)

    problems = []
    for port in ports:
        buffer = monitors[port].buffer
        env.log.info(buffer.report())
        if buffer.error_count:
            problems.append(buffer.report())
        if buffer.stats["peak"] != BUFFER_LINES:
            problems.append(f"port {port}: at most {buffer.stats['peak']} lines were taken at once, the buffer was never full")
        if not buffer.stats["full_stalls_with_data_due"]:
            problems.append(f"port {port}: no W beat waited on a full buffer while a line's WR was on DFI and its data was due")
        problems += await writers[port].read_back()

    problems += await model_checks(env, probe, bounds, f"write_buffer_{latency}")
    await env.final_checks()
    assert not problems, "\n".join(problems[:40])


@cocotb.test()
async def test_core_reset_with_write_data_due(dut):
    """Core reset while WRs are on DFI and their data clocks are still ahead, then bring-up and traffic."""
    env = await setup(dut, "write_latency_max")
    p = env.params
    log = CommandLog(env)
    write_delay = p.tphy_wrlat + p.tphy_wrdata
    writers = {port: UniqueLines(env, port, random.Random(f"reset-{port}"), hit_rate=0.5) for port in (0, 1)}
    tasks = [cocotb.start_soon(writers[port].worker(40)) for port in writers for _ in range(3)]

    # Wait for two WRs whose data is at least 2 cycles ahead. The write data delay is at most CWL, 20 clocks.
    def data_due():
        now = 4 * env.cycle
        return [clock for clock, _ in log.of("WR") if clock + write_delay >= now + 8]

    await wait_until(env, lambda: len(data_due()) >= 2, 20_000, "two WRs with data clocks 2 cycles ahead")
    await FallingEdge(dut.clk)
    due = data_due()
    for task in tasks:
        task.cancel()
    env.log.info("core reset in cycle %d with %d WRs on DFI whose data clocks are still ahead (WR clocks %s)",
                 env.cycle, len(due), due)
    dut.rst_n.value = 0
    env.in_reset = True

    # check the reset state past every data clock that was due
    problems = []
    for _ in range(write_delay // 4 + 16):
        await FallingEdge(dut.clk)
        problems += [f"cycle {env.cycle}: {name} high in reset" for name in closed_outputs(dut)]
        problems += [f"cycle {env.cycle}: {name} in reset" for name in dfi_not_reset(dut)]
        if int(dut.dfi_wrdata.value) or int(dut.dfi_wrdata_mask.value):
            problems.append(f"cycle {env.cycle}: write data or mask driven in reset")

    # release with a read and a write presented in the first cycle after it
    for sb in env.sb:
        sb.reset()
    env.adopt_dram_contents()
    dut.rst_n.value = 1
    env.in_reset = False
    release = env.cycle
    early_read = cocotb.start_soon(env.axi[0].read(unmap(env.part[0], owned_banks(env.part[0])[0], 7, 3), LINE))
    early_write = cocotb.start_soon(env.axi[1].write(unmap(env.part[1], owned_banks(env.part[1])[1], 7, 3), pattern(random.Random(9), LINE)))
    await FallingEdge(dut.clk)
    presented = int(dut.axi0_arvalid.value), int(dut.axi1_awvalid.value)
    env.log.info("released in cycle %d, AR on port 0 and AW on port 1 valid in cycle %d: %s", release, env.cycle, presented)
    if presented != (1, 1):
        problems.append(f"cycle {env.cycle}: arvalid on port 0 and awvalid on port 1 are {presented}, the stimulus missed the first cycle after the release in cycle {release}")

    first_ready = {}

    def watch_ready(cycle):
        for name in closed_outputs(dut):
            if "ready" in name:
                first_ready.setdefault(name, cycle)

    watch_ready(env.cycle)
    env.cycle_listeners.append(watch_ready)

    # APB transfers end PSLVERR until the release has crossed to the APB side.
    await ClockCycles(dut.clk, 16)
    await env.bring_up(bounds=bound_table(p))
    env.cycle_listeners.remove(watch_ready)
    t0 = env.checker.t0_low
    early = {name: cycle for name, cycle in first_ready.items() if t0 is None or cycle < t0}
    env.log.info("ports opened in cycle %s, first ready outputs %s", t0, dict(sorted(first_ready.items(), key=lambda item: item[1])[:4]))
    if early:
        problems.append(f"ready outputs high before the ports opened in cycle {t0}: {early}")

    response = await early_write
    if response.resp != 0:
        problems.append(f"early write ended with bresp {response.resp}")
    response = await early_read
    if response.resp != 0:
        problems.append(f"early read ended with rresp {response.resp}")

    await run_traffic(env, range(4), 20, seed=77, limit_cycles=40_000, write_rate=0.5)
    await env.final_checks()
    assert not problems, "\n".join(problems[:40])
