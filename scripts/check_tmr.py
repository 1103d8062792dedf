#!/usr/bin/env python3
"""Checks in a Yosys JSON netlist that every bit of every triplicated register is three flops."""
import json
import re
import sys
from collections import defaultdict

COPY = re.compile(r"g_copy\[(\d)\]\.value_q")


def main(path):
    module = json.load(open(path))["modules"]["bz_top"]
    flop_outputs = set()
    for cell in module["cells"].values():
        if "dff" in cell["type"].lower():
            for port, bits in cell["connections"].items():
                if port in ("Q", "Q_N"):
                    flop_outputs.update(b for b in bits if isinstance(b, int))
    copies = defaultdict(lambda: [0, 0, 0])
    widths = {}
    for name, net in module["netnames"].items():
        match = COPY.search(name)
        if not match:
            continue
        base = COPY.sub("g_copy[*].value_q", name)
        bits = [b for b in net["bits"] if isinstance(b, int)]
        widths[base] = len(net["bits"])
        copies[base][int(match.group(1))] = sum(1 for b in bits if b in flop_outputs)
    if not copies:
        print("no triplicated registers found in the netlist")
        return 1
    bad = [(base, count) for base, count in copies.items()
           if count != [widths[base]] * 3]
    for base, count in bad:
        print(f"not triplicated: {base} width {widths[base]} flops per copy {count}")
    total = sum(widths.values())
    print(f"{len(copies)} triplicated registers, {total} bits, {len(bad)} not kept as three flops")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
