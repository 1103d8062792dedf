#!/usr/bin/env python3
"""Checks in a Yosys JSON netlist that every bit of every triplicated register is three flops."""
import json
import re
import sys
from collections import defaultdict

COPY = re.compile(r"g_copy\[(\d)\]\.value_q")
FLOP = re.compile(r"(sg13g2_s?df|\$_S?DFF|\$_ALDFF|\$a?dff)")


def main(path):
    module = json.load(open(path))["modules"]["bz_top"]
    flop_outputs = set()
    for cell in module["cells"].values():
        if FLOP.match(cell["type"]):
            for port, bits in cell["connections"].items():
                if port in ("Q", "Q_N"):
                    flop_outputs.update(b for b in bits if isinstance(b, int))
    registers = defaultdict(dict)
    for name, net in module["netnames"].items():
        match = COPY.search(name)
        if match:
            registers[COPY.sub("g_copy[*].value_q", name)][int(match.group(1))] = net["bits"]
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
        for bit, (a, b, c) in enumerate(zip(copies[0], copies[1], copies[2])):
            total_bits += 1
            if all(isinstance(x, str) for x in (a, b, c)) and a == b == c:
                # all three copies tied to one constant: removed as never changing
                constant_bits += 1
                continue
            if len({a, b, c}) != 3 or not all(x in flop_outputs for x in (a, b, c)):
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
