"""Every connection, burst types and random load"""

import random

import cocotb

from noc_common import LINE, MESH, Shadow, address, burst_type, pattern, print_latencies, run_random, setup, write_read


@cocotb.test()
async def test_every_connection(dut):
    """One write and one read on each of the 32 connections (figure: data and flit timing of every connection)"""
    env = await setup(dut)
    shadow = Shadow(env)
    rng = random.Random(11)
    for req in range(MESH.num_req):
        for ch in range(MESH.num_ch):
            await write_read(env, shadow, req, address(req, ch, 0x400), pattern(rng, LINE))
        env.log.info("requestor %d: a write and a read on every channel", req)
    await env.final_checks()
    flows_used = sum(1 for latencies in env.model.flow_latency if latencies)
    assert flows_used == 64, f"{flows_used} of 64 flows carried a flit"


def fixed_readback(addr, data, step, beats):
    """Bytes a FIXED burst reads back after a FIXED write of data at the same address.

    cocotbext-axi places the beats of a FIXED burst narrower than the bus in successive byte lanes of the one
    word, as for INCR, and reads them back from the same lanes, so a later beat overwrites an earlier one only
    where their lanes meet.
    """
    word = {}
    offset = addr % 16
    for beat in range(beats):
        for index in range(step):
            word[(offset + beat * step + index) % 16] = data[beat * step + index]
    return bytes(word[(offset + beat * step + index) % 16] for beat in range(beats) for index in range(step))


@cocotb.test()
async def test_burst_types_and_sizes(dut):
    """INCR, FIXED and WRAP bursts of every size and several lengths on one connection per requestor row"""
    env = await setup(dut)
    shadow = Shadow(env)
    rng = random.Random(12)
    master_req = {0: 1, 1: 6}
    cases = 0
    for kind in ("INCR", "FIXED", "WRAP"):
        for size in range(5):
            for beats in ((1, 2, 4, 8, 16) if kind == "WRAP" else (1, 3, 4, 5, 17)):
                if kind == "WRAP" and beats == 1:
                    continue
                req = master_req[cases % 2]
                ch = cases % 4
                step = 1 << size
                length = beats * step
                addr = address(req, ch, 0x800 + (cases % 16) * 0x100 + (step if kind == "WRAP" else 0))
                data = pattern(rng, length)
                burst = burst_type(kind)
                response = await env.axi[req].write(addr, data, burst=burst, size=size)
                assert response.resp == 0
                back = await env.axi[req].read(addr, length, burst=burst, size=size)
                assert back.resp == 0
                if kind == "FIXED":
                    assert bytes(back.data) == fixed_readback(addr, data, step, beats), (
                        f"FIXED size {size} beats {beats}: data differs")
                else:
                    assert bytes(back.data) == data, f"{kind} size {size} beats {beats}: data differs"
                cases += 1
    env.log.info("%d bursts written and read back", cases)
    await env.final_checks()


SCHEDULE_CASES = {"reset": "reset", "uneven": "schedule_uneven", "shortest": "schedule_shortest"}


@cocotb.test()
@cocotb.parametrize(schedule=("reset", "uneven", "shortest"))
async def test_all_connections_random(dut, schedule):
    """All 32 connections loaded by random traffic on the reset, uneven and shortest schedules (figure: worst
    latency of every flow against its bound)"""
    env = await setup(dut, SCHEDULE_CASES[schedule], max_cycles=200_000)
    shadow = Shadow(env)
    await run_random(env, shadow, 24, seed=13)
    print_latencies(env, f"random load on the {schedule} schedule")
    await env.final_checks()
    assert shadow.checked > 0
    idle_flows = [MESH.flow_name(flow) for flow, latencies in enumerate(env.model.flow_latency) if not latencies]
    assert not idle_flows, f"flows without a payload flit: {idle_flows}"
