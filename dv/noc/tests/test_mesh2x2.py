"""NoC at the 2 by 2 mesh"""

import random

import cocotb

from noc_common import LINE, Shadow, address, pattern, run0_write_during_walk, setup

# Give the start a walk of 4 P + 2 = 130 cycles, because the reset period of 5 gives 22, fewer than the window of
# an APB write, and no CTRL write could then be placed inside the walk with certainty
WALK_SCHEDULE = "even_2x2"

# Channel fields of two bursts with one ID, and whether the second may be accepted while the first is outstanding.
# The mesh has channels 0 and 1, so fields 2 and 3 decode to channels 0 and 1.
PAIRS = ((3, 1, True), (1, 3, True), (2, 0, True), (3, 0, False))


@cocotb.test()
async def test_run0_write_during_walk(dut):
    """A CTRL write with RUN 0 inside the shorter walk of this mesh leaves the start alone (figure: T0 against the
    window of the start write)"""
    env = await setup(dut, WALK_SCHEDULE)
    await run0_write_during_walk(env, ch=1)


class Bursts:
    """Cycles of requestor 0's request handshakes, with the first cycle each was presented, and of its responses"""

    def __init__(self, env, direction):
        self.request = "aw" if direction == "write" else "ar"
        self.response = "b" if direction == "write" else "r"
        self.presented = None
        self.requests = []
        self.responses = []
        env.cycle_listeners.append(self.watch)

    def watch(self, cycle, obs):
        if obs.req_valid[self.request] & 1:
            if self.presented is None:
                self.presented = cycle
            if obs.req_ready[self.request] & 1:
                self.requests.append((self.presented, cycle))
                self.presented = None
        if obs.req_valid[self.response] & obs.req_ready[self.response] & 1:
            if self.response == "b" or obs.req_fields("r", 0)["last"]:
                self.responses.append(cycle)


@cocotb.test()
@cocotb.parametrize(direction=("write", "read"))
async def test_same_id_decoded_channel(dut, direction):
    """Two bursts of one ID whose channel fields decode to one channel are accepted together, and to two channels
    the second waits for the first's response; data checked"""
    env = await setup(dut)
    shadow = Shadow(env)
    master = env.axi[0]
    rng = random.Random(51)

    # Write the lines that the reads return
    pairs = []
    for index, (first, second, together) in enumerate(PAIRS):
        addrs = (address(0, first, 0x40 + 0x100 * index), address(0, second, 0x80 + 0x100 * index))
        pairs.append((first, second, together, addrs))
        if direction == "read":
            for addr in addrs:
                data = pattern(rng, LINE)
                response = await master.write(addr, data, awid=5)
                assert response.resp == 0, f"BRESP {response.resp} at 0x{addr:x}"
                shadow.wrote(addr, data)

    for first, second, together, addrs in pairs:
        bursts = Bursts(env, direction)
        env.log.info("%s ID 1 to 0x%x (field %d, channel %d), then to 0x%x (field %d, channel %d)", direction,
                     addrs[0], first, env.model.channel(addrs[0]), addrs[1], second, env.model.channel(addrs[1]))

        # Issue both bursts together, so that the second is presented while the first is outstanding
        if direction == "write":
            data = [pattern(rng, LINE) for _ in addrs]
            tasks = [cocotb.start_soon(master.write(addr, line, awid=1)) for addr, line in zip(addrs, data)]
        else:
            tasks = [cocotb.start_soon(master.read(addr, LINE, arid=1)) for addr in addrs]
        for index, task in enumerate(tasks):
            response = await task
            assert response.resp == 0, f"{direction} to 0x{addrs[index]:x}: response {response.resp}"
            if direction == "write":
                shadow.wrote(addrs[index], data[index])
            else:
                shadow.check(addrs[index], response.data, f"read of 0x{addrs[index]:x}")
        env.cycle_listeners.remove(bursts.watch)

        # Acceptance against the first burst's response
        assert len(bursts.requests) == 2 and bursts.responses, (
            f"handshakes seen: requests {bursts.requests}, responses {bursts.responses}")
        (_, accepted), (presented, second_accepted) = bursts.requests
        done = bursts.responses[0]
        env.log.info("first accepted in cycle %d, its response in %d; second presented in %d, accepted in %d",
                     accepted, done, presented, second_accepted)
        assert presented < done, f"second burst presented in cycle {presented}, after the first's response in {done}"
        if together:
            assert second_accepted == presented, (
                f"fields ({first}, {second}) share a channel, but the second burst waited from cycle {presented} to "
                f"{second_accepted}")
        else:
            assert second_accepted > done, (
                f"fields ({first}, {second}) decode to two channels, but the second burst was accepted in cycle "
                f"{second_accepted}, before the first's response in {done}")

    # Read back what the writes left
    if direction == "write":
        for _, _, _, addrs in pairs:
            for addr in addrs:
                back = await master.read(addr, LINE, arid=6)
                shadow.check(addr, back.data, f"read back of 0x{addr:x}")
    await env.final_checks()
