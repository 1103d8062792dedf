#!/usr/bin/env python3
"""Line and branch coverage of the RTL from Verilator coverage data files."""
import argparse
import re
import sys
from collections import defaultdict

FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")


def load(paths):
    points = defaultdict(int)
    for path in paths:
        for line in open(path, encoding="latin-1"):
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(FIELD.findall(key))
            if fields.get("t") not in ("line", "branch"):
                continue
            if not fields.get("f", "").startswith("rtl/"):
                continue
            point = (fields["f"], int(fields["l"]), fields["t"], fields.get("n", ""), fields.get("o", ""))
            points[point] += int(count)
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    excluded = {}
    for line in open(args.exclusions):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, reason = line.split(None, 1)
        file, number = where.rsplit(":", 1)
        excluded[(file, int(number))] = reason
    points = load(args.files)
    if not points:
        print("no RTL coverage points found")
        return 1
    per_file = defaultdict(lambda: [0, 0])
    missed = []
    for (file, number, kind, _, _), count in sorted(points.items()):
        if (file, number) in excluded:
            continue
        per_file[file][1] += 1
        if count:
            per_file[file][0] += 1
        else:
            missed.append(f"{file}:{number} {kind}")
    hit = sum(h for h, _ in per_file.values())
    total = sum(t for _, t in per_file.values())
    for file, (h, t) in sorted(per_file.items()):
        print(f"{100.0 * h / t:6.1f}%  {h:5d}/{t:<5d} {file}")
    for item in missed:
        print(f"missed {item}")
    share = 100.0 * hit / total
    print(f"line and branch coverage of rtl/: {share:.1f}% ({hit}/{total}), "
          f"{len(excluded)} exclusions, minimum {args.minimum:.0f}%")
    return 0 if share >= args.minimum else 1


if __name__ == "__main__":
    sys.exit(main())
