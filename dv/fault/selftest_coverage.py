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
TAG = (35, 7)
WORD_ADDR_BITS = 30
RECORD_BITS = 204
REQUEST_BITS = 156
TARGET = 95.0

# Tag checkers: one netlist holds one entry's checker, which gets the same steps in every entry and
# counts once per entry, and a second one the reduction over all entries, simulated through a whole
# run in lockstep. They are synthesized apart, so that a change to one does not remap the gates of
# the other. The reduction's netlist holds one word-address bit, whose cone is simulated with the
# addresses of each bit in turn, so its faults count once per bit. An entry that the run has not
# reached yet is taken to hold a zero word address, and one already tested the fields of the last
# step.
JOURNAL_DEPTH = 128
TAG_GROUPS = {"tag_entry_error_o": JOURNAL_DEPTH, "tag_reduction_valid": 1,
              "tag_reduction_address": 1}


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


def read_tag_steps(path):
    """Written fields and stored check bits of each step of the tag self-test."""
    tags = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        fields = text.split("#")[0].split()
        if not fields:
            continue
        if fields[0] != "tag" or len(fields) != 4:
            raise SystemExit(f"selftest_coverage: {path}:{number}: cannot parse '{text}'")
        word = encode(int(fields[1], 16), TAG) ^ flips(fields[2:4])
        tags.append((word >> TAG[1], word & ((1 << TAG[1]) - 1)))
    if not tags:
        raise SystemExit(f"selftest_coverage: {path} has no tag steps")
    return tags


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


def tag_encode(info):
    return encode(info, TAG) & ((1 << TAG[1]) - 1)


def pack(values):
    """Bit-parallel bytes of a list of 0 and 1, as the simulator stores a line."""
    return np.packbits(np.array(values, dtype=np.uint8), bitorder="little")


def out_rows(circuit, sim, name):
    """Rows of sim.c that hold each bit of one output port, bit 0 first."""
    row_of = {int(s): index for index, s in enumerate(sim.poppo_s_locs)}
    return [sim.poppo_c_locs[row_of[loc]] for loc in flatten(circuit.s_locs(name))]


def simulate_faults(circuit, sim, lines, judge, label):
    """Count the stuck-at faults of each line whose run ends with a wrong verdict."""
    if judge(sim, -1, 2):
        raise SystemExit(f"selftest_coverage: {label}: the fault-free netlist fails its own run")
    detected = 0
    for count, line in enumerate(lines, 1):
        for model in (0, 1):
            detected += int(judge(sim, line.index, model))
        if count % 2000 == 0:
            print(f"selftest_coverage: {label}: {count} of {len(lines)} lines simulated")
    return detected


def tag_coverage(netlist, reduce_netlist, tags):
    """Detected and total stuck-at faults of the tag checker and of the reduction."""
    print(f"selftest_coverage: loading {netlist} and {reduce_netlist}")
    circuit = verilog.load(netlist)
    reduce_circuit = verilog.load(reduce_netlist)
    steps = len(tags) + 1
    print(f"selftest_coverage: {len(tags)} tag steps and a clear per entry, {JOURNAL_DEPTH} entries")

    # Entry checker: the listed tags, then the cleared entry still holding the last one
    fields = [info for info, _ in tags] + [tags[-1][0]]
    checks = [check for _, check in tags] + [tags[-1][1]]
    written = [1] * len(tags) + [0]
    expected = [int(w and tag_encode(i) != c) for i, c, w in zip(fields, checks, written)]
    sim = LogicSim2V(circuit, sims=steps)
    patterns = sim.allocate()
    assign(circuit, patterns, "entry_word_addr_i", [i >> 5 for i in fields], WORD_ADDR_BITS)
    assign(circuit, patterns, "entry_mask_i", [(i >> 1) & 0xF for i in fields], 4)
    assign(circuit, patterns, "entry_device_i", [i & 1 for i in fields], 1)
    assign(circuit, patterns, "entry_check_i", checks, TAG[1])
    assign(circuit, patterns, "entry_written_i", written, 1)
    sim.s_assign[sim.pippi_s_locs] = patterns[sim.pippi_s_locs]
    sim.s_to_c()
    entry_rows = out_rows(circuit, sim, "entry_error_o")
    entry_expected = pack(expected)

    def judge_entry(s, fault_line, model):
        s.c_prop(fault_line=fault_line, fault_model=model)
        return bool(np.any(s.c[entry_rows[0], 0] != entry_expected))

    # The reduction sees entry e fail exactly where its checker should, in lockstep
    vectors = [(entry, step) for entry in range(JOURNAL_DEPTH) for step in range(steps)]
    reduce_sim = LogicSim2V(reduce_circuit, sims=len(vectors))
    reduce_patterns = reduce_sim.allocate()
    assign(reduce_circuit, reduce_patterns, "check_error_i", [expected[s] << e for e, s in vectors],
           JOURNAL_DEPTH)
    last_addr = fields[-1] >> 5
    open_rows = out_rows(reduce_circuit, reduce_sim, "check_open_error_o")
    any_rows = out_rows(reduce_circuit, reduce_sim, "check_any_entry_error_o")
    addr_rows = out_rows(reduce_circuit, reduce_sim, "check_word_addr_o")
    error_vector = pack([expected[s] for _, s in vectors])

    def load_address_bit(bit):
        """Word-address bit of every entry in every vector, and the bit the report must carry."""
        def entry_bits(entry, step):
            words = [last_addr] * entry + [fields[step] >> 5]
            return sum(((word >> bit) & 1) << slot for slot, word in enumerate(words))
        assign(reduce_circuit, reduce_patterns, "word_addr_i",
               [entry_bits(e, s) for e, s in vectors], JOURNAL_DEPTH)
        reduce_sim.s_assign[reduce_sim.pippi_s_locs] = reduce_patterns[reduce_sim.pippi_s_locs]
        reduce_sim.s_to_c()
        return pack([((fields[s] >> 5) >> bit) & 1 if expected[s] else 0 for _, s in vectors])

    def judge_reduction(s, fault_line, model):
        s.c_prop(fault_line=fault_line, fault_model=model)
        c = s.c[:, 0]
        ring_open = [c[row] for row in open_rows]
        seen = ring_open[0] | ring_open[1]
        seen_bit = (c[addr_rows[0]] & ring_open[0]) | (c[addr_rows[1]] & ring_open[1])
        # The self-test takes an error outside the open epoch as a fail
        outside = (c[any_rows[0]] & ~ring_open[0]) | (c[any_rows[1]] & ~ring_open[1])
        wrong = (seen ^ error_vector) | outside
        wrong |= (seen_bit ^ address_expected) & error_vector
        return bool(np.any(wrong))

    # Sort the lines by the outputs they reach
    lines = {group: [] for group in TAG_GROUPS}
    for source, outputs in ((circuit, (("entry_error_o", "tag_entry_error_o"),)),
                            (reduce_circuit, (("check_open_error_o", "tag_reduction_valid"),
                                              ("check_any_entry_error_o", "tag_reduction_valid"),
                                              ("check_word_addr_o", "tag_reduction_address")))):
        group_of = {}
        for name, group in outputs:
            ports = [source.io_nodes[loc] for loc in flatten(source.io_locs(name))]
            for node in source.fanin(ports):
                group_of.setdefault(node.index, group)
        for line in source.lines:
            if line is None:
                continue
            group = group_of.get(line.reader.index)
            if group is None:
                raise SystemExit(f"selftest_coverage: line {line} reaches no tag output")
            lines[group].append(line)
    print(f"selftest_coverage: {len(circuit.cells)} cells in the tag checker netlist, "
          f"{len(reduce_circuit.cells)} in the reduction netlist, "
          f"{2 * len(lines['tag_entry_error_o'])} faults in the entry checker, "
          f"{2 * len(lines['tag_reduction_valid'])} in the error reduction and "
          f"{2 * len(lines['tag_reduction_address'])} in each of {WORD_ADDR_BITS} address-bit "
          f"cones, {len(vectors)} reduction vectors")

    results = {"tag_entry_error_o": (
        simulate_faults(circuit, sim, lines["tag_entry_error_o"], judge_entry, "tag entry"),
        2 * len(lines["tag_entry_error_o"]))}
    address_found = 0
    for bit in range(WORD_ADDR_BITS):
        address_expected = load_address_bit(bit)
        if bit == 0:
            results["tag_reduction_valid"] = (
                simulate_faults(reduce_circuit, reduce_sim, lines["tag_reduction_valid"],
                                judge_reduction, "tag error reduction"),
                2 * len(lines["tag_reduction_valid"]))
        found = simulate_faults(reduce_circuit, reduce_sim, lines["tag_reduction_address"],
                                judge_reduction, f"tag address bit {bit}")
        print(f"selftest_coverage: tag address bit {bit}: {found} of "
              f"{2 * len(lines['tag_reduction_address'])} detected")
        address_found += found
    results["tag_reduction_address"] = (address_found,
                                        2 * len(lines["tag_reduction_address"]) * WORD_ADDR_BITS)
    return results


def main():
    netlist, tag_netlist, reduce_netlist, pattern_file, step_file = sys.argv[1:6]
    print(f"selftest_coverage: loading {netlist}")
    circuit = verilog.load(netlist)
    vectors = read_patterns(pattern_file)
    tags = read_tag_steps(step_file)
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

    # Tag checkers and their reduction
    for name, (tag_detected, tag_faults) in tag_coverage(tag_netlist, reduce_netlist, tags).items():
        detected[name] = tag_detected
        faults[name] = tag_faults
    instances = dict(INSTANCES, **TAG_GROUPS)

    # Weight each checker by its instances in the block
    for name in instances:
        count = (f"{WORD_ADDR_BITS} address-bit cones" if name == "tag_reduction_address"
                 else f"{instances[name]} instances")
        print(f"selftest_coverage: {name}: {detected[name]} of {faults[name]} detected, "
              f"{100.0 * detected[name] / faults[name]:.2f}%, {count}")
    total = sum(faults[name] * instances[name] for name in instances)
    found = sum(detected[name] * instances[name] for name in instances)
    coverage = 100.0 * found / total
    print(f"selftest_coverage: {found} of {total} stuck-at faults detected, {coverage:.2f}%")
    print(f"selftest_coverage: target {TARGET:.0f}%, "
          f"{'met' if coverage >= TARGET else 'not met'}")
    return 0 if coverage >= TARGET else 1


if __name__ == "__main__":
    sys.exit(main())
