#!/usr/bin/env python3
"""Stimulus and float64 checks for the LDL^H engine testbench."""

import argparse
import os
import sys

import numpy as np
import scipy.linalg

LAYERS = 16
ANTENNAS = 64
PARTS = 17
GRAM_BITS = 28  # combined lane, int28 I and Q
LANE_BITS = 2 * GRAM_BITS
FLOOR_CODE = 1 << 8  # pivot floor 2^-16 of the largest diagonal
# Factor counted 47 + grid wait (0 to 23) + 977 + 6 cycles after part 0, plus one
# cycle while a read holds the array (unit document, Input and timing)
LATENCY_MIN = 1030
LATENCY_MAX = 1054
LATENCY_BUDGET = 1500
# Grid phase 0 falls on testbench cycles 23 mod 24 until a datapath clear, so a PRB
# whose first Gram word is driven in cycle t waits (23 - t - 47) mod 24 cycles
GRID_PERIOD = 24
GRID_ZERO_CYCLE = 23
GRID_LOAD = 47
# Cycles a probe read may wait for a read in progress
PROBE_SLACK = 40
# Slot, symbol, descriptor symbol types and PRB count driven by the testbench
SLOT_XOR = 0x155
SYMBOLS = 14
PILOT_SYMBOLS = (2, 3, 9)
NPRB_BASE = 200


def upper_entries():
    return [(r, c) for r in range(LAYERS) for c in range(r, LAYERS)]


def lower_index(i, k):
    return 15 * k - k * (k - 1) // 2 + i - k - 1


def count_recip_exact(count):
    return 0.0 if count == 0 else 1.0 / count


def random_channel(rng, kind, active):
    h = (rng.standard_normal((ANTENNAS, LAYERS)) + 1j * rng.standard_normal((ANTENNAS, LAYERS))) / np.sqrt(2)
    if kind == "correlated":
        # Mix the active users with a strongly correlated common part
        common = (rng.standard_normal(ANTENNAS) + 1j * rng.standard_normal(ANTENNAS)) / np.sqrt(2)
        rho = rng.uniform(0.95, 0.999)
        for layer in active:
            h[:, layer] = rho * common + np.sqrt(1 - rho * rho) * h[:, layer]
    if kind == "identical" and len(active) >= 2:
        a, b = rng.choice(active, 2, replace=False)
        h[:, b] = h[:, a]
    gains = 10 ** (rng.uniform(-0.5, 0.5, LAYERS))
    return h * gains


def make_prb(rng, index, kind, desc, empty=False):
    count_layers = int(rng.integers(1, LAYERS + 1))
    if kind in ("correlated", "identical"):
        count_layers = max(count_layers, 2)
    active = sorted(rng.choice(LAYERS, count_layers, replace=False).tolist())
    if empty:
        active = []
    mask = sum(1 << layer for layer in active)
    h = random_channel(rng, kind, active)
    gram = h.conj().T @ h
    # Garbage in masked rows and columns: the engine must ignore it
    for layer in range(LAYERS):
        if not mask >> layer & 1:
            gram[layer, :] = 0.3 * gram[layer, :] + 5.0
            gram[:, layer] = np.conj(gram[layer, :])
            gram[layer, layer] = 7.0
    # The peak of the combined lanes: mostly in the top bits of int28, where the
    # sum of sixteen int24 slices lands, sometimes below one slice's range
    top = int(rng.choice([27, 27, 27, 26, 25, 24, 22, 19]))
    peak = max(np.max(np.abs(gram.real)), np.max(np.abs(gram.imag)))
    exponent = int(np.ceil(np.log2(peak / (2 ** top - 2)))) if peak > 0 else 0
    exponent = max(min(exponent, 100), -100)
    limit = 2 ** (GRAM_BITS - 1)
    g_int = {}
    for (r, c) in upper_entries():
        value = gram[r, c]
        re = int(np.clip(np.round(value.real / 2.0 ** exponent), -limit, limit - 1))
        im = int(np.clip(np.round(value.imag / 2.0 ** exponent), -limit, limit - 1))
        g_int[(r, c)] = (re, im)
    dbank = int(rng.integers(0, 2))
    count = int(rng.integers(1, 65)) if rng.random() > 0.05 else 0
    if kind == "identical":
        snr_db = 80.0
    else:
        snr_db = rng.uniform(10, 35)
    mean_diag = np.mean([gram[l, l].real for l in active]) if active else 1.0
    noise_target = mean_diag / 10 ** (snr_db / 10) * count / (desc[dbank]["scale"] / 2 ** 14) if count else 0.0
    if noise_target > 0:
        noise_exp = int(np.floor(np.log2(noise_target))) - 22
        noise_mant = int(min(2 ** 24 - 1, round(noise_target / 2.0 ** noise_exp)))
    else:
        noise_exp, noise_mant = -128, 0
    return {
        "kind": kind, "mask": mask, "exp": exponent, "g": g_int, "dbank": dbank,
        "noise_mant": noise_mant, "noise_exp": noise_exp, "count": count,
        "incomplete": [int(rng.random() < 0.02) for _ in range(PARTS)],
    }


def sigma_field(prb, desc):
    """sigma2 mantissa and exponent of the meta word, from the regularization rules."""
    d = desc[prb["dbank"]]
    e_g = signed(prb["exp"], 8)
    if d["ovr_en"]:
        u, e_r = d["ovr_mant"], signed(d["ovr_exp"], 8)
    else:
        count = prb["count"]
        recip = 0 if count == 0 else (2 ** 17 + count) // (2 * count)
        u, e_r = prb["noise_mant"] * d["scale"] * recip, signed(prb["noise_exp"], 8) - 30
    shift = e_g - e_r - 8
    rho8 = u >> shift if shift >= 0 else u << -shift
    rho8 = max(0, min(2 ** 48 - 1, rho8))
    t = max(0, rho8.bit_length() - 24)
    return rho8 >> t, max(-128, min(127, e_g - 8 + t))


def regularized(prb, desc):
    d = desc[prb["dbank"]]
    if d["ovr_en"]:
        rho = d["ovr_mant"] * 2.0 ** d["ovr_exp"]
    else:
        rho = d["scale"] / 2 ** 14 * prb["noise_mant"] * 2.0 ** prb["noise_exp"] * count_recip_exact(prb["count"])
    active = [l for l in range(LAYERS) if prb["mask"] >> l & 1]
    n = len(active)
    a = np.zeros((n, n), dtype=complex)
    for x, r in enumerate(active):
        for y, c in enumerate(active):
            if r <= c:
                re, im = prb["g"][(r, c)]
                value = complex(re, im) if r != c else complex(re, 0)
            else:
                re, im = prb["g"][(c, r)]
                value = complex(re, -im)
            a[x, y] = value * 2.0 ** prb["exp"]
    a += rho * np.eye(n)
    return active, a, rho


def ldl_clamped(a, floor):
    n = a.shape[0]
    lmat = np.eye(n, dtype=complex)
    dvec = np.zeros(n)
    flags = np.zeros(n, dtype=bool)
    w = a.copy()
    for j in range(n):
        pivot = (w[j, j] - np.sum(lmat[j, :j] * np.conj(lmat[j, :j]) * dvec[:j])).real
        if pivot < floor:
            pivot = floor
            flags[j] = True
        dvec[j] = pivot
        for i in range(j + 1, n):
            value = a[i, j] - np.sum(lmat[i, :j] * np.conj(lmat[j, :j]) * dvec[:j])
            lmat[i, j] = value / pivot
    return lmat, dvec, flags


def grid_wait(start):
    return (GRID_ZERO_CYCLE - start - GRID_LOAD) % GRID_PERIOD


def cmd_gen(args):
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    desc = [
        {"ovr_en": 0, "scale": int(rng.integers(0x3000, 0x6000)), "ovr_mant": 0, "ovr_exp": 0, "floor": args.floor},
        {"ovr_en": 1, "scale": 0x4000, "ovr_mant": int(rng.integers(2 ** 12, 2 ** 16)), "ovr_exp": -16,
         "floor": args.floor},
    ]
    prbs = []
    times = []
    time = 20
    clear_cycle = -1
    plan = []
    if args.cut:
        # An occasion cut by a datapath clear, then a clean one in the same bank
        plan.append((0, args.cut, "back", True))
    plan.append((0, args.prbs, "back", False))
    if args.second:
        plan.append((1, args.second, "gaps", False))
    if args.again:
        # A later occasion that writes bank 0 again over fewer PRBs
        plan.append((0, args.again, "gaps", False))
    for occasion, (hbank, count, spacing, cut) in enumerate(plan):
        for index in range(count):
            roll = rng.random()
            kind = "random" if roll < 0.6 else ("correlated" if roll < 0.9 else "identical")
            if args.no_identical and kind == "identical":
                kind = "correlated"
            empty = args.empty_every > 0 and index % args.empty_every == args.empty_every - 1
            while True:
                prb = make_prb(rng, index, kind, desc, empty)
                if prb["dbank"] == 1:
                    # Override near the noise level of this PRB
                    pass
                active, a, rho = regularized(prb, desc)
                maxdiag = max(np.real(np.diag(a))) if len(active) else 0.0
                floor = desc[prb["dbank"]]["floor"] * 2.0 ** -24 * maxdiag
                if len(active) == 0:
                    break
                lmat, dvec, flags = ldl_clamped(a, -1.0)
                ratio = dvec / floor if floor > 0 else np.full(len(dvec), np.inf)
                if kind == "identical":
                    if np.any(ratio < 0.25) and not np.any((ratio > 0.25) & (ratio < 4)):
                        break
                elif np.all(ratio > 4):
                    break
            prb["hbank"] = hbank
            prb["prb"] = index
            prb["cut"] = cut
            prb["occasion"] = occasion
            if args.on_grid:
                # Start the engine in the grid cycle its matrix is loaded
                time += grid_wait(time)
            prbs.append(prb)
            times.append(time)
            time += args.spacing if spacing == "back" else int(rng.integers(args.spacing, args.spacing + 46))
        if cut:
            # Clear while the engines still hold the occasion, after its last Gram word
            clear_cycle = time - args.spacing + PARTS + 3
            time = clear_cycle + 16 + 40
        elif any(later[0] == hbank for later in plan[occasion + 1:]):
            # Leave the reader time to finish the bank before it is written again
            time += 2500 + 8 * count
        else:
            time += 1400
    with open(os.path.join(args.out, "clear.txt"), "w") as handle:
        handle.write(f"{clear_cycle}\n")
    probes = plan_probes(prbs, times, clear_cycle)
    with open(os.path.join(args.out, "probes.txt"), "w") as handle:
        handle.write(f"{len(probes)}\n")
        for probe in probes:
            handle.write("%d %d %d %d\n" % probe)
    with open(os.path.join(args.out, "desc.txt"), "w") as handle:
        for d in desc:
            handle.write(f"{d['ovr_en']} {d['scale']} {d['ovr_mant']} {d['ovr_exp'] & 0xff} {d['floor']}\n")
    with open(os.path.join(args.out, "gram.txt"), "w") as handle:
        handle.write(f"{len(prbs)} {time}\n")
        for prb, start in zip(prbs, times):
            handle.write(f"{start} {prb['prb']} {prb['hbank']} {prb['dbank']} {prb['mask']} {prb['exp'] & 0xff} "
                         f"{prb['noise_mant']} {prb['noise_exp'] & 0xff} {prb['count']}\n")
            entries = upper_entries()
            for part in range(PARTS):
                word = 0
                for lane in range(8):
                    re, im = prb["g"][entries[8 * part + lane]]
                    mask = (1 << GRAM_BITS) - 1
                    word |= ((re & mask) | ((im & mask) << GRAM_BITS)) << (LANE_BITS * lane)
                handle.write(f"{prb['incomplete'][part]} {word:0{8 * LANE_BITS // 4}x}\n")
    kinds = {k: sum(1 for p in prbs if p["kind"] == k) for k in ("random", "correlated", "identical")}
    if args.on_grid:
        print(f"ldl_vectors: every PRB arrives {GRID_LOAD} cycles before a grid phase 0, with no wait for the grid")
    empties = sum(1 for p in prbs if not p["mask"])
    print(f"ldl_vectors: {len(prbs)} PRBs ({kinds}, {empties} with an empty mask), pivot floor code {args.floor}, "
          f"run of {time} cycles, written to {args.out}")
    if clear_cycle >= 0:
        print(f"ldl_vectors: datapath clear at cycle {clear_cycle} cuts the first {args.cut} PRBs")
    for cycle, bank, index, expected in probes:
        print(f"ldl_vectors: probe read at cycle {cycle} of bank {bank} PRB {index} expects VALID {expected}")
    np.save(os.path.join(args.out, "plan.npy"), np.array([prbs, times, desc], dtype=object), allow_pickle=True)


def occasion_starts(prbs, times):
    starts = {}
    for prb, start in zip(prbs, times):
        starts.setdefault(prb["occasion"], (prb["hbank"], start))
    return starts


def valid_at(prbs, times, clear_cycle, cycle, bank, index):
    """VALID of a record read at cycle: written by the latest occasion of the
    bank, with no datapath clear since that occasion began."""
    starts = occasion_starts(prbs, times)
    latest = [o for o, (b, t) in starts.items() if b == bank and t <= cycle]
    if not latest:
        return 0, False
    occasion = max(latest)
    if 0 <= clear_cycle and starts[occasion][1] <= clear_cycle <= cycle:
        return 0, False
    for prb, start in zip(prbs, times):
        if prb["occasion"] == occasion and prb["prb"] == index:
            # Unsure while the record may be on its way into the arrays
            unsure = start + LATENCY_MIN - 10 <= cycle <= start + LATENCY_MAX + 10
            return int(cycle > start + LATENCY_MAX), unsure
    return 0, False


def plan_probes(prbs, times, clear_cycle):
    """Reads of records whose VALID bit is known from the plan alone."""
    candidates = [(1, 1, 5), (30, 0, 0)]
    if clear_cycle >= 0:
        # PRB 0 of the cut occasion was written before the clear
        if times[0] + LATENCY_MAX + 20 >= clear_cycle:
            raise SystemExit("ldl_vectors: the clear comes before the first record is written")
        candidates.append((clear_cycle - 100, 0, 0))
        candidates.append((clear_cycle + 18, 0, 0))
    starts = occasion_starts(prbs, times)
    for occasion, (bank, start) in sorted(starts.items()):
        earlier = [o for o, (b, t) in starts.items() if b == bank and o < occasion]
        if not earlier:
            continue
        # A record of the earlier occasion that the new one does not write
        count = sum(1 for p in prbs if p["occasion"] == occasion)
        index = count + 3
        candidates.append((start - 200, bank, index))
        candidates.append((start + 30, bank, index))
        candidates.append((start + 60, 1 - bank, 0))
    probes = []
    for cycle, bank, index in candidates:
        expected, unsure = valid_at(prbs, times, clear_cycle, cycle, bank, index)
        late, unsure_late = valid_at(prbs, times, clear_cycle, cycle + PROBE_SLACK + 16, bank, index)
        if unsure or unsure_late or late != expected:
            raise SystemExit(f"ldl_vectors: probe of bank {bank} PRB {index} at cycle {cycle} is not decided")
        probes.append((cycle, bank, index, expected))
    return sorted(probes)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def cmd_check(args):
    prbs, times, desc = np.load(os.path.join(args.out, "plan.npy"), allow_pickle=True)
    failures = []
    records = {}
    starts = occasion_starts(prbs, times)
    with open(os.path.join(args.out, "records.txt")) as handle:
        for line in handle:
            cycle, bank, prb, idx, word = line.split()
            # A read belongs to the latest occasion of its bank
            occasion = max(o for o, (b, t) in starts.items() if b == int(bank) and t <= int(cycle))
            records.setdefault((occasion, int(bank), int(prb)), {})[int(idx)] = int(word, 16)
    with open(os.path.join(args.out, "clear.txt")) as handle:
        clear_cycle = int(handle.read().split()[0])
    # Ready events after the last datapath clear, which the testbench marks with bank -1
    ready = {}
    clears = 0
    with open(os.path.join(args.out, "ready.txt")) as handle:
        for line in handle:
            cycle, bank, count = (int(x) for x in line.split())
            if bank < 0:
                ready = {}
                clears += 1
                continue
            ready.setdefault(bank, []).append((cycle, count))
    if clears != (1 if clear_cycle >= 0 else 0):
        failures.append(f"{clears} datapath clears seen by the testbench")
    # Probe reads: the testbench compares VALID, here every probe must have run
    expected_probes = sum(1 for _ in open(os.path.join(args.out, "probes.txt"))) - 1
    with open(os.path.join(args.out, "probe_log.txt")) as handle:
        probe_lines = [line.split() for line in handle]
    if len(probe_lines) != expected_probes:
        failures.append(f"{len(probe_lines)} probe reads of {expected_probes}")
    for cycle, bank, index, expected, seen in probe_lines:
        if expected != seen:
            failures.append(f"probe at cycle {cycle} of bank {bank} PRB {index}: VALID {seen}, expected {expected}")
    floor_events = 0
    with open(os.path.join(args.out, "floor.txt")) as handle:
        floor_events = sum(1 for line in handle if int(line) > clear_cycle)
    worst = {"dinv": 0.0, "l": 0.0}
    floored_prbs = 0
    condition = []
    latencies = []
    kept = [(p, t) for p, t in zip(prbs, times) if not p["cut"]]
    for prb, start in kept:
        key = (prb["occasion"], prb["hbank"], prb["prb"])
        name = f"bank {key[1]} PRB {key[2]} of occasion {key[0]}"
        if key not in records or len(records[key]) != 14:
            failures.append(f"{name}: record not read back")
            continue
        words = records[key]
        meta = words[13]
        active, a, rho = regularized(prb, desc)
        mask = prb["mask"]
        if (meta >> 128) & 0xffff != mask:
            failures.append(f"{name}: mask {(meta >> 128) & 0xffff:04x} expected {mask:04x}")
        if not (meta >> 160) & 1:
            failures.append(f"{name}: valid bit clear")
        if (meta >> 161) & 1 != int(any(prb["incomplete"])):
            failures.append(f"{name}: incomplete bit wrong")
        # Regularization, slot, occasion and PRB count fields of the meta word
        expected_sigma = sigma_field(prb, desc)
        seen_sigma = ((meta >> 168) & 0xffffff, signed(meta >> 192, 8))
        if seen_sigma != expected_sigma:
            failures.append(f"{name}: sigma2 field {seen_sigma} expected {expected_sigma}")
        symbol = prb["prb"] % SYMBOLS
        expected_occasion = (prb["prb"] ^ SLOT_XOR,
                             int(any(s + 2 <= symbol for s in PILOT_SYMBOLS)),
                             NPRB_BASE + prb["dbank"])
        seen_occasion = ((meta >> 200) & 0x3ff, (meta >> 210) & 1, (meta >> 211) & 0x1ff)
        if seen_occasion != expected_occasion:
            failures.append(f"{name}: slot, occasion, n_PRB {seen_occasion} expected {expected_occasion}")
        block_exp = signed(meta >> 120, 8)
        colexp = [signed(meta >> (8 * k), 8) for k in range(15)]
        floored = (meta >> 144) & 0xffff
        dinv = []
        for layer in range(LAYERS):
            entry = (words[12] >> (32 * layer)) & 0xffffffff
            dinv.append((entry & 0xffffff, signed(entry >> 24, 8)))
        lval = {}
        for i in range(LAYERS):
            for k in range(i):
                n = lower_index(i, k)
                entry = (words[n // 10] >> (48 * (n % 10))) & ((1 << 48) - 1)
                lval[(i, k)] = complex(signed(entry, 24), signed(entry >> 24, 24)) * 2.0 ** colexp[k]
        # Masked rows, columns and reciprocals are exactly zero
        for (i, k), value in lval.items():
            if (not mask >> i & 1 or not mask >> k & 1) and value != 0:
                failures.append(f"{name}: L({i},{k}) of a masked layer is {value}")
        for layer in range(LAYERS):
            if not mask >> layer & 1 and dinv[layer] != (0, 0):
                failures.append(f"{name}: D^-1 of masked layer {layer} is not zero")
        if not active:
            # Empty mask: m = 0, so E = sat(eG - 32, 8), and nothing is floored
            expected_exp = max(-128, min(127, signed(prb["exp"], 8) - 32))
            if block_exp != expected_exp or floored:
                failures.append(f"{name}: empty mask gives exponent {block_exp} (expected {expected_exp}), "
                                f"floored {floored:04x}")
            continue
        maxdiag = max(np.real(np.diag(a)))
        floor = desc[prb["dbank"]]["floor"] * 2.0 ** -24 * maxdiag
        if floored:
            floored_prbs += 1
        lref, dref, flags = ldl_clamped(a, floor)
        if not np.any(flags):
            chol = scipy.linalg.cholesky(a, lower=True)
            dref = np.real(np.diag(chol)) ** 2
            lref = chol / np.diag(chol)
        expected_flags = sum(1 << active[x] for x in range(len(active)) if flags[x])
        if floored != expected_flags:
            failures.append(f"{name}: floored {floored:04x} expected {expected_flags:04x}")
        # First-order tolerance of the document
        gamma = 2.0 ** -18 * maxdiag
        if not desc[prb["dbank"]]["ovr_en"]:
            gamma += rho * prb["count"] * 2.0 ** -17
        condition.append(np.linalg.cond(a))
        linv = scipy.linalg.solve_triangular(lref, np.eye(len(active)), lower=True, unit_diagonal=True)
        norms = np.sum(np.abs(linv), axis=1)
        for x, layer in enumerate(active):
            mant, exp = dinv[layer]
            value = mant * 2.0 ** exp
            expected = 1.0 / dref[x]
            tol = gamma * norms[x] ** 2 / dref[x] + 2.0 ** -21
            err = abs(value - expected) / expected
            worst["dinv"] = max(worst["dinv"], err / tol)
            if err > tol:
                failures.append(f"{name}: D^-1 layer {layer} rel error {err:.3g} above {tol:.3g}")
        for x, i in enumerate(active):
            for y, k in enumerate(active[:x]):
                expected = lref[x, y]
                got = lval[(i, k)]
                inner = sum(abs(lref[x, z]) * norms[z] for z in range(y + 1, x + 1))
                tol = gamma * norms[y] * (abs(expected) * norms[y] + inner) / dref[y] + 2.0 ** colexp[k]
                err = abs(got - expected)
                worst["l"] = max(worst["l"], err / tol)
                if err > tol:
                    failures.append(f"{name}: L({i},{k}) error {err:.3g} above {tol:.3g}")
        exp_lo = int(np.floor(np.log2(maxdiag))) - 24
        if not exp_lo - 1 <= block_exp <= exp_lo + 1:
            failures.append(f"{name}: block exponent {block_exp}, largest diagonal 2^{np.log2(maxdiag):.2f}")
    # Ready count: in order, every PRB once, within the budget. A count of 0
    # starts the next occasion of the bank.
    exact_checked = 0
    zero_wait = 0
    for bank in (0, 1):
        segments = [[]]
        for cycle, count in ready.get(bank, []):
            if count == 0:
                segments.append([])
            else:
                segments[-1].append((cycle, count))
        segments = [segment for segment in segments if segment]
        occasions = sorted({p["occasion"] for p, _ in kept if p["hbank"] == bank})
        if len(segments) != len(occasions):
            failures.append(f"bank {bank}: {len(segments)} counted occasions, expected {len(occasions)}")
            continue
        for occasion, events in zip(occasions, segments):
            counts = [c for _, c in events]
            if counts != sorted(counts):
                failures.append(f"bank {bank}: ready count not monotonic")
            for cycle, count in events:
                prb_index = count - 1
                match = [t for p, t in kept if p["occasion"] == occasion and p["prb"] == prb_index]
                if match:
                    latency = cycle - match[0]
                    latencies.append(latency)
                    if not LATENCY_MIN <= latency <= LATENCY_MAX or latency > LATENCY_BUDGET:
                        failures.append(f"bank {bank} PRB {prb_index}: ready after {latency} cycles")
                    if clear_cycle < 0:
                        # Without a clear the grid wait is known, so the latency is exact
                        exact = LATENCY_MIN + grid_wait(match[0])
                        exact_checked += 1
                        if latency not in (exact, exact + 1):
                            failures.append(f"bank {bank} PRB {prb_index}: ready after {latency} cycles, "
                                            f"expected {exact} (or {exact + 1} behind a read)")
                        if exact == LATENCY_MIN:
                            zero_wait += 1
            total = sum(1 for p, _ in kept if p["occasion"] == occasion)
            if counts[-1] != total:
                failures.append(f"bank {bank}: final ready count {counts[-1]}, expected {total}")
    expected_floor_events = sum(1 for prb, _ in kept if prb["kind"] == "identical" and prb["mask"])
    if floor_events != floored_prbs:
        failures.append(f"{floor_events} floor events for {floored_prbs} floored records")
    print(f"ldl_check: {len(probe_lines)} probe reads of the VALID bit")
    print(f"ldl_check: {len(kept)} PRBs checked ({len(prbs) - len(kept)} cut by a clear), {floored_prbs} floored ({expected_floor_events} with identical users), "
          f"worst error over tolerance: D^-1 {worst['dinv']:.3f}, L {worst['l']:.3f}")
    if condition:
        print(f"ldl_check: condition numbers up to {max(condition):.3g}, "
              f"{sum(1 for c in condition if c > 1000)} PRBs above 1,000")
    if exact_checked:
        print(f"ldl_check: {exact_checked} latencies checked exactly against the grid wait, "
              f"{zero_wait} PRBs started without waiting for the grid")
    if latencies:
        print(f"ldl_check: factor written {min(latencies)} to {max(latencies)} cycles after the first Gram word")
    for line in failures[:args.show]:
        print("ldl_check: FAIL " + line)
    if failures:
        print(f"ldl_check: FAIL ({len(failures)} failures)")
        return 1
    print("ldl_check: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["gen", "check"])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--prbs", type=int, default=273)
    parser.add_argument("--second", type=int, default=40)
    parser.add_argument("--show", type=int, default=40)
    parser.add_argument("--floor", type=int, default=FLOOR_CODE, help="pivot floor code of both descriptors")
    parser.add_argument("--empty-every", type=int, default=0, help="every Nth PRB has an empty mask")
    parser.add_argument("--no-identical", action="store_true", help="no PRB with two identical users")
    parser.add_argument("--cut", type=int, default=0, help="PRBs of an occasion cut by a datapath clear")
    parser.add_argument("--on-grid", action="store_true",
                        help="drive every PRB so that its engine starts without waiting for the grid")
    parser.add_argument("--again", type=int, default=0, help="PRBs of a last occasion that writes bank 0 again")
    parser.add_argument("--spacing", type=int, default=GRID_PERIOD,
                        help="cycles between PRBs, and the shortest gap of the second occasion; "
                        "an array of fewer engines needs about 1,000 cycles over the engine count")
    args = parser.parse_args()
    if args.command == "gen":
        cmd_gen(args)
        return 0
    return cmd_check(args)


if __name__ == "__main__":
    sys.exit(main())
