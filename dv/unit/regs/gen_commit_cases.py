#!/usr/bin/env python3
"""Write commit check cases with their expected codes for the register file testbench.

Each line holds a descriptor, whether it is made active after a passing commit, one more PRB
table entry to write (index 0 for none), and the expected lowest code and fail bitmap, computed
here from the commit rules of the register file document. The active descriptor and the PRB
tables of both banks are tracked across lines, so transition and PRB table cases follow the
descriptor of an earlier line.
"""

import argparse
import os
import random

EMPTY, DATA, PILOT, CAL = 0, 1, 2, 3
POINTS = {0: 1024, 1: 2048, 2: 4096, 3: 8192}
READOUT = {0: 2256, 1: 4304, 2: 8400, 3: 8400}
LONG_CP = {0: 88, 1: 176, 2: 352}
NORMAL_CP = {0: 72, 1: 144, 2: 288}

CODES = ["OK", "BANK_BUSY", "FFT_SIZE", "CADENCE", "NPRB_ZERO", "NPRB_SIZE", "FIRST_BIN",
         "READOUT", "PRE_PILOT", "OCC_COUNT", "OCC_LENGTH", "LAYER_OFFSET", "LAYER_DUP",
         "TCODE", "CAL_REF", "TRANS_DRAIN", "TRANS_READOUT", "CAL_SUBBAND", "CP_LEAD",
         "PRB_TABLE"]
MAX_PRB = 273


def code(name):
    return CODES.index(name)


def baseline(size=2, cadence=1, nprb=None):
    """A legal descriptor at one size, 16 layers on comb 4 with time codes."""
    points = POINTS[size]
    if nprb is None:
        nprb = min(273, points // 12)
    types = [DATA] * 14
    types[2] = types[3] = PILOT
    types[10] = types[11] = PILOT
    return {
        "size": size, "cadence": cadence, "nprb": nprb,
        "first_bin": (points - 12 * nprb) // 2,
        "comb4": 1, "tcode_en": 1,
        "cal_ref": 5,
        "subbands": 1,
        "sb_prbs": nprb,
        "types": types,
        "offsets": [layer % 4 for layer in range(16)],
        "fcodes": [(layer // 4) % 2 for layer in range(16)],
        "tcodes": [layer // 8 for layer in range(16)],
        "ant_mask": 0,
        "used": 0xFFFF,
        "cp": [LONG_CP.get(size, 352)] + [NORMAL_CP.get(size, 288)] * 13,
    }


def occasions(types):
    """Runs of adjacent pilot symbols as (start, length)."""
    runs = []
    index = 0
    while index < 14:
        if types[index] == PILOT:
            start = index
            while index < 14 and types[index] == PILOT:
                index += 1
            runs.append((start, index - start))
        else:
            index += 1
    return runs


def check(desc, old, full_build, shadow_table, active_table):
    """Failing codes of a commit of desc after old (None: the reset descriptor).

    The tables map a PRB entry to its layer mask; an entry never written counts as zero.
    """
    fails = set()
    size, cadence, nprb = desc["size"], desc["cadence"], desc["nprb"]
    points = POINTS[size]
    if size == 3:
        fails.add("FFT_SIZE")
    if cadence not in (1, 2, 4):
        fails.add("CADENCE")
    if nprb == 0:
        fails.add("NPRB_ZERO")
    if 12 * nprb > points:
        fails.add("NPRB_SIZE")
    if desc["first_bin"] + 12 * nprb > points:
        fails.add("FIRST_BIN")
    if READOUT[size] + 24 * nprb + 64 > 4 * cadence * (min(desc["cp"]) + points):
        fails.add("READOUT")
    types = desc["types"]
    first_pilot = types.index(PILOT) if PILOT in types else 14
    if sum(1 for index in range(first_pilot) if types[index] == DATA) > 3:
        fails.add("PRE_PILOT")
    runs = occasions(types)
    if len(runs) > 2:
        fails.add("OCC_COUNT")
    if any(length >= 3 for _, length in runs):
        fails.add("OCC_LENGTH")
    used_bits = 0
    for mask in shadow_table.values():
        used_bits |= mask
    used = [layer for layer in range(16) if used_bits >> layer & 1]
    if not desc["comb4"] and any(desc["offsets"][layer] >= 2 for layer in used):
        fails.add("LAYER_OFFSET")
    keys = [(desc["offsets"][layer], desc["fcodes"][layer],
             desc["tcodes"][layer] if desc["tcode_en"] else 0) for layer in used]
    if len(set(keys)) != len(keys):
        fails.add("LAYER_DUP")
    if desc["tcode_en"] and any(length == 1 for _, length in runs):
        fails.add("TCODE")
    if full_build and desc["ant_mask"] >> desc["cal_ref"] & 1:
        fails.add("CAL_REF")
    if full_build and CAL in types:
        subbands, sb_prbs = desc["subbands"], desc["sb_prbs"]
        if not 1 <= subbands <= 8 or sb_prbs == 0 or nprb > subbands * sb_prbs \
                or nprb + sb_prbs <= subbands * sb_prbs:
            fails.add("CAL_SUBBAND")
    # A port leading by 64 cycles still finds its CP
    if cadence * min(desc["cp"]) < 64 + cadence:
        fails.add("CP_LEAD")
    if old is not None:
        old_points = POINTS[old["size"]]
        cp0 = desc["cp"][0]
        # New symbol 0 reaches the paths after the old last symbol drained
        drain_left = cadence * (4 * (cp0 + points) - 2 * points)
        drain_right = -old["cadence"] + 2 * old_points + 128
        if not drain_left > drain_right:
            fails.add("TRANS_DRAIN")
        # New symbol 0 ends after the old readout ended
        start_left = cadence * 4 * (cp0 + points) - cadence
        start_right = -old["cadence"] + READOUT[old["size"]] + 24 * old["nprb"] + 128
        if not start_left > start_right:
            fails.add("TRANS_READOUT")
    # A slot without an occasion keeps the carrier and the masks of the one it follows
    if PILOT not in types and DATA in types:
        old_nprb = old["nprb"] if old is not None else 0
        old_first_bin = old["first_bin"] if old is not None else 0
        if nprb != old_nprb or desc["first_bin"] != old_first_bin or \
                any(shadow_table.get(entry, 0) != active_table.get(entry, 0)
                    for entry in range(min(nprb, MAX_PRB))):
            fails.add("PRB_TABLE")
    bitmap = sum(1 << code(name) for name in fails)
    lowest = min((code(name) for name in fails), default=0)
    return lowest, bitmap


def words(desc):
    """Register words of a descriptor, in the order the testbench writes them."""
    fmt = desc["size"] | desc["cadence"] << 4 | desc["comb4"] << 8 | desc["tcode_en"] << 9
    carrier = desc["nprb"] | desc["first_bin"] << 16
    symt = sum(value << (2 * index) for index, value in enumerate(desc["types"]))
    comb = sum(value << (2 * index) for index, value in enumerate(desc["offsets"]))
    codes = sum(value << index for index, value in enumerate(desc["fcodes"]))
    codes |= sum(value << (16 + index) for index, value in enumerate(desc["tcodes"]))
    cal = desc["cal_ref"] | desc["subbands"] << 16 | desc["sb_prbs"] << 20
    extra_index, extra_word = desc.get("extra", (0, 0))
    return [fmt, carrier, cal, symt, comb, codes, desc["ant_mask"] & 0xFFFFFFFF,
            desc["ant_mask"] >> 32, desc["used"]] + desc["cp"] + [extra_index, extra_word]


def random_desc(rng):
    size = rng.choice([0, 1, 2, 2, 3]) if rng.random() < 0.9 else 3
    desc = baseline(min(size, 2), rng.choice([1, 2, 4]))
    desc["size"] = size
    if rng.random() < 0.15:
        desc["cadence"] = rng.randrange(8)
    points = POINTS[size]
    desc["nprb"] = rng.choice([0, 1, rng.randrange(1, 512), min(511, points // 12),
                               min(511, points // 12 + 1)])
    desc["first_bin"] = rng.randrange(4096) if rng.random() < 0.3 else \
        max(0, (points - 12 * desc["nprb"]) // 2)
    desc["cp"] = [rng.choice([rng.randrange(1024), desc["cp"][1]]) for _ in range(14)]
    if rng.random() < 0.5:
        desc["types"] = [rng.choice([EMPTY, DATA, DATA, PILOT, CAL]) for _ in range(14)]
    desc["comb4"] = rng.randrange(2)
    desc["tcode_en"] = rng.randrange(2)
    desc["offsets"] = [rng.randrange(4) for _ in range(16)]
    desc["fcodes"] = [rng.randrange(2) for _ in range(16)]
    desc["tcodes"] = [rng.randrange(2) for _ in range(16)]
    desc["used"] = rng.choice([1 << rng.randrange(16), rng.randrange(1 << 16), 0,
                               (1 << rng.randrange(1, 5)) - 1])
    desc["cal_ref"] = rng.randrange(64)
    desc["subbands"] = rng.choice([1, rng.randrange(1, 9), rng.randrange(16)])
    desc["sb_prbs"] = rng.choice([-(-desc["nprb"] // desc["subbands"]) if desc["subbands"] else 0,
                                  rng.randrange(512)])
    desc["ant_mask"] = rng.choice([0, 1 << rng.randrange(64), rng.getrandbits(64)])
    return desc


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", choices=["full", "base"], default="full")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=80)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    full_build = args.build == "full"

    cases = []

    def add(name, desc, activate=False):
        cases.append((name, desc, activate))

    # A slot without an occasion right after the hard reset follows a zero carrier and table
    no_occasion = [DATA] * 3 + [EMPTY] * 11
    desc = baseline(); desc["types"] = list(no_occasion); add("prb_table_after_reset", desc)
    desc = baseline(); desc["types"] = list(no_occasion); desc["nprb"] = 0; desc["first_bin"] = 0
    desc["used"] = 0; add("prb_table_after_reset_zero", desc)
    desc = baseline(); desc["types"] = [CAL] * 4 + [EMPTY] * 10; add("prb_table_no_data_after_reset", desc)

    # One failing case per check, on top of a legal descriptor
    add("legal_4096", baseline())
    desc = baseline(); desc["size"] = 3; add("fft_size", desc)
    for value in (0, 3, 5, 7):
        desc = baseline(); desc["cadence"] = value; add(f"cadence_{value}", desc)
    desc = baseline(); desc["nprb"] = 0; add("nprb_zero", desc)
    desc = baseline(0, 4, 85); desc["nprb"] = 86; desc["first_bin"] = 0; add("nprb_size", desc)
    desc = baseline(); desc["first_bin"] = 821; add("first_bin", desc)
    desc = baseline(); desc["first_bin"] = 820; add("first_bin_edge", desc)
    desc = baseline(0, 1, 85); desc["cp"] = [88] + [72] * 6 + [10] + [72] * 6; add("readout", desc)
    desc = baseline(0, 1, 85); desc["cp"] = [88] + [72] * 6 + [66] + [72] * 6
    add("readout_edge", desc)
    desc = baseline(0, 1, 85); desc["cp"] = [88] + [72] * 6 + [65] + [72] * 6
    add("readout_skew", desc)
    desc = baseline(); desc["types"] = [DATA] * 4 + [PILOT, PILOT] + [DATA] * 8
    add("pre_pilot", desc)
    desc = baseline(); desc["types"] = [DATA] * 3 + [PILOT, PILOT] + [DATA] * 9
    add("pre_pilot_three", desc)
    desc = baseline(); desc["types"] = [EMPTY, CAL, DATA, DATA, DATA, DATA] + [DATA] * 8
    add("pre_pilot_no_occasion", desc)
    desc = baseline(); desc["tcode_en"] = 0; desc["used"] = 0x00FF
    desc["types"] = [PILOT, DATA, PILOT, DATA, PILOT] + [DATA] * 9; add("occ_count", desc)
    desc = baseline(); desc["types"] = [DATA, PILOT, PILOT, PILOT] + [DATA] * 10
    add("occ_length", desc)
    desc = baseline(); desc["comb4"] = 0; desc["used"] = 0x000F; add("layer_offset", desc)
    desc = baseline(); desc["comb4"] = 0; desc["used"] = 0x0303; add("layer_offset_ok", desc)
    desc = baseline(); desc["used"] = 0x0101 | 0x0010; desc["tcode_en"] = 0
    add("layer_dup_tcode_off", desc)
    desc = baseline(); desc["offsets"][7] = 3; desc["fcodes"][7] = 0; add("layer_dup", desc)
    desc = baseline(); desc["offsets"][7] = 3; desc["fcodes"][7] = 0; desc["used"] = 0xFF7F
    add("layer_dup_unused", desc)
    desc = baseline(); desc["types"] = [DATA, PILOT] + [DATA] * 8 + [PILOT, PILOT, DATA, DATA]
    add("tcode", desc)
    desc = baseline(); desc["ant_mask"] = 1 << 5; add("cal_ref", desc)
    desc = baseline(); desc["ant_mask"] = ~(1 << 5) & (2**64 - 1); add("cal_ref_ok", desc)
    cal_types = [CAL] * 8 + [DATA, PILOT, PILOT] + [DATA] * 3
    for subbands, sb_prbs, name in ((4, 69, "cal_subbands_ok"), (4, 68, "cal_subbands_short"),
                                    (4, 91, "cal_subbands_long"), (0, 273, "cal_subbands_zero"),
                                    (9, 31, "cal_subbands_nine"), (8, 35, "cal_subbands_eight"),
                                    (1, 0, "cal_sb_prbs_zero")):
        desc = baseline(); desc["types"] = list(cal_types)
        desc["subbands"] = subbands; desc["sb_prbs"] = sb_prbs; add(name, desc)
    desc = baseline(); desc["subbands"] = 0; add("cal_subbands_unused", desc)
    desc = baseline(0, 1, 85); desc["cp"] = [88] + [72] * 6 + [64] + [72] * 6; add("cp_lead", desc)
    desc = baseline(0, 4, 85); desc["cp"] = [88] + [72] * 6 + [16] + [72] * 6
    add("cp_lead_cadence4", desc)
    desc = baseline(0, 4, 85); desc["cp"] = [88] + [72] * 6 + [17] + [72] * 6
    add("cp_lead_cadence4_edge", desc)

    # Transitions between nominal sizes and cadences, and the illegal fast one
    nominal = {"A": baseline(2, 1), "B": baseline(1, 2), "C": baseline(0, 4)}
    fast = baseline(0, 1, 85)
    add("nominal_A", nominal["A"], True)
    add("trans_4096c1_to_1024c1", fast)
    for first, second in ("AA", "AB", "BB", "BC", "CC", "CA", "AC", "CB", "BA"):
        add(f"trans_{first}{second}", nominal[second], True)
    add("trans_2048c2_to_1024c1", fast)
    add("trans_2048c2_to_4096c1", nominal["A"], True)

    # Slots without an occasion after nominal_A: equal tables pass and reuse its factor
    def without_occasion(base, used=0xFFFF, extra=(0, 0)):
        desc = dict(base); desc["types"] = list(no_occasion); desc["used"] = used
        desc["extra"] = extra
        return desc
    add("prb_table_equal", without_occasion(nominal["A"]), True)
    add("prb_table_equal_again", without_occasion(nominal["A"]), True)
    add("prb_table_mask_differs", without_occasion(nominal["A"], 0x00FF))
    add("prb_table_last_entry_differs", without_occasion(nominal["A"], extra=(272, 0x80000001)))
    add("prb_table_last_entry_zero", without_occasion(nominal["A"], extra=(272, 0xFFFF0000)))
    desc = without_occasion(nominal["A"]); desc["nprb"] = 272; add("prb_table_nprb_differs", desc)
    desc = without_occasion(nominal["A"]); desc["first_bin"] += 1
    add("prb_table_first_bin_differs", desc)
    desc = dict(nominal["A"]); desc["used"] = 0x00FF; add("prb_table_occasion_differs", desc, True)
    add("prb_table_old_mask", without_occasion(nominal["A"]))
    add("prb_table_new_mask", without_occasion(nominal["A"], 0x00FF), True)

    # Entries at and beyond n_PRB of a small carrier
    add("prb_table_small", nominal["C"], True)
    add("prb_table_beyond_nprb", without_occasion(nominal["C"], extra=(85, 0x0003)), True)
    add("prb_table_below_nprb", without_occasion(nominal["C"], extra=(84, 0x0003)))
    add("prb_table_below_restored", without_occasion(nominal["C"], extra=(84, 0x0000)))
    add("prb_table_beyond_cleared", without_occasion(nominal["C"], extra=(85, 0x0000)), True)
    add("prb_table_back_to_A", nominal["A"], True)

    # Transitions inside the 128-cycle margins of each condition
    wide = baseline(2, 1, 341)
    add("wide_4096", wide, True)
    desc = baseline(0, 4); desc["cp"][0] = 20; add("trans_readout_margin", desc)
    desc = baseline(0, 4); desc["cp"][0] = 21; add("trans_readout_margin_pass", desc)
    add("back_to_4096", nominal["A"], True)
    desc = baseline(0, 4); desc["cp"][0] = 0; add("trans_drain_margin", desc)
    desc = baseline(0, 4); desc["cp"][0] = 8; add("trans_drain_margin_pass", desc)

    # Transitions whose two sides are equal, which fail
    add("wide_again", wide, True)
    desc = baseline(2, 1); desc["cp"][0] = 82; add("trans_readout_equal", desc)
    add("back_to_1024c4", nominal["C"], True)
    desc = baseline(0, 1, 80); desc["cp"][0] = 31; add("trans_drain_equal", desc)
    desc = baseline(0, 1, 80); desc["cp"][0] = 32; add("trans_drain_above", desc)

    for index in range(args.random):
        desc = random_desc(rng)
        add(f"random_{index}", desc, rng.random() < 0.3)

    # End on the nominal 4096-point descriptor, which may follow any legal one and itself
    add("final_A", nominal["A"], True)

    # The testbench writes entry 0 and the extra entry of the shadow bank for every case
    active = None
    tables = [{}, {}]
    active_bank = 0
    code19 = {"pass": 0, "fail": 0}
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        for name, desc, activate in cases:
            shadow = tables[1 - active_bank]
            shadow[0] = desc["used"] & 0xFFFF
            extra_index, extra_word = desc.get("extra", (0, 0))
            if extra_index:
                shadow[extra_index] = extra_word & 0xFFFF
            lowest, bitmap = check(desc, active, full_build, shadow, tables[active_bank])
            if PILOT not in desc["types"]:
                code19["fail" if bitmap >> code("PRB_TABLE") & 1 else "pass"] += 1
            fields = words(desc)
            handle.write(f"{name} {int(activate)} " + " ".join(f"{value:x}" for value in fields) +
                         f" {lowest:x} {bitmap:x}\n")
            if activate and bitmap == 0:
                active = desc
                active_bank = 1 - active_bank
    print(f"gen_commit_cases: slots without an occasion: {code19['fail']} refused with "
          f"PRB_TABLE, {code19['pass']} without it")
    print(f"gen_commit_cases: {len(cases)} cases written to {args.out}")


if __name__ == "__main__":
    main()
