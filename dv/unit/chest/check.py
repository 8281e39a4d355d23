#!/usr/bin/env python3
"""Checks tb_chest outputs against the model's expected results."""
import json
import os
import sys

import numpy as np

# rtl against the model of the same estimator (h in units of 1/16 store unit); the relative
# part of the h bound is taken on the magnitude of the element, because the rounding of the
# complex arithmetic does not split along the real and imaginary parts
H_ABS = 4.0
H_REL = 2e-3
NOISE_REL = 0.03
NOISE_ABS = 2.0
NOISE_EQ_ABS = 8.0
TIMING_ABS = 2.0
# sanity bound of the model-free comparison with the true channel (relative rms error)
TRUE_H_REL = 0.25


def load(build, name, cols):
    path = os.path.join(build, name)
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if data.size == 0:
        return np.zeros((0, cols), dtype=np.int64)
    return data


def stale_trials(job, re, est, late, trials):
    """Phase 5 streams a data symbol overwritten before it is read, phase 6 estimates from an
    overwritten reference symbol; each runs once per trial and must end late every time."""
    slot = job["slot"]
    fails = []
    rows = re[re[:, 1] == slot]
    lt = late[late[:, 1] == slot]
    e = est[est[:, 1] == slot]
    if len(lt) != trials:
        fails.append(f"slot {slot}: {len(lt)} late reports in {trials} trials")
    if len(rows) and rows[:, 5].any():
        fails.append(f"slot {slot}: stream completed from an overwritten symbol")
    if len(rows) > trials * 12 * job["m"]:
        fails.append(f"slot {slot}: {len(rows)} elements, more than one symbol per trial")
    if job["phase"] == 6 and (len(e) or len(rows)):
        fails.append(f"slot {slot}: output from an overwritten reference symbol")
    if job["phase"] == 5:
        if len(e) != trials:
            fails.append(f"slot {slot}: {len(e)} estimate reports in {trials} trials")
        model_nv = min(65535.0, job["noise"])
        for row in e:
            if abs(int(row[2]) - model_nv) > NOISE_REL * model_nv + NOISE_ABS:
                fails.append(f"slot {slot}: noise {row[2]} against model {model_nv:.1f}")
            if abs(int(row[3]) - job["timing"]) > TIMING_ABS:
                fails.append(f"slot {slot}: timing {row[3]} against model {job['timing']:.1f}")
    print(f"slot {slot}: {len(lt)} late reports, {len(e)} estimates and {len(rows)} elements"
          f" in {trials} stale-symbol trials")
    return fails


def main(build):
    exp = json.load(open(os.path.join(build, "chest_expected.json")))
    re = load(build, "re_out.txt", 15)
    est = load(build, "est_out.txt", 4)
    sf = load(build, "sf_out.txt", 4)
    late = load(build, "late_out.txt", 2)
    kill = load(build, "kill_out.txt", 2)
    fails = []

    events = sf[:, 1:].tolist()
    if events != exp["events"]:
        fails.append(f"subframe events {events}, expected {exp['events']}")

    trials = exp["trials"]
    for job in exp["jobs"]:
        if job["phase"] in (5, 6):
            fails += stale_trials(job, re, est, late, trials)
            continue
        slot = job["slot"]
        m = job["m"]
        n = 12 * m
        rows = re[re[:, 1] == slot]
        total = 12 * n
        sym = np.repeat(np.arange(12), n)
        idx = np.tile(np.arange(n), 12)
        y_re = np.array(job["y_re"]).reshape(-1)
        y_im = np.array(job["y_im"]).reshape(-1)
        h_re = np.array(job["h_re"]).reshape(-1)
        h_im = np.array(job["h_im"]).reshape(-1)
        cnt = len(rows)
        phase = job["phase"]
        killed = job["kill_after"] > 0 or phase in (1, 2, 4)
        if phase in (2, 4) and cnt:
            fails.append(f"slot {slot}: {cnt} elements of a job that ended in its estimation")
        if not killed and cnt != total:
            fails.append(f"slot {slot}: {cnt} elements, expected {total}")
            continue
        if cnt > total:
            fails.append(f"slot {slot}: {cnt} elements, more than {total}")
            continue
        s = slice(0, cnt)
        checks = {
            "symbol": rows[:, 2] == sym[s],
            "first": rows[:, 3] == (idx[s] == 0),
            "last": rows[:, 4] == (idx[s] == n - 1),
            "last_job": rows[:, 5] == ((idx[s] == n - 1) & (sym[s] == 11)),
            "y_re": rows[:, 6] == y_re[s],
            "y_im": rows[:, 7] == y_im[s],
            "modulation": rows[:, 11] == job["mod"],
            "c_init": rows[:, 12] == job["c_init"],
            "num_rb": rows[:, 13] == m,
        }
        for name, ok in checks.items():
            if not np.all(ok):
                first_bad = int(np.argmin(ok))
                fails.append(f"slot {slot}: field {name} wrong from element {first_bad}")
        bound_re = H_ABS + H_REL * np.abs(h_re[s] + 1j * h_im[s])
        bound_im = bound_re
        err_re = np.abs(rows[:, 8] - h_re[s])
        err_im = np.abs(rows[:, 9] - h_im[s])
        if np.any(err_re > bound_re) or np.any(err_im > bound_im):
            bad = int(np.argmax((err_re > bound_re) | (err_im > bound_im)))
            fails.append(f"slot {slot}: h off the model at element {bad}: ({rows[bad, 8]}, {rows[bad, 9]})"
                         f" against ({h_re[bad]:.1f}, {h_im[bad]:.1f})")
        model_noise = job["noise"]
        if cnt and np.any(np.abs(4 * rows[:, 10] - model_noise) > NOISE_REL * model_noise + NOISE_EQ_ABS):
            fails.append(f"slot {slot}: element noise {rows[0, 10]}*4 against model {model_noise:.1f}")
        if cnt and phase != 1 and not job["tracks"]:
            print(f"slot {slot}: M={m}, {cnt} elements, largest h error {max(err_re.max(), err_im.max()):.1f},"
                  " no comparison with the true channel, which the smoother cannot follow")
        if cnt and phase != 1 and job["tracks"]:
            true = np.tile(np.array(job["true_h_re"]) + 1j * np.array(job["true_h_im"]), 12)[s]
            got = rows[:, 8] + 1j * rows[:, 9]
            rel = np.sqrt(np.mean(np.abs(got - true) ** 2) / np.mean(np.abs(true) ** 2))
            print(f"slot {slot}: M={m}, {cnt} elements, largest h error {max(err_re.max(), err_im.max()):.1f},"
                  f" rms error against the true channel {rel:.3f}")
            if rel > TRUE_H_REL:
                fails.append(f"slot {slot}: rms error against the true channel {rel:.3f}")
        e = est[est[:, 1] == slot]
        if phase in (0, 3, 7) and len(e) != 1:
            fails.append(f"slot {slot}: {len(e)} estimate reports")
        elif phase in (2, 4) and len(e) != 0:
            fails.append(f"slot {slot}: estimate reported for a job that ended in its estimation")
        elif len(e) == 1:
            nv, tim = int(e[0, 2]), int(e[0, 3])
            model_nv = min(65535.0, model_noise)
            print(f"slot {slot}: noise {nv} (model {model_nv:.1f}, true {job['true_noise']:.1f}),"
                  f" timing {tim} (model {job['timing']:.1f}, first path {job['true_delay']:.1f})")
            if abs(nv - model_nv) > NOISE_REL * model_nv + NOISE_ABS:
                fails.append(f"slot {slot}: noise {nv} against model {model_nv:.1f}")
            if abs(tim - job["timing"]) > TIMING_ABS:
                fails.append(f"slot {slot}: timing {tim} against model {job['timing']:.1f}")
        if job["kill_after"] > 0:
            k = kill[kill[:, 1] == slot]
            if len(k) != 1:
                fails.append(f"slot {slot}: {len(k)} kills issued")
            elif cnt and rows[:, 0].max() >= k[0, 0]:
                fails.append(f"slot {slot}: element after the kill")
            print(f"slot {slot}: killed after {cnt} elements")
        if phase == 2:
            k = kill[kill[:, 1] == slot]
            if len(k) != 1:
                fails.append(f"slot {slot}: {len(k)} kills issued")
            print(f"slot {slot}: killed during its estimation")
        if phase == 4:
            if len(late[late[:, 1] == slot]) != 1:
                fails.append(f"slot {slot}: no late report for the overwritten reference symbol")
            print(f"slot {slot}: late in its estimation")
        if phase == 1:
            lt = late[late[:, 1] == slot]
            if len(lt) != 1:
                fails.append(f"slot {slot}: {len(lt)} late reports, expected 1")
            if cnt >= total or (cnt and rows[:, 5].any()):
                fails.append(f"slot {slot}: stream completed despite the overwrite")
            print(f"slot {slot}: late after {cnt} of {total} elements")
    if len(late) != 2 + 2 * trials:
        fails.append(f"{len(late)} late reports in all, expected {2 + 2 * trials}")
    for f in fails:
        print(f)
    if fails:
        print("TEST FAILED")
        sys.exit(1)
    print("check.py: all checks passed")


if __name__ == "__main__":
    main(sys.argv[1])
