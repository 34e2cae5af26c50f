#!/usr/bin/env python3
"""Stimulus and float64 expectations for the combining network testbench."""

import argparse
import os

import numpy as np

SLICES = 16
LANES = 8
LINK_W = 466
LAT = 10
KIND_LIVE, KIND_BACKLOG, KIND_GRAM, KIND_PILOT_LAST = 0, 1, 5, 3
EMPTY = -128


def make_tag(rng, kind, slot, sym, prb, sc):
    tag = (sc & 0xF) | ((prb & 0x1FF) << 4) | ((sym & 0xF) << 13)
    tag |= (kind & 7) << 17
    tag |= (slot & 0x3FF) << 20
    tag |= int(rng.integers(0, 4)) << 30
    return tag


def pack_link(word):
    bits = 0
    for lane in range(LANES):
        bits |= (word["re"][lane] & 0xFFFFFF) << (48 * lane)
        bits |= (word["im"][lane] & 0xFFFFFF) << (48 * lane + 24)
    bits |= (word["exp"] & 0xFF) << 384
    bits |= (word["tag"] & 0xFFFFFFFF) << 392
    bits |= word["valid"] << 424
    bits |= word["ok"] << 425
    bits |= (word["noise_mant"] & 0xFFFFFF) << 426
    bits |= (word["noise_exp"] & 0xFF) << 450
    bits |= (word["noise_cnt"] & 0x7) << 458
    bits |= (word["part"] & 0x1F) << 461
    return bits


def round_shift(x, shift):
    """round_shift of the numerics document on Python integers, exact for any shift."""
    if shift <= 0:
        return x
    return (x + (1 << (shift - 1))) >> shift


def lane_node(a, b):
    """Lane node: exponent max, smaller input rounded to it, mantissa one bit wider."""
    (a_mant, a_exp), (b_mant, b_exp) = a, b
    exp = max(a_exp, b_exp)
    mant = [round_shift(x, exp - a_exp) + round_shift(y, exp - b_exp)
            for x, y in zip(a_mant, b_mant)]
    return mant, exp


def noise_node(a, b):
    """Noise node: exponent max plus one, both inputs truncated to it."""
    (a_mant, a_exp), (b_mant, b_exp) = a, b
    exp = max(a_exp, b_exp) + 1
    mant = (a_mant >> (exp - a_exp)) + (b_mant >> (exp - b_exp))
    if a_exp == EMPTY and b_exp == EMPTY:
        exp = EMPTY
    return mant, min(exp, 127)


def tree(leaves, node):
    level = list(leaves)
    while len(level) > 1:
        level = [node(level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
    return level[0]


def lane_words(rng, mode, base_exp):
    """Mantissas and exponents of the 16 slices for one link cycle."""
    words = []
    if mode == "staircase":
        # Exponent steps of one with odd mantissas line up the rounding ties
        steps = [0, 1, 1, 2] * 4
        for s in range(SLICES):
            odd = [int(v) | 1 for v in rng.integers(-2**23, 2**23, 2 * LANES)]
            words.append((odd, base_exp - steps[s]))
    elif mode == "close":
        for s in range(SLICES):
            mant = [int(v) for v in rng.integers(-2**23, 2**23, 2 * LANES)]
            words.append((mant, base_exp - int(rng.integers(0, 4))))
    elif mode == "fullscale":
        # Equal exponents and extreme values reach both ends of the int28 range
        signs = rng.integers(0, 2, 2 * LANES)
        mant = [-2**23 if sign else 2**23 - 1 for sign in signs]
        for s in range(SLICES):
            words.append((list(mant), base_exp))
    else:
        for s in range(SLICES):
            spread = 30 if rng.random() < 0.1 else 6
            mant = [int(v) for v in rng.integers(-2**23, 2**23, 2 * LANES)]
            words.append((mant, base_exp + int(rng.integers(-spread, spread + 1))))
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=600)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    n = args.cycles

    # Build the schedule: RE symbols, Gram PRBs, idle gaps and one clear
    cycles = []
    slot = int(rng.integers(0, 1024))
    sym = 0
    clear_start = n // 2
    clear_len = 16
    while len(cycles) < n:
        choice = rng.random()
        if choice < 0.5:
            kind = KIND_LIVE if rng.random() < 0.7 else KIND_BACKLOG
            sym = (sym + 1) % 14
            bad_ok = rng.random() < 0.3
            bad_slice = int(rng.integers(0, SLICES))
            for prb in range(int(rng.integers(1, 3))):
                for sc in range(12):
                    tag = make_tag(rng, kind, slot, sym, prb, sc)
                    for part in range(2):
                        cycles.append(dict(valid=1, tag=tag, part=part, bad_ok=bad_ok,
                                           bad_slice=bad_slice))
        elif choice < 0.75:
            tag = make_tag(rng, 5, slot, sym, int(rng.integers(0, 273)), 0)
            for part in range(17):
                cycles.append(dict(valid=1, tag=tag, part=part, bad_ok=False, bad_slice=0))
        else:
            for _ in range(int(rng.integers(1, 12))):
                cycles.append(dict(valid=0, tag=int(rng.integers(0, 2**32)), part=0,
                                   bad_ok=False, bad_slice=0))
    cycles = cycles[:n]

    stim_lines = []
    records = []
    stats = dict(re=0, gram=0, tag_err=0, evt_inc=0, staircase=0, close=0, fullscale=0,
                 random=0)
    worst = 0.0
    for t, cyc in enumerate(cycles):
        clear = 1 if clear_start <= t < clear_start + clear_len else 0
        kind = (cyc["tag"] >> 17) & 7
        mask = int(rng.integers(1, 2**16))
        base_exp = int(rng.integers(-60, 60))
        words = []
        mode = rng.random()
        pattern = rng.random()
        if pattern < 0.1:
            data_mode = "staircase"
        elif pattern < 0.2:
            data_mode = "close"
        elif pattern < 0.25:
            data_mode = "fullscale"
        else:
            data_mode = "random"
        stats[data_mode] += 1
        for s, (mant, exp) in enumerate(lane_words(rng, data_mode, base_exp)):
            word = dict(
                re=mant[0::2], im=mant[1::2],
                exp=exp, tag=cyc["tag"], part=cyc["part"], valid=cyc["valid"], ok=1,
                noise_mant=0, noise_exp=EMPTY, noise_cnt=0)
            if kind == KIND_GRAM and cyc["part"] == 0:
                word["noise_mant"] = int(rng.integers(0, 2**24))
                word["noise_exp"] = base_exp + int(rng.integers(-8, 9))
                word["noise_cnt"] = int(rng.integers(0, 5))
            if rng.random() < 0.03:
                # A slice with nothing to add sends an empty word
                word["re"] = [0] * LANES
                word["im"] = [0] * LANES
                word["exp"] = EMPTY
            if cyc["bad_ok"] and s == cyc["bad_slice"]:
                word["ok"] = 0
                word["re"] = [0] * LANES
                word["im"] = [0] * LANES
            words.append(word)
        # Disagreements: slice 0 tag, a random part, a dropped valid
        if cyc["valid"]:
            if mode < 0.08:
                words[0]["tag"] ^= 1 << int(rng.integers(0, 32))
            elif mode < 0.12:
                victim = int(rng.integers(0, SLICES))
                words[victim]["part"] = (words[victim]["part"] + 1) % 17
            elif mode < 0.15:
                words[int(rng.integers(0, SLICES))]["valid"] = 0
        else:
            for word in words:
                word["valid"] = 0
            if mode < 0.1:
                words[int(rng.integers(0, SLICES))]["valid"] = 1
        link = 0
        for s, word in enumerate(words):
            link |= pack_link(word) << (LINK_W * s)
        stim = link
        stim |= mask << (SLICES * LINK_W)
        stim |= (cyc["part"] & 0x1F) << (SLICES * LINK_W + 16)
        stim |= (cyc["tag"] & 0xFFFFFFFF) << (SLICES * LINK_W + 21)
        stim |= cyc["valid"] << (SLICES * LINK_W + 53)
        stim |= clear << (SLICES * LINK_W + 54)
        stim_lines.append(f"{stim:x}")

        # Float64 reference of the sum and the structural expectation
        match = [w["valid"] == 1 and w["tag"] == cyc["tag"] and w["part"] == cyc["part"]
                 for w in words]
        contrib = [cyc["valid"] == 1 and m for m in match]
        if cyc["valid"]:
            tag_err = not all(match)
        else:
            tag_err = any(w["valid"] for w in words)
        not_ok = any(contrib[s] and words[s]["ok"] == 0 for s in range(SLICES))
        exps = [words[s]["exp"] for s in range(SLICES) if contrib[s] and words[s]["exp"] != EMPTY]
        out_exp = max(exps) if exps else EMPTY
        sums = []
        for lane in range(LANES):
            for part_name in ("re", "im"):
                total = 0.0
                for s in range(SLICES):
                    if contrib[s]:
                        total += words[s][part_name][lane] * 2.0 ** (words[s]["exp"] - out_exp)
                sums.append(total)
        nexps = [words[s]["noise_exp"] for s in range(SLICES)
                 if contrib[s] and words[s]["noise_exp"] != EMPTY]
        noise_exp = max(nexps) + 4 if nexps else EMPTY
        noise_sum = 0.0
        for s in range(SLICES):
            if contrib[s]:
                noise_sum += words[s]["noise_mant"] * 2.0 ** (words[s]["noise_exp"] - noise_exp)
        noise_cnt = sum(words[s]["noise_cnt"] for s in range(SLICES) if contrib[s])

        # Integer lanes and noise of the node rules
        lane_leaves = []
        noise_leaves = []
        for s in range(SLICES):
            if contrib[s]:
                mant = [v for pair in zip(words[s]["re"], words[s]["im"]) for v in pair]
                lane_leaves.append((mant, words[s]["exp"]))
                noise_leaves.append((words[s]["noise_mant"], words[s]["noise_exp"]))
            else:
                lane_leaves.append(([0] * 2 * LANES, EMPTY))
                noise_leaves.append((0, EMPTY))
        exact, exact_exp = tree(lane_leaves, lane_node)
        exact_noise, exact_noise_exp = tree(noise_leaves, noise_node)
        assert exact_exp == out_exp and exact_noise_exp == noise_exp
        assert all(-2**27 <= v < 2**27 for v in exact) and 0 <= exact_noise < 2**24
        if cyc["valid"] and kind in (KIND_LIVE, KIND_BACKLOG, KIND_GRAM):
            worst = max(worst, max(abs(v - r) for v, r in zip(exact, sums)))
        records.append(dict(valid=cyc["valid"], kind=kind, tag=cyc["tag"], part=cyc["part"],
                            mask=mask, tag_err=tag_err, not_ok=not_ok, exp=out_exp,
                            sums=sums, noise_exp=noise_exp, noise_sum=noise_sum,
                            noise_cnt=noise_cnt, clear=clear, exact=exact,
                            exact_noise=exact_noise))

    # Outputs by cycle, with the clear and the incomplete event state
    expect_lines = []
    seen = {KIND_LIVE: None, KIND_BACKLOG: None}
    total = n + LAT + 2
    for u in range(total):
        t = u - LAT
        rec = records[t] if 0 <= t < n else None
        window_clear = any(records[c]["clear"] for c in range(max(t, 0), min(u, n)) if c >= 0)
        live = rec is not None and not window_clear
        re_valid = gram_valid = tag_err = evt_inc = 0
        if rec is not None and rec["clear"]:
            pass
        # The event state forgets on every clear cycle before this output
        if 0 <= u - 1 < n and records[u - 1]["clear"]:
            seen = {KIND_LIVE: None, KIND_BACKLOG: None}
        if live:
            tag_err = int(rec["tag_err"])
            if rec["valid"]:
                re_valid = int(rec["kind"] in (KIND_LIVE, KIND_BACKLOG))
                gram_valid = int(rec["kind"] == KIND_GRAM)
                if rec["kind"] in (KIND_LIVE, KIND_BACKLOG) and rec["not_ok"]:
                    symbol = ((rec["tag"] >> 20) & 0x3FF, (rec["tag"] >> 13) & 0xF)
                    if seen[rec["kind"]] != symbol:
                        evt_inc = 1
                    seen[rec["kind"]] = symbol
        incomplete = 0
        if re_valid:
            incomplete = int(rec["tag_err"] or rec["not_ok"])
        elif gram_valid:
            incomplete = int(rec["tag_err"])
        stats["re"] += re_valid
        stats["gram"] += gram_valid
        stats["tag_err"] += tag_err
        stats["evt_inc"] += evt_inc
        if rec is None:
            rec = dict(tag=0, part=0, mask=0, exp=0, sums=[0.0] * 16, noise_exp=0,
                       noise_sum=0.0, noise_cnt=0, kind=0, exact=[0] * 16, exact_noise=0)
        fields = [re_valid, gram_valid, rec["tag"], rec["part"], rec["mask"], incomplete,
                  tag_err, evt_inc, rec["exp"], rec["noise_exp"], rec["noise_cnt"],
                  int(gram_valid and rec["part"] == 0)] + rec["exact"] + [rec["exact_noise"]]
        values = " ".join(f"{v:.6f}" for v in rec["sums"] + [rec["noise_sum"]])
        expect_lines.append(" ".join(str(f) for f in fields) + " " + values)

    with open(os.path.join(args.out, "comb_stim.hex"), "w") as handle:
        handle.write("\n".join(stim_lines) + "\n")
    with open(os.path.join(args.out, "comb_expect.txt"), "w") as handle:
        handle.write("\n".join(expect_lines) + "\n")
    print(f"gen_comb: {n} link cycles, {total} output cycles, {stats['re']} RE words, "
          f"{stats['gram']} Gram words, {stats['tag_err']} tag errors, "
          f"{stats['evt_inc']} incomplete events, written to {args.out}")
    print(f"gen_comb: data patterns {stats['random']} random, {stats['close']} close, "
          f"{stats['staircase']} staircase, {stats['fullscale']} full scale; largest "
          f"|integer rule - float64| {worst:.4f} LSB (bound 5)")
    if worst > 5.0:
        raise SystemExit("gen_comb: the integer rule exceeds the documented bound")


if __name__ == "__main__":
    main()
