"""Reference model attached to the top-level testbench."""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

from model.bfy_model import NUM_REQ, BfyModel, Comparator

PREDICTED_EVENTS = ("reset_n_rise", "cke_rise", "train_start")


class ModelProbe:
    """Feeds the reference model with the handshakes the testbench sees and compares its DFI commands.

    Attach it after env.start() and before the bring-up. Every cycle, after
    the testbench's own monitor has sampled the cycle, the probe passes that
    cycle's AXI handshakes and PHY handshake events to the model, steps it
    and compares the predicted commands with the ones seen on DFI.
    """

    def __init__(self, env, log=None, keep=20):
        self.env = env
        self.log = log or env.log
        self.model = BfyModel(env.params, train_en=env.train_en, part=env.part, first_cycle=env.cycle + 1)
        self.compare = Comparator(self.model, keep=keep)
        self.event_mismatches = []
        self.seen_events = {}
        self._commands = {}
        self._axi = {}
        self._events = {}
        self._task = None
        self.ready_cycle = None
        self.trace = deque(maxlen=300)
        self.record = []
        env.add_listener(self._on_command)
        env.add_event_listener(self._on_event)
        env.axi_listeners.append(self._on_axi)

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    # listeners, called in the testbench's monitor

    def _on_command(self, cycle, phase, command):
        self._commands.setdefault(cycle, []).append((phase, command))

    def _on_event(self, cycle, name, phase):
        self._events.setdefault(cycle, []).append(name)

    def _on_axi(self, port, channel, cycle, fields):
        self._axi.setdefault(cycle, []).append((port, channel, fields))

    # per cycle

    async def _run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await Timer(1, unit="ps")
            while self.model.cycle <= self.env.cycle:
                self._step(self.model.cycle)
            if self.ready_cycle is None and int(dut.axi0_arready.value) == 1:
                self.ready_cycle = self.env.cycle

    def _step(self, cycle):
        model = self.model
        self.record.append([cycle, self._events.get(cycle, []), self._axi.get(cycle, []),
                            [[phase, command] for phase, command in self._commands.get(cycle, [])]])
        events = self._events.pop(cycle, [])
        axi = self._axi.pop(cycle, [])
        seen = sorted(self._commands.pop(cycle, []), key=lambda item: item[0])

        for name in events:
            self.seen_events.setdefault(name, cycle)
            if name == "init_complete":
                model.init_complete()
            elif name == "train_done":
                model.train_done()
            elif name in PREDICTED_EVENTS:
                expected = model.events.get(name)
                if expected != cycle:
                    text = f"cycle {cycle}: {name}, expected in cycle {expected}"
                    self.event_mismatches.append(text)
                    self.log.error("model: %s", text)

        for port, channel, fields in axi:
            if channel in ("ar", "aw"):
                self.trace.append(f"cycle {cycle}: port {port} {channel.upper()} addr 0x{fields[1]:x} beats {fields[2]} size {fields[3]} burst {fields[4]}")
            elif channel in ("w", "r"):
                self.trace.append(f"cycle {cycle}: port {port} {channel.upper()} last {fields[-1]}")
            if channel == "ar":
                model.ar(port, fields[1], fields[2], fields[3], fields[4])
            elif channel == "aw":
                model.aw(port, fields[1], fields[2], fields[3], fields[4])
            elif channel == "w":
                model.w(port)
            elif channel == "r":
                model.r(port)

        expected = model.step()
        for phase, command in seen:
            self.trace.append(f"cycle {cycle}: DFI phase {phase} {command}")
        mismatch = self.compare.check(cycle, seen, expected)
        if mismatch is not None and self.compare.mismatch_count <= 5:
            self.log.error("model mismatch: %s", mismatch)
        if mismatch is not None and self.compare.mismatch_count == 1:
            self.log.info("events before the first mismatch:\n%s", "\n".join(self.trace))
            recent = [access for access in model.accesses if access.stream_cycle >= cycle - 100]
            self.log.info("model accesses of the last 100 cycles:\n%s", "\n".join(repr(access) for access in recent))

    def dump(self, path):
        """Write every cycle's port events and DFI commands for an offline replay of the model."""
        import json

        records = []
        for cycle, events, axi, commands in self.record:
            if events or axi or commands:
                axi = [[port, channel, [fields[0], fields[1], fields[2], fields[3], fields[4]] if channel in ("ar", "aw") else []]
                       for port, channel, fields in axi]
                records.append([cycle, events, axi, commands])
        with open(path, "w", encoding="utf-8") as handle:
            json.dump({"set": self.env.params.to_dict(), "train_en": self.env.train_en, "part": self.env.part,
                       "first_cycle": self.record[0][0] if self.record else 0, "records": records}, handle)

    # results

    @property
    def mismatch_count(self):
        return self.compare.mismatch_count + len(self.event_mismatches)

    def report(self):
        lines = [self.compare.report()]
        lines += [f"event mismatch: {text}" for text in self.event_mismatches]
        t0 = self.model.t0
        lines.append(f"predicted T0 {t0}, first ARREADY on port 0 in cycle {self.ready_cycle}")
        return "\n".join(lines)

    def latency_summary(self, bounds=None):
        """Largest model latency per requestor and class, with the bound beside it."""
        table = self.model.maxlat()
        lines = []
        for req in range(NUM_REQ):
            cells = []
            for klass in range(4):
                text = f"{table[req][klass]:4d}"
                if bounds is not None:
                    text += f"/{bounds[req][klass]:<4d}"
                cells.append(text)
            lines.append(f"requestor {req}: " + " ".join(cells))
        return "\n".join(lines)

    def over_bound(self, bounds):
        return [access for access in self.model.completed if access.latency > bounds[access.req][access.klass]]

    async def check_monitor(self, bounds):
        """Read MAXLAT, VIOL_CNT and REF_MAX and compare them with the model. Returns the differences."""
        env = self.env
        problems = []
        maxlat = self.model.maxlat()
        violations = self.model.violations(bounds, upto=env.cycle)
        for req in range(NUM_REQ):
            for klass in range(4):
                value = await env.read_reg(f"MAXLAT[{req}][{klass}]")
                if value != maxlat[req][klass]:
                    problems.append(f"MAXLAT[{req}][{klass}] reads {value}, model {maxlat[req][klass]}")
            count = await env.read_reg(f"VIOL_CNT[{req}]")
            if count != violations[req]:
                problems.append(f"VIOL_CNT[{req}] reads {count}, model {violations[req]}")
        ref_max = await env.read_reg("REF_MAX")
        if ref_max != self.model.ref_max():
            problems.append(f"REF_MAX reads {ref_max}, model {self.model.ref_max()}")
        return problems
