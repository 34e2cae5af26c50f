#!/usr/bin/env python3
"""Compare matched-filter link words with float64 H^H y and H^H H.

The tolerance of a lane is 0.75 LSB of the link exponent (rounding of both
components) plus one LSB of 2^(E + Ey) per antenna for the alignment floor.
Missing H, empty exponents and ok clear must give zero lanes with the empty
exponent, and Gram part 0 must carry the noise partial.
"""

import argparse
import json
import os
import sys

import numpy as np

EMPTY = -128
LINK = dict(exp=384, tag=392, valid=424, ok=425, nmant=426, nexp=450, ncnt=458, part=461)
TAG_KIND, TAG_SC, KIND_GRAM = 17, 0, 5


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def field(word, lsb, bits):
    return (word >> lsb) & ((1 << bits) - 1)


def lanes(word):
    return np.array([signed(field(word, 48 * j, 24), 24) + 1j * signed(field(word, 48 * j + 24, 24), 24)
                     for j in range(8)])


def upper_entries():
    return [(r, c) for r in range(16) for c in range(r, 16)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    with open(os.path.join(args.dir, "mf_stim.json")) as handle:
        stim = json.load(handle)
    # Link words by tag and part, so that words lost at a datapath clear can be told apart
    links = {}
    errors = 0
    with open(os.path.join(args.dir, "mf_out.txt")) as handle:
        for line in handle:
            word = int(line.split()[1], 16)
            key = (field(word, LINK["tag"], 32), field(word, LINK["part"], 5))
            if key in links:
                print(f"  link word for tag {key[0]:08x} part {key[1]} seen twice")
                errors += 1
            links[key] = word
    hram = {key: (np.array(v["re"]) + 1j * np.array(v["im"]), v["exp"]) for key, v in stim["hram"].items()}
    worst = 0.0
    position = 0
    lost = 0

    def compare(got_word, ref, allowance, label):
        nonlocal errors, worst
        exp = signed(field(got_word, LINK["exp"], 8), 8)
        got = lanes(got_word) * 2.0 ** exp
        tol = 0.75 * 2.0 ** exp * np.sqrt(2) + allowance
        err = np.abs(got - ref)
        worst = max(worst, float(np.max(err / tol)))
        if np.any(err > tol):
            print(f"  {label}: lane error {np.max(err):.3g} over tolerance {np.min(tol):.3g}")
            errors += 1

    def expect_zero(word, label):
        nonlocal errors
        if field(word, 0, 384) != 0 or signed(field(word, LINK["exp"], 8), 8) != EMPTY:
            print(f"  {label}: expected zero lanes with the empty exponent")
            errors += 1

    for re in stim["data"]:
        h, h_exp = hram[f"{re['bank']},{re['prb']}"]
        y = np.array([complex(a[0], a[1]) for a in re["y"]]) * 2.0 ** np.array(re["exp"])
        ey = max(re["exp"])
        for part in (0, 1):
            label = f"PRB {re['prb']} tag {re['tag']:08x} part {part}"
            word = links.pop((re["tag"], part), None)
            if word is None:
                if re.get("may_lose"):
                    lost += 1
                else:
                    print(f"  {label}: no link word")
                    errors += 1
                continue
            position += 1
            if field(word, LINK["ok"], 1) != re["ok"]:
                print(f"  {label}: ok flag differs")
                errors += 1
            if not re["hit"] or not re["ok"] or h_exp == EMPTY:
                expect_zero(word, label)
                continue
            layers = range(8 * part, 8 * part + 8)
            ref = np.array([np.sum(np.conj(h[:, l]) * y) for l in layers]) * 2.0 ** h_exp
            compare(word, ref, 4 * 2.0 ** (h_exp + ey), label)
    entries = upper_entries()
    for gram in stim["grams"]:
        h, h_exp = hram[f"0,{gram['prb']}"]
        gram_tag = (gram["tag"] & ~(7 << TAG_KIND) & ~(15 << TAG_SC)) | KIND_GRAM << TAG_KIND
        for part in range(17):
            label = f"Gram PRB {gram['prb']} part {part}"
            word = links.pop((gram_tag, part), None)
            if word is None:
                print(f"  {label}: no link word")
                errors += 1
                continue
            position += 1
            if field(word, LINK["ok"], 1) != 1:
                print(f"  {label}: Gram ok flag clear")
                errors += 1
            noise = (field(word, LINK["nmant"], 24), signed(field(word, LINK["nexp"], 8), 8),
                     field(word, LINK["ncnt"], 3))
            expected_noise = (gram["noise"]["mant"], gram["noise"]["exp"], gram["noise"]["cnt"]) \
                if part == 0 else (0, EMPTY, 0)
            if noise != expected_noise:
                print(f"  {label}: noise fields {noise}, expected {expected_noise}")
                errors += 1
            if h_exp == EMPTY:
                expect_zero(word, label)
                continue
            ref = np.array([np.sum(np.conj(h[:, r]) * h[:, c]) for r, c in entries[8 * part:8 * part + 8]])
            compare(word, ref * 2.0 ** (2 * h_exp), 0.0, label)
    if links:
        print(f"check_mf: {len(links)} extra link words")
        errors += 1
    if stim.get("clears") and lost == 0:
        print("check_mf: no link word was lost at the datapath clear")
        errors += 1
    print(f"check_mf: {position} link words compared, worst error {worst:.2f} of its tolerance, "
          f"{lost} lost at {len(stim.get('clears', []))} datapath clears")
    if errors or position == 0:
        print(f"check_mf: FAIL with {errors} errors")
        sys.exit(1)
    print("check_mf: PASS")


if __name__ == "__main__":
    main()
