#!/usr/bin/env python3
"""Compare the estimator's H words and noise with a float64 estimator.

The reference applies the estimator of the unit document to the same integer
pilot REs in float64, with no rounding. Each coefficient must be within
0.5 LSB of the PRB exponent plus 3 * (sum of the absolute tap weights) units
of the largest antenna exponent of the occasion, and the noise within 5 %
plus the residual quantization allowance. Masked layers, missed pilot symbols
and noise counts are checked exactly. The words of the occasion cut by the
datapath reset are left out, and every later occasion is checked in full.
"""

import argparse
import json
import os
import sys

import numpy as np

EMPTY = -128


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def load_outputs(path):
    prbs = {}
    order = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            idx = int(fields[1])
            exp = signed(int(fields[2], 16), 8)
            tag = int(fields[3], 16)
            word = int(fields[7], 16)
            if idx == 0:
                current = dict(tag=tag, exp=exp, mant=int(fields[4], 16),
                               nexp=signed(int(fields[5], 16), 8), cnt=int(fields[6], 16),
                               h=np.zeros((16, 4), dtype=complex), words=0)
                order.append(current)
            ant, half = idx // 2, idx % 2
            for j in range(8):
                coef = word >> (32 * j)
                current["h"][8 * half + j, ant] = signed(coef, 16) + 1j * signed(coef >> 16, 16)
            current["words"] += 1
    return order


def reference(last, first, settings):
    """Float64 estimator: H per PRB (layer, antenna) and noise per PRB."""
    comb4, two, tcode_en = settings["comb4"], settings["two"], settings["tcode_en"]
    comb = 4 if comb4 else 2
    n_prb = settings["n_prb"]
    coef = np.array(settings["coef"], dtype=float) / 16384.0
    masks, bounds = settings["masks"], settings["bounds"]
    codes = settings["codes"]

    def products(sym):
        y = np.array(sym["y"], dtype=float)
        y = y[..., 0] + 1j * y[..., 1]
        pil = (np.array(sym["pilot_re"]) + 1j * np.array(sym["pilot_im"])) / 32768.0
        scale = 2.0 ** np.array(sym["exp"], dtype=float)
        return y * np.conj(pil)[None, :] * scale[:, None]

    z1 = products(last)
    if two:
        z0 = products(first)
        t_plus, t_minus = (z0 + z1) / 2, (z0 - z1) / 2
    else:
        t_plus, t_minus = z1, np.zeros_like(z1)

    pairs_per_prb = 2 if comb4 else 3
    pair_est = np.zeros((n_prb, 16, 4, pairs_per_prb), dtype=complex)
    raw = np.zeros((n_prb, 16, 4), dtype=complex)
    for prb in range(n_prb):
        for layer in range(16):
            if layer < len(codes):
                o, f, t = codes[layer]
            else:
                o, f, t = 0, 0, 0
            values = t_minus if (two and tcode_en and t) else t_plus
            sc = [12 * prb + o + comb * n for n in range(12 // comb)]
            glob = [k // comb for k in sc]
            pv = [values[:, k] * (-1.0) ** (f * g) for k, g in zip(sc, glob)]
            pairs = [(0, 1), (1, 2)] if comb4 else [(0, 1), (2, 3), (4, 5)]
            for j, (a, b) in enumerate(pairs):
                pair_est[prb, layer, :, j] = (pv[a] + pv[b]) / 2
            raw[prb, layer] = pair_est[prb, layer].mean(axis=1)

    def in_mask(prb, layer):
        return 0 <= prb < n_prb and (masks[prb] >> layer) & 1

    hs = np.zeros((n_prb, 16, 4), dtype=complex)
    weight_sum = np.zeros((n_prb, 16))
    for prb in range(n_prb):
        for layer in range(16):
            if not in_mask(prb, layer):
                continue
            inside = {0: True}
            for step in (1, 2, 3):
                inside[step] = inside[step - 1] and in_mask(prb + step, layer) and \
                    not (bounds[prb + step] >> layer) & 1
                inside[-step] = inside[-step + 1] and in_mask(prb - step, layer) and \
                    not (bounds[prb - step + 1] >> layer) & 1
            dl = sum(inside[-s] for s in (1, 2, 3))
            dr = sum(inside[s] for s in (1, 2, 3))
            taps = coef[4 * dl + dr]
            for tap in range(7):
                if inside[tap - 3]:
                    hs[prb, layer] += taps[tap] * raw[prb + tap - 3, layer]
                    weight_sum[prb, layer] += abs(taps[tap])
    noise = np.zeros(n_prb)
    counted = [a for a in range(4) if not (settings["ant_mask"] >> a) & 1]
    for prb in range(n_prb):
        layers = [l for l in range(16) if in_mask(prb, l)]
        if not layers or not counted:
            continue
        energy = 0.0
        for layer in layers:
            for a in counted:
                energy += np.sum(np.abs(pair_est[prb, layer, a] - hs[prb, layer, a]) ** 2)
        variance = 0.25 if two else 0.5
        noise[prb] = energy / (len(layers) * pairs_per_prb * variance)
    return hs, weight_sum, noise


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    with open(os.path.join(args.dir, "chest_stim.json")) as handle:
        stim = json.load(handle)
    outputs = load_outputs(os.path.join(args.dir, "chest_out.txt"))
    cleared_slot = stim.get("cleared_slot", -1)
    cut = [out for out in outputs if (out["tag"] >> 20) & 0x3FF == cleared_slot]
    outputs = [out for out in outputs if (out["tag"] >> 20) & 0x3FF != cleared_slot]
    if cleared_slot >= 0:
        print(f"check_chest: {len(cut)} PRBs of slot {cleared_slot} left before the datapath reset, not checked")
    occasions = stim["occasions"]
    errors = 0
    checked = 0
    worst = 0.0
    index = 0
    for number, last in enumerate(occasions):
        if "settings" not in last or last["slot"] == cleared_slot:
            continue
        settings = last["settings"]
        first = occasions[number - 1] if settings["two"] else None
        hs, weight_sum, noise = reference(last, first, settings)
        ok = last["ok"] and (first is None or first["ok"])
        exps = np.array(last["exp"])
        if settings["two"]:
            exps = np.maximum(exps, np.array(first["exp"])) - 1
        counted = sum(1 for a in range(4) if not (settings["ant_mask"] >> a) & 1)
        print(f"check_chest: occasion {last['name']}, ok {ok}")
        for prb in range(settings["n_prb"]):
            out = outputs[index]
            index += 1
            tag_prb = (out["tag"] >> 4) & 0x1FF
            if tag_prb != prb or out["words"] != 8:
                print(f"  PRB {prb}: tag PRB {tag_prb} or {out['words']} words")
                errors += 1
                continue
            mask = settings["masks"][prb]
            if not ok:
                if out["exp"] != EMPTY or np.any(out["h"] != 0) or out["mant"] != 0 or \
                        out["nexp"] != EMPTY or out["cnt"] != 0:
                    print(f"  PRB {prb}: missed occasion must give zero H, empty exponents, count 0")
                    errors += 1
                checked += 1
                continue
            if out["cnt"] != counted:
                print(f"  PRB {prb}: noise count {out['cnt']}, expected {counted}")
                errors += 1
            for layer in range(16):
                if not (mask >> layer) & 1 and np.any(out["h"][layer] != 0):
                    print(f"  PRB {prb}: layer {layer} outside the mask is not zero")
                    errors += 1
            if mask == 0:
                if out["exp"] != EMPTY or np.any(out["h"] != 0):
                    print(f"  PRB {prb}: empty mask must give zero H with the empty exponent")
                    errors += 1
                continue
            scale = 2.0 ** out["exp"]
            got = out["h"] * scale
            ref = hs[prb]
            tol = 0.5 * scale * np.sqrt(2) + 3 * (weight_sum[prb][:, None] + 1) * 2.0 ** exps.max()
            err = np.abs(got - ref)
            worst = max(worst, float(np.max(err / tol)))
            if np.any(err > tol):
                bad = np.argwhere(err > tol)[0]
                print(f"  PRB {prb}: H layer {bad[0]} antenna {bad[1]} is {got[tuple(bad)]:.1f},"
                      f" float {ref[tuple(bad)]:.1f}, tolerance {tol[tuple(bad)]:.1f}")
                errors += 1
            peak = np.max(np.maximum(np.abs(out["h"].real), np.abs(out["h"].imag)))
            if not 2 ** 14 <= peak <= 2 ** 15:
                print(f"  PRB {prb}: H peak {peak} is not normalized to 16 bits")
                errors += 1
            got_noise = out["mant"] * 2.0 ** out["nexp"] if out["nexp"] != EMPTY else 0.0
            step = 2.0 ** (2 * exps.max() + 4)
            terms = bin(mask).count("1") * (2 if settings["comb4"] else 3) * counted
            noise_tol = 0.05 * noise[prb] + 8 * step * terms / max(1, bin(mask).count("1"))
            if abs(got_noise - noise[prb]) > noise_tol:
                print(f"  PRB {prb}: noise {got_noise:.4g}, float {noise[prb]:.4g}")
                errors += 1
            checked += 1
    if index != len(outputs):
        print(f"check_chest: {len(outputs) - index} extra PRBs in the output")
        errors += 1
    print(f"check_chest: {checked} PRBs checked, worst H error {worst:.2f} of its tolerance")
    if errors or checked == 0:
        print(f"check_chest: FAIL with {errors} errors")
        sys.exit(1)
    print("check_chest: PASS")


if __name__ == "__main__":
    main()
