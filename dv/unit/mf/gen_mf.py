#!/usr/bin/env python3
"""Write matched-filter stimulus: H RAM contents, prefetches, data REs and Gram H words."""

import argparse
import json
import os

import numpy as np

TAG_SC, TAG_PRB, TAG_SYM, TAG_KIND, TAG_SLOT, TAG_DBANK, TAG_HBANK = 0, 4, 13, 17, 20, 30, 31
KIND_LIVE, KIND_PILOT_LAST = 0, 3
N_PRB = 12
CLEAR_CYCLES = 16
# Longest time from an RE to its second link word, above the unit's latency
IN_FLIGHT = 24


def rand_h(rng, scale):
    h = rng.standard_normal((4, 16)) + 1j * rng.standard_normal((4, 16))
    h *= scale / np.max(np.abs(np.concatenate([h.real, h.imag])))
    return np.clip(np.round(h.real), -32768, 32767).astype(int), np.clip(np.round(h.imag), -32768, 32767).astype(int)


def words_of(h_re, h_im):
    words = []
    for w in range(8):
        ant, half = w // 2, w % 2
        word = 0
        for j in range(8):
            layer = 8 * half + j
            word |= ((int(h_im[ant, layer]) & 0xFFFF) << 16 | (int(h_re[ant, layer]) & 0xFFFF)) << (32 * j)
        words.append(word)
    return words


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--clear", action="store_true",
                        help="add a datapath clear inside a PRB, then more PRBs and a Gram")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    hram = {}
    for bank in (0, 1):
        for prb in range(N_PRB):
            h_re, h_im = rand_h(rng, 32767 if prb % 5 else 9000)
            exp = int(rng.integers(-12, 8)) if prb != 7 else -128
            if exp == -128:
                h_re[:] = 0
                h_im[:] = 0
            hram[(bank, prb)] = dict(exp=exp, re=h_re.tolist(), im=h_im.tolist())

    events = []  # cycle, kind (0 prefetch, 1 data, 2 gram word, 3 clear), fields
    data_res = []
    cycle = 50
    bank = 1

    def live_prb(prb, cycle, sym, count=12, skip_prefetch=False):
        """Prefetch 24 cycles before issue, data 6 cycles after issue."""
        issue = cycle + 24
        tag_base = prb << TAG_PRB | sym << TAG_SYM | KIND_LIVE << TAG_KIND | 300 << TAG_SLOT | bank << TAG_HBANK
        if not skip_prefetch:
            events.append((cycle, 0, dict(tag=tag_base)))
        for sc in range(count):
            y = rng.integers(-32768, 32768, size=(4, 2))
            if sc % 4 == 1:
                y //= 64
            expo = rng.integers(0, 16, size=4) if sc % 3 else rng.integers(0, 3, size=4)
            ok = 0 if (prb == 5 and sc == 4) else 1
            if not ok:
                y[:] = 0
                expo[:] = 0
            tag = tag_base | sc << TAG_SC
            rec = dict(tag=tag, y=y.tolist(), exp=expo.tolist(), ok=ok, prb=prb, bank=bank,
                       cycle=issue + 6 + 2 * sc, hit=not skip_prefetch, may_lose=False)
            data_res.append(rec)
            events.append((rec["cycle"], 1, rec))
        return issue

    for prb in range(N_PRB):
        live_prb(prb, cycle, 6, skip_prefetch=prb == 3)
        cycle += 24
    # Gram PRBs from the other bank's words, in a later window
    cycle += 100
    grams = []

    def gram_prbs(first, count, sym):
        for prb in range(first, first + count):
            gram_prb(prb, sym)

    def gram_prb(prb, sym):
        nonlocal cycle
        entry = hram[(0, prb + 4)]
        tag = (prb + 4) << TAG_PRB | sym << TAG_SYM | KIND_PILOT_LAST << TAG_KIND | 300 << TAG_SLOT
        noise = dict(mant=int(rng.integers(0, 1 << 24)), exp=int(rng.integers(-20, 20)), cnt=int(rng.integers(0, 5)))
        words = words_of(np.array(entry["re"]), np.array(entry["im"]))
        for w in range(8):
            events.append((cycle + w, 2, dict(idx=w, word=words[w], exp=entry["exp"], tag=tag, noise=noise)))
        grams.append(dict(cycle=cycle, prb=prb + 4, tag=tag, exp=entry["exp"], noise=noise))
        cycle += 24

    gram_prbs(0, 6, 2)

    # Datapath clear with REs in flight, then PRBs with fresh prefetches and a Gram
    clears = []
    if args.clear:
        cycle += 100
        live_prb(0, cycle, 9)
        cycle += 24
        issue = live_prb(1, cycle, 9, count=6)
        clear_at = issue + 6 + 2 * 5 + 1
        events.append((clear_at, 3, dict()))
        clears.append(clear_at)
        for rec in data_res:
            if rec["cycle"] + IN_FLIGHT > clear_at:
                rec["may_lose"] = True
        cycle = clear_at + CLEAR_CYCLES + 40
        for prb in range(2, 6):
            live_prb(prb, cycle, 9)
            cycle += 24
        cycle += 100
        gram_prbs(0, 2, 11)

    with open(os.path.join(args.out, "mf_events.hex"), "w") as handle:
        for cyc, kind, fields in sorted(events, key=lambda e: e[0]):
            word = cyc | kind << 32
            if kind == 3:
                pass
            elif kind == 0:
                word |= fields["tag"] << 40
            elif kind == 1:
                ydata = 0
                for a in range(4):
                    ydata |= (fields["y"][a][0] & 0xFFFF) << (32 * a) | (fields["y"][a][1] & 0xFFFF) << (32 * a + 16)
                edata = sum(int(e) << (4 * a) for a, e in enumerate(fields["exp"]))
                word |= fields["tag"] << 40 | ydata << 72 | edata << 200 | fields["ok"] << 216
            else:
                n = fields["noise"]
                word |= fields["tag"] << 40 | fields["word"] << 72 | (fields["exp"] & 0xFF) << 328
                word |= fields["idx"] << 336 | n["mant"] << 340 | (n["exp"] & 0xFF) << 364 | n["cnt"] << 372
            handle.write(f"{word:096x}\n")
    with open(os.path.join(args.out, "mf_hram.hex"), "w") as handle:
        for bank in (0, 1):
            for prb in range(512):
                entry = hram.get((bank, prb))
                for w in range(8):
                    if entry is None:
                        handle.write("0" * 66 + "\n")
                    else:
                        word = words_of(np.array(entry["re"]), np.array(entry["im"]))[w]
                        handle.write(f"{(entry['exp'] & 0xFF) << 256 | word:066x}\n")
    with open(os.path.join(args.out, "mf_count.hex"), "w") as handle:
        handle.write(f"{len(events):08x}\n")
    with open(os.path.join(args.out, "mf_stim.json"), "w") as handle:
        json.dump(dict(hram={f"{b},{p}": v for (b, p), v in hram.items()}, data=data_res, grams=grams,
                       clears=clears), handle)
    print(f"gen_mf: {len(data_res)} data REs, {len(grams)} Gram PRBs, {len(events)} events, "
          f"datapath clears at {clears}")


if __name__ == "__main__":
    main()
