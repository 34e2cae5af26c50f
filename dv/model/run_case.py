#!/usr/bin/env python3
"""Generate a case's stimulus, register list, expected beats and accuracy report."""

import argparse
import fcntl
import hashlib
import json
import shutil
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channel  # noqa: E402
import esm_model  # noqa: E402
import esm_options  # noqa: E402
import float_options  # noqa: E402
import float_ref  # noqa: E402
import slot_plan  # noqa: E402
from hdl import P, ROOT  # noqa: E402

HEADER = ROOT / "sw" / "esm_regs.h"
CACHE = ROOT / "build" / "model_cache"
LOG_NAME = "run_case.log"


def write_lines(path, lines):
    Path(path).write_text("".join(line + "\n" for line in lines))


def accuracy(model, reference, truth):
    """Error of the bit-true output against the float reference, per layer, in dB."""
    error = np.zeros(16)
    signal = np.zeros(16)
    error_truth = np.zeros(16)
    signal_truth = np.zeros(16)
    floored_skipped = 0
    for readout in model.readouts:
        key = (readout["slot"], readout["sym"])
        if key not in reference:
            continue
        x_float = reference[key]
        for prb, beats in readout.get("packets", []):
            if any((beat["tuser"] >> P.LTU_FLOORED_BIT) & 1 for beat in beats):
                floored_skipped += 1
                continue
            for sc, beat in enumerate(beats):
                out_re, out_im, exponent = beat["values"]
                k = 12 * prb + sc
                value = (out_re + 1j * out_im) * 2.0 ** exponent
                active = ~np.isnan(x_float[:, k])
                error[active] += np.abs(value[active] - x_float[active, k]) ** 2
                signal[active] += np.abs(x_float[active, k]) ** 2
                if key in truth:
                    error_truth[active] += np.abs(value[active] - truth[key][active, k]) ** 2
                    signal_truth[active] += np.abs(truth[key][active, k]) ** 2
    with np.errstate(divide="ignore", invalid="ignore"):
        per_layer = 10 * np.log10(error / signal)
        per_layer_truth = 10 * np.log10(error_truth / signal_truth)
    overall = 10 * np.log10(error.sum() / signal.sum()) if signal.sum() > 0 else float("nan")
    overall_truth = (10 * np.log10(error_truth.sum() / signal_truth.sum())
                     if signal_truth.sum() > 0 else float("nan"))
    return {"per_layer_db": per_layer, "overall_db": overall, "per_layer_truth_db": per_layer_truth,
            "overall_truth_db": overall_truth, "floored_prbs_skipped": floored_skipped,
            "layers_measured": [l for l in range(16) if signal[l] > 0]}


def write_option_outputs(outdir, options, model):
    """expected_sinr.txt, expected_export.txt and expected_reads.txt of the enabled options."""
    if options.sinr_enabled:
        write_lines(outdir / "expected_sinr.txt",
                    [f"{b['tuser']:010x} {b['tkeep']:08x} {b['tlast']:x} {b['tdata']:064x}"
                     for b in options.sinr_beats])
        print(f"run_case: model predicts {len(options.sinr_beats)} SINR beats", flush=True)
    if options.export.enabled:
        write_lines(outdir / "expected_export.txt",
                    [f"{address:08x} {options.memory[address]:064x}" for address in sorted(options.memory)])
        print(f"run_case: {len(options.exports)} exports, {len(options.memory)} memory beats", flush=True)
    if not (options.cal.enabled or options.export.enabled):
        return
    ctrl_file = outdir / "cal_ctrl.txt"
    if options.ctrl_writes:
        write_lines(ctrl_file, options.ctrl_lines())
        print(f"run_case: {len(options.ctrl_writes)} host writes of CAL_CTRL during the run",
              flush=True)
    elif ctrl_file.exists():
        ctrl_file.unlink()
    reads = options.expected_reads(model.counters)
    write_lines(outdir / "expected_reads.txt",
                [f"{address:05x} {data:08x} {name}" for address, data, name in reads])
    print(f"run_case: {len(reads)} register reads expected after the run", flush=True)


def option_accuracy(outdir, case, stimulus, options, summary):
    """cal_accuracy.txt and sinr_accuracy.txt: the options against their float64 references."""
    if stimulus is None:
        print("run_case: option float references need one descriptor for every slot; not run", flush=True)
        return
    if options.solves:
        runs, float_runs = float_options.cal_errors(case, stimulus, options.solves)
        lines = [f"case {case.name}: calibration corrections, worst phase (degrees) and magnitude (dB)"]
        for index, run in enumerate(runs):
            lines.append(f"run {index}: model-float {run['model_float'][0]:.4f} deg {run['model_float'][1]:.5f} dB"
                         f"  float-true {run['float_truth'][0]:.3f} deg {run['float_truth'][1]:.4f} dB"
                         f"  model-true {run['model_truth'][0]:.3f} deg {run['model_truth'][1]:.4f} dB"
                         f"  flagged antennas {'agree' if run['flagged_same'] else 'DIFFER'}")
        if float_runs != len(runs):
            lines.append(f"the float reference solved {float_runs} runs, the model {len(runs)}")
        write_lines(outdir / "cal_accuracy.txt", lines)
        for line in lines[1:]:
            print("run_case: calibration " + line, flush=True)
        summary["cal_accuracy"] = runs
    if options.sinr_beats:
        errors, worst, floored, not_positive = float_options.sinr_errors(case, stimulus, options.sinr_beats)
        lines = [f"case {case.name}: SINR code minus float64 SINR, dB"]
        for layer, values in errors.items():
            if values:
                lines.append(f"layer {layer:2d}  worst {np.max(np.abs(values)):.4f}  mean {np.mean(values):+.4f}")
        lines.append(f"PRBs with a floored pivot, not compared: {floored}; float SINR not positive: {not_positive}")
        write_lines(outdir / "sinr_accuracy.txt", lines)
        print(f"run_case: SINR worst error {worst[0]:.4f} dB against float64", flush=True)
        summary["sinr_worst_error_db"] = worst[0]


def slot_layout(case, stimulus):
    """Slot layout of the stimulus files, as written to stimulus.json."""
    slot_lines = 4 * case.slot_samples()
    return {
        "case": case.name, "fft_size": case.fft_size, "cadence": case.cadence,
        "slot_start_delay": P.SLOT_START_DELAY,
        "lines_per_port": slot_lines * len(case.slot_numbers),
        "slots": [{"number": number, "first_line": i * slot_lines,
                   "strobe_cycle": case.cadence * i * slot_lines}
                  for i, number in enumerate(case.slot_numbers)],
        "port_skew": {str(k): v for k, v in case.port_skew.items()},
        "clipped_samples": stimulus.clipped,
        "symbol_last_sample_cycle": [
            [case.cadence * (i * slot_lines + 4 * (case.symbol_start(s) + case.symbol_samples(s)))
             - case.cadence for s in range(P.SYM_PER_SLOT)] for i in range(len(case.slot_numbers))],
    }


def slot_cover_points(case):
    """Cover points of the test plan that the descriptor of a played slot reaches."""
    points = {f"size_{case.fft_size}", f"cadence_{case.cadence}"}
    kinds = {"E": "symbol_empty", "D": "symbol_data", "P": "symbol_pilot", "C": "symbol_cal"}
    points |= {kinds[letter] for letter in case.symbol_letters}
    runs = case.symbol_letters.replace("D", " ").replace("E", " ").replace("C", " ").split()
    points |= {f"occasion_{len(run)}" for run in runs if len(run) <= 2}
    if runs:
        points.add(f"comb_{4 if case.comb4 else 2}")
        sets, _ = esm_model.allocation(case.prb_table, case.n_prb)
        for prb in range(case.n_prb):
            for layer in range(16):
                if (case.prb_table[prb] >> layer) & 1:
                    points.add(f"smooth_l{sets[layer, prb] // 4}_r{sets[layer, prb] % 4}")
    for prb in range(case.n_prb):
        mask = case.prb_table[prb] & 0xFFFF
        count = bin(mask).count("1")
        if count in (0, 1, 16):
            points.add({0: "mask_empty", 1: "mask_1_layer", 16: "mask_16_layers"}[count])
        inside = mask & (case.prb_table[prb - 1] if prb > 0 else 0) & (case.prb_table[prb] >> 16)
        if inside & 0xFFFF:
            points.add("alloc_boundary")
    return sorted(points)


def model_inputs(case, stimulus, layout, ports=None):
    """Model inputs from the port files (or the same samples in memory)."""
    if ports is None:
        ports = [stimulus.port_arrays(port) for port in range(P.NUM_SLICES)]
    return esm_model.Inputs(case.descriptor(), case.prb_table, stimulus.pilots[0],
                            stimulus.pilots[1], ports, layout["slots"], case.port_skew)


class Tee:
    """Standard output that is also kept for the cache entry."""

    def __init__(self, stream):
        self.stream = stream
        self.lines = []

    def write(self, text):
        self.lines.append(text)
        return self.stream.write(text)

    def flush(self):
        self.stream.flush()


def cache_key(arguments):
    """Digest of the case, the options and every file that the model reads."""
    digest = hashlib.sha256()
    digest.update(f"{arguments.build} {arguments.no_float}\n".encode())
    digest.update(Path(arguments.case).read_bytes())
    model_dir = Path(__file__).resolve().parent
    sources = sorted(model_dir.glob("*.py")) + sorted((ROOT / "rtl" / "include").glob("*.vh")) + [HEADER]
    for path in sources:
        digest.update(path.name.encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()[:20]


def copy_outputs(source, target):
    for path in source.iterdir():
        if path.name != LOG_NAME:
            shutil.copy2(path, target / path.name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case configuration (JSON)")
    parser.add_argument("outdir", help="output folder")
    parser.add_argument("--no-float", action="store_true", help="skip the float reference")
    parser.add_argument("--build", choices=channel.BUILDS, default="full",
                        help="build whose commit checks and options are predicted")
    parser.add_argument("--no-cache", action="store_true",
                        help="run the model even when build/model_cache holds this case")
    arguments = parser.parse_args()
    outdir = Path(arguments.outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    if arguments.no_cache:
        return run(arguments, outdir)

    # Run each case once and copy its files to every test that plays it. The lock makes a
    # second test of the same case wait for the first instead of running the model again.
    CACHE.mkdir(parents=True, exist_ok=True)
    key = cache_key(arguments)
    entry = CACHE / key
    with open(CACHE / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if (entry / LOG_NAME).exists():
            print(f"run_case: {arguments.case} was modelled before, copying {entry}", flush=True)
            sys.stdout.write((entry / LOG_NAME).read_text())
            copy_outputs(entry, outdir)
            return 0
        staging = CACHE / f"{key}.staging"
        shutil.rmtree(staging, ignore_errors=True)
        staging.mkdir()
        tee = Tee(sys.stdout)
        sys.stdout = tee
        try:
            status = run(arguments, staging)
        finally:
            sys.stdout = tee.stream
        copy_outputs(staging, outdir)
        if status != 0:
            shutil.rmtree(staging, ignore_errors=True)
            return status
        (staging / LOG_NAME).write_text("".join(tee.lines))
        shutil.rmtree(entry, ignore_errors=True)
        staging.rename(entry)
    return 0


def run(arguments, outdir):
    started = time.monotonic()
    case = channel.load_case(arguments.case)
    print(f"run_case: {case.name}, {case.fft_size} points, {case.n_prb} PRBs, "
          f"{len(case.slot_numbers)} slot(s), seed {case.seed}, {arguments.build} build", flush=True)

    if not HEADER.exists():
        sys.exit(f"run_case: {HEADER} is missing")
    plan = None
    if case.slot_descriptors is None:
        # Stimulus
        stimulus = channel.Stimulus(case)
        stimulus.write_ports(outdir)
        layout = slot_layout(case, stimulus)
        print(f"run_case: wrote 16 port files of {layout['lines_per_port']} lines, "
              f"{stimulus.clipped} clipped samples", flush=True)

        # Register programming list, whose commit must pass after reset
        used = 0
        for prb in range(case.n_prb):
            used |= case.layer_mask(prb)
        codes = channel.commit_codes(case, used, None, arguments.build)
        if codes:
            print(f"run_case: ERROR the descriptor fails its commit after reset with codes {codes} "
                  f"in the {arguments.build} build", flush=True)
            return 1
        writes = channel.register_writes(case, stimulus.pilots, HEADER)
        writes[-1:-1] = esm_options.option_writes(case)
        write_lines(outdir / "regs.txt", [f"{address:05x} {data:08x}" for address, data in writes])
        print(f"run_case: wrote {len(writes)} register writes", flush=True)
    else:
        # Stimulus and register list of every slot, each with its own descriptor
        plan = slot_plan.SlotPlan(case, HEADER, arguments.build)
        plan.write_ports(outdir)
        layout = plan.layout()
        print(f"run_case: wrote 16 port files of {layout['lines_per_port']} lines, "
              f"{layout['clipped_samples']} clipped samples", flush=True)
        for slot, entry in zip(plan.slots, layout["slots"]):
            name = "regs.txt" if slot["index"] == 0 else f"regs_slot{slot['index']}.txt"
            if slot["index"] == 0:
                slot["writes"][-1:-1] = esm_options.option_writes(case)
            if slot["writes"]:
                write_lines(outdir / name, [f"{address:05x} {data:08x}" for address, data in slot["writes"]])
            margins = entry["transition_margins"]
            print(f"run_case: slot {slot['index']} ({slot['number']}): "
                  f"{len(slot['writes'])} register writes, requested "
                  f"{entry['requested_fft_size']} points at cadence {entry['requested_cadence']}, "
                  f"commit code {entry['commit_code']} fails {entry['commit_fails']:#x}"
                  f"{f', transition slack {margins[0]} and {margins[1]} cycles' if margins else ''}, "
                  f"plays {entry['fft_size']} points at cadence {entry['cadence']}, "
                  f"{entry['n_prb']} PRBs", flush=True)

    # Bit-true model from the files just written
    ports = [channel.read_port_file(outdir / f"port{port:02d}.hex") for port in range(P.NUM_SLICES)]
    if plan is None:
        inputs = model_inputs(case, stimulus, layout, ports)
    else:
        inputs = plan.model_inputs(layout, ports)
    if case.config.get("dp_reset"):
        inputs.first_after_reset = int(case.config["dp_reset"][0]) + 1
        print(f"run_case: factors cleared by a datapath reset before slot index "
              f"{inputs.first_after_reset}", flush=True)
    fault = case.config.get("tag_fault")
    if fault:
        inputs.tag_faults = [fault]
        print(f"run_case: link tag of slice {fault['slice']} faulted on REs {fault['re']} to "
              f"{fault['re'] + fault['count'] - 1} of symbol {fault['symbol']}", flush=True)
    model_started = time.monotonic()
    model = esm_model.Model(inputs)
    beats = model.run()
    # Every early strobe is ignored and counted
    model.counters["STROBE_ERR"] += len(layout.get("early_strobes", []))
    model_seconds = time.monotonic() - model_started
    write_lines(outdir / "expected_beats.txt",
                [f"{b['tuser']:010x} {b['tkeep']:016x} {b['tlast']:x} {b['tdata']:0128x}" for b in beats])
    options = None
    if arguments.build == "full" and esm_options.case_options(case):
        options = esm_options.OptionModel(case, model, log=lambda text: print("run_case: " + text,
                                                                              flush=True)).run()
        model.counters.update(options.counters)
        write_option_outputs(outdir, options, model)
    # Latency window of every live symbol, and the tag fault for the testbench to place
    write_lines(outdir / "expected_latency.txt",
                [f"{number} {symbol} {latency} {low} {high}"
                 for number, symbol, latency, low, high in model.latency_windows])
    fault_file = outdir / "tag_fault.txt"
    if fault:
        write_lines(fault_file, [f"{fault['slice']} {fault['symbol']} {fault['re']} {fault['count']}"])
    elif fault_file.exists():
        fault_file.unlink()
    addresses = channel.counter_addresses(HEADER)
    counter_lines = []
    for name, value in model.counters.items():
        if isinstance(value, list):
            for index, item in enumerate(value):
                counter_lines.append(f"{addresses[name][index]:05x} {item:08x} {name}_{index}")
        else:
            counter_lines.append(f"{addresses[name]:05x} {value:08x} {name}")
    write_lines(outdir / "expected_counters.txt", counter_lines)
    print(f"run_case: model predicts {len(beats)} beats in {model_seconds:.1f} s, "
          f"{'one stream, order exact' if model.order_exact else 'live and backlog interleave freely'}"
          f", predicted interleaving {'the same' if model.order_same else 'different'} at both "
          f"LDL^H ready times",
          flush=True)

    # Float reference and accuracy
    summary = dict(layout)
    summary.update({"beats": len(beats), "model_seconds": round(model_seconds, 2),
                    "order_exact": model.order_exact,
                    "order_same_at_both_ready_times": model.order_same,
                    "counters": {k: v for k, v in model.counters.items()}})
    if options is not None:
        summary["options"] = options.summary()
    if not arguments.no_float:
        if plan is None:
            reference, _ = float_ref.reference(case, stimulus.pilots, stimulus.re, stimulus.im,
                                               stimulus.valid)
            truth = stimulus.true_symbols()
        else:
            reference, truth = plan.reference(float_ref)
        np.savez_compressed(outdir / "float_ref.npz",
                            **{f"slot{k[0]}_sym{k[1]}": v for k, v in reference.items()})
        np.savez_compressed(outdir / "truth.npz",
                            **{f"slot{k[0]}_sym{k[1]}": v for k, v in truth.items()})
        result = accuracy(model, reference, truth)
        lines = [f"case {case.name}: error of the bit-true model against the float64 reference",
                 f"overall {result['overall_db']:.2f} dB below signal"
                 if np.isfinite(result["overall_db"]) else "overall: no data REs measured"]
        for layer in result["layers_measured"]:
            lines.append(f"layer {layer:2d}  model-float {result['per_layer_db'][layer]:8.2f} dB"
                         f"  model-transmitted {result['per_layer_truth_db'][layer]:8.2f} dB")
        lines.append(f"overall model-transmitted {result['overall_truth_db']:.2f} dB")
        lines.append(f"PRBs with a floored pivot, not measured: {result['floored_prbs_skipped']}")
        write_lines(outdir / "accuracy.txt", lines)
        for line in lines[:2]:
            print("run_case: " + line, flush=True)
        summary["accuracy_db"] = result["overall_db"]
        summary["accuracy_per_layer_db"] = [float(result["per_layer_db"][l]) for l in result["layers_measured"]]
        summary["accuracy_truth_db"] = result["overall_truth_db"]
        summary["floored_prbs_skipped"] = result["floored_prbs_skipped"]
        if options is not None:
            option_accuracy(outdir, case, stimulus if plan is None else None, options, summary)
    (outdir / "stimulus.json").write_text(json.dumps(layout, indent=1) + "\n")

    # Cover points of every played slot, counted by the testbench when the slot is played
    played = [slot["case"] for slot in plan.slots] if plan else [case] * len(case.slot_numbers)
    write_lines(outdir / "cover_slots.txt",
                [f"{index} {point}" for index, slot_case in enumerate(played)
                 for point in slot_cover_points(slot_case)])
    summary["seconds"] = round(time.monotonic() - started, 2)
    (outdir / "summary.json").write_text(json.dumps(summary, indent=1, default=float) + "\n")
    print(f"run_case: done in {summary['seconds']:.1f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
