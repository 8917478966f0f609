#!/usr/bin/env python3
"""Stuck-at fault simulation of the synthesized checkers under the self-test patterns."""

import pathlib
import sys

import numpy as np
from kyupy import logic, verilog
from kyupy.logic_sim import LogicSim2V

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "scripts"))
from gen_hsiao import build_columns  # noqa: E402

# Decoder instances in the block: forwarding and drain banks, merge and tag repair, then two words of
# each checkpoint file. Every instance of a code gets the same word and is the same netlist, so the
# netlist holds one of each and its faults count once per instance.
INSTANCES = {"journal_verdict_o": 6, "checkpoint_verdict_o": 4, "compare_mismatch_o": 1,
             "request_mismatch_o": 1}
NUM_JOURNAL, NUM_CHECKPOINT = 1, 1
JOURNAL = (67, 8)
CHECKPOINT = (32, 7)
RECORD_BITS = 204
REQUEST_BITS = 156
TARGET = 95.0


def encode(info, code):
    """Code word with the check bits at the bottom, as the flip positions count them."""
    columns, _ = build_columns(*code)
    check = 0
    for bit, column in enumerate(columns):
        if (info >> bit) & 1:
            check ^= column
    return (info << code[1]) | check


def flips(fields):
    mask = 0
    for field in fields:
        if field != "-":
            mask ^= 1 << int(field)
    return mask


def read_patterns(path):
    """Input words after each line; a line changes only its own checker's inputs."""
    state = {"journal": 0, "journal_info": 0, "checkpoint": 0, "checkpoint_data": 0,
             "leader": 0, "follower": 0, "request_leader": 0, "request_follower": 0}
    state["journal"] = encode(0, JOURNAL)
    state["checkpoint"] = encode(0, CHECKPOINT)
    vectors = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        fields = text.split("#")[0].split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "journal" and len(fields) == 6:
            info = (int(fields[1], 16) << 64) | (int(fields[2], 16) << 32) | int(fields[3], 16)
            state["journal_info"] = info
            state["journal"] = encode(info, JOURNAL) ^ flips(fields[4:6])
        elif kind == "checkpoint" and len(fields) == 4:
            data = int(fields[1], 16)
            state["checkpoint_data"] = data
            state["checkpoint"] = encode(data, CHECKPOINT) ^ flips(fields[2:4])
        elif kind == "compare" and len(fields) == 3:
            record = sum(((int(fields[1], 16) >> (bit % 32)) & 1) << bit
                         for bit in range(RECORD_BITS))
            state["leader"] = record
            state["follower"] = record ^ flips(fields[2:3])
        elif kind == "request" and len(fields) == 3:
            record = sum(((int(fields[1], 16) >> (bit % 32)) & 1) << bit
                         for bit in range(REQUEST_BITS + 2))
            state["request_leader"] = record
            state["request_follower"] = record ^ flips(fields[2:3])
        else:
            raise SystemExit(f"selftest_coverage: {path}:{number}: cannot parse '{text}'")
        vectors.append(dict(state))
    return vectors


def flatten(locs):
    return [item for part in locs for item in flatten(part)] if isinstance(locs, list) else [locs]


def assign(circuit, patterns, name, values, width):
    """Write one bus into the pattern array, bit i of each value on port bit i."""
    locs = flatten(circuit.s_locs(name))
    if len(locs) != width:
        raise SystemExit(f"selftest_coverage: port {name} has {len(locs)} bits, expected {width}")
    for index, value in enumerate(values):
        for bit, loc in enumerate(locs):
            patterns[loc, index] = logic.ONE if (value >> bit) & 1 else logic.ZERO


def main():
    netlist, pattern_file = sys.argv[1:3]
    print(f"selftest_coverage: loading {netlist}")
    circuit = verilog.load(netlist)
    vectors = read_patterns(pattern_file)
    print(f"selftest_coverage: {len(vectors)} patterns from {pattern_file}")

    # The stream layout puts the checkpoint check bits above the data
    def stream(word):
        return ((word & 0x7F) << 32) | (word >> 7)

    journal_width, checkpoint_width = sum(JOURNAL), sum(CHECKPOINT)
    sim = LogicSim2V(circuit, sims=len(vectors))
    patterns = sim.allocate()
    assign(circuit, patterns, "journal_code_i",
           [sum(v["journal"] << (journal_width * i) for i in range(NUM_JOURNAL)) for v in vectors],
           journal_width * NUM_JOURNAL)
    assign(circuit, patterns, "journal_pattern_i", [v["journal_info"] for v in vectors], JOURNAL[0])
    assign(circuit, patterns, "checkpoint_code_i",
           [sum(stream(v["checkpoint"]) << (checkpoint_width * i) for i in range(NUM_CHECKPOINT))
            for v in vectors], checkpoint_width * NUM_CHECKPOINT)
    assign(circuit, patterns, "checkpoint_pattern_i", [v["checkpoint_data"] for v in vectors], 32)
    assign(circuit, patterns, "compare_leader_i", [v["leader"] for v in vectors], RECORD_BITS)
    assign(circuit, patterns, "compare_follower_i", [v["follower"] for v in vectors], RECORD_BITS)

    # Core 1's side of the request compare carries the R and B valids above its request
    request_mask = (1 << REQUEST_BITS) - 1
    assign(circuit, patterns, "request_leader_i",
           [v["request_leader"] & request_mask for v in vectors], REQUEST_BITS)
    assign(circuit, patterns, "request_follower_i",
           [v["request_follower"] & request_mask for v in vectors], REQUEST_BITS)
    assign(circuit, patterns, "request_r_valid_i",
           [(v["request_follower"] >> REQUEST_BITS) & 1 for v in vectors], 1)
    assign(circuit, patterns, "request_b_valid_i",
           [(v["request_follower"] >> (REQUEST_BITS + 1)) & 1 for v in vectors], 1)

    # Fault-free responses
    outputs = sim.poppo_s_locs
    good = sim.simulate(patterns.copy())[outputs]

    # Sort the lines by the checker whose outputs they reach
    group_of = {}
    for name in INSTANCES:
        ports = [circuit.io_nodes[loc] for loc in flatten(circuit.io_locs(name))]
        for node in circuit.fanin(ports):
            group_of.setdefault(node.index, name)

    # Every line of the netlist stuck at 0 and at 1
    lines = [line for line in circuit.lines if line is not None]
    faults = {name: 0 for name in INSTANCES}
    detected = {name: 0 for name in INSTANCES}
    print(f"selftest_coverage: {len(circuit.cells)} cells, {2 * len(lines)} stuck-at faults")
    for count, line in enumerate(lines, 1):
        group = group_of.get(line.reader.index)
        if group is None:
            raise SystemExit(f"selftest_coverage: line {line} reaches no checker output")
        for model in (0, 1):
            response = sim.simulate(patterns.copy(), fault_line=line.index, fault_model=model)
            faults[group] += 1
            detected[group] += int(np.any(response[outputs] != good))
        if count % 1000 == 0:
            print(f"selftest_coverage: {count} of {len(lines)} lines simulated")

    # Weight each checker by its instances in the block
    for name in INSTANCES:
        print(f"selftest_coverage: {name}: {detected[name]} of {faults[name]} detected, "
              f"{100.0 * detected[name] / faults[name]:.2f}%, {INSTANCES[name]} instances")
    total = sum(faults[name] * INSTANCES[name] for name in INSTANCES)
    found = sum(detected[name] * INSTANCES[name] for name in INSTANCES)
    coverage = 100.0 * found / total
    print(f"selftest_coverage: {found} of {total} stuck-at faults detected, {coverage:.2f}%")
    print(f"selftest_coverage: target {TARGET:.0f}%, "
          f"{'met' if coverage >= TARGET else 'not met'}")
    return 0 if coverage >= TARGET else 1


if __name__ == "__main__":
    sys.exit(main())
