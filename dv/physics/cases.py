import pickle
import zlib

import numpy as np

import detector

# LOADER TARGETS
PATTERN = 0
MODULE_MAP = 1
HOT_STRIPS = 2
CONSTANTS = 3
FILTER = 4
FILTER_SEED_ENTRY = 12
HOT_WORDS = 16
KIND_BIT = 36  # of the group-3 beat of row 0

# REGISTERS
MAJORITY = 0x008
CHI2_CUT = 0x014
DUP_THRESHOLD = 0x018
CHI2_CUT_5P = 0x060
FILTER_CTRL = 0x064

# BEAT TYPES
HEADER, STUB, COUNT, CRC = range(4)
FIRST, SECOND, TRAILER = range(3)

# STATUS BITS
SUPERSTRIP_CAP = 6
ROAD_CAP = 7
ROAD_COMB_CAP = 8
COMB_CAP = 9
TRACK_CAP = 10
LINK_ERROR = 15

FIRST_ID = 1


# LOADER STREAM
def loader_beat(target, address, data):
    return (target << 124) | (address << 96) | data


def loader_beats(bank, patterns, maps, coefficients, offsets, kinds, filter_constants=None):
    """Module maps, clear hot-strip masks, fit constants with their kinds, the filter constants
    when given, and the first patterns of the bank."""
    beats = []
    for layer, entries in enumerate(maps):
        for module, word in sorted(entries.items()):
            beats.append(loader_beat(MODULE_MAP, (layer << 12) | module, word))
    for layer in range(detector.LAYERS):
        for word in range(HOT_WORDS):
            beats.append(loader_beat(HOT_STRIPS, (layer << 12) | word, 0))
    for constant_set in range(7):
        for row in range(12):
            address = (constant_set << 6) | (row << 2)
            for group in range(3):
                data = 0
                for i in range(4):
                    value = int(coefficients[constant_set, row, 4 * group + i])
                    data |= (value & 0x3FFFF) << (18 * i)
                beats.append(loader_beat(CONSTANTS, address | group, data))
            offset = int(offsets[constant_set, row]) & (2 ** 36 - 1)
            if row == 0:
                offset |= int(kinds[constant_set]) << KIND_BIT
            beats.append(loader_beat(CONSTANTS, address | 3, offset))
    if filter_constants is not None:
        beats.extend(filter_beats(filter_constants))
    for road in np.flatnonzero(bank.loaded[:patterns]):
        data = 1 << 72
        for layer in range(detector.LAYERS):
            data |= int(bank.words[road, layer]) << (12 * layer)
        beats.append(loader_beat(PATTERN, int(road), data))
    return beats


def filter_beats(table):
    beats = []
    for constant_set in range(7):
        for entry in range(12):
            data = (field(table["alpha"][constant_set, entry], 18)
                    | (field(table["beta"][constant_set, entry], 18) << 18)
                    | (field(table["gamma"][constant_set, entry], 36) << 36)
                    | (field(table["window"][constant_set, entry], 18) << 72))
            beats.append(loader_beat(FILTER, (constant_set << 4) | entry, data))
        seed_a, seed_b = (int(seed) for seed in table["seeds"][constant_set])
        data = seed_a | (seed_b << 3) | (int(table["enable"][constant_set]) << 6)
        beats.append(loader_beat(FILTER, (constant_set << 4) | FILTER_SEED_ENTRY, data))
    return beats


# LAYER STREAMS
def link_beats(event_id, words, corrupt):
    """Header, stubs, count and CRC of one layer. A corrupt CRC makes the layer invalid."""
    beats = [(HEADER, event_id)] + [(STUB, int(word)) for word in words] + [(COUNT, len(words))]
    crc = zlib.crc32(b"".join(data.to_bytes(4, "little") for _, data in beats))
    beats.append((CRC, crc ^ 1 if corrupt else crc))
    return beats


# TRACK STREAM
def field(value, width):
    return int(value) & ((1 << width) - 1)


def record_beats(track):
    params = [field(value, 18) for value in track["params"]]
    first = params[0] | (params[1] << 18) | (params[2] << 36)
    if track["five"]:
        first |= (((track["road"] >> 10) << 54) | (track["index"] << 58)
                  | (int(track["set"] != 0) << 62) | (1 << 63))
        second = params[3] | (field(track["chi2"], 18) << 18) | (params[4] << 36)
        return [(FIRST, first), (SECOND, second | ((track["road"] & 1023) << 54))]
    second = (params[3] | (field(track["chi2"], 18) << 18) | (track["road"] << 36)
              | (track["index"] << 50) | (track["set"] << 54))
    return [(FIRST, first), (SECOND, second)]


def trailer_beat(event_id, kept, combinations, status, layers, valid):
    bits = {
        SUPERSTRIP_CAP: any(layer.capped for layer in layers),
        ROAD_CAP: status["road_cap"],
        ROAD_COMB_CAP: status["road_comb_cap"],
        COMB_CAP: status["comb_cap"],
        TRACK_CAP: status["track_cap"],
        LINK_ERROR: not all(valid),
    }
    invalid = sum(1 << layer for layer in range(detector.LAYERS) if not valid[layer])
    word = (event_id | (len(kept) << 16) | (status["roads"] << 23) | (len(combinations) << 32)
            | (invalid << 42))
    for index, is_set in bits.items():
        word |= int(bool(is_set)) << (48 + index)
    return TRAILER, word


def event_id(number):
    return (FIRST_ID + number) & 0xFFFF


# FILES
def write(directory, note, loader, registers, events, expected, state=None):
    """Loader beats, register writes, layer beats and the model's track beats as text.

    Lines starting with // are comments. state, when given, keeps what the measurement
    needs in a pickle beside them.
    """
    directory.mkdir(parents=True, exist_ok=True)
    header = f"// Generated by {note}\n"
    with open(directory / "loader.hex", "w") as out:
        out.write(header + "// loader beat, 128 bits\n")
        out.writelines(f"{beat:032x}\n" for beat in loader)
    with open(directory / "registers.txt", "w") as out:
        out.write(header + "// address value\n")
        out.writelines(f"{address:03x} {value:08x}\n" for address, value in registers)
    with open(directory / "events.txt", "w") as out:
        out.write(header + "// event layer type last data\n")
        for number, layer_beats in enumerate(events):
            for layer, beats in enumerate(layer_beats):
                for kind, data in beats:
                    out.write(f"{number} {layer} {kind} {int(kind == CRC)} {data:08x}\n")
    with open(directory / "expected.txt", "w") as out:
        out.write(header + "// type data\n")
        out.writelines(f"{kind} {data:016x}\n" for kind, data in expected)
    if state is not None:
        with open(directory / "state.pkl", "wb") as out:
            pickle.dump(state, out)


def read_track_beats(path):
    """Taken track beats as (type, data); raises ValueError on a line that does not parse."""
    beats = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("//"):
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in ("0", "1", "2") or len(words[1]) != 16:
            raise ValueError(f"{path}:{number}: cannot read '{line}'")
        beats.append((int(words[0]), int(words[1], 16)))
    return beats
