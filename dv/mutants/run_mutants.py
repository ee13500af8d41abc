#!/usr/bin/env python3
"""Plants each fault of the mutant table in a copy of the RTL and runs its test on it."""
import argparse
import collections
import concurrent.futures
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

MAX_WAIVED = 2
RUN_TIMEOUT = 120  # seconds of wall clock per build and per run
PROOF_TIMEOUT = 900  # seconds of wall clock per proof
PROVED = "eqy:"  # waiver column of a survivor that eqy proves equal to the RTL

# The RAM macros are black boxes, declared by the stubs that the Makefile writes. eqy splits the
# module into one partition for each bit of every matched net, and each partition costs a proof
# run of about a second, so the bits of a net are merged into one partition. Matched nets still
# bound the partitions, so every induction stays as local as before.
EQY_CONFIG = """[gold]
read_slang -D SYNTHESIS --empty-blackboxes --unroll-limit 100000 {stubs} -F {gold} --top {top}
prep -top {top}

[gate]
read_slang -D SYNTHESIS --empty-blackboxes --unroll-limit 100000 {stubs} -F {gate} --top {top}
prep -top {top}

[partition *]
merge * \\1

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != 8:
            sys.exit(f"{path}: cannot read the row '{line[:60]}'")
        rows.append(dict(zip(["id", "file", "line", "old", "new", "test", "class", "waiver"],
                             fields)))
    return rows


def read_manifest(path):
    tests = {}
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            tests[words[0]] = words
    return tests


def plant(row, rtl):
    """Applies the fault to the copy. Returns a note, or an error when the line is gone."""
    path = rtl.parent / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    matches = [index for index, text in enumerate(lines)
               if text.split("//", 1)[0].strip() == row["old"]]
    wanted = int(row["line"]) - 1
    if wanted not in matches:
        if len(matches) != 1:
            return None, "line gone"
        wanted = matches[0]
    lines[wanted] = lines[wanted].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return f"line {wanted + 1}", None


def seeds_of(text):
    seeds = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        seeds += [str(seed) for seed in range(int(low), int(high or low) + 1)]
    return seeds


def manifest_line(words, work, seed, simulator):
    """The test's own line, for this copy, one seed and one simulator."""
    name, filelist, top, _, _, build, *options = words
    kept = [f"timeout={RUN_TIMEOUT}"]
    for option in options:
        key = option.split("=", 1)[0]
        if key in ("args", simulator):
            kept.append(option)
    return " ".join([name, str(work / filelist), top, seed, simulator, build] + kept) + "\n"


def run_one(row, words, args):
    work = (args.out / "work" / row["id"]).resolve()
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree("rtl", work / "rtl")
    shutil.copytree("dv", work / "dv", ignore=shutil.ignore_patterns("mutants"))
    note, error = ("original RTL", None) if row["file"] is None else plant(row, work / "rtl")
    if error:
        return "error", error
    (work / "known_issues.rst").write_text("")
    # Seeds run one at a time, so that a kill at the first saves the rest
    results = []
    for seed in seeds_of(words[3]):
        (work / "tests.list").write_text(manifest_line(words, work, seed, args.simulator))
        command = [
            sys.executable, "dv/run_tests.py", "--manifest", str(work / "tests.list"),
            "--known-issues", str(work / "known_issues.rst"), "--rtl", str(work / "rtl"),
            "--out", str(work / "out"), "--jobs", "1",
            "--run", f"{args.simulator}={args.run}", "--build", f"{args.simulator}={args.build}"]
        output = subprocess.run(command, capture_output=True, text=True).stdout
        with (work / "runs.log").open("a") as log:
            log.write(output)
        run_id = f"{words[0]}-{args.simulator}-{seed} ("
        lines = [line for line in output.splitlines() if line.startswith(("PASS", "FAIL"))]
        if not lines or any(run_id not in line for line in lines):
            return "error", f"no result, see {work / 'runs.log'}"
        # The test runner's reason starts with "build" for a failed or stopped build and with
        # "run" for a run stopped by a limit
        if any(": build " in line for line in lines):
            return "no build", f"see {work / 'runs.log'}"
        kills = [line for line in lines if line.startswith("FAIL") and ": run " not in line]
        if kills:
            return "killed", f"{note}: {kills[0].split(': ', 1)[-1][:90]}"
        # A run cut by the wall clock is killed only by an error it logged before the cut
        log_path = work / "out" / f"{words[0]}-{args.simulator}-{seed}" / "run.log"
        caught = first_failure(log_path) if lines[0].startswith("FAIL") else None
        if caught:
            return "killed", f"{note}: before the time-out, {caught[:80]}"
        results += lines
    if any(line.startswith("FAIL") for line in results):
        return "survived", f"{note}: wall-clock time-out only, no kill"
    if row.get("waiver", "").startswith(PROVED):
        return prove(row, work, args), f"{note}: {len(results)} runs passed, see {work / 'eqy.log'}"
    return "survived", f"{note}: {len(results)} runs passed"


def first_failure(path):
    """The first line of a run log that fails a run, or None."""
    if not path.is_file():
        return None
    with path.open(errors="replace") as log:
        return next((line.strip() for line in log if run_tests.FAIL_LINE.search(line)), None)


def prove(row, work, args):
    """Equivalence of the mutated module with the original, by eqy. The whole file list is read,
    and only the mutated module and the modules below it are proved."""
    top = Path(row["file"]).stem
    config = work / "proof.eqy"
    config.write_text(EQY_CONFIG.format(gold=Path("rtl/eam.f").resolve(),
                                        gate=work / "rtl" / "eam.f", top=top,
                                        stubs=args.stubs.resolve()))
    try:
        done = subprocess.run([args.eqy, "-f", str(config)], cwd=work, capture_output=True,
                              text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        (work / "eqy.log").write_text("time-out\n")
        return "survived"
    (work / "eqy.log").write_text(done.stdout + done.stderr)
    return "proved" if done.returncode == 0 and "DONE (PASS" in done.stdout else "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--manifest", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--simulator", default="sim")
    parser.add_argument("--build", required=True, help="build-only command of the simulator")
    parser.add_argument("--run", required=True, help="run command of the simulator")
    parser.add_argument("--eqy", default="eqy", help="equivalence checker for proved survivors")
    parser.add_argument("--stubs", type=Path, required=True,
                        help="port declarations of the RAM macros")
    args = parser.parse_args()

    rows = read_table(args.table)
    tests = read_manifest(args.manifest)
    unknown = sorted({row["test"] for row in rows} - set(tests))
    if not rows or unknown:
        sys.exit(f"no rows in {args.table}" if not rows else f"unknown tests: {unknown}")

    # Each test first passes on the original RTL, or its mutants prove nothing
    baselines = [{"id": f"base_{name}", "file": None, "test": name}
                 for name in sorted({row["test"] for row in rows})]
    # Rows with a proof take longest, so they start first
    order = sorted(baselines + rows, key=lambda row: not row.get("waiver", "").startswith(PROVED))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(run_one, row, tests[row["test"]], args)
                   for row in order}
        verdicts = {key: future.result() for key, future in futures.items()}

    status = 0
    for base in baselines:
        verdict, detail = verdicts[base["id"]]
        if verdict != "survived":
            print(f"FAIL  {base['test']} does not pass on the original RTL ({verdict}, {detail})")
            status = 1

    # RESULTS
    lines = ["id\tfile\ttest\tclass\tverdict\twaived\tdetail"]
    per_test = collections.defaultdict(collections.Counter)
    counts = collections.Counter()
    for row in rows:
        verdict, detail = verdicts[row["id"]]
        waived = "yes" if row.get("waiver", "") and not row.get("waiver", "").startswith(PROVED) else ""
        key = "waived" if verdict == "survived" and waived else verdict
        per_test[row["test"]][key] += 1
        counts[key] += 1
        lines.append("\t".join([row["id"], row["file"], row["test"], row["class"], verdict,
                                waived, detail]))
        print(f"{verdict.upper():9} {row['id']} {row['file']}:{row['line']} {row['test']}"
              f"{' (waived)' if waived else ''}: {detail}")
    (args.out / "results.tsv").write_text("\n".join(lines) + "\n")

    print("\nunit        killed  proved  survived  waived  other")
    for test in sorted(per_test):
        count = per_test[test]
        other = sum(count.values()) - count["killed"] - count["proved"] - count["survived"] \
            - count["waived"]
        print(f"{test:10} {count['killed']:7} {count['proved']:6} {count['survived']:9}"
              f" {count['waived']:7} {other:6}")
    waivers = sum(1 for row in rows if row.get("waiver", "") and not row.get("waiver", "").startswith(PROVED))
    not_run = len(rows) - sum(counts[key] for key in ("killed", "proved", "survived", "waived"))
    print(f"\n{counts['killed']} killed, {counts['proved']} proved equivalent,"
          f" {counts['survived']} survived, {counts['waived']} waived,"
          f" {not_run} not run, of {len(rows)}")

    if counts["survived"]:
        print(f"FAIL  {counts['survived']} mutants survive, neither killed, proved nor waived")
        status = 1
    if waivers > MAX_WAIVED:
        print(f"FAIL  {waivers} waivers, at most {MAX_WAIVED} allowed")
        status = 1
    if not_run:
        print(f"FAIL  {not_run} rows not run: a row that does not build or whose line is gone"
              " is removed with a note and drawn again")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
