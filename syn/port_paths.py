#!/usr/bin/env python3
"""Find input to output paths of a flattened Yosys JSON netlist that pass no flop"""

import argparse
import json
import re
import sys
from collections import deque

FLOPS = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce",
    "$dffsr", "$dffsre", "$aldff", "$aldffe", "$ff",
}
FLOP_ASYNC_PINS = {"ARST", "SET", "CLR", "ALOAD", "AD"}

# Fine-grained flops. The R pin of the $_SDFF* cells is a synchronous reset.
GATE_FLOP = re.compile(r"^\$_(DFF|DFFE|ALDFF|ALDFFE|DFFSR|DFFSRE|SDFF|SDFFE|SDFFCE)_")
GATE_ASYNC_PINS = {"R", "S", "L", "AD"}

BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$mux", "$bwmux"}

MEM_READ = {"$memrd", "$memrd_v2"}
MEM_WRITE = {"$memwr", "$memwr_v2"}
MEM_INIT = {"$meminit", "$meminit_v2"}


def signal_bits(bits):
    return [bit for bit in bits if isinstance(bit, int)]


def is_async(cell):
    return int(cell["parameters"].get("CLK_ENABLE", "1"), 2) == 0


# Bits are the nodes. A group is the set of bits a cell drives from a set of its inputs.
class Graph:
    def __init__(self):
        self.group_outputs = []
        self.fanout = {}

    def add(self, inputs, outputs):
        inputs = signal_bits(inputs)
        outputs = signal_bits(outputs)
        if not inputs or not outputs:
            return
        group = len(self.group_outputs)
        self.group_outputs.append(outputs)
        for bit in set(inputs):
            self.fanout.setdefault(bit, []).append(group)

    def walk(self, sources):
        parent = {bit: None for bit in sources}
        queue = deque(parent)
        while queue:
            bit = queue.popleft()
            for group in self.fanout.get(bit, ()):
                for driven in self.group_outputs[group]:
                    if driven not in parent:
                        parent[driven] = bit
                        queue.append(driven)
        return parent


def build_graph(module):
    graph = Graph()
    counts = {"cells": 0, "flops": 0, "sync_reads": 0, "async_reads": 0}
    async_reads = {}
    async_writes = []
    problems = []

    for name, cell in module["cells"].items():
        kind = cell["type"]
        pins = cell["connections"]
        directions = cell.get("port_directions", {})
        counts["cells"] += 1

        if not kind.startswith("$"):
            problems.append(f"cell {name} of type {kind} is not a Yosys internal cell")
            continue

        # Asynchronous set, reset and load pins reach Q without a clock edge, so
        # they stay in the walk. Clock and reset inputs are left out as sources.
        if kind in FLOPS or GATE_FLOP.match(kind):
            counts["flops"] += 1
            async_pins = FLOP_ASYNC_PINS if kind in FLOPS else GATE_ASYNC_PINS
            if kind.startswith("$_SDFF"):
                async_pins = set()
            inputs = [bit for pin in async_pins & pins.keys() for bit in pins[pin]]
            graph.add(inputs, pins["Q"])
            continue

        if kind in MEM_READ:
            if is_async(cell):
                counts["async_reads"] += 1
                inputs = pins["ADDR"] + pins.get("EN", [])
                graph.add(inputs, pins["DATA"])
                async_reads.setdefault(cell["parameters"]["MEMID"], []).append(pins["DATA"])
            else:
                counts["sync_reads"] += 1
            continue

        if kind in MEM_WRITE:
            if is_async(cell):
                async_writes.append(cell)
            continue

        if kind in MEM_INIT:
            continue

        if kind in ("$mem", "$mem_v2"):
            problems.append(f"cell {name} is a packed memory, run memory_unpack before write_json")
            continue

        # A bitwise cell joins only bits of the same index, apart from the select of a $mux
        if kind in BITWISE:
            per_bit = [pins[pin] for pin in ("A", "B") if pin in pins]
            common = []
            if kind == "$mux":
                common = pins["S"]
            elif kind == "$bwmux":
                per_bit.append(pins["S"])
            if all(len(bits) == len(pins["Y"]) for bits in per_bit):
                for index, driven in enumerate(pins["Y"]):
                    graph.add([bits[index] for bits in per_bit] + common, [driven])
                continue

        # Any other cell counts as combinational from every input bit to every
        # output bit, which can only add paths.
        missing = [pin for pin in pins if pin not in directions]
        if missing:
            problems.append(f"cell {name} of type {kind} has no direction for {', '.join(missing)}")
            continue
        inputs = [bit for pin, bits in pins.items() if directions[pin] == "input" for bit in bits]
        outputs = [bit for pin, bits in pins.items() if directions[pin] != "input" for bit in bits]
        graph.add(inputs, outputs)

    # An asynchronous write shows through every asynchronous read of the same memory
    for cell in async_writes:
        pins = cell["connections"]
        inputs = pins["ADDR"] + pins["DATA"] + pins["EN"]
        for data in async_reads.get(cell["parameters"]["MEMID"], []):
            graph.add(inputs, data)

    return graph, counts, problems


def bit_names(module):
    names = {}
    for name, net in module["netnames"].items():
        rank = (name not in module["ports"], net.get("hide_name", 0), len(name))
        offset = net.get("offset", 0)
        for index, bit in enumerate(net["bits"]):
            if not isinstance(bit, int):
                continue
            label = name if len(net["bits"]) == 1 else f"{name}[{index + offset}]"
            if bit not in names or rank < names[bit][0]:
                names[bit] = (rank, label)
    return {bit: label for bit, (rank, label) in names.items()}


def trace(parent, bit, names):
    hops = []
    while bit is not None:
        label = names.get(bit, f"<bit {bit}>")
        if not hops or hops[-1] != label:
            hops.append(label)
        bit = parent[bit]
    hops.reverse()
    if len(hops) > 12:
        hops = hops[:5] + [f"... {len(hops) - 10} more ..."] + hops[-5:]
    return " -> ".join(hops)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--exclude", nargs="*", default=[], help="clock and reset inputs")
    args = parser.parse_args()

    with open(args.netlist) as handle:
        module = json.load(handle)["modules"][args.top]

    ports = module["ports"]
    inputs = {name: signal_bits(port["bits"]) for name, port in ports.items() if port["direction"] == "input"}
    outputs = {name: signal_bits(port["bits"]) for name, port in ports.items() if port["direction"] != "input"}

    errors = []
    for name in args.exclude:
        if name not in inputs:
            errors.append(f"excluded port {name} is not an input of {args.top}")
    sources = {name: bits for name, bits in inputs.items() if name not in args.exclude}
    if not sources or not outputs:
        errors.append("no input or no output ports to examine")

    graph, counts, problems = build_graph(module)
    errors += problems
    if counts["flops"] == 0:
        errors.append("the netlist has no flops")

    source_bits = sum(len(bits) for bits in sources.values())
    output_bits = sum(len(bits) for bits in outputs.values())
    print(f"{args.top}: {len(sources)} input ports ({source_bits} bits) against "
          f"{len(outputs)} output ports ({output_bits} bits), "
          f"{counts['cells']} cells, {counts['flops']} flops, "
          f"{counts['sync_reads']} clocked and {counts['async_reads']} asynchronous memory reads, "
          f"excluded {' '.join(args.exclude) or 'nothing'}")

    if errors:
        for error in errors:
            print(f"error: {error}")
        return 1

    reached = graph.walk([bit for bits in sources.values() for bit in bits])
    if not any(bit in reached for bits in outputs.values() for bit in bits):
        print("no combinational path from an input to an output")
        return 0

    # Name each pair, with one path per pair
    names = bit_names(module)
    paths = 0
    for source, bits in sources.items():
        parent = graph.walk(bits)
        for target, target_bits in outputs.items():
            hit = [bit for bit in target_bits if bit in parent]
            if hit:
                paths += 1
                print(f"error: {source} reaches {target} ({len(hit)} of {len(target_bits)} bits) "
                      f"through {trace(parent, hit[0], names)}")
    print(f"{paths} combinational input to output paths")
    return 1


if __name__ == "__main__":
    sys.exit(main())
