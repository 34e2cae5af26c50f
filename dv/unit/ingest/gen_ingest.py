#!/usr/bin/env python3
"""Write the ingest unit test stimulus and its expected outputs.

The expected outputs come from a cycle model of the alignment rules of the
ingest unit document and from float64 NumPy for the gain.
"""

import argparse
import os

import numpy as np

SLICE = 5
SKEW = 64
MERGE_GAP = 130
LATENCY = 4
EVENT_DELAY = 2
SIZE_CODE = {1024: 0, 2048: 1, 4096: 2}
EMPTY, DATA, PILOT = 0, 1, 2


class Stimulus:
    """Per-cycle input arrays."""

    def __init__(self, cycles):
        self.cycles = cycles
        self.tvalid = np.zeros(cycles, dtype=np.int64)
        self.tuser = np.zeros(cycles, dtype=np.int64)
        self.tdata = np.zeros(cycles, dtype=np.int64)
        self.pulse = np.zeros(cycles, dtype=np.int64)
        self.win = np.zeros((cycles, 7), dtype=np.int64)  # num slot cp size bank type cadence
        self.stop = np.zeros(cycles, dtype=np.int64)
        self.clear = np.zeros(cycles, dtype=np.int64)

    def window(self, cycle, num, slot, cp, size, bank, sym_type, cadence=1):
        self.pulse[cycle] = 1
        self.win[cycle] = (num, slot, cp, SIZE_CODE[size], bank, sym_type, cadence)

    def port_symbol(self, rng, start, num, samples, cadence=1, marker=True):
        """Place samples every cadence cycles from start; returns the end cycle."""
        cycle = start
        for index in range(samples):
            assert self.tvalid[cycle] == 0, f"port overlap at {cycle}"
            self.tvalid[cycle] = 1
            i_part, q_part = rng.integers(-32768, 32768, size=2)
            if rng.random() < 0.05:
                i_part = rng.choice([-32768, 32767])
            self.tdata[cycle] = (int(q_part) & 0xFFFF) << 16 | (int(i_part) & 0xFFFF)
            self.tuser[cycle] = ((num << 1) | 1) if (index == 0 and marker) else (num << 1)
            cycle += cadence
        return cycle


def gained(sample, gain, masked):
    """Float64 reference of one gained component pair and its saturation."""
    if masked:
        return 0, 0, False
    out = []
    clip = False
    for part in (sample & 0xFFFF, (sample >> 16) & 0xFFFF):
        value = part - 65536 if part >= 32768 else part
        exact = np.floor(np.float64(value) * np.float64(gain) / 16384.0 + 0.5)
        if exact > 32767 or exact < -32768:
            clip = True
        out.append(int(np.clip(exact, -32768, 32767)))
    return out[0], out[1], clip


def model(stim, gains, masks):
    """Cycle model of the alignment rules; returns the expected output events."""
    expect = []
    window = None
    waiting = None
    symbol = None
    last_count = -10**9

    def suppressed(t, first, last):
        return any(stim.clear[c] for c in range(t + first, t + last + 1) if c < stim.cycles)

    for t in range(stim.cycles):
        if stim.clear[t]:
            last_count = -10**9
        stop = stim.stop[t] or stim.clear[t]
        valid = stim.tvalid[t]
        if stop:
            if valid:
                expect.append((t + EVENT_DELAY, "R", 0))
            if symbol is not None and symbol["sent"] and not suppressed(t, 1, 3):
                expect.append((t + LATENCY, "A", 0))
            window = waiting = symbol = None
            continue
        marker = valid and (stim.tuser[t] & 1)
        pulse = stim.pulse[t]
        events = 0
        new_window = None
        if pulse:
            num, slot, cp, size, bank, sym_type, cadence = (int(v) for v in stim.win[t])
            new_window = dict(P=t, num=num, slot=slot, cp=cp, size=size, bank=bank, type=sym_type,
                              cadence=cadence)
        accepted = None
        window_touched = False
        if marker:
            num = int(stim.tuser[t] >> 1)
            if symbol is not None:
                if symbol["sent"] and not suppressed(t, 1, 3):
                    expect.append((t + LATENCY, "A", 0))
                symbol = None
                events += 1
            if waiting is not None:
                waiting = None
                events += 1
            if new_window is not None:
                if window is not None and window["type"] != EMPTY:
                    events += 1
                window = new_window
                window_touched = True
            if window is not None:
                if num == window["num"] and 1 <= 4 * window["cp"]:
                    accepted = (window, 0)
                    window = None
                else:
                    events += 1
            else:
                waiting = dict(M=t, num=num, seen=1)
                valid = 0
        elif pulse:
            if window is not None and window["type"] != EMPTY:
                events += 1
            window = new_window
            window_touched = True
            if waiting is not None:
                seen = waiting["seen"] + valid
                if waiting["num"] == window["num"] and seen <= 4 * window["cp"]:
                    accepted = (window, waiting["seen"])
                    window = None
                else:
                    events += 1
                waiting = None
        # Close a symbol whose last body sample is overdue, counted without merging
        timeout = False
        if symbol is not None and not marker and t == symbol["deadline"]:
            if not (valid and symbol["index"] == symbol["end"] - 1):
                timeout = True
                if symbol["sent"] and not suppressed(t, 1, 3):
                    expect.append((t + LATENCY, "A", 0))
                symbol = None
        # Age out
        if window is not None and not window_touched and t == window["P"] + SKEW:
            if window["type"] != EMPTY:
                events += 1
            window = None
        if waiting is not None and not marker and not pulse and t == waiting["M"] + SKEW:
            events += 1
            waiting = None
        if accepted is not None:
            win, index = accepted
            body = 4096 << win["size"] if win["size"] < 3 else 4096
            end = 4 * win["cp"] + body
            shift = {4: 2, 2: 1}.get(win["cadence"], 0)
            symbol = dict(win=win, index=index, cp_end=4 * win["cp"], end=end,
                          deadline=win["P"] + ((end - 1) << shift) + SKEW,
                          sent=False, gains=gains[win["bank"]], masks=masks[win["bank"]])
        # Sample
        if valid and waiting is not None and not marker:
            waiting["seen"] += 1
        if valid and symbol is not None:
            i = symbol["index"]
            win = symbol["win"]
            if win["type"] != EMPTY and symbol["cp_end"] <= i < symbol["end"]:
                ant = i % 4
                re_part, im_part, clip = gained(int(stim.tdata[t]), symbol["gains"][ant],
                                                symbol["masks"][ant])
                first = int(i == symbol["cp_end"])
                last = int(i == symbol["end"] - 1)
                if first:
                    symbol["sent"] = True
                if not suppressed(t, 1, 3):
                    data = ((im_part & 0xFFFF) << 16) | (re_part & 0xFFFF)
                    meta = (win["size"] << 14) | (win["num"] << 10) | win["slot"]
                    expect.append((t + LATENCY, "S", (data, first, last, meta)))
                    if clip:
                        expect.append((t + LATENCY, "T", 1 << ant))
            symbol["index"] = i + 1
            if i == symbol["end"] - 1:
                symbol = None
        if events and t - last_count >= MERGE_GAP:
            last_count = t
            if not suppressed(t, 1, 1):
                expect.append((t + EVENT_DELAY, "M", 0))
        elif timeout and not suppressed(t, 1, 1):
            expect.append((t + EVENT_DELAY, "M", 0))
    return expect


def build(rng):
    """Lay out the scenarios on one timeline."""
    stim = Stimulus(330000)
    notes = []
    t = 200
    slot = 17

    def scenario(name, size, cp, skew, sym_type=DATA, num=None, port_num=None, cadence=1, bank=0,
                 port=True, samples=None):
        nonlocal t
        num = int(rng.integers(0, 14)) if num is None else num
        port_num = num if port_num is None else port_num
        stim.window(t, num, slot, cp, size, bank, sym_type, cadence)
        end = t + 200
        if port:
            count = 4 * (cp + size) if samples is None else samples
            end = stim.port_symbol(rng, t + skew, port_num, count, cadence)
        notes.append((name, t))
        start = t
        t = max(end, t + 200) + 400
        return start, end

    scenario("aligned 1024", 1024, 72, 0)
    scenario("lead 64", 1024, 72, -64)
    scenario("lag 64", 1024, 72, 64, bank=1)
    scenario("lead 65", 1024, 72, -65)
    scenario("lag 65", 1024, 72, 65)
    scenario("wrong symbol number", 1024, 72, 3, num=4, port_num=9)
    scenario("size 2048", 2048, 144, 10)
    scenario("size 4096", 4096, 288, -20, bank=1)
    scenario("cadence 2 lead 64", 1024, 72, -64, cadence=2)
    scenario("cadence 4 lag 40", 1024, 80, 40, cadence=4, bank=1)
    scenario("empty with marker", 1024, 72, 5, sym_type=EMPTY)
    scenario("empty without marker", 1024, 72, 0, sym_type=EMPTY, port=False)
    scenario("missing marker", 1024, 72, 0, port=False)
    scenario("short CP with lead 64", 1024, 10, -64)
    scenario("pilot symbol", 1024, 76, 7, sym_type=PILOT)
    scenario("cadence 4 lag 64", 1024, 72, 64, cadence=4)
    scenario("cadence 2 lag 64", 2048, 144, 64, cadence=2, bank=1)

    def stopped_port(name, size, cp, skew, cadence, samples, sym_type=DATA, resume=2):
        """Three back-to-back windows; the port stops inside the first and resumes with a
        marker in window resume (1 or 2), or never."""
        nonlocal t
        length = cadence * 4 * (cp + size)
        first = int(rng.integers(0, 12))
        for k in range(3):
            stim.window(t + k * length, first + k, slot, cp, size, 0,
                        sym_type if k == 0 else DATA, cadence)
        stim.port_symbol(rng, t + skew, first, samples, cadence)
        end = t + 3 * length
        if resume:
            end = stim.port_symbol(rng, t + resume * length + skew, first + resume, 4 * (cp + size),
                                   cadence)
        notes.append((name, t))
        t = max(end, t + 3 * length) + 400

    stopped_port("port stops in the body", 1024, 72, 0, 1, 4 * 72 + 1500)
    stopped_port("port stops in the body, lag 64", 1024, 72, 64, 1, 4 * 72 + 4000, resume=1)
    stopped_port("port stops in the CP, cadence 2", 1024, 72, -30, 2, 100)
    stopped_port("port stops after one body sample, cadence 4", 1024, 80, 64, 4, 4 * 80 + 1,
                 resume=1)
    stopped_port("port stops in an empty symbol", 1024, 72, 10, 1, 4 * 72 + 200, sym_type=EMPTY)
    stopped_port("port stops one sample short", 1024, 72, -64, 1, 4 * (72 + 1024) - 1, resume=0)

    # Cut symbol: a new marker 1,000 body samples in
    start = t
    stim.window(t, 3, slot, 72, 1024, 0, DATA)
    cut = stim.port_symbol(rng, t, 3, 4 * 72 + 1000)
    stim.port_symbol(rng, cut, 11, 300)
    notes.append(("cut symbol", start))
    t = cut + 900

    # Cut symbol: a new marker inside the CP, nothing was sent
    start = t
    stim.window(t, 2, slot, 72, 1024, 0, DATA)
    cut = stim.port_symbol(rng, t + 20, 2, 100)
    stim.port_symbol(rng, cut, 12, 200)
    notes.append(("cut in the CP", start))
    t = cut + 900

    # Intake stop in the body, then an aligned symbol
    start = t
    stim.window(t, 6, slot, 72, 1024, 0, DATA)
    end = stim.port_symbol(rng, t, 6, 4 * (72 + 1024))
    stim.stop[t + 4 * 72 + 500:t + 4 * 72 + 700] = 1
    notes.append(("intake stop", start))
    t = end + 400
    scenario("after stop", 1024, 72, -10, bank=1)

    # Datapath reset sequence over a symbol
    start = t
    stim.window(t, 8, slot, 72, 1024, 0, DATA)
    end = stim.port_symbol(rng, t, 8, 4 * (72 + 1024))
    stim.stop[t + 2000:t + 2100] = 1
    stim.clear[t + 2040:t + 2056] = 1
    notes.append(("datapath clear", start))
    t = end + 400
    scenario("after clear", 1024, 72, 30)
    scenario("aligned 4096", 4096, 288, 0)
    assert t < stim.cycles - 100
    return stim, notes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Gains: bank 0 with one full-scale gain, bank 1 with antenna 2 masked
    gains = [[int(g) for g in rng.integers(0x2000, 0x8000, size=4)],
             [int(g) for g in rng.integers(0x1000, 0xC000, size=4)]]
    gains[0][3] = 0xFFFF
    masks = [[0, 0, 0, 0], [0, 0, 1, 0]]
    print(f"gen_ingest: seed {args.seed}, slice {SLICE}, gains {gains}, masks {masks}")

    stim, notes = build(rng)
    expect = model(stim, gains, masks)
    expect.sort(key=lambda e: (e[0], "SATMR".index(e[1])))

    with open(os.path.join(args.out, "ingest_stim.txt"), "w") as out:
        out.write(" ".join(f"{g:x}" for bank in gains for g in bank) + " ")
        out.write(" ".join(str(m) for bank in masks for m in bank) + f" {stim.cycles}\n")
        for c in range(stim.cycles):
            w = stim.win[c]
            out.write(f"{stim.tvalid[c]} {stim.tuser[c]:x} {stim.tdata[c]:x} {stim.pulse[c]} "
                      f"{w[0]:x} {w[1]:x} {w[2]:x} {w[3]} {w[4]} {w[5]} "
                      f"{stim.stop[c]} {stim.clear[c]} {w[6]}\n")
    with open(os.path.join(args.out, "ingest_expect.txt"), "w") as out:
        for cycle, kind, value in expect:
            if kind == "S":
                data, first, last, meta = value
                out.write(f"{cycle} S {data:x} {first} {last} {meta:x}\n")
            else:
                out.write(f"{cycle} {kind} {value:x} 0 0 0\n")

    counts = {k: sum(1 for e in expect if e[1] == k) for k in "SATMR"}
    sat_per_ant = [sum(1 for e in expect if e[1] == "T" and e[2] == 1 << a) for a in range(4)]
    for name, start in notes:
        print(f"gen_ingest: scenario '{name}' at cycle {start}")
    print(f"gen_ingest: {stim.cycles} cycles, expected samples {counts['S']}, aborts {counts['A']}, "
          f"misalign {counts['M']}, saturations {sat_per_ant}, discards {counts['R']}")


if __name__ == "__main__":
    main()
