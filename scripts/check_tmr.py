#!/usr/bin/env python3
"""Checks in a Yosys JSON netlist that every bit of every triplicated register and reset
synchronizer is three flops."""
import argparse
import json
import re
import sys
from collections import defaultdict

COPY = re.compile(r"g_(?:copy|sync)\[(\d)\]\.(?:value|stage)_q")
FLOP = re.compile(r"(sg13g2_s?df|\$_S?DFF|\$_ALDFF|\$a?dff)")
INVERTER = re.compile(r"(sg13g2_inv|\$_NOT_)")
BUFFER = re.compile(r"(sg13g2_buf|\$_BUF_)")
SPLIT_BIT = re.compile(r"\[(\d+)\]$")
TIE = {"sg13g2_tielo": ("L_LO", "0"), "sg13g2_tiehi": ("L_HI", "1")}


def main(path, top, allow_none, expected):
    module = json.load(open(path))["modules"][top]
    flop_of = {}
    inverter_input = {}
    buffer_input = {}
    tie_value = {}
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
        elif BUFFER.match(cell["type"]):
            output = connections.get("X", connections.get("Y", []))
            source = connections.get("A", [])
            if len(output) == 1 and len(source) == 1:
                buffer_input[output[0]] = source[0]
        elif cell["type"] in TIE:
            port, value = TIE[cell["type"]]
            for bit in connections.get(port, []):
                tie_value[bit] = value

    # constants reach the netlist as tie cells, some behind buffers
    def constant(bit):
        while bit in buffer_input:
            bit = buffer_input[bit]
        return bit if isinstance(bit, str) else tie_value.get(bit)

    # a flop mapped with inverted storage drives the register's net through an inverter
    def flop_behind(bit):
        if bit in flop_of:
            return flop_of[bit]
        return flop_of.get(inverter_input.get(bit))

    # registers[base][copy][bit] is a net bit; a split net carries its bit in its name
    registers = defaultdict(lambda: defaultdict(dict))
    for name, net in module["netnames"].items():
        # private names are intermediate nets that only quote a register's name
        match = COPY.search(name)
        if not match or name.startswith("$"):
            continue
        base = COPY.sub(lambda m: m.group(0).replace(f"[{m.group(1)}]", "[*]"), name)
        split = SPLIT_BIT.search(base)
        if split and len(net["bits"]) == 1 and split.start() >= match.end():
            registers[base[:split.start()]][int(match.group(1))][int(split.group(1))] = \
                net["bits"][0]
        else:
            for bit, value in enumerate(net["bits"]):
                registers[base][int(match.group(1))][bit] = value
    if not registers:
        print(f"no triplicated registers found in {top}")
        return 0 if allow_none else 1
    failed = 0
    constant_bits = 0
    total_bits = 0
    for base, copies in sorted(registers.items()):
        if sorted(copies) != [0, 1, 2] or not copies[0].keys() == copies[1].keys() == copies[2].keys():
            print(f"{base}: copies {sorted(copies)} or their bits differ in the netlist")
            failed += 1
            continue
        problems = []
        for bit in sorted(copies[0]):
            nets = [copies[k][bit] for k in range(3)]
            total_bits += 1
            values = [constant(x) for x in nets]
            if None not in values and len(set(values)) == 1:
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

    # registers and bits below each instance that must hold some, so that a unit whose
    # registers lost their names cannot pass unseen
    missing = 0
    for instance in expected:
        bases = [base for base in registers if base.startswith(instance + ".")]
        bits = sum(len(registers[base][0]) for base in bases)
        print(f"{instance}: {len(bases)} triplicated registers, {bits} bits")
        if not bases:
            print(f"{instance}: no triplicated registers found")
            missing += 1
    return 1 if failed or missing else 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top", nargs="?", default="bz_top")
    parser.add_argument("--allow-none", action="store_true",
                        help="pass a unit that has no triplicated registers")
    parser.add_argument("--expect", action="append", default=[], metavar="INSTANCE",
                        help="instance below the top that must hold triplicated registers")
    arguments = parser.parse_args()
    sys.exit(main(arguments.netlist, arguments.top, arguments.allow_none, arguments.expect))
