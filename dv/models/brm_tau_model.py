#!/usr/bin/env python3
"""Double-precision tau model with cones in radians, compared with the tau dump of the object lane."""

import argparse
import math
import sys

import numpy as np

# Lane sizes
N_CAND = 288
REGION_SIZE = 16
N_REGIONS = N_CAND // REGION_SIZE
N_TAUS = 8

# Candidate fields and configuration ranges
CAND_PT_MAX = (1 << 20) - 1
ETA_MIN, ETA_MAX = -1024, 1023
PHI_MIN, PHI_MAX = -720, 719
SEED_MAX = (1 << 20) - 1
CONE_MAX = (1 << 16) - 1
STRIP_MAX = (1 << 8) - 1
ISO_REL_MAX = (1 << 8) - 1
ERROR_FLAG = 1

# Units: pT LSB 1/256 GeV, tau pT and isolation LSB 0.25 GeV, angles pi/720
PT_LSB = 1.0 / 256
TAU_PT_LSB = 0.25
ANGLE_LSB = math.pi / 720
TWO_PI = 2 * math.pi
ISO_REL_ONE = 256
TAU_PT_MAX = 65535
PRONGS_MAX = 15

# Candidate types
CHARGED_HADRON = 1
ELECTRON = 2
MUON = 3
PHOTON = 5

# Agreement targets
TAU_PT_MIN = 20.0
PT_TOLERANCE = 0.01
TARGET = 0.99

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
                if tag == "event" and len(fields) == 9:
                    if event is not None:
                        raise ValueError("event without an end")
                    event = {
                        "line": number,
                        "id": in_range(int(fields[1], 16), 0, (1 << 32) - 1, "id"),
                        "flags": in_range(int(fields[2], 16), 0, (1 << 10) - 1, "flags"),
                        "seed": in_range(int(fields[3]), 0, SEED_MAX, "TAU_SEED"),
                        "signal": in_range(int(fields[4]), 0, CONE_MAX, "TAU_SIGNAL"),
                        "iso": in_range(int(fields[5]), 0, CONE_MAX, "TAU_ISO"),
                        "strip_eta": in_range(int(fields[6]), 0, STRIP_MAX, "TAU_STRIP_ETA"),
                        "strip_phi": in_range(int(fields[7]), 0, STRIP_MAX, "TAU_STRIP_PHI"),
                        "iso_rel": in_range(int(fields[8]), 0, ISO_REL_MAX, "TAU_ISO_REL"),
                        "cands": {},
                        "words": {},
                    }
                elif tag == "cand" and len(fields) == 7 and event is not None:
                    c = in_range(int(fields[1]), 0, N_CAND - 1, "candidate")
                    if c in event["cands"]:
                        raise ValueError(f"candidate {c} listed twice")
                    event["cands"][c] = (
                        in_range(int(fields[2]), 1, CAND_PT_MAX, "pt"),
                        in_range(int(fields[3]), ETA_MIN, ETA_MAX, "eta"),
                        in_range(int(fields[4]), PHI_MIN, PHI_MAX, "phi"),
                        in_range(int(fields[5]), 1, 5, "type"),
                        in_range(int(fields[6]), 0, 1, "charge bit"),
                    )
                elif tag == "tau" and len(fields) == 3 and event is not None:
                    k = in_range(int(fields[1]), 0, N_TAUS - 1, "tau")
                    if k in event["words"]:
                        raise ValueError(f"tau {k} listed twice")
                    if len(fields[2]) != 16:
                        raise ValueError("tau word is not 16 hex digits")
                    event["words"][k] = int(fields[2], 16)
                elif tag == "end" and len(fields) == 1 and event is not None:
                    if len(event["words"]) != N_TAUS:
                        raise ValueError(f"{len(event['words'])} tau words, expected {N_TAUS}")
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


# Tau builder in radians


def decay_mode(prongs, strips):
    if prongs == 1:
        return 2 if strips else 1
    if prongs == 2:
        return 3
    if prongs == 3:
        return 5 if strips else 4
    return 0


def pick_seed(pt, free_charged, tau_seed):
    """Index of the seed candidate, or -1 when no region head reaches TAU_SEED."""
    rows = free_charged.reshape(N_REGIONS, REGION_SIZE)
    heads = np.arange(N_REGIONS) * REGION_SIZE + np.argmax(rows, axis=1)
    head_pt = np.where(rows.any(axis=1), pt[heads], -1)

    # argmax takes the first of equal values, which is the lower region
    region = int(np.argmax(head_pt))
    if head_pt[region] < 0 or head_pt[region] < tau_seed:
        return -1
    return int(heads[region])


def build_taus(event):
    if event["flags"] & ERROR_FLAG:
        return []

    pt = np.zeros(N_CAND, dtype=np.int64)
    position = np.zeros((N_CAND, 2), dtype=np.int64)
    kind = np.zeros(N_CAND, dtype=np.int64)
    charge = np.zeros(N_CAND, dtype=np.int64)
    for c, (cand_pt, cand_eta, cand_phi, cand_type, charge_bit) in event["cands"].items():
        pt[c] = cand_pt
        position[c] = cand_eta, cand_phi
        kind[c] = cand_type
        charge[c] = -1 if charge_bit else 1

    charged = (kind == CHARGED_HADRON) | (kind == ELECTRON)
    photon = kind == PHOTON
    isolating = charged | (kind == MUON)
    free = pt > 0
    gev = pt * PT_LSB

    signal_radius = math.sqrt(event["signal"]) * ANGLE_LSB
    iso_radius = math.sqrt(event["iso"]) * ANGLE_LSB
    strip_eta = event["strip_eta"] * ANGLE_LSB
    strip_phi = event["strip_phi"] * ANGLE_LSB

    taus = []
    for _ in range(N_TAUS):
        seed = pick_seed(pt, free & charged, event["seed"])
        if seed < 0:
            break

        # Distances to the seed in radians, phi wrapped into -pi to pi. We
        # scale the difference of the two positions rather than subtract two
        # scaled positions, so a candidate exactly on a strip edge is rounded
        # once and stays inside.
        deta = (position[:, 0] - position[seed, 0]) * ANGLE_LSB
        dphi = np.remainder((position[:, 1] - position[seed, 1]) * ANGLE_LSB + math.pi, TWO_PI) - math.pi
        distance = np.hypot(deta, dphi)

        prongs = free & charged & (distance <= signal_radius)
        strips = free & photon & (np.abs(deta) <= strip_eta) & (np.abs(dphi) <= strip_phi)
        members = prongs | strips
        free &= ~members
        isolation = isolating & ~members & (distance <= iso_radius)

        total = float(gev[members].sum())
        iso_sum = float(gev[isolation].sum())
        n = int(prongs.sum())
        taus.append(
            {
                "seed": seed,
                "eta": int(position[seed, 0]),
                "phi": int(position[seed, 1]),
                "pt": total,
                "iso": iso_sum,
                "prongs": n,
                "strips": int(strips.sum()),
                "mode": decay_mode(n, int(strips.sum())),
                "charge": int(charge[prongs].sum()),
                "isolated": iso_sum <= event["iso_rel"] / ISO_REL_ONE * total,
            }
        )
    return taus


# Comparison with the lane


def unpack(word):
    return {
        "pt": word & 0xFFFF,
        "eta": signed_field(word, 16, 11),
        "phi": signed_field(word, 27, 11),
        "mode": (word >> 38) & 0x7,
        "prongs": (word >> 41) & 0xF,
        "charge": signed_field(word, 45, 4),
        "iso": (word >> 49) & 0x1FFF,
        "isolated": (word >> 62) & 1,
        "sat": (word >> 63) & 1,
    }


def lane_pt(hw, step):
    return (hw["pt"] + step) * TAU_PT_LSB


def pt_within(tau, hw, step=0.5):
    """The lane's pT within the tolerance of the model's, a saturated field against its limit."""
    if hw["sat"]:
        return hw["pt"] == TAU_PT_MAX and tau["pt"] >= TAU_PT_MAX * TAU_PT_LSB
    return abs(lane_pt(hw, step) - tau["pt"]) <= PT_TOLERANCE * tau["pt"]


class Tally:
    def __init__(self):
        self.events = 0
        self.flagged = 0
        self.taus = 0
        self.lane_taus = 0
        self.high = 0
        self.unmatched = 0
        self.lane_only = 0
        self.mode_equal = 0
        self.pt_equal = 0
        self.pt_equal_floor = 0
        self.iso_equal = 0
        self.charge_misses = 0
        self.flagged_taus = 0
        self.max_pt_error = 0.0
        self.lines = {"seed": [], "mode": [], "pt": [], "iso": []}


def describe(tau):
    return (
        f"model seed {tau['seed']} eta {tau['eta']} phi {tau['phi']} pt {tau['pt']:.3f} GeV "
        f"mode {tau['mode']} prongs {tau['prongs']} strips {tau['strips']} charge {tau['charge']} "
        f"iso {tau['iso']:.3f} GeV isolated {int(tau['isolated'])}"
    )


def describe_word(word):
    hw = unpack(word)
    return (
        f"lane {word:016x} (eta {hw['eta']} phi {hw['phi']} pt {hw['pt'] * TAU_PT_LSB:.2f} GeV "
        f"mode {hw['mode']} prongs {hw['prongs']} charge {hw['charge']} iso {hw['iso'] * TAU_PT_LSB:.2f} GeV "
        f"isolated {hw['isolated']} sat {hw['sat']})"
    )


def compare_event(event, taus, tally):
    tally.events += 1
    label = f"event {event['id']:08x}"
    words = [event["words"][k] for k in range(N_TAUS)]
    hws = [unpack(word) for word in words]
    tally.taus += len(taus)
    tally.lane_taus += sum(1 for word in words if word)
    if event["flags"] & ERROR_FLAG:
        tally.flagged += 1
        tally.flagged_taus += sum(1 for word in words if word)

    # Model taus are matched by seed position, at the same index first
    used = set()
    for k, tau in enumerate(taus):
        match = None
        order = [k] + [j for j in range(N_TAUS) if j != k]
        for j in order:
            if j not in used and words[j] and hws[j]["eta"] == tau["eta"] and hws[j]["phi"] == tau["phi"]:
                match = j
                break
        if match is not None:
            used.add(match)
        if tau["pt"] <= TAU_PT_MIN:
            continue

        tally.high += 1
        if match is None:
            tally.unmatched += 1
            tally.lines["seed"].append(f"  {label} tau {k}: lane has no tau at this seed, {describe(tau)}")
            continue

        hw = hws[match]
        lane_text = describe_word(words[match])
        if hw["mode"] == tau["mode"] and hw["prongs"] == min(tau["prongs"], PRONGS_MAX):
            tally.mode_equal += 1
        else:
            tally.lines["mode"].append(f"  {label} tau {k}: {describe(tau)}, {lane_text}")
        if pt_within(tau, hw):
            tally.pt_equal += 1
        else:
            tally.lines["pt"].append(f"  {label} tau {k}: {describe(tau)}, {lane_text}")
        tally.pt_equal_floor += pt_within(tau, hw, 0.0)
        if not hw["sat"]:
            tally.max_pt_error = max(tally.max_pt_error, abs(lane_pt(hw, 0.5) - tau["pt"]) / tau["pt"])
        if hw["isolated"] == int(tau["isolated"]):
            tally.iso_equal += 1
        else:
            tally.lines["iso"].append(f"  {label} tau {k}: {describe(tau)}, {lane_text}")
        if hw["charge"] != max(-8, min(7, tau["charge"])):
            tally.charge_misses += 1

    # Lane taus above 20 GeV that no model tau explains count against every figure
    for j in range(N_TAUS):
        if j in used or not words[j] or hws[j]["pt"] * TAU_PT_LSB <= TAU_PT_MIN:
            continue
        tally.lane_only += 1
        tally.lines["seed"].append(f"  {label} tau {j}: model has no tau at this seed, {describe_word(words[j])}")


def print_lines(title, lines):
    if not lines:
        return
    print(title)
    print("\n".join(lines[:MAX_LISTED]))
    if len(lines) > MAX_LISTED:
        print(f"  ... and {len(lines) - MAX_LISTED} more")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="tau dump written by the object lane testbench")
    args = parser.parse_args()

    try:
        events = read_dump(args.dump)
    except DumpError as err:
        print(f"TEST FAILED tau accuracy: {err}")
        return 1

    tally = Tally()
    for event in events:
        compare_event(event, build_taus(event), tally)

    print_lines("taus without a partner at the same seed:", tally.lines["seed"])
    print_lines("decay mode or prong count differs:", tally.lines["mode"])
    print_lines("pT differs by more than 1 %:", tally.lines["pt"])
    print_lines("isolation decision differs:", tally.lines["iso"])

    total = tally.high + tally.lane_only
    figures = [
        ("decay mode and prong count equal", tally.mode_equal),
        ("pT within 1 %", tally.pt_equal),
        ("isolation decision equal", tally.iso_equal),
    ]
    fractions = [(name, count / total if total else 0.0) for name, count in figures]

    configs = sorted({(e["seed"], e["signal"], e["iso"], e["strip_eta"], e["strip_phi"], e["iso_rel"]) for e in events})
    rows = [
        ("events", f"{tally.events}"),
        ("flagged events", f"{tally.flagged}"),
        ("taus found by the model", f"{tally.taus}"),
        ("taus sent by the lane", f"{tally.lane_taus}"),
        ("model taus above 20 GeV", f"{tally.high}"),
        ("of them without a lane tau at the seed", f"{tally.unmatched}"),
        ("lane taus above 20 GeV the model lacks", f"{tally.lane_only}"),
        ("taus in flagged events", f"{tally.flagged_taus}"),
        ("charge sum differs", f"{tally.charge_misses}"),
        ("largest pT error", f"{100 * tally.max_pt_error:.3f} %"),
        ("pT within 1 %, word at the foot of its step", f"{100 * tally.pt_equal_floor / total if total else 0.0:.2f} %"),
    ]
    rows += [(name, f"{100 * fraction:.2f} % (target {100 * TARGET:.0f} %)") for name, fraction in fractions]
    width = max(len(name) for name, _ in rows)
    print("tau accuracy results")
    for seed, signal, iso, strip_eta, strip_phi, iso_rel in configs:
        print(
            f"  TAU_SEED {seed} TAU_SIGNAL {signal} TAU_ISO {iso} TAU_STRIP_ETA {strip_eta} "
            f"TAU_STRIP_PHI {strip_phi} TAU_ISO_REL {iso_rel}"
        )
    for name, value in rows:
        print(f"  {name:<{width}}  {value}")

    problems = []
    if not total:
        problems.append("no tau above 20 GeV to measure on")
    for name, fraction in fractions:
        if total and fraction < TARGET:
            problems.append(f"{name} for {100 * fraction:.2f} % of taus above 20 GeV")
    if tally.flagged_taus:
        problems.append(f"{tally.flagged_taus} taus in flagged events")
    if tally.charge_misses:
        problems.append(f"charge sum differs on {tally.charge_misses} taus")

    summary = ", ".join(f"{name} {100 * fraction:.2f} %" for name, fraction in fractions)
    if problems:
        print(f"TEST FAILED tau accuracy: {'; '.join(problems)}")
        return 1
    print(f"TEST PASSED tau accuracy: {tally.events} events, {total} taus above 20 GeV, {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
