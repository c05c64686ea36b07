#!/usr/bin/env python3

import argparse
import concurrent.futures
import contextlib
import json
import re
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET = 90.0
TOP_BENCH = "tb_fce"
SIM_FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "--x-assign", "unique",
             "--x-initial", "unique", "--output-groups", "0", "--output-split", "8000",
             "--output-split-cfuncs", "2000", "--coverage-line", "--coverage-user"]
COVER_SOURCES = {"tb_fce": ["dv/sva/cal_fce_cover.sv"]}

# Instrumented benches are compiled at -O1, and tb_frag at -O0 because its model is one large
# file that takes most of an hour at -O1. The rules of dv/sim_opt.mk still apply, which a
# command-line OPT_FAST would override.
OPT_MAKEFILE = "include {sim_opt}\nOPT_FAST = {level}\nOPT_GLOBAL = -O1\n"
UNOPTIMIZED_BENCHES = {"tb_frag"}

# Only the RTL gets line, branch and toggle points. coverage_off leaves the cover properties and
# covergroups of the bound checkers in place.
COVERAGE_CONFIG = '`verilator_config\ncoverage_off -file "dv/*"\n'

# UNITS
UNITS = [("parser", r"cal_parser"), ("hash", r"cal_hash"),
         ("flow_cache", r"cal_(flow_cache|cache_)"),
         ("miss_tracker", r"cal_(miss_tracker|tracker_)"),
         ("rule_search", r"cal_(rule_search|search_)"),
         ("update_ctrl", r"cal_update_"), ("frag_table", r"cal_frag_"), ("regs", r"cal_regs\."),
         ("result_arb", r"cal_result_arb"), ("top", r"cal_fce\."),
         ("wrappers", r"cal_(sram_sp|regfile|rst_sync)\."), ("packages", r"cal_pkg\.")]
ENGINE_UNITS = [unit for unit, _ in UNITS[:9]]
BRANCH_KINDS = {"if", "else", "elsif", "case", "default"}
EXCLUSION = re.compile(r"^(rtl/\S+\.sv):(\d+)(?:-(\d+))?$")


def unit_of(path):
    if path.startswith("rtl/"):
        return next((unit for unit, pattern in UNITS if re.match(pattern, Path(path).name)), None)
    return None


def recorded_command(folder, tb):
    """The Verilator command line that built a bench, as Verilator recorded it."""
    for path in (folder / "sim" / tb).glob("V*__verFiles.dat"):
        for line in path.read_text(errors="replace").splitlines():
            if line.startswith("C "):
                return line
    return ""


def build(tb, jobs, flags, work, resume):
    """Build one instrumented bench, return an error string or None."""
    folder = work / "sim" / tb
    binary = folder / "sim"
    sources = [path for name in ("rtl", "dv") for path in (ROOT / name).rglob("*")
               if path.suffix in (".sv", ".svh", ".v", ".f", ".vlt", ".mk")]
    if resume and binary.exists() and all(flag in recorded_command(work, tb) for flag in flags) \
            and all(path.stat().st_mtime < binary.stat().st_mtime for path in sources):
        print(f"REUSE {tb}", flush=True)
        return None
    folder.mkdir(parents=True, exist_ok=True)
    binary.unlink(missing_ok=True)
    options = work / ("opt_O0.mk" if tb in UNOPTIMIZED_BENCHES else "opt.mk")
    command = ["verilator", *flags, "-j", str(jobs), "-MAKEFLAGS", f"-f {options}",
               str(work / "coverage.vlt"), "-f", f"dv/{tb}.f", *COVER_SOURCES.get(tb, []),
               "--Mdir", str(folder), "-o", "sim"]
    log = work / "log" / ("build-" + tb.replace("/", "-") + ".log")
    start = time.monotonic()
    with log.open("w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    print(f"BUILD {tb} {time.monotonic() - start:.0f} s", flush=True)
    return f"build failed, log {run_tests.shown(log)}" if status.returncode else None


# DATA FILE
def read_points(path):
    """Points of a Verilator coverage data file as (fields, count). Any other line is an error."""
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != "# SystemC::Coverage-3":
        raise ValueError(f"{path}: not a Verilator coverage data file")
    points = []
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)\s*$", line)
        if not match:
            raise ValueError(f"{path}:{number}: not a coverage point: {line[:100]!r}")
        fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:])
        kind = next((name for name in ("covergroup", "user", "toggle", "branch", "line")
                     if fields.get("t") == name or fields.get("page", "").startswith("v_" + name)),
                    None)
        if kind is None:
            raise ValueError(f"{path}:{number}: unknown point type {fields.get('t')!r}")
        points.append((kind, fields, int(match.group(2))))
    return points


def spans(text):
    numbers = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


def report(points, unreachable, toggle_required):
    """Print the report, return True when it fails. Instances of one module are merged."""
    excluded = defaultdict(set)
    for name in unreachable:
        match = EXCLUSION.match(name)
        if match:
            excluded[match[1]] |= set(range(int(match[2]), int(match[3] or match[2]) + 1))
    lines, branches, blocks = (defaultdict(lambda: defaultdict(int)) for _ in range(3))
    toggles = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    bins = defaultdict(int)
    kinds = {kind for kind, _, _ in points}
    for kind, fields, count in points:
        path, page = fields.get("f", ""), fields.get("page", "")
        if kind == "covergroup":
            bins[fields.get("h", "")] += count
            continue
        if kind == "user":
            bins[page.partition("/")[2] + "." + fields.get("o", "")] += count
            continue
        unit = unit_of(path)
        if unit is None:
            continue
        if kind == "toggle":
            # A bit counts once it has both risen and fallen.
            match = re.match(r"^(.+):(0->1|1->0)$", fields.get("o", ""))
            if not match:
                raise ValueError(f"toggle point without a direction: {fields.get('o')!r}")
            toggles[unit][(path, page.partition("/")[2], match[1])][match[2] == "1->0"] += count
            continue
        span = fields.get("S", fields.get("l", ""))
        if spans(span) and spans(span) <= excluded[path]:
            continue
        if kind == "line":
            for number in spans(span):
                lines[unit][(path, number)] += count
            blocks[unit][(path, span)] += count
        if kind == "branch" or fields.get("o") in BRANCH_KINDS:
            branches[unit][(path, fields.get("l"), fields.get("n"), fields.get("o"))] += count

    # Data completeness. With the top level in the data, a unit without points means that the
    # data is incomplete, not that the unit is covered.
    missing = [f"no {kind} points in the data" for kind in ["line"] + ["toggle"] * toggle_required
               if kind not in kinds]
    present = set(lines) | set(branches) | set(toggles)
    top = "top" in present
    for unit in ENGINE_UNITS if top else [unit for unit, _ in UNITS if unit in present]:
        engine = unit in ENGINE_UNITS
        for table, label, wanted in ((lines, "line", True), (branches, "branch", engine),
                                     (toggles, "toggle", toggle_required and engine)):
            if wanted and unit not in table:
                missing.append(f"no {label} points for unit {unit}")
    for kind, label in (("user", "cover property"), ("covergroup", "covergroup")) if top else ():
        if kind not in kinds:
            missing.append(f"no {label} points although the top level was run")
    for text in missing:
        print(f"FAIL coverage-data {text}")
    failed = bool(missing)

    # UNITS
    print(f"Unit lines and branches, target {TARGET:.0f}%, toggle as measured")
    for unit in (unit for unit, _ in UNITS if unit in lines):
        figures = []
        for table, label in ((lines, "lines"), (branches, "branches")):
            hit = sum(1 for count in table[unit].values() if count)
            total = len(table[unit])
            figures.append((100.0 * hit / total if total else 100.0, f"{hit}/{total}", label))
        status = "PASS" if all(share >= TARGET for share, _, _ in figures) else "FAIL"
        failed |= status == "FAIL"
        text = " ".join(f"{label} {share:.1f}% ({ratio})" for share, ratio, label in figures)
        if unit in toggles:
            both = sum(1 for rise, fall in toggles[unit].values() if rise and fall)
            bits = len(toggles[unit])
            text += f" toggle {100.0 * both / bits:.1f}% ({both}/{bits} bits)"
        print(f"{status} coverage-{unit} {text}")

    print("\nLargest uncovered blocks per unit")
    for unit in (unit for unit, _ in UNITS if unit in blocks):
        missed = sorted((-len(spans(span)), path, span) for (path, span), count in
                        blocks[unit].items() if not count)
        for size, path, span in missed[:5]:
            print(f"UNCOVERED {unit} {path}:{span} ({-size} lines)")

    print("\nExcluded lines")
    for name in sorted(name for name in unreachable if EXCLUSION.match(name)):
        print(f"EXCLUDED {name}: {unreachable[name]}")

    print("\nCover points")
    for name in sorted(set(bins) | {name for name in unreachable if not EXCLUSION.match(name)}):
        if bins.get(name):
            print(f"HIT {name} {bins[name]}")
        elif name in unreachable:
            print(f"UNREACHABLE {name}: {unreachable[name]}")
        else:
            failed = True
            print(f"MISS {name}")
    return failed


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
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--merge", action="append", default=[], type=Path, metavar="FOLDER",
                        help="also merge the tests of an earlier run's folder")
    options = parser.parse_args()
    work = options.work.resolve()
    outcome_path = work / "outcomes.txt"
    start = time.monotonic()
    all_tests = run_tests.read_table(ROOT / "dv" / "tests.list", 2)
    selected = [test for test in all_tests if re.search(options.filter, test[0])]
    known = {row[0] for row in run_tests.read_table(ROOT / "dv" / "known_failures.txt", 1)}
    flags = SIM_FLAGS + ["--coverage-toggle"] * options.toggle
    ok = True

    if not options.report_only:
        for name in ("log", "data"):
            (work / name).mkdir(parents=True, exist_ok=True)
        (work / "merged.dat").unlink(missing_ok=True)
        done = set()
        if options.resume and outcome_path.exists():
            done = {line.split()[0] for line in outcome_path.read_text().splitlines()
                    if line.split()[1:2] in (["PASS"], ["KNOWN"])}
        elif not options.resume:
            outcome_path.unlink(missing_ok=True)
            for stale in (work / "data").glob("*.dat"):
                stale.unlink()
        # Tests start longest first once a run has recorded their times.
        durations = json.loads((work / "durations.json").read_text()) \
            if (work / "durations.json").exists() else {}
        tests = sorted((test for test in selected if test[0] not in done),
                       key=lambda test: -durations.get(test[0], 0.0))
        (work / "coverage.vlt").write_text(COVERAGE_CONFIG)
        for name, level in (("opt.mk", "-O1"), ("opt_O0.mk", "-O0")):
            (work / name).write_text(OPT_MAKEFILE.format(sim_opt=ROOT / "dv" / "sim_opt.mk",
                                                         level=level))

        # CORES
        # The top level builds on all cores but one while the unit benches build one at a time
        # on the last, and every test takes one core as soon as its bench is built.
        free = [options.jobs]
        condition = threading.Condition()
        lock = threading.Lock()
        outcomes = {}

        @contextlib.contextmanager
        def cores(count):
            with condition:
                condition.wait_for(lambda: free[0] >= count)
                free[0] -= count
            try:
                yield
            finally:
                with condition:
                    free[0] += count
                    condition.notify_all()

        def run_one(test, error):
            if error:
                outcome = ("fail", error, 0.0)
            else:
                with cores(1):
                    data = work / "data" / f"{test[0]}.dat"
                    data.unlink(missing_ok=True)
                    outcome = run_tests.run(test, options.timeout, work / "log", work / "sim", ROOT,
                                            [f"+verilator+coverage+file+{data}"])
            status = "PASS" if outcome[0] == "pass" else "KNOWN" if test[0] in known else "FAIL"
            with lock:
                outcomes[test[0]] = (status, outcome[1])
                durations[test[0]] = outcome[2]
                with outcome_path.open("a") as handle:
                    handle.write(f"{test[0]} {status}\n")
            print(f"{'DONE' if status == 'PASS' else 'FAILED'} {test[0]} {outcome[1]}", flush=True)

        def lane(benches, jobs, pool):
            futures = []
            for tb in benches:
                with cores(jobs):
                    error = build(tb, jobs, flags, work, options.resume)
                futures += [pool.submit(run_one, test, error) for test in tests if test[1] == tb]
            for future in futures:
                future.result()

        benches = sorted({test[1] for test in tests})
        top_jobs = max(1, options.jobs - 1)
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs + 2) as pool:
            lanes = [pool.submit(lane, [tb for tb in benches if tb == TOP_BENCH], top_jobs, pool),
                     pool.submit(lane, [tb for tb in benches if tb != TOP_BENCH], 1, pool)]
            for future in lanes:
                future.result()
        for test in tests:
            status, detail = outcomes[test[0]]
            ok &= status != "FAIL"
            print(f"{status} {test[0]} {detail}")
        (work / "durations.json").write_text(json.dumps(durations, indent=1))
        print(f"MEASURE coverage_run_seconds {time.monotonic() - start:.0f}")

    # MERGE
    # A known failure still drove the design, so its data is kept. A test that failed otherwise
    # is left out and fails the run. --merge adds the tests of earlier runs that this run did
    # not repeat, and then every test of dv/tests.list is required.
    folders = [folder.resolve() for folder in options.merge]
    if outcome_path.exists() or not folders:
        folders.insert(0, work)
    chosen = {}
    for folder in reversed(folders):
        if not (folder / "outcomes.txt").exists():
            print(f"FAIL coverage, no {run_tests.shown(folder / 'outcomes.txt')} to merge")
            ok = False
            continue
        for line in (folder / "outcomes.txt").read_text().splitlines():
            if line.strip():
                chosen[line.split()[0]] = (folder, line.split()[1])
    bench_of = {test[0]: test[1] for test in all_tests}
    inputs = []
    for name, (folder, status) in sorted(chosen.items()):
        data = folder / "data" / f"{name}.dat"
        where = run_tests.shown(data)
        if name not in bench_of or status == "FAIL":
            ok = False
            reason = "failed under coverage" if status == "FAIL" else "is not in dv/tests.list"
            print(f"FAIL {name} {reason}, {where} left out")
        elif not data.exists():
            ok &= status != "PASS"
            print(f"{'FAIL' if status == 'PASS' else status} {name} wrote no data file")
        elif options.toggle and "--coverage-toggle" not in recorded_command(folder, bench_of[name]):
            ok = False
            print(f"FAIL {name} has no record of a build with toggle coverage, {where} left out")
        else:
            inputs.append(str(data))
            print(f"MERGED {name} {status} {where}")
    for test in all_tests if options.merge else selected:
        if test[0] not in chosen:
            ok = False
            print(f"FAIL {test[0]} was not run, no data")
    if not inputs:
        print("FAIL coverage, no coverage data written")
        return 1
    print(f"MEASURE coverage_tests_merged {len(inputs)}")

    # REPORT
    # verilator_coverage merges the data and annotates the sources, and the summary per unit
    # and per cover point is read from the merged file.
    merged = work / "merged.dat"
    annotated = work / "annotated"
    for command in (["--write", str(merged)] + inputs,
                    ["--annotate", str(annotated), "--annotate-points", "--annotate-min", "1",
                     str(merged)]):
        status = subprocess.run(["verilator_coverage", *command], cwd=ROOT, capture_output=True,
                                text=True)
        if status.returncode:
            print(f"FAIL coverage, verilator_coverage {command[0]}: {status.stderr.strip()[:200]}")
            return 1
    print(f"NOTE sources with unhit points annotated in {run_tests.shown(annotated)}")
    unreachable = {row[0]: " ".join(row[1:])
                   for row in run_tests.read_table(ROOT / "dv" / "cover_unreachable.txt", 1)}
    try:
        failed = report(read_points(merged), unreachable, options.toggle)
    except ValueError as error:
        failed = True
        print(f"FAIL coverage-data {error}")
    print(f"MEASURE coverage_total_seconds {time.monotonic() - start:.0f}")
    return 1 if failed or not ok else 0


if __name__ == "__main__":
    sys.exit(main())
