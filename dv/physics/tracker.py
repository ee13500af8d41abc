#!/usr/bin/env python3
import argparse
import itertools
import sys
import time
from pathlib import Path

import numpy as np

import block
import cases
import detector

# RUN SIZES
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
CHI2_CUT_5P = 24 * 64
DUP_THRESHOLD = 3
COMB_CAP = 512

# SMALL BUILD
SMALL_PATTERNS = 2048
SMALL_COMB_CAP = 256

# OUTPUT SCALES
PARAM_NAMES = ("q/pT", "phi0", "cot theta", "z0", "d0")
PARAM_UNITS = ("c/GeV", "rad", "", "cm", "cm")
PARAM_LSB = np.array([2.0 ** -16, 2.0 ** -17, 2.0 ** -13, 2.0 ** -7])
# Five-parameter sets take coarser q/pT and phi0 LSBs, because with d0 free their coefficients
# at the prompt LSBs pass the +-32 of the coefficient field.
DISPLACED_LSB = np.array([2.0 ** -15, 2.0 ** -15, 2.0 ** -13, 2.0 ** -7, 2.0 ** -10])
PARAM_ORIGIN = np.array([0.0, detector.PHI0_LOW, 0.0, 0.0, 0.0])
COMPONENT_SCALE = 8.0  # chi-square components in eighths of a standard deviation

FILTER_SPREAD = 5  # window in residual RMS, rounded up

D0_BINS = np.array([0.0, 0.005, 0.01, 0.02, 0.05, 0.1])  # cm, lower edges for the |d0| table

# TARGETS
FOUND_TARGET = 0.95
AGREEMENT_TARGET = 0.999
FAR_OFF_TARGET = 0


# SAMPLES
class Sample:
    def __init__(self, name, d0_max, lsb, bank_seed, fit_seed, test_seed, link_seed):
        self.name = name
        self.d0_max = d0_max
        self.lsb = lsb
        self.bank_seed = bank_seed
        self.fit_seed = fit_seed
        self.test_seed = test_seed
        self.link_seed = link_seed
        self.params = 4 if d0_max is None else 5


PROMPT = Sample("prompt", None, PARAM_LSB, bank_seed=1, fit_seed=2, test_seed=3,
                link_seed=4)
DISPLACED = Sample("displaced", detector.D0_MAX, DISPLACED_LSB, bank_seed=5, fit_seed=6,
                   test_seed=7, link_seed=8)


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
def train_bank(map_table, sample):
    rng = np.random.default_rng(sample.bank_seed)
    params = detector.generate_tracks(rng, BANK_TRACKS, sample.d0_max)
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
def train_constants(map_table, sample):
    """Float rows in output units, their quantized form and the kinds of the seven sets.

    A displaced sample gives five-parameter sets, with d0 in row 4 and the chi-square
    components from row 5 on.
    """
    rng = np.random.default_rng(sample.fit_seed)
    params = detector.generate_tracks(rng, FIT_TRACKS, sample.d0_max)
    _, _, coordinates, accepted = track_stubs(params, map_table)
    x = coordinates[accepted].astype(float)
    count = sample.params
    target = (params[accepted] - PARAM_ORIGIN[:count]) / sample.lsb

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

        # parameters from the largest components
        large = vectors[:, -count:]
        cross = (target - target.mean(0)).T @ (used - mean) / (len(used) - 1)
        gain = cross @ large @ np.diag(1 / values[-count:]) @ large.T
        rows[constant_set, :count, columns] = gain.T
        origins[constant_set, :count] = target.mean(0) - gain @ mean

        # chi-square components from the smallest
        for k in range(len(columns) - count):
            row = COMPONENT_SCALE * vectors[:, k] / np.sqrt(values[k])
            rows[constant_set, count + k, columns] = row
            origins[constant_set, count + k] = -row @ mean

        for r in range(12):
            if not rows[constant_set, r].any():
                continue
            coefficients[constant_set, r, columns] = quantize_row(
                rows[constant_set, r, columns], covariance)
            error = 4096 * rows[constant_set, r, columns] - coefficients[constant_set, r, columns]
            offsets[constant_set, r] = np.rint(4096 * origins[constant_set, r] + error @ mean)

    if np.abs(coefficients).max() > 131071 or np.abs(offsets).max() >= 2 ** 35:
        raise ValueError("fit constants overflow their fields, so a scale must change")
    kinds = np.full(7, int(count == 5))
    return dict(rows=rows, origins=origins, coefficients=coefficients, offsets=offsets,
                kinds=kinds, lsb=sample.lsb,
                filter=train_filter(coordinates[accepted], enable=count == 4))


def train_filter(x, enable):
    """Seeds, line coefficients and windows of the fine filter for the seven sets.

    Every pair of the set's layers is tried as seeds, and the pair with the least summed
    residual variance over the set's coordinates is kept.
    """
    alpha = np.zeros((7, 12), dtype=np.int64)
    beta = np.zeros((7, 12), dtype=np.int64)
    gamma = np.zeros((7, 12), dtype=np.int64)
    window = np.zeros((7, 12), dtype=np.int64)
    seeds = np.zeros((7, 2), dtype=np.int64)
    rms = np.zeros((7, 12))
    for constant_set in range(7):
        layers = [layer for layer in range(detector.LAYERS) if layer != constant_set - 1]
        columns = layer_columns(constant_set)
        best = None
        for pair in itertools.combinations(layers, 2):
            lines = [seed_line(x, pair, column) for column in columns]
            spread = sum(np.var(residual) for *_, residual in lines)
            if best is None or spread < best[0]:
                best = (spread, pair, lines)
        _, seeds[constant_set], lines = best
        for column, (a, b, g, _) in zip(columns, lines):
            alpha[constant_set, column] = a
            beta[constant_set, column] = b
            gamma[constant_set, column] = g

    constants = dict(alpha=alpha, beta=beta, gamma=gamma, window=window, seeds=seeds,
                     enable=np.full(7, int(enable)))
    for constant_set in range(7):
        columns = layer_columns(constant_set)
        residual = block.filter_residuals(x, np.full(len(x), constant_set), constants)[:, columns]
        rms[constant_set, columns] = np.sqrt((residual.astype(float) ** 2).mean(0))
        window[constant_set, columns] = np.ceil(FILTER_SPREAD * rms[constant_set, columns])
    if max(np.abs(alpha).max(), np.abs(beta).max()) > 131071 or np.abs(gamma).max() >= 2 ** 35:
        raise ValueError("filter constants overflow their fields, so a scale must change")
    constants["rms"] = rms
    return constants


def seed_line(x, seeds, column):
    """Quantized alpha, beta and gamma of the line through the seed coordinates that predicts
    one column, and the float residual of the least-squares line."""
    coordinate = column & 1
    seed = x[:, [2 * seeds[0] + coordinate, 2 * seeds[1] + coordinate]].astype(float)
    target = x[:, column].astype(float)
    design = np.column_stack([seed, np.ones(len(x))])
    solution, *_ = np.linalg.lstsq(design, target, rcond=None)
    residual = target - design @ solution
    mean = seed.mean(0)
    pair = quantize_row(solution[:2], np.cov(seed, rowvar=False))
    error = 4096 * solution[:2] - pair
    return int(pair[0]), int(pair[1]), int(np.rint(4096 * solution[2] + error @ mean)), residual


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
def make_event(rng, link_rng, tables, drop=True):
    """Tracks, layer streams and the stored stubs of one event.

    The dropped layer still sends its stubs, which the block stores and then ignores because
    the layer is invalid. Its noise comes from link_rng, so that the events stay those of rng.
    """
    map_table = tables["map_table"]
    params = detector.generate_tracks(rng, TRACKS_PER_EVENT, tables["sample"].d0_max)
    words, superstrips, _, accepted = track_stubs(params, map_table)
    covered = accepted & np.isin(pattern_keys(superstrips), tables["bank_keys"])
    dropped = rng.integers(0, detector.LAYERS) if drop else None
    valid = np.ones(detector.LAYERS, dtype=bool)
    if drop:
        valid[dropped] = False

    streams = []
    layers = []
    for layer in range(detector.LAYERS):
        source = link_rng if layer == dropped else rng
        noise = detector.noise_stubs(source, tables["maps"], layer, NOISE_PER_LAYER)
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


def generate_events(tables, count, drop=True):
    rng = np.random.default_rng(tables["sample"].test_seed)
    link_rng = np.random.default_rng(tables["sample"].link_seed)
    for _ in range(count):
        yield make_event(rng, link_rng, tables, drop)


def run_model(bank, layers, event, constants, comb_cap=COMB_CAP):
    """The block on one event. constants with filter_on set run with FILTER_CTRL bit 0 set."""
    dead = np.zeros(detector.LAYERS, dtype=bool)
    return block.run_event(bank, layers, event["valid"], dead, MAJORITY, CHI2_CUT, DUP_THRESHOLD,
                           comb_cap, constants["coefficients"], constants["offsets"],
                           constants["kinds"], CHI2_CUT_5P, constants.get("filter"),
                           constants.get("filter_on", False))


def with_filter(constants):
    return dict(constants, filter_on=True)


def fakes(kept, truth):
    """Kept tracks that share fewer than four stubs with every true track."""
    return sum(1 for track in kept
               if not any(block.shared_stubs(track, {"stubs": stubs}) >= 4
                          for stubs in truth.values()))


def float_offsets(comb, params, constants):
    """Distance in output LSBs of fitted parameters from the float64 fit of the same stubs."""
    count = len(params)
    rows, origins = constants["rows"][comb["set"]], constants["origins"][comb["set"]]
    exact = origins[:count] + rows[:count] @ comb["x"]
    return np.abs(np.asarray(params) - exact)


def evaluate(tables, fits, events=TEST_EVENTS, drop=True):
    """Run the same events with each of the constants in fits and tally each run."""
    results = []
    for _ in fits:
        tally = dict(tracks=0, accepted=0, covered=0, found=0, found_any=0, fits=0, within=0,
                     far_off=0, largest=0.0, roads=0, combinations=0, kept=0, caps=0,
                     passing=0, vetoed=0, vetoed_below_cut=0, fakes=0,
                     d0_covered=np.zeros(len(D0_BINS)), d0_found=np.zeros(len(D0_BINS)))
        results.append((tally, [], [], []))
    bank = tables["bank"]
    for number, (event, layers) in enumerate(generate_events(tables, events, drop)):
        params, accepted, covered, valid = (event[k] for k in
                                            ("params", "accepted", "covered", "valid"))
        truth = {track: truth_stubs(layers, valid, track) for track in np.flatnonzero(accepted)}
        for constants, (tally, misses, far, residuals) in zip(fits, results):
            kept, combinations, status = run_model(bank, layers, event, constants)

            # parameter agreement
            for comb in combinations:
                off = float_offsets(comb, comb["params"], constants)
                tally["fits"] += len(off)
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
            tally["passing"] += status["passing"]
            tally["vetoed"] += status["vetoed"]
            tally["vetoed_below_cut"] += sum(1 for c in combinations
                                             if c["vetoed"] and c["chi2"] <= c["cut"])
            tally["fakes"] += fakes(kept, truth)
            tally["caps"] += int(any(status[k] for k in
                                     ("road_cap", "road_comb_cap", "comb_cap", "track_cap")))
            for track, stubs in truth.items():
                matches = [t for t in kept if block.shared_stubs(t, {"stubs": stubs}) >= 4]
                tally["found_any"] += bool(matches)
                if covered[track]:
                    tally["covered"] += 1
                    tally["found"] += bool(matches)
                    if params.shape[1] == 5:
                        d0_bin = np.searchsorted(D0_BINS, abs(params[track, 4]), "right") - 1
                        tally["d0_covered"][d0_bin] += 1
                        tally["d0_found"][d0_bin] += bool(matches)
                    if not matches:
                        misses.append((number, track, params[track], reason(
                            bank, layers, valid, stubs, combinations)))
                if matches:
                    best = min(matches, key=lambda t: t["chi2"])
                    count = len(best["params"])
                    residuals.append(best["params"] * constants["lsb"]
                                     + PARAM_ORIGIN[:count]
                                     - params[track, :count])
    return [(tally, misses, far, np.array(residuals)) for tally, misses, far, residuals in results]


def reason(bank, layers, valid, stubs, combinations):
    """Why a covered track was lost, for the miss list."""
    mine = [c for c in combinations if c["stubs"] == stubs]
    if mine and all(c.get("vetoed") for c in mine):
        return "vetoed by the fine filter"
    mine = [c for c in mine if not c.get("vetoed")]
    if mine:
        best = min(mine, key=lambda c: c["chi2"])
        if best["chi2"] > best["cut"]:
            return f"chi-square {best['chi2']} above the cut"
        return "removed as a duplicate"

    roads, _, road_capped = bank.match(layers, valid, MAJORITY)
    own = [road for road in roads
           if all(layers[layer].ss[stub] >> detector.DONT_CARE[layer]
                  == (bank.words[road, layer] & 1023) >> detector.DONT_CARE[layer]
                  for layer, stub in stubs.items())]
    if not own:
        return "no road within the event's road cap" if road_capped else "no road"
    granted = sum(1 for c in combinations if c["road"] == own[0])
    if granted == block.ROAD_COMB_CAP:
        return f"road {own[0]} at its combination cap"
    return f"road {own[0]} cut by the event's combination cap ({granted} granted)"


CAUSES = ("vetoed", "above the cut", "duplicate", "road cap", "no road", "its combination cap",
          "event's combination cap")


def causes(misses):
    counts = {cause: 0 for cause in CAUSES}
    for *_, why in misses:
        counts[next(cause for cause in CAUSES if cause in why)] += 1
    return ", ".join(f"{cause} {count}" for cause, count in counts.items())


def track_text(params):
    text = (f"q/pT {params[0]:+.3f} phi0 {params[1]:.4f} cot {params[2]:.3f} "
            f"z0 {params[3]:+.2f}")
    return text + (f" d0 {10 * params[4]:+.3f} mm" if len(params) == 5 else "")


# RTL CASES
def write_rtl_cases(directory, note, tables, constants, count, patterns, comb_cap, keep_state,
                    comparison=None):
    """Inputs of the top-level test for the first events of the study, with the model's output.

    Only the first patterns of the bank are loaded, so the model runs on those alone.
    comparison holds constants that measure.py runs on the same events in the model alone.
    """
    bank = tables["bank"]
    loaded = bank.loaded & (np.arange(len(bank.loaded)) < patterns)
    limited = block.Bank(bank.words, loaded)
    events = []
    streams = []
    expected = []
    for number, (event, layers) in enumerate(generate_events(tables, count)):
        identifier = cases.event_id(number)
        streams.append([cases.link_beats(identifier, event["streams"][layer][0],
                                         not event["valid"][layer])
                        for layer in range(detector.LAYERS)])
        kept, combinations, status = run_model(limited, layers, event, constants, comb_cap)
        for track in kept:
            expected.extend(cases.record_beats(track))
        expected.append(cases.trailer_beat(identifier, kept, combinations, status, layers,
                                           event["valid"]))
        events.append(event)

    registers = [(cases.MAJORITY, MAJORITY), (cases.CHI2_CUT, CHI2_CUT),
                 (cases.DUP_THRESHOLD, DUP_THRESHOLD)]
    if constants["kinds"].any():
        registers.append((cases.CHI2_CUT_5P, CHI2_CUT_5P))
    filtered = constants.get("filter_on", False)
    if filtered:
        registers.append((cases.FILTER_CTRL, 1))
    state = None
    if keep_state:
        state = dict(sample=tables["sample"].name, patterns=patterns, comb_cap=comb_cap,
                     constants=constants, comparison=comparison, words=bank.words,
                     loaded=loaded, map_table=tables["map_table"], events=events)
    loader = cases.loader_beats(bank, patterns, tables["maps"], constants["coefficients"],
                                constants["offsets"], constants["kinds"],
                                constants["filter"] if filtered else None)
    cases.write(directory, note, loader, registers, streams, expected, state)
    print(f"{directory}: {count} events, {int(loaded.sum())} patterns, {len(loader)} loader "
          f"beats, {sum(len(b) for layers in streams for b in layers)} layer beats, "
          f"{len(expected)} track beats expected")


# MAIN
def train(sample, maps, map_table):
    bank, bank_keys, distinct, share = train_bank(map_table, sample)
    constants = train_constants(map_table, sample)
    title = "bank" if sample is PROMPT else f"{sample.name} bank"
    print(f"{title}: {len(bank_keys)} patterns of {distinct} distinct, "
          f"{100 * share:.1f}% of training tracks, largest coefficient "
          f"{np.abs(constants['coefficients']).max() / 4096:.2f}")
    tables = dict(sample=sample, bank=bank, bank_keys=bank_keys, maps=maps, map_table=map_table)
    return tables, constants


def report(title, tally, events):
    print(f"{title}: {events} events, {tally['accepted']} tracks in acceptance, "
          f"{tally['covered']} covered by the bank, {tally['found']} of them found, "
          f"{tally['found_any']} found in all")
    print(f"  per event: {tally['roads'] / events:.1f} roads, "
          f"{tally['combinations'] / events:.1f} combinations, {tally['kept'] / events:.2f} tracks "
          f"out, {tally['caps']} events at a cap")
    print(f"  per event: {tally['passing'] / events:.2f} passing tracks into duplicate removal, "
          f"{tally['vetoed'] / events:.2f} vetoed combinations "
          f"({tally['vetoed_below_cut']} in all within the chi-square cut), "
          f"{tally['fakes'] / events:.3f} fake tracks out")


def report_filter(constants):
    """Seeds and windows of the fine filter, and the residual RMS on the training tracks."""
    table = constants["filter"]
    state = "enabled" if table["enable"].any() else "not enabled"
    print(f"  fine filter ({state}), window {FILTER_SPREAD} x residual RMS rounded up")
    for constant_set in range(7):
        columns = layer_columns(constant_set)
        seeds = ", ".join(str(seed) for seed in table["seeds"][constant_set])
        spread = " ".join(f"{table['rms'][constant_set, column]:.2f}/"
                          f"{table['window'][constant_set, column]}" for column in columns)
        print(f"  set {constant_set}: seeds {seeds}, RMS/window by coordinate {spread}")


def report_fit(tally, misses, residuals):
    for k in range(residuals.shape[1]):
        print(f"  resolution of {PARAM_NAMES[k]}: {np.std(residuals[:, k]):.3g} "
              f"{PARAM_UNITS[k]}".rstrip())
    print(f"  fitted parameters {tally['fits']}, largest difference from float64 "
          f"{tally['largest']:.3f} LSB")
    print(f"  misses by cause: {causes(misses)}")
    if tally["d0_covered"].any():
        shares = [f"{10 * low:g} to {10 * high:g} mm {found / max(covered, 1):.3f}"
                  for low, high, covered, found in zip(
                      D0_BINS, list(D0_BINS[1:]) + [detector.D0_MAX], tally["d0_covered"],
                      tally["d0_found"])]
        print(f"  found of covered by |d0|: {', '.join(shares)}")


def print_misses(prefix, misses, far):
    for event, track, params, why in misses:
        print(f"{prefix}miss: event {event} track {track} {track_text(params)}: {why}")
    for event, road, index, off in far:
        print(f"{prefix}far off: event {event} road {road} combination {index} by "
              f"{off:.2f} LSB")


def targets(tally, prefix=""):
    found = tally["found"] / max(tally["covered"], 1)
    within = tally["within"] / max(tally["fits"], 1)
    return [
        (f"{prefix}found of covered", f"{found:.4f}", f">= {FOUND_TARGET}",
         found >= FOUND_TARGET),
        (f"{prefix}parameters within 1 LSB", f"{within:.5f}", f">= {AGREEMENT_TARGET}",
         within >= AGREEMENT_TARGET),
        (f"{prefix}parameters over 2 LSB off", f"{tally['far_off']}", f"<= {FAR_OFF_TARGET}",
         tally["far_off"] <= FAR_OFF_TARGET),
    ]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", type=Path, help="write the large build's test inputs here")
    parser.add_argument("--displaced-rtl", type=Path,
                        help="write the large build's test inputs of the displaced sample here")
    parser.add_argument("--filtered-rtl", type=Path,
                        help="write the large build's test inputs of the prompt sample with the "
                             "fine filter here")
    parser.add_argument("--rtl-events", type=int, default=RTL_EVENTS)
    parser.add_argument("--smoke", type=Path, help="write the small build's smoke inputs here")
    parser.add_argument("--cases-only", action="store_true", help="skip the NumPy study")
    args = parser.parse_args()
    start = time.time()

    maps = detector.build_module_map()
    map_table = detector.map_arrays(maps)
    prompt, constants = train(PROMPT, maps, map_table)
    if args.displaced_rtl or not args.cases_only:
        displaced, constants_5p = train(DISPLACED, maps, map_table)
    if args.rtl:
        note = f"dv/physics/tracker.py --rtl {args.rtl} --rtl-events {args.rtl_events}"
        write_rtl_cases(args.rtl, note, prompt, constants, args.rtl_events,
                        PATTERNS, COMB_CAP, keep_state=True)
    if args.displaced_rtl:
        note = (f"dv/physics/tracker.py --displaced-rtl {args.displaced_rtl} "
                f"--rtl-events {args.rtl_events}")
        write_rtl_cases(args.displaced_rtl, note, displaced, constants_5p, args.rtl_events,
                        PATTERNS, COMB_CAP, keep_state=True, comparison=constants)
    if args.filtered_rtl:
        note = (f"dv/physics/tracker.py --filtered-rtl {args.filtered_rtl} "
                f"--rtl-events {args.rtl_events}")
        write_rtl_cases(args.filtered_rtl, note, prompt, with_filter(constants),
                        args.rtl_events, PATTERNS, COMB_CAP, keep_state=True,
                        comparison=constants)
    if args.smoke:
        note = f"dv/physics/tracker.py --cases-only --smoke {args.smoke}"
        write_rtl_cases(args.smoke, note, prompt, constants, SMOKE_EVENTS,
                        SMALL_PATTERNS, SMALL_COMB_CAP, keep_state=False)
    if args.cases_only:
        return 0

    # all six layers, which also runs the left-out combinations
    check, filtered_check = evaluate(prompt, [constants, with_filter(constants)],
                                     events=CHECK_EVENTS, drop=False)
    report("six layers (no target)", check[0], CHECK_EVENTS)
    report("six layers, fine filter on (no target)", filtered_check[0], CHECK_EVENTS)

    unfiltered, filtered = evaluate(prompt, [constants, with_filter(constants)])
    tally, misses, far, residuals = unfiltered
    report("one layer dropped", tally, TEST_EVENTS)
    report_fit(tally, misses, residuals)
    print_misses("", misses, far)
    report("one layer dropped, fine filter on", filtered[0], TEST_EVENTS)
    report_filter(constants)
    report_fit(filtered[0], filtered[1], filtered[3])
    print_misses("filtered ", filtered[1], filtered[2])

    # displaced sample, with the prompt sets beside it
    five, four = evaluate(displaced, [constants_5p, constants])
    report("displaced, five-parameter sets, one layer dropped", five[0], TEST_EVENTS)
    report_fit(five[0], five[1], five[3])
    report_filter(constants_5p)
    report("displaced, four-parameter sets, one layer dropped (no target)", four[0], TEST_EVENTS)
    report_fit(four[0], four[1], four[3])
    print_misses("displaced ", five[1], five[2])

    results = (targets(tally) + targets(filtered[0], "filtered ")
               + targets(five[0], "displaced "))
    for name, value, target, ok in results:
        print(f"{name}: {value} (target {target}) {'PASS' if ok else 'FAIL'}")
    print(f"displaced found of covered with four-parameter sets: "
          f"{four[0]['found'] / max(four[0]['covered'], 1):.4f} (no target)")
    print(f"physics: {time.time() - start:.0f} s")
    return 0 if all(ok for *_, ok in results) else 1


if __name__ == "__main__":
    sys.exit(main())
