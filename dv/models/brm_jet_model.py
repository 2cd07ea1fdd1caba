#!/usr/bin/env python3
"""Double-precision seeded-cone jet model, compared with the jet lane dump."""

import argparse
import math
import sys

import numpy as np

# Lane sizes
N_CAND = 288
REGION_SIZE = 16
N_REGIONS = N_CAND // REGION_SIZE
N_JETS = 16

# Candidate and jet word fields
CAND_PT_MAX = (1 << 20) - 1
SEED_MAX = (1 << 20) - 1
CONE_MAX = (1 << 16) - 1
ETA_MIN, ETA_MAX = -1024, 1023
PHI_PERIOD = 1440
PHI_HALF = 720
DIST_MAX = 255
PT_SHIFT = 64
JET_PT_MAX = 65535
ERROR_FLAG = 1

# Agreement target
JET_PT_MIN = 80
AXIS_TOLERANCE = 1.0
AXIS_TARGET = 0.99

# Listed per kind of miss, the rest only counted
MAX_LISTED = 20


class DumpError(Exception):
    pass


# Reading the dump


def signed_field(word, low, width):
    value = (word >> low) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def in_range(value, low, high, what):
    if not low <= value <= high:
        raise ValueError(f"{what} {value} outside {low} to {high}")
    return value


def read_dump(path):
    try:
        source = open(path)
    except OSError as err:
        raise DumpError(f"cannot read {path}: {err.strerror}")

    events = []
    event = None
    with source:
        for number, line in enumerate(source, 1):
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            try:
                if tag == "event" and len(fields) == 5:
                    if event is not None:
                        raise ValueError("event without an end")
                    event = {
                        "line": number,
                        "id": in_range(int(fields[1], 16), 0, (1 << 32) - 1, "id"),
                        "flags": in_range(int(fields[2], 16), 0, (1 << 10) - 1, "flags"),
                        "jet_seed": in_range(int(fields[3]), 0, SEED_MAX, "JET_SEED"),
                        "jet_cone": in_range(int(fields[4]), 0, CONE_MAX, "JET_CONE"),
                        "cands": {},
                        "words": {},
                    }
                elif tag == "cand" and len(fields) == 5 and event is not None:
                    c = in_range(int(fields[1]), 0, N_CAND - 1, "candidate")
                    if c in event["cands"]:
                        raise ValueError(f"candidate {c} listed twice")
                    event["cands"][c] = (
                        in_range(int(fields[2]), 1, CAND_PT_MAX, "pt"),
                        in_range(int(fields[3]), ETA_MIN, ETA_MAX, "eta"),
                        in_range(int(fields[4]), ETA_MIN, ETA_MAX, "phi"),
                    )
                elif tag == "jet" and len(fields) == 3 and event is not None:
                    k = in_range(int(fields[1]), 0, N_JETS - 1, "jet")
                    if k in event["words"]:
                        raise ValueError(f"jet {k} listed twice")
                    event["words"][k] = in_range(int(fields[2], 16), 0, (1 << 64) - 1, "word")
                elif tag == "end" and len(fields) == 1 and event is not None:
                    if len(event["words"]) != N_JETS:
                        raise ValueError(f"{len(event['words'])} jet words, expected {N_JETS}")
                    events.append(event)
                    event = None
                else:
                    raise ValueError("unknown or misplaced record")
            except ValueError as err:
                raise DumpError(f"{path}:{number}: {err}: {line.strip()}")

    if event is not None:
        raise DumpError(f"{path}:{event['line']}: event {event['id']:08x} has no end")
    if not events:
        raise DumpError(f"{path} holds no event")
    return events


# Jet finder


def wrap_distance(dphi):
    return np.where(dphi < -PHI_HALF, dphi + PHI_PERIOD, np.where(dphi >= PHI_HALF, dphi - PHI_PERIOD, dphi))


def wrap_phi(phi):
    return phi - PHI_PERIOD * math.floor((phi + PHI_HALF) / PHI_PERIOD)


def pick_seed(pt, free, jet_seed):
    """Index of the seed candidate, or -1 when no region head reaches JET_SEED."""
    free_rows = free.reshape(N_REGIONS, REGION_SIZE)
    first = np.argmax(free_rows, axis=1)
    heads = np.arange(N_REGIONS) * REGION_SIZE + first
    head_pt = np.where(free_rows.any(axis=1), pt[heads], -1)

    # argmax takes the first of equal values, which is the lower region
    region = int(np.argmax(head_pt))
    if head_pt[region] < 0 or head_pt[region] < jet_seed:
        return -1
    return int(heads[region])


def find_jets(event):
    if event["flags"] & ERROR_FLAG:
        return []

    pt = np.zeros(N_CAND, dtype=np.int64)
    eta = np.zeros(N_CAND, dtype=np.int64)
    phi = np.zeros(N_CAND, dtype=np.int64)
    for c, (cand_pt, cand_eta, cand_phi) in event["cands"].items():
        pt[c], eta[c], phi[c] = cand_pt, cand_eta, cand_phi
    free = pt > 0

    jets = []
    for _ in range(N_JETS):
        seed = pick_seed(pt, free, event["jet_seed"])
        if seed < 0:
            break

        # Integer cone test
        deta = eta - eta[seed]
        dphi = wrap_distance(phi - phi[seed])
        near = (np.abs(deta) <= DIST_MAX) & (np.abs(dphi) <= DIST_MAX)
        inside = free & near & (deta * deta + dphi * dphi <= event["jet_cone"])
        free &= ~inside

        # Exact weighted mean
        weight = pt[inside].astype(np.float64)
        total = weight.sum()
        jets.append(
            {
                "seed": seed,
                "count": int(inside.sum()),
                "pt": total / PT_SHIFT,
                "eta": eta[seed] + float(np.dot(weight, deta[inside])) / total,
                "phi": wrap_phi(phi[seed] + float(np.dot(weight, dphi[inside])) / total),
            }
        )
    return jets


# Comparison with the lane


def unpack(word):
    return {
        "pt": word & 0xFFFF,
        "eta": signed_field(word, 16, 11),
        "phi": signed_field(word, 27, 11),
        "count": (word >> 38) & 0x1FF,
        "sat": (word >> 47) & 1,
        "reserved": word >> 48,
    }


def saturation(jet, lane_sat):
    """Expected saturated bit, or the lane's own bit where the eta clamp can go either way."""
    if jet["pt"] >= JET_PT_MAX + 1:
        return 1

    # The fixed-point axis is within one unit of the real one, so only an eta
    # this close to the field limits may or may not be clamped
    if ETA_MIN + 1 <= jet["eta"] <= ETA_MAX - 1:
        return 0
    if ETA_MIN - 1 <= jet["eta"] <= ETA_MAX + 1:
        return lane_sat
    return 1


class Tally:
    def __init__(self):
        self.events = 0
        self.flagged = 0
        self.jets = 0
        self.high = 0
        self.saturated = 0
        self.within = 0
        self.count_misses = 0
        self.pt_misses = 0
        self.sat_misses = 0
        self.missing = 0
        self.extra = 0
        self.reserved = 0
        self.max_eta = 0.0
        self.max_phi = 0.0
        self.match_lines = []
        self.axis_lines = []

    def mismatch(self, text):
        self.match_lines.append(text)


def compare_event(event, jets, tally):
    tally.events += 1
    tally.flagged += bool(event["flags"] & ERROR_FLAG)
    tally.jets += len(jets)
    label = f"event {event['id']:08x}"

    for k in range(N_JETS):
        word = event["words"][k]
        hw = unpack(word)
        if hw["reserved"]:
            tally.reserved += 1
            tally.mismatch(f"  {label} jet {k}: word {word:016x} has bits 63:48 set")

        # Null jets past the last model jet
        if k >= len(jets):
            if word:
                tally.extra += 1
                tally.mismatch(f"  {label} jet {k}: model has no jet, lane sent {word:016x}")
            continue

        jet = jets[k]
        expected_pt = min(math.floor(jet["pt"]), JET_PT_MAX)
        model_text = (
            f"model count {jet['count']} pt {expected_pt} eta {jet['eta']:.2f} phi {jet['phi']:.2f}"
        )
        if not word:
            tally.missing += 1
            tally.mismatch(f"  {label} jet {k}: lane sent a null jet, {model_text}")
        else:
            lane_text = (
                f"lane {word:016x} (count {hw['count']} pt {hw['pt']} eta {hw['eta']} "
                f"phi {hw['phi']} sat {hw['sat']})"
            )
            if hw["count"] != jet["count"]:
                tally.count_misses += 1
                tally.mismatch(f"  {label} jet {k}: {model_text}, {lane_text}")
            elif hw["pt"] != expected_pt:
                tally.pt_misses += 1
                tally.mismatch(f"  {label} jet {k}: {model_text}, {lane_text}")
            elif hw["sat"] != saturation(jet, hw["sat"]):
                tally.sat_misses += 1
                tally.mismatch(f"  {label} jet {k}: saturated bit, {model_text}, {lane_text}")

        # Axis agreement above 20 GeV
        if expected_pt < JET_PT_MIN:
            continue
        if hw["sat"]:
            tally.saturated += 1
            continue
        tally.high += 1
        if not word:
            continue
        eta_error = abs(hw["eta"] - jet["eta"])
        phi_error = abs(wrap_phi(hw["phi"] - jet["phi"]))
        tally.max_eta = max(tally.max_eta, eta_error)
        tally.max_phi = max(tally.max_phi, phi_error)
        if eta_error <= AXIS_TOLERANCE and phi_error <= AXIS_TOLERANCE:
            tally.within += 1
        else:
            tally.axis_lines.append(
                f"  {label} jet {k} pt {expected_pt}: model eta {jet['eta']:.3f} phi {jet['phi']:.3f}, "
                f"lane eta {hw['eta']} phi {hw['phi']}"
            )


def print_lines(title, lines):
    if not lines:
        return
    print(title)
    print("\n".join(lines[:MAX_LISTED]))
    if len(lines) > MAX_LISTED:
        print(f"  ... and {len(lines) - MAX_LISTED} more")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="jet dump written by the jet lane testbench")
    args = parser.parse_args()

    try:
        events = read_dump(args.dump)
    except DumpError as err:
        print(f"TEST FAILED jet accuracy: {err}")
        return 1

    tally = Tally()
    for event in events:
        compare_event(event, find_jets(event), tally)

    print_lines("jets that differ from the model:", tally.match_lines)
    print_lines("jet axes more than one unit from the model:", tally.axis_lines)

    fraction = tally.within / tally.high if tally.high else 0.0
    rows = [
        ("events", f"{tally.events}"),
        ("flagged events", f"{tally.flagged}"),
        ("jets found by the model", f"{tally.jets}"),
        ("jets above 20 GeV, not saturated", f"{tally.high}"),
        ("saturated jets above 20 GeV", f"{tally.saturated}"),
        ("constituent count mismatches", f"{tally.count_misses}"),
        ("pT mismatches", f"{tally.pt_misses}"),
        ("saturated bit mismatches", f"{tally.sat_misses}"),
        ("jets the lane left null", f"{tally.missing}"),
        ("jets the model does not find", f"{tally.extra}"),
        ("words with bits 63:48 set", f"{tally.reserved}"),
        ("axis within one unit", f"{100 * fraction:.2f} % (target {100 * AXIS_TARGET:.0f} %)"),
        ("max axis error, eta and phi", f"{tally.max_eta:.3f} {tally.max_phi:.3f}"),
    ]
    width = max(len(name) for name, _ in rows)
    print("jet accuracy results")
    for name, value in rows:
        print(f"  {name:<{width}}  {value}")

    problems = []
    mismatches = (
        tally.count_misses + tally.pt_misses + tally.sat_misses + tally.missing + tally.extra + tally.reserved
    )
    if mismatches:
        problems.append(f"{mismatches} jet words differ from the model in count, pT, saturation or presence")
    if not tally.high:
        problems.append("no unsaturated jet above 20 GeV to measure the axis on")
    elif fraction < AXIS_TARGET:
        problems.append(f"axis within one unit for {100 * fraction:.2f} % of jets above 20 GeV")

    summary = (
        f"{tally.events} events, {tally.jets} jets, axis within one unit for "
        f"{100 * fraction:.2f} % of {tally.high} jets above 20 GeV (target {100 * AXIS_TARGET:.0f} %)"
    )
    if problems:
        print(f"TEST FAILED jet accuracy: {'; '.join(problems)}")
        return 1
    print(f"TEST PASSED jet accuracy: {summary}, count and pT equal on every jet")
    return 0


if __name__ == "__main__":
    sys.exit(main())
