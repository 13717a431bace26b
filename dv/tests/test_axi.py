"""Single-port accesses, burst types and error responses"""

import random

import cocotb
from cocotbext.axi import AxiBurstType, AxiLockType, AxiResp

from env.address import owned_banks
from tb_common import line_addr, pattern, setup


@cocotb.test()
async def test_single_port_reads_and_writes(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    rng = random.Random(1)
    for port in range(8):
        env.log.info("port %d: write, read back and read an unwritten line", port)
        for bank_index in range(len(owned_banks(env.part[port]))):
            addr = line_addr(env, port, bank_index, row=3, col=5)
            data = pattern(rng, 128)
            response = await env.axi[port].write(addr, data)
            assert response.resp == AxiResp.OKAY
            response = await env.axi[port].read(addr, 128)
            assert response.resp == AxiResp.OKAY
            assert response.data == data, f"port {port} read back differs"
        await env.axi[port].read(line_addr(env, port, 0, row=9, col=0), 64)
    await env.final_checks()


@cocotb.test()
async def test_burst_types(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    rng = random.Random(2)
    port = 2
    master = env.axi[port]
    base = line_addr(env, port, 1, row=40, col=0)

    env.log.info("INCR bursts of 1 to 20 beats at every 16-byte offset")
    for length in (1, 2, 3, 4, 5, 8, 16, 20):
        offset = rng.randrange(4) * 16
        await master.write(base + 0x400 + offset, pattern(rng, 16 * length))
        await master.read(base + 0x400 + offset, 16 * length)

    env.log.info("unaligned INCR starts")
    for start in (1, 7, 15, 33, 63):
        await master.write(base + 0x800 + start, pattern(rng, 100))
        await master.read(base + 0x800 + start - 1, 120)

    env.log.info("narrow INCR bursts, sizes 1 to 8 bytes")
    for size in range(4):
        await master.write(base + 0xC00 + 3 * (1 << size), pattern(rng, 40), size=size)
        await master.read(base + 0xC00, 96, size=size)

    env.log.info("WRAP bursts of 2, 4, 8 and 16 beats, full and narrow")
    for length in (2, 4, 8, 16):
        for size in (4, 2):
            total = length << size
            window = base + 0x1000
            start = window + (rng.randrange(1, length) << size)
            await master.write(start, pattern(rng, total), burst=AxiBurstType.WRAP, size=size)
            await master.read(start, total, burst=AxiBurstType.WRAP, size=size)

    env.log.info("4 KB bursts of 256 beats")
    page = base + 0x1000 * 2
    await master.write(page - page % 4096, pattern(rng, 4096))
    await master.read(page - page % 4096, 4096)
    await env.final_checks()


@cocotb.test()
async def test_error_responses(dut):
    env = await setup(dut, "ddr4_2933_jedec")
    rng = random.Random(3)
    port = 5
    master = env.axi[port]
    capacity = len(owned_banks(env.part[port])) * (512 << 20)
    inside = line_addr(env, port, 0, row=2, col=4)
    await master.write(inside, pattern(rng, 64))

    env.log.info("FIXED bursts end SLVERR and touch no DRAM")
    writes = env.rank.stats["writes"]
    response = await master.write(inside, pattern(rng, 64), burst=AxiBurstType.FIXED)
    assert response.resp == AxiResp.SLVERR
    response = await master.read(inside, 64, burst=AxiBurstType.FIXED)
    assert response.resp == AxiResp.SLVERR
    assert env.rank.stats["writes"] == writes

    env.log.info("addresses beyond the capacity end DECERR")
    for addr in (capacity, capacity + 0x1240, (1 << 33) - 64):
        response = await master.write(addr, pattern(rng, 64))
        assert response.resp == AxiResp.DECERR, f"write at 0x{addr:x} answered {response.resp}"
        response = await master.read(addr, 64)
        assert response.resp == AxiResp.DECERR
        assert response.data == bytes(64)
    assert env.rank.stats["writes"] == writes

    env.log.info("exclusive accesses are normal accesses, OKAY")
    data = pattern(rng, 64)
    response = await master.write(inside, data, lock=AxiLockType.EXCLUSIVE)
    assert response.resp == AxiResp.OKAY
    response = await master.read(inside, 64, lock=AxiLockType.EXCLUSIVE)
    assert response.resp == AxiResp.OKAY and response.data == data

    env.log.info("errors mixed with good accesses keep order")
    tasks = [cocotb.start_soon(master.read(addr, 64)) for addr in (inside, capacity, inside + 64, capacity + 64, inside)]
    for task in tasks:
        await task
    await env.final_checks()
