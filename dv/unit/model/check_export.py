#!/usr/bin/env python3
"""Export memory image of the bit-true model against the float64 calibrated channel."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import esm_model  # noqa: E402
import esm_options  # noqa: E402
import float_options  # noqa: E402
import float_ref  # noqa: E402
import run_case  # noqa: E402
from hdl import P  # noqa: E402


def signed(value, bits):
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def decode_record(memory, address, exponents):
    """H[m, l] of one record from the image, mantissa times 2^exponent of its slice."""
    h = np.zeros((P.NUM_ANT, 16), dtype=complex)
    for beat in range(128):
        data = memory[address + 32 * beat]
        k, w = divmod(beat, 8)
        for j in range(8):
            word = (data >> (32 * j)) & 0xFFFFFFFF
            h[4 * k + w // 2, 8 * (w % 2) + j] = complex(signed(word & 0xFFFF, 16),
                                                          signed(word >> 16, 16)) * 2.0 ** exponents[k]
    return h


def occasion_list(case):
    """(slot index, symbols, slot number, occasion within the slot, hbank) in time order."""
    result = []
    bank = 0
    for slot_index, number in enumerate(case.slot_numbers):
        for index, occasion in enumerate(case.occasions()):
            result.append((slot_index, occasion, number, index, bank))
            bank ^= 1
    return result


def check_case(case, limit_db):
    print(f"check_export: {case.name}, {len(case.slot_numbers)} slots, "
          f"{case.config['export'].get('regions')} regions", flush=True)
    stimulus = channel.Stimulus(case)
    layout = run_case.slot_layout(case, stimulus)
    model = esm_model.Model(run_case.model_inputs(case, stimulus, layout), log=lambda *_: None)
    model.run()
    options = esm_options.OptionModel(case, model, log=lambda *_: None).run()
    settings = options.export
    float_runs = []
    if case.config.get("calibration"):
        float_runs = float_options.cal_float(case, stimulus.pilots, stimulus.re, stimulus.im, stimulus.valid)

    # The ring as the specification places it: export q in region q mod R
    occasions = occasion_list(case)
    expected_region = {}
    for sequence, occasion in enumerate(occasions):
        expected_region[sequence % settings.ring()] = (sequence, occasion)
    passed = True
    if len(options.exports) != len(occasions):
        print(f"check_export: {case.name}: {len(options.exports)} exports for {len(occasions)} occasions")
        return False
    expected_beats = len(expected_region) * min(settings.size, case.n_prb) * 129
    if len(options.memory) != expected_beats:
        print(f"check_export: {case.name}: {len(options.memory)} image beats, {expected_beats} expected")
        passed = False

    worst = -np.inf
    solves_seen = 0
    for region, (sequence, (slot_index, symbols, number, within, bank)) in sorted(expected_region.items()):
        export = options.exports[sequence]
        if export["solved"]:
            solves_seen = sum(1 for run in options.solves if run["finish"][1] < export["start"])
        estimate = float_ref.estimate(case, stimulus.pilots, symbols, slot_index, stimulus.re, stimulus.im,
                                      stimulus.valid)
        correction = np.ones((P.NUM_ANT, max(case.cal_subband, 1)), dtype=complex)
        if export["solved"]:
            floating = float_runs[solves_seen - 1]
            correction = np.where(np.isnan(floating["b"]), 1.0, floating["b"])
        error, signal = 0.0, 0.0
        for prb in range(min(settings.size, case.n_prb)):
            entry = options.memory[settings.exp_base + 32 * (settings.size * region + prb)]
            exponents = [signed((entry >> (8 * k)) & 0xFF, 8) for k in range(16)]
            fields = ((entry >> 128) & 0x3FF, (entry >> 144) & 1, (entry >> 152) & 1, (entry >> 153) & 1,
                      entry >> 160)
            wanted = (number, within, bank, int(export["solved"]), sequence)
            if fields != wanted:
                print(f"check_export: {case.name}: region {region} PRB {prb} entry fields {fields}, "
                      f"expected {wanted}")
                passed = False
            h = decode_record(options.memory, settings.base + 4096 * (settings.size * region + prb), exponents)
            subband = min(prb // case.cal_sb_prbs, case.cal_subband - 1) if case.cal_sb_prbs else 0
            reference = estimate["h"][:, :, prb] * correction[:, subband][:, None]
            mask = case.prb_table[prb] & 0xFFFF
            layers = [l for l in range(16) if (mask >> l) & 1]
            error += np.sum(np.abs(h[:, layers] - reference[:, layers]) ** 2)
            signal += np.sum(np.abs(reference[:, layers]) ** 2)
        ratio = 10 * np.log10(error / signal) if signal > 0 else float("nan")
        worst = max(worst, ratio)
        print(f"check_export: {case.name}: region {region}: occasion {sequence} (slot {number}, symbols "
              f"{symbols}), {'calibrated' if export['solved'] else 'unit corrections'}, error against "
              f"float64 {ratio:.2f} dB")
    # A solve that finishes while an export runs must not reach that export
    overlaps = 0
    for export in options.exports:
        end = export["start"] + 129 * export["prbs"]
        for run in options.solves:
            if export["start"] < run["end"] and run["finish"][1] < end:
                overlaps += 1
                print(f"check_export: {case.name}: the solve of the run ending at slot {run['last'][0]} "
                      f"symbol {run['last'][1]} finishes inside export {export['sequence']}")
    if case.expect.get("export_overlaps_solve") and not overlaps:
        print(f"check_export: {case.name}: no solve finishes inside an export")
        passed = False
    print(f"check_export: {case.name}: worst region {worst:.2f} dB, bound {-limit_db} dB")
    return passed and worst <= -limit_db, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="+", help="case configurations (JSON) with export")
    parser.add_argument("--bound", type=float, default=40.0,
                        help="error of every region below the float64 channel, dB")
    arguments = parser.parse_args()
    failures = 0
    out = ROOT / "build" / "test" / "model_export"
    out.mkdir(parents=True, exist_ok=True)
    for path in arguments.cases:
        case = channel.load_case(path)
        if not case.config.get("export"):
            print(f"check_export: {case.name} has no export")
            failures += 1
            continue
        passed, worst = check_case(case, arguments.bound)
        (out / f"{case.name}.json").write_text(json.dumps({"case": case.name, "worst_db": worst}) + "\n")
        print(f"check_export: {case.name} {'passed' if passed else 'FAILED'}", flush=True)
        failures += not passed
    print("check_export: PASS" if failures == 0 else f"check_export: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
