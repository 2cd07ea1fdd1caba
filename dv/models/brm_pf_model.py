#!/usr/bin/env python3
"""Double-precision particle-flow and pile-up model, compared with the accuracy dump."""

import argparse
import glob
import math
import os
import sys

import numpy as np

# Units of the link words
ANGLE = math.pi / 720.0
PT_GEV = 0.25
Z_CM = 0.05
WPT_GEV = 1.0 / 256.0
WEIGHT_FIELD_ONE = 512.0

# Instance sizes and region geometry
N_OBJ_LINKS = 20
N_SECTORS = 6
N_BANDS = 3
N_REGIONS = N_SECTORS * N_BANDS
PHI_PERIOD = 1440
PHI_HALF = 720
SECTOR_W = 240
HALO = 57
ETA_SPLIT = 184
TRK, CLU, MU = 0, 1, 2
CAPS = (24, 16, 4)
TRK_CAND_BASE = 24

# Candidate types
CHARGED, ELECTRON, MUON, NEUTRAL, PHOTON = 1, 2, 3, 4, 5

# Configuration defaults
LINK_CONE = 529
MUON_CONE = 2116
EP_MIN = 8
EP_MAX = 32
DZ_CUT = (12, 14, 16, 20)
DZ_BIN_STEP = 184
PU_R0 = 4728
PU_RMIN = 5
RES_THR = tuple(8 + 4 * n for n in range(16))

# Weight function per band, median and RMS of alpha_phys
MEDIAN = (5.9, 5.9, 5.9)
RMS = (4.0, 4.5, 4.1)

# Accuracy targets
NEUTRAL_PT_MIN = 2.0
NEUTRAL_TOLERANCE = 0.03
NEUTRAL_TARGET = 0.99
LINK_TARGET = 0.995

# Two real distances that agree to this relative margin are one value. The
# links carry integer coordinates, so exact ties are common, and we break them
# by the block's rule (lower index) instead of by rounding noise.
TIE = 1e-9


class InputError(Exception):
    pass


class Region:
    """Objects of one region after truncation, in rank order."""

    def __init__(self, index):
        self.index = index
        self.band = index % N_BANDS
        self.objs = ([], [], [])


# Reading the dump


def read_events(path):
    if not os.path.isfile(path):
        raise InputError(f"missing event dump {path}")
    events = []
    by_seq = {}
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.strip().split(",")
            try:
                if fields[0] == "event" and len(fields) == 5:
                    event = {
                        "seq": int(fields[1]),
                        "id": int(fields[2]),
                        "zpv": int(fields[3]),
                        "zpv_valid": int(fields[4]),
                        "objs": [],
                    }
                    by_seq[event["seq"]] = event
                    events.append(event)
                elif fields[0] == "obj" and len(fields) == 11:
                    seq, link, pos, kind, pt, eta, phi, z0, charge, em = map(int, fields[1:])
                    if link < 0 or link >= N_OBJ_LINKS:
                        raise ValueError("link out of range")
                    by_seq[seq]["objs"].append(
                        {
                            "link": link,
                            "pos": pos,
                            "kind": kind,
                            "pt": pt,
                            "eta": eta,
                            "phi": phi,
                            "z0": z0,
                            "charge": charge,
                            "em": em,
                        }
                    )
                else:
                    raise ValueError("unknown record")
            except (ValueError, KeyError, IndexError) as err:
                raise InputError(f"{path}:{number}: malformed line ({err}): {line.strip()}")
    if not events:
        raise InputError(f"{path} holds no event")
    return events


def read_sector(path, sector, n_events):
    """Link and weight records of one pipeline, keyed by (event, region)."""
    if not os.path.isfile(path):
        raise InputError(f"missing pipeline dump {path}")
    loads = {}
    out_ids = {}
    links = {}
    weights = {}
    with open(path) as f:
        for number, line in enumerate(f, 1):
            fields = line.strip().split(",")
            try:
                tag = fields[0]
                values = list(map(int, fields[1:]))
                if tag == "E" and len(values) == 2:
                    loads[values[0]] = values[1]
                    continue
                if tag == "O" and len(values) == 2:
                    out_ids[values[0]] = values[1]
                    continue
                event, region = values[0], values[1]
                if event < 0 or event >= n_events:
                    raise ValueError(f"event {event} is not in the event dump")
                if region // N_BANDS != sector:
                    raise ValueError(f"region {region} does not belong to sector {sector}")
                key = (event, region)
                if tag == "LR" and len(values) == 2:
                    if key in links:
                        raise ValueError("second link record of one region")
                    links[key] = {"trk": {}, "clu": {}}
                elif tag == "T" and len(values) == 11:
                    t = values[2]
                    links[key]["trk"][t] = {
                        "pt": values[3],
                        "eta": values[4],
                        "phi": values[5],
                        "core": values[6],
                        "primary": values[7],
                        "mu": values[8],
                        "linked": values[9],
                        "cluster": values[10],
                    }
                elif tag == "C" and len(values) == 8:
                    c = values[2]
                    links[key]["clu"][c] = {
                        "pt": values[3],
                        "eta": values[4],
                        "phi": values[5],
                        "core": values[6],
                        "em": values[7],
                    }
                elif tag == "WR" and len(values) == 2:
                    if key in weights:
                        raise ValueError("second weight record of one region")
                    weights[key] = {}
                elif tag == "W" and len(values) == 11:
                    weights[key][values[2]] = {
                        "type": values[3],
                        "pt": values[4],
                        "eta": values[5],
                        "phi": values[6],
                        "core": values[7],
                        "primary": values[8],
                        "weight": values[9],
                        "wpt": values[10],
                    }
                else:
                    raise ValueError("unknown record")
            except (ValueError, KeyError, IndexError) as err:
                raise InputError(f"{path}:{number}: malformed line ({err}): {line.strip()}")
    return loads, out_ids, links, weights


# Regionizer, integer rules


def core_band(eta):
    if eta < -ETA_SPLIT:
        return 0
    if eta < ETA_SPLIT:
        return 1
    return 2


def band_holds(eta, band):
    if band == 0:
        return eta < -(ETA_SPLIT - HALO)
    if band == 1:
        return -(ETA_SPLIT + HALO) <= eta < ETA_SPLIT + HALO
    return eta >= ETA_SPLIT - HALO


def regionize(event):
    regions = [Region(r) for r in range(N_REGIONS)]
    for obj in event["objs"]:
        q = (obj["phi"] + PHI_HALF) % PHI_PERIOD
        core_region = N_BANDS * (q // SECTOR_W) + core_band(obj["eta"])
        for sector in range(N_SECTORS):
            if (q - SECTOR_W * sector + HALO) % PHI_PERIOD >= SECTOR_W + 2 * HALO:
                continue
            for band in range(N_BANDS):
                if not band_holds(obj["eta"], band):
                    continue
                r = N_BANDS * sector + band
                copy = dict(obj)
                copy["core"] = int(r == core_region)
                copy["key"] = 32 * obj["link"] + obj["pos"]
                regions[r].objs[obj["kind"]].append(copy)
    for region in regions:
        for kind in (TRK, CLU, MU):
            ranked = sorted(region.objs[kind], key=lambda o: (-o["pt"], o["key"]))
            region.objs[kind][:] = ranked[: CAPS[kind]]
    return regions


# Real-valued algorithm


def coordinates(objs):
    eta = np.array([o["eta"] for o in objs], dtype=np.float64) * ANGLE
    phi = np.array([((o["phi"] + PHI_HALF) % PHI_PERIOD) - PHI_HALF for o in objs], dtype=np.float64)
    return eta, phi * ANGLE


def distance2(eta_a, phi_a, eta_b, phi_b):
    """Squared eta-phi distance in radians, every pair, phi wrapped."""
    deta = eta_a[:, None] - eta_b[None, :]
    dphi = np.remainder(phi_a[:, None] - phi_b[None, :] + math.pi, 2.0 * math.pi) - math.pi
    return deta * deta + dphi * dphi


def nearest_inside(row, cone2):
    """Index of the smallest distance inside the cone, ties to the lower index, or -1."""
    best = -1
    best_d2 = 0.0
    for index, d2 in enumerate(row):
        if d2 > cone2 * (1.0 + TIE):
            continue
        if best < 0 or d2 < best_d2 * (1.0 - TIE):
            best = index
            best_d2 = d2
    return best


def cone2_of(register):
    return (math.sqrt(register) * ANGLE) ** 2


def is_primary(track, event):
    if not event["zpv_valid"]:
        return True
    bin_index = min(len(DZ_CUT) - 1, abs(track["eta"]) // DZ_BIN_STEP)
    dz = abs(track["z0"] - event["zpv"]) * Z_CM
    return dz <= DZ_CUT[bin_index] * Z_CM * (1.0 + TIE)


def pileup_sum(d2, pt_gev):
    """Sum of pT^2 / dR^2 per row over neighbours with RMIN < dR < R0."""
    rmin2 = cone2_of(PU_RMIN) * (1.0 + TIE)
    r02 = cone2_of(PU_R0) * (1.0 - TIE)
    inside = (d2 > rmin2) & (d2 < r02)
    terms = np.where(inside, (pt_gev * pt_gev)[None, :] / np.where(inside, d2, 1.0), 0.0)
    return terms.sum(axis=1), inside.any(axis=1)


def weight_of(total, has_neighbour, band):
    if not has_neighbour or total <= 0.0:
        return 0.0, None
    alpha = math.log(total)
    if alpha <= MEDIAN[band]:
        return 0.0, alpha
    return math.erf((alpha - MEDIAN[band]) / (RMS[band] * math.sqrt(2.0))), alpha


def build_region(region, event):
    """Links, candidates and weights of one region."""
    tracks, clusters, muons = region.objs
    nt, nc, nm = len(tracks), len(clusters), len(muons)
    teta, tphi = coordinates(tracks)
    ceta, cphi = coordinates(clusters)
    meta, mphi = coordinates(muons)
    tpt = np.array([t["pt"] for t in tracks], dtype=np.float64) * PT_GEV
    primary = np.array([is_primary(t, event) for t in tracks], dtype=bool)

    # Muon to track
    muon_linked = [False] * nt
    if nm and nt:
        d2 = distance2(meta, mphi, teta, tphi)
        for m in range(nm):
            best = nearest_inside(d2[m], cone2_of(MUON_CONE))
            if best >= 0:
                muon_linked[best] = True

    # Track to cluster
    cluster_of = [-1] * nt
    if nt and nc:
        d2 = distance2(teta, tphi, ceta, cphi)
        for t in range(nt):
            if not muon_linked[t]:
                cluster_of[t] = nearest_inside(d2[t], cone2_of(LINK_CONE))

    # Track candidates
    linked_sum = [0.0] * nc
    linked_count = [0] * nc
    for t in range(nt):
        if cluster_of[t] >= 0:
            linked_sum[cluster_of[t]] += tpt[t]
            linked_count[cluster_of[t]] += 1
    charged = []
    for t, track in enumerate(tracks):
        kind = CHARGED
        if muon_linked[t]:
            kind = MUON
        elif cluster_of[t] >= 0:
            cluster = clusters[cluster_of[t]]
            ratio = cluster["pt"] / track["pt"]
            if cluster["em"] and EP_MIN / 16.0 <= ratio <= EP_MAX / 16.0:
                kind = ELECTRON
        charged.append({"index": t, "type": kind, "primary": bool(primary[t])})

    # Neutral candidates
    neutrals = []
    for c, cluster in enumerate(clusters):
        cpt = cluster["pt"] * PT_GEV
        if linked_count[c]:
            bin_index = min(len(RES_THR) - 1, int(math.floor(linked_sum[c] / (16 * PT_GEV) + TIE)))
            residual = cpt - linked_sum[c]
            if residual <= RES_THR[bin_index] * PT_GEV * (1.0 + TIE):
                continue
            cpt = residual
        neutrals.append(
            {
                "index": TRK_CAND_BASE + c,
                "cluster": c,
                "type": PHOTON if cluster["em"] else NEUTRAL,
                "pt": cpt,
                "eta": cluster["eta"],
                "phi": cluster["phi"],
                "core": cluster["core"],
            }
        )

    # Pile-up weights from the primary charged candidates of the region, halo included
    if neutrals:
        neta = np.array([ceta[n["cluster"]] for n in neutrals])
        nphi = np.array([cphi[n["cluster"]] for n in neutrals])
        if primary.any():
            d2 = distance2(neta, nphi, teta[primary], tphi[primary])
            totals, found = pileup_sum(d2, tpt[primary])
        else:
            totals = np.zeros(len(neutrals))
            found = np.zeros(len(neutrals), dtype=bool)
        for n, total, has in zip(neutrals, totals, found):
            n["weight"], n["alpha"] = weight_of(float(total), bool(has), region.band)
            n["wpt"] = n["pt"] * n["weight"]

    # Alpha of core pile-up charged candidates, for setting the weight tables
    pileup_alpha = []
    pileup_empty = 0
    pileup_index = [t for t in range(nt) if not primary[t] and tracks[t]["core"]]
    if pileup_index:
        if primary.any():
            d2 = distance2(teta[pileup_index], tphi[pileup_index], teta[primary], tphi[primary])
            totals, found = pileup_sum(d2, tpt[primary])
        else:
            totals = np.zeros(len(pileup_index))
            found = np.zeros(len(pileup_index), dtype=bool)
        for total, has in zip(totals, found):
            if has and total > 0.0:
                pileup_alpha.append(math.log(total))
            else:
                pileup_empty += 1

    return {
        "muon_linked": muon_linked,
        "cluster_of": cluster_of,
        "charged": charged,
        "neutrals": neutrals,
        "pileup_alpha": pileup_alpha,
        "pileup_empty": pileup_empty,
    }


# Comparison with the hardware


def same_object(model_obj, hw_obj):
    return (
        hw_obj is not None
        and model_obj["pt"] == hw_obj["pt"]
        and model_obj["eta"] == hw_obj["eta"]
        and ((model_obj["phi"] + PHI_HALF) % PHI_PERIOD) - PHI_HALF == hw_obj["phi"]
    )


def decision_text(kind, cluster=None):
    if kind == "mu":
        return "muon"
    if kind == "none":
        return "none"
    return f"cluster {kind} (pt {cluster['pt']} eta {cluster['eta']} phi {cluster['phi']})"


class Tally:
    def __init__(self):
        self.neutrals = 0
        self.neutral_hits = 0
        self.tracks = 0
        self.track_hits = 0
        self.primary_tags = 0
        self.primary_agree = 0
        self.clear_tags = 0
        self.clear_agree = 0
        self.pileup_alpha = [[] for _ in range(N_BANDS)]
        self.pileup_empty = [0] * N_BANDS
        self.miss_lines = []
        self.link_lines = []


def compare_region(event, region, result, hw_links, hw_weights, tally):
    tracks, clusters, _ = region.objs
    label = f"event {event['seq']} id {event['id']} region {region.index}"

    # Link decisions of core tracks
    hw_trk = hw_links["trk"] if hw_links else {}
    hw_clu = hw_links["clu"] if hw_links else {}
    for t, track in enumerate(tracks):
        hw_track = hw_trk.get(t)
        if hw_track is not None and same_object(track, hw_track):
            agree = int(bool(hw_track["primary"]) == result["charged"][t]["primary"])
            tally.primary_tags += 1
            tally.primary_agree += agree
            if not event["zpv_valid"]:
                tally.clear_tags += 1
                tally.clear_agree += agree
        if not track["core"]:
            continue
        tally.tracks += 1
        if result["muon_linked"][t]:
            model_text = decision_text("mu")
            model_key = ("mu",)
        elif result["cluster_of"][t] >= 0:
            c = result["cluster_of"][t]
            model_text = decision_text(c, clusters[c])
            model_key = ("cluster", clusters[c]["pt"], clusters[c]["eta"], clusters[c]["phi"])
        else:
            model_text = decision_text("none")
            model_key = ("none",)
        if hw_links is None:
            hw_text, hw_key = "no linker output for the region", None
        elif not same_object(track, hw_track):
            hw_text, hw_key = f"track {t} is {hw_track}", None
        elif hw_track["mu"]:
            hw_text, hw_key = decision_text("mu"), ("mu",)
        elif hw_track["linked"]:
            c = hw_track["cluster"]
            hw_cluster = hw_clu.get(c)
            if hw_cluster is None:
                hw_text, hw_key = f"cluster {c}, not a valid cluster", None
            else:
                hw_text = decision_text(c, hw_cluster)
                hw_key = ("cluster", hw_cluster["pt"], hw_cluster["eta"], hw_cluster["phi"])
        else:
            hw_text, hw_key = decision_text("none"), ("none",)
        if hw_key == model_key:
            tally.track_hits += 1
        else:
            tally.link_lines.append(
                f"  {label} track {t} pt {track['pt'] * PT_GEV:.2f} eta {track['eta']} "
                f"phi {track['phi']}: model {model_text}, hardware {hw_text}"
            )

    # Weighted pT of core neutrals above the threshold, from either side
    hw_cands = hw_weights if hw_weights is not None else {}
    seen = set()
    for n in result["neutrals"]:
        if not n["core"] or n["pt"] <= NEUTRAL_PT_MIN:
            continue
        seen.add(n["index"])
        hw = hw_cands.get(n["index"])
        tally.neutrals += 1
        hw_ok = (
            hw is not None
            and hw["type"] == n["type"]
            and hw["pt"] * PT_GEV == n["pt"]
            and hw["eta"] == n["eta"]
            and hw["phi"] == ((n["phi"] + PHI_HALF) % PHI_PERIOD) - PHI_HALF
        )
        hw_wpt = hw["wpt"] * WPT_GEV if hw_ok else None
        if hw_ok and abs(hw_wpt - n["wpt"]) <= NEUTRAL_TOLERANCE * n["wpt"]:
            tally.neutral_hits += 1
            continue
        alpha = "none" if n["alpha"] is None else f"{n['alpha']:.4f}"
        if hw_ok:
            hw_text = f"weight {hw['weight'] / WEIGHT_FIELD_ONE:.4f} wpt {hw_wpt:.4f}"
        elif hw_weights is None:
            hw_text = "no weight output for the region"
        else:
            hw_text = f"candidate {n['index']} is {hw}"
        tally.miss_lines.append(
            f"  {label} cand {n['index']} type {n['type']} pt {n['pt']:.2f} eta {n['eta']} "
            f"phi {n['phi']} alpha {alpha}: model weight {n['weight']:.4f} wpt {n['wpt']:.4f}, "
            f"hardware {hw_text}"
        )
    for index, hw in sorted(hw_cands.items()):
        if index in seen or hw["type"] not in (NEUTRAL, PHOTON) or not hw["core"]:
            continue
        if hw["pt"] * PT_GEV <= NEUTRAL_PT_MIN:
            continue
        tally.neutrals += 1
        tally.miss_lines.append(
            f"  {label} cand {index} type {hw['type']} pt {hw['pt'] * PT_GEV:.2f} eta {hw['eta']} "
            f"phi {hw['phi']}: no such neutral in the model, hardware weight "
            f"{hw['weight'] / WEIGHT_FIELD_ONE:.4f} wpt {hw['wpt'] * WPT_GEV:.4f}"
        )

    tally.pileup_alpha[region.band].extend(result["pileup_alpha"])
    tally.pileup_empty[region.band] += result["pileup_empty"]


def alpha_summary(values):
    if not values:
        return "no pile-up track with a neighbour"
    data = np.array(values)
    median = float(np.median(data))
    rms = float(np.sqrt(np.mean((data - median) ** 2)))
    return f"median {median:.3f} RMS {rms:.3f} ({len(values)} tracks)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", help="folder with events.csv and pu_sector*.csv")
    parser.add_argument("--name", default="accuracy", help="label of the summary line")
    parser.add_argument("--median", type=float, nargs=3, help="alpha_phys median per band")
    parser.add_argument("--rms", type=float, nargs=3, help="alpha_phys RMS per band")
    parser.add_argument("--quiet", action="store_true", help="count misses without listing them")
    args = parser.parse_args()

    global MEDIAN, RMS
    if args.median:
        MEDIAN = tuple(args.median)
    if args.rms:
        RMS = tuple(args.rms)

    try:
        events = read_events(os.path.join(args.dump, "events.csv"))
        links = {}
        weights = {}
        problems = []
        for sector in range(N_SECTORS):
            loads, out_ids, sector_links, sector_weights = read_sector(
                os.path.join(args.dump, f"pu_sector{sector}.csv"), sector, len(events)
            )
            links.update(sector_links)
            weights.update(sector_weights)
            if len(loads) != len(events):
                problems.append(f"sector {sector} loaded {len(loads)} of {len(events)} events")
            for n, out_id in out_ids.items():
                if n < len(events) and out_id != events[n]["id"]:
                    problems.append(
                        f"sector {sector} output {n} carries id {out_id}, event {n} has id {events[n]['id']}"
                    )
                    break
        extra = sorted(set(glob.glob(os.path.join(args.dump, "pu_sector*.csv"))))
        if len(extra) != N_SECTORS:
            problems.append(f"{len(extra)} pipeline dumps, expected {N_SECTORS}")
    except InputError as err:
        print(f"FAIL {args.name}: {err}")
        return 2

    tally = Tally()
    for n, event in enumerate(events):
        if event["seq"] != n:
            print(f"FAIL {args.name}: event {n} of the dump has sequence number {event['seq']}")
            return 2
        for region in regionize(event):
            result = build_region(region, event)
            key = (n, region.index)
            compare_region(event, region, result, links.get(key), weights.get(key), tally)

    for problem in problems:
        print(f"dump problem: {problem}")
    if not args.quiet:
        if tally.miss_lines:
            print(f"neutrals outside {NEUTRAL_TOLERANCE:.0%} of the model:")
            print("\n".join(tally.miss_lines))
        if tally.link_lines:
            print("track link decisions that differ from the model:")
            print("\n".join(tally.link_lines))

    for band in range(N_BANDS):
        print(
            f"pile-up alpha_phys band {band}: {alpha_summary(tally.pileup_alpha[band])}, "
            f"{tally.pileup_empty[band]} without a primary neighbour"
        )
    if tally.primary_tags:
        print(
            f"vertex tags of listed tracks agreeing with the model: "
            f"{tally.primary_agree} of {tally.primary_tags}"
        )
    cleared = sum(1 for event in events if not event["zpv_valid"])
    print(
        f"events with the vertex valid bit clear: {cleared}, vertex tags of their listed tracks "
        f"agreeing with the model: {tally.clear_agree} of {tally.clear_tags}"
    )

    neutral_fraction = tally.neutral_hits / tally.neutrals if tally.neutrals else 0.0
    link_fraction = tally.track_hits / tally.tracks if tally.tracks else 0.0
    summary = (
        f"{args.name}: {len(events)} events, neutrals above {NEUTRAL_PT_MIN:g} GeV within "
        f"{NEUTRAL_TOLERANCE:.0%} {100 * neutral_fraction:.2f}% of {tally.neutrals} "
        f"(target {NEUTRAL_TARGET:.0%}), link decisions {100 * link_fraction:.2f}% of "
        f"{tally.tracks} tracks (target {100 * LINK_TARGET:.1f}%)"
    )
    passed = (
        not problems
        and tally.neutrals > 0
        and tally.tracks > 0
        and neutral_fraction >= NEUTRAL_TARGET
        and link_fraction >= LINK_TARGET
    )
    print(("PASS " if passed else "FAIL ") + summary)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
