#!/usr/bin/env python3
"""Draws RTL lines with shuf and appends one fault for each to the mutant table."""
import argparse
import collections
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

EXCLUDED = {"eam_pkg.sv", "eam_top.sv", "eam_ram_1p.sv", "eam_ram_1r1w.sv"}
HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that the mutant runner plants in a copy
# of rtl/ in the build folder, never in the product, to show that the named test catches it.
# Rows are added by draw_mutants.py and never redrawn. A row is removed only when its fault
# does not build or its line is gone, and the removal is noted below the draw that made it.
# A waiver gives the reason why a surviving fault is equivalent to the RTL.
"""
COLUMNS = ["id", "file", "line", "old", "new", "test", "class", "waiver"]

DECLARATION = re.compile(
    r"^(logic|wire|int|integer|bit|genvar|localparam|parameter|typedef|input|output|inout"
    r"|import|module|function|automatic|\w+_t\s|\w+_e\s)")
NOT_LOGIC = re.compile(r"i_rst_n\)|assert|assume|cover|\$error|\$fatal|\$display|\$info|:\s*g_\w+")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
RETURN = re.compile(r"^(\w+:\s*)?return\s")
ASSIGNMENT = re.compile(r"^(assign\s+)?[A-Za-z_][\w.\[\]:+\-\s']*?\s(<=|=)\s")

# Signal-name words that mark FSM, handshake, counter, pointer and enable logic
CONTROL_WORDS = {
    "state", "valid", "ready", "take", "en", "enable", "count", "counter", "cnt", "ptr",
    "pointer", "head", "tail", "full", "empty", "last", "busy", "done", "grant", "req",
    "ack", "stall", "flush", "pending", "credit", "level", "push", "pop", "fire", "sel",
    "start", "stop", "due", "idle", "hold", "open", "close", "abort", "write", "read",
    "wr", "rd", "advance", "free", "used", "next", "phase", "timer", "stubs",
    "oldest", "newest", "load", "ctrl", "control", "strobe", "inflight",
}
COMPARE = re.compile(r"==|!=|(?<![<=])<(?![<=])|(?<![-=>])>(?![>=])|<=|>=")


# ============================================================================
# FAULT OPERATORS
# ============================================================================
def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return None


def negate_condition(head, region, kind):
    if kind != "condition":
        return None
    start = region.index("(")
    end = matching_paren(region, start)
    if end is None:
        return None
    return head + region[:start] + "(!" + region[start:end + 1] + ")" + region[end + 1:]


def substitute(pattern, replacement):
    def operator(head, region, kind):
        new = re.sub(pattern, replacement, region, count=1)
        return head + new if new != region else None
    return operator


def drop_term(head, region, kind):
    new = re.sub(r"\s*(&&|\|\||\+)\s*!?[\w.]+(\[[\w:+\-]+\])*(?=\s*(&&|\|\||[);?]|$))", "",
                 region, count=1)
    if new == region:
        new = re.sub(r"!(?=[\w(])", "", region, count=1)
    return head + new if new != region else None


SAME = {"'0": {"0", "'0", "1'b0", "'b0"}, "'1": {"'1"}}


def stuck_at(value):
    def operator(head, region, kind):
        if region.strip() in SAME[value]:
            return None
        if kind == "assignment":
            return head + value + ";"
        if kind == "condition":
            start = region.index("(")
            end = matching_paren(region, start)
            if end is None:
                return None
            return head + region[:start] + "(1'b" + value[-1] + ")" + region[end + 1:]
        return None
    return operator


# Tried in this order, and each mutant takes one of those that fit, by its number
OPERATORS = [
    ("negate condition", negate_condition),
    ("&& to ||", substitute(r"&&", "||")),
    ("|| to &&", substitute(r"\|\|", "&&")),
    ("== to !=", substitute(r"==", "!=")),
    ("!= to ==", substitute(r"!=", "==")),
    ("< to <=", substitute(r"(?<![<=])<(?![<=])", "<=")),
    ("<= to <", substitute(r"(?<![<=])<=", "<")),
    ("> to >=", substitute(r"(?<![-=>])>(?![>=])", ">=")),
    (">= to >", substitute(r"(?<![>])>=", ">")),
    ("+1 to -1", substitute(r"\+(\s*)((\d+)?'[bdh])?1\b", r"-\g<1>\g<2>1")),
    ("-1 to +1", substitute(r"(?<![-\w])-(\s*)((\d+)?'[bdh])?1\b", r"+\g<1>\g<2>1")),
    ("+ to -", substitute(r"(?<=\s)\+(?=\s)", "-")),
    ("- to +", substitute(r"(?<=\s)-(?=\s)", "+")),
    ("constant bit flipped", substitute(r"1'b0|1'b1|'0\b|'1\b", lambda m: {
        "1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[m.group(0)])),
    ("drop a term", drop_term),
]
FALLBACKS = [("stuck at 0", stuck_at("'0")), ("stuck at 1", stuck_at("'1"))]


# ============================================================================
# CANDIDATE LINES
# ============================================================================
def file_list(path):
    """RTL files named by a -F list, recursively, as paths relative to the repository."""
    files = []
    for word in path.read_text().split():
        if word.startswith(("+", "-D", "-G")) or word == "-F":
            continue
        target = (path.parent / word).resolve()
        if target.suffix == ".f":
            files += file_list(target)
        else:
            files.append(target)
    return files


def tests_reaching(manifest, root):
    """Maps each RTL file to the first unit test whose list names it, else to the top-level
    test with the most seeds, because the first top-level test is the model's self-test."""
    unit, top, seeds = {}, None, {}
    for line in manifest.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        name, filelist, build = words[0], words[1], words[5]
        if build != "none":
            top = top or name
            continue
        count = sum(int(high or low) - int(low) + 1
                    for low, _, high in (part.partition("-") for part in words[3].split(",")))
        for path in file_list(root / filelist):
            if filelist.startswith("dv/tb/"):
                if count > seeds.get(path, (0, ""))[0]:
                    seeds[path] = (count, name)
            else:
                unit.setdefault(path, name)
    for path, (_, name) in seeds.items():
        unit.setdefault(path, name)
    return unit, top


def classify(head, region, kind):
    if kind == "condition" or COMPARE.search(region):
        return "control"
    words = [word for word in re.split(r"[^a-z]+", head.lower()) if word]
    hits = [name for name in CONTROL_WORDS for word in words
            if word == name or (len(name) > 3 and name in word)]
    return "control" if hits else "data"


def split_line(code):
    """Returns the part kept, the part the operators act on, and the kind of line."""
    if CONDITION.match(code):
        start = code.index("if")
        return code[:start], code[start:], "condition"
    match = RETURN.match(code)
    if match and code.endswith(";"):
        return code[:match.end()], code[match.end():], "return"
    match = ASSIGNMENT.match(code)
    if match and code.endswith(";") and code.count("(") == code.count(")"):
        return code[:match.end()], code[match.end():-1] + ";", "assignment"
    return None


def candidates(root, reach, top_test):
    found = []
    for path in sorted((root / "rtl").glob("eam_*.sv")):
        test = reach.get(path.resolve(), top_test)
        if path.name in EXCLUDED or test is None:
            continue
        in_checks = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            code = line.split("//", 1)[0].strip()
            if code.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            elif code.startswith("`endif"):
                in_checks = False
            if in_checks or not code or DECLARATION.match(code) or NOT_LOGIC.search(code):
                continue
            parts = split_line(code)
            if parts is None:
                continue
            head, region, kind = parts
            if kind == "assignment":
                region = region[:-1]
            faults = [(name, op(head, region, kind)) for name, op in OPERATORS]
            faults = [(name, new + (";" if kind == "assignment" else ""))
                      for name, new in faults if new]
            faults = [fault for index, fault in enumerate(faults)
                      if fault[1] not in [new for _, new in faults[:index]]]
            if not faults:
                faults = [(name, op(head, region, kind)) for name, op in FALLBACKS]
                faults = [(name, new) for name, new in faults if new]
            if faults:
                found.append((f"rtl/{path.name}", number, code, faults, test,
                              classify(head, region, kind)))
    return found


# ============================================================================
# DRAW
# ============================================================================
def shuffled(items, seed):
    """shuf with a random source made from the seed, so the draw is reproducible."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(hashlib.shake_256(f"eam-mutants-{seed}".encode()).digest(1 << 20))
        source.flush()
        text = "".join(f"{index}\n" for index in range(len(items)))
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input=text,
                               capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def lines_added_since(revision):
    """(path, line) of every RTL line that the working tree adds to the revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], check=True,
                          capture_output=True, text=True).stdout
    added = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            start, _, length = re.search(r"\+(\d+)(,(\d+))?", line).groups()
            for number in range(int(start), int(start) + int(length or 1)):
                added.add((path, number))
    return added


def line_present(root, row):
    """The runner's rule: the old text stands at its line, or once elsewhere in the file."""
    path = root / row[1]
    if not path.is_file():
        return False
    lines = [text.split("//", 1)[0].strip() for text in path.read_text().splitlines()]
    wanted = int(row[2]) - 1
    return (0 <= wanted < len(lines) and lines[wanted] == row[3]) or lines.count(row[3]) == 1


def draw(pool, seed, wants, taken, number):
    """Rows for each (class, test, count) of wants; a test of None takes lines of any unit."""
    added = []
    for wanted_class, wanted_test, count in wants:
        drawn = 0
        for path, line, old, faults, test, line_class in shuffled(
                [item for item in pool if item[5] == wanted_class
                 and wanted_test in (None, item[4])], seed):
            if drawn == count:
                break
            if (path, old) in taken:
                continue
            number += 1
            drawn += 1
            _, new = faults[number % len(faults)]
            added.append([f"m{number:02d}", path, str(line), old, new, test, line_class, ""])
            taken.add((path, old))
        if drawn < count:
            sys.exit(f"only {drawn} of {count} {wanted_class} lines left"
                     f" for {wanted_test or 'the units'}")
    return added


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--manifest", type=Path, default=Path("dv/tests.list"))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--data", type=int, default=0)
    parser.add_argument("--replace-gone", action="store_true",
                        help="remove the rows whose line is gone and draw as many of the same "
                        "unit and class")
    parser.add_argument("--reason", default="", help="why the lines are gone, for the notes")
    parser.add_argument("--files", default="",
                        help="comma-separated RTL file names that the draw keeps to, for the share "
                        "of a new feature")
    parser.add_argument("--new-since", default="",
                        help="git revision: the draw keeps to lines added after it, for the share "
                        "of a new feature spread over several files")
    args = parser.parse_args()

    root = Path.cwd()
    text = args.table.read_text() if args.table.exists() else ""
    rows = [line.split("\t") for line in text.splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[1], row[3]) for row in rows}
    number = max((int(row[0][1:]) for row in rows), default=0)
    # Removed rows keep their numbers, so that no id is given twice
    for removed in re.findall(r"^# removed m(\d+)", text, re.MULTILINE):
        number = max(number, int(removed))

    reach, top_test = tests_reaching(args.manifest, root)
    pool = candidates(root, reach, top_test)
    if args.files:
        kept = {f"rtl/{name}" for name in args.files.split(",")}
        pool = [item for item in pool if item[0] in kept]
    if args.new_since:
        added_lines = lines_added_since(args.new_since)
        pool = [item for item in pool if (item[0], item[1]) in added_lines]
    wants = [("control", None, args.control), ("data", None, args.data)]
    gone = [row for row in rows if args.replace_gone and not line_present(root, row)]
    if gone:
        # Each removed row stays as a note in its place, and its replacement is a new draw
        notes = {}
        for row in gone:
            notes["\t".join(row)] = (
                f"# removed {row[0]} ({row[1]}:{row[2]}, {row[3]} to {row[4]}): line gone"
                + (f", {args.reason}" if args.reason else ""))
        text = "".join(notes.get(line, line) + "\n" for line in text.splitlines())
        wants = collections.Counter((row[6], row[5]) for row in gone)
        wants = [(line_class, test, count) for (line_class, test), count in sorted(wants.items())]
    added = draw(pool, args.seed, wants, taken, number)

    if added:
        replaced = f" for {', '.join(row[0] for row in gone)}" if gone else ""
        control = sum(row[6] == "control" for row in added)
        among = f" of {args.files}" if args.files else ""
        among += f" added since {args.new_since}" if args.new_since else ""
        text = (text or HEADER + "\t".join(COLUMNS) + "\n") + (
            f"# draw seed {args.seed}{replaced}: {control} control, {len(added) - control} data,"
            f" from {len(pool)} candidate lines{among}\n")
        text += "".join("\t".join(row) + "\n" for row in added)
        args.table.write_text(text)
    print(f"removed {len(gone)} rows whose line is gone, added {len(added)} rows to {args.table}")


if __name__ == "__main__":
    main()
