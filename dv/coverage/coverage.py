#!/usr/bin/env python3
# ============================================================================
# coverage.py : Verilator line and branch coverage of the RTL
# ============================================================================

import argparse
import concurrent.futures
import fnmatch
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
RTL_DIR = "rtl"
REQUIRED = 90.0

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD", "--timescale", "1ns/1ps",
]


class CheckError(Exception):
    pass


# ============================================================================
# Tables
# ============================================================================

def read_table(path, columns):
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
    if header is None or not rows:
        raise CheckError(f"{path}: no rows")
    return rows


def plan():
    builds = read_table(HERE / "builds.tsv", ["build", "files", "top", "defines"])
    runs = read_table(HERE / "runs.tsv",
                      ["build", "run", "seed", "random_start", "plusargs", "checks"])
    names = [build["build"] for build in builds]
    if len(set(names)) != len(names):
        raise CheckError("builds.tsv: a build is named twice")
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
    return builds, runs


# ============================================================================
# Build and run
# ============================================================================

class Log:
    def __init__(self):
        self.lock = threading.Lock()
        self.failures = []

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


def build_one(build, out, jobs, log):
    directory = out / build["build"]
    directory.mkdir(parents=True, exist_ok=True)
    for stale in directory.glob("*.dat"):
        stale.unlink()
    command = ["verilator", *VERILATOR_FLAGS, "-j", str(jobs),
               "--Mdir", str(directory / "obj"), "-f", build["files"],
               "--top-module", build["top"], "-o", "sim"]
    if build["defines"] != "-":
        command += [f"+define+{define}" for define in build["defines"].split(",")]
    start = time.monotonic()
    with open(directory / "build.log", "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    binary = directory / "obj" / "sim"
    if result.returncode != 0 or not binary.is_file():
        log.fail(f"build {build['build']}: exit {result.returncode}, "
                 f"see {directory / 'build.log'}")
        return False
    log.say(f"built  {build['build']:<18} {seconds:6.0f} s")
    return True


def run_one(run, out, timeout, log):
    directory = out / run["build"]
    data = directory / f"{run['run']}.dat"
    text_log = directory / f"{run['run']}.log"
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
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            code = result.returncode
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
        log.say(f"passed {name:<40} {seconds:6.0f} s")


def build_and_run(builds, runs, out, jobs, timeout, log):
    # The top builds take longest, so they start first and their runs are
    # queued as soon as each build is done.
    build_jobs = max(1, jobs // 2)
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=jobs)
    run_futures = []
    futures_lock = threading.Lock()

    def build_then_queue(build):
        if build_one(build, out, build_jobs, log):
            with futures_lock:
                for run in runs:
                    if run["build"] == build["build"]:
                        run_futures.append(run_pool.submit(run_one, run, out, timeout, log))

    with concurrent.futures.ThreadPoolExecutor(max_workers=4) as build_pool:
        for future in [build_pool.submit(build_then_queue, build) for build in builds]:
            future.result()
    with futures_lock:
        pending = list(run_futures)
    for future in pending:
        future.result()
    run_pool.shutdown()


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


def read_points(path, root):
    """Points of one data file as {(file, line, column, type, comment): (count, lines)}."""
    if not path.is_file():
        raise CheckError(f"{path}: coverage data missing")
    points = {}
    text = path.read_text(errors="strict").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage-"):
        raise CheckError(f"{path}: not a Verilator coverage data file")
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
        source = os.path.relpath(os.path.abspath(fields["f"]), root)
        anchor = int(fields["l"])
        lines = parse_lines(fields["S"]) if fields.get("S") else {anchor}
        ident = (source, anchor, fields.get("n", ""), fields["t"], fields.get("o", ""))
        count, seen = points.get(ident, (0, set()))
        points[ident] = (count + int(match.group(2)), seen | lines)
    return points


def raw_summary(path):
    """Point totals by type as verilator_coverage itself reports them."""
    result = subprocess.run(["verilator_coverage", str(path)], capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"verilator_coverage {path}: exit {result.returncode}: {result.stderr}")
    totals = {}
    for line in result.stdout.splitlines():
        match = re.match(r"\s+(line|branch)\s*:\s*[\d.]+% \((\d+)/(\d+)\)", line)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(totals) != {"line", "branch"}:
        raise CheckError(f"verilator_coverage {path}: no line and branch summary")
    return totals


def check_raw(path, root):
    """The parser must count the same points as verilator_coverage."""
    totals = {}
    for line in path.read_text().splitlines()[1:]:
        fields = dict(item.partition("\x02")[::2]
                      for item in re.fullmatch(r"C '(.*)' \d+", line).group(1).split("\x01")[1:])
        hit = int(line.rsplit(" ", 1)[1]) > 0
        seen = totals.setdefault(fields["t"], [0, 0])
        seen[0] += hit
        seen[1] += 1
    reference = raw_summary(path)
    for kind in ("line", "branch"):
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


def excluded_lines(rows, files):
    """{file: {line: reason}} and the number of lines each row excludes."""
    excluded = {}
    used = {}
    for row in rows:
        matched = [name for name in files if fnmatch.fnmatch(name, row["file"])]
        where = row["where"]
        for name in matched:
            lines = set()
            if re.fullmatch(r"\d+-\d+", where):
                first, last = (int(value) for value in where.split("-"))
                lines = set(range(first, last + 1))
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
        used[row["number"]] = 0
    return excluded, used


# ============================================================================
# Summary
# ============================================================================

def measure(points, excluded, used):
    """Per file: [lines hit, lines, branches hit, branches]."""
    by_file = {}
    line_state = {}
    for (source, anchor, _column, kind, _comment), (count, lines) in points.items():
        if not source.startswith(RTL_DIR + "/"):
            continue
        skip = excluded.get(source, {})
        if anchor in skip:
            used[skip[anchor]] += 1
            continue
        figures = by_file.setdefault(source, [0, 0, 0, 0])
        if kind == "branch":
            figures[2] += count > 0
            figures[3] += 1
        elif kind == "line":
            for line in lines - set(skip):
                state = line_state.setdefault((source, line), True)
                line_state[(source, line)] = state and count > 0
    for (source, _line), hit in line_state.items():
        figures = by_file[source]
        figures[0] += hit
        figures[1] += 1
    return by_file


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def format_row(name, figures):
    lines_hit, lines, branches_hit, branches = figures
    return (f"{name:<34} {lines_hit:>6} / {lines:<6} {percent(lines_hit, lines):6.1f}%   "
            f"{branches_hit:>5} / {branches:<5} {percent(branches_hit, branches):6.1f}%")


def summarize(out, builds, runs, root, failures):
    data = [out / run["build"] / f"{run['run']}.dat" for run in runs]
    present = [path for path in data if path.is_file()]
    for path in data:
        if not path.is_file():
            failures.append(f"{path}: coverage data missing")
    if not present:
        raise CheckError("no coverage data to merge")

    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, present)],
                   check=True)
    annotated = out / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all",
                    "--annotate-min", "1", "--annotate-points", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    check_raw(merged, root)

    rtl_files = sorted(str(path.relative_to(root)) for path in (root / RTL_DIR).glob("*.sv"))
    rows = read_table(HERE / "exclusions.tsv", ["file", "where", "reason"])
    excluded, used = excluded_lines(rows, rtl_files)
    points = read_points(merged, root)
    by_file = measure(points, excluded, used)

    report = []
    report.append("Line and branch coverage of rtl/ under Verilator (make coverage)")
    if failures:
        report.append(f"INCOMPLETE: {len(failures)} builds, runs or data files failed")
    report.append("")
    compiled = set()
    for build in builds:
        compiled |= list_files(build["files"])
    report.append(f"{'file':<34} {'lines hit / total':>24}   {'branches hit / total':>22}")
    total = [0, 0, 0, 0]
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
        total = [a + b for a, b in zip(total, figures)]
    report.append(format_row("total", total))
    report.append("")

    # Per testbench, over the RTL files each one compiles
    report.append("Per testbench")
    for build in builds:
        own = [path for path in present if path.parent.name == build["build"]]
        if not own:
            report.append(f"{build['build']:<34} no data")
            continue
        own_points = {}
        for path in own:
            for ident, (count, lines) in read_points(path, root).items():
                seen = own_points.get(ident, (0, set()))
                own_points[ident] = (seen[0] + count, seen[1] | lines)
        figures = [0, 0, 0, 0]
        for part in measure(own_points, excluded, {key: 0 for key in used}).values():
            figures = [a + b for a, b in zip(figures, part)]
        report.append(format_row(build["build"], figures))
    report.append("")

    report.append(f"Below the required {REQUIRED:.0f}% of lines or branches")
    for name in rtl_files:
        figures = by_file.get(name)
        if figures is None:
            continue
        line_percent = percent(figures[0], figures[1])
        branch_percent = percent(figures[2], figures[3])
        if line_percent < REQUIRED or branch_percent < REQUIRED:
            report.append(f"{name:<34} lines {line_percent:5.1f}%   branches {branch_percent:5.1f}%")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    verdict = ("below" if min(line_percent, branch_percent) < REQUIRED else "meets")
    report.append(f"{'total':<34} lines {line_percent:5.1f}%   branches {branch_percent:5.1f}%   "
                  f"{verdict} {REQUIRED:.0f}%")
    report.append("")

    report.append("Points never reached")
    missed = sorted((source, anchor, kind, comment)
                    for (source, anchor, _column, kind, comment), (count, _lines) in points.items()
                    if count == 0 and source.startswith(RTL_DIR + "/")
                    and anchor not in excluded.get(source, {}))
    for source, anchor, kind, comment in missed:
        report.append(f"{source + ':' + str(anchor):<34} {kind:<7} {comment}")
    if not missed:
        report.append("none")
    report.append("")

    report.append("Exclusions (dv/coverage/exclusions.tsv)")
    for row in rows:
        report.append(f"{row['file']:<20} {row['where']:<20} {used[row['number']]:>5} points   "
                      f"{row['reason']}")
    report.append("")

    text = "\n".join(report)
    print(text)
    (out / "summary.txt").write_text(text + "\n")
    for row in rows:
        if used[row["number"]] == 0:
            failures.append(f"exclusions.tsv:{row['number']}: excludes no point")


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL under Verilator")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per run")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and summarize the data of an earlier run")
    arguments = parser.parse_args()

    root = Path.cwd()
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    log = Log()
    start = time.monotonic()
    try:
        builds, runs = plan()
        if not arguments.report_only:
            for path in (out / "merged.dat", out / "summary.txt"):
                if path.exists():
                    path.unlink()
            build_and_run(builds, runs, out, arguments.jobs, arguments.timeout, log)
        summarize(out, builds, runs, root, log.failures)
    except (CheckError, OSError, subprocess.CalledProcessError) as error:
        log.failures.append(str(error))
    print(f"coverage: {time.monotonic() - start:.0f} s")
    if log.failures:
        print(f"{len(log.failures)} failures:")
        for failure in log.failures:
            print(f"  {failure}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
