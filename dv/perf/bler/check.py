#!/usr/bin/env python3
import json
import math
import os
import sys

TARGET_BLER = 0.15
BLOCKS = 300
MAX_ERRORS = 45
CONFIDENCE = 0.95


def binomial_cdf(errors, blocks, p):
    return sum(math.comb(blocks, i) * p ** i * (1.0 - p) ** (blocks - i) for i in range(errors + 1))


def clopper_pearson(errors, blocks, confidence=CONFIDENCE):
    tail = (1.0 - confidence) / 2.0

    def solve(target, count):
        # the cdf falls as p rises
        low, high = 0.0, 1.0
        for _ in range(60):
            middle = (low + high) / 2.0
            if binomial_cdf(count, blocks, middle) > target:
                low = middle
            else:
                high = middle
        return (low + high) / 2.0

    lower = 0.0 if errors == 0 else solve(1.0 - tail, errors - 1)
    upper = 1.0 if errors == blocks else solve(tail, errors)
    return lower, upper


def unpack(text, k):
    bits = []
    for i in range(0, len(text), 4):
        value = int(text[i:i + 4], 16)
        bits += ["1" if (value >> j) & 1 else "0" for j in range(16)]
    return "".join(bits[:k])


def main():
    build = sys.argv[1]
    with open(os.path.join(build, "bler_expect.json")) as f:
        expect = json.load(f)
    k = expect["k"]
    sent = expect["sent"]
    reference = expect["reference"]
    blocks = len(sent)

    failures = []
    lines = {}
    with open(os.path.join(build, "bler_out.txt")) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            index = int(fields[0])
            if index in lines:
                failures.append("block %d reported twice" % index)
            lines[index] = fields[1:]
    if sorted(lines) != list(range(blocks)):
        failures.append("%d blocks reported, %d expected" % (len(lines), blocks))

    rtl_errors = 0
    ref_errors = 0
    rtl_only = 0
    ref_only = 0
    rtl_bit_errors = 0
    ref_bit_errors = 0
    rtl_iterations = []
    fixed = expect["fixed"]
    fixed_errors = sum(any(a != b for a, b in zip(fixed[i], sent[i])) for i in range(blocks))
    mismatches = []
    for index in range(blocks):
        fields = lines.get(index, ["MISSING"])
        ref_wrong = sum(a != b for a, b in zip(reference[index], sent[index]))
        ref_bit_errors += ref_wrong
        ref_errors += ref_wrong > 0
        # a killed or missing block counts as a block error and fails the test
        if len(fields) != 5 or len(fields[0]) != 4 * (k // 16):
            failures.append("block %d: %s" % (index, " ".join(fields)))
            rtl_errors += 1
            rtl_only += ref_wrong == 0
            continue
        decided = unpack(fields[0], k)
        crc_ok, all_zero, iterations = (int(x) for x in fields[1:4])
        rtl_wrong = sum(a != b for a, b in zip(decided, sent[index]))
        rtl_bit_errors += rtl_wrong
        rtl_errors += rtl_wrong > 0
        rtl_only += rtl_wrong > 0 and ref_wrong == 0
        ref_only += ref_wrong > 0 and rtl_wrong == 0
        rtl_iterations.append(iterations)
        if (decided != fixed[index] or iterations != expect["fixed_iterations"][index]
                or crc_ok != expect["fixed_crc_ok"][index]):
            first = next((i for i, (a, b) in enumerate(zip(fixed[index], decided)) if a != b),
                         None)
            mismatches.append("block %d: model bit %s iterations %d crc %d, rtl bit %s "
                              "iterations %d crc %d, first differing bit %s" % (
                                  index, fixed[index][first] if first is not None else "-",
                                  expect["fixed_iterations"][index],
                                  expect["fixed_crc_ok"][index],
                                  decided[first] if first is not None else "-", iterations, crc_ok,
                                  first))
        if not 1 <= iterations <= expect["cap"]:
            failures.append("block %d: %d iterations, cap %d" % (index, iterations, expect["cap"]))
        if crc_ok and rtl_wrong:
            print("block %d: crc passed with %d wrong bits (undetected error)" % (index, rtl_wrong))
        if all_zero:
            failures.append("block %d: all_zero set" % index)

    rtl_bler = rtl_errors / blocks
    ref_bler = ref_errors / blocks
    rtl_low, rtl_high = clopper_pearson(rtl_errors, blocks)
    ref_low, ref_high = clopper_pearson(ref_errors, blocks)
    print("K %d, Eb/N0 %.2f dB, seed %d, %d blocks, cap %d, extrinsic scale %d/8, early stop on" % (
        k, expect["ebn0_db"], expect["seed"], blocks, expect["cap"], expect["scale_eighths"]))
    print("%-6s %7s %7s  %6s  %-17s %10s %10s" % (
        "", "errors", "blocks", "BLER", "95 % interval", "bit errors", "mean iter"))
    mean_rtl = sum(rtl_iterations) / len(rtl_iterations) if rtl_iterations else float("nan")
    mean_ref = sum(expect["reference_iterations"]) / blocks
    print("%-6s %7d %7d  %6.3f  %.3f to %.3f    %10d %10.2f" % (
        "rtl", rtl_errors, blocks, rtl_bler, rtl_low, rtl_high, rtl_bit_errors, mean_rtl))
    print("%-6s %7d %7d  %6.3f  %.3f to %.3f    %10d %10.2f" % (
        "float", ref_errors, blocks, ref_bler, ref_low, ref_high, ref_bit_errors, mean_ref))
    print("blocks lost by the rtl only %d, by the float model only %d" % (rtl_only, ref_only))
    print("fixed-point model %d errors; rtl differs from it in %d blocks" % (
        fixed_errors, len(mismatches)))
    for mismatch in mismatches[:10]:
        print("MISMATCH", mismatch)
    if mismatches:
        failures.append("rtl differs from the fixed-point model in %d blocks" % len(mismatches))

    # the target counts whole blocks, so it is checked in integers
    if blocks != BLOCKS:
        failures.append("%d blocks in the run, the target is set over %d" % (blocks, BLOCKS))
    if rtl_errors > MAX_ERRORS:
        failures.append("rtl loses %d of %d blocks, above %d (BLER %.3f above %.2f)"
                        % (rtl_errors, blocks, MAX_ERRORS, rtl_bler, TARGET_BLER))
    for failure in failures:
        print("FAIL", failure)
    if failures:
        print("check.py: TEST FAILED")
        sys.exit(1)
    print("check.py: PASS, rtl loses %d of %d blocks (BLER %.3f), at most %d"
          % (rtl_errors, blocks, rtl_bler, MAX_ERRORS))


if __name__ == "__main__":
    main()
