#!/usr/bin/env python3
"""Write the demapper unit test operations and expected outputs.

The reorder RAM contents are random int24 samples. The expected samples are
the float64 value v / 2^e rounded half up and clamped to int16, which is exact
here because every v / 2^e is a multiple of 2^-15 well inside float64.
"""

import argparse
import os

import numpy as np

KIND = dict(LIVE=0, BACKLOG=1, PILOT_FIRST=2, PILOT_LAST=3, CAL=4, GRAM=5, PRE_PILOT=6)
PILOT_KINDS = (KIND["PILOT_FIRST"], KIND["PILOT_LAST"], KIND["CAL"])
MAX_SC = 3276
BINS = 4096
RECTL_W = 95


def make_tag(rng, kind, sym, slot, prb=None, sc=None):
    prb = int(rng.integers(0, 273)) if prb is None else prb
    sc = int(rng.integers(0, 12)) if sc is None else sc
    return (sc | prb << 4 | sym << 13 | kind << 17 | slot << 20 |
            int(rng.integers(0, 4)) << 30)


def make_ctl(rng, k, bin_index, region):
    ctl = int(rng.integers(0, 1 << 62)) << 33 | int(rng.integers(0, 1 << 33))
    ctl &= (1 << RECTL_W) - 1
    ctl &= ~(((1 << 12) - 1) | ((1 << 12) - 1) << 12 | 3 << 90)
    return ctl | k | bin_index << 12 | region << 90


def normalize(value, exponent):
    exact = np.floor(np.float64(value) / np.float64(2.0 ** exponent) + 0.5)
    return int(np.clip(exact, -32768, 32767))


class Test:
    def __init__(self, rng, out):
        self.rng = rng
        self.out = out
        self.ops = []
        self.expect = []
        self.ram = None
        self.status = None
        self.regions = [dict(written=False, sym=0, slot=0, exps=[0] * 4) for _ in range(3)]
        self.buffer = [dict() for _ in range(3)]
        self.loads = 0
        self.counts = dict(pilot=0, data=0, none=0, ok=0, saturated=0)

    def load(self, sym, slot, ok, exps=None, peak_bits=24):
        """New reorder RAM contents and status."""
        rng = self.rng
        self.ram = rng.integers(-(1 << (peak_bits - 1)), 1 << (peak_bits - 1),
                                size=(BINS, 4, 2))
        exps = [int(e) for e in rng.integers(0, 10, size=4)] if exps is None else exps
        self.status = dict(sym=sym, slot=slot, ok=ok, exps=exps)
        name = f"ram_{self.loads}.hex"
        with open(os.path.join(self.out, name), "w") as f:
            for b in range(BINS):
                word = 0
                for a in range(4):
                    for q in range(2):
                        word |= (int(self.ram[b, a, q]) & 0xFFFFFF) << (48 * a + 24 * q)
                f.write(f"{word:048x}\n")
        exp_word = sum(e << (4 * a) for a, e in enumerate(exps))
        self.ops.append(f"L {name} {sym:x} {slot:x} {ok} {exp_word:x}")
        self.loads += 1

    def set_ok(self, ok):
        self.status["ok"] = ok
        self.ops.append(f"O {ok}")

    def issue(self, kind, sym, slot, k=0, bin_index=None, region=0, gap=2):
        rng = self.rng
        bin_index = int(rng.integers(0, BINS)) if bin_index is None else bin_index
        tag = make_tag(rng, kind, sym, slot)
        ctl = make_ctl(rng, k, bin_index, region)
        self.ops.append(f"I {gap} {tag:x} {ctl:x}")
        path, ok, samples, exps = "none", 0, [0] * 8, [0] * 4
        if kind in (KIND["LIVE"], KIND["PRE_PILOT"]) + PILOT_KINDS:
            st = self.status
            ok = int(st["ok"] and st["sym"] == sym and st["slot"] == slot)
            if ok:
                exps = list(st["exps"])
                samples = [normalize(int(self.ram[bin_index, a, q]), exps[a])
                           for a in range(4) for q in range(2)]
                self.counts["saturated"] += sum(1 for s in samples if s in (-32768, 32767))
            if kind == KIND["PRE_PILOT"]:
                if region < 3 and k < MAX_SC:
                    reg = self.regions[region]
                    reg.update(written=True, sym=sym, slot=slot)
                    if ok:
                        reg["exps"] = list(exps)
                    self.buffer[region][k] = (ok, samples)
            else:
                path = "pilot" if kind in PILOT_KINDS else "data"
        elif kind == KIND["BACKLOG"]:
            path = "data"
            if region < 3 and k < MAX_SC:
                reg = self.regions[region]
                stored_ok, stored = self.buffer[region].get(k, (0, [0] * 8))
                ok = int(stored_ok and reg["written"] and reg["sym"] == sym and reg["slot"] == slot)
                if ok:
                    samples, exps = stored, list(reg["exps"])
        y = 0
        for index, s in enumerate(samples):
            y |= (s & 0xFFFF) << (16 * index)
        exp_word = sum(e << (4 * a) for a, e in enumerate(exps))
        self.expect.append(f"{path[0]} {ok} {y:032x} {exp_word:x} {tag:x} {ctl:x}")
        self.counts[path] += 1
        self.counts["ok"] += ok

    def idle(self, cycles):
        """Keep the issue port idle, so no write is still in flight."""
        self.ops.append(f"W {cycles}")

    def gap(self):
        return int(self.rng.choice([2, 2, 2, 3, 5]))

    def write(self):
        with open(os.path.join(self.out, "demap_ops.txt"), "w") as f:
            f.write("\n".join(self.ops) + "\n")
        with open(os.path.join(self.out, "demap_expect.txt"), "w") as f:
            f.write("\n".join(self.expect) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    test = Test(rng, args.out)

    def phase(name):
        print(f"gen_demap: phase '{name}', {len(test.expect)} REs so far")

    # Live and pilot kinds against one symbol, including wrong identities
    phase("live and pilot kinds")
    test.load(sym=3, slot=100, ok=1, exps=[0, 3, 8, 15])
    for k in range(400):
        kind = int(rng.choice([KIND["LIVE"], KIND["PILOT_FIRST"], KIND["PILOT_LAST"], KIND["CAL"],
                               KIND["GRAM"], 7]))
        sym, slot = 3, 100
        pick = rng.random()
        if pick < 0.1:
            sym = 4
        elif pick < 0.2:
            slot = 101
        test.issue(kind, sym, slot, k=k, gap=test.gap())

    # Symbol held with fft_rd_ok low
    phase("write not complete")
    test.load(sym=5, slot=7, ok=0)
    for k in range(50):
        test.issue(int(rng.choice([KIND["LIVE"], KIND["PILOT_LAST"]])), 5, 7, k=k, gap=test.gap())

    # Pre-pilot symbols into the three regions
    pre = []
    for region, (sym, slot) in enumerate([(0, 200), (1, 200), (2, 200)]):
        phase(f"pre-pilot write, region {region}")
        test.load(sym=sym, slot=slot, ok=1)
        count = 240
        for k in range(count):
            if region == 2 and k == count // 2:
                test.set_ok(0)
            test.issue(KIND["PRE_PILOT"], sym, slot, k=k, bin_index=100 + k, region=region,
                       gap=test.gap())
        if region == 1:
            test.issue(KIND["PRE_PILOT"], sym, slot, k=MAX_SC - 1, region=1, gap=2)
            test.issue(KIND["PRE_PILOT"], sym, slot, k=10, region=3, gap=2)
            test.issue(KIND["PRE_PILOT"], sym, slot, k=MAX_SC, region=1, gap=2)
        pre.append((region, sym, slot, count))

    # Backlog read-back of all regions, mixed order
    phase("backlog read-back")
    reads = [(region, sym, slot, k) for region, sym, slot, count in pre for k in range(count)]
    reads += [(1, 1, 200, MAX_SC - 1), (1, 1, 200, MAX_SC), (3, 1, 200, 10)]
    order = rng.permutation(len(reads))
    test.idle(8)
    for index in order:
        region, sym, slot, k = reads[index]
        test.issue(KIND["BACKLOG"], sym, slot, k=k, region=region, gap=test.gap())
    for region, sym, slot, k in [(0, 1, 200, 5), (1, 1, 201, 6), (3, 0, 200, 7), (0, 0, 200, MAX_SC)]:
        test.issue(KIND["BACKLOG"], sym, slot, k=k, region=region, gap=2)

    # New pre-pilot symbol in region 0 while region 1 drains
    phase("region 0 rewritten during backlog of region 1")
    test.load(sym=1, slot=201, ok=1)
    for k in range(200):
        test.issue(KIND["PRE_PILOT"], 1, 201, k=k, bin_index=3000 + k, region=0, gap=2)
        test.issue(KIND["BACKLOG"], 1, 200, k=k, region=1, gap=2)
        test.issue(KIND["LIVE"], 1, 201, k=k, gap=2)
    phase("backlog of the new region 0 and of its old symbol")
    for k in range(200):
        test.issue(KIND["BACKLOG"], 1, 201, k=k, region=0, gap=test.gap())
    for k in range(20):
        test.issue(KIND["BACKLOG"], 0, 200, k=k, region=0, gap=2)

    test.write()
    c = test.counts
    print(f"gen_demap: {len(test.expect)} REs, pilot path {c['pilot']}, data path {c['data']}, "
          f"no output {c['none']}, ok {c['ok']}, saturated components {c['saturated']}")


if __name__ == "__main__":
    main()
