#!/usr/bin/env python3
import argparse
import pickle
import sys
from pathlib import Path

import numpy as np

import block
import cases
import tracker

MIN_TRACKS = 200
VETO_COUNTER = 22


# TRACK STREAM
def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def decode_record(first, second):
    """Fields of a record. A five-parameter record carries only whether its set is not 0."""
    params = [signed(first, 18), signed(first >> 18, 18), signed(first >> 36, 18),
              signed(second, 18)]
    if first >> 63:
        return dict(five=True, params=params + [signed(second >> 36, 18)],
                    chi2=(second >> 18) & 0x3FFFF,
                    road=(((first >> 54) & 15) << 10) | ((second >> 54) & 1023),
                    index=(first >> 58) & 15, set=(first >> 62) & 1)
    return dict(five=False, params=params, chi2=(second >> 18) & 0x3FFFF,
                road=(second >> 36) & 0x3FFF, index=(second >> 50) & 15, set=(second >> 54) & 7)


def record_fields(track):
    """What a record of the model's track carries, in the form decode_record gives."""
    constant_set = int(track["set"] != 0) if track["five"] else track["set"]
    return (track["road"], track["index"], track["five"], constant_set, track["chi2"],
            *map(int, track["params"]))


def split_events(beats):
    """The taken beats as (trailer word, records) per event; raises ValueError when malformed."""
    events = []
    records = []
    first = None
    for number, (kind, data) in enumerate(beats):
        if kind == cases.FIRST and first is None:
            first = data
        elif kind == cases.SECOND and first is not None:
            records.append(decode_record(first, data))
            first = None
        elif kind == cases.TRAILER and first is None:
            if (data >> 16) & 127 != len(records):
                raise ValueError(f"trailer beat {number} counts {(data >> 16) & 127} tracks, "
                                 f"{len(records)} records came")
            events.append((data, records))
            records = []
        else:
            raise ValueError(f"track beat {number} of type {kind} out of order")
    if records or first is not None:
        raise ValueError("record beats after the last trailer")
    return events


# MEASUREMENT
class Tally:
    def __init__(self):
        self.covered = 0
        self.found = 0
        self.found_any = 0
        self.params = 0
        self.within = 0
        self.far_off = 0
        self.largest = 0.0
        self.largest_loaded = 0.0
        self.fakes = 0
        self.passing = 0
        self.vetoed = 0

    def add_fit(self, off, off_loaded):
        self.params += len(off)
        self.within += int((off <= 1).sum())
        self.far_off += int((off > 2).sum())
        self.largest = max(self.largest, float(off.max()))
        self.largest_loaded = max(self.largest_loaded, float(off_loaded.max()))

    def add_unknown_fit(self, count):
        self.params += count
        self.far_off += count
        self.largest = float("inf")


def loaded_offsets(comb, params, constants):
    """Distance in output LSBs from the float64 fit with the loaded constants."""
    count = len(params)
    coefficients = constants["coefficients"][comb["set"], :count]
    exact = (constants["offsets"][comb["set"], :count] + coefficients @ comb["x"]) / 4096
    return np.abs(np.asarray(params) - exact)


def measure(state, taken):
    bank = block.Bank(state["words"], state["loaded"])
    constants = state["constants"]
    comparison = state["comparison"]
    rtl = Tally()
    model = Tally()
    compared = Tally()
    lines = []
    disagreements = []
    equal_records = 0
    records_total = 0
    tracks_in_acceptance = 0

    # An event without its trailer has no records, so its tracks count as missed
    if len(taken) != len(state["events"]):
        disagreements.append(f"{len(taken)} trailers for {len(state['events'])} events")
    taken = taken + [(None, [])] * (len(state["events"]) - len(taken))
    for number, (event, (trailer, records)) in enumerate(zip(state["events"], taken)):
        if trailer is not None and trailer & 0xFFFF != cases.event_id(number):
            disagreements.append(f"event {number}: trailer ID 0x{trailer & 0xFFFF:04x}, "
                                 f"expected 0x{cases.event_id(number):04x}")
        layers = [block.Layer(words, truth, state["map_table"][layer])
                  for layer, (words, truth) in enumerate(event["streams"])]
        kept, combinations, status = tracker.run_model(bank, layers, event, constants,
                                                       state["comb_cap"])
        _, expected_trailer = cases.trailer_beat(cases.event_id(number), kept, combinations,
                                                 status, layers, event["valid"])
        if trailer is not None and trailer != expected_trailer:
            disagreements.append(f"event {number}: trailer 0x{trailer:016x}, "
                                 f"expected 0x{expected_trailer:016x}")

        # records against the model's combinations
        granted = {(comb["road"], comb["index"]): comb for comb in combinations}
        found_records = []
        for record in records:
            records_total += 1
            comb = granted.get((record["road"], record["index"]))
            if comb is None:
                disagreements.append(f"event {number}: record of road {record['road']} "
                                     f"combination {record['index']}, which the model does "
                                     f"not grant")
                rtl.add_unknown_fit(len(record["params"]))
                continue
            expected_fields = record_fields(comb)
            if expected_fields[2] != record["five"]:
                disagreements.append(f"event {number}: road {record['road']} combination "
                                     f"{record['index']} five-parameter mark expected "
                                     f"{int(expected_fields[2])} got {int(record['five'])}")
                rtl.add_unknown_fit(len(record["params"]))
                continue
            names = ["set", "chi2"] + [f"parameter {k}" for k in range(len(record["params"]))]
            got_fields = [record["set"], record["chi2"], *record["params"]]
            for name, expected, got in zip(names, expected_fields[3:], got_fields):
                if expected != got:
                    disagreements.append(f"event {number}: road {record['road']} combination "
                                         f"{record['index']} {name} expected {expected} got {got}")
            off = tracker.float_offsets(comb, record["params"], constants)
            rtl.add_fit(off, loaded_offsets(comb, record["params"], constants))
            for k in np.flatnonzero(off > 2):
                lines.append(f"far off: event {number} road {record['road']} combination "
                             f"{record['index']} parameter {k} by {off[k]:.2f} LSB")
            found_records.append(dict(record, stubs=comb["stubs"]))
        mine = [(r["road"], r["index"], r["five"], r["set"], r["chi2"], *r["params"])
                for r in records]
        theirs = [record_fields(t) for t in kept]
        equal_records += sum(1 for record in mine if record in theirs)
        if mine != theirs:
            disagreements.append(f"event {number}: {len(mine)} records, the model keeps "
                                 f"{len(theirs)}, {len(set(mine) ^ set(theirs))} differ")
        for track in kept:
            model.add_fit(tracker.float_offsets(track, track["params"], constants),
                          loaded_offsets(track, track["params"], constants))
        model.passing += status["passing"]
        model.vetoed += status["vetoed"]
        kept_compared = []
        if comparison is not None:
            kept_compared, _, status_compared = tracker.run_model(bank, layers, event,
                                                                  comparison, state["comb_cap"])
            compared.passing += status_compared["passing"]
            compared.vetoed += status_compared["vetoed"]

        # efficiency and fakes
        tracks_in_acceptance += int(event["accepted"].sum())
        truth = {track: tracker.truth_stubs(layers, event["valid"], track)
                 for track in np.flatnonzero(event["accepted"])}
        rtl.fakes += len(records) - len(found_records) + tracker.fakes(found_records, truth)
        model.fakes += tracker.fakes(kept, truth)
        compared.fakes += tracker.fakes(kept_compared, truth)
        for track in np.flatnonzero(event["accepted"]):
            stubs = truth[track]
            true_track = {"stubs": stubs}
            by_rtl = any(block.shared_stubs(r, true_track) >= 4 for r in found_records)
            by_model = any(block.shared_stubs(t, true_track) >= 4 for t in kept)
            by_compared = any(block.shared_stubs(t, true_track) >= 4 for t in kept_compared)
            rtl.found_any += by_rtl
            model.found_any += by_model
            compared.found_any += by_compared
            if not event["covered"][track]:
                continue
            rtl.covered += 1
            model.covered += 1
            compared.covered += 1
            rtl.found += by_rtl
            model.found += by_model
            compared.found += by_compared
            if not by_rtl:
                why = tracker.reason(bank, layers, event["valid"], stubs, combinations)
                lines.append(f"miss: event {number} track {track} "
                             f"{tracker.track_text(event['params'][track])}: {why}, "
                             f"{'found' if by_model else 'missed'} by the model")
    return (rtl, model, compared if comparison is not None else None, lines, disagreements,
            equal_records, records_total, tracks_in_acceptance)


# REPORT
def percent(part, whole):
    return f"{100 * part / whole:.2f}% ({part} of {whole})" if whole else "none"


def per_event(count, events):
    return f"{count / events:.3f} ({count} in {events} events)"


def read_counters(path):
    """Event counters that the test read at the end, by index; raises ValueError on a bad line."""
    counters = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("//"):
            continue
        words = line.split()
        if len(words) != 2 or not all(word.isdigit() for word in words):
            raise ValueError(f"{path}:{number}: cannot read '{line}'")
        counters[int(words[0])] = int(words[1])
    return counters


def main():
    parser = argparse.ArgumentParser(
        description="Efficiency and fit agreement of the block's track records")
    parser.add_argument("--cases", type=Path, required=True, help="folder of tracker.py --rtl")
    parser.add_argument("--beats", type=Path, required=True, help="track beats of the run")
    args = parser.parse_args()

    try:
        with open(args.cases / "state.pkl", "rb") as source:
            state = pickle.load(source)
        taken = split_events(cases.read_track_beats(args.beats))
        counter_file = args.beats.parent / "event_counters.txt"
        counters = read_counters(counter_file) if counter_file.exists() else {}
    except (OSError, ValueError, pickle.UnpicklingError, KeyError) as error:
        print(f"physics on the RTL ({args.cases}): no figures, {error}")
        print("found of covered (RTL): none (target >= 0.95) FAIL")
        return 1

    rtl, model, compared, lines, disagreements, equal, total, accepted = measure(state, taken)
    events = len(state["events"])
    filtered = state["constants"].get("filter_on", False)
    label = "RTL" if state["sample"] == tracker.PROMPT.name else f"RTL, {state['sample']}"
    if filtered:
        label += ", filtered"
    vetoed = counters.get(VETO_COUNTER)
    if vetoed is not None and vetoed != model.vetoed:
        disagreements.append(f"event counter {VETO_COUNTER} is {vetoed}, the model vetoes "
                             f"{model.vetoed}")
    print(f"{label} run: {events} events of {tracker.TRACKS_PER_EVENT} tracks, {accepted} in "
          f"acceptance, {rtl.covered} covered by the {int(state['loaded'].sum())} patterns "
          f"loaded, {total} records in {len(taken)} trailers")
    for line in lines:
        print(line)
    for line in disagreements:
        print(f"disagreement: {line}")

    print(f"{'figure':<40} {'RTL':<30} {'NumPy model, same events':<30}")
    rows = [
        ("covered tracks found", percent(rtl.found, rtl.covered),
         percent(model.found, model.covered)),
        ("tracks in acceptance found", percent(rtl.found_any, accepted),
         percent(model.found_any, accepted)),
        ("parameters within 1 LSB", percent(rtl.within, rtl.params),
         percent(model.within, model.params)),
        ("parameters over 2 LSB off", f"{rtl.far_off}", f"{model.far_off}"),
        ("largest difference (LSB)", f"{rtl.largest:.3f}", f"{model.largest:.3f}"),
        ("largest, loaded constants (LSB)", f"{rtl.largest_loaded:.3f}",
         f"{model.largest_loaded:.3f}"),
        ("records equal to the model's", f"{equal} of {total}", ""),
        ("fake tracks per event", per_event(rtl.fakes, events), per_event(model.fakes, events)),
        ("passing tracks per event", "", per_event(model.passing, events)),
        ("vetoed combinations per event",
         "not read" if vetoed is None else per_event(vetoed, events),
         per_event(model.vetoed, events)),
    ]
    if compared is not None and filtered:
        rows += [
            ("covered found, filter off", "", percent(compared.found, compared.covered)),
            ("tracks in acceptance found, filter off", "",
             percent(compared.found_any, accepted)),
            ("fake tracks per event, filter off", "", per_event(compared.fakes, events)),
            ("passing tracks per event, filter off", "", per_event(compared.passing, events)),
        ]
    elif compared is not None:
        rows.append(("covered found, four-parameter sets", "",
                     percent(compared.found, compared.covered)))
    for name, mine, theirs in rows:
        print(f"{name:<40} {mine:<30} {theirs:<30}")

    found = rtl.found / rtl.covered if rtl.covered else None
    within = rtl.within / rtl.params if rtl.params else None
    results = [
        (f"found of covered ({label})", found, f">= {tracker.FOUND_TARGET}",
         found is not None and found >= tracker.FOUND_TARGET),
        (f"parameters within 1 LSB ({label})", within, f">= {tracker.AGREEMENT_TARGET}",
         within is not None and within >= tracker.AGREEMENT_TARGET),
        (f"parameters over 2 LSB off ({label})", rtl.far_off if rtl.params else None,
         f"<= {tracker.FAR_OFF_TARGET}", rtl.params > 0 and rtl.far_off <= tracker.FAR_OFF_TARGET),
    ]
    if filtered:
        results.append((f"vetoed combinations, event counter {VETO_COUNTER} ({label})", vetoed,
                        f"== {model.vetoed}, the model's", vetoed == model.vetoed))
    for name, value, target, ok in results:
        shown = "none" if value is None else f"{value:.5f}" if isinstance(value, float) else value
        print(f"{name}: {shown} (target {target}) {'PASS' if ok else 'FAIL'}")
    if accepted < MIN_TRACKS:
        print(f"sample: {accepted} tracks in acceptance, fewer than {MIN_TRACKS} FAIL")
    return 0 if all(ok for *_, ok in results) and accepted >= MIN_TRACKS else 1


if __name__ == "__main__":
    sys.exit(main())
