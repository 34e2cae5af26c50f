#!/usr/bin/env python3
"""Model checks of cases with a descriptor per slot: commit codes, beats per slot, accuracy."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import esm_model  # noqa: E402
import float_ref  # noqa: E402
import run_case  # noqa: E402
import slot_plan  # noqa: E402
from hdl import P  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=channel.BUILDS, default="full")
    parser.add_argument("cases", nargs="+")
    arguments = parser.parse_args()
    failures = 0
    for path in arguments.cases:
        case = channel.load_case(path)
        problems = []
        print(f"check_slots: {case.name}, {len(case.slot_numbers)} slots", flush=True)
        if case.slot_descriptors is None:
            print(f"check_slots: {case.name} has no slot_descriptors  FAILED")
            failures += 1
            continue
        plan = slot_plan.SlotPlan(case, run_case.HEADER, arguments.build)

        # Commit codes worked out by hand from the specification
        seen = [min(slot["codes"]) if slot["codes"] else 0 for slot in plan.slots]
        wanted = case.expect.get("commit_codes")
        if arguments.build == "base":
            wanted = case.expect.get("commit_codes_base", wanted)
        if wanted is None:
            problems.append("expect has no commit_codes")
        elif seen != wanted:
            problems.append(f"commit codes {seen}, expected {wanted}")

        # Beats per slot from the played descriptor
        layout = plan.layout()
        ports = []
        for port in range(P.NUM_SLICES):
            arrays = [slot["stimulus"].port_arrays(port) for slot in plan.slots]
            ports.append(tuple(np.concatenate([a[i] for a in arrays]) for i in range(4)))
        model = esm_model.Model(plan.model_inputs(layout, ports), log=lambda *_: None)
        beats = model.run()
        for slot in plan.slots:
            played = slot["case"]
            masks = [played.prb_table[p] & 0xFFFF for p in range(played.n_prb)]
            data = sum(1 for t in played.symbol_types if t == P.SYMT_DATA)
            expected = data * 12 * sum(1 for m in masks if m)
            count = sum(1 for b in beats
                        if (b["tuser"] >> P.LTU_SLOT_LSB) & 0x3FF == slot["number"])
            print(f"check_slots: {case.name}: slot {slot['number']} plays {played.fft_size} points "
                  f"at cadence {played.cadence}, {count} beats", flush=True)
            if count != expected:
                problems.append(f"slot {slot['number']}: {count} beats, expected {expected}")
        nonzero = {k: v for k, v in model.counters.items() if (any(v) if isinstance(v, list) else v)}
        if nonzero:
            problems.append(f"counters set: {nonzero}")

        # Accuracy against the float reference, every slot
        reference, truth = plan.reference(float_ref)
        result = run_case.accuracy(model, reference, truth)
        limit = case.expect.get("accuracy_db_min", 40)
        print(f"check_slots: {case.name}: overall {result['overall_db']:.2f} dB, limit -{limit} dB",
              flush=True)
        if not result["overall_db"] <= -limit:
            problems.append(f"accuracy {result['overall_db']:.2f} dB above -{limit} dB")
        for problem in problems:
            print(f"check_slots: {case.name}: {problem}  FAILED")
        failures += bool(problems)
    print("check_slots: PASS" if failures == 0 else f"check_slots: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
