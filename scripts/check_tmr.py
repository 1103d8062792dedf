#!/usr/bin/env python3
"""Checks in a Yosys JSON netlist that every bit of every triplicated register and reset
synchronizer is three flops."""
import json
import re
import sys
from collections import defaultdict

COPY = re.compile(r"g_(?:copy|sync)\[(\d)\]\.(?:value|stage)_q")
FLOP = re.compile(r"(sg13g2_s?df|\$_S?DFF|\$_ALDFF|\$a?dff)")
INVERTER = re.compile(r"(sg13g2_inv|\$_NOT_)")


def main(path):
    module = json.load(open(path))["modules"]["bz_top"]
    flop_of = {}
    inverter_input = {}
    for name, cell in module["cells"].items():
        connections = cell["connections"]
        if FLOP.match(cell["type"]):
            for port in ("Q", "Q_N"):
                for bit in connections.get(port, []):
                    flop_of[bit] = name
        elif INVERTER.match(cell["type"]):
            output = connections.get("Y", [])
            source = connections.get("A", [])
            if len(output) == 1 and len(source) == 1:
                inverter_input[output[0]] = source[0]

    # a flop mapped with inverted storage drives the register's net through an inverter
    def flop_behind(bit):
        if bit in flop_of:
            return flop_of[bit]
        return flop_of.get(inverter_input.get(bit))

    registers = defaultdict(dict)
    for name, net in module["netnames"].items():
        match = COPY.search(name)
        if match:
            registers[COPY.sub(lambda m: m.group(0).replace(f"[{m.group(1)}]", "[*]"), name)][
                int(match.group(1))] = net["bits"]
    if not registers:
        print("no triplicated registers found in the netlist")
        return 1
    failed = 0
    constant_bits = 0
    total_bits = 0
    for base, copies in sorted(registers.items()):
        if sorted(copies) != [0, 1, 2]:
            print(f"{base}: copies {sorted(copies)} in the netlist")
            failed += 1
            continue
        problems = []
        for bit, nets in enumerate(zip(copies[0], copies[1], copies[2])):
            total_bits += 1
            if all(isinstance(x, str) for x in nets) and len(set(nets)) == 1:
                # all three copies tied to one constant: removed as never changing
                constant_bits += 1
                continue
            flops = [flop_behind(x) for x in nets]
            if None in flops or len(set(flops)) != 3:
                problems.append(bit)
        if problems:
            print(f"{base}: bits {problems} are not three separate flops")
            failed += 1
    print(f"{len(registers)} triplicated registers, {total_bits} bits, "
          f"{constant_bits} constant bits removed in all three copies, "
          f"{failed} registers not kept as three flops")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
