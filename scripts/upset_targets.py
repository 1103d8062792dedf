#!/usr/bin/env python3
"""Upset targets of the elaborated design, as a list and as deposit routines for tb_top."""

import argparse
import json
import os
import re
import sys

FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
    "$aldffe", "$dffsr", "$dffsre", "$ff",
}
LATCH_TYPES = {"$dlatch", "$adlatch", "$dlatchsr", "$sr"}
DRIVER_PREFIX = "$driver$"
WORD_PATTERN = re.compile(r"^(?P<bank>.+)\.g_word\[(?P<word>\d+)\]\.(?P<field>word_q|parity_q)$")
NAME_PATTERN = re.compile(
    r"^[A-Za-z_][A-Za-z0-9_$]*(\[\d+\])*(\.[A-Za-z_][A-Za-z0-9_$]*(\[\d+\])*)*(\[\d+:\d+\])?$")
# a flop that drives part of a variable is named by the variable and its bit range
RANGE_PATTERN = re.compile(r"^(?P<base>.+)\[(?P<high>\d+):(?P<low>\d+)\]$")
# units whose share of the targets the build reports
UNITS = ("u_encoder", "u_store", "u_decoder", "u_dec_store")


def fail(text):
    print(f"upset_targets: {text}", file=sys.stderr)
    sys.exit(1)


def top_module(path):
    with open(path) as handle:
        design = json.load(handle)
    modules = design.get("modules", {})
    if "bz_top" not in modules:
        fail(f"{path} holds no bz_top")
    return modules["bz_top"]


def flops(module):
    """register name and bit count of every flop cell, by the variable it drives"""
    registers = {}
    for name, cell in module["cells"].items():
        kind = cell["type"]
        if kind in LATCH_TYPES:
            fail(f"latch {name} in the design")
        if kind not in FLOP_TYPES:
            continue
        if not name.startswith(DRIVER_PREFIX):
            fail(f"flop cell {name} names no variable")
        register = name[len(DRIVER_PREFIX):]
        width = len(cell["connections"]["Q"])
        if width == 0:
            fail(f"flop {register} without outputs")
        registers[register] = registers.get(register, 0) + width
    return registers


def arrays(module):
    """name, words and width of every memory"""
    found = {}
    for name, cell in module["cells"].items():
        if cell["type"] not in ("$mem_v2", "$mem"):
            continue
        parameters = cell["parameters"]
        memory = parameters["MEMID"].lstrip("\\")
        found[memory] = (int(parameters["SIZE"], 2), int(parameters["WIDTH"], 2))
    return found


def sv_string(text):
    return '"' + text.replace("\\", "\\\\").replace('"', '\\"') + '"'


# flops served by one process
PART_SIZE = 128

SERVER_HEADER = """\
// The routines below hand their request to a server process, one for every PART_SIZE
// flops and one for the memories. The case statements are then compiled once, as many
// small coroutines, and not into every process that calls a routine, which made one
// coroutine of several hundred thousand lines. A caller holds upset_busy from its
// request to its answer, and the server answers in the same time step. Every server
// waits on the one request count, since a condition of its own in each would be
// evaluated in every time step, and a server that was woken late skips a request
// already answered.
typedef enum int {
  UpsetFlip,
  UpsetPeek,
  UpsetWindow
} upset_op_e;

bit upset_busy = 1'b0;
int unsigned upset_requests = 0;
int unsigned upset_answers = 0;
int upset_part;
upset_op_e upset_op;
int upset_index;
int upset_address;
int upset_bit;
logic [63:0] upset_value;

task automatic upset_serve(input int part, input upset_op_e op, input int index,
                           input int address, input int bit_index, output logic [63:0] value);
  while (upset_busy) @(upset_busy);
  upset_busy = 1'b1;
  upset_part = part;
  upset_op = op;
  upset_index = index;
  upset_address = address;
  upset_bit = bit_index;
  upset_requests++;
  wait (upset_answers == upset_requests);
  value = upset_value;
  upset_busy = 1'b0;
endtask

task automatic upset_check_flop(input int index);
  if (index < 0 || index >= UpsetFlops) $fatal(1, "no flop %0d", index);
endtask

task automatic upset_check_memory(input int index);
  if (index < 0 || index >= UpsetMemories) $fatal(1, "no memory %0d", index);
endtask

task automatic upset_flip_flop(input int index, input int bit_index);
  logic [63:0] unused;
  upset_check_flop(index);
  upset_serve(index / UpsetPartSize, UpsetFlip, index, 0, bit_index, unused);
endtask

// value of a register of at most 64 bits, for the repair watch
task automatic upset_peek_flop(input int index, output logic [63:0] value);
  upset_check_flop(index);
  upset_serve(index / UpsetPartSize, UpsetPeek, index, 0, 0, value);
endtask

// the 64 bits around a bit, read before and after a flip to prove it hit that bit
task automatic upset_window_flop(input int index, input int bit_index,
                                 output logic [63:0] value);
  upset_check_flop(index);
  upset_serve(index / UpsetPartSize, UpsetWindow, index, 0, bit_index, value);
endtask

task automatic upset_flip_memory(input int index, input int address, input int bit_index);
  logic [63:0] unused;
  upset_check_memory(index);
  upset_serve(UpsetFlopParts, UpsetFlip, index, address, bit_index, unused);
endtask

task automatic upset_peek_memory(input int index, input int address, output logic [63:0] value);
  upset_check_memory(index);
  upset_serve(UpsetFlopParts, UpsetPeek, index, address, 0, value);
endtask

task automatic upset_window_memory(input int index, input int address, input int bit_index,
                                   output logic [63:0] value);
  upset_check_memory(index);
  upset_serve(UpsetFlopParts, UpsetWindow, index, address, bit_index, value);
endtask
"""


def server(part, flips, peeks, windows, what):
    """one server process: the flip, peek and window cases of one part"""

    def cases(label, entries, missing):
        return [f"  {label}: begin", "    case (upset_index)"] + \
            [f"      {index}: {statement}" for index, statement in entries] + \
            [f"      default: $fatal(1, \"{missing} %0d\", upset_index);", "    endcase", "  end"]

    lines = ["upset_value = 'x;", "case (upset_op)"]
    lines += cases("UpsetFlip", flips, f"no {what}")
    lines += cases("UpsetPeek", peeks, f"no peek of {what}")
    lines += cases("default", windows, f"no window of {what}")
    lines += ["endcase", "upset_answers = upset_requests;"]
    return [
        "initial begin",
        "  forever begin",
        "    @(upset_requests);",
        f"    if (upset_part == {part} && upset_answers != upset_requests) begin",
    ] + ["      " + line for line in lines] + [
        "    end",
        "  end",
        "end",
        "",
    ]


def servers(names, registers, memory_names, memories):
    parts = (len(names) + PART_SIZE - 1) // PART_SIZE
    lines = [
        f"localparam int UpsetPartSize = {PART_SIZE};",
        f"localparam int UpsetFlopParts = {parts};",
        "",
    ]
    lines += SERVER_HEADER.replace("PART_SIZE", str(PART_SIZE)).splitlines()
    lines.append("")
    for part in range(parts):
        flips = []
        peeks = []
        windows = []
        for index in range(part * PART_SIZE, min(len(names), (part + 1) * PART_SIZE)):
            name = names[index]
            bits = RANGE_PATTERN.match(name)
            if bits:
                flips.append((index, f"dut.{bits['base']}[{bits['low']} + upset_bit] ^= 1'b1;"))
            elif registers[name] == 1:
                flips.append((index, f"dut.{name} ^= 1'b1;"))
            else:
                flips.append((index, f"`BZ_UPSET_FLIP(dut.{name}, upset_bit)"))
            if registers[name] <= 64:
                peeks.append((index, f"upset_value = 64'($bits(dut.{name})'(dut.{name}));"))
            windows.append((index, f"`BZ_UPSET_WINDOW(dut.{name}, upset_bit)"))
        lines += server(part, flips, peeks, windows, "flop")
    flips = []
    peeks = []
    windows = []
    for index, name in enumerate(memory_names):
        flips.append((index, f"`BZ_UPSET_FLIP(dut.{name}[upset_address], upset_bit)"))
        if memories[name][1] <= 64:
            peeks.append((index, f"upset_value = 64'(dut.{name}[upset_address]);"))
        windows.append((index, f"`BZ_UPSET_WINDOW(dut.{name}[upset_address], upset_bit)"))
    lines += server(parts, flips, peeks, windows, "memory")
    return lines


def name_checksum(names):
    """the reader's 64-bit FNV-1a hash of the flop names, one line each"""
    checksum = 0xCBF29CE484222325
    for name in names:
        for byte in name.encode() + b"\n":
            checksum = ((checksum ^ byte) * 0x100000001B3) & 0xFFFFFFFFFFFFFFFF
    return checksum


NAME_READER = """\
// flop names from the target list, checked against the widths and memories built in
initial begin : upset_read_list
  int file;
  int flops;
  int memories;
  string line;
  string kind;
  string name;
  string rest;
  int first;
  int second;
  longint unsigned checksum;
  file = $fopen(UpsetListFile, "r");
  if (file == 0) $fatal(1, "cannot open the upset target list %s", UpsetListFile);
  flops = 0;
  memories = 0;
  checksum = 64'hCBF29CE484222325;
  while ($fgets(line, file) > 0) begin
    if ($sscanf(line, "%s", kind) != 1) $fatal(1, "upset target list: empty line");
    // a fourth field or a suffix on a number is a line of another format
    if (kind == "flop" && $sscanf(line, "%s %s %d", kind, name, first) == 3 &&
        $sscanf(line, "%s %s %d %s", kind, name, first, rest) != 4 &&
        flops < UpsetFlops && first == upset_flop_width[flops]) begin
      upset_flop_name[flops] = name;
      for (int i = 0; i < name.len(); i++) checksum = (checksum ^ 64'(name[i])) * 64'h100000001B3;
      checksum = (checksum ^ 64'd10) * 64'h100000001B3;
      upset_flop_bank[flops] = (upset_flop_bank_index[flops] >= 0) ?
          upset_bank_name[upset_flop_bank_index[flops]] : "";
      flops++;
    end else if (kind == "memory" && $sscanf(line, "%s %s %d %d", kind, name, first, second) == 4 &&
                 $sscanf(line, "%s %s %d %d %s", kind, name, first, second, rest) != 5 &&
                 memories < UpsetMemories &&
                 name == upset_memory_name[memories] && first == upset_memory_words[memories] &&
                 second == upset_memory_width[memories]) begin
      memories++;
    end else begin
      $fatal(1, "upset target list: line %s does not match the build", line);
    end
  end
  $fclose(file);
  if (flops != UpsetFlops || memories != UpsetMemories)
    $fatal(1, "upset target list: %0d flops and %0d memories, the build has %0d and %0d", flops,
           memories, UpsetFlops, UpsetMemories);
  if (checksum != UpsetNameChecksum)
    $fatal(1, "upset target list: the flop names are not those of the build");
end
"""


def write_include(path, list_path, registers, memories):
    names = sorted(registers)
    memory_names = sorted(memories)
    index_of = {name: index for index, name in enumerate(names)}
    lines = [
        "// generated by scripts/upset_targets.py from the elaborated design, never edited or committed",
        "",
        "// Coverage is off here, because counters on every case item make this code take",
        "// longer to compile than the whole design.",
        "/* verilator coverage_off */",
        "",
        f"localparam int UpsetFlops = {len(names)};",
        f"localparam int UpsetFlopBits = {sum(registers.values())};",
        f"localparam int UpsetMemories = {len(memory_names)};",
        f"localparam longint UpsetMemoryBits = {sum(w * b for w, b in memories.values())};",
        "",
        "`define BZ_UPSET_FLIP(target, bit_index) target[bit_index] ^= 1'b1;",
        "`define BZ_UPSET_WINDOW(target, bit_index) \\",
        "  upset_value = 64'($bits(target)'(target) >> ((bit_index) / 64 * 64));",
        "",
    ]

    # The flop names are read from the target list at time 0: as over 12,000 string constants
    # they made one initialization function that took longer to compile than the design.
    lines.append(f"localparam string UpsetListFile = {sv_string(list_path)};")
    lines.append(f"localparam longint unsigned UpsetNameChecksum = 64'd{name_checksum(names)};")
    lines.append("string upset_flop_name[UpsetFlops];")
    lines.append("int upset_flop_width[UpsetFlops] = '{")
    lines.append(",\n".join(f"  {registers[name]}" for name in names))
    lines.append("};")

    # working parameter words: bank, word index and the index of the other field
    banks = []
    words = []
    partners = []
    for name in names:
        match = WORD_PATTERN.match(name)
        if match:
            other = "parity_q" if match["field"] == "word_q" else "word_q"
            partner = f"{match['bank']}.g_word[{match['word']}].{other}"
            if partner not in index_of:
                fail(f"{name} has no {other}")
            banks.append(match["bank"])
            words.append(int(match["word"]))
            partners.append(index_of[partner])
        else:
            banks.append("")
            words.append(-1)
            partners.append(-1)
    bank_names = sorted(set(bank for bank in banks if bank))
    bank_index = {bank: index for index, bank in enumerate(bank_names)}
    lines.append(f"localparam int UpsetBanks = {len(bank_names)};")
    lines.append("string upset_bank_name[UpsetBanks] = '{")
    lines.append(",\n".join(f"  {sv_string(bank)}" for bank in bank_names))
    lines.append("};")
    lines.append("int upset_flop_bank_index[UpsetFlops] = '{")
    lines.append(",\n".join(f"  {bank_index[bank] if bank else -1}" for bank in banks))
    lines.append("};")
    lines.append("string upset_flop_bank[UpsetFlops];")
    lines.append("int upset_flop_word[UpsetFlops] = '{")
    lines.append(",\n".join(f"  {word}" for word in words))
    lines.append("};")
    lines.append("int upset_flop_partner[UpsetFlops] = '{")
    lines.append(",\n".join(f"  {partner}" for partner in partners))
    lines.append("};")
    lines.append("")

    lines.append("string upset_memory_name[UpsetMemories] = '{")
    lines.append(",\n".join(f"  {sv_string(name)}" for name in memory_names))
    lines.append("};")
    lines.append("int upset_memory_words[UpsetMemories] = '{")
    lines.append(",\n".join(f"  {memories[name][0]}" for name in memory_names))
    lines.append("};")
    lines.append("int upset_memory_width[UpsetMemories] = '{")
    lines.append(",\n".join(f"  {memories[name][1]}" for name in memory_names))
    lines.append("};")
    lines.append("")

    lines.extend(NAME_READER.splitlines())
    lines.append("")
    lines.extend(servers(names, registers, memory_names, memories))
    lines.append("`undef BZ_UPSET_FLIP")
    lines.append("`undef BZ_UPSET_WINDOW")
    lines.append("/* verilator coverage_on */")

    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flops", required=True, help="netlist of the synthesized design")
    parser.add_argument("--arrays", required=True, help="netlist of the simulation model")
    parser.add_argument("--list", required=True)
    parser.add_argument("--include", required=True)
    arguments = parser.parse_args()

    shipped = flops(top_module(arguments.flops))
    simulated_module = top_module(arguments.arrays)
    simulated = flops(simulated_module)
    memories = arrays(simulated_module)

    # every shipped flop must be reachable in the simulation model
    missing = sorted(set(shipped) - set(simulated))
    if missing:
        fail(f"{len(missing)} flops not in the simulation model, first {missing[0]}")
    for name, width in shipped.items():
        if simulated[name] != width:
            fail(f"{name} is {width} bits shipped and {simulated[name]} simulated")
    for name in list(shipped) + list(memories):
        if not NAME_PATTERN.match(name):
            fail(f"cannot refer to {name}")
    if not shipped:
        fail("no flops found")
    if not memories:
        fail("no memories found")

    with open(arguments.list, "w") as handle:
        for name in sorted(shipped):
            handle.write(f"flop {name} {shipped[name]}\n")
        for name in sorted(memories):
            words, width = memories[name]
            handle.write(f"memory {name} {words} {width}\n")
    write_include(arguments.include, os.path.abspath(arguments.list), shipped, memories)
    simulation_only = len(set(simulated) - set(shipped))
    print(f"upset targets: {len(shipped)} flop registers of {sum(shipped.values())} bits, "
          f"{len(memories)} memories of {sum(w * b for w, b in memories.values())} bits, "
          f"{simulation_only} simulation-only registers left out")
    for unit in UNITS:
        flop_bits = sum(width for name, width in shipped.items() if name.startswith(unit + "."))
        memory_bits = sum(words * width for name, (words, width) in memories.items()
                          if name.startswith(unit + "."))
        print(f"upset targets in {unit}: {flop_bits} flop bits, {memory_bits} memory bits")


if __name__ == "__main__":
    main()
