#!/usr/bin/env python3
"""Properties of the random case generator's version 2 over a range of seeds."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import random_case  # noqa: E402
import run_case  # noqa: E402
import slot_plan  # noqa: E402
from hdl import P  # noqa: E402


def problems_of(config, sizes, budget, calibration):
    """Rules that a generated case must keep, as a list of broken ones."""
    problems = []
    case = channel.Case(config)
    plan = slot_plan.SlotPlan(case, run_case.HEADER)

    # Every descriptor passes its commit check, transition included
    for slot in plan.slots:
        if slot["codes"]:
            problems.append(f"slot {slot['number']} commit codes {slot['codes']}")

    # Slot lengths within the budget, one slot of the largest size
    played = [slot["case"] for slot in plan.slots]
    cost = sum(random_case.slot_cost(c.fft_size, c.cadence) for c in played)
    if cost > budget:
        problems.append(f"slot cost {cost} above the budget {budget}")
    if max(c.fft_size for c in played) != max(sizes):
        problems.append(f"no slot of {max(sizes)} points")
    if any(c.fft_size not in sizes for c in played):
        problems.append("a slot size outside the sizes asked for")

    # A slot without an occasion keeps the carrier and channel of the latest occasion
    occasion = None
    for index, slot in enumerate(plan.slots):
        played_case = slot["case"]
        if played_case.occasions():
            occasion = (index, played_case)
            continue
        if occasion is None:
            problems.append(f"slot {slot['number']} has no occasion before it")
            continue
        source = occasion[1]
        if (played_case.n_prb != source.n_prb or played_case.prb_table != source.prb_table
                or played_case.seed != source.seed):
            problems.append(f"slot {slot['number']} differs in carrier or seed from its occasion")
        if played_case.symbol_letters.count("D") > 3:
            problems.append(f"slot {slot['number']} without an occasion has more than three data "
                            "symbols")

    # Gaps inside their slot, resuming at a later symbol
    for gap in config.get("port_gaps", []):
        try:
            index = case.slot_numbers.index(int(gap["slot"]))
            random_case.gap_lines(played[index], gap)
        except ValueError as error:
            problems.append(f"gap {gap}: {error}")

    # One D_CAL and antenna mask for every slot of a calibration case
    if calibration:
        keys = {(c.cal_ref, c.cal_sweeps, c.cal_subband, c.cal_sb_prbs, tuple(c.ant_mask))
                for c in played}
        if len(keys) != 1:
            problems.append("D_CAL or the antenna mask changes between slots")
        if not any("C" in c.symbol_letters for c in played):
            problems.append("no calibration symbol")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="1:41", help="first:last seed, last excluded")
    arguments = parser.parse_args()
    first, last = (int(v) for v in arguments.seeds.split(":"))
    settings = [([1024], 5, False), ([1024, 2048], 7, False), ([1024], 5, True)]
    failures = 0
    counts = {"keep": 0, "reuse": 0, "new": 0, "gaps": 0}
    for sizes, budget, calibration in settings:
        for seed in range(first, last):
            config = random_case.generate_v2(seed, sizes, budget, calibration)
            for kind in config["slot_kinds"]:
                counts[kind] += 1
            counts["gaps"] += len(config["port_gaps"])
            problems = problems_of(config, sizes, budget, calibration)
            for problem in problems:
                label = f"sizes {sizes}{' calibration' if calibration else ''}"
                print(f"check_random: seed {seed} {label}: {problem}  FAILED", flush=True)
            failures += bool(problems)
        print(f"check_random: sizes {sizes}, budget {budget}"
              f"{', calibration' if calibration else ''}: seeds {first} to {last - 1} checked",
              flush=True)
    print(f"check_random: slots new {counts['new']}, kept {counts['keep']}, without an occasion "
          f"{counts['reuse']}; {counts['gaps']} port gaps", flush=True)
    print("check_random: PASS" if failures == 0 else f"check_random: FAIL ({failures} cases)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
