#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import csv
import importlib.util
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
GENERATED = re.compile(r"(_table_pkg|_twiddle_pkg|_nco_pkg)\.sv$")
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def test_list():
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv" / "run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    return runner.unit_tests(), runner.top_tests()


def run(name, cmd, log):
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return name, result.returncode == 0, time.time() - start


def run_tests(args):
    build = ROOT / args.build
    data = build / "dat"
    logs = build / "logs"
    data.mkdir(parents=True, exist_ok=True)
    logs.mkdir(parents=True, exist_ok=True)
    for old in data.glob("*.dat"):
        old.unlink()
    common = ["make", "-s", f"BUILD={args.build}", f"VFLAGS={args.vflags}", f"VERILATOR={args.verilator}"]
    units, tops = test_list()

    units_jobs = []
    for name in units:
        plusargs = f"+verilator+coverage+file+{data}/unit_{name}.dat"
        units_jobs.append((f"unit/{name}", common + ["unit", f"T={name}", f"PLUSARGS={plusargs}"]))
    top_jobs = {}
    for entry in tops:
        name, case = entry[0], entry[1] if len(entry) > 1 else entry[0]
        words = entry[2:]
        variant = [w.split("=", 1)[1] for w in words if w.startswith("build=")]
        plusargs = " ".join(words + [f"+verilator+coverage+file+{data}/top_{name}.dat"])
        top_jobs.setdefault(variant[-1] if variant else "default", []).append(
            (f"top/{name}", common + ["top", f"T={case}", f"NAME={name}", f"PLUSARGS={plusargs}"]))
    units_jobs = [job for job in units_jobs if args.filter in job[0]]
    for variant in top_jobs:
        top_jobs[variant] = [job for job in top_jobs[variant] if args.filter in job[0]]
    jobs = units_jobs + [job for variant in top_jobs for job in top_jobs[variant]]

    # each top-level simulator is built once, beside the unit tests; its cases follow
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        pending = set()
        for variant, cases in top_jobs.items():
            if cases:
                future = pool.submit(run, f"build/{variant}", common + [f"top_build_{variant}"],
                                     logs / f"top_build_{variant}.log")
                future.cases = cases
                pending.add(future)
        for name, cmd in units_jobs:
            pending.add(pool.submit(run, name, cmd, logs / (name.replace("/", "_") + ".log")))
        while pending:
            done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name, ok, seconds = future.result()
                print(f"{'PASS' if ok else 'FAIL':5s} {name:32s} {seconds:7.1f} s", flush=True)
                if not ok:
                    failed.append(name)
                for case, cmd in getattr(future, "cases", []):
                    if ok:
                        pending.add(pool.submit(run, case, cmd, logs / (case.replace("/", "_") + ".log")))
                    else:
                        failed.append(case)

    # every run must leave its data file
    expected = [data / (name.replace("/", "_") + ".dat") for name, _ in jobs]
    missing = [path.name for path in expected if not path.exists()]
    for name in missing:
        print(f"missing coverage data: {name}")
    if expected and not missing:
        merged = build / "merged.dat"
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in expected],
                       cwd=ROOT, check=True)
    for name in failed:
        print(f"failed: {name}")
    return 1 if failed or missing or not expected else 0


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
        source, pattern, count = row[0], row[1], int(row[2])
        found = [number for number, text in enumerate((ROOT / source).read_text().splitlines(), 1)
                 if text.strip().startswith(pattern)]
        if not found:
            raise SystemExit(f"exclusion not found: {source}: {pattern}")
        excluded.update((source, number + offset) for number in found for offset in range(count))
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
    parser.add_argument("command", choices=["run", "report"])
    parser.add_argument("--build", default="build/cover")
    parser.add_argument("--vflags", default="")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("-k", "--filter", default="")
    parser.add_argument("--strict", action="store_true", help="fail when a unit is below target")
    parser.add_argument("--uncovered", action="store_true", help="write the uncovered lines and branches")
    args = parser.parse_args()
    return run_tests(args) if args.command == "run" else report(args)


if __name__ == "__main__":
    sys.exit(main())
