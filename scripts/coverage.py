#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points from Verilator
coverage data files."""
import argparse
import re
import sys
from collections import defaultdict

FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")

# cover points named in the test plan: ``cov_<name>`` for a cover property and
# ``<covergroup>.<coverpoint>.<bin>`` for a bin, where bin[a..b] stands for each index
PLAN_POINT = re.compile(r"``(cov_[a-z0-9_]+|[a-z0-9_]+\.[a-z0-9_]+\.[a-z0-9_]+(?:\[[0-9.]+\])?)``")


def records(paths):
    for path in paths:
        for line in open(path, encoding="latin-1"):
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            yield dict(FIELD.findall(key)), int(count)


def load(paths):
    points = defaultdict(int)
    for fields, count in records(paths):
        if fields.get("t") not in ("line", "branch"):
            continue
        if not fields.get("f", "").startswith("rtl/"):
            continue
        point = (fields["f"], int(fields["l"]), fields["t"], fields.get("n", ""), fields.get("o", ""))
        points[point] += count
    return points


def cover_name(fields):
    """Name of a user cover point: the label of a cover property, or covergroup.coverpoint.bin
    (Verilator prefixes the covergroups of classes with __vlAnonCG_)."""
    if fields.get("t") == "covergroup":
        return re.sub(r"^__vlAnonCG_", "", fields.get("h", ""))
    label = fields.get("o", "")
    if label and label != "cover":
        return label
    return f"{fields.get('f', '?')}:{fields.get('l', '?')}"


def load_cover_points(paths):
    points = defaultdict(int)
    for fields, count in records(paths):
        if fields.get("t") in ("user", "covergroup"):
            points[cover_name(fields)] += count
    return points


def plan_points(path):
    """Names of the plan's cover points, each once, in the order they first appear."""
    names = {}
    for token in PLAN_POINT.findall(open(path, encoding="utf-8").read()):
        expanded = re.fullmatch(r"(.*)\[(\d+)\.\.(\d+)\]", token)
        if expanded:
            stem, low, high = expanded.group(1), int(expanded.group(2)), int(expanded.group(3))
            for i in range(low, high + 1):
                names.setdefault(f"{stem}[{i}]")
        else:
            names.setdefault(token)
    return list(names)


def report_cover_points(files, plan, outside):
    """Prints every cover point with its hits and returns the number of failures: points never
    hit and points of the plan missing from the data. A point hit only by tests that run from
    the build without coverage is listed with its reason instead."""
    points = load_cover_points(files)
    planned = plan_points(plan)
    failures = 0
    if not points:
        print("no cover points found in the coverage data")
        failures += 1
    if not planned:
        print(f"no cover points found in {plan}")
        failures += 1
    for name, count in sorted(points.items()):
        print(f"{count:9d}  {name}")
    never = [name for name, count in sorted(points.items()) if count == 0 and name not in outside]
    for name, reason in sorted(outside.items()):
        print(f"outside the coverage build {name}: {reason}")
    missing = [name for name in planned if name not in points]
    unplanned = [name for name in sorted(points) if name not in planned]
    for name in never:
        print(f"never hit {name}")
    for name in missing:
        print(f"missing from the coverage data {name}")
    for name in unplanned:
        print(f"not in the test plan {name}")
    hit = sum(1 for count in points.values() if count)
    print(f"cover points: {hit} of {len(points)} hit, {len(outside)} outside the coverage build, "
          f"{len(missing)} of the {len(planned)} in the test plan missing from the data")
    return failures + len(never) + len(missing)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--outside", required=True)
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
    outside = {}
    for line in open(args.outside):
        line = line.strip()
        if line and not line.startswith("#"):
            name, reason = line.split(None, 1)
            outside[name] = reason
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
    cover_failures = report_cover_points(args.files, args.plan, outside)
    return 0 if share >= args.minimum and cover_failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
