#!/usr/bin/env python3
"""Random legal top-level cases, and cases with ports that stop inside a symbol."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
from hdl import P  # noqa: E402

FFT_SIZE = 1024
CP_LONG = 88
CP_SHORT = 72
MAX_CADENCE_SUM = 5
MAX_TRIES = 200


# Port gaps
def gap_lines(case, gap):
    """Per-antenna sample range [start, end) of one gap within the case's stimulus.

    A gap is {"port", "slot" (slot number), "symbol", "offset" (samples per antenna into the
    symbol), "resume" (a later symbol of the same slot, 14 for none)}. The port plays no sample
    from the offset up to the first sample of the resume symbol.
    """
    numbers = [int(n) for n in case.slot_numbers]
    if int(gap["slot"]) not in numbers:
        return None
    index = numbers.index(int(gap["slot"]))
    symbol, resume = int(gap["symbol"]), int(gap.get("resume", P.SYM_PER_SLOT))
    if not 0 <= symbol < resume <= P.SYM_PER_SLOT:
        raise ValueError(f"port gap {gap}: resume must follow the symbol within the slot")
    offset = int(gap.get("offset", 0))
    if not 0 <= offset < case.symbol_samples(symbol):
        raise ValueError(f"port gap {gap}: offset outside the symbol")
    base = index * case.slot_samples()
    start = base + case.symbol_start(symbol) + offset
    end = base + (case.symbol_start(resume) if resume < P.SYM_PER_SLOT else case.slot_samples())
    return start, end


def install_port_gaps():
    """Make channel.Stimulus also remove the samples of the case's port gaps."""
    original = channel.apply_dead_ports

    def apply_with_gaps(case, re, im):
        valid = original(case, re, im)
        for gap in case.config.get("port_gaps", []):
            lines = gap_lines(case, gap)
            if lines is None:
                continue
            port = int(gap["port"])
            antennas = slice(4 * port, 4 * port + 4)
            re[antennas, lines[0]:lines[1]] = 0
            im[antennas, lines[0]:lines[1]] = 0
            valid[antennas, lines[0]:lines[1]] = False
        return valid

    channel.apply_dead_ports = apply_with_gaps


def check_expected_counters(case_path, outdir):
    """Compare the model's counters with the counts that the case states."""
    wanted = json.loads(Path(case_path).read_text()).get("expect", {}).get("counters", {})
    counters = json.loads((Path(outdir) / "summary.json").read_text())["counters"]
    failures = 0
    for name, value in wanted.items():
        base, _, index = name.rpartition("_")
        got = counters[base][int(index)] if base in counters and index.isdigit() else counters[name]
        verdict = "as stated" if got == value else "MISMATCH"
        failures += got != value
        print(f"random_case: model counter {name} {got}, case states {value}, {verdict}", flush=True)
    limit = json.loads(Path(case_path).read_text()).get("expect", {}).get("accuracy_db_min")
    if limit is not None:
        summary = json.loads((Path(outdir) / "summary.json").read_text())
        if "accuracy_db" not in summary:
            print("random_case: the case states an accuracy but the float reference was not run",
                  flush=True)
            return failures + 1
        # The summary holds the error below the signal as a negative number of dB
        below = -float(summary["accuracy_db"])
        verdict = "met" if below >= limit else "MISSED"
        failures += below < limit
        print(f"random_case: model {below:.2f} dB below the float reference, case states at "
              f"least {limit} dB, {verdict}", flush=True)
    return failures


def run(case_path, outdir, extra):
    install_port_gaps()
    import run_case
    # The port gaps patch the stimulus, which the model cache does not see
    sys.argv = ["run_case.py", "--no-cache", str(case_path), str(outdir)] + extra
    status = run_case.main()
    if status:
        return status
    return 1 if check_expected_counters(case_path, outdir) else 0


# Random descriptors
def symbol_pattern(rng):
    """Fourteen symbol letters: pre-pilot data, one or two occasions, data and empty symbols."""
    pre = int(rng.integers(0, 4))
    occasions = [int(rng.integers(1, 3)) for _ in range(int(rng.integers(1, 3)))]
    letters = ["D"] * pre
    for number, length in enumerate(occasions):
        letters += ["P"] * length
        room = P.SYM_PER_SLOT - len(letters) - sum(occasions[number + 1:])
        if number + 1 < len(occasions):
            # At least one symbol between occasions, so they stay two runs
            gap = int(rng.integers(1, max(2, room - 2)))
            letters += ["D"] * gap
    while len(letters) < P.SYM_PER_SLOT:
        letters.append("E" if rng.random() < 0.15 else "D")
    return "".join(letters[:P.SYM_PER_SLOT]), occasions


def layer_keys(rng, comb4, tcode_en):
    """Distinct (offset, frequency code, time code) per layer, in random order."""
    comb = 4 if comb4 else 2
    keys = [(o, f, t) for o in range(comb) for f in range(2) for t in range(2 if tcode_en else 1)]
    order = rng.permutation(len(keys))
    return [keys[i] for i in order]


def allocations(rng, n_prb, layers):
    """Per-PRB masks from one contiguous run per layer, boundaries and split layers."""
    masks = [0] * n_prb
    for layer in layers:
        if rng.random() < 0.4:
            first, last = 0, n_prb
        else:
            first = int(rng.integers(0, n_prb))
            last = int(rng.integers(first + 1, n_prb + 1))
        for prb in range(first, last):
            masks[prb] |= 1 << layer
    for prb in range(n_prb):
        if masks[prb] == 0:
            masks[prb] = 1 << int(rng.choice(layers))

    # Allocation boundaries, a new user of the layer above some of them
    boundaries = [0] * n_prb
    splits = []
    for _ in range(int(rng.integers(0, 3))):
        if n_prb < 2:
            break
        prb = int(rng.integers(1, n_prb))
        both = masks[prb] & masks[prb - 1]
        if not both:
            continue
        candidates = [l for l in range(16) if (both >> l) & 1 and (boundaries[prb] >> l) & 1 == 0]
        if not candidates:
            continue
        layer = int(rng.choice(candidates))
        boundaries[prb] |= 1 << layer
        if rng.random() < 0.7 and all(l != layer for l, _ in splits):
            splits.append((layer, prb))
    return masks, boundaries, splits


def random_channel(rng, splits):
    model = str(rng.choice(["iid", "exp_corr", "cond"]))
    settings = {"model": model, "snr_db": int(rng.integers(10, 36))}
    if model == "exp_corr":
        settings["rho"] = round(float(rng.uniform(0.3, 0.9)), 2)
    elif model == "cond":
        settings["cond"] = float(rng.choice([10.0, 100.0, 1000.0]))
    if splits:
        settings["split_layers"] = [list(s) for s in splits]
    return settings


def random_descriptor(rng, cadence, size=FFT_SIZE, max_prb=24, pattern=None, min_prb=2):
    """Descriptor keys of one slot."""
    symbols, occasions = pattern if pattern is not None else symbol_pattern(rng)
    comb4 = bool(rng.random() < 0.6)
    tcode_en = all(length == 2 for length in occasions) and bool(rng.random() < 0.7)
    keys = layer_keys(rng, comb4, tcode_en)
    count = int(rng.integers(1, len(keys) + 1))
    layers = sorted(int(l) for l in rng.choice(16, size=count, replace=False))
    comb_off = [0] * 16
    fcode = [0] * 16
    tcode = [0] * 16
    for number, layer in enumerate(layers):
        comb_off[layer], fcode[layer], tcode[layer] = keys[number]
    n_prb = int(rng.integers(min_prb, max_prb + 1))
    masks, boundaries, splits = allocations(rng, n_prb, layers)
    scale = size // FFT_SIZE
    entry = {
        "fft_size": size, "cadence": cadence, "n_prb": n_prb,
        "first_bin": int(rng.integers(0, size - 12 * n_prb + 1)),
        "cp": [CP_LONG * scale] + [CP_SHORT * scale] * (P.SYM_PER_SLOT - 1),
        "symbols": symbols, "comb4": comb4, "tcode_en": tcode_en,
        "comb_off": comb_off, "fcode": fcode, "tcode": tcode,
        "prb_masks": [f"{m:#06x}" for m in masks],
        "prb_boundaries": [f"{b:#06x}" for b in boundaries],
        "gains": {str(a): int(g) for a, g in enumerate(rng.integers(0x2000, 0x6001, size=P.NUM_ANT))},
        "masked_antennas": [int(rng.integers(1, P.NUM_ANT))] if rng.random() < 0.5 else [],
        "channel": random_channel(rng, splits),
        "noise_override": None,
    }
    # Every key is given, so that no setting of an earlier slot carries over
    if rng.random() < 0.5:
        entry["noise_override"] = [int(rng.integers(0x4000, 0x8000)), int(rng.integers(2, 9))]
    return entry


def slot_case(name, seed, numbers, entries, index, active):
    """The requested case of slot index alone, as slot_plan builds it."""
    config = {"name": name, "seed": seed, "slots": [numbers[index]]}
    config.update(entries[index])
    case = channel.Case(config)
    used = 0
    for prb in range(case.n_prb):
        used |= case.layer_mask(prb)
    return case, channel.commit_codes(case, used, active)


def generate(seed):
    rng = np.random.default_rng(seed)
    name = f"random_s{seed}"
    slot_count = int(rng.integers(2, 4))
    first_number = int(rng.integers(0, 16))
    numbers = [first_number + i for i in range(slot_count)]

    # Cadence per slot within the simulation budget; at 1024 points every change passes
    while True:
        cadences = [int(c) for c in rng.choice([1, 1, 2, 4], size=slot_count)]
        if sum(cadences) <= MAX_CADENCE_SUM:
            break

    entries, descriptors = [], []
    active = None
    for index, cadence in enumerate(cadences):
        for _ in range(MAX_TRIES):
            entry = random_descriptor(rng, cadence)
            case, codes = slot_case(name, seed, numbers, entries + [entry], index, active)
            if not codes:
                break
        else:
            raise RuntimeError(f"seed {seed}: no legal descriptor for slot {index}")
        entries.append(entry)
        # Keep the active descriptor for a slot now and then, with fresh samples
        keep = index > 0 and cadence == cadences[index - 1] and rng.random() < 0.25
        descriptors.append(None if keep else entry)
        if not keep:
            active = case
        else:
            entries[index] = entries[index - 1]

    config = {
        "name": name,
        "generated_by": f"dv/model/random_case.py gen --seed {seed}",
        "seed": int(rng.integers(1, 1 << 20)),
        "slots": numbers,
        "slot_descriptors": [{k: v for k, v in d.items()} if d is not None else None
                             for d in descriptors],
    }
    config["slot_descriptors"][0] = {}
    config.update(descriptors[0])
    return config


# Version 2: slot sizes, port gaps, slots without an occasion, calibration symbols
MAX_PRB = {1024: 24, 2048: 36, 4096: 36}
KEEP_CHANCE = 0.15
REUSE_CHANCE = 0.25
GAP_CHANCE = 0.5
DEAD_CHANCE = 0.4
CAL_CHANCE = 0.35


def slot_cost(size, cadence):
    """Slot length in 1024-point slots at cadence 1."""
    return cadence * size // FFT_SIZE


def add_calibration_symbols(rng, symbols, most=2):
    """Turn up to most symbols after the last occasion into calibration symbols."""
    letters = list(symbols)
    spots = list(range(symbols.rfind("P") + 1, P.SYM_PER_SLOT))
    if not spots:
        return symbols
    count = min(len(spots), int(rng.integers(1, most + 1)))
    for s in rng.choice(spots, size=count, replace=False):
        letters[int(s)] = "C"
    return "".join(letters)


def reuse_pattern(rng):
    """Symbols of a slot without an occasion: one to three data symbols, the rest empty or
    calibration."""
    letters = ["E"] * P.SYM_PER_SLOT
    for s in rng.choice(P.SYM_PER_SLOT, size=int(rng.integers(1, 4)), replace=False):
        letters[int(s)] = "D"
    if rng.random() < CAL_CHANCE:
        spots = [s for s, letter in enumerate(letters) if letter == "E"]
        letters[int(rng.choice(spots))] = "C"
    return "".join(letters)


def calibration_fields(rng, n_prb, masked):
    """D_CAL fields that pass the commit check: subbands covering n_PRB, an unmasked reference."""
    subbands = int(rng.integers(1, min(8, n_prb) + 1))
    width = -(-n_prb // subbands)
    subbands = -(-n_prb // width)
    reference = int(rng.integers(0, P.NUM_ANT))
    while reference in masked:
        reference = (reference + 1) % P.NUM_ANT
    return {"cal_subband": subbands, "cal_sb_prbs": width, "cal_ref": reference,
            "cal_sweeps": int(rng.integers(0, 4))}


def random_gaps(rng, number, size, cp):
    """Port gaps of one slot: dead ports, and ports that stop inside a symbol and come back."""
    gaps = []
    for port in rng.permutation(P.NUM_SLICES)[:int(rng.integers(1, 3))]:
        if rng.random() < DEAD_CHANCE:
            # Silent for the whole slot, or from a symbol on
            symbol = 0 if rng.random() < 0.5 else int(rng.integers(1, P.SYM_PER_SLOT))
            gaps.append({"port": int(port), "slot": number, "symbol": symbol, "offset": 0,
                         "resume": P.SYM_PER_SLOT})
            continue
        symbol = int(rng.integers(0, P.SYM_PER_SLOT))
        length = cp[symbol] + size
        if rng.random() < 0.8:
            offset = int(rng.integers(cp[symbol], length))
        else:
            offset = int(rng.integers(1, cp[symbol]))
        resume = int(rng.integers(symbol + 1, P.SYM_PER_SLOT + 1))
        gaps.append({"port": int(port), "slot": number, "symbol": symbol, "offset": offset,
                     "resume": resume})
    return gaps


def calibration_run(rng, case_seed):
    """Case-wide D_CAL, antenna mask and calibration settings, which must hold through a run."""
    subbands = int(rng.integers(1, 4))
    width = int(rng.integers(2, 7))
    reference = int(rng.integers(0, P.NUM_ANT))
    masked = []
    if rng.random() >= 0.5:
        masked = [int((reference + rng.integers(1, P.NUM_ANT)) % P.NUM_ANT)]
    fields = {"cal_subband": subbands, "cal_sb_prbs": width, "cal_ref": reference,
              "cal_sweeps": int(rng.integers(1, 4)), "masked_antennas": masked}
    settings = {"groups": int(rng.integers(1, 3)), "seed": case_seed + 104729, "snr_db": 30,
                "chain_db": 3, "delay_ns": 20}
    return fields, settings, (max(2, (subbands - 1) * width + 1), subbands * width)


REJECT_CHANCE = 0.3
FAULTS = ("mask", "carrier", "pre_pilot", "long_occasion", "cp", "layer_dup", "time_code")


def failing_descriptor(rng, name, case_seed, numbers, index, played, active):
    """A descriptor for slot index that fails its commit against the active one."""
    for _ in range(MAX_TRIES):
        fault = str(rng.choice(FAULTS))
        if fault in ("mask", "carrier"):
            # No occasion, and a layer mask or the first bin differs from the active slot
            entry = dict(played)
            entry["symbols"] = reuse_pattern(rng)
            if fault == "mask":
                masks = list(entry["prb_masks"])
                prb = int(rng.integers(0, entry["n_prb"]))
                masks[prb] = f"{int(masks[prb], 0) ^ (1 << int(rng.integers(0, 16))):#06x}"
                entry["prb_masks"] = masks
            else:
                room = entry["fft_size"] - 12 * entry["n_prb"]
                entry["first_bin"] = (entry["first_bin"] + 1) % (room + 1)
            if "C" in entry["symbols"] and "cal_subband" not in entry:
                entry.update(calibration_fields(rng, entry["n_prb"], entry["masked_antennas"]))
        else:
            entry = random_descriptor(rng, played["cadence"], played["fft_size"],
                                      MAX_PRB[played["fft_size"]])
            if fault == "pre_pilot":
                entry["symbols"] = "DDDDP" + entry["symbols"][5:].replace("P", "D")
            elif fault == "long_occasion":
                entry["symbols"] = "DPPP" + entry["symbols"][4:].replace("P", "D")
                entry["tcode_en"] = False
            elif fault == "cp":
                entry["cp"] = [8] * P.SYM_PER_SLOT
            elif fault == "layer_dup":
                masks = [int(m, 0) for m in entry["prb_masks"]]
                layers = [l for l in range(16) if any((m >> l) & 1 for m in masks)]
                if len(layers) < 2:
                    continue
                first, second = (int(l) for l in rng.choice(layers, size=2, replace=False))
                for table in ("comb_off", "fcode", "tcode"):
                    entry[table] = list(entry[table])
                    entry[table][second] = entry[table][first]
            else:
                entry["symbols"] = "DP" + entry["symbols"][2:].replace("P", "D")
                entry["tcode_en"] = True
        _, codes = slot_case(name, case_seed, numbers, [None] * index + [entry], index, active)
        if codes:
            return entry, codes
    raise RuntimeError(f"{name}: no failing descriptor for slot {index}")


def generate_v2(seed, sizes, budget, calibration=False, rejects=False, slow=False,
                large_last=False, rng=None, name=None):
    """Slots of the given FFT sizes (one of the largest at least) within a budget of slot cost.

    With calibration, every slot with an occasion gets calibration symbols and the case enables
    calibration runs, with one D_CAL, antenna mask and n_PRB range for every slot. With rejects,
    some later slots bring a descriptor that fails its commit, and with slow one slot of the
    smallest size runs at cadence 4.
    """
    rng = np.random.default_rng(seed) if rng is None else rng
    name = name or f"random_v2{'_cal' if calibration else ''}_s{seed}"
    case_seed = int(rng.integers(1, 1 << 20))
    if calibration:
        cal_fields, cal_settings, prb_range = calibration_run(rng, case_seed)
    slot_count = int(rng.integers(2, 5))
    extra = slot_cost(min(sizes), 4) - 1 if slow else 0
    while slot_count > 1 and slot_count - 1 + slot_cost(max(sizes), 1) + extra > budget:
        slot_count -= 1
    if slow and slot_count < 2:
        raise RuntimeError(f"seed {seed}: a budget of {budget} leaves no room for cadence 4")
    first_number = int(rng.integers(0, 16))
    numbers = [first_number + i for i in range(slot_count)]
    large = int(rng.integers(0, slot_count)) if len(sizes) > 1 else -1
    if large >= 0 and large_last:
        # No slot after the largest, which would need a slower cadence
        large = slot_count - 1
    slow_index = -1
    if slow:
        slow_index = int(rng.choice([i for i in range(slot_count) if i != large]))

    descriptors, gaps, kinds = [], [], []
    active = None
    played = None
    occasion_seed = None
    spent = 0
    for index in range(slot_count):
        # A smaller size after the largest needs a slower cadence to pass the transition check
        reserve = sum(slot_cost(max(sizes), 1) if i in (large, large + 1) else
                      slot_cost(min(sizes), 4) if i == slow_index else 1
                      for i in range(index + 1, slot_count))
        room = budget - spent - reserve
        kind = "new"
        repeatable = index > 0 and slot_cost(played["fft_size"], played["cadence"]) <= room
        if repeatable and kinds[-1] != "reuse":
            # The slot of the largest size brings its own descriptor
            draw = rng.random()
            if index in (large, slow_index):
                pass
            elif rejects and draw > 1 - REJECT_CHANCE and kinds[-1] != "reject":
                kind = "reject"
            elif draw < KEEP_CHANCE:
                kind = "keep"
            elif draw < KEEP_CHANCE + REUSE_CHANCE:
                kind = "reuse"

        if kind == "keep":
            entry = played
            occasion_seed = case_seed + 7919 * index
        elif kind == "reject":
            # A failing descriptor: the slot plays the active one with fresh samples
            entry, codes = failing_descriptor(rng, name, case_seed, numbers, index, played, active)
            if "P" in played["symbols"]:
                occasion_seed = case_seed + 7919 * index
        elif kind == "reuse":
            # The previous slot's carrier and channel, data detected against its occasion
            entry = dict(played)
            entry["symbols"] = reuse_pattern(rng)
            entry["seed"] = occasion_seed
            if "C" in entry["symbols"] and "cal_subband" not in entry:
                entry.update(calibration_fields(rng, entry["n_prb"], entry["masked_antennas"]))
            case, codes = slot_case(name, case_seed, numbers, [None] * index + [entry], index,
                                    active)
            if codes:
                raise RuntimeError(f"seed {seed}: slot {index} without an occasion fails with "
                                   f"{codes}")
        else:
            for _ in range(MAX_TRIES):
                if index == large:
                    size = int(max(sizes))
                else:
                    size = int(rng.choice(sizes[:1] if large >= 0 else sizes))
                choices = [c for c in (1, 1, 2, 4) if slot_cost(size, c) <= room]
                if index == slow_index:
                    choices = [4] if slot_cost(size, 4) <= room else []
                if not choices:
                    raise RuntimeError(f"seed {seed}: slot {index} does not fit the budget")
                cadence = int(rng.choice(choices))
                pattern = symbol_pattern(rng)
                if calibration or rng.random() < CAL_CHANCE:
                    pattern = (add_calibration_symbols(rng, pattern[0], 4 if calibration else 2),
                               pattern[1])
                if calibration:
                    entry = random_descriptor(rng, cadence, size, prb_range[1], pattern,
                                              prb_range[0])
                    entry.update(cal_fields)
                else:
                    entry = random_descriptor(rng, cadence, size, MAX_PRB[size], pattern)
                    if "C" in entry["symbols"]:
                        entry.update(calibration_fields(rng, entry["n_prb"],
                                                        entry["masked_antennas"]))
                case, codes = slot_case(name, case_seed, numbers, [None] * index + [entry], index,
                                        active)
                if not codes:
                    break
            else:
                raise RuntimeError(f"seed {seed}: no legal descriptor for slot {index}")
            occasion_seed = case_seed + 7919 * index

        if kind not in ("keep", "reject"):
            active = case
            played = entry
        kinds.append(kind)
        descriptors.append(None if kind == "keep" else entry)
        spent += slot_cost(played["fft_size"], played["cadence"])
        if rng.random() < GAP_CHANCE:
            gaps += random_gaps(rng, numbers[index], played["fft_size"], played["cp"])

    options = f" --sizes {','.join(str(s) for s in sizes)} --budget {budget}"
    options += " --calibration" if calibration else ""
    config = {
        "name": name,
        "generated_by": f"dv/model/random_case.py gen --version 2 --seed {seed}{options}",
        "seed": case_seed,
        "slots": numbers,
        "slot_descriptors": [dict(d) if d is not None else None for d in descriptors],
        "slot_kinds": kinds,
        "port_gaps": gaps,
    }
    if calibration:
        config["calibration"] = cal_settings
    config["slot_descriptors"][0] = {}
    config.update(descriptors[0])
    return config


# Version 3: rejected commits, cadence 4, port skew, early strobes, options and backpressure
SKEW_PAST_CHANCE = 0.5
EARLY_STROBE_CHANCE = 0.6
RESET_CHANCE = 0.5
# Room for the reset's own sequence before the next strobe, and for the first register writes
RESET_LEAD = 3000
RESET_MARGIN = 6000
EXPORT = {"regions": 3, "base": "0x10000000", "size": 4, "exp_base": "0x20000000"}


def slot_cycles(entry):
    return entry["cadence"] * 4 * sum(cp + entry["fft_size"] for cp in entry["cp"])


def generate_v3(seed, sizes, budget, slow=False):
    """Version 2 with rejected commits, plus port skew, early strobes, the SINR stream and the
    export, and the testbench's backpressure settings."""
    rng = np.random.default_rng(seed)
    name = f"random_v3_s{seed}"
    config = generate_v2(seed, sizes, budget, rejects=True, slow=slow, large_last=True, rng=rng,
                         name=name)
    options = f" --sizes {','.join(str(s) for s in sizes)} --budget {budget}"
    config["generated_by"] = (f"dv/model/random_case.py gen --version 3 --seed {seed}{options}"
                              f"{' --cadence4' if slow else ''}")

    # Skew of a few ports within the window, and one just past it now and then
    skew = {}
    for port in rng.permutation(P.NUM_SLICES)[:int(rng.integers(1, 4))]:
        skew[str(int(port))] = int(rng.integers(-P.PORT_SKEW_MAX, P.PORT_SKEW_MAX + 1))
    if rng.random() < SKEW_PAST_CHANCE:
        port = int(rng.integers(0, P.NUM_SLICES))
        past = int(rng.integers(P.PORT_SKEW_MAX + 1, P.PORT_SKEW_MAX + 9))
        skew[str(port)] = past if rng.random() < 0.5 else -past
    config["port_skew"] = skew

    # Early strobes inside a slot, in cycles after the slot's strobe
    entries = []
    for index, entry in enumerate(config["slot_descriptors"]):
        if index == 0:
            entries.append({k: config[k] for k in ("fft_size", "cadence", "cp")})
        elif entry is None or config["slot_kinds"][index] == "reject":
            entries.append(entries[-1])
        else:
            entries.append(entry)
    early = []
    if rng.random() < EARLY_STROBE_CHANCE:
        for index in rng.choice(len(entries), size=int(rng.integers(1, 3)), replace=False):
            length = slot_cycles(entries[int(index)])
            early.append([int(index), int(rng.integers(100, length - 100))])
    # A datapath reset inside a slot other than the last, which then ends at the reset
    if len(entries) > 1 and rng.random() < RESET_CHANCE:
        index = int(rng.integers(0, len(entries) - 1))
        length = slot_cycles(entries[index])
        config["dp_reset"] = [index, int(rng.integers(RESET_LEAD, length - RESET_MARGIN))]
        # A strobe after the reset would start a timeline, so the slot keeps none
        early = [e for e in early if e[0] != index]
    config["early_strobes"] = sorted(early)

    # Options and the testbench's backpressure
    config["sinr"] = True
    config["export"] = dict(EXPORT)
    bench = {}
    if "dp_reset" in config:
        bench = {"test": "soft_reset", "reset_slot": config["dp_reset"][0],
                 "reset_offset": config["dp_reset"][1]}
    config["testbench"] = bench
    bench.update({
        "backpressure": f"random:{int(rng.integers(70, 96))}",
        "sinr_backpressure": f"random:{int(rng.integers(30, 91))}",
        "mem_aw_ready": int(rng.integers(20, 101)),
        "mem_w_ready": int(rng.integers(20, 101)),
        "mem_b_delay": int(rng.integers(0, 31)),
    })
    return config


def plusargs(config):
    """Testbench plusargs of a version 3 case."""
    bench = config.get("testbench", {})
    return " ".join(f"+{key}={value}" for key, value in bench.items())


def describe(config):
    lines = []
    entries = config["slot_descriptors"]
    for index, number in enumerate(config["slots"]):
        entry = entries[index]
        if entry is None:
            lines.append(f"slot {number}: keeps the active descriptor")
            continue
        if config.get("slot_kinds", [None] * (index + 1))[index] == "reject":
            continue
        merged = dict(config)
        merged.update(entry)
        masks = [int(m, 0) for m in merged["prb_masks"]]
        layers = bin(np.bitwise_or.reduce(masks)).count("1")
        lines.append(
            f"slot {number}: {merged['fft_size']} points at cadence {merged['cadence']}, "
            f"{merged['n_prb']} PRBs from bin "
            f"{merged['first_bin']}, symbols {merged['symbols']}, comb {4 if merged['comb4'] else 2}"
            f"{', time codes' if merged['tcode_en'] else ''}, {layers} layers, "
            f"{merged['channel']['model']} at {merged['channel']['snr_db']} dB, masked antennas "
            f"{merged['masked_antennas']}, noise override "
            f"{merged['noise_override'] or 'off'}"
            f"{', data against the previous occasion' if 'P' not in merged['symbols'] else ''}")
    for index, kind in enumerate(config.get("slot_kinds", [])):
        if kind == "reject":
            lines.append(f"slot {config['slots'][index]}: descriptor refused at its commit, "
                         f"the active one carries on")
    for port, cycles in sorted(config.get("port_skew", {}).items(), key=lambda i: int(i[0])):
        inside = "inside" if abs(cycles) <= P.PORT_SKEW_MAX else "past"
        lines.append(f"port {port}: skew {cycles} cycles, {inside} the window")
    for index, offset in config.get("early_strobes", []):
        lines.append(f"slot {config['slots'][index]}: early strobe {offset} cycles after its "
                     f"strobe")
    if "dp_reset" in config:
        index, offset = config["dp_reset"]
        lines.append(f"slot {config['slots'][index]}: datapath reset {offset} cycles after its "
                     f"strobe")
    if config.get("testbench"):
        lines.append(f"testbench: {plusargs(config)}")
    for gap in config.get("port_gaps", []):
        stop = "whole slot" if gap["offset"] == 0 and gap["symbol"] == 0 else \
            f"symbol {gap['symbol']} from sample {gap['offset']}"
        back = "for the rest of the slot" if gap["resume"] == P.SYM_PER_SLOT else \
            f"back at symbol {gap['resume']}"
        lines.append(f"slot {gap['slot']}: port {gap['port']} silent, {stop}, {back}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    gen = commands.add_parser("gen", help="write a random case of several 1024-point slots")
    gen.add_argument("--seed", type=int, required=True)
    gen.add_argument("--version", type=int, choices=(1, 2, 3), default=1,
                     help="1: 1024-point slots only (the listed seeds of version 1 keep their "
                     "cases); 2: slot sizes, port gaps, slots without an occasion, calibration "
                     "symbols; 3: version 2 with rejected commits, port skew, early strobes, "
                     "SINR, export and backpressure")
    gen.add_argument("--sizes", default="1024",
                     help="version 2: FFT sizes, with at least one slot of the largest")
    gen.add_argument("--budget", type=int, default=MAX_CADENCE_SUM,
                     help="version 2: sum of slot lengths in 1024-point slots at cadence 1")
    gen.add_argument("--calibration", action="store_true",
                     help="version 2: calibration runs over the slots' calibration symbols")
    gen.add_argument("--cadence4", action="store_true",
                     help="version 3: one slot of the smallest size at cadence 4")
    gen.add_argument("out", help="case file to write (JSON)")
    runner = commands.add_parser("run", help="run_case.py with the case's port_gaps, then check "
                                 "its expected counters and accuracy")
    runner.add_argument("case")
    runner.add_argument("outdir")
    runner.add_argument("--no-float", action="store_true")
    runner.add_argument("--build", choices=channel.BUILDS, default="full")
    arguments = parser.parse_args()

    if arguments.command == "run":
        extra = ["--build", arguments.build] + (["--no-float"] if arguments.no_float else [])
        return run(arguments.case, arguments.outdir, extra)

    if arguments.version == 1:
        config = generate(arguments.seed)
    elif arguments.version == 3:
        sizes = sorted(int(size) for size in arguments.sizes.split(","))
        config = generate_v3(arguments.seed, sizes, arguments.budget, arguments.cadence4)
    else:
        sizes = sorted(int(size) for size in arguments.sizes.split(","))
        config = generate_v2(arguments.seed, sizes, arguments.budget, arguments.calibration)
    out = Path(arguments.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(json.dumps(config, indent=1) + "\n")
    # Write the testbench's plusargs beside the case
    if config.get("testbench"):
        (out.parent / "plusargs.txt").write_text(plusargs(config) + "\n")
    print(f"random_case: seed {arguments.seed}, {len(config['slots'])} slots, wrote {out}", flush=True)
    for line in describe(config):
        print("random_case: " + line, flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
