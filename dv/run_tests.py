#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("-k", "--filter", default="")
    args = parser.parse_args()

    log_dir = ROOT / "build" / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    jobs = [("model/selftest", ["python3", "dv/model/selftest.py"])]
    jobs += [(f"unit/{name}", ["make", "-s", "unit", f"T={name}"]) for name in unit_tests()]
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
        jobs.append((f"top/{name}", ["make", "-s", "top", f"T={case}", f"NAME={name}", f"PLUSARGS={plusargs}"]))
    if top:
        jobs.append(("top/testbench_selftest", ["make", "-s", "top_selftest"]))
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
    waiting = {build: [job for job in jobs if build_of.get(job[0]) == build] for build in builds}
    ready = [(f"build/{build}", ["make", "-s", f"top_build_{build}"]) for build in builds]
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
                build = name.split("/", 1)[1]
                print(f"{'BUILT' if ok else 'NOT BUILT':18s} {'top build ' + build:32s} {seconds:7.1f} s "
                      f"{cpu:7.1f} s cpu  {log.relative_to(ROOT)}", flush=True)
                # the random-traffic cases and the testbench self-test are the longest, so they start
                # first to keep the tail short
                if ok:
                    long = [job for job in waiting[build] if job[0].startswith(("top/random", "top/testbench"))]
                    ready = long + ready + [job for job in waiting[build] if job not in long]
                else:
                    for case, _ in waiting[build]:
                        failed.append(case)
                        print(f"{'FAIL':18s} {case:32s} {0.0:7.1f} s {0.0:7.1f} s cpu  {log.relative_to(ROOT)}",
                              flush=True)

    for name in known_failed:
        print(f"known failing: {name}: {known[name]}")
    for name in failed:
        print(f"unexpected failure: {name}")
    print(f"known issues: {len(known_failed)} listed tests failed as recorded in dv/known_failures.txt")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
