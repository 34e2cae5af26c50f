"""Cases whose slots have their own descriptors."""

import numpy as np

import channel
import esm_model
from hdl import P


class SlotPlan:
    """Descriptor, stimulus, register list and commit outcome of every slot of a case."""

    def __init__(self, case, header, build="full"):
        self.case = case
        self.header = header
        self.build = build
        regs = channel.RegisterMap(header)
        prb_base = regs["PRB_SHADOW_BASE"]
        self.slots = []

        # Bank contents seen by the commit check: written PRB entries per bank
        written = {0: {}, 1: {}}
        active_bank = 0
        active_case = None
        active_pilots = None
        for index, entry in enumerate(case.slot_descriptors):
            slot = {"index": index, "number": case.slot_numbers[index], "writes": [],
                    "requested": None, "codes": [], "margins": None}
            if entry is not None:
                requested = channel.Case(case.slot_config(index, entry))
                slot["requested"] = requested
                # Samples are made only for an accepted descriptor, which may be illegal
                pilots = channel.pilot_pages(np.random.default_rng(requested.seed))
                shadow = 1 - active_bank
                writes = channel.register_writes(requested, pilots, header)
                commit = writes.pop()

                # Zero the entries that the shadow bank used beyond the new carrier
                for prb, mask in sorted(written[shadow].items()):
                    if prb >= requested.n_prb and mask:
                        writes.append((prb_base + 4 * prb, 0))
                for address, data in writes:
                    if prb_base <= address < prb_base + 4 * P.MAX_PRB:
                        written[shadow][(address - prb_base) // 4] = data & 0xFFFF
                writes.append(commit)
                used = 0
                for mask in written[shadow].values():
                    used |= mask
                slot["writes"] = writes
                slot["codes"] = channel.commit_codes(requested, used, active_case, build)
                if active_case is not None:
                    slot["margins"] = channel.transition_margins(requested, active_case)
                if index == 0 and slot["codes"]:
                    raise ValueError(f"the first slot's descriptor fails the commit with codes "
                                     f"{slot['codes']}")
                if not slot["codes"]:
                    stimulus = channel.Stimulus(requested)
                    active_bank = shadow
                    active_case = requested
                    active_pilots = stimulus.pilots
                    slot["case"] = requested
                    slot["stimulus"] = stimulus

            # A slot without an accepted commit plays the active descriptor with fresh data
            if "case" not in slot:
                config = case.slot_config(index, None, seed=case.seed + 7919 * index)
                config.update({k: v for k, v in active_case.config.items()
                               if k not in ("slots", "name", "seed")})
                slot["case"] = channel.Case(config)
                slot["stimulus"] = channel.Stimulus(slot["case"], pilots=active_pilots)
            slot["bank"] = active_bank
            self.slots.append(slot)

    def commit_status(self, slot):
        """COMMIT_STATUS code and COMMIT_FAILS bits expected after the slot's commit."""
        codes = slot["codes"]
        return (min(codes) if codes else 0), sum(1 << code for code in codes)

    def layout(self):
        """stimulus.json of the case: slots with their own size, cadence and commit."""
        first = self.slots[0]["case"]
        entries = []
        last_sample = []
        line = 0
        cycle = 0
        for slot in self.slots:
            case = slot["case"]
            c = case.cadence
            lines = 4 * case.slot_samples()
            code, fails = self.commit_status(slot)
            requested = slot["requested"]
            entries.append({
                "number": slot["number"], "first_line": line, "strobe_cycle": cycle,
                "fft_size": case.fft_size, "cadence": c, "n_prb": case.n_prb,
                "regs": int(bool(slot["writes"])) if slot["index"] > 0 else 0,
                "commit_code": code, "commit_fails": fails,
                "requested_fft_size": requested.fft_size if requested else case.fft_size,
                "requested_cadence": requested.cadence if requested else c,
                "transition_margins": list(slot["margins"]) if slot["margins"] else None})
            last_sample.append([cycle + c * (4 * (case.symbol_start(s) + case.symbol_samples(s))) - c
                                for s in range(P.SYM_PER_SLOT)])
            line += lines
            cycle += c * lines
        # Early strobes as cycles after the first strobe
        early = sorted(entries[int(index)]["strobe_cycle"] + int(offset)
                       for index, offset in self.case.config.get("early_strobes", []))
        return {
            "early_strobes": early,
            "case": self.case.name, "fft_size": first.fft_size, "cadence": first.cadence,
            "slot_start_delay": P.SLOT_START_DELAY, "lines_per_port": line, "slots": entries,
            "port_skew": {str(k): v for k, v in self.case.port_skew.items()},
            "clipped_samples": sum(slot["stimulus"].clipped for slot in self.slots),
            "symbol_last_sample_cycle": last_sample,
        }

    def write_ports(self, outdir):
        for port in range(P.NUM_SLICES):
            lines = np.concatenate([slot["stimulus"].port_lines(port) for slot in self.slots])
            (outdir / f"port{port:02d}.hex").write_text("\n".join(lines.tolist()) + "\n")

    def model_inputs(self, layout, ports):
        first = self.slots[0]
        descs = [{"desc": slot["case"].descriptor(), "prb_table": slot["case"].prb_table,
                  "pilot_re": slot["stimulus"].pilots[0], "pilot_im": slot["stimulus"].pilots[1]}
                 for slot in self.slots]
        return esm_model.Inputs(descs[0]["desc"], first["case"].prb_table, descs[0]["pilot_re"],
                                descs[0]["pilot_im"], ports, layout["slots"], self.case.port_skew,
                                slot_descs=descs)

    def reference(self, float_ref):
        """Float layer estimates and transmitted symbols keyed by (slot index, symbol)."""
        reference, truth = {}, {}
        for slot in self.slots:
            stimulus = slot["stimulus"]
            result, _ = float_ref.reference(slot["case"], stimulus.pilots, stimulus.re, stimulus.im,
                                            stimulus.valid)
            for (_, s), value in result.items():
                reference[(slot["index"], s)] = value
            for (_, s), value in stimulus.true_symbols().items():
                truth[(slot["index"], s)] = value
        return reference, truth
