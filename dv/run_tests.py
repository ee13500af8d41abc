#!/usr/bin/env python3
import argparse
import fnmatch
import heapq
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

BUILDS = ("large", "small", "none")
PASS_LINE = re.compile(r"\bTEST PASSED\b")
FAIL_LINE = re.compile(
    r"\bTEST FAILED\b"
    r"|^\s*(\[[^\]]*\]\s*)?%?(Error|ERROR|Fatal|FATAL)\b"
    r"|:\s*(?i:error|fatal)\s*:"
    r"|\b[Aa]ssertion\b.*\b(?i:fail)"
)
DEFAULT_TIMEOUT = 1200  # seconds of wall clock per run
BUILD_CAP_FACTOR = 8  # a build's wall clock limit, in timeouts
BUILD_STALL = 900  # seconds a build may go without output, a changed file or CPU time
POLL = 5
# Runs give way to builds, whose end frees every run that waits on them, and the other builds
# give way to the lead build, which holds back the longest runs
RUN_NICENESS = 5
BUILD_NICENESS = 3
TIMES = "times.txt"  # seconds of each build and run of the last runs, in the output folder

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class Test:
    def __init__(self, name, filelist, top, seeds, simulators, build, options):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.seeds = seeds
        self.simulators = simulators
        self.build = build
        self.timeout = DEFAULT_TIMEOUT
        self.flags = {}
        self.args = []
        self.shared = name
        self.tags = []
        self.tagged_seeds = {}  # tag: seeds that run only with it
        self.tagged_sims = {}  # tag: simulators that run the test only with it
        for option in options:
            key, _, value = option.partition("=")
            if key == "tag":
                self.tags = value.split(",")
            elif key == "tag_seeds":
                tag, _, seeds = value.partition(":")
                if not tag:
                    raise ValueError("tag_seeds needs TAG:SEEDS")
                self.tagged_seeds.setdefault(tag, []).extend(parse_seeds(seeds))
            elif key == "tag_sims":
                tag, _, sims = value.partition(":")
                if not tag or not sims:
                    raise ValueError("tag_sims needs TAG:SIM,SIM")
                self.tagged_sims.setdefault(tag, []).extend(sims.split(","))
            elif key == "timeout":
                self.timeout = int(value)
            elif key == "args":
                self.args = value.split(",")
            elif key == "shared":
                self.shared = value
            else:
                self.flags[key] = value.split(",")


def parse_seeds(text):
    seeds = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        seeds.extend(range(int(low), int(high or low) + 1))
    if not seeds or min(seeds) < 1:
        raise ValueError("seeds start at 1")
    return seeds


def read_manifest(path, simulators, problems):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path}:{number}"
        try:
            name, filelist, top, seeds, sims, build, *options = words
            test = Test(name, filelist, top, parse_seeds(seeds), sims.split(","), build, options)
        except ValueError as error:
            problems.append(f"{where}: cannot read the line ({error})")
            continue
        unknown = [sim for sim in test.simulators if sim not in simulators]
        unknown += [key for key in test.flags if key not in simulators]
        tagged_sims = {sim for sims in test.tagged_sims.values() for sim in sims}
        if unknown:
            problems.append(f"{where}: unknown simulator {', '.join(unknown)}")
        elif not tagged_sims <= set(test.simulators):
            problems.append(f"{where}: a tagged simulator of {test.name} is not among its own")
        elif tagged_sims and tagged_sims >= set(test.simulators):
            problems.append(f"{where}: every simulator of {test.name} is tagged, use tag=")
        elif test.build not in BUILDS:
            problems.append(f"{where}: build must be one of {', '.join(BUILDS)}")
        elif any(set(test.seeds) & set(seeds) for seeds in test.tagged_seeds.values()):
            problems.append(f"{where}: a seed of {test.name} is also tagged")
        elif any(test.name == other.name for other in tests):
            problems.append(f"{where}: test {test.name} is listed twice")
        elif any(test.shared == other.shared and (test.filelist, test.top, test.build, test.flags)
                 != (other.filelist, other.top, other.build, other.flags) for other in tests):
            problems.append(f"{where}: test {test.name} shares a build with a different one")
        else:
            # Tests that build alike share one build, named or not
            if not any(option.startswith("shared=") for option in options):
                test.shared = next((other.shared for other in tests
                                    if (test.filelist, test.top, test.build, test.flags)
                                    == (other.filelist, other.top, other.build, other.flags)),
                                   test.shared)
            tests.append(test)
    return tests


def read_known_issues(path):
    """Test names in the first column of the table, written as ``name``, with a reason beside."""
    return set(re.findall(r"^``([^`\s]+)``\s{2,}\S", path.read_text(), re.MULTILINE))


def newest_change(folder):
    newest = 0.0
    for path, _, names in os.walk(folder):
        for name in names:
            try:
                newest = max(newest, os.stat(os.path.join(path, name)).st_mtime)
            except FileNotFoundError:
                pass
    return newest


def session_cpu(session):
    """CPU clock ticks of each live process of a session."""
    ticks = {}
    for entry in os.scandir("/proc"):
        if not entry.name.isdigit():
            continue
        try:
            with open(f"/proc/{entry.name}/stat") as stat:
                fields = stat.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            ticks[entry.name] = int(fields[11]) + int(fields[12])
    return ticks


def run_command(command, cwd, log_path, limit, stall=None, niceness=0):
    """Returns the exit code and None, or None and the limit that ended the command.

    The command is ended after limit seconds of wall clock, and, where stall is given, once
    for stall seconds its log and the files under cwd have not changed and its processes have
    used no CPU time. A compiler can work on one large file for many minutes without writing.
    """
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        start = time.monotonic()
        process = subprocess.Popen(
            ["nice", "-n", str(niceness), "bash", "-c", command], cwd=cwd, stdout=log,
            stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, start_new_session=True)
        last_change = newest_change(cwd)
        last_ticks = {}
        last_progress = start
        reason = None
        while reason is None:
            try:
                return process.wait(timeout=POLL), None
            except subprocess.TimeoutExpired:
                pass
            now = time.monotonic()
            if now - start >= limit:
                reason = f"ran past its limit of {limit} s of wall clock"
            elif stall is not None:
                change = newest_change(cwd)
                ticks = session_cpu(process.pid)
                busy = any(count > last_ticks.get(pid, 0) for pid, count in ticks.items())
                if change != last_change or busy:
                    last_progress = now
                elif now - last_progress >= stall:
                    reason = (f"made no progress for {stall} s (no output, no file changed in"
                              f" {cwd} and no CPU time used) after {now - start:.0f} s")
                last_change = change
                last_ticks = ticks
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        log.write(f"\nKilled: {reason}\n")
        return None, reason


def log_verdict(log_path):
    passed = False
    for line in log_path.read_text(errors="replace").splitlines():
        if FAIL_LINE.search(line):
            return f"log line: {line.strip()[:100]}"
        passed = passed or bool(PASS_LINE.search(line))
    return None if passed else "no TEST PASSED line"


def read_times(path):
    times = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) == 2:
                try:
                    times[words[0]] = float(words[1])
                except ValueError:
                    pass
    return times


def write_times(path, times):
    path.write_text("".join(f"{key} {seconds:.1f}\n" for key, seconds in sorted(times.items())))


def fill(template, fields):
    for key, value in fields.items():
        template = template.replace("{" + key + "}", value)
    return template


def main():
    parser = argparse.ArgumentParser(
        description="Runs the test manifest on each simulator and seed and counts the results.")
    parser.add_argument("--manifest", type=Path, required=True)
    parser.add_argument("--known-issues", type=Path, required=True)
    parser.add_argument("--rtl", type=Path, required=True, help="folder of the build file lists")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--run", action="append", default=[], metavar="SIM=COMMAND",
                        help="a simulator's run command: {files} {top} {seed} {flags} {args} {objdir}")
    parser.add_argument("--build", action="append", default=[], metavar="SIM=COMMAND",
                        help="build command of a simulator that builds once for all seeds:"
                        " {files} {top} {flags} {objdir} {jobs}")
    parser.add_argument("--build-jobs", type=int, default=4,
                        help="compile jobs of each build but the lead build, which takes --jobs")
    parser.add_argument("--only", default="", metavar="NAME,NAME",
                        help="run only these tests of the manifest (shell patterns)")
    parser.add_argument("--sims", default="", metavar="SIM,SIM",
                        help="run only on these simulators")
    parser.add_argument("--tags", default="", metavar="TAG,TAG",
                        help="also run the tests that carry one of these tags")
    args = parser.parse_args()

    run_commands = dict(item.split("=", 1) for item in args.run)
    build_commands = dict(item.split("=", 1) for item in args.build)
    problems = []
    tests = []
    known = set()
    for path in (args.manifest, args.known_issues):
        if not path.is_file():
            problems.append(f"missing file {path}")
    if not problems:
        tests = read_manifest(args.manifest, run_commands, problems)
        if args.only:
            patterns = args.only.split(",")
            tests = [test for test in tests
                     if any(fnmatch.fnmatchcase(test.name, pattern) for pattern in patterns)]
            if not tests:
                problems.append(f"no test of {args.manifest} matches {args.only}")
        chosen_tags = set(args.tags.split(",")) - {""}
        for test in [test for test in tests if test.tags and not chosen_tags & set(test.tags)]:
            say(f"NOTE  {test.name} left out, it runs with tag {' or '.join(test.tags)}")
            tests.remove(test)
        for test in tests:
            for tag, seeds in test.tagged_seeds.items():
                if tag in chosen_tags:
                    test.seeds += [seed for seed in seeds if seed not in test.seeds]
                else:
                    say(f"NOTE  {test.name} seed{'s' if len(seeds) > 1 else ''}"
                        f" {','.join(map(str, seeds))} left out, it runs with tag {tag}")
            for tag, sims in test.tagged_sims.items():
                if tag not in chosen_tags:
                    test.simulators = [sim for sim in test.simulators if sim not in sims]
                    say(f"NOTE  {test.name} in {','.join(sims)} left out, it runs there with"
                        f" tag {tag}")
        if args.sims:
            chosen = args.sims.split(",")
            for test in tests:
                test.simulators = [sim for sim in test.simulators if sim in chosen]
        known = read_known_issues(args.known_issues)
        if not tests and not problems:
            problems.append(f"no tests in {args.manifest}")
    if not args.only:
        for name in sorted(known - {test.name for test in tests}):
            say(f"NOTE  known issue {name} names no test of the manifest")

    missing_tools = {}
    for sim, command in list(run_commands.items()) + list(build_commands.items()):
        tool = shlex.split(command)[0] if command.strip() else ""
        if "{" not in tool and shutil.which(tool) is None:
            missing_tools[sim] = tool

    root = Path.cwd()
    args.out.mkdir(parents=True, exist_ok=True)
    results = []
    results_lock = threading.Lock()

    def files_of(test):
        files = []
        if test.build != "none":
            files.append((root / args.rtl / f"build_{test.build}.f").resolve())
        files.append((root / test.filelist).resolve())
        return files

    def setup_error(test, sim):
        if sim in missing_tools:
            return f"missing tool {missing_tools[sim]}"
        missing = [str(path) for path in files_of(test) if not path.is_file()]
        return f"missing file {', '.join(missing)}" if missing else None

    def fields_of(test, sim, seed, objdir, jobs=1):
        return {
            "jobs": str(jobs),
            "files": " ".join(f"-F {shlex.quote(str(path))}" for path in files_of(test)),
            "top": test.top,
            "seed": str(seed),
            "flags": " ".join(shlex.quote(flag) for flag in test.flags.get(sim, [])),
            "args": " ".join(shlex.quote(arg.replace("{root}", str(root))) for arg in test.args),
            "objdir": shlex.quote(str(objdir)),
        }

    def build(test, sim):
        build_id = f"{test.shared}-{sim}-build"
        lead = (test.shared, sim) == lead_build
        jobs = max(1, args.jobs if lead else min(args.build_jobs, args.jobs))
        objdir = (args.out / build_id).resolve()
        error = setup_error(test, sim)
        if error:
            return error
        shutil.rmtree(objdir, ignore_errors=True)
        objdir.mkdir(parents=True)
        log_path = objdir / "build.log"
        command = fill(build_commands[sim], fields_of(test, sim, 0, objdir, jobs))
        start = time.monotonic()
        code, limit = run_command(command, objdir, log_path, test.timeout * BUILD_CAP_FACTOR,
                                  BUILD_STALL, niceness=0 if lead else BUILD_NICENESS)
        seconds = time.monotonic() - start
        if code is None:
            return f"build {limit}, see {log_path}"
        if code != 0:
            return f"build exit {code}, see {log_path}"
        say(f"NOTE  build {build_id} ended after {seconds:.1f} s")
        with results_lock:
            measured[build_id] = seconds
        return None

    def run(test, sim, seed, build_error):
        run_id = f"{test.name}-{sim}-{seed}"
        folder = (args.out / run_id).resolve()
        objdir = (args.out / f"{test.shared}-{sim}-build").resolve()
        start = time.monotonic()
        error = build_error if sim in build_commands else setup_error(test, sim)
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        if not error:
            log_path = folder / "run.log"
            command = fill(run_commands[sim], fields_of(test, sim, seed, objdir))
            code, limit = run_command(command, folder, log_path, test.timeout,
                                      niceness=RUN_NICENESS)
            if code is None:
                error = f"run {limit}"
            elif code != 0:
                error = f"exit {code}"
            else:
                error = log_verdict(log_path)
            if error:
                error += f", see {log_path}"
        seconds = time.monotonic() - start
        is_known = test.name in known
        if error is None:
            verdict = "PASS"
            if is_known:
                say(f"PASS  {run_id} ({seconds:.1f} s), listed as a known issue but passes")
            else:
                say(f"PASS  {run_id} ({seconds:.1f} s)")
        else:
            verdict = "KNOWN" if is_known else "FAIL"
            say(f"{verdict:5} {run_id} ({seconds:.1f} s): {error}")
        (folder / "verdict").write_text(verdict + "\n")
        with results_lock:
            results.append(verdict)
            if error is None or is_known:
                measured[run_id] = seconds

    for problem in problems:
        say(f"FAIL  {problem}")

    # ORDER
    # Builds start first, because the runs of each wait for it, and then the heaviest runs, so
    # that the last to end are short. A run's class is the longest timeout among the tests of its
    # file list, twice that for a simulator that builds apart, because those runs can start only
    # once a long build has ended and the large build's are among the longest. Within its class a
    # run weighs its time in the last run, or else the time of the same test on another seed or
    # simulator.
    last_times = read_times(args.out / TIMES)
    measured = {}
    scale = {}
    for test in tests:
        scale[test.filelist] = max(scale.get(test.filelist, 0), test.timeout)

    def run_class(test, sim):
        return scale[test.filelist] * (2 if sim in build_commands else 1)

    def run_weight(test, sim, seed):
        seconds = last_times.get(f"{test.name}-{sim}-{seed}")
        if seconds is None:
            with results_lock:
                known_times = {**last_times, **measured}
            siblings = [known_times.get(f"{test.name}-{other}-{number}", 0.0)
                        for other in test.simulators for number in test.seeds]
            seconds = max(siblings, default=0.0)
        return (0, run_class(test, sim), seconds)

    build_runs = {}
    for test in tests:
        for sim in test.simulators:
            for seed in test.seeds:
                key = (test.shared, sim) if sim in build_commands else None
                build_runs.setdefault(key, []).append((test, sim, seed))
    builds = [key for key in build_runs if key]

    ready = []
    order = iter(range(1 << 62))
    remaining = sum(len(runs) for runs in build_runs.values()) + len(builds)
    crashes = []
    queue_lock = threading.Condition()

    def queue(weight, action):
        with queue_lock:
            heapq.heappush(ready, (tuple(-part for part in weight), next(order), action))
            queue_lock.notify()

    # A run is queued once its build has ended, so that no worker waits on a slow build while
    # other runs could go. It is weighed then, so that it can take the times of this run.
    def queue_runs(key, build_error):
        for test, sim, seed in build_runs.get(key, []):
            queue(run_weight(test, sim, seed),
                  lambda test=test, sim=sim, seed=seed: run(test, sim, seed, build_error))

    def build_and_queue(test, sim):
        error = f"build stopped by a runner error, see {args.out}"
        try:
            error = build(test, sim)
        finally:
            queue_runs((test.shared, sim), error)

    # The lead build is the first to start. It takes a compile job for each of the runner's
    # jobs and the CPU ahead of the other builds, because its runs are the longest and the
    # last to start.
    build_weights = {}
    for key in builds:
        runs = build_runs[key]
        test, sim, _ = runs[0]
        build_weights[key] = (1, max(run_class(*run[:2]) for run in runs),
                              last_times.get(f"{test.shared}-{sim}-build", 0.0), len(runs))
    lead_build = max(builds, key=lambda key: build_weights[key], default=None)
    for key in builds:
        test, sim, _ = build_runs[key][0]
        queue(build_weights[key], lambda test=test, sim=sim: build_and_queue(test, sim))
    queue_runs(None, None)

    def worker():
        nonlocal remaining
        while True:
            with queue_lock:
                queue_lock.wait_for(lambda: ready or remaining == 0)
                if not ready:
                    return
                action = heapq.heappop(ready)[-1]
            try:
                action()
            except Exception as error:
                with results_lock:
                    crashes.append(f"runner error: {error!r}")
                say(f"FAIL  runner error: {error!r}")
            with queue_lock:
                remaining -= 1
                queue_lock.notify_all()

    workers = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    write_times(args.out / TIMES, {**last_times, **measured})

    passed = results.count("PASS")
    failed = results.count("FAIL") + len(problems) + len(crashes)
    known_failed = results.count("KNOWN")
    print(f"{passed} passed, {failed} failed, {known_failed} known", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
