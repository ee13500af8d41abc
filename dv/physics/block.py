import itertools

import numpy as np

LAYERS = 6
LAYER_CAP = 128
SUPERSTRIP_CAP = 8
ROAD_CAP = 256
USABLE_STUBS = 16
ROAD_COMB_CAP = 16
TRACK_CAP = 64
WILDCARD = 3
FIT_MAX = 131071
FIT_MIN = -131072
CHI2_MAX = 262143


# SUPERSTRIPS
def map_stubs(words, map_words):
    """Superstrip, fit coordinates and sector verdict of stub words on one layer."""
    module = (words >> 20) & 4095
    strip = (words >> 10) & 1023
    zstrip = (words >> 5) & 31
    entry = map_words[module]
    in_sector = (entry >> 47) & 1
    phi_low = (entry >> 37) & 1023
    phi_high = (entry >> 27) & 1023
    ss_base = (entry >> 17) & 1023
    phi_shift = (entry >> 14) & 7
    z_shift = np.minimum((entry >> 11) & 7, 5)
    phi_pos = (entry >> 5) & 63
    z_pos = entry & 31

    zbits = 5 - z_shift
    offset = np.maximum(strip - phi_low, 0)
    ss = ss_base + (((offset >> phi_shift) << zbits) | (zstrip >> z_shift))
    keep = (in_sector == 1) & (strip >= phi_low) & (strip <= phi_high) & (ss <= 1023)
    phi = (phi_pos << 10) | strip
    z = (z_pos << 5) | zstrip
    return ss, phi, z, keep


def superstrips_used(word):
    ss = word & 1023
    code = (word >> 10) & 3
    if code == 0:
        return [ss]
    if code == 1:
        return [ss & ~1, ss | 1]
    if code == 2:
        return [(ss & ~3) + i for i in range(4)]
    return []


class Layer:
    """Stubs stored on one layer for one event, numbered in storage order."""

    def __init__(self, words, truth, map_words, hot=None):
        words = np.asarray(words, dtype=np.int64)[:LAYER_CAP]
        truth = np.asarray(truth, dtype=np.int64)[:LAYER_CAP]
        ss, phi, z, keep = map_stubs(words, map_words)
        self.ss, self.phi, self.z, self.truth = [], [], [], []
        self.by_superstrip = {}
        self.capped = False
        seen = set()
        for i in np.flatnonzero(keep):
            if hot is not None and hot[ss[i]]:
                continue
            if words[i] in seen:
                continue
            seen.add(words[i])
            stored = self.by_superstrip.setdefault(int(ss[i]), [])
            if len(stored) == SUPERSTRIP_CAP:
                self.capped = True
                continue
            stored.append(len(self.ss))
            self.ss.append(int(ss[i]))
            self.phi.append(int(phi[i]))
            self.z.append(int(z[i]))
            self.truth.append(int(truth[i]))
        self.hit = np.zeros(1024, dtype=bool)
        self.hit[self.ss] = True

    def usable(self, pattern_word):
        stubs = []
        for ss in superstrips_used(pattern_word):
            stubs.extend(reversed(self.by_superstrip.get(ss, [])))
        return stubs[:USABLE_STUBS]


# MATCHING
class Bank:
    def __init__(self, words, loaded, patterns_per_bank=1024):
        self.words = np.asarray(words, dtype=np.int64)  # (patterns, 6)
        self.loaded = np.asarray(loaded, dtype=bool)
        self.patterns_per_bank = patterns_per_bank

    def match(self, layers, enabled, majority, bank_enable=None):
        ss = self.words & 1023
        code = (self.words >> 10) & 3
        matched = code == WILDCARD
        for layer, stubs in enumerate(layers):
            hit = stubs.hit
            coarse = [hit, hit.reshape(512, 2).any(1), hit.reshape(256, 4).any(1)]
            for level in range(3):
                rows = code[:, layer] == level
                matched[rows, layer] = coarse[level][ss[rows, layer] >> level]
        count = (matched & np.asarray(enabled)[None, :]).sum(1)
        flags = self.loaded & (count >= majority)
        if bank_enable is not None:
            banks = np.arange(len(flags)) // self.patterns_per_bank
            flags &= np.asarray(bank_enable)[banks]
        roads = np.flatnonzero(flags)
        return roads[:ROAD_CAP], matched[roads[:ROAD_CAP]], len(roads) > ROAD_CAP


# COMBINATIONS
def road_combinations(pattern, layers, enabled, majority):
    """Combinations of one road as (constant set, left out, stub numbers by layer).

    One combination past the cap is kept, so that the caller can see the cap.
    """
    usable = []
    for layer in range(LAYERS):
        word = int(pattern[layer])
        missing = not enabled[layer] or (word >> 10) & 3 == WILDCARD
        stubs = [] if missing else layers[layer].usable(word)
        usable.append(stubs)
    missing = [layer for layer in range(LAYERS) if not usable[layer]]
    if len(missing) >= 2:
        return None

    sequence = []
    present = [layer for layer in range(LAYERS) if usable[layer]]
    constant_set = 0 if not missing else 1 + missing[0]
    for pick in itertools.product(*(usable[layer] for layer in present)):
        sequence.append((constant_set, False, dict(zip(present, pick))))
        if len(sequence) > ROAD_COMB_CAP:
            break
    if not missing and majority < 6:
        for left_out in range(LAYERS):
            if len(sequence) > ROAD_COMB_CAP:
                break
            others = [layer for layer in present if layer != left_out]
            for pick in itertools.product(*(usable[layer] for layer in others)):
                sequence.append((1 + left_out, True, dict(zip(others, pick))))
                if len(sequence) > ROAD_COMB_CAP:
                    break
    return sequence[:ROAD_COMB_CAP + 1]


# FIT
def fit(coordinates, sets, coefficients, offsets, kinds=None):
    """The block's fixed-point fit. coordinates (n, 12), coefficients (7, 12, 12), offsets (7, 12).

    kinds holds the kind bit of each set (1 five-parameter). The parameters come back as five
    columns, of which the last is used only by five-parameter sets.
    """
    x = np.asarray(coordinates, dtype=np.int64)
    acc = offsets[sets] + np.einsum("nrj,nj->nr", coefficients[sets], x)
    v = np.clip((acc + 2048) >> 12, FIT_MIN, FIT_MAX)
    five = np.zeros(len(x), dtype=bool) if kinds is None else np.asarray(kinds, dtype=bool)[sets]
    chi2_four = np.minimum((v[:, 4:] ** 2).sum(1), CHI2_MAX)
    chi2_five = np.minimum((v[:, 5:] ** 2).sum(1), CHI2_MAX)
    return v[:, :5], np.where(five, chi2_five, chi2_four), five, v


# FINE FILTER
def filter_residuals(coordinates, sets, constants):
    """Residuals r (n, 12) of the fine filter. constants holds alpha, beta, gamma and window
    (7, 12), seeds (7, 2) and enable (7)."""
    x = np.asarray(coordinates, dtype=np.int64)
    rows = np.arange(len(x))[:, None]
    coordinate = np.arange(12)[None, :] & 1

    # seed fields 6 and 7 read the zero columns past the twelve coordinates
    padded = np.concatenate([x, np.zeros((len(x), 4), dtype=np.int64)], axis=1)
    seeds = constants["seeds"][sets]
    seed_a = padded[rows, 2 * seeds[:, :1] + coordinate]
    seed_b = padded[rows, 2 * seeds[:, 1:] + coordinate]
    acc = (constants["alpha"][sets] * seed_a + constants["beta"][sets] * seed_b
           + constants["gamma"][sets])
    return np.clip(x - ((acc + 2048) >> 12), FIT_MIN, FIT_MAX)


def filter_vetoes(coordinates, sets, used, constants, enabled):
    """Veto of each combination, with used (n, 6) marking the layers that it uses."""
    if not enabled:
        return np.zeros(len(coordinates), dtype=bool)
    residual = filter_residuals(coordinates, sets, constants)
    outside = (np.abs(residual) > constants["window"][sets]) & np.repeat(used, 2, axis=1)
    filtered = np.asarray(constants["enable"], dtype=bool)[sets]
    return filtered & outside.any(1)


# DUPLICATE REMOVAL
def remove_duplicates(tracks, threshold):
    """tracks in combination order, each a dict with chi2, road, left_out and stubs."""
    full_passed = {t["road"] for t in tracks if not t["left_out"]}
    kept = []
    capped = False
    for track in tracks:
        if track["left_out"] and track["road"] in full_passed:
            continue
        if threshold == 0:
            if len(kept) == TRACK_CAP:
                capped = True
            else:
                kept.append(track)
            continue
        shared = [shared_stubs(track, other) >= threshold for other in kept]
        if any(s and other["chi2"] <= track["chi2"] for s, other in zip(shared, kept)):
            continue
        kept = [other for s, other in zip(shared, kept) if not s]
        if len(kept) == TRACK_CAP:
            capped = True
            continue
        kept.append(track)
    return kept, capped


def shared_stubs(first, second):
    return sum(1 for layer, stub in first["stubs"].items() if second["stubs"].get(layer) == stub)


# EVENT
def run_event(bank, layers, valid, dead, majority, chi2_cut, dup_threshold, comb_cap,
              coefficients, offsets, kinds=None, chi2_cut_5p=CHI2_MAX, filter_constants=None,
              filter_enable=False):
    enabled = np.asarray(valid, dtype=bool) & ~np.asarray(dead, dtype=bool)
    roads, masks, road_capped = bank.match(layers, enabled, majority)

    combinations = []
    unfittable = 0
    road_comb_capped = False
    comb_capped = False
    for road in roads:
        sequence = road_combinations(bank.words[road], layers, enabled, majority)
        if sequence is None:
            unfittable += 1
            continue
        if len(sequence) > ROAD_COMB_CAP:
            road_comb_capped = True
            sequence = sequence[:ROAD_COMB_CAP]
        room = comb_cap - len(combinations)
        if len(sequence) > room:
            comb_capped = True
            sequence = sequence[:max(room, 0)]
        for index, (constant_set, left_out, stubs) in enumerate(sequence):
            combinations.append(dict(road=int(road), index=index, set=constant_set,
                                     left_out=left_out, stubs=stubs))

    status = dict(roads=len(roads), road_cap=road_capped, road_comb_cap=road_comb_capped,
                  comb_cap=comb_capped, track_cap=False, unfittable=unfittable, vetoed=0,
                  passing=0)
    if not combinations:
        return [], combinations, status

    x = np.zeros((len(combinations), 12), dtype=np.int64)
    for n, comb in enumerate(combinations):
        for layer, stub in comb["stubs"].items():
            x[n, 2 * layer] = layers[layer].phi[stub]
            x[n, 2 * layer + 1] = layers[layer].z[stub]
    sets = np.array([c["set"] for c in combinations])
    params, chi2, five, rows = fit(x, sets, coefficients, offsets, kinds)
    used = np.array([[layer in c["stubs"] for layer in range(LAYERS)] for c in combinations])
    vetoed = filter_vetoes(x, sets, used, filter_constants,
                           filter_enable and filter_constants is not None)
    status["vetoed"] = int(vetoed.sum())
    for n, comb in enumerate(combinations):
        count = 5 if five[n] else 4
        comb.update(x=x[n], params=params[n, :count], chi2=int(chi2[n]), five=bool(five[n]),
                    cut=chi2_cut_5p if five[n] else chi2_cut, rows=rows[n],
                    vetoed=bool(vetoed[n]))

    # A vetoed full combination does not count as passed for the left-out ones of its road
    passing = [c for c in combinations if c["chi2"] <= c["cut"] and not c["vetoed"]]
    status["passing"] = len(passing)
    kept, status["track_cap"] = remove_duplicates(passing, dup_threshold)
    return kept, combinations, status
