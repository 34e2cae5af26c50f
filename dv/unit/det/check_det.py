#!/usr/bin/env python3
"""Check the detection engine's beat log against the float64 expectations."""

import argparse
import json
import math
import os
import sys

KIND_BACKLOG = 1
TARGET_COND = 1000.0
TARGET_LSB = 2.0
OUTPUT_LATENCY = 288


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def parse_log(path):
    beats, events, marks = [], [], {}
    marks["trigger"], marks["hold"] = {}, {}
    for number, line in enumerate(open(path), 1):
        parts = line.split()
        if parts[0] == "BEAT":
            beats.append(dict(cycle=int(parts[1]), data=int(parts[2], 16), keep=int(parts[3], 16),
                              user=int(parts[4], 16), last=int(parts[5])))
        elif parts[0] == "EVT":
            events.append(parts[2])
        elif parts[0] in ("QUIET", "CLEARED", "START"):
            marks[parts[0]] = int(parts[1])
        elif parts[0] == "TRIGGER":
            marks["trigger"][int(parts[1])] = int(parts[2])
        elif parts[0] == "HOLD":
            marks["hold"][int(parts[1])] = (int(parts[2]), int(parts[3]))
        elif parts[0] == "SUMMARY":
            marks["summary"] = parts[1:]
        else:
            raise SystemExit(f"check_det: FAIL (line {number} of {path} not understood: {line.strip()})")
    return beats, events, marks


def beat_key(user):
    """Symbol, PRB, subcarrier and backlog flag of a beat."""
    return (field(user, 10, 4), field(user, 14, 9), field(user, 23, 4), field(user, 39, 1))


def check_holdoffs(holdoffs, expect, beats, marks, delivered, errors):
    """Each hold-off took its trigger, held TREADY low for its length and let the trigger beat go."""
    taken = {}
    for beat in beats:
        taken.setdefault(beat_key(beat["user"]), beat["cycle"])
    for index, holdoff in enumerate(holdoffs):
        name = holdoff["case"]
        key = (holdoff["symbol"] & 0xF, holdoff["prb_index"], holdoff["sc"], holdoff["backlog"])
        if index not in marks["trigger"] or index not in marks["hold"]:
            errors.append(f"hold-off {name}: never triggered or never ended")
            continue
        trigger = marks["trigger"][index]
        start, last = marks["hold"][index]
        if start != trigger + holdoff["after"] or last - start + 1 != holdoff["length"]:
            errors.append(f"hold-off {name}: cycles {start} to {last} after trigger {trigger}")
        inside = [b["cycle"] for b in beats if start <= b["cycle"] <= last]
        if inside:
            errors.append(f"hold-off {name}: {len(inside)} beats taken while TREADY was low")
        wanted = last + 1 if holdoff["after"] == 0 else trigger
        if taken.get(key) != wanted:
            errors.append(f"hold-off {name}: trigger beat taken in cycle {taken.get(key)}, "
                          f"expected {wanted}")
        message = (f"hold-off {name} of {holdoff['length']} cycles, from cycle {start} to {last}, "
                   f"trigger symbol {holdoff['symbol']} PRB {holdoff['prb_index']} sc {holdoff['sc']} "
                   f"backlog {holdoff['backlog']}")

        # A backlog packet that is open during the hold-off with a live symbol behind it
        if "live_symbol" in holdoff:
            live = [p for p in expect if p["sym"] == holdoff["live_symbol"] and p["kind"] == 0]
            first_live = (holdoff["live_symbol"] & 0xF, live[0]["prb"], 0, 0)
            backlog_first = taken.get(key[:2] + (0, 1))
            backlog_last = taken.get(key[:2] + (11, 1))
            if "START" not in marks:
                errors.append(f"hold-off {name}: no start mark in the log")
                continue
            due = marks["START"] + live[0]["part1"] + OUTPUT_LATENCY
            if backlog_first is None or backlog_last is None or first_live not in taken:
                errors.append(f"hold-off {name}: backlog packet or first live beat missing")
            else:
                lead = due - backlog_first
                message += f", backlog beat 0 taken {lead} cycles before the live burst was due"
                if taken[first_live] <= backlog_last:
                    errors.append(f"hold-off {name}: live beat left before the backlog packet ended")
                low, high = holdoff.get("lead", (None, None))
                if low is not None and not low <= lead <= high:
                    errors.append(f"hold-off {name}: backlog beat 0 taken {lead} cycles before the "
                                  f"live burst was due, expected {low} to {high}")
        for sym in sorted({holdoff["symbol"], holdoff.get("live_symbol", holdoff["symbol"])}):
            prbs = [p for p in expect if p["sym"] == sym]
            sent = sum(n for (kind, s), n in delivered.items() if s == sym)
            message += f", symbol {sym}: {sent} of {len(prbs)} PRBs out"
        print("check_det: " + message)


def expected_beats(prb):
    """The 12 beats of a PRB as (sc, values) with the float64 solution."""
    return [(sc, prb["res"][sc]) for sc in range(12)]


def tolerance(prb, res, exp):
    """Output rounding plus the solver's internal rounding, carried to the output LSB.

    Every element of z takes one input rounding and at most 15 updates, and x
    at most 15 updates and the scaling, each rounded by half an LSB. Rounding errors of
    the forward pass reach x through A^-1 = L^-H D^-1 L^-1 and those of the
    back pass through L^-H (infinity norms). The LSB of z follows from the
    input block exponent e_z of the unit document."""
    lsb_z = 2.0 ** res["exp_z"]
    lsb_x = 2.0 ** (res["exp_z"] + prb["dmax"] + 23)
    internal = 8.0 * (prb["norm_z"] * lsb_z + prb["norm_x"] * lsb_x)
    return 1.0 + internal / 2.0**exp


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    expected = json.load(open(os.path.join(args.dir, "det_expect.json")))
    expect = expected["prbs"]
    holdoffs = expected.get("holdoffs", [])
    beats, events, marks = parse_log(os.path.join(args.dir, "det_beats.log"))
    errors = []
    worst = 0.0
    worst_low = 0.0
    worst_high = 0.0
    high_cond = 0.0
    exp_exact = 0
    exp_total = 0

    # Group the stream into packets
    packets, current = [], []
    for beat in beats:
        current.append(beat)
        if beat["last"]:
            packets.append(current)
            current = []
    if current:
        errors.append(f"stream ends inside a packet of {len(current)} beats")

    # Expected PRBs per symbol, in order
    pending = {}
    for prb in expect:
        if prb["mask"] == 0 or not prb["valid"]:
            continue
        pending.setdefault((prb["kind"], prb["sym"]), []).append(prb)
    delivered = {key: 0 for key in pending}
    cut = {}

    for packet in packets:
        user = packet[0]["user"]
        sym = field(user, 10, 4)
        prb_index = field(user, 14, 9)
        kind = KIND_BACKLOG if field(user, 39, 1) else 0
        key = (kind, sym)
        if key not in pending or not pending[key]:
            errors.append(f"packet of symbol {sym} PRB {prb_index} not expected")
            continue
        prb = pending[key].pop(0)
        if prb_index != prb["prb"] or field(user, 0, 10) != prb["slot"]:
            errors.append(f"symbol {sym}: PRB {prb_index} where PRB {prb['prb']} was due")
            continue
        data_beats = [b for b in packet if b["keep"] != 0]
        nulls = [b for b in packet if b["keep"] == 0]
        if nulls:
            null = nulls[0]
            if len(nulls) != 1 or packet[-1] is not null:
                errors.append(f"symbol {sym} PRB {prb_index}: null beat not last")
            flag = "dropped" if field(null["user"], 38, 1) else "flush" if field(null["user"], 37, 1) else ""
            wanted = {"overflow": "dropped", "flush": "flush"}.get(prb["special"], "none")
            if flag != wanted:
                errors.append(f"symbol {sym} PRB {prb_index}: null beat flag {flag or 'none'}, "
                              f"expected {wanted}")
            if not data_beats:
                errors.append(f"symbol {sym} PRB {prb_index}: null beat closes an empty packet")
            cut[key] = True
        elif len(packet) != 12:
            errors.append(f"symbol {sym} PRB {prb_index}: {len(packet)} beats")
        if cut.get(key) is None and nulls:
            cut[key] = True
        delivered[key] += 1

        # Output exponent from the float64 PRB peak
        mask = prb["mask"]
        peak = max(max(abs(v[0]), abs(v[1])) for r in prb["res"]
                   for l, v in enumerate(r["x"]) if mask >> l & 1)
        exp_float = math.floor(math.log2(peak)) + 1 - 15 if peak > 0 else -128
        keep = 0
        for l in range(16):
            if mask >> l & 1:
                keep |= 0xF << (4 * l)
        for beat in data_beats:
            sc = field(beat["user"], 23, 4)
            if sc != data_beats.index(beat):
                errors.append(f"symbol {sym} PRB {prb_index}: beat {data_beats.index(beat)} has sc {sc}")
                continue
            res = prb["res"][sc]
            exp = signed(field(beat["user"], 27, 8), 8)
            exp_total += 1
            exp_exact += exp == exp_float
            if abs(exp - exp_float) > 1:
                errors.append(f"symbol {sym} PRB {prb_index} sc {sc}: exponent {exp}, float {exp_float}")
            flags = dict(floored=field(beat["user"], 35, 1), incomplete=field(beat["user"], 36, 1),
                         flush=field(beat["user"], 37, 1), dropped=field(beat["user"], 38, 1),
                         backlog=field(beat["user"], 39, 1))
            want = dict(floored=int(prb["floored"] != 0),
                        incomplete=int(res["incomplete"] or prb["fac_incomplete"]),
                        flush=0, dropped=0, backlog=int(prb["kind"] == KIND_BACKLOG))
            if flags != want:
                errors.append(f"symbol {sym} PRB {prb_index} sc {sc}: flags {flags}, expected {want}")
            if beat["keep"] != keep:
                errors.append(f"symbol {sym} PRB {prb_index} sc {sc}: TKEEP {beat['keep']:x}, expected {keep:x}")
            if beat["last"] != (sc == 11):
                errors.append(f"symbol {sym} PRB {prb_index} sc {sc}: TLAST {beat['last']}")
            for l in range(16):
                for c in range(2):
                    out = signed(field(beat["data"], 32 * l + 16 * c, 16), 16)
                    if not mask >> l & 1:
                        if out != 0:
                            errors.append(f"symbol {sym} PRB {prb_index} sc {sc}: inactive layer {l} not zero")
                        continue
                    ref = res["x"][l][c] / 2.0**exp
                    # Compare with the float64 value clipped to int16, because a value within
                    # half an LSB outside the range still rounds to a representable one
                    bound = tolerance(prb, res, exp)
                    err = abs(out - min(max(ref, -32768.0), 32767.0))
                    ok = err <= bound
                    if ref > 32767 + bound or ref < -32768 - bound:
                        ok = out == (32767 if ref > 0 else -32768)
                        err = 0.0
                    worst = max(worst, err)
                    if prb["cond"] <= TARGET_COND:
                        worst_low = max(worst_low, err)
                        if err > TARGET_LSB:
                            ok = False
                    else:
                        worst_high = max(worst_high, err)
                        high_cond = max(high_cond, prb["cond"])
                    if not ok:
                        errors.append(f"symbol {sym} PRB {prb_index} sc {sc} layer {l}: {out}, "
                                      f"float64 {ref:.3f} LSB (cond {prb['cond']:.0f})")

    # Symbol-level rules
    for key, remaining in pending.items():
        special = (remaining[0]["special"] if remaining else
                   next(p["special"] for p in expect if (p["kind"], p["sym"]) == key))
        if special in ("overflow", "flush"):
            if special == "overflow" and not remaining and not cut.get(key):
                errors.append(f"symbol {key[1]}: overflow symbol was not cut")
        elif remaining:
            errors.append(f"symbol {key[1]}: {len(remaining)} PRBs missing")
    counts = {name: events.count(name) for name in ("live_drop", "no_factor", "credit", "out_sat")}
    backlog_beats = sum(1 for b in beats if field(b["user"], 39, 1))
    specials = {(p["kind"], p["sym"]): p["special"] for p in expect}
    overflows = sum(1 for special in specials.values() if special == "overflow")
    missing_factor = sum(1 for special in specials.values() if special == "nofactor")
    if counts["live_drop"] != overflows:
        errors.append(f"{counts['live_drop']} live drop events, expected {overflows}")
    if counts["no_factor"] != missing_factor:
        errors.append(f"{counts['no_factor']} no-factor events, expected {missing_factor}")
    if counts["credit"] != backlog_beats:
        errors.append(f"{counts['credit']} credits for {backlog_beats} backlog beats")
    if "flush" in specials.values() and "QUIET" not in marks:
        errors.append("no quiet mark in the log")
    check_holdoffs(holdoffs, expect, beats, marks, delivered, errors)

    print(f"check_det: worst error {worst_low:.3f} LSB at condition numbers up to {TARGET_COND:.0f} "
          f"(limit {TARGET_LSB:.0f}), {worst_high:.3f} LSB above (largest {high_cond:.0f})")
    for message in errors[:40]:
        print("check_det: " + message)
    print(f"check_det: {len(packets)} packets, {len(beats)} beats, {backlog_beats} backlog beats, "
          f"worst error {worst:.3f} LSB, exponent equal to float64 in {exp_exact} of {exp_total}, "
          f"events {counts}")
    if errors:
        print(f"check_det: FAIL ({len(errors)} errors)")
        sys.exit(1)
    print("check_det: PASS")


if __name__ == "__main__":
    main()
