#!/usr/bin/env python3
"""Properties of the random case generator's versions 2 and 3 over a range of seeds."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import random_case  # noqa: E402
import run_case  # noqa: E402
import slot_plan  # noqa: E402
from hdl import P  # noqa: E402


def problems_of(config, sizes, budget, calibration, slow=False):
    """Rules that a generated case must keep, as a list of broken ones."""
    problems = []
    case = channel.Case(config)
    plan = slot_plan.SlotPlan(case, run_case.HEADER)
    kinds = config["slot_kinds"]

    # Every descriptor passes its commit check, transition included, unless drawn to fail
    for slot, kind in zip(plan.slots, kinds):
        if bool(slot["codes"]) != (kind == "reject"):
            problems.append(f"slot {slot['number']} ({kind}) commit codes {slot['codes']}")
    if slow and not any(slot["case"].cadence == 4 for slot in plan.slots):
        problems.append("no slot at cadence 4")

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
    if "testbench" in config:
        problems += version3_problems(config, plan)
    return problems


def version3_problems(config, plan):
    """Skew, early strobes, the datapath reset and the testbench settings of version 3."""
    problems = []
    lengths = [random_case.slot_cycles({"cadence": slot["case"].cadence,
                                        "fft_size": slot["case"].fft_size,
                                        "cp": slot["case"].cp}) for slot in plan.slots]
    for port, cycles in config["port_skew"].items():
        if not 0 <= int(port) < P.NUM_SLICES or abs(cycles) > P.PORT_SKEW_MAX + 8:
            problems.append(f"port {port} skew {cycles} out of range")
    reset = config.get("dp_reset")
    if reset is not None:
        index, offset = reset
        if index >= len(lengths) - 1:
            problems.append("datapath reset in the last slot")
        elif not random_case.RESET_LEAD <= offset <= lengths[index] - random_case.RESET_MARGIN:
            problems.append(f"datapath reset at {offset} leaves no margin")
        bench = config["testbench"]
        if bench.get("test") != "soft_reset" or bench.get("reset_slot") != index:
            problems.append("datapath reset missing from the testbench settings")
    for index, offset in config["early_strobes"]:
        if not 0 < offset < lengths[index]:
            problems.append(f"early strobe {offset} outside slot index {index}")
        if reset is not None and index == reset[0]:
            problems.append("early strobe in the slot of the datapath reset")
    if not config.get("sinr") or not config.get("export"):
        problems.append("SINR or export not enabled")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="1:41", help="first:last seed, last excluded")
    arguments = parser.parse_args()
    first, last = (int(v) for v in arguments.seeds.split(":"))
    # Version, sizes, budget, calibration, one slot at cadence 4
    settings = [(2, [1024], 5, False, False), (2, [1024, 2048], 7, False, False),
                (2, [1024], 5, True, False), (3, [1024], 5, False, False),
                (3, [1024], 6, False, True), (3, [1024, 4096], 6, False, False)]
    failures = 0
    counts = {"keep": 0, "reuse": 0, "new": 0, "reject": 0, "gaps": 0, "resets": 0, "early": 0,
              "past": 0}
    for version, sizes, budget, calibration, slow in settings:
        label = (f"version {version}, sizes {sizes}, budget {budget}"
                 f"{', calibration' if calibration else ''}{', cadence 4' if slow else ''}")
        for seed in range(first, last):
            try:
                if version == 2:
                    config = random_case.generate_v2(seed, sizes, budget, calibration)
                else:
                    config = random_case.generate_v3(seed, sizes, budget, slow)
            except RuntimeError as error:
                print(f"check_random: seed {seed} {label}: {error}  FAILED", flush=True)
                failures += 1
                continue
            for kind in config["slot_kinds"]:
                counts[kind] += 1
            counts["gaps"] += len(config["port_gaps"])
            counts["resets"] += "dp_reset" in config
            counts["early"] += len(config.get("early_strobes", []))
            counts["past"] += sum(abs(v) > P.PORT_SKEW_MAX
                                  for v in config.get("port_skew", {}).values())
            problems = problems_of(config, sizes, budget, calibration, slow)
            for problem in problems:
                print(f"check_random: seed {seed} {label}: {problem}  FAILED", flush=True)
            failures += bool(problems)
        print(f"check_random: {label}: seeds {first} to {last - 1} checked", flush=True)
    print(f"check_random: slots new {counts['new']}, kept {counts['keep']}, without an occasion "
          f"{counts['reuse']}, refused {counts['reject']}; {counts['gaps']} port gaps, "
          f"{counts['resets']} datapath resets, {counts['early']} early strobes, "
          f"{counts['past']} ports skewed past the window", flush=True)
    print("check_random: PASS" if failures == 0 else f"check_random: FAIL ({failures} cases)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
