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

    events = []
    with open(os.path.join(args.dir, "calacc_out.txt")) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields and fields[0] == "REQ" and len(fields) == 6:
                events.append(("REQ", [int(value) for value in fields[1:]]))
            elif fields and fields[0] == "POP" and len(fields) == 5:
                events.append(("POP", (int(fields[1]), int(fields[2], 16), int(fields[3]), int(fields[4]))))
            elif fields and fields[0] == "CLR" and len(fields) == 2:
                events.append(("CLR", int(fields[1])))
            else:
                print(f"check_calacc: line {number} not understood: {line.strip()}")
                sys.exit(1)

    model = Accumulator()
    applied = 0
    queue = []
    errors = 0
    exponents = set()
    requests = 0
    pops = 0
    checked = 0
    dropped = 0
    cal_words = 0

    def replay(cycle):
        nonlocal applied
        while applied < len(res) and res[applied]["cycle"] < cycle:
            model.take(res[applied])
            applied += 1

    for kind_of_event, value in events:
        if kind_of_event == "REQ":
            cycle, kind, bank, prb, words = value
            requests += 1
            replay(cycle)
            if kind == RB_KIND_H:
                for word in range(8):
                    data = h_words[(bank << 12) | (prb << 3) | word]
                    queue.append((f"H bank {bank} PRB {prb} word {word}", data & ((1 << 256) - 1),
                                  data >> 256, 1))
            else:
                for entry in range(words):
                    data, exponent, ok = model.read(bank, entry)
                    queue.append((f"buffer {bank} entry {entry} (request in cycle {cycle})", data, exponent, ok))
        elif kind_of_event == "CLR":
            # The reset drops every open request and clears the ok flags
            replay(value)
            model.ok = [0, 0]
            dropped += len(queue)
            queue = []
        else:
            pops += 1
            cycle, got_data, got_exp, got_ok = value
            if not queue:
                print(f"check_calacc: word popped in cycle {cycle} beyond the requests")
                errors += 1
                continue
            what, data, exponent, ok = queue.pop(0)
            checked += 1
            if not what.startswith("H"):
                exponents.add(exponent)
                cal_words += 1
            if (got_data, got_exp, got_ok) != (data, exponent, ok):
                errors += 1
                if errors <= 10:
                    print(f"check_calacc: {what}, popped in cycle {cycle}: data {got_data:064x} exp {got_exp}"
                          f" ok {got_ok}, expected {data:064x} exp {exponent} ok {ok}")
    if queue:
        print(f"check_calacc: {len(queue)} words never popped, first {queue[0][0]}")
        errors += 1
    print(f"check_calacc: {requests} requests, {checked} words checked ({cal_words} buffer words,"
          f" exponents {min(exponents, default=0)} to {max(exponents, default=0)}), {dropped} dropped"
          f" by the datapath reset")
    if errors or not cal_words:
        print(f"check_calacc: FAIL with {errors} errors")
        sys.exit(1)
    print("check_calacc: PASS")


if __name__ == "__main__":
    main()
