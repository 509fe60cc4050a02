#!/usr/bin/env python3

import argparse
import concurrent.futures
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

BUILD_TIMEOUT = 3600
LOG_LIMIT = 64 << 20  # bytes kept of one run's output
PASS_LINE = re.compile(r"^\s*TEST PASSED\b", re.MULTILINE)
FAIL_LINE = re.compile(r"^\s*TEST FAILED\b", re.MULTILINE)
# Error lines of both simulators. Verilator goes on past $error under +verilator+error+limit,
# so a run whose log holds one fails whatever its exit code and verdict line say.
ERROR_LINE = re.compile(r"%Error|%Fatal|\bERROR\b|\bError:|Assertion failed")

GROUP_LINE = re.compile(r"^`UNV_TB_GROUP\((\w+)\)$")
GROUP_REPLY = re.compile(r"^TEST GROUP (\w+)$", re.MULTILINE)
GROUP_FILE = "unv_tb_groups.svh"
BASE_GROUP = "base"

# -O1 made a top-level build many times slower to compile than -O0
VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
    "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique",
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]
COVERAGE_BUILD = ["--coverage-line", "--coverage-user"]


class Test:
    def __init__(self, suite, name, top, plusargs, files, random_start=None, params=(),
                 simulators=None, groups=None):
        self.suite = suite
        self.name = name
        self.top = top
        self.plusargs = plusargs
        self.files = files
        self.random_start = random_start
        self.params = tuple(params)
        self.simulators = simulators  # None runs the test in every simulator
        self.groups = groups  # Verilator builds the top once per group, None for one build
        self.group = None  # found by asking a build, see Runner.find_groups

    def runs_in(self, sim):
        return self.simulators is None or sim in self.simulators

    @property
    def ident(self):
        return f"{self.suite}/{self.name}"

    @property
    def build_key(self):
        return (self.files, self.top, self.params, self.group)

    # Folder name of a build with parameter overrides, for example "SGL_EN-0"
    @property
    def build_tag(self):
        return "_".join(f"{name}-{value}" for name, value in self.params)


def build_name(top, params, group=None):
    name = top + (f"[{','.join(f'{name}={value}' for name, value in params)}]" if params else "")
    return name + (f"/{group}" if group else "")


# Test groups of a folder: the base group, then one a line of its group file
def read_groups(folder, problems):
    path = folder / GROUP_FILE
    if not path.exists():
        return None
    groups = [BASE_GROUP]
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line:
            continue
        match = GROUP_LINE.match(line)
        if match and match.group(1) not in groups:
            groups.append(match.group(1))
        else:
            problems.append(f"{path.name}: cannot read '{line}'")
    return groups


def read_params(text):
    params = []
    for item in text.split(","):
        name, _, value = item.partition("=")
        if not re.fullmatch(r"[A-Za-z_]\w*", name) or not re.fullmatch(r"[\w']+", value):
            return None
        params.append((name, value))
    return sorted(params)


def read_list(path):
    entries = []
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            entries.append(line)
    return entries


def discover(root, problems):
    tests = []
    folders = sorted(p for p in (root / "dv" / "unit").glob("*") if p.is_dir())
    top_level = root / "dv" / "tests"
    if (top_level / "testlist.txt").exists() or (top_level / "tests.txt").exists():
        folders.append(top_level)

    for folder in folders:
        suite = folder.name
        files = folder / "files.f"
        listing = folder / "testlist.txt"
        if not listing.exists():
            listing = folder / "tests.txt"
        if not files.exists() or not listing.exists():
            problems.append(f"{folder.relative_to(root)}: files.f or tests.txt is missing")
            continue
        entries = read_list(listing)
        groups = read_groups(folder, problems)
        if not entries:
            problems.append(f"{listing.relative_to(root)}: lists no test")
        for entry in entries:
            words = entry.split()
            plusargs = [word for word in words[2:] if word.startswith("+")]
            starts = [word.partition("=")[2] for word in words[2:]
                      if word.startswith("random_start=")]
            overrides = [read_params(word.partition("=")[2]) for word in words[2:]
                         if word.startswith("params=")]
            only = [word.partition("=")[2].split(",") for word in words[2:]
                    if word.startswith("simulators=")]
            if (len(words) < 2 or len(starts) > 1 or len(overrides) > 1 or None in overrides
                    or len(only) > 1
                    or len(plusargs) + len(starts) + len(overrides) + len(only) != len(words) - 2):
                problems.append(f"{listing.relative_to(root)}: cannot read '{entry}'")
                continue
            tests.append(Test(suite, words[0], words[1], plusargs,
                              str(files.relative_to(root)), starts[0] if starts else None,
                              overrides[0] if overrides else (), only[0] if only else None,
                              groups))
    return tests


def read_known(path):
    known = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            ident, _, reason = line.partition(" ")
            known[ident] = reason.strip()
    return known


# Runs start longest first, judged by their cycle limit, so a long one does not end the run alone
def expected_length(test):
    limits = [int(arg.partition("=")[2]) for arg in test.plusargs
              if arg.startswith("+max_cycles=") and arg.partition("=")[2].isdigit()]
    return -(limits[0] if limits else 0)


def has_plusarg(plusargs, name):
    return any(arg.startswith(f"+{name}=") for arg in plusargs)


# A finished build keeps its binary alone: the compiler's objects, sources and precompiled
# headers take about 300 MB a top-level build, and a full run makes some twenty builds
def prune_objects(binary):
    for entry in binary.parent.iterdir():
        if entry == binary:
            continue
        if entry.is_dir() and not entry.is_symlink():
            shutil.rmtree(entry)
        else:
            entry.unlink()


class Runner:
    def __init__(self, args, root):
        self.args = args
        self.root = root
        self.build = Path(args.build).resolve() / "tests"
        self.locks = {}
        self.built = {}
        self.build_times = {}
        self.unwanted = set()  # builds queued before the tests' groups were known, not needed
        self.build_slots_count = max(1, getattr(args, "max_builds", 0) or
                                     args.jobs // self.build_jobs())
        self.build_slots = threading.Semaphore(self.build_slots_count)
        self.guard = threading.Lock()

    def run(self, command, log, cwd, timeout=None):
        timeout = timeout or self.args.timeout
        start = time.monotonic()
        # The output goes straight to the log and only the verdict lines are kept, so a run
        # whose checker fires every cycle cannot fill the memory. A log past the limit stops
        # the run, which counts as a failure.
        verdicts = []
        size = 0
        first_error = None
        cut = False
        expired = threading.Event()
        with open(log, "a") as handle:
            handle.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
            handle.flush()
            process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, text=True, errors="replace",
                                       start_new_session=True)

            def stop():
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

            def expire():
                expired.set()
                stop()

            timer = threading.Timer(timeout, expire)
            timer.start()
            for line in process.stdout:
                if size <= LOG_LIMIT:
                    handle.write(line)
                size += len(line)
                if size > LOG_LIMIT and not cut:
                    handle.write(f"\noutput past {LOG_LIMIT >> 20} MiB, run stopped\n")
                    cut = True
                    stop()
                if PASS_LINE.match(line) or FAIL_LINE.match(line):
                    verdicts.append(line)
                elif first_error is None and ERROR_LINE.search(line):
                    first_error = line.strip()
            code = process.wait()
            timer.cancel()
            if expired.is_set():
                handle.write(f"\nwall-clock time-out after {timeout} s\n")
                code = None
            elif size > LOG_LIMIT:
                code = code or 1
        return code, "".join(verdicts), first_error, time.monotonic() - start

    # Verilator builds once per file list, top, parameters and group, and every test of that
    # build runs from it
    def verilator_binary(self, key, suite):
        with self.guard:
            lock = self.locks.setdefault(key, threading.Lock())
        with lock:
            if key not in self.built:
                self.built[key] = None
                with self.build_slots:
                    if key in self.unwanted:
                        return None
                    files, top, params, group = key
                    out = self.verilator_folder(suite, key)
                    out.mkdir(parents=True, exist_ok=True)
                    log = out / "build.log"
                    log.write_text("")
                    command = VERILATOR_BUILD + self.coverage_options() + [
                        "-f", files, "--top-module", top, "-Mdir", str(out / "obj"),
                        "-j", str(self.build_jobs())]
                    command += [f"-G{name}={value}" for name, value in params]
                    if group:
                        command.append(f'-GTEST_GROUP="{group}"')
                    code, _, _, elapsed = self.run(command, log, self.root, BUILD_TIMEOUT)
                binary = out / "obj" / f"V{top}"
                if code == 0 and binary.exists():
                    self.built[key] = binary
                    prune_objects(binary)
                self.build_times[key] = elapsed
            return self.built[key]

    def coverage_options(self):
        return COVERAGE_BUILD if getattr(self.args, "coverage", False) else []

    def verilator_folder(self, suite, key):
        _, top, params, group = key
        tag = "_".join(f"{name}-{value}" for name, value in params)
        folder = top + (f"-{tag}" if tag else "") + (f"-{group}" if group else "")
        kind = "coverage" if getattr(self.args, "coverage", False) else "verilator"
        return self.build / kind / suite / folder

    # Asks a build of a grouped testbench which group each test belongs to
    def find_groups(self, tests, binary):
        problems = {}
        for test in tests:
            test_words = [arg for arg in test.plusargs if arg.startswith("+test=")]
            # A coverage build writes its counts on exit, so they go beside the binary
            command = [str(binary), "+test_group",
                       f"+verilator+coverage+file+{binary.parent / 'asked.dat'}"] + test_words
            try:
                result = subprocess.run(command, cwd=self.root, capture_output=True, text=True,
                                        timeout=120)
                match = GROUP_REPLY.search(result.stdout)
            except subprocess.TimeoutExpired:
                result, match = None, None
            if match and match.group(1) in test.groups and result.returncode == 0:
                test.group = match.group(1)
            else:
                problems[test.ident] = (f"no group found for it by {binary.name} +test_group"
                                        + (f", the reply names {match.group(1)}" if match else ""))
        return problems

    def build_jobs(self):
        jobs = getattr(self.args, "build_jobs", 0)
        return jobs if jobs > 0 else max(1, min(4, self.args.jobs // 4))

    def command(self, sim, test, seed):
        plusargs = list(test.plusargs)
        if not has_plusarg(plusargs, "seed"):
            plusargs.append(f"+seed={seed}")
        if not has_plusarg(plusargs, "max_cycles"):
            plusargs.append(f"+max_cycles={self.args.max_cycles}")
        if sim == "verilator":
            return None, plusargs
        template = self.args.sim[sim]
        if test.random_start:
            if not getattr(self.args, "random_start", ""):
                raise RuntimeError("random_start asked for, but no --random-start given")
            template += " " + self.args.random_start.format(module=test.random_start, seed=seed)
        cache = self.cache_folder(sim, test)
        overrides = [self.args.sim_param.format(name=name, value=value)
                     for name, value in test.params]
        words = []
        for word in shlex.split(template):
            if word == "{plusargs}":
                words.extend(overrides + plusargs)
                overrides = []
            else:
                words.append(word.format(files=test.files, top=test.top, seed=seed,
                                         cache=cache))
        return words + overrides, plusargs

    # A build with overrides keeps its own cache, so it never shares an image with the default
    def cache_folder(self, sim, test):
        return self.build / sim / ("cache-" + test.build_tag if test.params else "cache")

    # Removes the simulator's compiled images of this runner's folder; the run logs stay
    def drop_images(self, sim):
        for cache in (self.build / sim).glob("cache*"):
            shutil.rmtree(cache)

    def execute(self, sim, test):
        out = self.build / sim / test.suite / test.name
        out.mkdir(parents=True, exist_ok=True)
        log = out / "run.log"
        log.write_text("")
        seed = self.args.seed
        command, plusargs = self.command(sim, test, seed)
        if command is None:
            binary = self.verilator_binary(test.build_key, test.suite)
            if binary is None:
                build_log = self.verilator_folder(test.suite, test.build_key) / "build.log"
                return False, f"build failed, see {build_log}", log, 0.0
            command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
            if getattr(self.args, "coverage", False):
                (out / "coverage.dat").unlink(missing_ok=True)
                command.append(f"+verilator+coverage+file+{out / 'coverage.dat'}")
            command += plusargs
        code, output, first_error, elapsed = self.run(command, log, self.root)
        if code is None:
            reason = "wall-clock time-out"
        elif code != 0:
            reason = f"exit code {code}"
        elif first_error is not None:
            reason = "error reported"
        elif FAIL_LINE.search(output):
            reason = "printed TEST FAILED"
        elif not PASS_LINE.search(output):
            reason = "no TEST PASSED line"
        else:
            return True, "", log, elapsed
        if first_error is not None:
            reason += f", first error: {first_error}"
        return False, reason, log, elapsed


def main():
    parser = argparse.ArgumentParser(description="Run the unit and top-level tests.")
    parser.add_argument("--build", default="build")
    parser.add_argument("--sim", action="append", default=[], metavar="NAME=COMMAND",
                        help="a simulator that compiles and runs in one command, with "
                             "{files}, {top}, {seed}, {plusargs} and optionally {cache} in it")
    parser.add_argument("--random-start", default="", metavar="OPTIONS",
                        help="simulator options for a random two-state start of {module}")
    parser.add_argument("--sim-param", default="-G{name}={value}", metavar="FORMAT",
                        help="simulator option that overrides a parameter of the top, "
                             "with {name} and {value} in it")
    parser.add_argument("--no-verilator", action="store_true")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of one Verilator build (default: a quarter of -j)")
    parser.add_argument("--max-builds", type=int, default=0,
                        help="Verilator builds at once (default: -j over the compile jobs)")
    parser.add_argument("--groups", default="",
                        help="build only these test groups of a grouped testbench, for a run "
                             "of some of its tests")
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator with line and user coverage and keep each run's "
                             "coverage.dat")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-cycles", type=int, default=2_000_000)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds a run")
    parser.add_argument("--known", default="dv/tests/known_failures.txt")
    parser.add_argument("--filter", default="", help="regular expression on suite/name")
    args = parser.parse_args()

    simulators = {}
    for entry in args.sim:
        name, _, command = entry.partition("=")
        if not command:
            parser.error(f"--sim {entry}: expected NAME=COMMAND")
        simulators[name] = command
    args.sim = simulators
    order = list(simulators) + ([] if args.no_verilator else ["verilator"])
    if not order:
        parser.error("no simulator given")

    root = Path(__file__).resolve().parent.parent
    top_level = root / "dv" / "tests"
    if not (top_level / "testlist.txt").exists() and not (top_level / "tests.txt").exists():
        print("dv/tests has no test list, so no top-level test was run")
    problems = []
    tests = [test for test in discover(root, problems)
             if re.search(args.filter, test.ident)]
    known = read_known(root / args.known)
    runner = Runner(args, root)

    # A simulator name that nothing runs would leave its test unrun without a failure
    names = set(simulators) | {"verilator"}
    for test in tests:
        unknown = sorted(set(test.simulators or ()) - names)
        if unknown:
            problems.append(f"{test.ident}: names no simulator known here: {' '.join(unknown)}")

    results = []
    run_times = {sim: 0.0 for sim in order}

    def report(future, sim, test):
        try:
            passed, reason, log, elapsed = future.result()
        except Exception as error:  # a crash of the runner counts against the test
            passed, reason, log, elapsed = False, f"runner error: {error}", "-", 0.0
        ident = f"{test.ident}:{sim}"
        listed = ident in known or test.ident in known
        if passed:
            status = "PASS (listed as a known failure: remove it)" if listed else "PASS"
        else:
            status = "KNOWN FAIL" if listed else "FAIL"
        detail = f" ({reason}, {log})" if not passed else ""
        print(f"{status:5} {ident} {elapsed:.1f}s{detail}", flush=True)
        results.append((ident, passed, listed))
        run_times[sim] += elapsed

    # Verilator builds start first, largest test list first, so the top-level builds overlap the
    # other simulators' runs. A build's tests are queued the moment it finishes. A grouped
    # testbench builds every group at its default parameters, the first build to finish tells
    # each test's group, and builds with parameters follow from that.
    start = time.monotonic()
    waiting = {}  # build key -> tests to queue when it is built
    grouped = {}  # (files, top) -> tests whose group is not known yet
    for test in tests:
        if "verilator" not in order or not test.runs_in("verilator"):
            continue
        if test.groups:
            grouped.setdefault((test.files, test.top), []).append(test)
            for group in test.groups:
                if not args.groups or group in args.groups.split(","):
                    waiting.setdefault((test.files, test.top, (), group), [])
        else:
            waiting.setdefault(test.build_key, []).append(test)
    suites = {key: tests_of[0].suite for key, tests_of in grouped.items()}
    for key, tests_of in waiting.items():
        if tests_of:
            suites.setdefault(key[:2], tests_of[0].suite)
    built = set()
    # Builds have a pool of their own, so that a build asked for late does not queue behind runs
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=runner.build_slots_count)
    askers = concurrent.futures.ThreadPoolExecutor(max_workers=1)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool, builders, \
            askers:
        pending = {}

        def submit_build(key):
            pending[builders.submit(runner.verilator_binary, key, suites[key[:2]])] = \
                ("build", key)

        def queue_runs(key):
            for test in sorted(waiting.pop(key, []), key=expected_length):
                pending[pool.submit(runner.execute, "verilator", test)] = ("verilator", test)

        # A group build of a grouped testbench counts every test of its testbench
        def queued(key):
            return len(waiting[key]) or len(grouped.get(key[:2], []))

        for key in sorted(waiting, key=lambda key: -queued(key)):
            submit_build(key)
        for test in sorted(tests, key=expected_length):
            for sim in order:
                if sim != "verilator" and test.runs_in(sim):
                    pending[pool.submit(runner.execute, sim, test)] = (sim, test)
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                sim, item = pending.pop(future)
                if sim == "build":
                    built.add(item)
                    bench = item[:2]
                    binary = future.result() if not future.exception() else None
                    if bench in grouped and item[2] == () and binary is not None:
                        pending[askers.submit(runner.find_groups, grouped[bench], binary)] = \
                            ("groups", bench)
                        grouped[bench + ("asked",)] = grouped.pop(bench)
                    queue_runs(item)
                elif sim == "groups":
                    bench_tests = grouped.pop(item + ("asked",))
                    problems_found = future.result()
                    for test in bench_tests:
                        if test.ident in problems_found:
                            problems.append(f"{test.ident}:verilator: {problems_found[test.ident]}")
                            continue
                        waiting.setdefault(test.build_key, []).append(test)
                        if test.build_key in built:
                            queue_runs(test.build_key)
                        elif not any(kind == "build" and key == test.build_key
                                     for kind, key in pending.values()):
                            submit_build(test.build_key)
                    # Builds still queued for a group that no selected test needs are dropped
                    for kind, key in list(pending.values()):
                        if kind == "build" and key[:2] == item and not waiting.get(key):
                            runner.unwanted.add(key)
                else:
                    report(future, sim, item)
        # A grouped testbench none of whose builds succeeded leaves its tests unasked
        for bench, bench_tests in grouped.items():
            for test in bench_tests:
                problems.append(f"{test.ident}:verilator: no build of its testbench succeeded")
    wall = time.monotonic() - start

    # Time spent, summed over parallel jobs
    for sim in order:
        runs = sum(1 for ident, _, _ in results if ident.endswith(f":{sim}"))
        line = f"time {sim}: {runs} runs {run_times[sim]:.0f}s"
        if sim == "verilator":
            timed = sorted(runner.build_times.items(), key=lambda item: -item[1])
            builds = " ".join(f"{build_name(top, params, group)} {seconds:.0f}s"
                              for (_, top, params, group), seconds in timed)
            line += f", {len(runner.build_times)} builds {sum(runner.build_times.values()):.0f}s"
            line += f" ({builds})" if builds else ""
        print(line)
    wall_line = f"time wall-clock: {wall:.0f}s with {args.jobs} jobs"
    if "verilator" in order:
        wall_line += f", {runner.build_jobs()} compile jobs a Verilator build"
    print(wall_line)

    passed = sum(1 for _, ok, _ in results if ok)
    known_failed = [ident for ident, ok, listed in results if not ok and listed]
    failed = sum(1 for _, ok, listed in results if not ok and not listed)
    for problem in problems:
        print(f"FAIL  {problem}")
    failed += len(problems)

    left_out = [f"{test.ident}:{sim}" for test in tests for sim in order if not test.runs_in(sim)]
    if left_out:
        print(f"{len(left_out)} runs not made, their test lines name other simulators: "
              f"{' '.join(left_out)}")
    if known_failed:
        print(f"{len(known_failed)} known failures: {' '.join(sorted(known_failed))}")
    print(f"{passed} passed, {failed} failed")
    if not results:
        print("no test ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
