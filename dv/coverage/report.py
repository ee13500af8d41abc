#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import os
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

TARGET = 90.0
SIMULATORS = ("verilator",)
CASE_ITEM = re.compile(r'^\s*"(top_\w+)"\s*:', re.MULTILINE)
POINT = re.compile(r"^C '(.*)' (\d+)$")


# ============================================================================
# MANIFEST
# ============================================================================
def write_manifest(args):
    """The Verilator tests of the manifest. Tests that build alike share one build."""
    tests = []
    shared = {}
    tagged = []
    for line in args.tests.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if len(words) < 6 or "verilator" not in words[4].split(","):
            continue
        # A tagged test, or one whose Verilator runs are tagged, is left out of the default
        # run in Verilator, so it leaves no coverage data, but its top-level test still counts
        # as run in Verilator
        if any(word.startswith("tag=") or word.startswith("tag_sims=")
               and "verilator" in word.partition(":")[2].split(",") for word in words[6:]):
            tagged.append(line)
            continue
        options = [word for word in words[6:] if not word.startswith("sim=")]
        flags = tuple(option for option in options if option.startswith("verilator="))
        key = (words[1], words[2], words[5], flags)
        names = [option[7:] for option in options if option.startswith("shared=")]
        if names:
            shared.setdefault(key, names[0])
        tests.append((words[:4] + ["verilator", words[5]], options, key))

    lines = []
    for words, options, key in tests:
        if not any(option.startswith("shared=") for option in options):
            options.append("shared=" + shared.setdefault(key, words[0]))
        lines.append("  ".join(words + options))

    run_names = set(re.findall(r"\bargs=\S*\+TEST=(\w+)", "\n".join(lines + tagged)))
    cases = set()
    for name in args.testbench:
        cases |= set(CASE_ITEM.findall(name.read_text()))
    missing = sorted(cases - run_names)
    if missing:
        print(f"FAIL  top-level tests that no Verilator test of {args.tests} runs: "
              f"{', '.join(missing)}")
        return 1
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    return 0


# ============================================================================
# RUNS TO REDO
# ============================================================================
def stale(args):
    """Prints the tests of the manifest with a run whose data is missing or older than a source
    file, comma-separated."""
    problems = []
    tests = run_tests.read_manifest(args.manifest, SIMULATORS, problems)
    if problems or not tests:
        print("\n".join(problems) or f"no tests in {args.manifest}", file=sys.stderr)
        return 1
    files = [path for source in args.sources for path in [source, *source.rglob("*")]
             if path.is_file() and "__pycache__" not in path.parts]
    newest = max(path.stat().st_mtime for path in files)
    names = []
    for test in tests:
        for sim in test.simulators:
            for seed in test.seeds:
                folder = args.runs / f"{test.name}-{sim}-{seed}"
                files = [folder / "coverage.dat", folder / "verdict"]
                if not all(path.is_file() and path.stat().st_mtime > newest for path in files):
                    names.append(test.name)
    print(",".join(sorted(set(names))))
    return 0


# ============================================================================
# COVERAGE DATA
# ============================================================================
def read_points(path, root):
    """Sums every point over instances: (file, line, column, type, comment) -> count."""
    points = collections.Counter()
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = POINT.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: cannot read the point")
        keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
        source = os.path.normpath(keys.get("f", ""))
        if source.startswith(str(root) + os.sep):
            source = os.path.relpath(source, root)
        if keys.get("t") == "covergroup":
            # Ignored and illegal bins are listed apart and never count
            kind = "covergroup" if keys.get("bin_type", "") in ("", "default") else "excluded bin"
            key = (source, 0, 0, kind, keys["h"])
        else:
            key = (source, int(keys["l"]), int(keys.get("n", 0)), keys["t"], keys.get("o", ""))
        points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3 or not words[1].startswith(("ifdef:", "ifndef:", "function:", "match:")):
            raise ValueError(f"{path}:{number}: expected PATTERN REGION REASON")
        rules.append((words[0], words[1], words[2].strip()))
    return rules


def excluded_lines(text, region):
    """Line numbers of a conditional region (ifdef:MACRO, ifndef:MACRO), of the functions whose
    names match (function:REGEX) or of the lines that match (match:REGEX)."""
    kind, _, value = region.partition(":")
    lines = set()
    if kind == "match":
        pattern = re.compile(value)
        return {n for n, line in enumerate(text.splitlines(), 1) if pattern.search(line)}
    if kind == "function":
        start = re.compile(rf"\bfunction\b.*\b({value})\s*\(")
        inside = False
        for number, line in enumerate(text.splitlines(), 1):
            inside = inside or bool(start.search(line))
            if inside:
                lines.add(number)
                inside = not re.search(r"\bendfunction\b", line)
        return lines
    depth = 0
    for number, line in enumerate(text.splitlines(), 1):
        directive = line.split()[:2] if line.lstrip().startswith("`") else []
        if depth == 0:
            if directive == [f"`{kind}", value]:
                depth = 1
            continue
        if directive[:1] in (["`ifdef"], ["`ifndef"]):
            depth += 1
        elif directive[:1] == ["`endif"] or (depth == 1 and directive[:1] in (["`else"], ["`elsif"])):
            depth -= 1
            if depth == 0:
                continue
        lines.add(number)
    return lines


# ============================================================================
# REPORT
# ============================================================================
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    root = Path.cwd()
    out = args.out
    problems = []
    tests = run_tests.read_manifest(args.manifest, SIMULATORS, problems)
    if not tests:
        problems.append(f"no tests in {args.manifest}")

    # Every run leaves its data
    data_files = []
    for test in tests:
        for sim in test.simulators:
            for seed in test.seeds:
                run_id = f"{test.name}-{sim}-{seed}"
                path = args.runs / run_id / "coverage.dat"
                if path.is_file():
                    data_files.append(str(path))
                else:
                    problems.append(f"no coverage data from {run_id}")
                # A known failure still counts its coverage, as in the test run
                verdict = args.runs / run_id / "verdict"
                if not verdict.is_file():
                    problems.append(f"no verdict from {run_id}")
                elif verdict.read_text().strip() not in ("PASS", "KNOWN"):
                    problems.append(f"{run_id} failed, see {args.runs / run_id}")

    merged = out / "merged.dat"
    if data_files:
        for command in (["verilator_coverage", "--write", str(merged)] + data_files,
                        ["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)]):
            result = subprocess.run(command, capture_output=True, text=True)
            if result.returncode != 0:
                problems.append(f"{command[1]} exit {result.returncode}: {result.stderr.strip()}")
    if not merged.is_file():
        problems.append(f"no merged data {merged}")
        points = {}
    else:
        points = read_points(merged, root)

    rtl_files = sorted(os.path.relpath(path.resolve(), root) for path in args.rtl.glob("*.sv"))
    rules = read_exclusions(args.exclusions)

    # Points of the RTL, less the exclusions
    files = {name: {"line": [0, 0], "branch": [0, 0], "excluded": 0} for name in rtl_files}
    uncovered = collections.defaultdict(list)
    unused_rules = set(range(len(rules)))
    region_cache = {}
    for (source, line, _, kind, comment), count in sorted(points.items()):
        if source not in files or kind not in ("line", "branch"):
            continue
        skip = False
        for index, (pattern, region, _) in enumerate(rules):
            if not fnmatch.fnmatch(source, pattern):
                continue
            if (source, region) not in region_cache:
                region_cache[(source, region)] = excluded_lines(Path(source).read_text(), region)
            if line in region_cache[(source, region)]:
                unused_rules.discard(index)
                skip = True
        if skip:
            files[source]["excluded"] += 1
            continue
        files[source][kind][1] += 1
        if count:
            files[source][kind][0] += 1
        else:
            uncovered[source].append(f"{line} {kind} {comment}")

    for index in sorted(unused_rules):
        print(f"NOTE  exclusion {' '.join(rules[index][:2])} matches no point")

    # Per-file table
    # Verilator's line points are statement blocks and case items, its branch points the arms of
    # if, else and ?:. A point counts as covered if any instance hit it in any run.
    table = ["RTL line and branch coverage, in Verilator points summed over instances and runs",
             "",
             f"{'file':34} {'lines':>15} {'branches':>15} {'excluded':>9}"]
    totals = {"line": [0, 0], "branch": [0, 0]}
    for name, counts in files.items():
        cells = []
        for kind in ("line", "branch"):
            hit, total = counts[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(f"{hit:4}/{total:4} {percent(hit, total):5.1f}%" if total else f"{'-':>15}")
        table.append(f"{Path(name).name:34} {cells[0]:>15} {cells[1]:>15} {counts['excluded']:9}")
        # A module of instances and port connections alone has no points, but one with
        # statements and none has not been measured
        if not counts["line"][1] and not counts["branch"][1] and not counts["excluded"] \
                and re.search(r"^\s*(always\w*|assign)\b", Path(name).read_text(), re.MULTILINE):
            problems.append(f"no coverage points in {name}")

    table.append("")
    verdicts = []
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        value = percent(hit, total) if total else 0.0
        verdict = "PASS" if total and value >= TARGET else "FAIL"
        verdicts.append(verdict)
        table.append(f"TOTAL {kind:7} {hit}/{total} {value:.1f}%  {verdict} (target {TARGET:.0f}%)")

    # Cover points of the top-level testbench, every bin of which must be hit
    bins = {key[4]: count for key, count in points.items()
            if key[3] == "covergroup" and key[0].startswith(args.testbench)}
    excluded_bins = sorted(key[4] for key in points
                           if key[3] == "excluded bin" and key[0].startswith(args.testbench))
    groups = collections.defaultdict(lambda: [[], []])
    for name, count in sorted(bins.items()):
        group, _, bin_name = name.rpartition(".")
        groups[group.replace("__vlAnonCG_", "")][0 if count else 1].append(bin_name)
    cover = ["", "Cover points of the top-level testbench (bins hit / bins)", ""]
    for group, (hit, missed) in sorted(groups.items()):
        cover.append(f"{group:28} {len(hit):3}/{len(hit) + len(missed):3}")
        if missed:
            cover.append(f"    not hit: {' '.join(missed)}")
    if excluded_bins:
        cover.append(f"excluded in the covergroups: {' '.join(excluded_bins)}")
    hit_bins = sum(1 for count in bins.values() if count)
    bin_verdict = "PASS" if bins and hit_bins == len(bins) else "FAIL"
    verdicts.append(bin_verdict)
    cover.append(f"TOTAL bins {hit_bins}/{len(bins)} {percent(hit_bins, len(bins)):.1f}%  "
                 f"{bin_verdict} (target every bin)")
    if not bins:
        problems.append("no cover-point bins in the coverage data")

    # Uncovered points, for closing the gaps
    detail = ["Uncovered RTL points: line, type, kind of block"]
    for name in rtl_files:
        if uncovered[name]:
            detail.append(f"{name}: " + ", ".join(uncovered[name]))

    text = "\n".join(table + cover) + "\n"
    (out / "report.txt").write_text(text)
    (out / "uncovered.txt").write_text("\n".join(detail) + "\n")
    print(text)
    print("\n".join(detail))
    print(f"Annotated sources: {out / 'annotated'}")
    for problem in problems:
        print(f"FAIL  {problem}")
    return 1 if problems or "FAIL" in verdicts else 0


def main():
    parser = argparse.ArgumentParser(description="Builds the coverage manifest, lists the tests "
                                     "whose runs are missing or out of date, or merges and "
                                     "reports the coverage of the runs.")
    commands = parser.add_subparsers(dest="command", required=True)
    manifest = commands.add_parser("manifest")
    manifest.add_argument("--tests", type=Path, required=True)
    manifest.add_argument("--testbench", type=Path, nargs="+", required=True,
                          help="files of the top-level test cases")
    manifest.add_argument("--out", type=Path, required=True)
    redo = commands.add_parser("stale")
    redo.add_argument("--manifest", type=Path, required=True)
    redo.add_argument("--runs", type=Path, required=True)
    redo.add_argument("--sources", type=Path, nargs="+", required=True)
    summary = commands.add_parser("report")
    summary.add_argument("--manifest", type=Path, required=True)
    summary.add_argument("--runs", type=Path, required=True)
    summary.add_argument("--exclusions", type=Path, required=True)
    summary.add_argument("--rtl", type=Path, required=True)
    summary.add_argument("--testbench", default="dv/tb/", help="folder of the cover points")
    summary.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    return {"manifest": write_manifest, "stale": stale, "report": report}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
