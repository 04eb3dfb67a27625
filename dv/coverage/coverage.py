#!/usr/bin/env python3
# ============================================================================
# coverage.py : Verilator line, branch and cover point coverage of the RTL
# ============================================================================

import argparse
import concurrent.futures
import fnmatch
import heapq
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

from jobslots import Slots

HERE = Path(__file__).resolve().parent
RTL_DIR = "rtl"
REQUIRED = 90.0
FIGURES = "figures.json"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD",
    "--timescale", "1ns/1ps",
]

# The often run code is compiled with -O1 in place of Verilator's -Os. The
# lookup build took less than half the processor time with it (357 s against
# 771 s), and its runs took as long as before (README.rst, section 9).
VERILATOR_MAKE = ["-MAKEFLAGS", "OPT_FAST=-O1"]

# Verilator's run-time library is compiled once and copied into every build
# that compiles it with the same command (runtime_cache.py)
RUNTIME_CACHE = HERE / "runtime_cache.py"

# Point types written by the flags above. Any other type in a data file is an
# unparsed point and fails the run.
CODE_TYPES = ("line", "branch")
COVER_TYPES = ("user", "covergroup")

# The proofs' checkers are bound into the lookup and egress testbenches too.
# Their cover points belong to the proofs' cover tasks, so simulation only
# reports them.
PROOF_DIR = "dv/formal/"

TOP_FILES = "dv/top/files.f"

# Processor time of each run in an earlier complete run, which sets the order
# that runs start in
RUN_TIMES = "run_times.tsv"


class CheckError(Exception):
    pass


# ============================================================================
# Tables
# ============================================================================

def read_table(path, columns, empty=False):
    if not path.is_file():
        raise CheckError(f"{path}: missing")
    rows = []
    header = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if header is None:
            header = fields
            if header != columns:
                raise CheckError(f"{path}:{number}: header is {header}, expected {columns}")
            continue
        if len(fields) != len(columns) or any(not field.strip() for field in fields):
            raise CheckError(f"{path}:{number}: expected {len(columns)} non-empty fields")
        rows.append(dict(zip(columns, (field.strip() for field in fields)), number=number))
    if header is None or (not rows and not empty):
        raise CheckError(f"{path}: no rows")
    return rows


def top_runs(targets, builds):
    """Runs of the top-level test targets, read from their make recipes.

    Every top-level test calls top_sim or top_sim_random of top.mk. Both are
    replaced on the make command line by an echo of their arguments, and make
    only prints the recipes, so nothing is simulated here.
    """
    skips = {row["target"]: row for row in read_table(HERE / "skipped.tsv", ["target", "reason"])}
    for target in skips:
        if target not in targets:
            raise CheckError(f"skipped.tsv: {target} is not a top-level test")
    fields = "$@;$(1);$(2);$(3);$(4);$(5) $(TOP_ARGS)"
    command = ["make", "-n", "--no-print-directory",
               f"top_sim=echo 'COVERAGE_RUN;{fields};plain'",
               f"top_sim_check=echo 'COVERAGE_RUN;{fields};plain'",
               f"top_sim_random=echo 'COVERAGE_RUN;{fields};random'", *targets]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"make -n of the top-level tests: exit {result.returncode}: "
                         f"{result.stderr.strip()}")
    found = {}
    for line in result.stdout.splitlines():
        if "COVERAGE_RUN;" not in line:
            continue
        match = re.fullmatch(r"echo 'COVERAGE_RUN;([\w.-]+);([\w.-]+);(\d+);(\w+);(\w+);"
                             r"([^;']*);(plain|random)'", line.strip())
        if not match:
            raise CheckError(f"top-level test recipe not understood: {line.strip()}")
        target, name, seed, test, passed, extra, start = match.groups()
        # Defines choose the build, the other arguments go to the run
        defines = {word[len("+define+"):] for word in extra.split() if word.startswith("+define+")}
        plusargs = [word for word in extra.split() if not word.startswith("+define+")]
        build = builds.get(frozenset(defines))
        if build is None and target in skips:
            continue
        if build is None:
            raise CheckError(f"{target}: no top build with defines {sorted(defines)}")
        found[target] = {
            "build": build, "run": name, "seed": seed,
            "random_start": "vfw_top" if start == "random" else "-",
            "plusargs": " ".join([f"+TEST={test}", *plusargs]),
            "checks": f"^PASS: {re.escape(passed)}$", "number": f"{target} recipe",
        }
    runs = []
    skipped = []
    for target in targets:
        if target in skips:
            skipped.append((target, skips[target]["reason"]))
        elif target not in found:
            raise CheckError(f"{target}: not a top_sim test and not in skipped.tsv")
        else:
            runs.append(found[target])
    return runs, skipped


def plan(targets):
    builds = read_table(HERE / "builds.tsv", ["build", "files", "top", "defines", "extra"])
    runs = read_table(HERE / "runs.tsv",
                      ["build", "run", "seed", "random_start", "plusargs", "checks"])
    if not targets:
        raise CheckError("no top-level test given (--top-tests)")
    # Builds of the top-level testbench, by their defines
    top_builds = {}
    for build in builds:
        if build["files"] == TOP_FILES:
            defines = frozenset() if build["defines"] == "-" else frozenset(
                build["defines"].split(","))
            top_builds[defines] = build["build"]
    if frozenset() not in top_builds:
        raise CheckError(f"builds.tsv: no build of {TOP_FILES} without defines")
    if any(run["build"] in top_builds.values() for run in runs):
        raise CheckError("runs.tsv: runs of the top builds come from the top-level tests")
    derived, skipped = top_runs(targets, top_builds)
    runs = derived + runs
    names = [build["build"] for build in builds]
    if len(set(names)) != len(names):
        raise CheckError("builds.tsv: a build is named twice")
    for build in builds:
        for path in [build["files"]] + extra_files(build):
            if not (Path(path).is_dir() if path.endswith("/") else Path(path).is_file()):
                raise CheckError(f"builds.tsv:{build['number']}: {path} missing")
    for run in runs:
        if run["build"] not in names:
            raise CheckError(f"runs.tsv:{run['number']}: unknown build {run['build']}")
        if not run["seed"].isdigit():
            raise CheckError(f"runs.tsv:{run['number']}: seed {run['seed']} is not a number")
    keys = [(run["build"], run["run"]) for run in runs]
    if len(set(keys)) != len(keys):
        raise CheckError("runs.tsv: a run is named twice")
    for name in names:
        if name not in {run["build"] for run in runs}:
            raise CheckError(f"builds.tsv: build {name} has no run")
    return builds, runs, skipped


def extra_files(build):
    return [] if build["extra"] == "-" else build["extra"].split(",")


def read_run_times():
    """{(build, run): processor seconds} of the committed run times."""
    rows = read_table(HERE / RUN_TIMES, ["build", "run", "processor_s"])
    times = {}
    for row in rows:
        try:
            times[(row["build"], row["run"])] = float(row["processor_s"])
        except ValueError:
            raise CheckError(f"{RUN_TIMES}:{row['number']}: {row['processor_s']} is not a number")
    return times


def write_run_times(out):
    """Writes run_times.tsv from the times of the last complete run."""
    figures = out / FIGURES
    if not figures.is_file() or not json.loads(figures.read_text()).get("complete"):
        raise CheckError(f"{figures}: no complete run to take the times from")
    rows = read_table(out / "times.tsv", ["kind", "build", "run", "wall_s", "processor_s"])
    runs = sorted(((float(row["processor_s"]), row["build"], row["run"])
                   for row in rows if row["kind"] == "run"), reverse=True)
    lines = [
        "# " + "=" * 76,
        f"# {RUN_TIMES} : processor time of each coverage run",
        "# " + "=" * 76,
        "# Generated by make coverage-run-times from build/coverage/times.tsv of a",
        "# complete make coverage. Runs start longest first, and a run not listed",
        "# starts before all of them.",
        "",
        "build\trun\tprocessor_s",
    ]
    lines += [f"{build}\t{run}\t{seconds:.0f}" for seconds, build, run in runs]
    (HERE / RUN_TIMES).write_text("\n".join(lines) + "\n")
    print(f"{RUN_TIMES}: {len(runs)} runs")


# ============================================================================
# Job slots
# ============================================================================

def child_environment(extra=None):
    """The environment without make's flags, so that Verilator's own make
    keeps to the -j it is given."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment.update(extra or {})
    return environment


def runtime_environment(out):
    """Settings of runtime_cache.py for the builds of one run."""
    result = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"],
                            capture_output=True, text=True)
    root = result.stdout.strip()
    if result.returncode != 0 or not Path(root, "include", "verilated.cpp").is_file():
        raise CheckError(f"verilator --getenv VERILATOR_ROOT: exit {result.returncode}, "
                         f"no run-time library under {root!r}")
    return {"VFW_RUNTIME_CACHE": str((out / "runtime").resolve()),
            "VFW_VERILATOR_INCLUDE": str(Path(root, "include").resolve())}


# ============================================================================
# Build and run
# ============================================================================

class Log:
    def __init__(self):
        self.lock = threading.Lock()
        self.failures = []
        self.times = []

    def time(self, kind, build, run, seconds, cpu):
        with self.lock:
            self.times.append((kind, build, run, seconds, cpu))

    def say(self, text):
        with self.lock:
            print(text, flush=True)

    def fail(self, text):
        with self.lock:
            self.failures.append(text)
            print(f"FAIL: {text}", flush=True)


def list_files(path, seen=None):
    """Source files named by a file list and the lists it includes."""
    seen = set() if seen is None else seen
    words = Path(path).read_text().split()
    for index, word in enumerate(words):
        if word == "-f":
            list_files(words[index + 1], seen)
        elif word.endswith(".sv"):
            seen.add(os.path.normpath(word))
    return seen


def run_child(command, handle, timeout=None, environment=None):
    """Exit code and processor seconds of one command and its children.

    The child is reaped with wait4, which gives its own resource use, so
    that each build and run can be timed while others share the machine.
    """
    process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                               env=child_environment(environment))
    deadline = None if timeout is None else time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if deadline is not None and time.monotonic() > deadline:
            process.kill()
            os.wait4(process.pid, 0)
            process.returncode = -9
            raise subprocess.TimeoutExpired(command, timeout)
        time.sleep(0.2)


def build_one(build, out, jobs, log, environment):
    directory = out / build["build"]
    directory.mkdir(parents=True, exist_ok=True)
    for stale in list(directory.glob("*.dat")) + list(directory.glob("*.log")):
        stale.unlink()
    # Extra files are sources, C++ files of DPI functions included, and a
    # name that ends in / is an include folder of those files
    extra = []
    for path in extra_files(build):
        if path.endswith("/"):
            extra += ["-CFLAGS", f"-I{Path(path).resolve()}"]
        elif path.endswith((".c", ".cpp")):
            extra.append(str(Path(path).resolve()))
        else:
            extra.append(path)
    # Verilation runs on one thread. A second thread gave the same C++ for
    # about 2.3 s more processor time and no shorter wall time.
    command = ["verilator", *VERILATOR_FLAGS, *VERILATOR_MAKE,
               "-MAKEFLAGS", f"OBJCACHE={RUNTIME_CACHE}", "-j", str(jobs), "--verilate-jobs", "1",
               "--Mdir", str(directory / "obj"), "-f", build["files"], *extra,
               "--top-module", build["top"], "-o", "sim"]
    if build["defines"] != "-":
        command += [f"+define+{define}" for define in build["defines"].split(",")]
    start = time.monotonic()
    with open(directory / "build.log", "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        code, cpu = run_child(command, handle, environment=environment)
    seconds = time.monotonic() - start
    binary = directory / "obj" / "sim"
    if code != 0 or not binary.is_file():
        log.fail(f"build {build['build']}: exit {code}, see {directory / 'build.log'}")
        return False
    log.time("build", build["build"], "-", seconds, cpu)
    log.say(f"built  {build['build']:<40} {seconds:6.0f} s {cpu:7.0f} s processor")
    return True


def run_one(run, out, timeout, log):
    directory = out / run["build"]
    data = directory / f"{run['run']}.dat"
    text_log = directory / f"{run['run']}.log"
    passed = directory / f"{run['run']}.passed"
    for stale in (data, passed):
        if stale.exists():
            stale.unlink()
    command = [str(directory / "obj" / "sim"), f"+verilator+seed+{run['seed']}",
               f"+verilator+coverage+file+{data}"]
    # Verilator cannot start one module from random state, so the random
    # start runs randomize the whole model, testbench included
    if run["random_start"] != "-":
        command.append("+verilator+rand+reset+2")
    if run["plusargs"] != "-":
        command += run["plusargs"].split()
    name = f"{run['build']} {run['run']}"
    start = time.monotonic()
    with open(text_log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            code, cpu = run_child(command, handle, timeout)
        except subprocess.TimeoutExpired:
            log.fail(f"run {name}: no result after {timeout} s, see {text_log}")
            return
    seconds = time.monotonic() - start
    lines = text_log.read_text(errors="replace").splitlines()
    missing = [pattern for pattern in run["checks"].split(" ; ")
               if not any(re.search(pattern, line) for line in lines)]
    if code != 0 or missing:
        log.fail(f"run {name}: exit {code}, missing {missing}, see {text_log}")
    elif not data.is_file():
        log.fail(f"run {name}: passed but wrote no coverage data")
    else:
        passed.write_text(f"{seconds:.0f} s\n")
        log.time("run", run["build"], run["run"], seconds, cpu)
        log.say(f"passed {name:<40} {seconds:6.0f} s {cpu:7.0f} s processor")


def build_and_run(builds, runs, out, jobs, timeout, log):
    # Builds are listed longest first and get their slots first, in that
    # order, and a build's runs are queued as soon as it is done, so the runs
    # of small builds fill the cores while the top compiles. Runs start
    # longest first, so that no long run is left to the end.
    slots = Slots(jobs)
    run_times = read_run_times()
    environment = runtime_environment(out)
    shutil.rmtree(environment["VFW_RUNTIME_CACHE"], ignore_errors=True)
    log.say(f"coverage: {'job slots shared with make' if slots.shared else f'{jobs} job slots'}")
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=len(builds) + len(runs))
    ready = threading.Condition()
    queue = []
    state = {"sequence": 0, "open": 0}

    def put(priority, count, work, argument):
        with ready:
            heapq.heappush(queue, (priority, state["sequence"], count, work, argument))
            state["sequence"] += 1
            state["open"] += 1
            ready.notify_all()

    def start(held, work, argument):
        try:
            work(len(held), argument)
        finally:
            slots.give(held)
            with ready:
                state["open"] -= 1
                ready.notify_all()

    def build_task(held, build):
        if build_one(build, out, held, log, environment):
            for run in runs:
                if run["build"] == build["build"]:
                    expected = run_times.get((run["build"], run["run"]), float("inf"))
                    put((1, -expected), 1, run_task, run)

    def run_task(_held, run):
        run_one(run, out, timeout, log)

    # Every build takes two slots. A top build holding more kept them idle
    # while it compiled its one large file of testbench classes, with about
    # 2.2 cores busy on average over four slots.
    for build in builds:
        build_jobs = 2
        put((0, 0), min(build_jobs, max(1, jobs)), build_task, build)

    # Dispatch, one task at a time, once its slots are held
    futures = []
    while True:
        with ready:
            while not queue and state["open"] > 0:
                ready.wait()
            if not queue:
                break
            _priority, _sequence, count, work, argument = heapq.heappop(queue)
        held = slots.take(count)
        futures.append(pool.submit(start, held, work, argument))
    pool.shutdown()
    for future in futures:
        future.result()


# ============================================================================
# Coverage data
# ============================================================================

def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if re.fullmatch(r"\d+", part):
            lines.add(int(part))
        elif re.fullmatch(r"\d+-\d+", part):
            first, last = (int(value) for value in part.split("-"))
            lines.update(range(first, last + 1))
        else:
            raise CheckError(f"line list {text!r} not understood")
    return lines


def data_records(path):
    """(fields, count) of every point of one data file."""
    if not path.is_file():
        raise CheckError(f"{path}: coverage data missing")
    text = path.read_text(errors="strict").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage-"):
        raise CheckError(f"{path}: not a Verilator coverage data file")
    records = []
    for number, line in enumerate(text[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CheckError(f"{path}:{number}: line not understood")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise CheckError(f"{path}:{number}: field {item!r} not understood")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise CheckError(f"{path}:{number}: no field {key}")
        if fields["t"] not in CODE_TYPES + COVER_TYPES:
            raise CheckError(f"{path}:{number}: point type {fields['t']!r} not expected")
        if fields["t"] == "user" and "o" not in fields:
            raise CheckError(f"{path}:{number}: cover point without a name")
        if fields["t"] == "covergroup" and "h" not in fields:
            raise CheckError(f"{path}:{number}: covergroup bin without a name")
        records.append((fields, int(match.group(2))))
    return records


def cover_name(fields):
    """Name of a cover point, the same in every instance and testbench."""
    if fields["t"] == "user":
        return fields["o"]
    return fields["h"]


def read_points(path, root):
    """Points of one data file as {(file, line, column, type, name): (count, lines)}."""
    points = {}
    for fields, count in data_records(path):
        source = os.path.relpath(os.path.abspath(fields["f"]), root)
        anchor = int(fields["l"])
        lines = parse_lines(fields["S"]) if fields.get("S") else {anchor}
        name = cover_name(fields) if fields["t"] in COVER_TYPES else fields.get("o", "")
        ident = (source, anchor, fields.get("n", ""), fields["t"], name)
        seen_count, seen = points.get(ident, (0, set()))
        points[ident] = (seen_count + count, seen | lines)
    return points


def raw_summary(path):
    """Point totals by type as verilator_coverage itself reports them."""
    result = subprocess.run(["verilator_coverage", str(path)], capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"verilator_coverage {path}: exit {result.returncode}: {result.stderr}")
    totals = {}
    for line in result.stdout.splitlines():
        match = re.match(r"\s+(\w+)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)", line)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    # A type with no point at all is left out of the summary
    if not set(CODE_TYPES) <= set(totals):
        raise CheckError(f"verilator_coverage {path}: summary lacks "
                         f"{sorted(set(CODE_TYPES) - set(totals))}")
    for kind in COVER_TYPES:
        totals.setdefault(kind, (0, 0))
    return totals


def check_raw(path):
    """The parser must count the same points as verilator_coverage."""
    totals = {}
    for fields, count in data_records(path):
        seen = totals.setdefault(fields["t"], [0, 0])
        seen[0] += count > 0
        seen[1] += 1
    reference = raw_summary(path)
    for kind in CODE_TYPES + COVER_TYPES:
        if tuple(totals.get(kind, [0, 0])) != reference[kind]:
            raise CheckError(f"{path}: {kind} points {totals.get(kind)} but "
                             f"verilator_coverage counts {reference[kind]}")


# ============================================================================
# Exclusions
# ============================================================================

def conditional_regions(path, name):
    """Line ranges from each `ifndef NAME to its matching `else or `endif."""
    regions = []
    stack = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        word = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if not word:
            continue
        directive, argument = word.groups()
        if directive in ("ifdef", "ifndef"):
            stack.append((number, directive == "ifndef" and argument == name))
        elif directive in ("else", "elsif", "endif"):
            if not stack:
                raise CheckError(f"{path}:{number}: `{directive} without `ifdef")
            start, wanted = stack[-1]
            if wanted:
                regions.append((start, number))
            if directive == "endif":
                stack.pop()
            else:
                stack[-1] = (number, False)
    if stack:
        raise CheckError(f"{path}: `ifdef not closed")
    return regions


# Points that Verilator places on an arm but never counts, left out by an
# uncounted row only while they stay at zero
UNCOUNTED_NAMES = ("if", "case")


def excluded_lines(rows, files):
    """{file: {line: row}} for code, [(row, pattern)] for cover bins and
    {row: pattern} of the cover points that show the arms of each uncounted
    row reached."""
    excluded = {}
    bins = []
    witnesses = {}
    for row in rows:
        where = row["where"]
        if where.startswith("bin /") and where.endswith("/") and len(where) > 6:
            bins.append((row, re.compile(where[5:-1])))
            continue
        uncounted = re.fullmatch(r"uncounted /(.+)/ cover /(.+)/", where)
        if uncounted:
            witnesses[row["number"]] = re.compile(uncounted.group(2))
            where = f"/{uncounted.group(1)}/"
        matched = [name for name in files if fnmatch.fnmatch(name, row["file"])]
        if not matched:
            raise CheckError(f"exclusions.tsv:{row['number']}: no file matches {row['file']}")
        for name in matched:
            lines = set()
            if re.fullmatch(r"\d+ /.+/", where):
                # One line, which must still read as the row says, so that an
                # edit of the file cannot move the exclusion onto other code
                number, pattern = where.split(" ", 1)
                text = Path(name).read_text().splitlines()
                if int(number) > len(text) or not re.search(pattern[1:-1], text[int(number) - 1]):
                    raise CheckError(f"exclusions.tsv:{row['number']}: {name} line {number} "
                                     f"no longer matches {pattern}")
                lines = {int(number)}
            elif where.startswith("ifndef "):
                for first, last in conditional_regions(name, where.split()[1]):
                    lines |= set(range(first, last + 1))
            elif where.startswith("/") and where.endswith("/") and len(where) > 2:
                pattern = re.compile(where[1:-1])
                for number, text in enumerate(Path(name).read_text().splitlines(), 1):
                    if pattern.search(text):
                        lines.add(number)
            else:
                raise CheckError(f"exclusions.tsv:{row['number']}: where {where!r} not understood")
            for line in lines:
                excluded.setdefault(name, {}).setdefault(line, row["number"])
    return excluded, bins, witnesses


# ============================================================================
# Figures
# ============================================================================

def measure(points, excluded, used, contradicted=None, uncounted=()):
    """Per file: [lines hit, lines, branches hit, branches].

    An excluded point that was reached is noted in contradicted by row. A
    point of an uncounted row is left out only while it is at zero and is an
    arm of the kind that Verilator does not count; otherwise it counts as
    usual.
    """
    by_file = {}
    line_state = {}
    for (source, anchor, _column, kind, name), (count, lines) in points.items():
        if not source.startswith(RTL_DIR + "/") or kind not in CODE_TYPES:
            continue
        skip = excluded.get(source, {})
        if anchor in skip and skip[anchor] in uncounted and (
                count > 0 or name not in UNCOUNTED_NAMES):
            # Counted as usual, and the lines of uncounted rows stay in it
            skip = {line: row for line, row in skip.items() if row not in uncounted}
        if anchor in skip:
            used[skip[anchor]] += 1
            if count > 0 and contradicted is not None:
                contradicted.setdefault(skip[anchor], []).append(f"{source}:{anchor}")
            continue
        figures = by_file.setdefault(source, [0, 0, 0, 0])
        if kind == "branch":
            figures[2] += count > 0
            figures[3] += 1
        else:
            # Lines of uncounted rows are left out only with their own arm
            for line in lines - {number for number, row in skip.items() if row not in uncounted}:
                state = line_state.setdefault((source, line), True)
                line_state[(source, line)] = state and count > 0
    for (source, _line), hit in line_state.items():
        figures = by_file[source]
        figures[0] += hit
        figures[1] += 1
    return by_file


def cover_points(points, bins, used, contradicted):
    """{(source, name): count} of the cover points and bins, less exclusions."""
    covers = {}
    for (source, _anchor, _column, kind, name), (count, _lines) in points.items():
        if kind not in COVER_TYPES:
            continue
        rule = next((row for row, pattern in bins
                     if fnmatch.fnmatch(source, row["file"]) and pattern.search(name)), None)
        if rule is not None:
            used[rule["number"]] += 1
            if count > 0:
                contradicted.setdefault(rule["number"], []).append(name)
            continue
        covers[(source, name)] = covers.get((source, name), 0) + count
    return covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def format_row(name, figures):
    lines_hit, lines, branches_hit, branches = figures
    return (f"{name:<34} {lines_hit:>6} / {lines:<6} {percent(lines_hit, lines):6.1f}%   "
            f"{branches_hit:>5} / {branches:<5} {percent(branches_hit, branches):6.1f}%")


def summarize(out, builds, runs, skipped, root, failures, seconds, cpu):
    # Only the data of runs that passed are merged, also when the report is
    # written again from an earlier run
    data = [out / run["build"] / f"{run['run']}.dat" for run in runs]
    present = [path for path in data if path.is_file() and path.with_suffix(".passed").is_file()]
    for path in data:
        if not path.is_file():
            failures.append(f"{path}: coverage data missing")
        elif path not in present:
            failures.append(f"{path}: its run did not pass")
    if not present:
        raise CheckError("no coverage data to merge")

    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, present)],
                   check=True)
    annotated = out / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                    "--annotate-min", "1", "--annotate-points", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    check_raw(merged)

    rtl_files = sorted(str(path.relative_to(root)) for path in (root / RTL_DIR).glob("*.sv"))
    points = read_points(merged, root)
    sources = sorted(rtl_files + list({ident[0] for ident in points}))
    rows = read_table(HERE / "exclusions.tsv", ["file", "where", "reason"])
    excluded, bins, witnesses = excluded_lines(rows, sources)
    used = {row["number"]: 0 for row in rows}
    # Rows other than ifndef regions and uncounted arms claim their code or
    # bins unreachable, so a hit on one of them fails the run
    contradicted = {}
    by_file = measure(points, excluded, used, contradicted, witnesses)
    covers = cover_points(points, bins, used, contradicted)
    for row in rows:
        if row["where"].startswith("ifndef "):
            contradicted.pop(row["number"], None)
    # The arms of an uncounted row are left out only when cover points show
    # each of them reached
    for number, pattern in sorted(witnesses.items()):
        shown = {name: count for (source, name), count in covers.items()
                 if source.startswith("dv/coverage/") and pattern.search(name)}
        if not shown:
            failures.append(f"exclusions.tsv:{number}: no cover point matches {pattern.pattern}")
        for name, count in sorted(shown.items()):
            if count == 0:
                failures.append(f"exclusions.tsv:{number}: {name} never reached, so the arms "
                                f"it stands for are not shown reached")
    for number, where in sorted(contradicted.items()):
        failures.append(f"exclusions.tsv:{number}: reached although excluded as unreachable: "
                        f"{', '.join(where[:5])}")
    proof_covers = {key: count for key, count in covers.items() if key[0].startswith(PROOF_DIR)}
    covers = {key: count for key, count in covers.items() if key not in proof_covers}

    report = []
    report.append("Line, branch and cover point coverage under Verilator (make coverage)")
    if failures:
        report.append(f"INCOMPLETE: {len(failures)} builds, runs or data files failed")
    report.append(f"{len(present)} of {len(runs)} runs in {len(builds)} builds")
    if seconds is not None:
        report.append(f"{seconds:.0f} s wall, {cpu:.0f} s of processor time in builds and runs")
    report.append("")
    compiled = set()
    for build in builds:
        compiled |= list_files(build["files"])
    report.append(f"{'file':<34} {'lines hit / total':>24}   {'branches hit / total':>22}")
    total = [0, 0, 0, 0]
    files = {}
    for name in rtl_files:
        figures = by_file.get(name)
        if name not in compiled:
            failures.append(f"{name}: compiled by no testbench")
            report.append(f"{name:<34} {'not compiled':>24}")
            continue
        if figures is None:
            report.append(f"{name:<34} {'no points':>24}")
            continue
        report.append(format_row(name, figures))
        files[name] = figures
        total = [a + b for a, b in zip(total, figures)]
    report.append(format_row("total", total))
    report.append("")

    # Per testbench, over the RTL files each one compiles, and the code
    # points that no other testbench reaches
    report.append(f"Per testbench{'':<21} {'lines hit / total':>24}   {'branches hit / total':>22}"
                  f"   only here")
    reached = {}
    rows_by_build = {}
    for build in builds:
        own = [path for path in present if path.parent.name == build["build"]]
        if not own:
            rows_by_build[build["build"]] = f"{build['build']:<34} no data"
            continue
        own_points = {}
        for path in own:
            for ident, (count, lines) in read_points(path, root).items():
                seen = own_points.get(ident, (0, set()))
                own_points[ident] = (seen[0] + count, seen[1] | lines)
        figures = [0, 0, 0, 0]
        for part in measure(own_points, excluded, {key: 0 for key in used},
                            uncounted=witnesses).values():
            figures = [a + b for a, b in zip(figures, part)]
        rows_by_build[build["build"]] = format_row(build["build"], figures)
        reached[build["build"]] = {
            ident for ident, (count, _lines) in own_points.items()
            if count > 0 and ident[3] in CODE_TYPES and ident[0].startswith(RTL_DIR + "/")
            and ident[1] not in excluded.get(ident[0], {})}
    for build in builds:
        name = build["build"]
        if name in reached:
            others = set().union(*(points for other, points in reached.items() if other != name))
            rows_by_build[name] += f"   {len(reached[name] - others):>9}"
        report.append(rows_by_build[name])
    report.append("")

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    report.append(f"Files below {REQUIRED:.0f}% of lines or branches, lowest branches first")
    low = sorted((percent(f[2], f[3]), percent(f[0], f[1]), name)
                 for name, f in files.items()
                 if percent(f[0], f[1]) < REQUIRED or percent(f[2], f[3]) < REQUIRED)
    for branch_share, line_share, name in low:
        report.append(f"{name:<34} lines {line_share:5.1f}%   branches {branch_share:5.1f}%")
    if not low:
        report.append("none")
    report.append("")

    missed_covers = sorted(key for key, count in covers.items() if count == 0)
    report.append(f"Cover points: {len(covers) - len(missed_covers)} of {len(covers)} reached")
    for source in sorted({key[0] for key in covers}):
        own = [count for key, count in covers.items() if key[0] == source]
        report.append(f"{source:<50} {sum(1 for count in own if count):>5} of {len(own):<5}")
    report.append("")
    report.append("Test plan cover points")
    for (source, name), count in sorted(covers.items()):
        if source == "dv/coverage/vfw_cover_points.sv":
            report.append(f"{name:<50} {count:>9}")
    report.append("")
    report.append("Register decode cover points, which uncounted exclusions rely on")
    for (source, name), count in sorted(covers.items()):
        if source.startswith("dv/coverage/") and source != "dv/coverage/vfw_cover_points.sv":
            report.append(f"{name:<50} {count:>9}")
    report.append("")
    report.append("Cover points and bins never reached")
    for source, name in missed_covers:
        report.append(f"{source:<50} {name}")
    if not missed_covers:
        report.append("none")
    report.append("")
    report.append("Cover points of the proofs' checkers, reported only")
    for (source, name), count in sorted(proof_covers.items()):
        report.append(f"{source:<50} {name:<20} {count:>9}")
    if not proof_covers:
        report.append("none")
    report.append("")

    report.append("Code points never reached")
    missed = sorted((source, anchor, kind, name)
                    for (source, anchor, _column, kind, name), (count, _lines) in points.items()
                    if count == 0 and kind in CODE_TYPES and source.startswith(RTL_DIR + "/")
                    and anchor not in excluded.get(source, {}))
    for source, anchor, kind, name in missed:
        report.append(f"{source + ':' + str(anchor):<34} {kind:<7} {name}")
    if not missed:
        report.append("none")
    report.append("")

    report.append("Top-level tests not run (dv/coverage/skipped.tsv)")
    for target, reason in skipped:
        report.append(f"{target:<34} {reason}")
    if not skipped:
        report.append("none")
    report.append("")

    report.append("Exclusions (dv/coverage/exclusions.tsv)")
    for row in rows:
        report.append(f"{row['file']:<34} {row['where']:<28} {used[row['number']]:>5} points   "
                      f"{row['reason']}")
    report.append("")

    report.append(f"{'total':<34} lines {line_percent:5.1f}%   branches {branch_percent:5.1f}%   "
                  f"cover points {len(covers) - len(missed_covers)} of {len(covers)}")

    text = "\n".join(report)
    print(text)
    (out / "summary.txt").write_text(text + "\n")
    for row in rows:
        if used[row["number"]] == 0:
            failures.append(f"exclusions.tsv:{row['number']}: excludes no point")
    if not covers:
        failures.append("no cover point in the data")

    figures = {
        "complete": not failures,
        "lines": [total[0], total[1]],
        "branches": [total[2], total[3]],
        "files": {name: list(f) for name, f in files.items()},
        "covers": [[source, name, count] for (source, name), count in sorted(covers.items())],
    }
    (out / FIGURES).write_text(json.dumps(figures, indent=1) + "\n")


# ============================================================================
# Check
# ============================================================================

def check(out, strict):
    """Fails below the required share or on a cover point never reached.

    A cover point listed in unreached.tsv may stay at zero unless strict is
    set, the way a known-failing test is kept out of make ci. Its row must
    name a cover point of the data, and a listed point that is reached is
    reported so that its row can go.
    """
    path = out / FIGURES
    if not path.is_file():
        print(f"FAIL: {path} missing, run make coverage first")
        return 1
    try:
        figures = json.loads(path.read_text())
        lines_hit, lines = figures["lines"]
        branches_hit, branches = figures["branches"]
        covers = figures["covers"]
        complete = figures["complete"]
    except (ValueError, KeyError, TypeError) as error:
        print(f"FAIL: {path} not understood: {error}")
        return 1
    problems = []
    try:
        known = {row["point"]: row["reason"] for row in
                 read_table(HERE / "unreached.tsv", ["point", "reason"], empty=True)}
    except CheckError as error:
        problems.append(str(error))
        known = {}
    if not complete:
        problems.append("the collecting run had failures, so its figures are incomplete")
    if not lines or not branches or not covers:
        problems.append("no lines, branches or cover points measured")
    line_percent = percent(lines_hit, lines)
    branch_percent = percent(branches_hit, branches)
    for kind, share in (("lines", line_percent), ("branches", branch_percent)):
        if share < REQUIRED:
            problems.append(f"{kind} {share:.1f}% below {REQUIRED:.0f}%")
    names = {name for _source, name, _count in covers}
    for name in sorted(set(known) - names):
        problems.append(f"unreached.tsv: {name} is not a cover point of the data")
    missed = [(source, name) for source, name, count in covers if count == 0]
    listed = [(source, name) for source, name in missed if name in known]
    for source, name in missed:
        if strict or name not in known:
            problems.append(f"cover point never reached: {source} {name}")
    print(f"lines {lines_hit} / {lines} ({line_percent:.1f}%), "
          f"branches {branches_hit} / {branches} ({branch_percent:.1f}%), "
          f"cover points {len(covers) - len(missed)} of {len(covers)}")
    if not strict:
        for source, name in listed:
            print(f"known unreached (unreached.tsv): {source} {name}: {known[name]}")
        for name in sorted(set(known) & names - {name for _source, name in missed}):
            print(f"reached, so its row in unreached.tsv can go: {name}")
    for problem in problems:
        print(f"FAIL: {problem}")
    passed = 0 if problems else 1
    print(f"coverage-check: {passed} passed, {1 - passed} failed")
    return 1 if problems else 0


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Coverage of the RTL under Verilator")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and summarize the data of an earlier run")
    parser.add_argument("--top-tests", default="",
                        help="top-level test targets, each run on the top build")
    parser.add_argument("--check", action="store_true",
                        help="check the figures of the last run against the requirement")
    parser.add_argument("--strict", action="store_true",
                        help="with --check, fail on every unreached cover point, listed or not")
    parser.add_argument("--write-run-times", action="store_true",
                        help=f"write {RUN_TIMES} from the times of the last complete run")
    arguments = parser.parse_args()

    out = Path(arguments.out)
    if arguments.check:
        return check(out, arguments.strict)
    if arguments.write_run_times:
        try:
            write_run_times(out)
        except (CheckError, OSError, ValueError) as error:
            print(f"FAIL: {error}")
            return 1
        return 0

    root = Path.cwd()
    out.mkdir(parents=True, exist_ok=True)
    log = Log()
    start = time.monotonic()
    try:
        builds, runs, skipped = plan(arguments.top_tests.split())
        if not arguments.report_only:
            for path in (out / "merged.dat", out / "summary.txt", out / FIGURES):
                if path.exists():
                    path.unlink()
            build_and_run(builds, runs, out, arguments.jobs, arguments.timeout, log)
            with open(out / "times.tsv", "w") as handle:
                handle.write("kind\tbuild\trun\twall_s\tprocessor_s\n")
                for kind, build, run, seconds, cpu in sorted(log.times):
                    handle.write(f"{kind}\t{build}\t{run}\t{seconds:.1f}\t{cpu:.1f}\n")
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        summarize(out, builds, runs, skipped, root, log.failures,
                  None if arguments.report_only else time.monotonic() - start,
                  usage.ru_utime + usage.ru_stime)
    except (CheckError, OSError, subprocess.CalledProcessError) as error:
        log.failures.append(str(error))
    if log.failures:
        figures = out / FIGURES
        if figures.exists():
            data = json.loads(figures.read_text())
            data["complete"] = False
            figures.write_text(json.dumps(data, indent=1) + "\n")
        print(f"{len(log.failures)} failures:")
        for failure in log.failures:
            print(f"  {failure}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
