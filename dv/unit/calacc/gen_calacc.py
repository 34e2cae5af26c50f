#!/usr/bin/env python3
"""Write calibration RE and readback request stimulus for tb_esm_calacc.

The stimulus holds calibration runs with one to three groups of four symbols,
subband counts 1 to 8, both descriptor banks and both buffers, a run abandoned
after two symbols, a directed run whose sums sit on the int24 limits, a
full-band run with large samples and exponents, symbols with a cleared ok
flag, and REs that the accumulator must ignore (an inactive run and a pilot
symbol). Readback requests for calibration buffers and H PRBs come with the
cycle from which the testbench may issue them and, for a buffer, the cycle by
which its words must have left the FIFO. A datapath reset falls while the
words of one buffer read are in flight, between two runs.
"""

import argparse
import json
import os

import numpy as np

# Field positions of rtl/include
TAG_SC, TAG_PRB, TAG_SYM, TAG_KIND, TAG_SLOT, TAG_DBANK = 0, 4, 13, 17, 20, 30
KIND_PILOT_LAST, KIND_CAL = 3, 4
RECTL_RE, RECTL_PILOT = 0, 24
RB_KIND_H, RB_KIND_CAL = 0, 1

CLEAR_AFTER = 48
CLEAR_CYCLES = 16

# Record layouts shared with the testbench
RE_HEX = 84
REQ_HEX = 24
H_HEX = 66


class Stimulus:
    def __init__(self, rng):
        self.rng = rng
        self.cycle = 50
        self.res = []
        self.requests = []
        self.symbols = 0
        self.bank_fields = [(1, 1), (1, 1)]

    def symbol(self, nprb, kind, active, step, buf, dbank, fields, ok=1, pattern=None, large=False,
               exps=None):
        """Append one symbol of 12 nprb REs and return its first and last cycles."""
        rng = self.rng
        self.bank_fields[dbank] = fields
        other = (int(rng.integers(1, 16)), int(rng.integers(1, 512)))
        slot = self.symbols // 14
        sym = self.symbols % 14
        self.symbols += 1
        if exps is None:
            exps = [int(e) for e in rng.integers(8 if large else 0, 16, size=4)]
        first = self.cycle
        for k in range(12 * nprb):
            prb, sc = k // 12, k % 12
            if pattern is not None:
                y, pilot = pattern(k)
            else:
                limit = 32768 if large or rng.random() < 0.5 else int(rng.integers(1, 2048))
                y = [(int(rng.integers(-limit, limit)), int(rng.integers(-limit, limit))) for _ in range(4)]
                pilot = (int(rng.integers(-32768, 32768)), int(rng.integers(-32768, 32768)))
                if large and rng.random() < 0.3:
                    y = [(-32768, -32768)] * 4
                    pilot = (-32768, 32767)
            self.res.append(dict(cycle=self.cycle, kind=kind, prb=prb, sc=sc, sym=sym, slot=slot,
                                 dbank=dbank, y=y, exp=list(exps), ok=ok, re=k, pilot=pilot,
                                 active=active, step=step, buf=buf, fields=fields, other=other,
                                 symbol=self.symbols))
            self.cycle += 2 if rng.random() < 0.8 else int(rng.integers(3, 6))
        last = self.cycle
        self.cycle += int(rng.integers(70, 200))
        return first, last

    def group(self, nprb, active, buf, dbank, fields, oks=(1, 1, 1, 1), steps=4, **options):
        first = None
        last = None
        for step in range(steps):
            start, last = self.symbol(nprb, KIND_CAL, active, step, buf, dbank, fields, ok=oks[step],
                                      **options)
            first = start if first is None else first
        return first, last


def band_fields(rng, subbands):
    """A legal (S, SB_PRBS, NPRB): S SB_PRBS covers NPRB and the last subband is not empty."""
    sb_prbs = int(rng.integers(1, 6))
    nprb = int(rng.integers((subbands - 1) * sb_prbs + 1, subbands * sb_prbs + 1))
    return (subbands, sb_prbs), nprb


def boundary_pattern(targets):
    """Samples and unit pilot whose sums hit the given values exactly.

    Step 0 carries exponent 9 and the high part of each target on the first RE
    of its entry, step 1 exponent 0 and the remainder on the entry's first RE.
    """
    def make(step):
        def pattern(k):
            prb, sc = k // 12, k % 12
            antenna = (k - step) % 4
            y = [(0, 0)] * 4
            if sc < 4 and step in (0, 1):
                values = []
                for r in range(4):
                    parts = []
                    for target in targets[(4 * prb + antenna) % len(targets)][r]:
                        high = target >> 9
                        parts.append(high if step == 0 else target - (high << 9))
                    values.append(tuple(parts))
                y = values
            return y, (1, 0)
        return pattern
    return make


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    stim = Stimulus(rng)
    cal_reads = []
    clear_cycle = 0

    # A calibration symbol outside a run and a pilot symbol inside one are ignored
    stim.symbol(3, KIND_CAL, 0, 0, 0, 0, (2, 2))

    # Sums on the int24 limits, two subbands of one PRB
    top, low = (1 << 23) - 1, -(1 << 23)
    targets = [
        [(top, top)] * 4,
        [(top + 1, 5), (0, 0), (-3, 7), (top, low)],
        [(low, low), (low, 0), (0, low), (low, top)],
        [(low - 1, 0)] + [(1, -1)] * 3,
        [(0, 0)] * 4,
        [(-1, -1)] * 4,
        [((1 << 24) - 1, 0)] + [(0, 0)] * 3,
        [(-(1 << 24), low)] + [(0, 0)] * 3,
    ]
    make = boundary_pattern(targets)
    first = None
    for step in range(4):
        start, last = stim.symbol(2, KIND_CAL, 1, step, 0, 0, (2, 1), pattern=make(step),
                                  exps=[9] * 4 if step == 0 else [0] * 4)
        first = start if first is None else first
    cal_reads.append(dict(buf=0, words=8, after=last, group=("boundary", 0)))
    stim.symbol(4, KIND_PILOT_LAST, 1, 1, 1, 1, (3, 2))

    # Runs of several groups, subband counts 1 to 8
    run_plans = [
        dict(groups=3, subbands=int(rng.integers(1, 5)), dbank=1),
        dict(groups=2, subbands=8, dbank=0),
        dict(groups=3, subbands=int(rng.integers(5, 9)), dbank=1),
    ]
    runs = []
    for number, plan in enumerate(run_plans):
        fields, nprb = band_fields(rng, plan["subbands"])
        groups = []
        for g in range(plan["groups"]):
            oks = [1, 1, 1, 1]
            if number == 0 and g == 1:
                oks[2] = 0
            if number == 2 and g == 0:
                oks[0] = 0
            start, last = stim.group(nprb, 1, g % 2, plan["dbank"], fields, oks=oks)
            groups.append((start, last))
            words = 4 * fields[0]
            if number == 2 and g == 1:
                words = max(1, words - 3)
            cal_reads.append(dict(buf=g % 2, words=words, after=last, group=(number, g)))
        runs.append(groups)

        # Reset the datapath while the last group's words are read, keeping REs clear of it
        if number == 0:
            clear_cycle = last + CLEAR_AFTER
            stim.cycle = max(stim.cycle, clear_cycle + CLEAR_CYCLES + 40)

        # Abandon a run after two symbols, then start a new one over its buffer
        if number == 0:
            stim.group(nprb, 1, 0, plan["dbank"], fields, steps=2)
            stim.symbol(nprb, KIND_CAL, 0, 2, 0, plan["dbank"], fields)

    # Full band of 273 PRBs in one subband, large samples and exponents
    fields = (1, 273)
    start, last = stim.group(273, 1, 1, 0, fields, large=True)
    cal_reads.append(dict(buf=1, words=4, after=last, group=("full", 0)))

    # Deadline of each buffer read: the next group that writes the buffer
    group_starts = []
    for re in stim.res:
        if re["kind"] == KIND_CAL and re["active"] and re["step"] == 0 and re["re"] == 0:
            group_starts.append((re["cycle"], re["buf"]))
    for read in cal_reads:
        later = [c for c, b in group_starts if b == read["buf"] and c > read["after"]]
        read["deadline"] = min(later) if later else 0
        stim.requests.append(dict(earliest=read["after"] + 40, latest=read["deadline"], kind=RB_KIND_CAL,
                                  bank=read["buf"], prb=0, words=read["words"]))

    # H requests spread over the whole run, against random H RAM contents
    h_words = {}
    end = stim.cycle
    for _ in range(48):
        bank = int(rng.integers(0, 2))
        prb = int(rng.integers(0, 273))
        earliest = int(rng.integers(60, end))
        if clear_cycle - CLEAR_AFTER - 250 <= earliest <= clear_cycle:
            earliest = clear_cycle + CLEAR_CYCLES + 1
        stim.requests.append(dict(earliest=earliest, latest=0, kind=RB_KIND_H, bank=bank, prb=prb, words=8))
        for w in range(8):
            key = (bank << 12) | (prb << 3) | w
            if key not in h_words:
                word = int.from_bytes(rng.bytes(32), "little")
                exponent = int(rng.integers(0, 256))
                h_words[key] = (exponent << 256) | word
    stim.requests.sort(key=lambda r: r["earliest"])

    # Write the records
    with open(os.path.join(args.out, "calacc_re.hex"), "w") as handle:
        for re in stim.res:
            tag = re["sc"] << TAG_SC | re["prb"] << TAG_PRB | re["sym"] << TAG_SYM
            tag |= re["kind"] << TAG_KIND | (re["slot"] & 0x3FF) << TAG_SLOT | re["dbank"] << TAG_DBANK
            pilot = (re["pilot"][0] & 0xFFFF) | (re["pilot"][1] & 0xFFFF) << 16
            ctl = re["re"] << RECTL_RE | pilot << RECTL_PILOT
            y = 0
            for r in range(4):
                y |= (re["y"][r][0] & 0xFFFF) << (32 * r) | (re["y"][r][1] & 0xFFFF) << (32 * r + 16)
            exps = sum(e << (4 * r) for r, e in enumerate(re["exp"]))
            own, other = re["fields"], re["other"]
            bank0, bank1 = (own, other) if re["dbank"] == 0 else (other, own)
            word = re["cycle"] | tag << 32 | y << 64 | exps << 192 | re["ok"] << 208 | ctl << 209
            word |= re["active"] << 304 | re["step"] << 305 | re["buf"] << 307
            word |= bank0[0] << 308 | bank0[1] << 312 | bank1[0] << 321 | bank1[1] << 325
            handle.write(f"{word:0{RE_HEX}x}\n")
    with open(os.path.join(args.out, "calacc_req.hex"), "w") as handle:
        for req in stim.requests:
            word = req["earliest"] | req["latest"] << 32 | req["kind"] << 64 | req["bank"] << 65
            word |= req["prb"] << 66 | req["words"] << 75
            handle.write(f"{word:0{REQ_HEX}x}\n")
    with open(os.path.join(args.out, "calacc_h.hex"), "w") as handle:
        for key in sorted(h_words):
            handle.write(f"@{key:x}\n{h_words[key]:0{H_HEX}x}\n")
    with open(os.path.join(args.out, "calacc_count.hex"), "w") as handle:
        handle.write(f"{len(stim.res):08x}\n{len(stim.requests):08x}\n{stim.cycle:08x}\n")
        handle.write(f"{clear_cycle:08x}\n{CLEAR_CYCLES:08x}\n")
    res = [dict(cycle=re["cycle"], kind=re["kind"], active=re["active"], step=re["step"], buf=re["buf"],
                re=re["re"], prb=re["prb"], ok=re["ok"], y=re["y"], exp=re["exp"], pilot=re["pilot"],
                subbands=re["fields"][0], sb_prbs=re["fields"][1], symbol=re["symbol"]) for re in stim.res]
    with open(os.path.join(args.out, "calacc_stim.json"), "w") as handle:
        json.dump(dict(res=res, h_words={str(k): v for k, v in h_words.items()}), handle)
    print(f"gen_calacc: {len(stim.res)} REs in {stim.symbols} symbols, {len(stim.requests)} requests"
          f" ({len(cal_reads)} buffer reads), last cycle {stim.cycle}")


if __name__ == "__main__":
    main()
