"""PHY and DDR4 rank model behind DFI 1:4.

The model answers the DFI init and training handshakes, decodes the command
on every phase, keeps bank state and a sparse data store, takes write data at
W + tphy_wrlat + tphy_wrdata and returns read data at R + trddata_en +
tphy_rdlat. The four DFI latencies and the CL and CWL it was trained for are
the controller's TPHY_WRLAT, TPHY_WRDATA, TRDDATA_EN, TPHY_RDLAT, MR[0] and
MR[2] registers, followed through every APB write that ends without PSLVERR
and back to their reset values on a core reset. A DRAM whose CL or CWL (from
the MRS commands seen) differs from the programmed MR[0] or MR[2] moves its
data by the difference, so a controller that changes CL without replaying
MRS gets its data at the old clock.

API
    DramRank(params, init_delay=20, train_delay=40, name="phy")
        Pure Python, no simulator. Call per cycle, in this order:
        command(clock, command_dict) for each decoded command of the cycle,
        then data_cycle(cycle, wrdata_en, rddata_en, get_wrdata) ->
        (rddata list of 4 ints, rddata_valid bits), where get_wrdata(phase)
        returns (data, mask) of that phase, and handshake(init_start,
        train_start) -> (init_complete, train_done).
        dram_reset() on dfi_reset_n low.
        register_write(offset, value) for an accepted APB write, and
        controller_reset() on rst_n low. latency(name) and programmed(m)
        give the values in force.
        Fault hooks: drop_reads(count=1), delay_reads(clocks, count=1);
        on_fault(clock, bank, row, col_burst) is called for each RD hit.
        read_line(bank, row, col_burst) -> bytes, line(...) for the stored
        value only (None when never written). errors, stats, report(),
        assert_clean(). cl and cwl as currently set by MRS.
        Utilization: busy_clocks counts every DRAM clock that carries read
        or write data; mark() / utilization(since_mark) give the share.
    PhyModel(dut, rank, clock)
        Cocotb driver and monitor on the DUT's DFI pins. listeners: list of
        callables f(cycle, phase, command) called for every command,
        event_listeners: f(cycle, name, phase) for signal events (as in
        DfiChecker.event, rises and falls, and "core_reset" when rst_n is
        seen low). dfi_odt high on any phase is an error of the rank. cycle: current cycle number (falling edges of
        clk since start). start() launches the coroutine. With the first
        step on a DUT that has the APB port, a watch on pclk starts that
        passes every accepted write to register_write.
    background_line(bank, row, col_burst) -> 64 bytes never written before
    mr0_cl(value), mr2_cwl(value), mr0_with_cl(value, cl), mr2_with_cwl(value, cwl)
"""

import hashlib

from .dfi import decode
from .params import DFI_NAMES, DFI_REGS, DFI_RESET, MR_RESET
from .regs import MR_BASE
from .regs import offset as register_offset

LINE_BYTES = 64

# DDR4 MR0 CAS latency, A12 A6 A5 A4 A2
_CL_CODES = {
    0b00000: 9, 0b00001: 10, 0b00010: 11, 0b00011: 12, 0b00100: 13, 0b00101: 14,
    0b00110: 15, 0b00111: 16, 0b01000: 18, 0b01001: 20, 0b01010: 22, 0b01011: 24,
    0b01100: 23, 0b01101: 17, 0b01110: 19, 0b01111: 21, 0b10000: 25, 0b10001: 26,
    0b10010: 27, 0b10011: 28, 0b10101: 30, 0b10110: 31, 0b10111: 32,
}
_CL_FROM = {cl: code for code, cl in _CL_CODES.items()}

# DDR4 MR2 CAS write latency, A5 A4 A3
_CWL_CODES = {0: 9, 1: 10, 2: 11, 3: 12, 4: 14, 5: 16, 6: 18, 7: 20}
_CWL_FROM = {cwl: code for code, cwl in _CWL_CODES.items()}


def _cl_code(value):
    return (
        ((value >> 12) & 1) << 4
        | ((value >> 6) & 1) << 3
        | ((value >> 5) & 1) << 2
        | ((value >> 4) & 1) << 1
        | ((value >> 2) & 1)
    )


def mr0_cl(value):
    return _CL_CODES.get(_cl_code(value))


def mr0_with_cl(value, cl):
    code = _CL_FROM[cl]
    value &= ~((1 << 12) | (1 << 6) | (1 << 5) | (1 << 4) | (1 << 2))
    return (
        value
        | ((code >> 4) & 1) << 12
        | ((code >> 3) & 1) << 6
        | ((code >> 2) & 1) << 5
        | ((code >> 1) & 1) << 4
        | (code & 1) << 2
    )


def mr2_cwl(value):
    return _CWL_CODES[(value >> 3) & 7]


def mr2_with_cwl(value, cwl):
    return (value & ~(7 << 3)) | (_CWL_FROM[cwl] << 3)


def background_line(bank, row, col_burst):
    key = f"{bank}:{row}:{col_burst}".encode()
    return hashlib.blake2b(key, digest_size=LINE_BYTES).digest()


class DramRank:
    def __init__(self, params, init_delay=20, train_delay=40, name="phy"):
        self.name = name
        self.params = params
        self.init_delay = init_delay
        self.train_delay = train_delay

        # Controller registers the PHY is trained to, as programmed by the set
        self.registers = {name: params.dfi[name] for name in DFI_NAMES}
        self.registers.update(mr0=params.mr[0], mr2=params.mr[2])
        self.register_writes = 0

        self.mr = list(params.mr)
        self.storage = {}
        self.errors = []
        self.error_count = 0
        self.stats = {"reads": 0, "writes": 0, "dropped": 0, "delayed": 0, "acts": 0, "refreshes": 0, "mrs": 0}
        self.busy_clocks = 0
        self._mark = (0, 0)
        self.last_cycle = 0

        self.drop_count = 0
        self.delay_count = 0
        self.delay_clocks = 0
        self.on_fault = None

        self.init_count = 0
        self.train_count = 0
        self.initialized = False
        self.dram_reset()

    # state

    def dram_reset(self):
        # Read data already in the PHY pipeline still returns after a controller reset.
        self.open_row = [None] * 16
        self.read_out = getattr(self, "read_out", {})
        self.rddata_en_expected = set()
        self.wrdata_en_expected = set()
        self.write_in = {}

    # controller registers

    def register_write(self, offset, value):
        offset &= 0xFFC
        for name, register in zip(DFI_NAMES, DFI_REGS):
            if offset == register_offset(register):
                self.registers[name] = value
                self.register_writes += 1
        if offset in (MR_BASE, MR_BASE + 8):
            self.registers["mr0" if offset == MR_BASE else "mr2"] = value
            self.register_writes += 1

    def controller_reset(self):
        self.registers = dict(zip(DFI_NAMES, DFI_RESET))
        self.registers.update(mr0=MR_RESET[0], mr2=MR_RESET[2])

    def latency(self, name):
        return self.registers[name]

    def programmed(self, m):
        return self.registers[f"mr{m}"]

    def _shift(self, clock, dram, programmed, what):
        if dram is None or programmed is None:
            self._error(clock, f"{what} of the DRAM or of the programmed mode register is not a defined code")
            return 0
        return dram - programmed

    @property
    def tphy_rdlat(self):
        return self.registers["tphy_rdlat"]

    @property
    def tphy_wrdata(self):
        return self.registers["tphy_wrdata"]

    @property
    def cl(self):
        return mr0_cl(self.mr[0])

    @property
    def cwl(self):
        return mr2_cwl(self.mr[2])

    def _error(self, clock, text):
        self.error_count += 1
        if len(self.errors) < 50:
            self.errors.append(f"{self.name}: clock {clock} (cycle {clock // 4} phase {clock % 4}): {text}")

    def report(self):
        s = self.stats
        lines = [
            f"{self.name}: {self.error_count} errors, reads {s['reads']}, writes {s['writes']}, "
            f"dropped {s['dropped']}, delayed {s['delayed']}, CL {self.cl}, CWL {self.cwl}"
        ]
        lines += self.errors
        return "\n".join(lines)

    def assert_clean(self):
        if self.error_count:
            raise AssertionError(self.report())

    # fault hooks

    def drop_reads(self, count=1):
        self.drop_count += count

    def delay_reads(self, clocks, count=1):
        self.delay_clocks = clocks
        self.delay_count += count

    # data store

    def line(self, bank, row, col_burst):
        stored = self.storage.get((bank, row, col_burst))
        return bytes(stored) if stored is not None else None

    def read_line(self, bank, row, col_burst):
        stored = self.storage.get((bank, row, col_burst))
        return bytes(stored) if stored is not None else background_line(bank, row, col_burst)

    # commands

    def command(self, clock, command):
        name = command["cmd"]
        bank = command.get("bank")
        if name == "ACT":
            self.stats["acts"] += 1
            if self.open_row[bank] is not None:
                self._error(clock, f"ACT to open bank {bank}")
            self.open_row[bank] = command["row"]
        elif name == "PRE":
            self.open_row[bank] = None
        elif name == "PREA":
            self.open_row = [None] * 16
        elif name == "REF":
            self.stats["refreshes"] += 1
            if any(row is not None for row in self.open_row):
                self._error(clock, "REF with a bank open")
        elif name == "MRS":
            self.stats["mrs"] += 1
            self.mr[command["mr"]] = command["value"]
            if command["mr"] == 0 and mr0_cl(command["value"]) is None:
                self._error(clock, f"MR0 value 0x{command['value']:04X} encodes no CAS latency")
        elif name == "RD":
            self._read(clock, bank, command["col"] >> 3)
        elif name == "WR":
            self._write(clock, bank, command["col"] >> 3)

    def _read(self, clock, bank, col_burst):
        row = self.open_row[bank]
        if row is None:
            self._error(clock, f"RD to idle bank {bank}")
        self.stats["reads"] += 1
        enable = clock + self.registers["trddata_en"] + self._shift(clock, self.cl, mr0_cl(self.registers["mr0"]), "CL")
        for k in range(4):
            self.rddata_en_expected.add(enable + k)

        if self.drop_count:
            self.drop_count -= 1
            self.stats["dropped"] += 1
            if self.on_fault:
                self.on_fault(clock, bank, row, col_burst)
            return
        first = enable + self.registers["tphy_rdlat"]
        if self.delay_count:
            self.delay_count -= 1
            self.stats["delayed"] += 1
            first += self.delay_clocks
            if self.on_fault:
                self.on_fault(clock, bank, row, col_burst)
        data = self.read_line(bank, row, col_burst) if row is not None else bytes(LINE_BYTES)
        for k in range(4):
            if first + k in self.read_out:
                self._error(first + k, "two read bursts on one data clock")
            self.read_out[first + k] = int.from_bytes(data[16 * k:16 * k + 16], "little")

    def _write(self, clock, bank, col_burst):
        row = self.open_row[bank]
        if row is None:
            self._error(clock, f"WR to idle bank {bank}")
        self.stats["writes"] += 1

        # Compare with MR[2], not the CWL register, because a set may hold a larger CWL than MR2 encodes
        enable = clock + self.registers["tphy_wrlat"] + self._shift(clock, self.cwl, mr2_cwl(self.registers["mr2"]), "CWL")
        data_clock = enable + self.registers["tphy_wrdata"]
        for k in range(4):
            self.wrdata_en_expected.add(enable + k)
            if data_clock + k in self.write_in:
                self._error(data_clock + k, "two write bursts on one data clock")
            self.write_in[data_clock + k] = (bank, row, col_burst, k)

    # data per cycle

    def data_cycle(self, cycle, wrdata_en, rddata_en, get_wrdata):
        self.last_cycle = cycle
        rddata = [0, 0, 0, 0]
        valid = 0
        for phase in range(4):
            clock = 4 * cycle + phase

            en = (wrdata_en >> phase) & 1
            if en and clock not in self.wrdata_en_expected:
                self._error(clock, "dfi_wrdata_en high with no write data due")
            elif not en and clock in self.wrdata_en_expected:
                self._error(clock, "dfi_wrdata_en low at a write data clock")
            self.wrdata_en_expected.discard(clock)

            en = (rddata_en >> phase) & 1
            if en and clock not in self.rddata_en_expected:
                self._error(clock, "dfi_rddata_en high with no read due")
            elif not en and clock in self.rddata_en_expected:
                self._error(clock, "dfi_rddata_en low at a read enable clock")
            self.rddata_en_expected.discard(clock)

            target = self.write_in.pop(clock, None)
            if target is not None:
                self.busy_clocks += 1
                bank, row, col_burst, beat = target
                data, mask = get_wrdata(phase)
                if row is not None:
                    line = self.storage.setdefault((bank, row, col_burst), bytearray(background_line(bank, row, col_burst)))
                    for byte in range(16):
                        if not (mask >> byte) & 1:
                            line[16 * beat + byte] = (data >> (8 * byte)) & 0xFF

            word = self.read_out.pop(clock, None)
            if word is not None:
                self.busy_clocks += 1
                rddata[phase] = word
                valid |= 1 << phase
        return rddata, valid

    def wants_wrdata(self, cycle):
        return any(4 * cycle + phase in self.write_in for phase in range(4))

    def mark(self):
        self._mark = (self.last_cycle, self.busy_clocks)

    def utilization(self):
        cycles = self.last_cycle - self._mark[0]
        return (self.busy_clocks - self._mark[1]) / (4 * cycles) if cycles else 0.0

    # handshakes

    def handshake(self, init_start, train_start):
        if init_start:
            self.init_count += 1
            if self.init_count == 1:
                self.initialized = False
        else:
            self.init_count = 0
        if self.init_count >= self.init_delay:
            self.initialized = True
        init_complete = self.initialized and (init_start or self.init_count == 0)

        self.train_count = self.train_count + 1 if train_start else 0
        train_done = self.train_count >= self.train_delay
        return int(init_complete), int(train_done)


class PhyModel:
    def __init__(self, dut, rank, clock):
        self.dut = dut
        self.rank = rank
        self.clock = clock
        self.cycle = 0
        self.listeners = []
        self.event_listeners = []
        self.command_count = 0
        self._task = None
        self._last = {"reset_n": 0, "cke": 0, "init_start": 0, "train_start": 0, "rst_n": 1}
        self._init_complete = 0
        self._train_done = 0
        self._rddata_driven = False
        self._levels_announced = False
        self._register_watch = None

    def prepare(self):
        self.dut.dfi_rddata.value = 0
        self.dut.dfi_rddata_valid.value = 0
        self.dut.dfi_init_complete.value = 0
        self.dut.dfi_train_done.value = 0

    def start(self):
        import cocotb

        self.prepare()
        self._task = cocotb.start_soon(self._run())
        return self._task

    def stop(self):
        for task in (self._task, self._register_watch):
            if task:
                task.cancel()
        self._task = None
        self._register_watch = None

    def _event(self, name, phase=0):
        for listener in self.event_listeners:
            listener(self.cycle, name, phase)

    @staticmethod
    def _first_set(bits):
        for phase in range(4):
            if (bits >> phase) & 1:
                return phase
        return 0

    def _signals(self):
        dut = self.dut
        reset_n = int(dut.dfi_reset_n.value)
        cke = int(dut.dfi_cke.value)
        init_start = int(dut.dfi_init_start.value)
        train_start = int(dut.dfi_train_start.value)
        last = self._last

        if not self._levels_announced:
            self._levels_announced = True
            self._event("watch_levels")

        # Report the core reset first, because it takes every DFI output to its reset state
        rst_n = int(dut.rst_n.value)
        if not rst_n and last["rst_n"]:
            self.rank.controller_reset()
            self._event("core_reset")
        last["rst_n"] = rst_n

        # Require reset and CKE alike on all four phases
        for name, bits in (("dfi_reset_n", reset_n), ("dfi_cke", cke)):
            if bits not in (0, 0xF):
                self.rank._error(4 * self.cycle, f"{name} is 0b{bits:04b}, not alike on all four phases")

        # Report falls after rises of the same signal, and the reset fall ahead of the CKE fall
        if reset_n and not last["reset_n"]:
            self._event("reset_n_rise", self._first_set(reset_n))
        if not reset_n and last["reset_n"]:
            self.rank.dram_reset()
            self._event("reset_n_fall")
        if cke and not last["cke"]:
            self._event("cke_rise", self._first_set(cke))
        if not cke and last["cke"]:
            self._event("cke_fall")
        if init_start and not last["init_start"]:
            self._event("init_start")
        if not init_start and last["init_start"]:
            self._event("init_start_fall")
        if train_start and not last["train_start"]:
            self._event("train_start")
        if not train_start and last["train_start"]:
            self._event("train_start_fall")

        last.update(reset_n=reset_n, cke=cke, init_start=init_start, train_start=train_start)
        return reset_n, cke, init_start, train_start

    async def _run(self):
        from cocotb.triggers import FallingEdge

        while True:
            await FallingEdge(self.clock)
            self.step()

    async def _watch_registers(self):
        from cocotb.triggers import FallingEdge

        # Sample in the middle of the pclk cycle, where a transfer that completes at the next rising edge is stable
        dut = self.dut
        while True:
            await FallingEdge(dut.pclk)
            if not (dut.apb_psel.value == 1 and dut.apb_penable.value == 1 and dut.apb_pready.value == 1):
                continue
            if dut.apb_pwrite.value == 1 and dut.apb_pslverr.value == 0:
                self.rank.register_write(int(dut.apb_paddr.value), int(dut.apb_pwdata.value))

    def _start_register_watch(self):
        # Start from the first step, because the top-level environment calls step() from its own loop
        if not hasattr(self.dut, "apb_psel"):
            self._register_watch = False
            return
        import cocotb

        self._register_watch = cocotb.start_soon(self._watch_registers())

    def step(self):
        dut = self.dut
        rank = self.rank
        if self._register_watch is None:
            self._start_register_watch()
        self.cycle += 1
        cycle = self.cycle
        reset_n, cke, init_start, train_start = self._signals()

        odt = dut.dfi_odt.value
        if not odt.is_resolvable or int(odt):
            rank._error(4 * cycle, f"dfi_odt reads {odt}, it must stay low")

        cs_n = int(dut.dfi_cs_n.value)
        if cs_n != 0xF:
            act_n = int(dut.dfi_act_n.value)
            address = int(dut.dfi_address.value)
            bg = int(dut.dfi_bg.value)
            bank = int(dut.dfi_bank.value)
            for phase in range(4):
                if (cs_n >> phase) & 1:
                    continue
                command = decode(
                    (act_n >> phase) & 1,
                    (address >> (18 * phase)) & 0x3FFFF,
                    (bg >> (2 * phase)) & 3,
                    (bank >> (2 * phase)) & 3,
                )
                clock = 4 * cycle + phase
                self.command_count += 1
                if not (reset_n >> phase) & 1 or not (cke >> phase) & 1:
                    rank._error(clock, f"{command['cmd']} with DRAM reset asserted or CKE low")
                rank.command(clock, command)
                for listener in self.listeners:
                    listener(cycle, phase, command)

        wrdata_en = int(dut.dfi_wrdata_en.value)
        rddata_en = int(dut.dfi_rddata_en.value)
        cache = {}

        def get_wrdata(phase):
            if not cache:
                cache["data"] = int(dut.dfi_wrdata.value)
                cache["mask"] = int(dut.dfi_wrdata_mask.value)
            data = (cache["data"] >> (128 * phase)) & ((1 << 128) - 1)
            mask = (cache["mask"] >> (16 * phase)) & 0xFFFF
            return data, mask

        rddata, valid = rank.data_cycle(cycle, wrdata_en, rddata_en, get_wrdata)
        if valid or self._rddata_driven:
            dut.dfi_rddata.value = rddata[0] | rddata[1] << 128 | rddata[2] << 256 | rddata[3] << 384
            dut.dfi_rddata_valid.value = valid
            self._rddata_driven = bool(valid)

        init_complete, train_done = rank.handshake(init_start, train_start)
        if init_start and init_complete and not self._last.get("seen_complete"):
            self._event("init_complete")
        self._last["seen_complete"] = init_start and init_complete
        if train_start and train_done and not self._last.get("seen_train"):
            self._event("train_done")
        self._last["seen_train"] = train_start and train_done
        if init_complete != self._init_complete:
            dut.dfi_init_complete.value = init_complete
            self._init_complete = init_complete
        if train_done != self._train_done:
            dut.dfi_train_done.value = train_done
            self._train_done = train_done
