#!/usr/bin/env python3
"""Write one stimulus case for the export testbench.

A case is a list of configuration values and timed events: symbols of the RE
broadcast, calibration solves, calibration readback requests, export enable
changes and datapath resets. The testbench plays it and check_export.py reads
it back as the reference's input.
"""

import argparse
import os
import random

KIND_LIVE, KIND_PILOT_FIRST, KIND_PILOT_LAST = 0, 2, 3
SYMBOL_CYCLES = 3000
READOUT_OFFSET = 200
START = 400
SYMBOLS_PER_SLOT = 14

DEFAULTS = dict(regions=3, size=32, base=0x10000000, exp_base=0x20000000, sb_prbs=5,
                aw_pct=80, w_pct=85, b_max=6, err_pct=0, gap_pct=25, enable=1)


def symbol_start(slot, symbol):
    return START + (slot * SYMBOLS_PER_SLOT + symbol) * SYMBOL_CYCLES + READOUT_OFFSET


class Case:
    def __init__(self, rng, **config):
        self.rng = rng
        self.config = dict(DEFAULTS, **config)
        self.events = []
        self.uid = 0
        self.hbank = 0

    def occasion(self, slot, symbol, prbs, two=False, slot_number=None):
        number = slot if slot_number is None else slot_number
        if two:
            self.symbol(slot, symbol - 1, KIND_PILOT_FIRST, prbs, number)
        self.symbol(slot, symbol, KIND_PILOT_LAST, prbs, number)
        self.hbank ^= 1
        return symbol_start(slot, symbol) + 24 * prbs

    def symbol(self, slot, symbol, kind, prbs, number=None):
        number = slot if number is None else number
        self.uid += 1
        start = symbol_start(slot, symbol)
        self.events.append((start, f"sym {start} {kind} {self.hbank} {number} {symbol} {prbs} {self.uid}"))

    def add(self, cycle, text):
        self.events.append((cycle, text))

    def write(self, path, end):
        with open(path, "w") as handle:
            for name, value in self.config.items():
                handle.write(f"cfg {name} {value}\n")
            for _, text in sorted(self.events, key=lambda item: item[0]):
                handle.write(text + "\n")
            handle.write(f"end {end}\n")


def case_basic(rng):
    case = Case(rng, regions=3, size=32, err_pct=4)
    case.add(100, "solve 100")
    done = case.occasion(0, 2, 40, two=True)
    for symbol in (3, 4):
        case.symbol(0, symbol, KIND_LIVE, 40)
    case.add(done + 9000, f"solve {done + 9000}")
    done = case.occasion(0, 9, 20)
    case.add(done + 1000, f"solve {done + 1000}")
    case.add(done + 1400, f"solve {done + 1400}")
    done = case.occasion(1, 2, 40, two=True)
    case.add(done + 8000, f"set {done + 8000} enable 0")
    done = case.occasion(1, 9, 40)
    case.add(done + 400, f"set {done + 400} enable 1")
    done = case.occasion(2, 4, 36)
    done = case.occasion(2, 11, 40)
    return case, done + 30000


def case_dr15(rng):
    case = Case(rng, regions=4, size=64, aw_pct=40, w_pct=40, b_max=12, err_pct=0, gap_pct=30)
    case.add(100, "solve 100")
    case.occasion(0, 12, 60, slot_number=5)
    case.occasion(0, 13, 60, slot_number=5)
    done = case.occasion(1, 0, 60, slot_number=6)
    return case, done + 90000


def case_drop(rng):
    case = Case(rng, regions=4, size=64, aw_pct=40, w_pct=35, b_max=12, err_pct=0, gap_pct=30)
    case.occasion(0, 3, 60)
    case.occasion(0, 4, 50)
    done = case.occasion(0, 5, 10)
    return case, done + 60000


def case_flush(rng):
    case = Case(rng, regions=4, size=48, aw_pct=50, w_pct=40, b_max=10, err_pct=5, gap_pct=30)
    done = case.occasion(0, 2, 48)
    flush = done + 214 + 3000 + rng.randrange(0, 500)
    case.add(flush, f"flush {flush}")
    done = case.occasion(2, 2, 30)
    return case, done + 40000


def case_calmix(rng):
    case = Case(rng, regions=2, size=24, aw_pct=90, w_pct=90, b_max=4, err_pct=2, gap_pct=20)
    case.add(100, "solve 100")
    last = 0
    for slot, symbol in ((0, 3), (0, 10), (1, 3)):
        last = case.occasion(slot, symbol, 24)
    cycle = symbol_start(0, 3)
    buf = 0
    while cycle < last + 12000:
        words = rng.choice((4, 8, 12, 16))
        case.add(cycle, f"calreq {cycle} {buf} {words}")
        buf ^= 1
        cycle += rng.randrange(300, 900)
    return case, last + 30000


def case_rate(rng):
    case = Case(rng, regions=1, size=64, aw_pct=100, w_pct=100, b_max=2, err_pct=0, gap_pct=0)
    done = case.occasion(0, 2, 64)
    return case, done + 20000


def case_ring(rng):
    case = Case(rng, regions=3, size=20, aw_pct=90, w_pct=90, b_max=4, err_pct=0, gap_pct=20,
                sb_prbs=0)
    done = case.occasion(0, 2, 16)
    done = case.occasion(0, 9, 24)
    case.add(done + 6000, f"set {done + 6000} regions 2")
    case.add(done + 6000, f"set {done + 6000} size 12")
    done = case.occasion(1, 2, 16)
    case.add(done + 6000, f"set {done + 6000} regions 0")
    case.add(done + 6000, f"set {done + 6000} size 0")
    done = case.occasion(1, 9, 16)
    case.add(done + 1000, f"set {done + 1000} size 8")
    case.add(done + 1000, f"set {done + 1000} sb_prbs 3")
    done = case.occasion(2, 2, 16)
    done = case.occasion(2, 9, 16)
    return case, done + 20000


def case_hardreset(rng):
    case = Case(rng, regions=3, size=40, aw_pct=60, w_pct=50, b_max=8, err_pct=5, gap_pct=25)
    case.add(100, "solve 100")
    case.occasion(0, 2, 40)
    done = case.occasion(0, 9, 40)
    reset = done + 214 + 2000 + rng.randrange(0, 800)
    case.add(reset, f"hardreset {reset}")
    case.add(reset + 2000, f"solve {reset + 2000}")
    case.occasion(1, 2, 30)
    done = case.occasion(1, 9, 30)
    return case, done + 30000


CASES = dict(rate=case_rate, hardreset=case_hardreset, ring=case_ring, basic=case_basic, dr15=case_dr15, drop=case_drop, flush=case_flush, calmix=case_calmix)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    case, end = CASES[args.case](rng)
    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "case.txt")
    case.write(path, end)
    print(f"gen_export: case {args.case}, seed {args.seed}, {len(case.events)} events, "
          f"end at cycle {end}, written to {path}")


if __name__ == "__main__":
    main()
