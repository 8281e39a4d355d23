#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


def unit_tests():
    return sorted(p.name for p in (ROOT / "dv" / "unit").iterdir() if (p / f"tb_{p.name}.sv").exists())


def top_tests():
    listing = ROOT / "dv" / "top" / "tests.txt"
    if not listing.exists():
        return []
    tests = []
    for line in listing.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            tests.append(line.split())
    return tests


def known_failures():
    listing = ROOT / "dv" / "known_failures.txt"
    names = {}
    if listing.exists():
        for line in listing.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                names[name] = reason.strip()
    return names


def timed(cmd, log):
    """(passed, wall seconds, processor seconds) of a command and every process it waited for."""
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode == 0, time.time() - start, usage.ru_utime + usage.ru_stime


def run(name, cmd, log_dir):
    log = log_dir / (name.replace("/", "_") + ".log")
    ok, wall, cpu = timed(cmd, log)
    return name, ok, wall, cpu, log


def merge_coverage(data, names, known_failed):
    """merge the data of every test into one file; False when a test that ran left none"""
    files, ok = [], True
    for name in names:
        path = data / (name.replace("/", "_") + ".dat")
        if path.exists():
            files.append(path)
        elif name in known_failed:
            print(f"coverage data missing from known failing test {name}, so the figures leave it out")
        else:
            print(f"coverage data missing: {name}")
            ok = False
    # a case that simulates more than once, as the encode half of a round trip, writes further files
    files += sorted(set(data.glob("*.dat")) - set(files))
    if not files:
        print("no coverage data")
        return False
    merged = data.parent / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files],
                            cwd=ROOT)
    if result.returncode != 0 or not merged.exists():
        print("verilator_coverage could not merge the data")
        return False
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("-k", "--filter", default="")
    parser.add_argument("--coverage", metavar="BUILD", help="build and run every test with coverage in BUILD")
    parser.add_argument("--vflags", default="", help="Verilator flags of the coverage builds")
    parser.add_argument("--verilator", default="verilator", help="Verilator command of the coverage builds")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    # the coverage run builds apart from the test build, and every simulation writes its own data file
    make = ["make", "-s"]
    build = pathlib.Path("build")
    if args.coverage:
        build = pathlib.Path(args.coverage)
        make += [f"BUILD={build}", f"VFLAGS={args.vflags}", f"VERILATOR={args.verilator}",
                 f"TOP_SELFTEST_ARGS=+verilator+coverage+file+{build}/top/selftest/coverage.dat"]
    data = ROOT / build / "dat"
    if args.coverage:
        data.mkdir(parents=True, exist_ok=True)
        for old in list(data.glob("*.dat")) + [data.parent / "merged.dat"]:
            old.unlink(missing_ok=True)

    def cover(name):
        return f"+verilator+coverage+file+{data / name.replace('/', '_')}.dat" if args.coverage else ""

    log_dir = ROOT / build / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)

    # the model's self-test and the top-level tests build each directed case once between them,
    # in a store that lives for this run only
    store = ROOT / build / "cases"
    shutil.rmtree(store, ignore_errors=True)
    os.environ["MH_CASE_CACHE"] = str(store)
    jobs = [("model/selftest", ["python3", "dv/model/selftest.py"])]
    jobs += [(f"unit/{name}", make + ["unit", f"T={name}", f"PLUSARGS={cover(f'unit/{name}')}"])
             for name in unit_tests()]
    top = top_tests()
    build_of = {}
    for entry in top:
        name, case = entry[0], entry[1] if len(entry) > 1 else entry[0]

        # a build=<name> word picks the simulator, the default build otherwise
        builds = [word.split("=", 1)[1] for word in entry[2:] if word.startswith("build=")]
        build_of[f"top/{name}"] = builds[-1] if builds else "default"
        plusargs = " ".join(word for word in entry[2:] if not word.startswith("build="))
        if builds:
            plusargs = (plusargs + f" build={builds[-1]}").strip()
        plusargs = (plusargs + " " + cover(f"top/{name}")).strip()
        jobs.append((f"top/{name}", make + ["top", f"T={case}", f"NAME={name}", f"PLUSARGS={plusargs}"]))
    if top:
        jobs.append(("top/testbench_selftest", make + ["top_selftest"]))
        build_of["top/testbench_selftest"] = "default"
    jobs = [job for job in jobs if args.filter in job[0]]

    known = known_failures()
    passed, failed, known_failed = [], [], []

    def report(name, ok, seconds, cpu, log):
        if ok:
            passed.append(name)
            verdict = "PASS"
        elif name in known:
            known_failed.append(name)
            verdict = "FAIL (known issue)"
        else:
            failed.append(name)
            verdict = "FAIL"
        print(f"{verdict:18s} {name:32s} {seconds:7.1f} s {cpu:7.1f} s cpu  {log.relative_to(ROOT)}", flush=True)

    # each top-level simulator is built once, beside the other tests, and its cases start when
    # it is built; when it does not build, every case on it fails without a rebuild
    builds = sorted({build_of[name] for name, _ in jobs if name.startswith("top/")})
    waiting = {variant: [job for job in jobs if build_of.get(job[0]) == variant] for variant in builds}
    ready = [(f"build/{variant}", make + [f"top_build_{variant}"]) for variant in builds]
    ready += [job for job in jobs if job[0] not in build_of]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        running = set()
        while ready or running:
            while ready and len(running) < args.j:
                name, cmd = ready.pop(0)
                running.add(pool.submit(run, name, cmd, log_dir))
            done, running = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                name, ok, seconds, cpu, log = future.result()
                if not name.startswith("build/"):
                    report(name, ok, seconds, cpu, log)
                    continue
                variant = name.split("/", 1)[1]
                print(f"{'BUILT' if ok else 'NOT BUILT':18s} {'top build ' + variant:32s} {seconds:7.1f} s "
                      f"{cpu:7.1f} s cpu  {log.relative_to(ROOT)}", flush=True)
                # the random-traffic cases and the testbench self-test are the longest, so they start
                # first to keep the tail short
                if ok:
                    long = [job for job in waiting[variant] if job[0].startswith(("top/random", "top/testbench"))]
                    ready = long + ready + [job for job in waiting[variant] if job not in long]
                else:
                    for case, _ in waiting[variant]:
                        failed.append(case)
                        print(f"{'FAIL':18s} {case:32s} {0.0:7.1f} s {0.0:7.1f} s cpu  {log.relative_to(ROOT)}",
                              flush=True)

    # the testbench self-test holds the design in reset and the model self-test runs no RTL, so
    # neither is merged
    coverage_ok = True
    if args.coverage:
        simulated = [name for name, _ in jobs
                     if name.startswith(("unit/", "top/")) and name != "top/testbench_selftest" and name not in failed]
        coverage_ok = merge_coverage(data, simulated, known_failed)
        if (data.parent / "merged.dat").exists():
            checked = subprocess.run([sys.executable, "dv/cover/coverage.py", "report", "--build", str(build),
                                      "--strict", "--uncovered"], cwd=ROOT)
            coverage_ok = coverage_ok and checked.returncode == 0
        print(f"coverage: {'every target met' if coverage_ok else 'FAILED'}")

    for name in known_failed:
        print(f"known failing: {name}: {known[name]}")
    for name in failed:
        print(f"unexpected failure: {name}")
    print(f"known issues: {len(known_failed)} listed tests failed as recorded in dv/known_failures.txt")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not passed or not coverage_ok else 0


if __name__ == "__main__":
    sys.exit(main())
