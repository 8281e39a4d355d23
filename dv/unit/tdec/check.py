#!/usr/bin/env python3
import json
import os
import sys

# 400 Mb/s at K = 6,144 with the full engine count
PERIOD_LIMIT = 6134
PERIOD_ENGINES = 16


def bit_difference(expected, seen):
    for word in range(0, min(len(expected), len(seen)), 4):
        a = int(expected[word:word + 4], 16)
        b = int(seen[word:word + 4], 16)
        if a != b:
            bit = ((a ^ b) & -(a ^ b)).bit_length() - 1
            return 4 * word + bit, (a >> bit) & 1, (b >> bit) & 1
    return None


def main():
    build = sys.argv[1]
    with open(os.path.join(build, "tdec_expect.json")) as f:
        blocks = json.load(f)
    outputs = {}
    errors = {}
    injected = []
    not_injected = {}
    failures = []
    with open(os.path.join(build, "tdec_out.txt")) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "INJECT":
                injected.append(fields[1])
                continue
            if fields[0] == "NOINJECT":
                not_injected[int(fields[2])] = fields[1]
                continue
            index = int(fields[0])
            if fields[1] == "OUT":
                if index in outputs:
                    failures.append("block %d: output twice" % index)
                crc_ok, all_zero, iterations, cycle, beats = (int(x) for x in fields[2:7])
                words = fields[7] if len(fields) > 7 else ""
                outputs[index] = (crc_ok, all_zero, iterations, cycle, beats, words)
            elif fields[1] == "ERR":
                errors.setdefault(index, []).append(int(fields[2]))
            else:
                failures.append("unparsed line: %s" % line.strip())

    mismatches = 0
    for index, block in enumerate(blocks):
        case = "block %d %s: K=%d P=%d (f1, f2)=(%d, %d) seed %d cap %d scale %d early %d" % (
            index, block["name"], block["k"], block["p"], block["f1"], block["f2"],
            block["seed"], block["cap"], block["scale"], block["early"])
        outcome = block["outcome"]
        seen_out = outputs.get(index)
        seen_err = errors.get(index, [])
        if index in not_injected:
            # the netlist build cannot reach the copy, so the block runs without its fault
            print("%s: %s injection left out, outcome NOT CHECKED" % (case, not_injected[index]))
            continue
        if outcome == "KILL":
            if seen_out or seen_err:
                failures.append("%s: killed, but seen %s" % (
                    case, "output" if seen_out else "error %s" % seen_err))
            continue
        if outcome.startswith("ERR"):
            reason = int(outcome.split()[1])
            if seen_err != [reason] or seen_out:
                failures.append("%s: expected error reason %d only, seen errors %s%s" % (
                    case, reason, seen_err, " and output" if seen_out else ""))
            continue
        if seen_err:
            failures.append("%s: expected output, seen error %s" % (case, seen_err))
            continue
        if seen_out is None:
            failures.append("%s: expected output, none seen" % case)
            continue
        crc_ok, all_zero, iterations, _, beats, words = seen_out
        expected_words = block["hard"]
        if len(words) != len(expected_words) or beats != len(expected_words) // 4:
            failures.append("%s: %d beats, expected %d" % (case, beats, len(expected_words) // 4))
            continue
        problems = []
        difference = bit_difference(expected_words, words)
        if difference:
            wrong = sum(bin(int(a, 16) ^ int(b, 16)).count("1") for a, b in zip(
                [expected_words[i:i + 4] for i in range(0, len(words), 4)],
                [words[i:i + 4] for i in range(0, len(words), 4)]))
            problems.append("decision bit %d expected %d seen %d (%d bits differ)" % (
                difference[0], difference[1], difference[2], wrong))
        if iterations != block["iterations"]:
            problems.append("iterations expected %d seen %d (model stops after half-iteration %d)"
                            % (block["iterations"], iterations, block["halves"]))
        if crc_ok != block["crc_ok"]:
            problems.append("crc_ok expected %d seen %d" % (block["crc_ok"], crc_ok))
        if all_zero != block["all_zero"]:
            problems.append("all_zero expected %d seen %d" % (block["all_zero"], all_zero))
        if problems:
            mismatches += 1
            failures.append("%s: %s" % (case, "; ".join(problems)))

    # blocks leave in order
    order = sorted(outputs)
    cycles = [outputs[i][3] for i in order]
    if cycles != sorted(cycles):
        failures.append("blocks left out of order: %s" % order)
    expected_injections = {"input": 0, "ext": 0, "sys": 0}
    for block in blocks:
        for memory, count in block["injections"].items():
            expected_injections[memory] += count
    seen_injections = {memory: 0 for memory in expected_injections}
    for memory in injected + list(not_injected.values()):
        seen_injections[memory] += 1
    if seen_injections != expected_injections:
        failures.append("parity injections acknowledged: %s, expected %s" % (
            seen_injections, expected_injections))

    # steady-state period, back to back at six iterations without early stop
    groups = {}
    for index, block in enumerate(blocks):
        if block["group"]:
            groups.setdefault(block["group"], []).append(index)
    print("%6s %3s %5s %10s %13s %12s" % ("K", "P", "M", "cycles", "cycles/step", "f1, f2"))
    for group in sorted(groups, key=lambda name: (int(name.split("/")[0]), name)):
        members = groups[group]
        done = [outputs[i][3] for i in members if i in outputs]
        k = blocks[members[0]]["k"]
        p = blocks[members[0]]["p"]
        if len(done) != len(members):
            failures.append("K=%d: %d of %d period blocks missing" % (
                k, len(members) - len(done), len(members)))
            continue
        # the first block carries its own load, the later ones run back to back
        period = max(b - a for a, b in zip(done[1:], done[2:]))
        table = "%d, %d" % (blocks[members[0]]["f1"], blocks[members[0]]["f2"])
        print("%6d %3d %5d %10d %13.2f %12s" % (k, p, k // p, period, period / k, table))
        if k == 6144 and p == PERIOD_ENGINES and period > PERIOD_LIMIT:
            failures.append("K=6144 (f1, f2 = %s): %d cycles per block at six iterations, limit %d"
                            % (table, period, PERIOD_LIMIT))

    decoded = sum(1 for b in blocks if b["outcome"] == "OUT")
    print("%d blocks at %d engines, %d with output compared to the fixed-point model, "
          "%d mismatches" % (len(blocks), blocks[0]["engines"], decoded, mismatches))
    for failure in failures:
        print("FAIL", failure)
    if failures:
        print("check.py: TEST FAILED")
        sys.exit(1)
    print("check.py: all blocks match the fixed-point model")


if __name__ == "__main__":
    main()
