#!/usr/bin/env python3

import argparse
import concurrent.futures
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
WORK = ROOT / "build" / "coverage"
TARGET = 90.0
SIM_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "--x-assign", "unique",
             "--x-initial", "unique", "--coverage-line", "--coverage-user"]

# Instrumented benches are compiled at -O1, which gcc finishes far sooner than -Os. tb_frag
# is compiled at -O0, because its model is one large file that takes most of an hour at -O1
# and its tests are short. The parser bench must not be, as its tests then run a hundred times
# longer. The testbench rules of dv/sim_opt.mk are kept, because a command-line OPT_FAST would
# override them and put the top-level stimulus file back at full optimization.
OPT_MAKEFILE = """include {sim_opt}
OPT_FAST = {level}
OPT_GLOBAL = -O1
"""
UNOPTIMIZED_BENCHES = {"tb_frag"}

# Testbench files are left uninstrumented. Their cover properties and covergroups are still
# counted, since coverage_off only removes line, branch and toggle points.
COVERAGE_CONFIG = """`verilator_config
coverage_off -file "dv/*"
"""
TOP_BENCH = "tb_fce"

# Functional cover points are added to the benches that hold the engine.
COVER_SOURCES = {"tb_fce": ["dv/sva/cal_fce_cover.sv"]}

# RTL files by unit of cal_fce
UNITS = [
    ("parser", r"cal_parser"),
    ("hash", r"cal_hash"),
    ("flow_cache", r"cal_(flow_cache|cache_)"),
    ("miss_tracker", r"cal_(miss_tracker|tracker_)"),
    ("rule_search", r"cal_(rule_search|search_)"),
    ("update_ctrl", r"cal_update_"),
    ("frag_table", r"cal_frag_"),
    ("regs", r"cal_regs\."),
    ("result_arb", r"cal_result_arb"),
    ("top", r"cal_fce\."),
    ("wrappers", r"cal_(sram_sp|regfile|rst_sync)\."),
    ("packages", r"cal_pkg\."),
]

BRANCH_KINDS = {"if", "else", "elsif", "case", "default"}


def unit_of(path):
    name = Path(path).name
    if not path.startswith("rtl/"):
        return None
    for unit, pattern in UNITS:
        if re.match(pattern, name):
            return unit
    return None


def changed_sources(folder, tb):
    """Sources whose size or time differs from what Verilator recorded when it built the bench."""
    changed = []
    for path in (folder / "sim" / tb).glob("V*__verFiles.dat"):
        for line in path.read_text(errors="replace").splitlines():
            fields = line.split()
            if not line.startswith("S ") or len(fields) < 8:
                continue
            source = Path(fields[-1].strip('"'))
            source = source if source.is_absolute() else ROOT / source
            if not source.exists() or (source.stat().st_size, int(source.stat().st_mtime)) \
                    != (int(fields[1]), int(fields[5])):
                changed.append(shown(source))
    return changed


def build(tb, jobs, toggle, log_dir, resume=False):
    extra = COVER_SOURCES.get(tb.split("/")[-1], [])
    flags = SIM_FLAGS + (["--coverage-toggle"] if toggle else [])
    mdir = WORK / "sim" / tb
    mdir.mkdir(parents=True, exist_ok=True)
    options = WORK / ("opt_O0.mk" if tb in UNOPTIMIZED_BENCHES else "opt.mk")
    command = (["verilator"] + flags + ["-j", str(jobs), "-MAKEFLAGS", f"-f {options}",
                                        str(WORK / "coverage.vlt"), "-f", f"dv/{tb}.f"] + extra
               + ["--Mdir", str(mdir), "-o", "sim"])

    # A resumed run keeps a finished bench built with the same coverage flags, and names the
    # sources that changed after it was built.
    if resume and (mdir / "sim").exists():
        recorded = build_flags(WORK, tb).removeprefix("C ").strip('"').split()
        if all(flag in recorded for flag in flags):
            changed = changed_sources(WORK, tb)
            print(f"REUSE {tb}" + (f", changed since its build: {' '.join(changed)}"
                                   if changed else ""), flush=True)
            return None
    (mdir / "sim").unlink(missing_ok=True)
    log = log_dir / ("build-" + tb.replace("/", "-") + ".log")
    start = time.monotonic()
    with log.open("w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    print(f"BUILD {tb} {time.monotonic() - start:.0f} s", flush=True)
    if status.returncode != 0:
        return f"build failed, see {log.relative_to(ROOT)}"
    return None


def run(test, timeout, log_dir):
    name, tb, plusargs = test[0], test[1], test[2:]
    data = WORK / "data" / f"{name}.dat"
    data.unlink(missing_ok=True)
    arguments = [str(WORK / "sim" / tb / "sim"), "+verilator+rand+reset+2",
                 f"+verilator+coverage+file+{data}"]
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        arguments.append("+verilator+seed+1")
    arguments += plusargs
    log = log_dir / f"{name}.log"
    start = time.monotonic()
    with log.open("w") as handle:
        handle.write(" ".join(arguments) + "\n")
        handle.flush()
        process = subprocess.Popen(arguments, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, f"timeout after {timeout:.0f} s, log {log.relative_to(ROOT)}"
    elapsed = time.monotonic() - start
    text = log.read_text(errors="replace")
    match = run_tests.RESULT_PASS.search(text)
    if code != 0 or run_tests.ERROR_LINE.search(text) or not match or int(match.group(1)) == 0:
        return False, f"failed, log {log.relative_to(ROOT)}"
    return True, f"{elapsed:.1f} s"


# DATA FILE
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
KINDS = {"line", "branch", "toggle", "user", "covergroup"}
TOGGLE = re.compile(r"^(.+):(0->1|1->0)$")


class DataError(Exception):
    pass


def read_points(path):
    """Reads a Verilator coverage data file. Any line that is not a point is an error."""
    points = {}
    with path.open(errors="replace") as handle:
        if handle.readline().rstrip("\n") != HEADER:
            raise DataError(f"{path}: first line is not '{HEADER}'")
        for number, line in enumerate(handle, 2):
            if not line.strip():
                continue
            match = POINT.match(line)
            if not match:
                raise DataError(f"{path}:{number}: not a coverage point: {line[:100]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise DataError(f"{path}:{number}: field without a value: {item[:60]!r}")
                fields[key] = value
            kind = fields.get("t")
            if kind not in KINDS and not fields.get("page", "").startswith("v_"):
                raise DataError(f"{path}:{number}: unknown point type {kind!r}")
            points[match.group(1)] = (fields, int(match.group(2)))
    return points


def span_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


EXCLUSION = re.compile(r"^(rtl/\S+\.sv):(\d+(?:-\d+)?)$")

# Units of cal_fce that every run holding the top level must report
ENGINE_UNITS = ["parser", "hash", "flow_cache", "miss_tracker", "rule_search", "update_ctrl",
                "frag_table", "regs", "result_arb"]


def kind_of(fields):
    kind = fields.get("t")
    page = fields.get("page", "")
    for name in ("covergroup", "user", "toggle", "branch", "line"):
        if kind == name or page.startswith("v_" + name):
            return name
    raise DataError(f"point of unknown type: {fields}")


def report(points, unreachable, out, toggle_required):
    # Entries of the form file:lines in the unreachable list exclude RTL lines.
    excluded = defaultdict(set)
    for name, reason in unreachable.items():
        match = EXCLUSION.match(name)
        if match:
            excluded[match.group(1)] |= span_lines(match.group(2))

    # Instances of one module are merged, a point counts as hit in any of them.
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    blocks = defaultdict(lambda: defaultdict(int))
    toggles = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    bins = {}
    kinds_seen = set()
    for fields, count in points.values():
        kind = kind_of(fields)
        kinds_seen.add(kind)
        path = fields.get("f", "")
        page = fields.get("page", "")

        # A cover property is named by its module and label and a covergroup bin by its
        # path in the group, so a point counts as hit in any instance and any bench.
        if kind == "covergroup":
            name = fields.get("h", "")
            bins[name] = bins.get(name, 0) + count
            continue
        if kind == "user":
            name = page.partition("/")[2] + "." + fields.get("o", "")
            bins[name] = bins.get(name, 0) + count
            continue

        unit = unit_of(path)
        if unit is None:
            continue

        # A toggle bit is covered once it has both risen and fallen.
        if kind == "toggle":
            match = TOGGLE.match(fields.get("o", ""))
            if not match:
                raise DataError(f"toggle point without a direction: {fields.get('o')!r}")
            bit = (path, page.partition("/")[2], match.group(1))
            toggles[unit][bit][0 if match.group(2) == "0->1" else 1] += count
            continue

        # A point that lies wholly inside an excluded range of its file is left out.
        spans = span_lines(fields.get("S", fields.get("l", "")))
        if spans and spans <= excluded.get(path, set()):
            continue
        if kind == "line":
            for number in spans:
                lines[unit][(path, number)] += count
            key = (path, fields.get("S", fields.get("l")))
            blocks[unit][key] += count
        if kind == "branch" or (kind == "line" and fields.get("o") in BRANCH_KINDS):
            branches[unit][(path, fields.get("l"), fields.get("n"), fields.get("o"))] += count

    # SECTIONS
    # The top level holds every unit, so with it present a unit without points means the
    # data is incomplete, not that the unit is covered.
    missing = []
    if "line" not in kinds_seen:
        missing.append("no line points in the data")
    if toggle_required and "toggle" not in kinds_seen:
        missing.append("no toggle points in the data")
    present = {unit for table in (lines, branches, toggles) for unit in table}
    wanted = ENGINE_UNITS if "top" in present else [u for u, _ in UNITS if u in present]
    for unit in wanted:
        if unit not in lines:
            missing.append(f"no line points for unit {unit}")
        if unit in ENGINE_UNITS and unit not in branches:
            missing.append(f"no branch points for unit {unit}")
        if toggle_required and unit in ENGINE_UNITS and unit not in toggles:
            missing.append(f"no toggle points for unit {unit}")
    if "top" in present:
        for kind, label in (("user", "cover property"), ("covergroup", "covergroup")):
            if kind not in kinds_seen:
                missing.append(f"no {label} points although the top level was run")
    failed = bool(missing)
    for text in missing:
        print(f"FAIL coverage-data {text}", file=out)

    # UNITS
    print("Unit lines and branches, target {:.0f}%, toggle as measured".format(TARGET), file=out)
    for unit, _ in UNITS:
        if unit not in lines:
            continue
        line_hit = sum(1 for count in lines[unit].values() if count)
        branch_hit = sum(1 for count in branches[unit].values() if count)
        line_pct = percent(line_hit, len(lines[unit]))
        branch_pct = percent(branch_hit, len(branches[unit]))
        status = "PASS" if line_pct >= TARGET and branch_pct >= TARGET else "FAIL"
        failed |= status == "FAIL"
        text = (f"{status} coverage-{unit} lines {line_pct:.1f}% ({line_hit}/{len(lines[unit])})"
                f" branches {branch_pct:.1f}% ({branch_hit}/{len(branches[unit])})")
        if unit in toggles:
            bits = toggles[unit].values()
            both = sum(1 for rise, fall in bits if rise and fall)
            text += f" toggle {percent(both, len(bits)):.1f}% ({both}/{len(bits)} bits)"
        print(text, file=out)

    # Every unhit block, branch and toggle bit goes to its own file, the largest blocks to the
    # report. Bits that did not toggle both ways are grouped by signal.
    print("\nLargest uncovered blocks per unit", file=out)
    with (WORK / "uncovered.txt").open("w") as listing:
        for unit, _ in UNITS:
            missed = sorted(((len(span_lines(span)), path, span) for (path, span), count
                             in blocks[unit].items() if count == 0),
                            key=lambda item: (-item[0], item[1]))
            for rank, (size, path, span) in enumerate(missed):
                print(f"BLOCK {unit} {path}:{span} ({size} lines)", file=listing)
                if rank < 5:
                    print(f"UNCOVERED {unit} {path}:{span} ({size} lines)", file=out)
            for (path, line, _, kind), count in sorted(branches[unit].items()):
                if count == 0:
                    print(f"BRANCH {unit} {path}:{line} {kind}", file=listing)
            signals = defaultdict(lambda: [0, 0])
            for (path, module, bit), (rise, fall) in toggles[unit].items():
                signal_name = re.sub(r"\[\d+\]$", "", bit)
                signals[(path, module, signal_name)][1] += 1
                if not (rise and fall):
                    signals[(path, module, signal_name)][0] += 1
            for (path, module, signal_name), (idle, width) in sorted(signals.items()):
                if idle:
                    print(f"TOGGLE {unit} {module}.{signal_name} {idle} of {width} bits",
                          file=listing)

    print("\nExcluded lines", file=out)
    for name, reason in sorted(unreachable.items()):
        if EXCLUSION.match(name):
            print(f"EXCLUDED {name}: {reason}", file=out)

    print("\nCover points", file=out)
    for name in sorted(bins):
        if bins[name]:
            print(f"HIT {name} {bins[name]}", file=out)
        elif name in unreachable:
            print(f"UNREACHABLE {name}: {unreachable[name]}", file=out)
        else:
            failed = True
            print(f"MISS {name}", file=out)
    for name in sorted(set(unreachable) - set(bins)):
        if not EXCLUSION.match(name):
            print(f"UNREACHABLE {name}: {unreachable[name]}", file=out)
    return failed


def shown(path):
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def build_flags(folder, tb):
    """The Verilator command line that built a bench, as Verilator recorded it."""
    for path in (folder / "sim" / tb).glob("V*__verFiles.dat"):
        for line in path.read_text(errors="replace").splitlines():
            if line.startswith("C "):
                return line
    return ""


class Lanes:
    """Shares the cores between the top-level lane and the unit lane. A lane that is done
    hands its cores to the other."""

    def __init__(self, top, unit):
        self.free = {"top": top, "unit": unit}
        self.done = set()
        self.condition = threading.Condition()

    def take(self, lane):
        with self.condition:
            self.condition.wait_for(lambda: self.free[lane] > 0)
            self.free[lane] -= 1

    def finish(self, lane):
        other = "unit" if lane == "top" else "top"
        with self.condition:
            self.done.add(lane)
            self.free[other] += self.free[lane]
            self.free[lane] = 0
            self.condition.notify_all()

    def release(self, lane):
        """Gives a core back to whichever lane is still running."""
        with self.condition:
            target = lane if lane not in self.done else ("unit" if lane == "top" else "top")
            self.free[target] += 1
            self.condition.notify_all()


def main():
    parser = argparse.ArgumentParser(description="Run dv/tests.list with coverage and report it.")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=float, default=1800.0)
    parser.add_argument("--filter", default="")
    parser.add_argument("--toggle", action=argparse.BooleanOptionalAction, default=True,
                        help="toggle coverage, on unless --no-toggle")
    parser.add_argument("--report-only", action="store_true", help="merge and report only")
    parser.add_argument("--resume", action="store_true",
                        help="keep the results so far, run the other tests, reuse built benches")
    parser.add_argument("--work", help="build and data folder, build/coverage if not given")
    parser.add_argument("--merge", action="append", default=[], metavar="FOLDER",
                        help="also merge the tests of an earlier run's folder")
    options = parser.parse_args()
    global WORK
    if options.work:
        WORK = Path(options.work).resolve()

    log_dir = WORK / "log"
    data_dir = WORK / "data"
    merged = WORK / "merged.dat"
    durations_path = WORK / "durations.json"
    outcome_path = WORK / "outcomes.txt"
    start = time.monotonic()
    ok = True
    all_tests = run_tests.read_table(ROOT / "dv" / "tests.list", 2)
    tests = [test for test in all_tests if re.search(options.filter, test[0])]
    selected = list(tests)
    if not options.report_only:
        log_dir.mkdir(parents=True, exist_ok=True)
        data_dir.mkdir(parents=True, exist_ok=True)
        merged.unlink(missing_ok=True)
        if options.resume:
            statuses = dict(line.split()[:2] for line in outcome_path.read_text().splitlines()
                            if line.strip()) if outcome_path.exists() else {}
            tests = [test for test in tests if statuses.get(test[0]) not in ("PASS", "KNOWN")]
        else:
            for stale in data_dir.glob("*.dat"):
                stale.unlink()
            outcome_path.unlink(missing_ok=True)
        (WORK / "coverage.vlt").write_text(COVERAGE_CONFIG)
        for name, level in (("opt.mk", "-O1"), ("opt_O0.mk", "-O0")):
            (WORK / name).write_text(OPT_MAKEFILE.format(sim_opt=ROOT / "dv" / "sim_opt.mk",
                                                         level=level))
        known = {row[0] for row in run_tests.read_table(ROOT / "dv" / "known_failures.txt", 1)}
        durations = json.loads(durations_path.read_text()) if durations_path.exists() else {}

        # The top level builds and runs on all cores but one, while the unit benches build and
        # run one at a time on the last core. Tests start longest first once a run has
        # recorded their times, and a lane that is done hands its cores to the other.
        benches = sorted({test[1] for test in tests})
        top_cores = max(1, options.jobs - 1) if TOP_BENCH in benches else 0
        lanes = Lanes(top_cores, options.jobs - top_cores)
        outcomes = {}
        lock = threading.Lock()

        def lane_of(tb):
            return "top" if tb == TOP_BENCH else "unit"

        def ordered(tb):
            return sorted((test for test in tests if test[1] == tb),
                          key=lambda test: -durations.get(test[0], 0.0))

        def run_one(test, error):
            lane = lane_of(test[1])
            if error:
                result = (False, error)
            else:
                lanes.take(lane)
                try:
                    result = run(test, options.timeout, log_dir)
                finally:
                    lanes.release(lane)
            status = "PASS" if result[0] else ("KNOWN" if test[0] in known else "FAIL")
            with lock:
                outcomes[test[0]] = result
                with outcome_path.open("a") as handle:
                    handle.write(f"{test[0]} {status}\n")
            print(f"{'DONE' if result[0] else 'FAILED'} {test[0]} {result[1]}", flush=True)

        def top_lane(pool):
            if not top_cores:
                return
            error = build(TOP_BENCH, options.jobs, options.toggle, log_dir, options.resume)
            for future in [pool.submit(run_one, test, error) for test in ordered(TOP_BENCH)]:
                future.result()
            lanes.finish("top")

        def unit_lane():
            for tb in benches:
                if tb == TOP_BENCH:
                    continue
                lanes.take("unit")
                try:
                    error = build(tb, 1, options.toggle, log_dir, options.resume)
                finally:
                    lanes.release("unit")
                for test in ordered(tb):
                    run_one(test, error)
            lanes.finish("unit")

        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs + 2) as pool:
            futures = [pool.submit(unit_lane), pool.submit(top_lane, pool)]
            for future in futures:
                future.result()

        for test in tests:
            passed, detail = outcomes[test[0]]
            match = re.match(r"([0-9.]+) s$", detail)
            if match:
                durations[test[0]] = float(match.group(1))
            if passed:
                print(f"PASS {test[0]} {detail}")
            elif test[0] in known:
                print(f"KNOWN {test[0]} {detail}")
            else:
                ok = False
                print(f"FAIL {test[0]} {detail}")
        durations_path.write_text(json.dumps(durations, indent=1))
        print(f"MEASURE coverage_run_seconds {time.monotonic() - start:.0f}")

    # A known failure still drives the design, so its data is kept. An unexpected failure is
    # left out and fails the run, and a test with no data is named. With --report-only the
    # tests recorded so far are merged, and --merge adds the tests of earlier runs that this
    # run did not repeat.
    folders = [Path(folder).resolve() for folder in options.merge]
    if outcome_path.exists() or not folders:
        folders.insert(0, WORK)
    bench_of = {test[0]: test[1] for test in all_tests}
    chosen = {}
    for folder in reversed(folders):
        path = folder / "outcomes.txt"
        if not path.exists():
            print(f"FAIL coverage, no {path} to merge")
            ok = False
            continue
        for line in path.read_text().splitlines():
            if line.strip():
                name, status = line.split()[:2]
                chosen[name] = (folder, status)

    inputs = []
    notes = []
    for name, (folder, status) in sorted(chosen.items()):
        data = folder / "data" / f"{name}.dat"
        where = shown(data)
        if name not in bench_of:
            ok = False
            notes.append(f"FAIL {name} is not in dv/tests.list, {where} left out")
        elif status == "FAIL":
            ok = False
            notes.append(f"FAIL {name} failed under coverage, {where} left out")
        elif not data.exists():
            if status == "PASS":
                ok = False
                notes.append(f"FAIL {name} passed but wrote no data file")
            else:
                notes.append(f"{status} {name} wrote no data file, nothing merged")
        elif options.toggle and "--coverage-toggle" not in build_flags(folder, bench_of[name]):
            ok = False
            notes.append(f"FAIL {name} has no record of a build with toggle coverage, {where} left out")
        else:
            inputs.append(str(data))
            notes.append(f"MERGED {name} {status} {where}")
    for test in all_tests if options.merge else selected:
        if test[0] not in chosen:
            ok = False
            notes.append(f"FAIL {test[0]} was not run, no data")
    for text in notes:
        print(text)
    if not inputs:
        print("FAIL coverage, no coverage data written")
        return 1
    print(f"MEASURE coverage_tests_merged {len(inputs)}")
    subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True,
                   cwd=ROOT, stdout=subprocess.DEVNULL)

    if not merged.exists():
        print(f"FAIL coverage, {shown(merged)} is missing")
        return 1
    unreachable = {row[0]: " ".join(row[1:])
                   for row in run_tests.read_table(ROOT / "dv" / "cover_unreachable.txt", 1)}
    report_path = WORK / "report.txt"
    with report_path.open("w") as out:
        print("Data files", file=out)
        for text in notes:
            print(text, file=out)
        print(file=out)
        try:
            failed = report(read_points(merged), unreachable, out, options.toggle)
        except DataError as error:
            failed = True
            print(f"FAIL coverage-data {error}", file=out)
    print(report_path.read_text(), end="")
    print(f"MEASURE coverage_total_seconds {time.monotonic() - start:.0f}")
    return 1 if failed or not ok else 0


if __name__ == "__main__":
    sys.exit(main())
