#!/usr/bin/env python3
"""Replay a recorded testbench run through the reference model and compare its commands."""

import argparse
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [os.path.dirname(HERE), HERE]

from bfy_model import BfyModel, Comparator  # noqa: E402
from env.params import Params  # noqa: E402


def load_params(data):
    return Params(data["name"], data["timing"], data["dfi"], [int(value, 0) for value in data["mr"]],
                  [int(mask, 0) for mask in data["part"]], data.get("description", ""))


def replay(trace, keep=10):
    params = load_params(trace["set"])
    model = BfyModel(params, train_en=trace["train_en"], part=trace["part"], first_cycle=trace["first_cycle"])
    compare = Comparator(model, keep=keep)
    records = {record[0]: record for record in trace["records"]}
    last = max(records, default=trace["first_cycle"])
    while model.cycle <= last:
        cycle = model.cycle
        _, events, axi, commands = records.get(cycle, (cycle, [], [], []))
        for name in events:
            if name == "init_complete":
                model.init_complete()
            elif name == "train_done":
                model.train_done()
        for port, channel, fields in axi:
            if channel == "ar":
                model.ar(port, fields[1], fields[2], fields[3], fields[4])
            elif channel == "aw":
                model.aw(port, fields[1], fields[2], fields[3], fields[4])
            elif channel == "w":
                model.w(port)
            elif channel == "r":
                model.r(port)
        expected = model.step()
        compare.check(cycle, [(phase, command) for phase, command in commands], expected)
    return model, compare


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    args = parser.parse_args()
    with open(args.trace, encoding="utf-8") as handle:
        trace = json.load(handle)
    model, compare = replay(trace)
    print(compare.report())
    print(f"{len(model.completed)} accesses completed in the model")
    return 1 if compare.mismatch_count else 0


if __name__ == "__main__":
    sys.exit(main())
