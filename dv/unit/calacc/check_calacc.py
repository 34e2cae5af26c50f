#!/usr/bin/env python3
"""Compare the readback words of tb_esm_calacc with the reference.

Every request that the testbench issued is answered in issue order. An H
request must return the eight words of its PRB with their exponents and ok
set. A buffer request must return its entries from 0 on, normalized, as
calacc_ref.py computes them from every RE driven before the request.
"""

import argparse
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from calacc_ref import Accumulator  # noqa: E402

RB_KIND_H = 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    with open(os.path.join(args.dir, "calacc_stim.json")) as handle:
        stim = json.load(handle)
    res = stim["res"]
    h_words = {int(key): value for key, value in stim["h_words"].items()}

    requests = []
    pops = []
    with open(os.path.join(args.dir, "calacc_out.txt")) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields[0] == "REQ" and len(fields) == 6:
                requests.append([int(value) for value in fields[1:]])
            elif fields[0] == "POP" and len(fields) == 5:
                pops.append((int(fields[1]), int(fields[2], 16), int(fields[3]), int(fields[4])))
            else:
                print(f"check_calacc: line {number} not understood: {line.strip()}")
                sys.exit(1)

    model = Accumulator()
    applied = 0
    expected = []
    for cycle, kind, bank, prb, words in requests:
        while applied < len(res) and res[applied]["cycle"] < cycle:
            model.take(res[applied])
            applied += 1
        if kind == RB_KIND_H:
            for word in range(8):
                value = h_words[(bank << 12) | (prb << 3) | word]
                expected.append((f"H bank {bank} PRB {prb} word {word}", value & ((1 << 256) - 1),
                                 value >> 256, 1))
        else:
            for entry in range(words):
                data, exponent, ok = model.read(bank, entry)
                expected.append((f"buffer {bank} entry {entry} (request in cycle {cycle})", data, exponent, ok))

    errors = 0
    exponents = set()
    for index, (what, data, exponent, ok) in enumerate(expected):
        if index >= len(pops):
            print(f"check_calacc: {len(expected) - len(pops)} words never popped, first {what}")
            errors += 1
            break
        cycle, got_data, got_exp, got_ok = pops[index]
        if (got_data, got_exp, got_ok) != (data, exponent, ok):
            errors += 1
            if errors <= 10:
                print(f"check_calacc: {what}, popped in cycle {cycle}: data {got_data:064x} exp {got_exp}"
                      f" ok {got_ok}, expected {data:064x} exp {exponent} ok {ok}")
        if not what.startswith("H"):
            exponents.add(exponent)
    if len(pops) > len(expected):
        print(f"check_calacc: {len(pops) - len(expected)} words popped beyond the requests")
        errors += 1
    cal_words = sum(1 for item in expected if not item[0].startswith("H"))
    print(f"check_calacc: {len(requests)} requests, {len(expected)} words ({cal_words} buffer words,"
          f" exponents {min(exponents, default=0)} to {max(exponents, default=0)}), {len(pops)} popped")
    if errors or not cal_words:
        print(f"check_calacc: FAIL with {errors} errors")
        sys.exit(1)
    print("check_calacc: PASS")


if __name__ == "__main__":
    main()
