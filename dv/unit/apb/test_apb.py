# APB bridge and register file tests

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from spec_regs import (BY_NAME, CTRL_DRAIN_REQ, CTRL_INIT_START, CTRL_MON_CLEAR, CTRL_MON_EN,
                       CTRL_TRAIN_EN, DFI, ERR_PART, ERR_RD_MISSING, ERR_RD_STRAY, ERR_REF_LATE,
                       ID_VALUE, MR_RESET, NUM_CLASS, NUM_REQ, REGS, STATUS_DRAINED, TIMING,
                       RegModel, Status, addr_of, part_reset)

PCLK_PS = int(os.environ.get("APB_PCLK_PS", "10006"))
CLK_PS = 2727
CLK_HIGH_PS = 1363
WATCHDOG_CYCLES = int(os.environ.get("APB_WATCHDOG_CYCLES", "400000"))
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# unmapped words inside and around the map
UNMAPPED = [0x028, 0x03C, 0x0A4, 0x0BC, 0x0D0, 0x0DC, 0x0FC, 0x120, 0x1FC, 0x280, 0x2FC, 0x3A0,
            0x400, 0xFFC]


class Bench:
    """Harness driver, completion monitor and spec model."""

    def __init__(self, dut):
        self.dut = dut
        self.status = Status()
        self.model = RegModel(self.status)
        self.rng = random.Random(SEED)
        self.completions = []
        self.core_requests = []
        self.pulses = {"init_start": 0, "mon_clear": 0, "reseq_start": 0, "reseq_mrs": 0}
        self.master = None

    async def start(self):
        dut = self.dut

        dut.presetn.value = 0
        dut.rst_n.value = 0
        self.drive_status()
        for name in ("rdp_regs_rd_missing", "rdp_regs_rd_stray", "mon_regs_ref_late"):
            getattr(dut, name).value = 0
        dut.mon_regs_viol_set.value = 0
        self.idle_apb()
        Clock(dut.pclk, PCLK_PS, unit="ps").start(start_high=False)
        Clock(dut.clk, CLK_PS, unit="ps", period_high=CLK_HIGH_PS).start(start_high=False)
        cocotb.start_soon(self.watchdog())
        cocotb.start_soon(self.apb_monitor())
        cocotb.start_soon(self.core_monitor())
        await ClockCycles(dut.pclk, 4)
        await ClockCycles(dut.clk, 4)
        dut.assertions_on.value = 1
        await ClockCycles(dut.pclk, 2)
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await ClockCycles(dut.pclk, 6)
        self.new_master()

    def new_master(self):
        self.master = ApbMaster(ApbBus.from_prefix(self.dut, "apb"), self.dut.pclk,
                                seednum=SEED)

    def stop_master(self):
        if self.master is not None:
            self.master._run_coroutine_obj.cancel()
            self.master = None
        self.idle_apb()

    def idle_apb(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0
        dut.apb_pprot.value = 0

    async def watchdog(self):
        await ClockCycles(self.dut.clk, WATCHDOG_CYCLES)
        raise AssertionError(f"watchdog: test ran past {WATCHDOG_CYCLES} core cycles")

    async def apb_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.pclk)
            if dut.apb_psel.value and dut.apb_penable.value and dut.apb_pready.value:
                self.completions.append((int(dut.apb_pwrite.value), int(dut.apb_paddr.value),
                                         int(dut.apb_prdata.value), int(dut.apb_pslverr.value)))

    async def core_monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.bridge_regs_req_valid.value:
                self.core_requests.append((int(dut.bridge_regs_req_write.value),
                                           int(dut.bridge_regs_req_addr.value),
                                           int(dut.bridge_regs_req_wdata.value)))
            for name in self.pulses:
                if getattr(dut, f"regs_sched_{name}" if "reseq" in name or "init" in name
                           else f"regs_{name}").value:
                    self.pulses[name] += 1

    def drive_status(self):
        dut = self.dut
        s = self.status
        dut.sched_regs_init_done.value = int(s.init_done)
        dut.sched_regs_init_busy.value = int(s.init_busy)
        dut.sched_regs_reseq_busy.value = int(s.reseq_busy)
        dut.sched_regs_ref_pending.value = int(s.ref_pending)
        dut.sched_regs_idle.value = int(s.sched_idle)
        dut.port_regs_idle.value = s.port_idle
        dut.wdp_regs_idle.value = int(s.wdp_idle)
        dut.rdp_regs_idle.value = int(s.rdp_idle)
        maxlat = 0
        for req in range(NUM_REQ):
            for cls in range(NUM_CLASS):
                maxlat |= s.maxlat[req][cls] << (16 * (req * NUM_CLASS + cls))
        dut.mon_regs_maxlat.value = maxlat
        viol_cnt = 0
        for req in range(NUM_REQ):
            viol_cnt |= s.viol_cnt[req] << (16 * req)
        dut.mon_regs_viol_cnt.value = viol_cnt
        dut.mon_regs_ref_max.value = s.ref_max

    async def set_status(self, **changes):
        for key, value in changes.items():
            setattr(self.status, key, value)
        await FallingEdge(self.dut.clk)
        self.drive_status()
        await ClockCycles(self.dut.clk, 2)

    async def read(self, addr, expect=None, err=None):
        """Read through ApbMaster and check data and PSLVERR against the model."""
        model_data, model_err = self.model.read(addr)
        if expect is None:
            expect = model_data
        if err is None:
            err = model_err
        count = len(self.completions)
        await self.master.read(addr, error_expected=err)
        assert len(self.completions) == count + 1, "read completed without a monitor record"
        write, done_addr, data, slverr = self.completions[-1]
        assert (write, done_addr) == (0, addr)
        assert slverr == int(err), f"read 0x{addr:03x}: PSLVERR {slverr}, expected {int(err)}"
        assert data == expect, f"read 0x{addr:03x}: 0x{data:08x}, expected 0x{expect:08x}"
        return data

    async def write(self, addr, data, strb=0xF, err=None):
        """Write through ApbMaster and check PSLVERR against the model."""
        model_err, effects = self.model.write(addr, data, strb)
        if err is not None:
            assert err == model_err, f"test expects err {err}, model predicts {model_err}"
        count = len(self.completions)
        await self.master.write(addr, data, strb=strb, error_expected=model_err)
        assert len(self.completions) == count + 1, "write completed without a monitor record"
        write, done_addr, _, slverr = self.completions[-1]
        assert (write, done_addr) == (1, addr)
        assert slverr == int(model_err), (
            f"write 0x{addr:03x} <= 0x{data:08x}: PSLVERR {slverr}, expected {int(model_err)}")
        return effects

    async def raw_transfer(self, write, addr, data=0, strb=0xF, trace=None):
        """Drive one transfer pin by pin and return (rdata, pslverr, access cycles)."""
        dut = self.dut
        await RisingEdge(dut.pclk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strb if write else 0
        await RisingEdge(dut.pclk)
        dut.apb_penable.value = 1
        cycles = 0
        while True:
            await FallingEdge(dut.pclk)
            cycles += 1
            if trace is not None:
                trace.append(int(dut.apb_pready.value))
            if dut.apb_pready.value:
                result = (int(dut.apb_prdata.value), int(dut.apb_pslverr.value), cycles)
                await RisingEdge(dut.pclk)
                self.idle_apb()
                return result

    async def pulse(self, signal, value=1):
        await FallingEdge(self.dut.clk)
        signal.value = value
        await FallingEdge(self.dut.clk)
        signal.value = 0
        await ClockCycles(self.dut.clk, 2)

    async def settle(self, pclk_cycles=12):
        await ClockCycles(self.dut.pclk, pclk_cycles)
        await ClockCycles(self.dut.clk, 8)


async def make_bench(dut):
    bench = Bench(dut)
    await bench.start()
    dut._log.info("bench up: pclk %d ps, clk %d ps, seed %d", PCLK_PS, CLK_PS, SEED)
    return bench


def legal_value(reg, rng):
    """A random value inside the fields and at or above the minimum."""
    return rng.randint(reg.minimum, reg.mask)


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value after reset."""
    bench = await make_bench(dut)
    for addr in sorted(REGS):
        await bench.read(addr, expect=REGS[addr].reset, err=False)
    dut._log.info("read %d registers at their reset values", len(REGS))

    # configuration outputs carry the same reset values
    assert int(dut.cfg_ref_limit.value) == 0xFFFF
    assert int(dut.cfg_mon_en.value) == 1
    assert int(dut.cfg_train_en.value) == 1
    assert int(dut.regs_port_drain.value) == 0
    assert int(dut.regs_port_open.value) == 0
    assert int(dut.irq.value) == 0
    part = int(dut.cfg_part.value)
    for req in range(NUM_REQ):
        assert (part >> (16 * req)) & 0xFFFF == part_reset(req)
    mr = int(dut.cfg_mr.value)
    for index, reset in enumerate(MR_RESET):
        assert (mr >> (14 * index)) & 0x3FFF == reset


@cocotb.test()
async def test_access_types(dut):
    """RW registers store, RO ignore writes, W1C clear, W1P read zero."""
    bench = await make_bench(dut)
    rng = bench.rng

    # write every RW register before the first initialization, then read back
    written = {}
    for addr, reg in sorted(REGS.items()):
        if reg.access != "RW" or reg.name in ("CTRL",) or reg.name.startswith("PART"):
            continue
        value = legal_value(reg, rng)
        await bench.write(addr, value, err=False)
        written[addr] = value
    for addr, value in written.items():
        await bench.read(addr, expect=value, err=False)
    dut._log.info("wrote and read back %d RW registers", len(written))

    # timing fields reach the configuration output
    timing_bits = sum(bits for _, bits, _, _ in TIMING)
    packed = int(dut.cfg_timing.value)
    position = timing_bits
    for index, (name, bits, _, _) in enumerate(TIMING):
        position -= bits
        field_value = (packed >> position) & ((1 << bits) - 1)
        assert field_value == written[0x040 + 4 * index], f"cfg_timing.{name} mismatch"
    dfi_packed = int(dut.cfg_dfi_timing.value)
    position = sum(bits for _, bits, _, _ in DFI)
    for index, (name, bits, _, _) in enumerate(DFI):
        position -= bits
        assert (dfi_packed >> position) & ((1 << bits) - 1) == written[0x0C0 + 4 * index], name
    bound = int(dut.cfg_bound.value)
    for req in range(NUM_REQ):
        for cls in range(NUM_CLASS):
            shift = 16 * (req * NUM_CLASS + cls)
            assert (bound >> shift) & 0xFFFF == written[0x200 + 16 * req + 4 * cls]

    # CTRL keeps its RW bits, W1P bits read zero
    await bench.write(addr_of("CTRL"), CTRL_MON_CLEAR | CTRL_DRAIN_REQ, err=False)
    await bench.read(addr_of("CTRL"), expect=CTRL_DRAIN_REQ)
    assert int(dut.cfg_mon_en.value) == 0 and int(dut.cfg_train_en.value) == 0
    await bench.write(addr_of("CTRL"), CTRL_MON_EN | CTRL_TRAIN_EN, err=False)
    await bench.read(addr_of("CTRL"), expect=CTRL_MON_EN | CTRL_TRAIN_EN)
    assert bench.pulses["mon_clear"] == 1

    # read-only registers refuse writes and keep their value
    for addr, reg in sorted(REGS.items()):
        if reg.access == "RO":
            await bench.write(addr, 0, err=True)
            await bench.read(addr, err=False)

    # W1C clears only the bits written with one
    await bench.pulse(dut.rdp_regs_rd_missing)
    await bench.pulse(dut.rdp_regs_rd_stray)
    bench.model.values[addr_of("ERR")] |= ERR_RD_MISSING | ERR_RD_STRAY
    await bench.read(addr_of("ERR"), expect=ERR_RD_MISSING | ERR_RD_STRAY)
    await bench.write(addr_of("ERR"), ERR_RD_STRAY, err=False)
    await bench.read(addr_of("ERR"), expect=ERR_RD_MISSING)
    await bench.write(addr_of("ERR"), 0, err=False)
    await bench.read(addr_of("ERR"), expect=ERR_RD_MISSING)
    await bench.write(addr_of("ERR"), 0xF, err=False)
    await bench.read(addr_of("ERR"), expect=0)


@cocotb.test()
async def test_pslverr_cases(dut):
    """Every PSLVERR rule, each write leaving the register unchanged."""
    bench = await make_bench(dut)

    for addr in UNMAPPED:
        await bench.read(addr, expect=0, err=True)
        await bench.write(addr, 0, err=True)
    dut._log.info("unmapped words answered with PSLVERR")

    # address bits 1:0 are ignored
    await bench.read(addr_of("ID") | 0x3, expect=ID_VALUE, err=False)

    # partial strobes
    for strb in (0x0, 0x1, 0x7, 0xE):
        await bench.write(addr_of("BOUND[0][0]"), 0x1234, strb=strb, err=True)
    await bench.read(addr_of("BOUND[0][0]"), expect=0xFFFF)

    # bits outside the fields and values under the minimum
    for addr, reg in sorted(REGS.items()):
        if reg.access == "RO":
            continue
        await bench.write(addr, reg.mask + 1, err=True)
        if reg.minimum:
            await bench.write(addr, reg.minimum - 1, err=True)
            await bench.write(addr, reg.minimum, err=False)
        await bench.read(addr)
    dut._log.info("field and minimum checks done")

    # drain-only registers after initialization without a drain
    await bench.set_status(init_done=True)
    for name in ("TIMING[CL]", "TIMING[tRFC]", "TPHY_RDLAT", "MR[0]", "PART[3]"):
        await bench.write(addr_of(name), 1, err=True)
        await bench.read(addr_of(name))
    await bench.write(addr_of("CTRL"), CTRL_INIT_START, err=True)
    assert bench.pulses["init_start"] == 0

    # partition count and overlap while drained
    await bench.write(addr_of("CTRL"), CTRL_DRAIN_REQ, err=False)
    await bench.read(addr_of("STATUS"), expect=STATUS_DRAINED | 1)
    await bench.write(addr_of("PART[0]"), 0x0007, err=True)
    await bench.read(addr_of("ERR"), expect=ERR_PART)
    await bench.read(addr_of("PART[0]"), expect=part_reset(0))
    await bench.write(addr_of("ERR"), ERR_PART, err=False)
    await bench.write(addr_of("PART[0]"), part_reset(0) | part_reset(1), err=True)
    await bench.read(addr_of("ERR"), expect=ERR_PART)
    await bench.write(addr_of("ERR"), ERR_PART, err=False)

    # legal partition changes: give requestor 1's banks to requestor 0
    await bench.write(addr_of("PART[1]"), 0, err=False)
    await bench.write(addr_of("PART[0]"), part_reset(0) | part_reset(1), err=False)
    await bench.read(addr_of("PART[0]"), expect=part_reset(0) | part_reset(1))
    await bench.read(addr_of("ERR"), expect=0)

    # the drain-only writes are refused again while a refresh is pending
    await bench.set_status(ref_pending=True)
    await bench.write(addr_of("TIMING[tRP]"), 30, err=True)
    await bench.set_status(ref_pending=False)
    await bench.write(addr_of("TIMING[tRP]"), 30, err=False)


@cocotb.test()
async def test_drain_and_reseq(dut):
    """STATUS.DRAINED follows every idle input, drain release starts the resequence."""
    bench = await make_bench(dut)
    await bench.set_status(init_done=True)
    assert int(dut.regs_port_open.value) == 1

    await bench.write(addr_of("CTRL"), CTRL_DRAIN_REQ | CTRL_MON_EN | CTRL_TRAIN_EN)
    assert int(dut.regs_port_drain.value) == 1
    await bench.read(addr_of("STATUS"))

    # each busy input alone holds DRAINED low
    for change in ({"sched_idle": False}, {"port_idle": 0x7F}, {"port_idle": 0xFE},
                   {"wdp_idle": False}, {"rdp_idle": False}, {"ref_pending": True},
                   {"reseq_busy": True}):
        await bench.set_status(**change)
        value = await bench.read(addr_of("STATUS"))
        assert not value & STATUS_DRAINED, f"DRAINED set with {change}"
        await bench.set_status(sched_idle=True, port_idle=0xFF, wdp_idle=True, rdp_idle=True,
                               ref_pending=False, reseq_busy=False)
        value = await bench.read(addr_of("STATUS"))
        assert value & STATUS_DRAINED
    dut._log.info("DRAINED checked against each idle input")

    # release without any reconfiguration starts nothing
    await bench.write(addr_of("CTRL"), CTRL_MON_EN | CTRL_TRAIN_EN)
    await bench.settle()
    assert bench.pulses["reseq_start"] == 0

    # a bound write is no reconfiguration
    await bench.write(addr_of("CTRL"), CTRL_DRAIN_REQ | CTRL_MON_EN | CTRL_TRAIN_EN)
    await bench.write(addr_of("BOUND[2][1]"), 100)
    await bench.write(addr_of("CTRL"), CTRL_MON_EN | CTRL_TRAIN_EN)
    await bench.settle()
    assert bench.pulses["reseq_start"] == 0

    # partition write: resequence without MRS
    await bench.write(addr_of("CTRL"), CTRL_DRAIN_REQ | CTRL_MON_EN | CTRL_TRAIN_EN)
    await bench.write(addr_of("PART[7]"), 0)
    await bench.write(addr_of("CTRL"), CTRL_MON_EN | CTRL_TRAIN_EN)
    await bench.settle()
    assert bench.pulses["reseq_start"] == 1 and bench.pulses["reseq_mrs"] == 0

    # CL and mode register writes: resequence with MRS, exactly once
    for name in ("TIMING[CL]", "TIMING[CWL]", "MR[2]"):
        await bench.write(addr_of("CTRL"), CTRL_DRAIN_REQ | CTRL_MON_EN | CTRL_TRAIN_EN)
        await bench.write(addr_of(name), 5)
        await bench.write(addr_of("CTRL"), CTRL_MON_EN | CTRL_TRAIN_EN)
        await bench.settle()
        await bench.write(addr_of("CTRL"), CTRL_DRAIN_REQ | CTRL_MON_EN | CTRL_TRAIN_EN)
        await bench.write(addr_of("CTRL"), CTRL_MON_EN | CTRL_TRAIN_EN)
        await bench.settle()
    assert bench.pulses["reseq_start"] == 4 and bench.pulses["reseq_mrs"] == 3

    # ports stay shut while the scheduler reports the resequence
    await bench.set_status(reseq_busy=True)
    assert int(dut.regs_port_open.value) == 0
    await bench.set_status(reseq_busy=False)
    assert int(dut.regs_port_open.value) == 1


@cocotb.test()
async def test_init_start(dut):
    """INIT_START pulses once when legal and ends with PSLVERR otherwise."""
    bench = await make_bench(dut)
    await bench.write(addr_of("CTRL"), CTRL_INIT_START | CTRL_MON_EN | CTRL_TRAIN_EN, err=False)
    await bench.settle()
    assert bench.pulses["init_start"] == 1
    await bench.read(addr_of("CTRL"), expect=CTRL_MON_EN | CTRL_TRAIN_EN)

    # refused while initialization runs, and after it without a drain
    await bench.set_status(init_busy=True)
    await bench.write(addr_of("CTRL"), CTRL_INIT_START, err=True)
    await bench.read(addr_of("CTRL"), expect=CTRL_MON_EN | CTRL_TRAIN_EN)
    await bench.set_status(init_busy=False, init_done=True)
    await bench.write(addr_of("CTRL"), CTRL_INIT_START | CTRL_DRAIN_REQ, err=True)
    await bench.read(addr_of("CTRL"), expect=CTRL_MON_EN | CTRL_TRAIN_EN)
    await bench.settle()
    assert bench.pulses["init_start"] == 1

    # accepted while drained
    await bench.write(addr_of("CTRL"), CTRL_DRAIN_REQ, err=False)
    await bench.write(addr_of("CTRL"), CTRL_INIT_START | CTRL_DRAIN_REQ, err=False)
    await bench.settle()
    assert bench.pulses["init_start"] == 2

    # refused while drain is requested but traffic is still running
    await bench.set_status(port_idle=0xEF)
    await bench.write(addr_of("CTRL"), CTRL_INIT_START | CTRL_DRAIN_REQ, err=True)
    await bench.settle()
    assert bench.pulses["init_start"] == 2


@cocotb.test()
async def test_interrupt(dut):
    """Sticky error and violation bits raise irq through their enables."""
    bench = await make_bench(dut)
    err_sources = [(dut.rdp_regs_rd_missing, ERR_RD_MISSING),
                   (dut.rdp_regs_rd_stray, ERR_RD_STRAY),
                   (dut.mon_regs_ref_late, ERR_REF_LATE)]
    for signal, bit in err_sources:
        await bench.pulse(signal)
        bench.model.values[addr_of("ERR")] |= bit
        await bench.read(addr_of("ERR"), expect=bit)
        assert int(dut.irq.value) == 1
        await bench.read(addr_of("IRQ_STATUS"), expect=1)

        # masking the bit drops irq, the bit stays
        await bench.write(addr_of("ERR_IRQ_EN"), 0xF & ~bit)
        await bench.settle(2)
        assert int(dut.irq.value) == 0
        await bench.read(addr_of("IRQ_STATUS"), expect=0)
        await bench.read(addr_of("ERR"), expect=bit)
        await bench.write(addr_of("ERR_IRQ_EN"), 0xF)
        await bench.write(addr_of("ERR"), bit)
        await bench.settle(2)
        assert int(dut.irq.value) == 0
    dut._log.info("ERR sources checked")

    for req in range(NUM_REQ):
        await bench.pulse(dut.mon_regs_viol_set, 1 << req)
        bench.model.values[addr_of("VIOL")] |= 1 << req
    await bench.read(addr_of("VIOL"), expect=0xFF)
    assert int(dut.irq.value) == 1
    await bench.write(addr_of("VIOL_IRQ_EN"), 0x01)
    await bench.write(addr_of("VIOL"), 0x01)
    await bench.settle(2)
    assert int(dut.irq.value) == 0
    await bench.read(addr_of("VIOL"), expect=0xFE)
    await bench.write(addr_of("VIOL"), 0xFE)
    await bench.read(addr_of("VIOL"), expect=0)

    # a set in the same cycle as its clear wins
    async def set_during_clear():
        while True:
            await FallingEdge(dut.clk)
            if (dut.bridge_regs_req_valid.value
                    and int(dut.bridge_regs_req_addr.value) == addr_of("VIOL")):
                dut.mon_regs_viol_set.value = 0x04
                await FallingEdge(dut.clk)
                dut.mon_regs_viol_set.value = 0
                return

    await bench.pulse(dut.mon_regs_viol_set, 0x04)
    bench.model.values[addr_of("VIOL")] |= 0x04
    helper = cocotb.start_soon(set_during_clear())
    await bench.write(addr_of("VIOL"), 0x04)
    await helper
    bench.model.values[addr_of("VIOL")] |= 0x04
    await bench.read(addr_of("VIOL"), expect=0x04)


@cocotb.test()
async def test_monitor_readback(dut):
    """MAXLAT, VIOL_CNT and REF_MAX show the monitor, MON_CLEAR pulses."""
    bench = await make_bench(dut)
    rng = bench.rng
    maxlat = [[rng.randint(0, 0xFFFF) for _ in range(NUM_CLASS)] for _ in range(NUM_REQ)]
    viol_cnt = [rng.randint(0, 0xFFFF) for _ in range(NUM_REQ)]
    await bench.set_status(maxlat=maxlat, viol_cnt=viol_cnt, ref_max=0xBEEF)
    for req in range(NUM_REQ):
        for cls in range(NUM_CLASS):
            await bench.read(addr_of(f"MAXLAT[{req}][{cls}]"), expect=maxlat[req][cls])
        await bench.read(addr_of(f"VIOL_CNT[{req}]"), expect=viol_cnt[req])
    await bench.read(addr_of("REF_MAX"), expect=0xBEEF)
    await bench.write(addr_of("CTRL"), CTRL_MON_CLEAR | CTRL_MON_EN | CTRL_TRAIN_EN)
    await bench.settle()
    assert bench.pulses["mon_clear"] == 1


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads and writes over the whole map against the spec model."""
    bench = await make_bench(dut)
    rng = bench.rng
    addrs = sorted(REGS) + UNMAPPED
    phases = [dict(init_done=False), dict(init_done=True), dict(init_done=True, ref_pending=True),
              dict(init_done=True, ref_pending=False)]
    count = 0
    for phase in phases:
        await bench.set_status(**phase)
        for _ in range(120):
            addr = rng.choice(addrs)
            reg = REGS.get(addr)
            if rng.random() < 0.5:
                await bench.read(addr)
            else:
                choice = rng.random()
                if reg is None or choice < 0.15:
                    data = rng.getrandbits(32)
                elif reg.name == "CTRL":
                    data = rng.choice([CTRL_DRAIN_REQ, CTRL_MON_EN | CTRL_TRAIN_EN,
                                       CTRL_DRAIN_REQ | CTRL_MON_EN, CTRL_INIT_START,
                                       CTRL_INIT_START | CTRL_DRAIN_REQ])
                elif reg.name.startswith("PART"):
                    data = rng.choice([0, 1 << rng.randrange(16), 0x0003, 0x000F, 0x00FF,
                                       rng.getrandbits(16)])
                else:
                    data = legal_value(reg, rng) if reg.mask else 0
                strb = 0xF if rng.random() < 0.9 else rng.randrange(15)
                await bench.write(addr, data, strb=strb)
            count += 1
        dut._log.info("random phase %s: %d transfers so far", phase, count)
    assert count == 480


async def check_core_reset(bench, delay_cycles, target, value):
    """Reset the core during a write and check the outcome."""
    dut = bench.dut
    task = cocotb.start_soon(bench.raw_transfer(True, target, value))
    await ClockCycles(dut.clk, delay_cycles)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    rdata, slverr, _ = await task
    await bench.settle()
    bench.model.reset()
    rdata_check, err_check, _ = await bench.raw_transfer(False, target)
    assert not err_check, "register unreadable after the core reset"
    if slverr:
        assert rdata == 0
        assert rdata_check == 0xFFFF, (
            f"delay {delay_cycles}: write ended with PSLVERR but was performed")
    else:
        assert rdata_check in (0xFFFF, value), "half write after a core reset"
    return slverr, rdata_check


@cocotb.test()
async def test_core_reset(dut):
    """Core reset alone: PSLVERR during reset, mid-transfer outcome, first access after."""
    bench = await make_bench(dut)
    bench.stop_master()
    target = addr_of("BOUND[3][1]")

    # transfers during a core reset end at once with PSLVERR and write nothing
    dut.rst_n.value = 0
    await ClockCycles(dut.pclk, 8)
    for write, addr in ((False, addr_of("ID")), (True, target), (False, target)):
        rdata, slverr, cycles = await bench.raw_transfer(write, addr, 0x1234)
        assert slverr == 1 and rdata == 0
        assert cycles <= 4, f"transfer during core reset took {cycles} access cycles"
    dut._log.info("transfers during core reset end with PSLVERR")

    # access in the first cycle after the core reset ends
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    rdata, slverr, _ = await bench.raw_transfer(True, target, 0x0042)
    await bench.settle()
    rdata_check, err_check, _ = await bench.raw_transfer(False, target)
    assert not err_check
    assert rdata_check == (0xFFFF if slverr else 0x0042)
    dut._log.info("first access after core reset: PSLVERR %d", slverr)

    # a core reset in mid transfer, swept over the transfer
    outcomes = []
    for delay in range(1, 41, 2):
        outcomes.append(await check_core_reset(bench, delay, target, 0x0100 + delay))
    dut._log.info("core reset sweep outcomes (pslverr, value): %s", outcomes)
    assert any(slverr for slverr, _ in outcomes), "no reset in the sweep hit a transfer"

    # every register is back at its reset value
    bench.new_master()
    for name in ("CTRL", "REF_LIMIT", "TIMING[CL]", "PART[5]", "MR[0]"):
        await bench.read(addr_of(name), expect=BY_NAME[name].reset, err=False)


@cocotb.test()
async def test_apb_reset(dut):
    """APB reset alone: a write in flight is performed once or not at all."""
    bench = await make_bench(dut)
    bench.stop_master()
    target = addr_of("BOUND[6][2]")
    current = 0xFFFF
    performed = 0
    offsets = [1, PCLK_PS // 3, PCLK_PS // 2, PCLK_PS - 1]
    for step in range(0, 18):
        for offset in offsets:
            value = (step * len(offsets) + offsets.index(offset)) & 0xFFFF
            first_request = len(bench.core_requests)
            task = cocotb.start_soon(bench.raw_transfer(True, target, value))
            await ClockCycles(dut.pclk, step + 1)
            await Timer(offset, unit="ps")
            dut.presetn.value = 0
            task.cancel()
            bench.idle_apb()
            await ClockCycles(dut.pclk, 3)
            dut.presetn.value = 1

            # read in the first cycle after release, behind any write in flight
            rdata, slverr, _ = await bench.raw_transfer(False, target)
            await bench.settle(4)
            requests = bench.core_requests[first_request:]
            writes = [index for index, request in enumerate(requests) if request[0]]
            reads = [index for index, request in enumerate(requests) if not request[0]]
            assert len(writes) <= 1, f"step {step}: {len(writes)} writes crossed"
            assert len(reads) == 1, f"step {step}: {len(reads)} reads crossed"
            if writes:
                assert requests[writes[0]] == (1, target, value), f"step {step}: {requests}"
                assert writes[0] < reads[0]
                current = value
                performed += 1
            assert not slverr and rdata == current, (
                f"step {step} offset {offset}: read 0x{rdata:04x}, expected 0x{current:04x}")
            bench.core_requests.clear()
    total = 18 * len(offsets)
    dut._log.info("APB reset sweep: %d of %d writes performed", performed, total)
    assert 0 < performed < total, "sweep did not cover both outcomes"


async def pulse_apb_reset(dut, cycles):
    await FallingEdge(dut.pclk)
    dut.presetn.value = 0
    await ClockCycles(dut.pclk, cycles)
    await FallingEdge(dut.pclk)
    dut.presetn.value = 1


@cocotb.test()
async def test_first_access_after_apb_reset(dut):
    """A transfer set up in the first cycle after presetn waits, then completes."""
    bench = await make_bench(dut)
    bench.stop_master()
    await pulse_apb_reset(dut, 3)
    trace = []
    rdata, slverr, cycles = await bench.raw_transfer(False, addr_of("ID"), trace=trace)
    assert not slverr and rdata == ID_VALUE
    assert trace[0] == 0, "pready high in the second cycle after presetn release"
    dut._log.info("first read after APB reset took %d access cycles", cycles)

    # pready is low through the first two cycles after release
    await pulse_apb_reset(dut, 2)
    seen = []
    for _ in range(2):
        await FallingEdge(dut.pclk)
        seen.append(int(dut.apb_pready.value))
    assert seen == [0, 0]
    rdata, slverr, _ = await bench.raw_transfer(True, addr_of("REF_LIMIT"), 0x1234)
    assert not slverr
    rdata, slverr, _ = await bench.raw_transfer(False, addr_of("REF_LIMIT"))
    assert not slverr and rdata == 0x1234
