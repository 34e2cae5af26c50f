#!/usr/bin/env python3
"""Stimulus and float64 expectations for the detection engine testbench."""

import argparse
import json
import os

import numpy as np
import scipy.linalg

LAYERS = 16
KIND_LIVE, KIND_BACKLOG = 0, 1
RE_LEAD = 48
BUDGET = 256


PEAK_BITS = 28
CMB_MANT_W = 28
CMB_MAX = 2**(CMB_MANT_W - 1) - 1


def bitlen(value):
    return int(value).bit_length()


def vector_exponent(words, mask):
    """Exponent of the solver's input vector: the peak bit over the active lanes sits at PEAK_BITS."""
    tops = []
    for part, (re, im, exp) in enumerate(words):
        peak = 0
        for j in range(8):
            if mask >> (8 * part + j) & 1:
                for value in (int(re[j]), int(im[j])):
                    peak |= ~value if value < 0 else value
        tops.append(exp + bitlen(peak))
    return max(tops) - PEAK_BITS


def make_factor(rng, mask, correlated, exact_column=False):
    """Regularized Gram of a random channel, factored and quantized."""
    active = [l for l in range(LAYERS) if mask >> l & 1]
    gram = np.eye(LAYERS, dtype=complex)
    if active:
        n = len(active)
        h = (rng.standard_normal((64, n)) + 1j * rng.standard_normal((64, n))) / np.sqrt(2)
        if correlated and n > 1:
            rho = 0.97
            h[:, 1] = rho * h[:, 0] + np.sqrt(1 - rho**2) * h[:, 1]
        h *= 10 ** (rng.uniform(-1, 1, n) / 2)
        sub = h.conj().T @ h + 0.05 * np.eye(n)
        sub *= 2.0 ** int(rng.integers(-6, 6))
        for a, la in enumerate(active):
            for b, lb in enumerate(active):
                gram[la, lb] = sub[a, b]
    chol = scipy.linalg.cholesky(gram, lower=True)
    diag = np.real(np.diag(chol))
    lower = chol / diag[np.newaxis, :]
    pivots = diag**2
    # Quantize L per column and D^-1 per entry
    l_mant = np.zeros((LAYERS, LAYERS), dtype=complex)
    col_exp = np.zeros(LAYERS - 1, dtype=int)
    for j in range(LAYERS - 1):
        column = lower[j + 1:, j]
        peak = np.max(np.maximum(np.abs(column.real), np.abs(column.imag))) if column.size else 0
        col_exp[j] = (int(np.floor(np.log2(peak))) + 1 - 23) if peak > 0 else -23
        for i in range(j + 1, LAYERS):
            re = int(np.clip(np.round(lower[i, j].real / 2.0 ** col_exp[j]), -2**23, 2**23 - 1))
            im = int(np.clip(np.round(lower[i, j].imag / 2.0 ** col_exp[j]), -2**23, 2**23 - 1))
            l_mant[i, j] = complex(re, im)
    active = [l for l in range(LAYERS) if mask >> l & 1]
    if exact_column and len(active) >= 2:
        # Give one column exponent 0, the top of the solver's shift range, with
        # small integer entries in up to three active rows so its updates are exact
        j = int(rng.choice(active[:-1]))
        rows = [i for i in active if i > j]
        l_mant[:, j] = 0
        for i in rng.choice(rows, min(3, len(rows)), replace=False):
            l_mant[i, j] = complex(int(rng.choice([-1, 1])), int(rng.integers(-1, 2)))
        col_exp[j] = 0
    dinv_mant = np.zeros(LAYERS, dtype=int)
    dinv_exp = np.zeros(LAYERS, dtype=int)
    for k in range(LAYERS):
        value = 1.0 / pivots[k]
        dinv_exp[k] = int(np.floor(np.log2(value))) - 23
        dinv_mant[k] = min(int(np.round(value / 2.0 ** dinv_exp[k])), 2**24 - 1)
    l_q = np.eye(LAYERS, dtype=complex)
    for j in range(LAYERS - 1):
        for i in range(j + 1, LAYERS):
            l_q[i, j] = l_mant[i, j] * 2.0 ** col_exp[j]
    dinv_q = dinv_mant * 2.0 ** dinv_exp
    cond = np.linalg.cond(l_q @ np.diag(1 / dinv_q) @ l_q.conj().T)
    return dict(l_mant=l_mant, col_exp=col_exp, dinv_mant=dinv_mant, dinv_exp=dinv_exp,
                l_q=l_q, dinv_q=dinv_q, gram=gram, cond=float(cond))


def pack_factor(factor, mask, floored, valid, incomplete):
    words = []
    entries = []
    for j in range(LAYERS - 1):
        for i in range(j + 1, LAYERS):
            entries.append(factor["l_mant"][i, j])
    for w in range(12):
        word = 0
        for e in range(10):
            value = entries[w * 10 + e]
            word |= (int(value.real) & 0xFFFFFF) << (48 * e)
            word |= (int(value.imag) & 0xFFFFFF) << (48 * e + 24)
        words.append(word)
    word = 0
    for k in range(LAYERS):
        word |= (int(factor["dinv_mant"][k]) & 0xFFFFFF) << (32 * k)
        word |= (int(factor["dinv_exp"][k]) & 0xFF) << (32 * k + 24)
    words.append(word)
    word = 0
    for j in range(LAYERS - 1):
        word |= (int(factor["col_exp"][j]) & 0xFF) << (8 * j)
    word |= mask << 128
    word |= floored << 144
    word |= valid << 160
    word |= incomplete << 161
    words.append(word)
    return words


def make_tag(kind, slot, sym, prb, sc, hbank):
    return (sc | (prb << 4) | (sym << 13) | (kind << 17) | (slot << 20) | (hbank << 31))


def budget_plan():
    """Symbols and sink hold-offs of the skid budget case.

    With TREADY high a backlog packet has left before the next live burst is
    written, so the backlog_open case first holds the stream for 35 cycles on
    a one-PRB live symbol. The backlog PRB behind it is then presented one
    cycle before the next live burst is due and takes the arbiter."""
    settle = 900
    symbols = [
        dict(kind=KIND_LIVE, count=20, gap=settle),
        dict(kind=KIND_LIVE, count=20, gap=settle),
        dict(kind=KIND_LIVE, count=20, gap=settle),
        dict(kind=KIND_LIVE, count=1, gap=settle),
        dict(kind=KIND_BACKLOG, count=1, gap=0),
        dict(kind=KIND_LIVE, count=20, gap=0),
        dict(kind=KIND_BACKLOG, count=1, gap=settle),
        dict(kind=KIND_LIVE, count=20, gap=0),
        dict(kind=KIND_LIVE, count=20, gap=settle, special="overflow"),
    ]

    # Hold-offs: trigger symbol (plan index), PRB position, subcarrier, delay after the trigger, length
    holdoffs = [
        dict(case="prb_start", sym=0, prb=4, sc=0, after=0, length=BUDGET),
        dict(case="mid_prb", sym=1, prb=4, sc=6, after=0, length=BUDGET),
        dict(case="between_bursts", sym=2, prb=4, sc=11, after=6, length=BUDGET),
        dict(case="position", sym=3, prb=0, sc=0, after=0, length=35),
        dict(case="backlog_open", sym=4, prb=0, sc=1, after=0, length=BUDGET, live=5, lead=(1, 2)),
        dict(case="backlog_natural", sym=6, prb=0, sc=1, after=0, length=BUDGET, live=7),
        dict(case="past_budget", sym=8, prb=2, sc=0, after=0, length=400),
    ]
    return symbols, holdoffs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=["random", "column_exp0", "budget"], default="random",
                        help="column_exp0: every factor has one L column with exponent 0, "
                        "budget: sink hold-offs against the live queue's skid budget")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Symbols: (kind, PRB count, ready probability, special)
    budget = args.case == "budget"
    plan = [
        (KIND_LIVE, 6, 0.8, None),
        (KIND_LIVE, 2, 0.8, "nofactor"),
        (KIND_BACKLOG, 4, 0.8, None),
        (KIND_LIVE, 4, 0.6, None),
        (KIND_LIVE, 14, 0.0, "overflow"),
        (KIND_LIVE, 2, 1.0, None),
        (KIND_LIVE, 3, 0.9, "flush"),
        (KIND_LIVE, 2, 0.9, "after"),
    ]
    holdoffs = []
    if budget:
        symbols, holdoffs = budget_plan()
        plan = [(entry["kind"], entry["count"], 1.0, entry.get("special")) for entry in symbols]
    slot = int(rng.integers(0, 1024))
    cycle_events = {}
    ready = {}
    prbs = []
    records = []
    t = 20
    flush_at = None
    symbol_prbs = []
    for sym_index, (kind, count, ready_p, special) in enumerate(plan):
        sym = sym_index + 1
        if budget:
            t += symbols[sym_index]["gap"]
        if special == "flush":
            t += 400
        if special == "after":
            flush_at = t + RE_LEAD
            t += RE_LEAD + 40
        start = t
        # Give a budget symbol distinct PRBs in ascending order so every trigger is unique
        if budget:
            indices = sorted(int(v) for v in rng.choice(273, count, replace=False))
        symbol_prbs.append([])
        for n in range(count):
            prb = indices[n] if budget else int(rng.integers(0, 273))
            symbol_prbs[-1].append(prb)
            hbank = int(rng.integers(0, 2))
            choice = rng.random()
            if budget:
                mask = 0xFFFF if choice < 0.4 else int(rng.integers(1, 2**16))
            elif n == 1 and sym_index == 0:
                mask = 0
            elif n == 2 and sym_index == 0:
                mask = 1 << int(rng.integers(0, 16))
            elif choice < 0.4:
                mask = 0xFFFF
            else:
                mask = int(rng.integers(1, 2**16))
            correlated = rng.random() < 0.4
            factor = make_factor(rng, mask, correlated, args.case == "column_exp0")
            valid = 0 if (special == "nofactor" and n == 1) else 1
            floored = (1 << int(rng.integers(0, 16))) & mask if rng.random() < 0.2 else 0
            fac_incomplete = 1 if rng.random() < 0.1 else 0
            records.append(pack_factor(factor, mask, floored, valid, fac_incomplete))
            pf_cycle = t
            cycle_events.setdefault(pf_cycle, {})["pf"] = make_tag(kind, slot, sym, prb, 0, hbank)
            res = []
            for sc in range(12):
                tag = make_tag(kind, slot, sym, prb, sc, hbank)
                s_vec = (rng.choice([-1, 1], LAYERS) + 1j * rng.choice([-1, 1], LAYERS)) * \
                    rng.uniform(0.2, 1.0, LAYERS)
                b = factor["gram"] @ s_vec
                b += 0.01 * (rng.standard_normal(LAYERS) + 1j * rng.standard_normal(LAYERS))
                words = []
                part_exp = []
                part_mant = []
                b_q = np.zeros(LAYERS, dtype=complex)
                inc = [0, 0]
                for part in range(2):
                    seg = b[8 * part:8 * part + 8]
                    peak = np.max(np.maximum(np.abs(seg.real), np.abs(seg.imag)))
                    # The combined word fills up to 27 magnitude bits, less where the slices are weak
                    exp = int(np.floor(np.log2(peak))) + 1 - (CMB_MANT_W - 1) + int(rng.integers(0, 6))
                    re = np.clip(np.round(seg.real / 2.0**exp), -CMB_MAX - 1, CMB_MAX).astype(int)
                    im = np.clip(np.round(seg.imag / 2.0**exp), -CMB_MAX - 1, CMB_MAX).astype(int)
                    lanes = 0
                    lane_mask = (1 << CMB_MANT_W) - 1
                    for j in range(8):
                        lanes |= (int(re[j]) & lane_mask) << (2 * CMB_MANT_W * j)
                        lanes |= (int(im[j]) & lane_mask) << (2 * CMB_MANT_W * j + CMB_MANT_W)
                    b_q[8 * part:8 * part + 8] = (re + 1j * im) * 2.0**exp
                    inc[part] = 1 if rng.random() < 0.03 else 0
                    part_exp.append(exp)
                    part_mant.append((re, im, exp))
                    words.append((lanes, exp, inc[part]))
                for part in range(2):
                    cyc = pf_cycle + RE_LEAD + 2 * sc + part
                    lanes, exp, incomplete = words[part]
                    cycle_events.setdefault(cyc, {})["re"] = (part, tag, lanes, exp & 0xFF, incomplete)
                # Float64 reference of the quantized factor
                z = scipy.linalg.solve_triangular(factor["l_q"], b_q, lower=True, unit_diagonal=True)
                w = z * factor["dinv_q"]
                x = scipy.linalg.solve_triangular(factor["l_q"].conj().T, w, lower=False,
                                                  unit_diagonal=True)
                res.append(dict(x=[[float(v.real), float(v.imag)] for v in x],
                                incomplete=int(inc[0] or inc[1]), exp_b=max(part_exp),
                                exp_z=vector_exponent(part_mant, mask) if mask else 0))
            # Error propagation norms for the checker's bound
            upper_inv = np.linalg.inv(factor["l_q"].conj().T)
            active = [l for l in range(LAYERS) if mask >> l & 1]
            dmax = max(int(factor["dinv_exp"][l]) for l in active) if active else 0
            inverse = upper_inv @ np.diag(factor["dinv_q"]) @ upper_inv.conj().T
            norm_z = float(np.max(np.sum(np.abs(inverse), axis=1)))
            norm_x = float(np.max(np.sum(np.abs(upper_inv), axis=1)))
            prbs.append(dict(norm_z=norm_z, norm_x=norm_x, dmax=dmax, kind=kind, slot=slot, sym=sym, prb=prb, mask=mask, floored=floored,
                             fac_incomplete=fac_incomplete, valid=valid, cond=factor["cond"],
                             special=special or "", res=res, part1=pf_cycle + RE_LEAD + 1))
            t += 24
        end = t + RE_LEAD + 24
        if budget:
            continue
        for cyc in range(start, end + 300):
            ready.setdefault(cyc, ready_p)
        if special == "overflow":
            for cyc in range(start, end + 400):
                ready[cyc] = 0.0
            t = end + 400
        t += 30
    total = t + 700
    if budget:
        total = t + 900

    lines = []
    for cyc in range(total):
        event = cycle_events.get(cyc, {})
        pf = event.get("pf")
        re = event.get("re")
        ready_bit = 1 if budget or rng.random() < ready.get(cyc, 0.9) else 0
        flush_mark = 1 if cyc == flush_at else 0
        fields = [
            1 if pf is not None else 0, pf or 0,
            1 if re else 0, re[0] if re else 0, re[1] if re else 0, re[2] if re else 0,
            re[3] if re else 0, re[4] if re else 0, ready_bit, flush_mark]
        lines.append("%x %x %x %x %x %x %x %x %x %x" % tuple(fields))
    with open(os.path.join(args.out, "det_cycles.txt"), "w") as handle:
        handle.write(f"{total}\n" + "\n".join(lines) + "\n")
    with open(os.path.join(args.out, "det_factors.txt"), "w") as handle:
        handle.write(f"{len(records)}\n")
        for record in records:
            handle.write(" ".join(f"{word:x}" for word in record) + "\n")
    # Resolve the hold-off triggers to TUSER fields for the testbench
    for holdoff in holdoffs:
        holdoff["symbol"] = holdoff["sym"] + 1
        holdoff["prb_index"] = symbol_prbs[holdoff["sym"]][holdoff["prb"]]
        holdoff["backlog"] = int(plan[holdoff["sym"]][0] == KIND_BACKLOG)
        if "live" in holdoff:
            holdoff["live_symbol"] = holdoff["live"] + 1
    with open(os.path.join(args.out, "det_holdoffs.txt"), "w") as handle:
        handle.write(f"{len(holdoffs)}\n")
        for holdoff in holdoffs:
            handle.write("%d %d %d %d %d %d\n" % (holdoff["symbol"], holdoff["prb_index"], holdoff["sc"],
                                                 holdoff["backlog"], holdoff["after"],
                                                 holdoff["length"]))
    with open(os.path.join(args.out, "det_expect.json"), "w") as handle:
        json.dump(dict(prbs=prbs, holdoffs=holdoffs), handle)
    conds = [p["cond"] for p in prbs if p["mask"]]
    if args.case == "column_exp0":
        print("gen_det: every factor with two or more layers has one L column with exponent 0")
    for holdoff in holdoffs:
        print(f"gen_det: hold-off {holdoff['case']} of {holdoff['length']} cycles, "
              f"{holdoff['after']} cycles after symbol {holdoff['symbol']} PRB {holdoff['prb_index']} "
              f"sc {holdoff['sc']} (backlog {holdoff['backlog']}) is presented")
    print(f"gen_det: {len(prbs)} PRBs in {len(plan)} symbols, {total} cycles, "
          f"largest factor condition number {max(conds):.0f}, written to {args.out}")


if __name__ == "__main__":
    main()
