#!/usr/bin/env python3
import argparse
import sys
import time
from pathlib import Path

import numpy as np

import block
import cases
import detector

# RUN SIZES AND SEEDS
BANK_SEED = 1
FIT_SEED = 2
TEST_SEED = 3
LINK_SEED = 4
BANK_TRACKS = 2_000_000
FIT_TRACKS = 400_000
TEST_EVENTS = 3000
CHECK_EVENTS = 300
TRACKS_PER_EVENT = 4
NOISE_PER_LAYER = 40
PATTERNS = 16384
RTL_EVENTS = 100
SMOKE_EVENTS = 8

# BLOCK SETTINGS
MAJORITY = 5
CHI2_CUT = 24 * 64  # chi-square of 24, in units of 1/64
DUP_THRESHOLD = 3
COMB_CAP = 512

# SMALL BUILD
SMALL_PATTERNS = 2048
SMALL_COMB_CAP = 256

# OUTPUT SCALES
PARAM_NAMES = ("q/pT", "phi0", "cot theta", "z0")
PARAM_UNITS = ("c/GeV", "rad", "", "cm")
PARAM_LSB = np.array([2.0 ** -16, 2.0 ** -17, 2.0 ** -13, 2.0 ** -7])
PARAM_ORIGIN = np.array([0.0, detector.PHI0_LOW, 0.0, 0.0])
COMPONENT_SCALE = 8.0  # chi-square components in eighths of a standard deviation

# TARGETS
FOUND_TARGET = 0.95
AGREEMENT_TARGET = 0.999
FAR_OFF_TARGET = 0


def layer_columns(constant_set):
    """Coordinate columns used by a constant set (0 is every layer, 1 + L leaves out L)."""
    layers = [layer for layer in range(detector.LAYERS) if layer != constant_set - 1]
    return np.array([2 * layer + k for layer in layers for k in (0, 1)])


# STUBS OF TRACKS
def track_stubs(params, map_table):
    module_phi, module_z, strip, zstrip, bend, inside = detector.raw_stubs(params)
    words = detector.stub_word(module_phi, module_z, np.maximum(strip, 0), zstrip, bend)
    words = np.where(inside, words, 0)
    superstrips = np.zeros_like(words)
    coordinates = np.zeros((len(params), 12), dtype=np.int64)
    accepted = inside.all(1)
    for layer in range(detector.LAYERS):
        ss, phi, z, keep = block.map_stubs(words[:, layer], map_table[layer])
        superstrips[:, layer] = ss
        coordinates[:, 2 * layer] = phi
        coordinates[:, 2 * layer + 1] = z
        accepted &= keep
    return words, superstrips, coordinates, accepted


def pattern_keys(superstrips):
    keys = np.zeros(len(superstrips), dtype=np.int64)
    for layer in range(detector.LAYERS):
        keys = (keys << 10) | (superstrips[:, layer] >> detector.DONT_CARE[layer])
    return keys


# BANK TRAINING
def train_bank(map_table):
    rng = np.random.default_rng(BANK_SEED)
    params = detector.generate_tracks(rng, BANK_TRACKS)
    _, superstrips, _, accepted = track_stubs(params, map_table)
    keys, counts = np.unique(pattern_keys(superstrips[accepted]), return_counts=True)
    order = np.argsort(-counts, kind="stable")[:PATTERNS]
    chosen = keys[order]

    words = np.zeros((PATTERNS, detector.LAYERS), dtype=np.int64)
    for layer in range(detector.LAYERS):
        coarse = (chosen >> (10 * (detector.LAYERS - 1 - layer))) & 1023
        code = detector.DONT_CARE[layer]
        words[:len(chosen), layer] = (code << 10) | (coarse << code)
    loaded = np.arange(PATTERNS) < len(chosen)
    share = counts[order].sum() / accepted.sum()
    return block.Bank(words, loaded), chosen, len(keys), share


# FIT CONSTANTS
def train_constants(map_table):
    """Float rows in output units and their quantized form for the seven constant sets."""
    rng = np.random.default_rng(FIT_SEED)
    params = detector.generate_tracks(rng, FIT_TRACKS)
    _, _, x, accepted = track_stubs(params, map_table)
    x = x[accepted].astype(float)
    target = (params[accepted] - PARAM_ORIGIN) / PARAM_LSB

    rows = np.zeros((7, 12, 12))
    origins = np.zeros((7, 12))
    coefficients = np.zeros((7, 12, 12), dtype=np.int64)
    offsets = np.zeros((7, 12), dtype=np.int64)
    for constant_set in range(7):
        columns = layer_columns(constant_set)
        used = x[:, columns]
        mean = used.mean(0)
        covariance = np.cov(used, rowvar=False)
        values, vectors = np.linalg.eigh(covariance)  # ascending

        # parameters from the four largest components
        large = vectors[:, -4:]
        cross = (target - target.mean(0)).T @ (used - mean) / (len(used) - 1)
        gain = cross @ large @ np.diag(1 / values[-4:]) @ large.T
        rows[constant_set, :4, columns] = gain.T
        origins[constant_set, :4] = target.mean(0) - gain @ mean

        # chi-square components from the smallest
        for k in range(len(columns) - 4):
            row = COMPONENT_SCALE * vectors[:, k] / np.sqrt(values[k])
            rows[constant_set, 4 + k, columns] = row
            origins[constant_set, 4 + k] = -row @ mean

        for r in range(12):
            if not rows[constant_set, r].any():
                continue
            coefficients[constant_set, r, columns] = quantize_row(
                rows[constant_set, r, columns], covariance)
            error = 4096 * rows[constant_set, r, columns] - coefficients[constant_set, r, columns]
            offsets[constant_set, r] = np.rint(4096 * origins[constant_set, r] + error @ mean)

    if np.abs(coefficients).max() > 131071 or np.abs(offsets).max() >= 2 ** 35:
        raise ValueError("fit constants overflow their fields, so a scale must change")
    return rows, origins, coefficients, offsets


def quantize_row(row, covariance):
    """Round a row to 12 fraction bits with the least error over the training spread.

    Plain rounding leaves up to half a coefficient LSB per coordinate, which times a phi
    coordinate of several thousand strips is worth more than an output LSB. Every floor and
    ceiling choice is tried, and the one whose error is smallest along the track spread is
    kept, because that error cannot be folded into the offset.
    """
    scaled = 4096 * row
    low = np.floor(scaled)
    bits = (np.arange(2 ** len(row))[:, None] >> np.arange(len(row))[None, :]) & 1
    error = low[None, :] + bits - scaled[None, :]
    cost = np.einsum("ci,ij,cj->c", error, covariance, error)
    return (low + bits[np.argmin(cost)]).astype(np.int64)


# TEST EVENTS
def make_event(rng, link_rng, map_table, maps, bank_keys, drop=True):
    """Tracks, layer streams and the stored stubs of one event.

    The dropped layer still sends its stubs, which the block stores and then ignores because
    the layer is invalid. Its noise comes from link_rng, so that the events stay those of rng.
    """
    params = detector.generate_tracks(rng, TRACKS_PER_EVENT)
    words, superstrips, _, accepted = track_stubs(params, map_table)
    covered = accepted & np.isin(pattern_keys(superstrips), bank_keys)
    dropped = rng.integers(0, detector.LAYERS) if drop else None
    valid = np.ones(detector.LAYERS, dtype=bool)
    if drop:
        valid[dropped] = False

    streams = []
    layers = []
    for layer in range(detector.LAYERS):
        source = link_rng if layer == dropped else rng
        noise = detector.noise_stubs(source, maps, layer, NOISE_PER_LAYER)
        stream = np.concatenate([words[accepted, layer], noise])
        truth = np.concatenate([np.flatnonzero(accepted), np.full(len(noise), -1)])
        order = source.permutation(len(stream))
        streams.append((stream[order], truth[order]))
        layers.append(block.Layer(stream[order], truth[order], map_table[layer]))
    return dict(params=params, accepted=accepted, covered=covered, valid=valid,
                dropped=dropped, streams=streams), layers


def truth_stubs(layers, valid, track):
    stubs = {}
    for layer, stored in enumerate(layers):
        if valid[layer] and track in stored.truth:
            stubs[layer] = stored.truth.index(track)
    return stubs


def generate_events(map_table, maps, bank_keys, count, drop=True):
    rng = np.random.default_rng(TEST_SEED)
    link_rng = np.random.default_rng(LINK_SEED)
    for _ in range(count):
        yield make_event(rng, link_rng, map_table, maps, bank_keys, drop)


def run_model(bank, layers, event, coefficients, offsets, comb_cap=COMB_CAP):
    dead = np.zeros(detector.LAYERS, dtype=bool)
    return block.run_event(bank, layers, event["valid"], dead, MAJORITY, CHI2_CUT, DUP_THRESHOLD,
                           comb_cap, coefficients, offsets)


def float_offsets(comb, params, rows, origins):
    """Distance in output LSBs of fitted parameters from the float64 fit of the same stubs."""
    exact = origins[comb["set"], :4] + rows[comb["set"], :4] @ comb["x"]
    return np.abs(np.asarray(params) - exact)


def evaluate(bank, bank_keys, maps, map_table, rows, origins, coefficients, offsets,
             events=TEST_EVENTS, drop=True):
    tally = dict(tracks=0, accepted=0, covered=0, found=0, found_any=0, fits=0, within=0,
                 far_off=0, largest=0.0, roads=0, combinations=0, kept=0, caps=0)
    misses = []
    far = []
    residuals = []
    generated = generate_events(map_table, maps, bank_keys, events, drop)
    for number, (event, layers) in enumerate(generated):
        params, accepted, covered, valid = (event[k] for k in
                                            ("params", "accepted", "covered", "valid"))
        kept, combinations, status = run_model(bank, layers, event, coefficients, offsets)

        # parameter agreement
        for comb in combinations:
            off = float_offsets(comb, comb["params"], rows, origins)
            tally["fits"] += 1
            tally["within"] += int((off <= 1).sum())
            tally["far_off"] += int((off > 2).sum())
            tally["largest"] = max(tally["largest"], off.max())
            if (off > 2).any():
                far.append((number, comb["road"], comb["index"], off.max()))

        # efficiency
        tally["tracks"] += len(params)
        tally["accepted"] += int(accepted.sum())
        tally["roads"] += status["roads"]
        tally["combinations"] += len(combinations)
        tally["kept"] += len(kept)
        tally["caps"] += int(any(status[k] for k in
                                 ("road_cap", "road_comb_cap", "comb_cap", "track_cap")))
        for track in np.flatnonzero(accepted):
            stubs = truth_stubs(layers, valid, track)
            matches = [t for t in kept if block.shared_stubs(t, {"stubs": stubs}) >= 4]
            tally["found_any"] += bool(matches)
            if covered[track]:
                tally["covered"] += 1
                tally["found"] += bool(matches)
                if not matches:
                    misses.append((number, track, params[track], reason(
                        bank, layers, valid, stubs, combinations)))
            if matches:
                best = min(matches, key=lambda t: t["chi2"])
                residuals.append(best["params"] * PARAM_LSB + PARAM_ORIGIN - params[track])
    tally["fits"] *= 4
    return tally, misses, far, np.array(residuals)


def reason(bank, layers, valid, stubs, combinations):
    """Why a covered track was lost, for the miss list."""
    mine = [c for c in combinations if c["stubs"] == stubs]
    if mine:
        best = min(mine, key=lambda c: c["chi2"])
        if best["chi2"] > CHI2_CUT:
            return f"chi-square {best['chi2']} above the cut"
        return "removed as a duplicate"

    roads, _, _ = bank.match(layers, valid, MAJORITY)
    own = [road for road in roads
           if all(layers[layer].ss[stub] >> detector.DONT_CARE[layer]
                  == (bank.words[road, layer] & 1023) >> detector.DONT_CARE[layer]
                  for layer, stub in stubs.items())]
    if not own:
        return "no road"
    granted = sum(1 for c in combinations if c["road"] == own[0])
    if granted == block.ROAD_COMB_CAP:
        return f"road {own[0]} at its combination cap"
    return f"road {own[0]} cut by the event's combination cap ({granted} granted)"


# RTL CASES
def write_rtl_cases(directory, note, trained, count, patterns, comb_cap, keep_state):
    """Inputs of the top-level test for the first events of the study, with the model's output.

    Only the first patterns of the bank are loaded, so the model runs on those alone.
    """
    bank, bank_keys, maps, map_table, rows, origins, coefficients, offsets = trained
    loaded = bank.loaded & (np.arange(len(bank.loaded)) < patterns)
    limited = block.Bank(bank.words, loaded)
    events = []
    streams = []
    expected = []
    for number, (event, layers) in enumerate(generate_events(map_table, maps, bank_keys, count)):
        identifier = cases.event_id(number)
        streams.append([cases.link_beats(identifier, event["streams"][layer][0],
                                         not event["valid"][layer])
                        for layer in range(detector.LAYERS)])
        kept, combinations, status = run_model(limited, layers, event, coefficients, offsets,
                                               comb_cap)
        for track in kept:
            expected.extend(cases.record_beats(track))
        expected.append(cases.trailer_beat(identifier, kept, combinations, status, layers,
                                           event["valid"]))
        events.append(event)

    registers = [(cases.MAJORITY, MAJORITY), (cases.CHI2_CUT, CHI2_CUT),
                 (cases.DUP_THRESHOLD, DUP_THRESHOLD)]
    state = None
    if keep_state:
        state = dict(patterns=patterns, comb_cap=comb_cap, rows=rows, origins=origins,
                     coefficients=coefficients, offsets=offsets, words=bank.words,
                     loaded=loaded, map_table=map_table, events=events)
    loader = cases.loader_beats(bank, patterns, maps, coefficients, offsets)
    cases.write(directory, note, loader, registers, streams, expected, state)
    print(f"{directory}: {count} events, {int(loaded.sum())} patterns, {len(loader)} loader "
          f"beats, {sum(len(b) for layers in streams for b in layers)} layer beats, "
          f"{len(expected)} track beats expected")


# MAIN
def report(title, tally, events):
    print(f"{title}: {events} events, {tally['accepted']} tracks in acceptance, "
          f"{tally['covered']} covered by the bank, {tally['found']} of them found, "
          f"{tally['found_any']} found in all")
    print(f"  per event: {tally['roads'] / events:.1f} roads, "
          f"{tally['combinations'] / events:.1f} combinations, {tally['kept'] / events:.2f} tracks "
          f"out, {tally['caps']} events at a cap")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", type=Path, help="write the large build's test inputs here")
    parser.add_argument("--rtl-events", type=int, default=RTL_EVENTS)
    parser.add_argument("--smoke", type=Path, help="write the small build's smoke inputs here")
    parser.add_argument("--cases-only", action="store_true", help="skip the NumPy study")
    args = parser.parse_args()
    start = time.time()

    maps = detector.build_module_map()
    map_table = detector.map_arrays(maps)
    bank, bank_keys, distinct, share = train_bank(map_table)
    rows, origins, coefficients, offsets = train_constants(map_table)
    print(f"bank: {len(bank_keys)} patterns of {distinct} distinct, "
          f"{100 * share:.1f}% of training tracks")
    trained = (bank, bank_keys, maps, map_table, rows, origins, coefficients, offsets)
    if args.rtl:
        note = f"dv/physics/tracker.py --rtl {args.rtl} --rtl-events {args.rtl_events}"
        write_rtl_cases(args.rtl, note, trained, args.rtl_events,
                        PATTERNS, COMB_CAP, keep_state=True)
    if args.smoke:
        note = f"dv/physics/tracker.py --cases-only --smoke {args.smoke}"
        write_rtl_cases(args.smoke, note, trained, SMOKE_EVENTS,
                        SMALL_PATTERNS, SMALL_COMB_CAP, keep_state=False)
    if args.cases_only:
        return 0

    # all six layers, which also runs the left-out combinations
    check, _, _, _ = evaluate(bank, bank_keys, maps, map_table, rows, origins, coefficients,
                              offsets, events=CHECK_EVENTS, drop=False)
    report("six layers (no target)", check, CHECK_EVENTS)

    tally, misses, far, residuals = evaluate(
        bank, bank_keys, maps, map_table, rows, origins, coefficients, offsets)
    report("one layer dropped", tally, TEST_EVENTS)
    for k, name in enumerate(PARAM_NAMES):
        print(f"  resolution of {name}: {np.std(residuals[:, k]):.3g} {PARAM_UNITS[k]}".rstrip())
    print(f"  fitted parameters {tally['fits']}, largest difference from float64 "
          f"{tally['largest']:.3f} LSB")
    for event, track, params, why in misses:
        print(f"miss: event {event} track {track} q/pT {params[0]:+.3f} phi0 {params[1]:.4f} "
              f"cot {params[2]:.3f} z0 {params[3]:+.2f}: {why}")
    for event, road, index, off in far:
        print(f"far off: event {event} road {road} combination {index} by {off:.2f} LSB")

    found = tally["found"] / max(tally["covered"], 1)
    within = tally["within"] / max(tally["fits"], 1)
    results = [
        ("found of covered", f"{found:.4f}", f">= {FOUND_TARGET}", found >= FOUND_TARGET),
        ("parameters within 1 LSB", f"{within:.5f}", f">= {AGREEMENT_TARGET}",
         within >= AGREEMENT_TARGET),
        ("parameters over 2 LSB off", f"{tally['far_off']}", f"<= {FAR_OFF_TARGET}",
         tally["far_off"] <= FAR_OFF_TARGET),
    ]
    for name, value, target, ok in results:
        print(f"{name}: {value} (target {target}) {'PASS' if ok else 'FAIL'}")
    print(f"physics: {time.time() - start:.0f} s")
    return 0 if all(ok for *_, ok in results) else 1


if __name__ == "__main__":
    sys.exit(main())
