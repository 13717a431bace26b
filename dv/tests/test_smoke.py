"""Bring-up and two-port traffic"""

import random

import cocotb

from tb_common import LINE, line_addr, pattern, run_traffic, setup

PORTS = (0, 5)


@cocotb.test()
async def test_bringup_two_ports(dut):
    """Short bring-up, then reads and writes on two ports; make netlist runs it on the synthesized netlist too."""
    env = await setup(dut, "ddr4_2933_jedec")
    rng = random.Random(61)

    # write lines on both ports and read each back
    for port in PORTS:
        lines = [(line_addr(env, port, index % 2, row=10 + index, col=3 * index), pattern(rng, LINE)) for index in range(4)]
        for addr, data in lines:
            response = await env.axi[port].write(addr, data)
            assert response.resp == 0, f"port {port}: bresp {response.resp} at 0x{addr:x}"
        for addr, data in lines:
            response = await env.axi[port].read(addr, LINE)
            assert response.resp == 0, f"port {port}: rresp {response.resp} at 0x{addr:x}"
            assert bytes(response.data) == data, f"port {port}: line 0x{addr:x} reads back other data"
        env.log.info("port %d: %d lines written and read back", port, len(lines))

    await run_traffic(env, PORTS, 16, seed=62, limit_cycles=20_000, hit_rate=0.5, write_rate=0.5)
    for port in PORTS:
        counts = env.sb[port].counts
        assert counts["reads"] and counts["writes"] and counts["checked_bytes"], f"port {port}: {counts}"
    await env.final_checks()
