#!/usr/bin/env python3
import argparse
import collections
import csv
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
GENERATED = re.compile(r"(_table_pkg|_twiddle_pkg|_nco_pkg)\.sv$")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def read_points(path):
    points = []
    for raw in open(path, "rb"):
        if not raw.startswith(b"C '"):
            continue
        text, _, count = raw.decode("latin-1").rstrip("\n").rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in text[3:].split("\x01") if "\x02" in item)
        points.append((fields, int(count)))
    if not points:
        raise SystemExit(f"no coverage points in {path}")
    return points


def expand(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def load_exclusions(path):
    """(file, line number) pairs of the exclusion table in the coverage README"""
    rows = []
    lines = path.read_text().splitlines()
    inside = False
    for line in lines:
        if line.startswith(".. csv-table:: Exclusions"):
            inside = True
            continue
        if inside:
            if line and not line.startswith(" "):
                break
            text = line.strip()
            if text and not text.startswith(":"):
                rows.append(text)
    excluded = set()
    for row in csv.reader(rows, skipinitialspace=True):
        if len(row) < 4 or row[0] == "file":
            continue
        # a count such as -1+3 starts one line above the matched line
        source, pattern = row[0], row[1]
        start, _, count = row[2].rpartition("+")
        first, count = int(start or 0), int(count)
        found = [number for number, text in enumerate((ROOT / source).read_text().splitlines(), 1)
                 if text.strip().startswith(pattern)]
        if not found:
            raise SystemExit(f"exclusion not found: {source}: {pattern}")
        excluded.update((source, number + first + offset) for number in found for offset in range(count))
    return excluded


def report(args):
    merged = ROOT / args.build / "merged.dat"
    if not merged.exists():
        print(f"coverage data missing: {merged.relative_to(ROOT)}")
        return 1
    points = read_points(merged)
    excluded = load_exclusions(ROOT / "dv" / "cover" / "README.rst")

    # lines and branches merged over instances, files of each unit
    lines = {}
    branches = collections.defaultdict(int)
    user = collections.defaultdict(int)
    for fields, count in points:
        source = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user" and source.startswith("dv/cover/"):
            user[fields.get("o", "")] += count
            continue
        if not source.startswith("rtl/") or GENERATED.search(source) or kind not in ("line", "branch"):
            continue
        if kind == "branch":
            branches[(source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count
        for number in expand(fields.get("S", fields["l"])):
            lines[(source, number)] = max(lines.get((source, number), 0), count)

    # an excluded line or branch leaves the total unless a test reaches it
    units = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    stale = set()
    for (source, number), count in lines.items():
        unit = units[source.split("/")[1]]
        if count == 0 and (source, number) in excluded:
            unit[4] += 1
            continue
        stale.update([(source, number)] if (source, number) in excluded else [])
        unit[0] += count > 0
        unit[1] += 1
    for (source, number, _, _), count in branches.items():
        unit = units[source.split("/")[1]]
        if count == 0 and (source, number) in excluded:
            unit[5] += 1
            continue
        unit[2] += count > 0
        unit[3] += 1

    status = 0
    print(f"{'unit':8s} {'lines':>13s} {'%':>6s} {'branches':>11s} {'%':>6s} {'excluded':>9s}")
    for name in sorted(units):
        hit, total, bhit, btotal, lines_out, branches_out = units[name]
        line_pct = 100.0 * hit / total if total else 100.0
        branch_pct = 100.0 * bhit / btotal if btotal else 100.0
        low = line_pct < LINE_TARGET or branch_pct < BRANCH_TARGET
        print(f"{name:8s} {hit:6d}/{total:<6d} {line_pct:6.1f} {bhit:5d}/{btotal:<5d} {branch_pct:6.1f}"
              f" {lines_out:4d}/{branches_out:<4d}{'  below target' if low else ''}")
        if low and args.strict:
            status = 1
    open_branches = {(source, number) for (source, number, _, _), count in branches.items() if count == 0}
    for source, number in sorted(stale - open_branches):
        print(f"note: excluded line reached by a test: {source}:{number}")

    if args.uncovered:
        with open(ROOT / args.build / "uncovered.txt", "w") as handle:
            for (source, number), count in sorted(lines.items()):
                if count == 0 and (source, number) not in excluded:
                    handle.write(f"{source} {number} line\n")
            for (source, number, column, comment), count in sorted(branches.items()):
                if count == 0 and (source, number) not in excluded:
                    handle.write(f"{source} {number} branch {comment} col {column}\n")

    required = [line.split("#", 1)[0].strip() for line in
                (ROOT / "dv" / "cover" / "points.txt").read_text().splitlines()]
    required = [name for name in required if name]
    print()
    print(f"{'cover point':40s} {'hits':>10s}")
    for name in required:
        count = user.get(name)
        if count is None:
            print(f"{name:40s} {'missing':>10s}")
            status = 1
        else:
            print(f"{name:40s} {count:10d}{'  ZERO' if count == 0 else ''}")
            if count == 0:
                status = 1
    for name in sorted(set(user) - set(required)):
        print(f"{name:40s} {user[name]:10d}  (not in points.txt)")
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["report"])
    parser.add_argument("--build", default="build/cover")
    parser.add_argument("--strict", action="store_true", help="fail when a unit is below target")
    parser.add_argument("--uncovered", action="store_true", help="write the uncovered lines and branches")
    args = parser.parse_args()
    return report(args)


if __name__ == "__main__":
    sys.exit(main())
