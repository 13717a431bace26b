"""Arbiter and rank timer against the placement model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from arbiter_model import (CMD, CMD_NAME, NUM_PHASE, RESET_TIMING,
                           ArbiterModel, Command, dfi_pins)

# harness size, set by the runner for each build
NUM_REQ = int(os.environ.get("ARB_NUM_REQ", "8"))
NUM_BG = int(os.environ.get("ARB_NUM_BG", "4"))
ROW_W = 16
COL_W = 7
BUF_W = 3
BANK_W = 4
REQ_W = 3
MR_W = 14
ADDR_W = 18

SHORT_TIMING = {
    "CWL": 9, "tRRD_S": 4, "tRRD_L": 4, "tFAW": 16, "tCCD_S": 4,
    "tCCD_L": 4, "tWTR_S": 2, "tWTR_L": 3, "tRTW": 7,
}
LONG_TIMING = {
    "CWL": 20, "tRRD_S": 6, "tRRD_L": 13, "tFAW": 45, "tCCD_S": 5,
    "tCCD_L": 11, "tWTR_S": 6, "tWTR_L": 17, "tRTW": 19,
}
SKEWED_TIMING = {
    "CWL": 12, "tRRD_S": 7, "tRRD_L": 5, "tFAW": 20, "tCCD_S": 6,
    "tCCD_L": 5, "tWTR_S": 9, "tWTR_L": 1, "tRTW": 2,
}


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


class Bench:
    def __init__(self, dut, timing, name):
        self.dut = dut
        self.name = name
        self.model = ArbiterModel(NUM_REQ, dict(timing))
        self.timing = timing
        self.checks = 0
        self.pending = [None] * NUM_PHASE
        self.placed = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        t = self.timing
        dut.cfg_cwl.value = t["CWL"]
        dut.cfg_t_rrd_s.value = t["tRRD_S"]
        dut.cfg_t_rrd_l.value = t["tRRD_L"]
        dut.cfg_t_faw.value = t["tFAW"]
        dut.cfg_t_ccd_s.value = t["tCCD_S"]
        dut.cfg_t_ccd_l.value = t["tCCD_L"]
        dut.cfg_t_wtr_s.value = t["tWTR_S"]
        dut.cfg_t_wtr_l.value = t["tWTR_L"]
        dut.cfg_t_rtw.value = t["tRTW"]
        self.drive({}, (), False, None)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut._log.info("%s: out of reset, timing %s", self.name, t)

    def drive(self, entries, withdraws, own, maint):
        dut = self.dut
        enter = [0] * NUM_REQ
        fields = {"cmd": [0] * NUM_REQ, "bank": [0] * NUM_REQ, "row": [0] * NUM_REQ,
                  "col": [0] * NUM_REQ, "buf": [0] * NUM_REQ, "phase": [0] * NUM_REQ}
        for req, (command, phase) in entries.items():
            enter[req] = 1
            fields["cmd"][req] = CMD[command.cmd]
            fields["bank"][req] = command.bank
            fields["row"][req] = command.row
            fields["col"][req] = command.col
            fields["buf"][req] = command.buf_idx
            fields["phase"][req] = phase
        dut.slot_enter.value = pack(enter, 1)
        dut.slot_cmd.value = pack(fields["cmd"], 4)
        dut.slot_bank.value = pack(fields["bank"], BANK_W)
        dut.slot_row.value = pack(fields["row"], ROW_W)
        dut.slot_col.value = pack(fields["col"], COL_W)
        dut.slot_buf_idx.value = pack(fields["buf"], BUF_W)
        dut.slot_phase.value = pack(fields["phase"], 2)
        dut.withdraw.value = pack([1 if r in withdraws else 0 for r in range(NUM_REQ)], 1)
        dut.own.value = 1 if own else 0
        if maint is None:
            dut.maint_valid.value = 0
            dut.maint_cmd.value = 0
            dut.maint_phase.value = 0
            dut.maint_bank.value = 0
            dut.maint_mr_value.value = 0
        else:
            command, phase = maint
            dut.maint_valid.value = 1
            dut.maint_cmd.value = CMD[command.cmd]
            dut.maint_phase.value = phase
            dut.maint_bank.value = command.bank
            dut.maint_mr_value.value = command.mr_value

    def check(self, condition, message):
        self.checks += 1
        assert condition, f"{self.name}, after cycle {self.model.cycle - 1}: {message}"

    def observe(self):
        """Compare the issue bus and DFI pins with the previous cycle's prediction."""
        dut = self.dut
        cycle = self.model.cycle - 1
        valid = unpack(dut.issue_valid.value.to_unsigned(), 1, NUM_PHASE)
        cmd = unpack(dut.issue_cmd.value.to_unsigned(), 4, NUM_PHASE)
        req = unpack(dut.issue_req.value.to_unsigned(), REQ_W, NUM_PHASE)
        bank = unpack(dut.issue_bank.value.to_unsigned(), BANK_W, NUM_PHASE)
        row = unpack(dut.issue_row.value.to_unsigned(), ROW_W, NUM_PHASE)
        col = unpack(dut.issue_col.value.to_unsigned(), COL_W, NUM_PHASE)
        buf = unpack(dut.issue_buf_idx.value.to_unsigned(), BUF_W, NUM_PHASE)
        mr_value = unpack(dut.issue_mr_value.value.to_unsigned(), MR_W, NUM_PHASE)
        cs_n = unpack(dut.dfi_cs_n.value.to_unsigned(), 1, NUM_PHASE)
        act_n = unpack(dut.dfi_act_n.value.to_unsigned(), 1, NUM_PHASE)
        address = unpack(dut.dfi_address.value.to_unsigned(), ADDR_W, NUM_PHASE)
        dfi_bank = unpack(dut.dfi_bank.value.to_unsigned(), 2, NUM_PHASE)
        dfi_bg = unpack(dut.dfi_bg.value.to_unsigned(), 2, NUM_PHASE)
        for phase, expected in enumerate(self.pending):
            if expected is None:
                self.check(valid[phase] == 0,
                           f"phase {phase} carries {CMD_NAME.get(cmd[phase])} "
                           f"from requestor {req[phase]}, model places nothing")
            else:
                got = (cmd[phase], req[phase], bank[phase], row[phase], col[phase],
                       buf[phase], mr_value[phase])
                self.check(valid[phase] == 1 and got == expected.key(),
                           f"phase {phase} carries {got} (valid {valid[phase]}), "
                           f"model places {expected}")
                self.placed.append((cycle, phase, expected.cmd, expected.req))
            pins = dfi_pins(expected)
            self.check(cs_n[phase] == pins["cs_n"] and act_n[phase] == pins["act_n"],
                       f"phase {phase} cs_n {cs_n[phase]} act_n {act_n[phase]}, "
                       f"expected {pins}")
            if "address" in pins:
                self.check(address[phase] == pins["address"],
                           f"phase {phase} address {address[phase]:#07x}, "
                           f"expected {pins['address']:#07x}")
            if "bank" in pins:
                self.check(dfi_bank[phase] == pins["bank"] and dfi_bg[phase] == pins["bg"],
                           f"phase {phase} bg/ba {dfi_bg[phase]}/{dfi_bank[phase]}, "
                           f"expected {pins['bg']}/{pins['bank']}")
        busy = unpack(dut.busy.value.to_unsigned(), 1, NUM_REQ)
        self.check(busy == [int(b) for b in self.model.busy()],
                   f"busy {busy}, model {self.model.busy()}")

    async def cycle(self, entries=None, withdraws=(), own=False, maint=None):
        await FallingEdge(self.dut.clk)
        self.observe()
        entries = entries or {}
        self.drive(entries, withdraws, own, maint)
        self.pending = self.model.step(entries, withdraws, own, maint)

    async def run_plan(self, plan, cycles):
        for cycle in range(cycles):
            await self.cycle(**plan.get(cycle, {}))
        await self.cycle()
        await self.cycle()

    def expect(self, cycle, phase, cmd, req):
        self.check((cycle, phase, cmd, req) in self.placed,
                   f"expected {cmd} of requestor {req} at cycle {cycle} phase {phase}, "
                   f"placed {[p for p in self.placed if p[3] == req]}")

    def expect_once_each(self):
        seen = [(p[2], p[3]) for p in self.placed if p[2] in ("ACT", "RD", "WR", "PRE")]
        self.check(len(seen) == len(set(seen)), f"a command was placed twice: {self.placed}")

    def finish(self):
        self.dut._log.info("%s: %d placements, %d checks passed",
                           self.name, len(self.placed), self.checks)


def act(bank, row=0x1234):
    return Command("ACT", bank=bank, row=row)


def rd(bank, col=5, buf_idx=1):
    return Command("RD", bank=bank, col=col, buf_idx=buf_idx)


def wr(bank, col=9, buf_idx=2):
    return Command("WR", bank=bank, col=col, buf_idx=buf_idx)


def pre(bank):
    return Command("PRE", bank=bank)


async def run_directed(dut, name, plan, cycles, placements):
    """Run a plan on the reset timing and check where each listed command was placed."""
    bench = Bench(dut, RESET_TIMING, name)
    await bench.start()
    await bench.run_plan(plan, cycles)
    for cycle, phase, cmd, req in placements:
        bench.expect(cycle, phase, cmd, req)
    return bench


@cocotb.test()
async def tie_order_by_requestor(dut):
    """Same entry clock orders by requestor, an earlier phase beats a lower index."""
    plan = {
        4: {"entries": {2: (act(2), 0), 1: (act(1), 0), 0: (act(0), 0)}},
        20: {"entries": {4: (act(8), 2), 5: (act(5), 1)}},
    }
    bench = await run_directed(dut, "tie order", plan, 30, [
        (4, 0, "ACT", 0),
        (6, 0, "ACT", 1),
        (8, 0, "ACT", 2),
        (20, 1, "ACT", 5),
        (21, 1, "ACT", 4),
    ])
    bench.expect_once_each()
    bench.finish()


@cocotb.test()
async def blocked_rdwr_lets_act_and_pre_pass(dut):
    """A WR held by tRTW blocks a younger RD, while a younger ACT and PRE go."""
    plan = {
        10: {"entries": {0: (rd(0), 0)}},
        11: {"entries": {1: (wr(4), 0), 4: (rd(8), 0), 2: (act(9), 1), 3: (pre(12), 2)}},
    }
    bench = await run_directed(dut, "blocked WR", plan, 30, [
        (10, 0, "RD", 0),
        (11, 1, "ACT", 2),
        (11, 2, "PRE", 3),
        (12, 3, "WR", 1),
        (18, 3, "RD", 4),
    ])
    bench.expect_once_each()
    bench.finish()


@cocotb.test()
async def four_act_window(dut):
    """Four ACTs from four requestors, the fifth waits for tFAW."""
    plan = {
        10: {"entries": {0: (act(0), 0), 1: (act(4), 0), 2: (act(8), 0),
                         3: (act(12), 0), 4: (act(2), 0)}},
    }
    bench = await run_directed(dut, "tFAW", plan, 30, [
        (10, 0, "ACT", 0),
        (11, 0, "ACT", 1),
        (12, 0, "ACT", 2),
        (13, 0, "ACT", 3),
        (17, 3, "ACT", 4),
    ])
    bench.expect_once_each()
    bench.finish()


@cocotb.test()
async def read_to_write_one_group(dut):
    """RD then WR in one bank group waits tRTW."""
    plan = {
        10: {"entries": {0: (rd(4), 1)}},
        11: {"entries": {1: (wr(5), 0)}},
    }
    bench = await run_directed(dut, "RD to WR", plan, 24, [
        (10, 1, "RD", 0),
        (13, 0, "WR", 1),
    ])
    bench.expect_once_each()
    bench.finish()


@cocotb.test()
async def write_to_read_wtr_long(dut):
    """WR then RD in one bank group waits CWL + 4 + tWTR_L, a younger RD waits behind it."""
    plan = {
        10: {"entries": {0: (wr(8), 2)}},
        11: {"entries": {1: (rd(9), 0), 2: (rd(12), 0)}},
    }
    bench = await run_directed(dut, "WR to RD", plan, 30, [
        (10, 2, "WR", 0),
        (18, 1, "RD", 1),
        (19, 1, "RD", 2),
    ])
    bench.expect_once_each()
    bench.finish()


@cocotb.test()
async def late_entry_phase(dut):
    """Entry at phase 3 is placed at phase 3, and a younger entry moves to the next cycle."""
    plan = {
        10: {"entries": {0: (act(0), 3), 1: (pre(4), 3), 2: (rd(8), 2)}},
        14: {"entries": {3: (act(12), 3)}},
    }
    bench = await run_directed(dut, "late entry", plan, 24, [
        (10, 2, "RD", 2),
        (10, 3, "ACT", 0),
        (11, 0, "PRE", 1),
        (14, 3, "ACT", 3),
    ])
    bench.expect_once_each()
    bench.finish()


@cocotb.test()
async def withdraw_frees_slot(dut):
    """A withdrawn ACT never issues, unblocks a younger ACT, and the slot takes a new entry."""
    plan = {
        10: {"entries": {0: (act(0), 0), 1: (act(1), 0)}},
        11: {"entries": {2: (act(2), 0)}, "withdraws": (1,)},
        20: {"entries": {3: (pre(12), 0)}, "own": True},
        21: {"withdraws": (3,)},
        22: {"entries": {3: (pre(13), 1)}},
    }
    bench = await run_directed(dut, "withdraw", plan, 30, [
        (10, 0, "ACT", 0),
        (12, 0, "ACT", 2),
        (22, 1, "PRE", 3),
    ])
    bench.check(not any(p[3] == 1 for p in bench.placed), "withdrawn ACT was placed")
    bench.check(sum(1 for p in bench.placed if p[3] == 3) == 1,
                "withdrawn PRE was placed")
    bench.finish()


@cocotb.test()
async def maintenance_ownership(dut):
    """While the refresh engine owns the bus only its commands go out."""
    own = {"own": True}
    plan = {cycle: dict(own) for cycle in range(10, 21)}
    plan[10] = {"own": True, "entries": {0: (act(0), 0)},
                "maint": (Command("PREA"), 0)}
    plan[11] = {"own": True, "entries": {1: (rd(5), 0)}}
    plan[16] = {"own": True, "maint": (Command("REF"), 0)}
    plan[17] = {"own": True, "maint": (Command("MRS", bank=3, mr_value=0x0ABC), 0)}
    plan[18] = {"own": True, "maint": (Command("ZQCL"), 2)}
    plan[19] = {"own": True, "maint": (Command("MRS", bank=6, mr_value=0x1000), 1)}
    bench = await run_directed(dut, "maintenance", plan, 30, [
        (10, 0, "PREA", 0),
        (16, 0, "REF", 0),
        (17, 0, "MRS", 0),
        (18, 2, "ZQCL", 0),
        (19, 1, "MRS", 0),
        (21, 0, "ACT", 0),
        (21, 1, "RD", 1),
    ])
    bench.finish()


def age_order_plan(orders, spacing=16):
    """Entries and expected placements of three kinds per age order, every kind legal at phase 0."""
    plan = {}
    placements = []
    cycle = 10
    for index, order in enumerate(orders):
        made = {"ACT": act(4 * (index % 4)), "PRE": pre(4 * ((index + 1) % 4) + 1),
                "RD": rd(4 * ((index + 2) % 4) + 2), "WR": wr(4 * ((index + 2) % 4) + 2)}

        # Give ages by requestor index, all three entering at phase 0 of one cycle
        base = index % 6
        plan[cycle] = {"entries": {base + rank: (made[kind], 0) for rank, kind in enumerate(order)}}
        placements += [(cycle, rank, kind, base + rank) for rank, kind in enumerate(order)]
        cycle += spacing

        # Give ages by entry cycle against the index order, holding the older two while the bus is owned
        for rank, kind in enumerate(order):
            requestor = 7 - rank - index % 6
            step = {"entries": {requestor: (made[kind], 3 if rank == 0 else 0)}}
            if rank < 2:
                step["own"] = True
            plan[cycle + rank] = step
            placements.append((cycle + 2, rank, kind, requestor))
        cycle += spacing
    return plan, placements, cycle


@cocotb.test()
async def age_order_of_three_kinds(dut):
    """Every age order of an ACT, a RD or WR and a PRE legal at one phase takes phases 0, 1, 2 in age order."""
    orders = [
        ("ACT", "RD", "PRE"), ("ACT", "PRE", "WR"), ("PRE", "ACT", "RD"),
        ("WR", "PRE", "ACT"), ("PRE", "RD", "ACT"), ("WR", "ACT", "PRE"),
        ("ACT", "WR", "PRE"), ("ACT", "PRE", "RD"), ("PRE", "ACT", "WR"),
    ]
    plan, placements, cycles = age_order_plan(orders)
    bench = await run_directed(dut, "age order", plan, cycles, placements)
    bench.check(len(bench.placed) == len(placements),
                f"{len(bench.placed)} placements, expected {len(placements)}")
    dut._log.info("age order: %d orders, %d placements checked", len(orders), len(placements))
    bench.finish()


async def random_run(dut, timing, seed, cycles, name):
    rng = random.Random(seed)
    bench = Bench(dut, timing, name)
    await bench.start()
    own_left = 0
    kinds = {"ACT": 0, "RD": 0, "WR": 0, "PRE": 0}
    full_cycles = 0
    for cycle in range(cycles):
        entries = {}
        withdraws = []
        maint = None
        busy = bench.model.busy()
        load = 0.15 + 0.6 * ((cycle // 400) % 2)
        for req in range(NUM_REQ):
            if busy[req]:
                slot = bench.model.slots[req]
                if slot.command.cmd in ("ACT", "PRE") and rng.random() < 0.01:
                    withdraws.append(req)
            elif rng.random() < load:
                kind = rng.choice(["ACT", "ACT", "RD", "RD", "WR", "PRE"])
                command = Command(kind, bank=rng.randrange(4 * NUM_BG), row=rng.randrange(1 << ROW_W),
                                  col=rng.randrange(1 << COL_W), buf_idx=rng.randrange(8))
                entries[req] = (command, rng.randrange(NUM_PHASE))
        if own_left == 0 and rng.random() < 0.01:
            own_left = rng.randrange(2, 14)
        own = own_left > 0
        if own:
            own_left -= 1
            if rng.random() < 0.3:
                kind = rng.choice(["PREA", "REF", "MRS", "ZQCL"])
                maint = (Command(kind, bank=rng.randrange(7) if kind == "MRS" else 0,
                                 mr_value=rng.randrange(1 << MR_W) if kind == "MRS" else 0),
                         rng.randrange(NUM_PHASE))
        await bench.cycle(entries, tuple(withdraws), own, maint)
        placed = [c for c in bench.pending if c is not None]
        for command in placed:
            if command.cmd in kinds:
                kinds[command.cmd] += 1
        families = {"RD/WR" if c.cmd in ("RD", "WR") else c.cmd for c in placed}
        if len(families & {"ACT", "RD/WR", "PRE"}) >= min(3, NUM_REQ):
            full_cycles += 1
        if cycle % 1000 == 999:
            dut._log.info("%s: cycle %d, placed %s", name, cycle + 1, kinds)
    for _ in range(3):
        await bench.cycle()
    for kind, count in kinds.items():
        bench.check(count > 0, f"random run placed no {kind}")
    bench.check(full_cycles > 0,
                f"random run never placed {min(3, NUM_REQ)} command kinds in one cycle")
    bench.check(bench.model.displaced > 0,
                "random run never moved a candidate off its earliest legal phase")
    dut._log.info("%s: %d cycles with %d command kinds placed, %d candidates moved "
                  "off their earliest legal phase by an older one", name, full_cycles,
                  min(3, NUM_REQ), bench.model.displaced)
    bench.finish()


@cocotb.test()
async def random_reset_timing(dut):
    """Seeded random traffic, reset timing."""
    await random_run(dut, RESET_TIMING, 1, 4000, "random reset timing")


@cocotb.test()
async def random_short_timing(dut):
    """Seeded random traffic, shortened timing."""
    await random_run(dut, SHORT_TIMING, 2, 4000, "random short timing")


@cocotb.test()
async def random_long_timing(dut):
    """Seeded random traffic, long timing."""
    await random_run(dut, LONG_TIMING, 3, 4000, "random long timing")


@cocotb.test()
async def random_skewed_timing(dut):
    """Seeded random traffic, _S gaps above _L gaps."""
    await random_run(dut, SKEWED_TIMING, 4, 4000, "random skewed timing")
