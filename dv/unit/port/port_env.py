"""Testbench of one requestor port: clock, reset, a scheduler responder
with a memory, monitors and a scoreboard built on port_model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

import port_model as model

CLK_PERIOD_NS = 10
REQ_INDEX = 3
NUM_REQ = 8

# packed struct layouts, most significant field first
ACC_BUF_IDX = 0
ACC_COL = 3
ACC_ROW = 10
ACC_BANK = 26
ACC_WRITE = 30
WLINE_MASK = 0
WLINE_DATA = 64
RLINE_DATA = 0
RLINE_ERR = 512
RLINE_IDX = 513
RLINE_REQ = 516
RLINE_VALID = 519


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


class WriteLine:
    def __init__(self, burst, line, location):
        self.burst = burst
        self.line = line
        self.location = location
        self.strobes = 0
        self.data = bytearray(model.LINE_BYTES)
        self.complete = None
        self.entered = None
        self.taken = None
        self.done = None


class ReadLine:
    def __init__(self, burst, line, location, ready):
        self.burst = burst
        self.line = line
        self.location = location
        self.ready = ready
        self.free = None
        self.entered = None
        self.err = False
        self.snapshot = None


class Burst:
    def __init__(self, write, cycle, axi_id, addr, beats, size, burst_type, addr_map):
        self.write = write
        self.cycle = cycle
        self.axi_id = axi_id
        self.addr = addr
        self.beats = beats
        self.size = size
        self.burst_type = burst_type
        self.resp = model.burst_response(addr_map, addr, burst_type, beats, size)
        self.addresses = model.beat_addresses(addr, beats, size, burst_type)
        order, last = model.burst_lines(addr, beats, size, burst_type)
        self.line_order = order if self.resp == model.OKAY else []
        self.last_beat = last
        self.lines = {}
        self.beat = 0
        self.data_done = None
        self.first_bvalid = None


class PortEnv:
    """One port with its responder. timing=True keeps the scheduler side
    always ready so that stream entry cycles can be predicted."""

    def __init__(self, dut, mask=0x0003, timing=False, seed=1, queue_depth=3,
                 issue_delay=(1, 6), data_delay=(4, 12), read_delay=(0, 8)):
        self.dut = dut
        self.addr_map = model.AddressMap(mask)
        self.mask = mask
        self.timing = timing
        self.rng = random.Random(seed)
        self.queue_depth = None if timing else queue_depth
        self.issue_delay = issue_delay
        self.data_delay = data_delay
        self.read_delay = read_delay
        self.err_rate = 0.0
        self.foreign_rate = 0.2
        self.cycle = 0
        self.errors = []
        self.memory = {}
        self.golden = {}
        self.aw_bursts = []
        self.ar_bursts = []
        self.w_index = 0
        self.b_index = 0
        self.r_index = 0
        self.exp_write = deque()
        self.exp_read = deque()
        self.all_write_lines = []
        self.all_read_lines = []
        self.observed = []
        self.r_log = []
        self.queue = deque()
        self.last_issue = -1
        self.rline_plan = deque()
        self.read_plan = deque()
        self.check_plan = deque()
        self.done_plan = deque()
        self.max_lines_held = 0
        self.stop = False
        self.quiet = False

    # set-up
    async def start(self, open_port=True):
        dut = self.dut

        # reset before the first clock edge, so that no checker sees random state
        dut.rst_n.value = 0
        self.drive_idle_inputs()
        dut.cfg_part_mask.value = self.mask
        dut.regs_port_open.value = 0
        dut.regs_port_drain.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_PERIOD_NS, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 3)
        cocotb.start_soon(self.edge_loop())
        if open_port:
            dut.regs_port_open.value = 1
        await ClockCycles(dut.clk, 2)

    def now(self):
        """Index of the cycle that ends at the current rising edge."""
        return int(get_sim_time("ns") - 1) // CLK_PERIOD_NS

    def drive_idle_inputs(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid"):
            getattr(dut, "s_axi_" + name).value = 0
        dut.s_axi_bready.value = 1
        dut.s_axi_rready.value = 1
        dut.sched_port_acc_ready.value = 1
        dut.wdp_port_line_read.value = 0
        dut.wdp_port_line_idx.value = 0
        dut.wdp_port_wr_done.value = 0
        dut.rdp_port_rline.value = 0

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error("cycle %d: %s", self.cycle, text)

    def location_bytes(self, location):
        if location not in self.memory:
            bank, row, col = location
            self.memory[location] = bytearray(
                model.init_byte(bank, row, col, j) for j in range(model.LINE_BYTES))
        return self.memory[location]

    def golden_line(self, line):
        if line not in self.golden:
            self.golden[line] = bytearray(self.location_bytes(self.addr_map.map_line(line)))
        return self.golden[line]

    def expected_bytes(self, addr, length):
        """Current DRAM content seen through the port's address map."""
        result = bytearray()
        for byte_addr in range(addr, addr + length):
            location = self.addr_map.map_line(byte_addr // model.LINE_BYTES)
            result.append(self.location_bytes(location)[byte_addr % model.LINE_BYTES])
        return result

    # per-cycle sampling and responder
    async def edge_loop(self):
        dut = self.dut
        while not self.stop:
            # values read at the edge are those of the cycle that just ended
            await RisingEdge(dut.clk)
            sample = self.sample()
            self.cycle = self.now()
            self.observe(sample)
            self.respond(sample)

    def sample(self):
        dut = self.dut
        names = ["awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst",
                 "wvalid", "wready", "wdata", "wstrb", "wlast",
                 "bvalid", "bready", "bid", "bresp",
                 "arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst",
                 "rvalid", "rready", "rid", "rdata", "rresp", "rlast"]
        sample = {name: int(getattr(dut, "s_axi_" + name).value) for name in names}
        for name in ("port_sched_acc_valid", "port_sched_acc", "sched_port_acc_ready",
                     "port_wdp_line", "wdp_port_line_read", "wdp_port_line_idx",
                     "wdp_port_wr_done", "port_regs_idle", "regs_port_drain"):
            sample[name] = int(getattr(dut, name).value)
        return sample

    def observe(self, s):
        cycle = self.cycle
        if s["awvalid"] and s["awready"]:
            burst = Burst(True, cycle, s["awid"], s["awaddr"], s["awlen"] + 1, s["awsize"],
                          s["awburst"], self.addr_map)
            for line in burst.line_order:
                entry = WriteLine(burst, line, self.addr_map.map_line(line))
                burst.lines[line] = entry
                self.exp_write.append(entry)
                self.all_write_lines.append(entry)
            self.aw_bursts.append(burst)
        if s["arvalid"] and s["arready"]:
            burst = Burst(False, cycle, s["arid"], s["araddr"], s["arlen"] + 1, s["arsize"],
                          s["arburst"], self.addr_map)
            for index, line in enumerate(burst.line_order):
                entry = ReadLine(burst, line, self.addr_map.map_line(line), cycle + 1 + index)
                burst.lines[line] = entry
                self.exp_read.append(entry)
                self.all_read_lines.append(entry)
            self.ar_bursts.append(burst)
        if s["wvalid"] and s["wready"]:
            self.observe_w(s, cycle)
        if s["bvalid"]:
            self.observe_b(s, cycle)
        if s["rvalid"] and s["rready"]:
            self.observe_r(s, cycle)
        if s["port_sched_acc_valid"] and s["sched_port_acc_ready"]:
            self.observe_acc(s, cycle)

    def observe_w(self, s, cycle):
        if self.w_index >= len(self.aw_bursts):
            self.fail("W beat without an accepted AW")
            return
        burst = self.aw_bursts[self.w_index]
        beat = burst.beat
        if s["wlast"] != (beat == burst.beats - 1):
            self.fail("testbench WLAST out of place")
        if burst.resp == model.OKAY:
            addr = burst.addresses[beat]
            line = addr // model.LINE_BYTES
            entry = burst.lines[line]
            if entry.taken is None:
                self.take_line(entry, cycle)
            lane = (addr % model.LINE_BYTES) // model.BEAT_BYTES
            for j in range(model.BEAT_BYTES):
                if s["wstrb"] >> j & 1:
                    entry.strobes |= 1 << (lane * model.BEAT_BYTES + j)
                    entry.data[lane * model.BEAT_BYTES + j] = (s["wdata"] >> (8 * j)) & 0xFF
            if burst.last_beat[line] == beat:
                entry.complete = cycle
        burst.beat += 1
        if burst.beat == burst.beats:
            burst.data_done = cycle
            self.w_index += 1

    def lines_held(self, cycle):
        """Write buffer lines taken before this cycle and not yet free in it.
        A line is free again in the cycle after its completion."""
        return sum(1 for entry in self.all_write_lines
                   if entry.taken is not None and entry.taken < cycle
                   and (entry.done is None or entry.done >= cycle))

    def take_line(self, entry, cycle):
        held = self.lines_held(cycle)
        if held >= model.WBUF_LINES:
            self.fail(f"W beat took a new line while {held} lines were held")
        self.max_lines_held = max(self.max_lines_held, held + 1)
        entry.taken = cycle

    def observe_b(self, s, cycle):
        if self.b_index >= len(self.aw_bursts):
            self.fail("B without a write burst")
            return
        burst = self.aw_bursts[self.b_index]
        if burst.first_bvalid is None:
            burst.first_bvalid = cycle
            if burst.data_done is None:
                self.fail("B before the last W beat")
            elif cycle < burst.data_done + 1:
                self.fail("B in the cycle of its last W beat")
            for entry in burst.lines.values():
                if entry.done is None or cycle < entry.done + 1:
                    self.fail(f"B at {cycle} before its line completed (done {entry.done})")
        if s["bid"] != burst.axi_id:
            self.fail(f"BID {s['bid']:#x}, expected {burst.axi_id:#x}")
        if s["bresp"] != burst.resp:
            self.fail(f"BRESP {s['bresp']}, expected {burst.resp}")
        if s["bready"]:
            self.b_index += 1

    def observe_r(self, s, cycle):
        if self.r_index >= len(self.ar_bursts):
            self.fail("R beat without a read burst")
            return
        burst = self.ar_bursts[self.r_index]
        beat = burst.beat
        self.r_log.append((cycle, s["rdata"], s["rresp"], s["rlast"]))
        if s["rid"] != burst.axi_id:
            self.fail(f"RID {s['rid']:#x}, expected {burst.axi_id:#x}")
        if s["rlast"] != (beat == burst.beats - 1):
            self.fail(f"RLAST {s['rlast']} on beat {beat} of {burst.beats}")
        expected_resp = burst.resp
        if burst.resp == model.OKAY:
            addr = burst.addresses[beat]
            line = addr // model.LINE_BYTES
            entry = burst.lines[line]
            if entry.err:
                expected_resp = model.SLVERR
            if burst.last_beat[line] == beat:
                entry.free = cycle + 1
        if s["rresp"] != expected_resp:
            self.fail(f"RRESP {s['rresp']}, expected {expected_resp}")
        zero_data = expected_resp != model.OKAY
        if zero_data and s["rdata"] != 0:
            self.fail("error beat with nonzero data")
        if burst.resp == model.OKAY and expected_resp == model.OKAY:
            self.check_read_beat(burst, beat, s["rdata"])
        burst.beat += 1
        if burst.beat == burst.beats:
            self.r_index += 1

    def check_read_beat(self, burst, beat, rdata):
        """Compare the valid byte lanes of a beat with the line snapshot
        taken when the line entered the stream."""
        addr = burst.addresses[beat]
        nbytes = 1 << burst.size
        first = addr % model.BEAT_BYTES
        last = (addr & ~(nbytes - 1)) % model.BEAT_BYTES + nbytes - 1
        entry = burst.lines[addr // model.LINE_BYTES]
        base = (addr % model.LINE_BYTES) & ~(model.BEAT_BYTES - 1)
        for lane in range(first, last + 1):
            got = (rdata >> (8 * lane)) & 0xFF
            want = entry.snapshot[base + lane]
            if got != want:
                self.fail(f"R beat {beat} of burst at {burst.addr:#x}: byte {lane} is {got:#x}, expected {want:#x}")
                return

    def observe_acc(self, s, cycle):
        acc = s["port_sched_acc"]
        write = field(acc, ACC_WRITE, 1)
        location = (field(acc, ACC_BANK, 4), field(acc, ACC_ROW, 16), field(acc, ACC_COL, 7))
        expected = self.exp_write if write else self.exp_read
        if not expected:
            self.fail(f"unexpected {'write' if write else 'read'} access {location}")
            return
        entry = expected.popleft()
        if entry.location != location:
            self.fail(f"access {location}, expected {entry.location} for line {entry.line:#x}")
        if not self.mask >> location[0] & 1:
            self.fail(f"access to bank {location[0]} outside the partition")
        entry.entered = cycle

        # apply writes and snapshot reads in stream order
        golden = self.golden_line(entry.line)
        if write:
            for j in range(model.LINE_BYTES):
                if entry.strobes >> j & 1:
                    golden[j] = entry.data[j]
        else:
            entry.snapshot = bytes(golden)
        self.observed.append(("W" if write else "R", cycle))
        self.queue.append({"write": write, "idx": field(acc, ACC_BUF_IDX, 3),
                           "entry": entry, "arrived": cycle, "issue_at": None})

    def respond(self, s):
        """Drive the scheduler-side inputs of the next cycle."""
        dut = self.dut
        cycle = self.cycle + 1
        read = 0
        read_idx = 0
        done = 0
        rline = 0

        if self.quiet:
            dut.wdp_port_line_read.value = 0
            dut.wdp_port_wr_done.value = 0
            dut.rdp_port_rline.value = 0
            return

        # check the line read two cycles ago, now in the read register
        if self.check_plan and self.check_plan[0][0] == self.cycle:
            _, entry = self.check_plan.popleft()
            self.check_line(s, entry)

        # issue the head access, one per cycle
        if self.queue:
            head = self.queue[0]
            if head["issue_at"] is None:
                head["issue_at"] = max(head["arrived"], self.last_issue) + self.rng.randint(*self.issue_delay)
            if cycle >= head["issue_at"]:
                self.queue.popleft()
                self.last_issue = cycle
                if not head["write"]:
                    # the line is read from DRAM at its RD, in access order
                    at = cycle + self.rng.randint(*self.data_delay)
                    if self.rline_plan:
                        at = max(at, self.rline_plan[-1][0] + 1)
                    self.rline_plan.append((at, self.rline_value(head)))
                else:
                    # DRAM takes the write in WR order, the line is read from the
                    # port later and completes two or three cycles after that
                    self.write_memory(head["entry"])
                    at = cycle + self.rng.randint(*self.read_delay)
                    if self.read_plan:
                        at = max(at, self.read_plan[-1][0] + 1)
                    done_at = at + self.rng.randint(2, 3)
                    if self.done_plan:
                        done_at = max(done_at, self.done_plan[-1][0] + 1)
                    self.read_plan.append((at, head["entry"], head["idx"]))
                    self.done_plan.append((done_at, head["entry"]))

        # line reads, write completions and read lines
        if self.read_plan and self.read_plan[0][0] == cycle:
            _, entry, read_idx = self.read_plan.popleft()
            read = 1
            self.check_plan.append((cycle + 1, entry))
        if self.done_plan and self.done_plan[0][0] == cycle:
            _, entry = self.done_plan.popleft()
            entry.done = cycle
            done = 1
        if self.rline_plan and self.rline_plan[0][0] == cycle:
            _, rline = self.rline_plan.popleft()
        elif self.rng.random() < self.foreign_rate:
            other = self.rng.choice([r for r in range(NUM_REQ) if r != REQ_INDEX])
            rline = ((1 << RLINE_VALID) | (other << RLINE_REQ) | (self.rng.randrange(8) << RLINE_IDX)
                     | self.rng.getrandbits(512))

        dut.wdp_port_line_read.value = read
        dut.wdp_port_line_idx.value = read_idx if read else self.rng.randrange(8)
        dut.wdp_port_wr_done.value = done
        dut.rdp_port_rline.value = rline
        if self.queue_depth is None:
            dut.sched_port_acc_ready.value = 1
        else:
            dut.sched_port_acc_ready.value = int(len(self.queue) < self.queue_depth)

    def rline_value(self, head):
        entry = head["entry"]
        err = self.rng.random() < self.err_rate
        entry.err = err
        if err:
            data = self.rng.getrandbits(512)
        else:
            data = int.from_bytes(self.location_bytes(entry.location), "little")
        return ((1 << RLINE_VALID) | (REQ_INDEX << RLINE_REQ) | (head["idx"] << RLINE_IDX)
                | (int(err) << RLINE_ERR) | data)

    def write_memory(self, entry):
        memory = self.location_bytes(entry.location)
        for j in range(model.LINE_BYTES):
            if entry.strobes >> j & 1:
                memory[j] = entry.data[j]

    def check_line(self, s, entry):
        """The line read from the write buffer carries the burst's bytes and
        masks every byte that no strobe wrote."""
        line = s["port_wdp_line"]
        mask = field(line, WLINE_MASK, 64)
        data = field(line, WLINE_DATA, 512).to_bytes(64, "little")
        if mask != (~entry.strobes) & ((1 << 64) - 1):
            self.fail(f"DFI mask {mask:#018x}, expected {(~entry.strobes) & ((1 << 64) - 1):#018x}")
        for j in range(model.LINE_BYTES):
            if entry.strobes >> j & 1 and data[j] != entry.data[j]:
                self.fail(f"line byte {j} is {data[j]:#x}, expected {entry.data[j]:#x}")
                return

    # end-of-test checks
    def check_stream_timing(self):
        """Compare every access's arrival with the stream rules."""
        write_ready = [entry.complete + 1 for entry in self.all_write_lines]
        read_lines = [model.ReadLine(entry.ready, entry.free if entry.free is not None else 1 << 40)
                      for entry in self.all_read_lines]
        predicted = [(kind, cycle + 2) for kind, cycle in model.predict_stream(write_ready, read_lines)]
        if predicted != self.observed:
            for index, (got, want) in enumerate(zip(self.observed, predicted)):
                if got != want:
                    self.fail(f"access {index} arrived as {got}, stream rules give {want}")
                    break
            else:
                self.fail(f"{len(self.observed)} accesses arrived, stream rules give {len(predicted)}")
        return len(predicted)

    def check_drained(self):
        if self.exp_write or self.exp_read:
            self.fail(f"{len(self.exp_write)} write and {len(self.exp_read)} read lines never reached the scheduler")
        if self.queue or self.rline_plan or self.read_plan or self.done_plan:
            self.fail("responder still holds accesses")
        if self.b_index != len(self.aw_bursts) or self.r_index != len(self.ar_bursts):
            self.fail("responses missing")

    def flush(self):
        """Forget everything in flight, as a reset of the port does."""
        self.aw_bursts = []
        self.ar_bursts = []
        self.w_index = 0
        self.b_index = 0
        self.r_index = 0
        self.exp_write.clear()
        self.exp_read.clear()
        self.all_write_lines = []
        self.all_read_lines = []
        self.observed = []
        self.queue.clear()
        self.rline_plan.clear()
        self.read_plan.clear()
        self.check_plan.clear()
        self.done_plan.clear()
        self.golden = {}
        self.memory = {}

    def summary(self):
        return (f"{len(self.aw_bursts)} write and {len(self.ar_bursts)} read bursts, "
                f"{len(self.observed)} line accesses, {len(self.errors)} errors")

    def assert_clean(self):
        assert not self.errors, "\n".join(self.errors[:20])


async def watchdog(dut, cycles, name):
    """Fail the test when it runs past its cycle budget."""
    await ClockCycles(dut.clk, cycles)
    raise AssertionError(f"{name}: cycle watchdog expired after {cycles} cycles")


class RawMaster:
    """Signal-level AXI master for bursts that AxiMaster does not build
    (WRAP, exact handshake cycles) and for traffic across a reset."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.r_beats = []
        self.b_resps = []
        self.rready_hold = False

    def _set(self, prefix, values):
        for name, value in values.items():
            getattr(self.dut, "s_axi_" + prefix + name).value = value

    async def aw(self, addr, beats, size, burst, axi_id=0, lock=0):
        """Present one AW and return the cycle of its handshake."""
        self._set("aw", {"addr": addr, "len": beats - 1, "size": size, "burst": burst,
                         "id": axi_id, "lock": lock, "cache": 0, "prot": 0, "qos": 0, "valid": 1})
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.dut.s_axi_awready.value):
                cycle = self.env.now()
                self.dut.s_axi_awvalid.value = 0
                return cycle

    async def ar(self, addr, beats, size, burst, axi_id=0, lock=0):
        """Present one AR and return the cycle of its handshake."""
        self._set("ar", {"addr": addr, "len": beats - 1, "size": size, "burst": burst,
                         "id": axi_id, "lock": lock, "cache": 0, "prot": 0, "qos": 0, "valid": 1})
        while True:
            await RisingEdge(self.dut.clk)
            if int(self.dut.s_axi_arready.value):
                cycle = self.env.now()
                self.dut.s_axi_arvalid.value = 0
                return cycle

    async def w(self, beats, gap=0):
        """Send W beats, (data, strobe) pairs, and return each handshake cycle."""
        cycles = []
        for index, (data, strobe) in enumerate(beats):
            self._set("w", {"data": data, "strb": strobe, "last": int(index == len(beats) - 1),
                            "valid": 1})
            while True:
                await RisingEdge(self.dut.clk)
                if int(self.dut.s_axi_wready.value):
                    cycles.append(self.env.now())
                    break
            self.dut.s_axi_wvalid.value = 0
            if gap:
                await ClockCycles(self.dut.clk, gap)
        return cycles


def beat_data(env, addr, size, rng):
    """Random data and the strobes of the valid lanes of one beat."""
    nbytes = 1 << size
    first = addr % model.BEAT_BYTES
    last = (addr & ~(nbytes - 1)) % model.BEAT_BYTES + nbytes - 1
    strobe = 0
    for lane in range(first, last + 1):
        if rng.random() < 0.9:
            strobe |= 1 << lane
    return rng.getrandbits(128), strobe
