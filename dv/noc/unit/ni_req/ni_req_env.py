"""Testbench of one requestor NI: clock, reset, configuration, the far side
of the network (the memory NIs and controllers behind them, reached by
flits on the router port), a signal-level AXI master, and a monitor that
compares the NI with ni_req_model in every cycle."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import ni_req_model as model
from env.address import beat_addresses

CLK_PERIOD_NS = 4
CYCLE_LIMIT = 50000
MISMATCH_GRACE = 100
REQ = 5
PERIOD = 32
CHAN_POS = 12

# reset schedule of requestor 5 (connections 20 to 23), from the table
# Connections and the reset schedule of the NoC interface specification
REQUEST_SLOTS = {0: (10, 21, 31), 1: (0, 11, 22), 2: (9, 20, 30), 3: (4, 15, 26)}
RESPONSE_SLOTS = {0: (5, 16, 27), 1: (8, 18, 29), 2: (8, 18, 29), 3: (1, 12, 23)}

OKAY, SLVERR = 0, 2
AXI_MASTER_OUTPUTS = (
    "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos",
    "awvalid", "wdata", "wstrb", "wlast", "wvalid", "bready",
    "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arqos",
    "arvalid", "rready")


def table_of(slots):
    table = [None] * 32
    for ch, entries in slots.items():
        for slot in entries:
            table[slot] = ch
    return table


def table_bits(table):
    value = 0
    for slot, ch in enumerate(table):
        if ch is not None:
            value |= (8 | ch) << (4 * slot)
    return value


def default_byte(ch, ctrl_addr):
    """Memory content never written, a function of channel and address."""
    return (ctrl_addr * 7 + (ctrl_addr >> 8) * 13 + ch * 101 + 0x5A) & 0xFF


class FarSide:
    """Memory NIs and controllers behind the requestor's four connections."""

    def __init__(self, req, latency=6):
        self.node = model.req_node(req)
        self.hops = {ch: model.hops(self.node, model.mem_node(ch)) for ch in range(4)}
        self.delay = {ch: self.hops[ch] + 2 for ch in range(4)}
        self.latency = latency
        self.mem = {ch: {} for ch in range(4)}
        self.error_lines = set()
        self.hold_responses = {ch: False for ch in range(4)}
        self.stall_controller = {ch: False for ch in range(4)}
        self.stale_fields = False
        self.errors = []
        self.reset()

    def reset(self):
        self.credits = {ch: [model.DST_DEPTH, model.DST_DEPTH] for ch in range(4)}
        self.owed = {ch: [0, 0, 0] for ch in range(4)}
        self.in_flight = []
        self.buffers = {ch: [[], [], []] for ch in range(4)}
        self.w_beat = {ch: 0 for ch in range(4)}
        self.writes = {ch: [] for ch in range(4)}
        self.r_queue = {ch: [] for ch in range(4)}
        self.b_queue = {ch: [] for ch in range(4)}
        self.sub_rr = {ch: 0 for ch in range(4)}
        self.drive = {}
        self.last_drive = 0
        self.requests = []

    def read_line(self, ch, line):
        value = 0
        for lane in range(16):
            byte = self.mem[ch].get(line + lane, default_byte(ch, line + lane))
            value |= byte << (8 * lane)
        return value

    def cycle(self, t, slot, sent):
        """Cycle t: the NI holds `sent` on the router's local input."""
        # record the request flit, held by the memory buffer from t + D
        flit = model.unpack_flit(sent)
        if flit is not None:
            ch = flit["dst"] - model.MEM_ROW * model.NX
            if flit["src"] != self.node or not 0 <= ch < 4:
                self.errors.append(f"cycle {t}: flit from node {flit['src']} to node {flit['dst']}")
            else:
                self.in_flight.append((t + self.delay[ch], ch, flit))

        # flits held by the memory buffers from this cycle, credits count now
        landed = [item for item in self.in_flight if item[0] == t]
        self.in_flight = [item for item in self.in_flight if item[0] != t]
        for _, ch, flit in landed:
            self.credits[ch][0] += flit["credits"][0]
            self.credits[ch][1] += flit["credits"][1]
            if flit["kind"] in model.REQ_KINDS:
                sub = model.REQ_KINDS.index(flit["kind"])
                if len(self.buffers[ch][sub]) >= model.DST_DEPTH:
                    self.errors.append(f"cycle {t}: memory buffer {sub} of channel {ch} overflows")
                self.buffers[ch][sub].append(flit["payload"])
                if sub != model.SUB_W:
                    self.requests.append((t, ch, sub, model.unpack_addr(flit["payload"])))

        # response decision for slot + 1, with the owed credits of this cycle
        entry = (slot + 1) % PERIOD
        for ch in range(4):
            if entry not in RESPONSE_SLOTS[ch]:
                continue
            heads = [self.r_queue[ch], self.b_queue[ch]]
            eligible = [bool(heads[sub]) and heads[sub][0][0] <= t and self.credits[ch][sub] > 0
                        and not self.hold_responses[ch] for sub in range(2)]
            winner = None
            for step in range(2):
                sub = (self.sub_rr[ch] + step) % 2
                if eligible[sub]:
                    winner = sub
                    break
            owed = self.owed[ch]
            if winner is not None:
                self.sub_rr[ch] = (winner + 1) % 2
                self.credits[ch][winner] -= 1
                payload = heads[winner].pop(0)[1]
                kind = model.KIND_R if winner == 0 else model.KIND_B
                value = model.pack_flit(kind, self.node, model.mem_node(ch), owed, payload)
            elif any(owed):
                value = model.pack_flit(model.KIND_CREDIT, self.node, model.mem_node(ch), owed, 0)
            else:
                continue
            self.owed[ch] = [0, 0, 0]
            arrive = t + 1 + self.hops[ch] + 1
            if arrive in self.drive:
                self.errors.append(f"cycle {t}: two flits reach the requestor in cycle {arrive}")
            self.drive[arrive] = value

        # controllers take requests, frees owed from the next cycle
        for ch in range(4):
            if self.stall_controller[ch]:
                continue
            ar_buf, aw_buf, w_buf = self.buffers[ch]
            if ar_buf:
                req = model.unpack_addr(ar_buf.pop(0))
                self.owed[ch][model.SUB_AR] += 1
                self._read(t, ch, req)
            if aw_buf:
                req = model.unpack_addr(aw_buf.pop(0))
                self.owed[ch][model.SUB_AW] += 1
                self.writes[ch].append([req, beat_addresses(req["addr"], req["len"] + 1,
                                                            req["size"], req["burst"]), 0])
            if w_buf and self.writes[ch]:
                wdata = model.unpack_wdata(w_buf[0])
                data, strb = wdata["beats"][self.w_beat[ch]]
                write = self.writes[ch][0]
                line = write[1][write[2]] & ~15
                for lane in range(16):
                    if (strb >> lane) & 1:
                        self.mem[ch][line + lane] = (data >> (8 * lane)) & 0xFF
                write[2] += 1
                self.w_beat[ch] += 1
                if self.w_beat[ch] == len(wdata["beats"]):
                    w_buf.pop(0)
                    self.w_beat[ch] = 0
                    self.owed[ch][model.SUB_W] += 1
                    if wdata["last"]:
                        req = write[0]
                        self.writes[ch].pop(0)
                        resp = SLVERR if (ch, line) in self.error_lines else OKAY
                        self.b_queue[ch].append((t + self.latency,
                                                 model.pack_bresp(req["id"], resp)))

        # An empty router output may keep the fields of its last flit.
        value = self.drive.pop(t + 1, None)
        if value is None:
            return self.last_drive & ~(1 << 599) if self.stale_fields else 0
        self.last_drive = value
        return value

    def _read(self, t, ch, req):
        addrs = beat_addresses(req["addr"], req["len"] + 1, req["size"], req["burst"])
        beats = []
        for addr in addrs:
            line = addr & ~15
            resp = SLVERR if (ch, line) in self.error_lines else OKAY
            beats.append((self.read_line(ch, line), resp))
        for index in range(0, len(beats), model.FLIT_BEATS):
            chunk = beats[index:index + model.FLIT_BEATS]
            last = index + model.FLIT_BEATS >= len(beats)
            self.r_queue[ch].append((t + self.latency + index // model.FLIT_BEATS,
                                     model.pack_rdata(chunk, req["id"], last)))


class NiReqEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = model.NiReqModel(REQ, table_of(REQUEST_SLOTS), PERIOD)
        self.far = FarSide(REQ)
        self.run = 1
        self.start = 0
        self.chan_pos = CHAN_POS
        self.cycle = 0
        self.errors = []
        self.first_error = 0
        self.handshakes = []
        self.r_log = []
        self.b_log = []
        self.events = []
        self.rd_peak = 0
        self.ar_refused = []
        self.aw_refused = []

    async def start_clock(self):
        cocotb.start_soon(Clock(self.dut.clk, CLK_PERIOD_NS, unit="ns").start())
        dut = self.dut
        dut.rst_n.value = 0
        dut.cfg_table.value = table_bits(table_of(REQUEST_SLOTS))
        dut.cfg_period.value = PERIOD
        dut.cfg_start.value = 0
        dut.cfg_run.value = 1
        dut.cfg_chan_pos.value = CHAN_POS
        dut.cfg_mon_en.value = 1
        dut.cfg_bound.value = 0xFFF_FFF_FFF_FFF
        dut.router_flit.value = 0
        cocotb.start_soon(self._monitor())

    def idle_master(self):
        for name in AXI_MASTER_OUTPUTS:
            getattr(self.dut, "s_axi_" + name).value = 0

    async def reset(self, cycles=4):
        """Hold reset for some cycles; returns in the first core cycle."""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        print(f"ni_req: reset released, first core cycle {self.cycle + 1}", flush=True)

    def sample(self):
        dut = self.dut
        inp = {}
        for name in AXI_MASTER_OUTPUTS:
            inp[name] = int(getattr(dut, "s_axi_" + name).value)
        inp["router_flit"] = int(dut.router_flit.value)
        inp["run"] = int(dut.cfg_run.value)
        inp["start"] = int(dut.cfg_start.value)
        inp["chan_pos"] = int(dut.cfg_chan_pos.value)
        return inp

    def observed(self):
        dut = self.dut
        out = {}
        for name in ("arready", "awready", "wready", "rvalid", "rid", "rdata", "rresp", "rlast",
                     "bvalid", "bid", "bresp"):
            out[name] = int(getattr(dut, "s_axi_" + name).value)
        out["inject_flit"] = int(dut.inject_flit.value)
        out["slot"] = int(dut.ni_slot.value)
        out["idle"] = int(dut.ni_idle.value)
        return out

    def _error(self, text):
        if not self.errors:
            self.first_error = self.cycle
        if len(self.errors) < 20:
            print(f"ni_req: MISMATCH {text}", flush=True)
        self.errors.append(text)

    def _compare(self, exp, got):
        names = ["arready", "awready", "wready", "rvalid", "bvalid", "inject_flit", "slot", "idle"]
        if exp["rvalid"]:
            names += ["rid", "rdata", "rresp", "rlast"]
        if exp["bvalid"]:
            names += ["bid", "bresp"]
        if not (exp["inject_flit"] >> 599) & 1 and not (got["inject_flit"] >> 599) & 1:
            names.remove("inject_flit")
        for name in names:
            if exp[name] != got[name]:
                if name == "inject_flit":
                    self._error(f"cycle {self.cycle}: inject flit expected "
                                f"{model.unpack_flit(exp[name])} seen {model.unpack_flit(got[name])}")
                else:
                    self._error(f"cycle {self.cycle}: {name} expected {exp[name]:#x} seen {got[name]:#x}")

    async def _monitor(self):
        dut = self.dut
        drive = 0
        while True:
            await RisingEdge(dut.clk)
            dut.router_flit.value = drive
            dut.cfg_run.value = self.run
            dut.cfg_start.value = self.start
            dut.cfg_chan_pos.value = self.chan_pos
            self.start = 0
            await ReadOnly()
            self.cycle += 1
            if self.cycle > CYCLE_LIMIT:
                raise AssertionError(f"watchdog: test still running after {CYCLE_LIMIT} cycles")
            if self.errors and self.cycle > self.first_error + MISMATCH_GRACE:
                raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")
            if not int(dut.rst_n.value):
                self.model.reset()
                self.far.reset()
                drive = 0
                got = self.observed()
                if got["arready"] or got["awready"] or got["wready"] or got["rvalid"] or got["bvalid"]:
                    self._error(f"cycle {self.cycle}: a ready or valid is high in reset")
                continue
            inp = self.sample()
            exp = self.model.outputs(inp)
            got = self.observed()
            self._compare(exp, got)
            slot = self.model.slot
            self._log(inp, got)
            self.events.append((self.cycle, self.model.step(inp, exp)))
            self.rd_peak = max(self.rd_peak, self.model.rd_total)
            drive = self.far.cycle(self.cycle, slot, got["inject_flit"])
            for text in self.far.errors:
                self._error(text)
            self.far.errors.clear()

    def _log(self, inp, got):
        if inp["arvalid"] and got["arready"]:
            self.handshakes.append((self.cycle, "ar", inp["arid"], inp["araddr"]))
        elif inp["arvalid"]:
            self.ar_refused.append(self.cycle)
        if inp["awvalid"] and got["awready"]:
            self.handshakes.append((self.cycle, "aw", inp["awid"], inp["awaddr"]))
        elif inp["awvalid"]:
            self.aw_refused.append(self.cycle)
        if inp["wvalid"] and got["wready"]:
            self.handshakes.append((self.cycle, "w", inp["wlast"], 0))
        if got["rvalid"] and inp["rready"]:
            self.r_log.append((self.cycle, got["rid"], got["rdata"], got["rresp"], got["rlast"]))
            self.handshakes.append((self.cycle, "r", got["rid"], got["rlast"]))
        if got["bvalid"] and inp["bready"]:
            self.b_log.append((self.cycle, got["bid"], got["bresp"]))
            self.handshakes.append((self.cycle, "b", got["bid"], 0))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        """Cycle watchdog: fail when the condition does not hold in time."""
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: {what} not reached in {limit} cycles")

    async def drain(self, limit=3000):
        await self.wait_for(lambda: self.model.idle() and int(self.dut.ni_idle.value)
                            and not self.far.in_flight and not self.far.drive
                            and all(not q for q in self.far.r_queue.values())
                            and all(not q for q in self.far.b_queue.values())
                            and all(self.far.credits[ch] == [4, 4] for ch in range(4))
                            and all(not any(self.far.owed[ch]) for ch in range(4)),
                            limit, "idle")

    def check(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    # expected memory content, in the requestor's address space
    def expect_bytes(self, addr, count):
        data = bytearray()
        for offset in range(count):
            ch, ctrl = model.decode(addr + offset, self.chan_pos)
            data.append(self.far.mem[ch].get(ctrl, default_byte(ch, ctrl)))
        return bytes(data)


class RawMaster:
    """Signal-level AXI master for exact timing and every burst shape."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    def _set(self, prefix, req):
        for name, value in req.items():
            getattr(self.dut, f"s_axi_{prefix}{name}").value = value

    async def _handshake(self, valid, ready, limit=3000):
        valid.value = 1
        for _ in range(limit):
            await ReadOnly()
            accepted = int(ready.value)
            await RisingEdge(self.dut.clk)
            if accepted:
                valid.value = 0
                return
        raise AssertionError(f"watchdog: handshake not accepted in {limit} cycles")

    async def ar(self, arid, addr, length, size=4, burst=1, attrs=None):
        req = {"id": arid, "addr": addr, "len": length - 1, "size": size, "burst": burst,
               "lock": 0, "cache": 3, "prot": 2, "qos": 0}
        req.update(attrs or {})
        self._set("ar", req)
        await self._handshake(self.dut.s_axi_arvalid, self.dut.s_axi_arready)

    async def aw(self, awid, addr, length, size=4, burst=1, attrs=None):
        req = {"id": awid, "addr": addr, "len": length - 1, "size": size, "burst": burst,
               "lock": 0, "cache": 3, "prot": 2, "qos": 0}
        req.update(attrs or {})
        self._set("aw", req)
        await self._handshake(self.dut.s_axi_awvalid, self.dut.s_axi_awready)

    async def w(self, beats, gap=0):
        """beats: list of (data, strb); WLAST on the last."""
        for index, (data, strb) in enumerate(beats):
            self._set("w", {"data": data, "strb": strb, "last": int(index == len(beats) - 1)})
            await self._handshake(self.dut.s_axi_wvalid, self.dut.s_axi_wready)
            for _ in range(gap):
                await RisingEdge(self.dut.clk)

    async def read(self, arid, addr, length, size=4, burst=1, timeout=3000):
        """Issue an AR and wait for its RLAST; returns the beats (data, resp)."""
        start = len(self.env.r_log)
        await self.ar(arid, addr, length, size, burst)
        for _ in range(timeout):
            beats = [entry for entry in self.env.r_log[start:] if entry[1] == arid]
            if beats and beats[-1][4]:
                return [(entry[2], entry[3]) for entry in beats]
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: read ID {arid} at {addr:#x} got no RLAST")

    async def write(self, awid, addr, beats, size=4, burst=1, timeout=3000):
        start = len(self.env.b_log)
        await self.aw(awid, addr, len(beats), size, burst)
        await self.w(beats)
        for _ in range(timeout):
            done = [entry for entry in self.env.b_log[start:] if entry[1] == awid]
            if done:
                return done[0][2]
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"watchdog: write ID {awid} at {addr:#x} got no B")
