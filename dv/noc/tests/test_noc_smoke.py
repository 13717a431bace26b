# NoC top-level smoke test

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, with_timeout
from cocotbext.axi import AxiBus, AxiMaster, AxiRam, AxiResp

CLK_PS = 2727
CLK_HIGH_PS = 1363
PCLK_PS = int(os.environ.get("NOC_PCLK_PS", "10006"))
WATCHDOG_CYCLES = int(os.environ.get("NOC_WATCHDOG_CYCLES", "20000"))

# register offsets and values
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_ERR = 0x00C
ID_VALUE = 0x4E4F4301
STATUS_RUNNING = 1 << 0
STATUS_IDLE = 1 << 1
CTRL_RUN = 1 << 0
CTRL_MON_EN = 1 << 1

# checker walk of the reset schedule, period 32 on 12 nodes
CHECK_CYCLES = 32 * 12 + 2

# The channel bits sit at 13:12 after reset. Bit 14 is set, so the
# controller address drops bits 13:12 and moves bit 14 down to bit 12.
REQ_ADDR = 0x4040
CTRL_ADDR = 0x1040
LINE_BYTES = 64
CTRL_ADDR_W = 33

# inputs of the wrapper's generate scopes that the testbench drives when
# no AXI model is attached
REQ_INPUTS = ("awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos",
              "awvalid", "wdata", "wstrb", "wlast", "wvalid", "bready", "arid", "araddr", "arlen",
              "arsize", "arburst", "arlock", "arcache", "arprot", "arqos", "arvalid", "rready")
MEM_INPUTS = ("awready", "wready", "bid", "bresp", "bvalid", "arready", "rid", "rdata", "rresp",
              "rlast", "rvalid")


async def watchdog(dut):
    await ClockCycles(dut.clk, WATCHDOG_CYCLES)
    raise AssertionError(f"watchdog: test still running after {WATCHDOG_CYCLES} core cycles")


async def apb_transfer(dut, addr, write, data=0, timeout_cycles=200):
    """One APB transfer, driven at falling pclk edges; returns data and PSLVERR.

    The transfer ends at the rising edge at which PREADY is high, and PSEL
    and PENABLE drop half a cycle later. Signals changed right at the
    rising edge would race the bridge checker's sample of that edge.
    """
    await FallingEdge(dut.pclk)
    dut.apb_paddr.value = addr
    dut.apb_pwrite.value = int(write)
    dut.apb_pwdata.value = data
    dut.apb_pstrb.value = 0xF if write else 0
    dut.apb_psel.value = 1
    await FallingEdge(dut.pclk)
    dut.apb_penable.value = 1
    for _ in range(timeout_cycles):
        await FallingEdge(dut.pclk)
        if int(dut.apb_pready.value):
            data = int(dut.apb_prdata.value)
            slverr = int(dut.apb_pslverr.value)
            await FallingEdge(dut.pclk)
            dut.apb_psel.value = 0
            dut.apb_penable.value = 0
            dut.apb_pwrite.value = 0
            return data, slverr
    raise AssertionError(f"APB transfer 0x{addr:03x}: no PREADY within {timeout_cycles} pclk cycles")


async def apb_read(dut, addr):
    return await apb_transfer(dut, addr, write=False)


async def apb_write(dut, addr, data):
    _, slverr = await apb_transfer(dut, addr, write=True, data=data)
    return slverr


async def start(dut):
    """Clocks, idle inputs on every unused port and both resets."""
    dut.rst_n.value = 0
    dut.presetn.value = 0
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0
    dut.apb_pprot.value = 0
    for index in range(1, len(dut.g_req)):
        for name in REQ_INPUTS:
            getattr(dut.g_req[index], f"axi_{name}").value = 0
    for index in range(1, len(dut.g_mem)):
        for name in MEM_INPUTS:
            getattr(dut.g_mem[index], f"axi_{name}").value = 0

    Clock(dut.clk, CLK_PS, unit="ps", period_high=CLK_HIGH_PS).start(start_high=False)
    Clock(dut.pclk, PCLK_PS, unit="ps").start(start_high=False)
    cocotb.start_soon(watchdog(dut))

    master = AxiMaster(AxiBus.from_prefix(dut.g_req[0], "axi"), dut.clk, dut.rst_n,
                       reset_active_level=False)
    ram = AxiRam(AxiBus.from_prefix(dut.g_mem[0], "axi"), dut.clk, dut.rst_n,
                 reset_active_level=False, size=2**CTRL_ADDR_W)

    await ClockCycles(dut.clk, 8)
    await ClockCycles(dut.pclk, 2)
    dut.assertions_on.value = 1
    await ClockCycles(dut.clk, 2)
    dut.rst_n.value = 1
    dut.presetn.value = 1
    await ClockCycles(dut.pclk, 8)
    return master, ram


@cocotb.test()
async def test_write_read_status(dut):
    """One write and one read of requestor 0 on channel 0, then ID and STATUS over APB."""
    master, ram = await start(dut)
    data = bytes(range(LINE_BYTES))

    dut._log.info("writing %d bytes at 0x%x from requestor 0", LINE_BYTES, REQ_ADDR)
    write = await with_timeout(master.write(REQ_ADDR, data), 20, "us")
    assert write.resp == AxiResp.OKAY, f"write response {write.resp}"
    stored = ram.read(CTRL_ADDR, LINE_BYTES)
    assert stored == data, f"controller 0 port 0 holds {stored.hex()} at 0x{CTRL_ADDR:x}"
    dut._log.info("write done, master port 0 holds the line at 0x%x", CTRL_ADDR)

    dut._log.info("reading %d bytes at 0x%x from requestor 0", LINE_BYTES, REQ_ADDR)
    read = await with_timeout(master.read(REQ_ADDR, LINE_BYTES), 20, "us")
    assert read.resp == AxiResp.OKAY, f"read response {read.resp}"
    assert read.data == data, f"read returned {read.data.hex()}"
    dut._log.info("read done, data matches")

    await ClockCycles(dut.clk, 64)
    ident, slverr = await apb_read(dut, REG_ID)
    assert not slverr, "ID read ended with PSLVERR"
    assert ident == ID_VALUE, f"ID 0x{ident:08x}, expected 0x{ID_VALUE:08x}"
    status, slverr = await apb_read(dut, REG_STATUS)
    assert not slverr, "STATUS read ended with PSLVERR"
    dut._log.info("ID 0x%08x, STATUS 0x%08x", ident, status)
    assert status == STATUS_RUNNING | STATUS_IDLE, (
        f"STATUS 0x{status:08x}, expected running and idle with the checker not busy")
    assert int(dut.irq.value) == 0, "irq raised by a write and a read"


@cocotb.test()
async def test_stop_start(dut):
    """Stop, restart through the checker, then one read of requestor 0 on channel 0."""
    master, ram = await start(dut)
    data = bytes(range(64, 64 + LINE_BYTES))
    ram.write(CTRL_ADDR, data)

    dut._log.info("stopping the NoC")
    assert not await apb_write(dut, REG_CTRL, CTRL_MON_EN), "stop ended with PSLVERR"
    status, _ = await apb_read(dut, REG_STATUS)
    assert status == STATUS_IDLE, f"STATUS 0x{status:08x} after the stop, expected idle only"

    dut._log.info("starting the NoC, checker walk of %d cycles", CHECK_CYCLES)
    assert not await apb_write(dut, REG_CTRL, CTRL_RUN | CTRL_MON_EN), "start ended with PSLVERR"
    await ClockCycles(dut.clk, CHECK_CYCLES + 8)
    status, _ = await apb_read(dut, REG_STATUS)
    err, _ = await apb_read(dut, REG_ERR)
    dut._log.info("STATUS 0x%08x, ERR 0x%08x after the walk", status, err)
    assert err == 0, f"ERR 0x{err:08x}, the checker refused the reset schedule"
    assert status == STATUS_RUNNING | STATUS_IDLE, f"STATUS 0x{status:08x} after the start"

    read = await with_timeout(master.read(REQ_ADDR, LINE_BYTES), 20, "us")
    assert read.resp == AxiResp.OKAY, f"read response {read.resp}"
    assert read.data == data, f"read returned {read.data.hex()}"
    dut._log.info("read after the restart done, data matches")

