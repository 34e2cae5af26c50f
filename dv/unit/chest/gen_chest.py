#!/usr/bin/env python3
"""Write pilot RE stimulus for the estimator testbench.

Every occasion is a synthetic channel per layer and antenna that varies slowly
across subcarriers, sent through comb 2 or comb 4 pilots with the frequency and
time cover codes, plus complex Gaussian noise. One occasion is cut by a
datapath reset in its last pilot symbol, and its remaining REs are not driven.
The stimulus and the settings of every occasion are saved for check_chest.py.
"""

import argparse
import json
import os

import numpy as np

# Field positions of rtl/include
TAG_SC, TAG_PRB, TAG_SYM, TAG_KIND, TAG_SLOT, TAG_DBANK, TAG_HBANK = 0, 4, 13, 17, 20, 30, 31
KIND_PILOT_FIRST, KIND_PILOT_LAST = 2, 3
RECTL_RE, RECTL_BIN, RECTL_PILOT, RECTL_COMB_POS = 0, 12, 24, 56
RECTL_MASK, RECTL_BOUNDARY, RECTL_PRB_FIRST, RECTL_PRB_LAST, RECTL_SYM_LAST = 58, 74, 92, 93, 94
DESC_W = 3247
DESC_COMB4, DESC_TCODE_EN = 26, 27
DESC_COMB_OFF, DESC_FCODE, DESC_TCODE, DESC_ANT_MASK, DESC_SMOOTH = 303, 335, 351, 367, 1455
SLICE = 5
N_PRB = 10
GAP = 700
CLEAR_PRB = 5
CLEAR_CYCLES = 16


def smoothing_sets(rng, sharp):
    """Coefficient sets 4 dl + dr, taps for PRBs P-3..P+3, int16 with 14 fraction bits."""
    sets = []
    for dl in range(4):
        for dr in range(4):
            weights = np.zeros(7)
            for tap in range(7):
                offset = tap - 3
                if -dl <= offset <= dr:
                    weights[tap] = (4.0 - abs(offset)) ** (2 if sharp else 1)
            weights /= weights.sum()
            weights *= 1.0 + 0.02 * rng.standard_normal()
            sets.append([int(round(w * 16384)) for w in weights])
    return sets


def layer_codes(comb4, two, tcode_en, count, rng):
    comb = 4 if comb4 else 2
    triples = []
    for t in (0, 1) if (two and tcode_en) else (0,):
        for f in (0, 1):
            for o in range(comb):
                triples.append((o, f, t))
    order = rng.permutation(len(triples))
    return [triples[i] for i in order[:count]]


def make_masks(rng, layers, style):
    masks, bounds = [], []
    full = (1 << layers) - 1
    for prb in range(N_PRB):
        if style == "full":
            mask = full
        else:
            mask = int(rng.integers(0, full + 1)) | (1 if prb % 3 else 0)
            if prb == 4:
                mask = 0
        bound = 0
        if style != "full":
            bound = int(rng.integers(0, 1 << layers)) & int(rng.integers(0, 1 << layers))
        masks.append(mask)
        bounds.append(bound)
    return masks, bounds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    scenarios = [
        dict(name="comb2_one", comb4=0, two=0, tcode_en=0, layers=4, masks="vary", miss=None, ant_mask=0),
        dict(name="comb4_two_tcode", comb4=1, two=1, tcode_en=1, layers=16, masks="full", miss=None,
             ant_mask=0),
        dict(name="comb4_two_avg", comb4=1, two=1, tcode_en=0, layers=8, masks="vary", miss=None,
             ant_mask=0b0100),
        dict(name="comb2_two_tcode", comb4=0, two=1, tcode_en=1, layers=8, masks="vary", miss=None,
             ant_mask=0),
        dict(name="comb4_two_missed_first", comb4=1, two=1, tcode_en=1, layers=16, masks="vary",
             miss="first", ant_mask=0),
        dict(name="comb4_one_missed", comb4=1, two=0, tcode_en=0, layers=8, masks="vary",
             miss="last", ant_mask=0),
        dict(name="comb4_two_cleared", comb4=1, two=1, tcode_en=1, layers=16, masks="vary", miss=None,
             ant_mask=0, clear=True),
        dict(name="comb4_two_vary", comb4=1, two=1, tcode_en=1, layers=16, masks="vary", miss=None,
             ant_mask=0b1001),
    ]

    desc = []
    records = []
    occasions = []
    cycle = 40
    hbank = 0
    clear_cycle = 0
    cleared_slot = -1
    for number, scenario in enumerate(scenarios):
        dbank = number % 2
        comb4, two, tcode_en = scenario["comb4"], scenario["two"], scenario["tcode_en"]
        comb = 4 if comb4 else 2
        codes = layer_codes(comb4, two, tcode_en, scenario["layers"], rng)
        coef = smoothing_sets(rng, number % 2 == 1)
        masks, bounds = make_masks(rng, scenario["layers"], scenario["masks"])

        # Descriptor bank of the occasion
        value = 0
        value |= comb4 << DESC_COMB4
        value |= tcode_en << DESC_TCODE_EN
        for layer, (o, f, t) in enumerate(codes):
            value |= o << (DESC_COMB_OFF + 2 * layer)
            value |= f << (DESC_FCODE + layer)
            value |= t << (DESC_TCODE + layer)
        full_ant_mask = (scenario["ant_mask"] << (4 * SLICE)) | 0x3 << 60
        value |= full_ant_mask << DESC_ANT_MASK
        for e in range(16):
            for tap in range(7):
                value |= (coef[e][tap] & 0xFFFF) << (DESC_SMOOTH + (e * 7 + tap) * 16)
        desc.append(value)

        # Channel per layer, antenna and subcarrier
        n_sc = 12 * N_PRB
        k = np.arange(n_sc)
        amp = rng.uniform(0.3, 1.0, size=(16, 4)) * 2 ** 12
        phase = rng.uniform(0, 2 * np.pi, size=(16, 4))
        slope = rng.uniform(-0.03, 0.03, size=(16, 4))
        chan = amp[:, :, None] * np.exp(1j * (phase[:, :, None] + slope[:, :, None] * k[None, None, :]))
        noise_std = 2 ** 12 * 10 ** (-25 / 20)
        symbols = [0, 1] if two else [1]
        slot = 100 + number
        pilot_sym = 2
        first_cycle = cycle
        pilots = {}
        for u in symbols:
            pil = (rng.choice([-1, 1], size=n_sc) + 1j * rng.choice([-1, 1], size=n_sc)) * 23170
            pilots[u] = pil
            expo = rng.integers(0, 4, size=4)
            received = np.zeros((4, n_sc), dtype=complex)
            for layer, (o, f, t) in enumerate(codes):
                sign = np.where((k % comb) == o, 1.0, 0.0)
                sign *= (-1.0) ** (f * (k // comb))
                sign *= (-1.0) ** (t * u if (two and tcode_en) else 0)
                active = np.array([(masks[p] >> layer) & 1 for p in k // 12], dtype=float)
                received += chan[layer] * (pil / 32768.0)[None, :] * (sign * active)[None, :]
            received += noise_std / np.sqrt(2) * (rng.standard_normal((4, n_sc)) +
                                                  1j * rng.standard_normal((4, n_sc)))
            ok = 1
            if (scenario["miss"] == "first" and u == 0) or (scenario["miss"] == "last" and u == 1):
                ok = 0
            y = np.zeros((4, n_sc, 2), dtype=np.int64)
            for a in range(4):
                scaled = received[a] / 2.0 ** expo[a]
                y[a, :, 0] = np.clip(np.round(scaled.real), -32768, 32767)
                y[a, :, 1] = np.clip(np.round(scaled.imag), -32768, 32767)
            if not ok:
                y[:] = 0
                expo = np.zeros(4, dtype=np.int64)
            kind = KIND_PILOT_FIRST if (two and u == 0) else KIND_PILOT_LAST
            sym = pilot_sym + u - (0 if two else 1)
            # Cut the last pilot symbol in the middle of a PRB
            driven = n_sc
            if scenario.get("clear") and kind == KIND_PILOT_LAST:
                driven = 12 * CLEAR_PRB + 5
                clear_cycle = cycle + 2 * driven + 1
                cleared_slot = slot
            for re in range(driven):
                prb = re // 12
                tag = (re % 12) << TAG_SC | prb << TAG_PRB | sym << TAG_SYM | kind << TAG_KIND
                tag |= slot << TAG_SLOT | dbank << TAG_DBANK | hbank << TAG_HBANK
                pr = int(np.real(pil[re])) & 0xFFFF
                pi = int(np.imag(pil[re])) & 0xFFFF
                ctl = re << RECTL_RE | (100 + re) << RECTL_BIN | (pi << 16 | pr) << RECTL_PILOT
                ctl |= (re % comb) << RECTL_COMB_POS | masks[prb] << RECTL_MASK
                ctl |= bounds[prb] << RECTL_BOUNDARY
                ctl |= (1 if re % 12 == 0 else 0) << RECTL_PRB_FIRST
                ctl |= (1 if re % 12 == 11 else 0) << RECTL_PRB_LAST
                ctl |= (1 if re == n_sc - 1 else 0) << RECTL_SYM_LAST
                ydata = 0
                for a in range(4):
                    ydata |= (int(y[a, re, 0]) & 0xFFFF) << (32 * a)
                    ydata |= (int(y[a, re, 1]) & 0xFFFF) << (32 * a + 16)
                edata = 0
                for a in range(4):
                    edata |= int(expo[a]) << (4 * a)
                records.append(dict(cycle=cycle + 2 * re, tag=tag, y=ydata, exp=edata, ok=ok, ctl=ctl,
                                    scenario=number))
            occasions.append(dict(
                name=scenario["name"], u=u, kind=kind, slot=slot, sym=sym, dbank=dbank, hbank=hbank,
                ok=ok, exp=[int(e) for e in expo], y=y.tolist(), pilot_re=np.real(pil).astype(int).tolist(),
                pilot_im=np.imag(pil).astype(int).tolist(), start=cycle))
            cycle += GAP
        occasions[-1]["settings"] = dict(
            comb4=comb4, two=two, tcode_en=tcode_en, codes=codes, coef=coef, masks=masks,
            bounds=bounds, ant_mask=scenario["ant_mask"], n_prb=N_PRB, first_cycle=first_cycle)
        hbank ^= 1
        cycle += 200

    # Records: cycle, tag, y, exp, ok, ctl packed into 320 bits
    with open(os.path.join(args.out, "chest_re.hex"), "w") as handle:
        for rec in records:
            word = rec["cycle"] | rec["tag"] << 32 | rec["y"] << 64 | rec["exp"] << 192
            word |= rec["ok"] << 208 | rec["ctl"] << 209 | rec["scenario"] << 304
            handle.write(f"{word:080x}\n")
    with open(os.path.join(args.out, "chest_desc.hex"), "w") as handle:
        for value in desc:
            handle.write(f"{value:0{(DESC_W + 3) // 4}x}\n")
    with open(os.path.join(args.out, "chest_count.hex"), "w") as handle:
        handle.write(f"{len(records):08x}\n")
        handle.write(f"{clear_cycle:08x}\n")
        handle.write(f"{CLEAR_CYCLES:08x}\n")
    with open(os.path.join(args.out, "chest_stim.json"), "w") as handle:
        json.dump(dict(slice_index=SLICE, occasions=occasions, desc=[hex(d) for d in desc],
                       clear_cycle=clear_cycle, cleared_slot=cleared_slot), handle)
    print(f"gen_chest: {len(scenarios)} occasions, {len(records)} pilot REs, datapath reset in cycle"
          f" {clear_cycle}, last cycle {cycle}")


if __name__ == "__main__":
    main()
