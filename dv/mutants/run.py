#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw  # noqa: E402

ROOT = draw.ROOT
WORK = ROOT / "build" / "mutants"
SNAPSHOT = WORK / "snapshot"
RESULT_PASS = re.compile(r"^RESULT PASS checks=(\d+)\s*$", re.MULTILINE)
ERROR_LINE = re.compile(r"^(%Error|ERROR).*$", re.MULTILINE)  # the verdict of run_tests.py
FIRST_COMPLAINT = re.compile(r"^.*(%Fatal|%Error|ERROR|[Mm]ismatch|[Ff]ail).*$", re.MULTILINE)
MAXIMUM_WAIVED = 2


def read_tests():
    tests = {}
    for line in (SNAPSHOT / "dv" / "tests.list").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            fields = line.split()
            tests[fields[0]] = (fields[1], fields[2:])
    return tests


def missing_lists(bench):
    """File lists that the testbench needs and that do not exist yet."""
    missing, pending = [], [Path("dv") / f"{bench}.f"]
    while pending:
        path = pending.pop()
        if not (SNAPSHOT / path).exists():
            missing.append(str(path))
            continue
        for line in (SNAPSHOT / path).read_text().splitlines():
            match = re.match(r"^\s*-f\s+(\S+)", line)
            if match:
                pending.append(Path(match.group(1)))
    return missing


def source_size(bench):
    """Bytes of every source a testbench reads, a rough measure of its verilation time."""
    total, pending = 0, [Path("dv") / f"{bench}.f"]
    while pending:
        path = SNAPSHOT / pending.pop()
        if not path.exists():
            continue
        for line in path.read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            match = re.match(r"^-f\s+(\S+)", line)
            if match:
                pending.append(Path(match.group(1)))
            elif line and not line.startswith(("-", "+")) and (SNAPSHOT / line).exists():
                total += (SNAPSHOT / line).stat().st_size
    return total


def take_snapshot():
    """Freeze rtl/, dv/ and the Makefile, so that every copy of a run sees the same sources."""
    if SNAPSHOT.exists():
        shutil.rmtree(SNAPSHOT)
    SNAPSHOT.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", SNAPSHOT / "rtl")
    shutil.copytree(ROOT / "dv", SNAPSHOT / "dv", ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy2(ROOT / "Makefile", SNAPSHOT / "Makefile")


def prepare(folder):
    """A fresh copy of the snapshot's rtl/, with its dv/ and Makefile seen through links."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(SNAPSHOT / "rtl", folder / "rtl")
    (folder / "dv").symlink_to(SNAPSHOT / "dv")
    (folder / "Makefile").symlink_to(SNAPSHOT / "Makefile")


def compiler_cache():
    """Environment that sends the C++ of every copy through one ccache, when it is installed.
    Paths are taken relative to the work folder unless CCACHE_BASEDIR is set already, so a file
    that Verilator writes the same in two copies compiles once."""
    if not shutil.which("ccache"):
        return None
    environment = dict(os.environ)
    environment["OBJCACHE"] = "ccache"
    environment.setdefault("CCACHE_DIR", str(WORK / "ccache"))
    environment.setdefault("CCACHE_BASEDIR", str(WORK))
    environment.setdefault("CCACHE_NOHASHDIR", "1")
    environment.setdefault("CCACHE_MAXSIZE", "8G")
    environment.setdefault("CCACHE_SLOPPINESS",
                           "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return environment


def build(folder, bench, jobs, environment=None):
    log = folder / f"build-{bench.replace('/', '-')}.log"
    start = time.monotonic()
    with log.open("w") as handle:
        status = subprocess.run(
            ["make", "--no-print-directory", f"SIM_BUILD_JOBS={jobs}", f"build/sim/{bench}/sim"],
            cwd=folder, stdout=handle, stderr=subprocess.STDOUT, env=environment)
    seconds = time.monotonic() - start
    return status.returncode == 0, log, seconds


def tree_build(bench):
    """The tree's own build of a testbench, when it was verilated from exactly the sources of the
    snapshot, none of them changed after it, and its compile units are one a generated file.
    None otherwise."""
    folder = ROOT / "build" / "sim" / bench
    binary = folder / "sim"
    listing = folder / f"V{bench}__verFiles.dat"
    classes = folder / f"V{bench}_classes.mk"
    if not binary.exists() or not listing.exists() or not classes.exists():
        return None

    # A build whose generated files were joined by job count shares no compile unit with a copy
    # built with another count, so the copies would miss the cache. Such a bench is built anew.
    if "_vm_classes_" in classes.read_text():
        return None
    built = binary.stat().st_mtime
    sources = ["Makefile", "dv/sim_opt.mk"]
    for line in listing.read_text().splitlines():
        match = re.match(r'^S\s.*"([^"]+)"$', line)
        if match and not match.group(1).startswith("/"):
            sources.append(match.group(1))
    for name in sources:
        source = ROOT / name
        copy = SNAPSHOT / name
        if not source.exists() or not copy.exists() or source.stat().st_mtime > built:
            return None
        if source.read_bytes() != copy.read_bytes():
            return None
    return folder if len(sources) > 2 else None


def simulate(folder, name, bench, plusargs, timeout):
    """Run one test in a copy; return (outcome, detail, seconds), outcome pass, fail or timeout."""
    arguments = [str(folder / "build" / "sim" / bench / "sim"), "+verilator+rand+reset+2"]
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        arguments.append("+verilator+seed+1")
    arguments += plusargs
    log = folder / f"{name}.log"
    start = time.monotonic()
    with log.open("w") as handle:
        handle.write(" ".join(arguments) + "\n")
        handle.flush()
        process = subprocess.Popen(arguments, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"no end after {timeout:.0f} s", timeout
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace")
    error = ERROR_LINE.search(text)
    passed = RESULT_PASS.search(text)
    if code != 0 or error or not passed or int(passed.group(1)) == 0:
        complaint = FIRST_COMPLAINT.search(text.split("\n", 1)[-1])
        first = complaint.group(0) if complaint else f"exit code {code}, no RESULT PASS line"
        return "fail", re.sub(r"\s+", " ", first).strip()[:140], seconds
    return "pass", f"checks={passed.group(1)}", seconds


def locate(row):
    """Line number of the row's old text in the snapshot, or None when the line is gone."""
    path = SNAPSHOT / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    recorded = int(row["line"])
    if 0 < recorded <= len(lines) and lines[recorded - 1].strip() == row["old"]:
        return recorded
    found = [number for number, text in enumerate(lines, 1) if text.strip() == row["old"]]
    if not found:
        return None
    return min(found, key=lambda number: abs(number - recorded))


def plant(folder, row, number):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))


def prove(folder, row):
    """eqy on the module of the mutated file, unmutated snapshot against the copy."""
    if not shutil.which("eqy"):
        return False, "eqy is not on PATH"
    text = (folder / row["file"]).read_text()
    module = re.search(r"^module\s+(\w+)", text, re.MULTILINE)
    if not module:
        return False, "no module in the mutated file"
    top = module.group(1)
    packages = sorted(path.name for path in (SNAPSHOT / "rtl").glob("*_pkg.sv"))
    others = sorted(path.name for path in (SNAPSHOT / "rtl").glob("*.sv")
                    if not path.name.endswith("_pkg.sv"))
    sources = ["cal_pkg.sv"] + [name for name in packages if name != "cal_pkg.sv"] + others
    work = folder / "eqy"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir()
    sections = []
    for side, root in (("gold", SNAPSHOT / "rtl"), ("gate", folder / "rtl")):
        files = " ".join(str(root / name) for name in sources)
        sections.append(f"[{side}]\nread_slang --top {top} {files}\n"
                        f"prep -top {top}\n")
    sections.append("[strategy sat]\nuse sat\ndepth 5\n")
    (work / "mutant.eqy").write_text("\n".join(sections))
    where = f"eqy log {(work / 'eqy.log').relative_to(ROOT)}"
    with (work / "eqy.log").open("w") as handle:
        try:
            status = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=1200)
        except subprocess.TimeoutExpired:
            return False, f"no end after 1200 s, {where}"
    return status.returncode == 0, where


def run_row(row, tests, baseline, options):
    """Return (result, detail, line) for one row, result killed, survived, timeout or removed."""
    number = locate(row)
    if number is None:
        return "removed", "line gone", row["line"]
    bench, plusargs = tests[row["test"]]
    folder = WORK / row["id"]
    prepare(folder)
    plant(folder, row, number)
    moved = f"line moved from {row['line']}, " if str(number) != row["line"] else ""
    built, log, build_seconds = build(folder, bench, options.build_jobs, options.environment)
    if not built:
        # Only an error in the mutated file removes the row, anything else is a broken run.
        if row["file"] in log.read_text(errors="replace"):
            return "removed", f"does not build, log {log.relative_to(ROOT)}", str(number)
        return "not-run", f"build failed outside {row['file']}, log {log.relative_to(ROOT)}", \
            row["line"]
    timeout = max(options.minimum_timeout, options.timeout_factor * baseline[row["test"]])
    outcome, detail, seconds = simulate(folder, row["test"], bench, plusargs, timeout)
    if not options.keep:
        shutil.rmtree(folder / "build", ignore_errors=True)
    result = {"fail": "killed", "pass": "survived", "timeout": "timeout"}[outcome]
    detail = f"{moved}{detail} ({seconds:.0f} s, build {build_seconds:.0f} s)"
    if result == "survived" and row["note"].startswith("equivalent:"):
        proved, where = prove(folder, row)
        detail += f", {'eqy proves it equivalent' if proved else 'eqy finds no equivalence'}, {where}"
    return result, detail, str(number)


def save(table, finished):
    """Write the finished rows into the table, read again because a run of other units may have
    written it meanwhile. A removed row leaves the table with a comment line."""
    rows, comments = draw.read_table(table)
    done = {row["id"]: row for row in finished}
    kept = []
    for row in rows:
        row = done.get(row["id"], row)
        if row["result"] == "removed":
            comments.append(f"# removed {row['id']} ({row['detail']}): {row['file']}:{row['line']} "
                            f"{row['operator']} | {row['old']} | {row['new']}")
        else:
            kept.append(row)
    draw.write_table(kept, comments, table)
    return kept


def prove_rows(selected):
    """The eqy proof alone of every selected row noted as equivalent."""
    failed = 0
    for row in selected:
        if not row["note"].startswith("equivalent:"):
            continue
        name = f"mutant-{row['id']}-eqy"
        number = locate(row)
        if number is None:
            failed += 1
            print(f"FAIL {name}, line gone from {row['file']}")
            continue
        folder = WORK / row["id"]
        prepare(folder)
        plant(folder, row, number)
        start = time.monotonic()
        proved, where = prove(folder, row)
        seconds = time.monotonic() - start
        if proved:
            print(f"PASS {name} proved equivalent in {seconds:.0f} s, {where}")
        else:
            failed += 1
            print(f"FAIL {name} not proved in {seconds:.0f} s, {where}")
    return 1 if failed else 0


def report(selected):
    """CI verdict of each row. A survivor whose note names the missing stimulus is a known
    gap and does not fail the run, and every other survivor, time-out or row not run fails."""
    failed = 0
    for row in selected:
        name = f"mutant-{row['id']}"
        where = f"{row['unit']} {row['file']}:{row['line']}, {row['test']}"
        proved = row["note"].startswith("equivalent:") and "eqy proves it equivalent" in row["detail"]
        if row["result"] == "killed":
            print(f"PASS {name} killed ({where}): {row['detail']}")
        elif row["result"] == "survived" and proved:
            print(f"PASS {name} survived, proved equivalent by eqy ({where})")
        elif row["result"] == "survived" and row["note"].startswith("gap:"):
            print(f"KNOWN {name} survived ({where}), {row['note']}")
        elif row["result"] == "survived" and row["note"].startswith("waived:"):
            print(f"KNOWN {name} survived, waived ({where}), {row['note'][7:].strip()}")
        else:
            failed += 1
            print(f"FAIL {name} {row['result']} ({where}): {row['detail']}")
    return 1 if failed else 0


def main():
    global WORK, SNAPSHOT
    parser = argparse.ArgumentParser(
        description="Plant each mutant of the table in a copy of rtl/ and run its test there.")
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of one build")
    parser.add_argument("--ids", default="", help="comma-separated row ids, all rows if empty")
    parser.add_argument("--timeout-factor", type=float, default=5.0,
                        help="wall-clock limit as a multiple of the test's own time")
    parser.add_argument("--minimum-timeout", type=float, default=60.0)
    parser.add_argument("--keep", action="store_true", help="keep each mutant's build")
    parser.add_argument("--units", default="", help="units, all units if empty")
    parser.add_argument("--check", action="store_true",
                        help="print one PASS, FAIL or KNOWN line a row and leave the table as it is")
    parser.add_argument("--prove", action="store_true",
                        help="only rerun the eqy proof of each row noted as equivalent")
    parser.add_argument("--no-cache", action="store_true", help="compile without ccache")
    parser.add_argument("--reuse-tree", action="store_true",
                        help="take the unmutated build from build/sim/ when it is up to date")
    parser.add_argument("--work", type=Path, default=WORK,
                        help="folder of the copies, separate for runs side by side")
    parser.add_argument("--table", type=Path, default=draw.TABLE)
    options = parser.parse_args()
    WORK = options.work.resolve()
    SNAPSHOT = WORK / "snapshot"
    options.environment = None if options.no_cache else compiler_cache()
    started = time.monotonic()

    table = options.table.resolve()
    rows, comments = draw.read_table(table)
    if not rows:
        sys.exit(f"{table} has no rows")
    chosen = set(filter(None, options.ids.split(",")))
    units = set(re.split(r"[\s,]+", options.units.strip())) - {""}
    selected = [row for row in rows if (not chosen or row["id"] in chosen)
                and (not units or row["unit"] in units)]
    if not selected:
        sys.exit(f"no row of {table} matches the ids and units given")
    take_snapshot()
    tests = read_tests()
    if options.prove:
        return prove_rows(selected)
    print(f"NOTE C++ compiled {'through ccache' if options.environment else 'without ccache'}",
          flush=True)

    # Rows whose test cannot run yet
    runnable = []
    for row in selected:
        if row["test"] not in tests:
            row["result"], row["detail"] = "not-run", "test not in dv/tests.list"
            continue
        missing = missing_lists(tests[row["test"]][0])
        if missing:
            row["result"], row["detail"] = "not-run", f"missing {' '.join(missing)}"
            continue
        runnable.append(row)

    # The unmutated copy must pass every test that is used
    baseline = {}
    base = WORK / "base"
    prepare(base)
    benches = sorted({tests[row["test"]][0] for row in runnable})
    reused = {}
    if options.reuse_tree:
        for bench in benches:
            folder = tree_build(bench)
            if folder:
                (base / "build" / "sim").mkdir(parents=True, exist_ok=True)
                (base / "build" / "sim" / bench).symlink_to(folder)
                reused[bench] = (True, folder / f"V{bench}__verFiles.dat", 0.0)
                print(f"BASELINE build {bench} taken from {folder.relative_to(ROOT)}", flush=True)
    fresh = [bench for bench in benches if bench not in reused]
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        builds = dict(zip(fresh, pool.map(
            lambda bench: build(base, bench, options.build_jobs, options.environment), fresh)))
    built = {bench: success for bench, (success, _, _) in reused.items()}
    for bench, (success, log, seconds) in builds.items():
        print(f"BASELINE build {bench} {'ok' if success else 'failed'} {seconds:.0f} s, "
              f"log {log.relative_to(ROOT)}", flush=True)
        built[bench] = success
    names = sorted({row["test"] for row in runnable})
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        outcomes = dict(zip(names, pool.map(
            lambda name: simulate(base, name, tests[name][0], tests[name][1], 1800)
            if built[tests[name][0]] else ("fail", "does not build", 0.0), names)))
    for name in names:
        outcome, detail, seconds = outcomes[name]
        print(f"BASELINE {name} {outcome} {detail} {seconds:.1f} s")
        if outcome == "pass":
            baseline[name] = seconds
    for row in runnable:
        if row["test"] not in baseline:
            row["result"] = "not-run"
            row["detail"] = f"{row['test']} fails without a mutant: {outcomes[row['test']][1]}"
    runnable = [row for row in runnable if row["test"] in baseline]
    if not options.check:
        save(table, [row for row in selected if row not in runnable])

    # Mutants, each saved as it ends so that a stopped run keeps what it finished. Rows of the
    # largest testbench start first, so that its long verilations do not trail the run.
    sizes = {bench: source_size(bench) for bench in benches}
    runnable.sort(key=lambda row: -sizes[tests[row["test"]][0]])
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(run_row, row, tests, baseline, options): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            row["result"], row["detail"], row["line"] = future.result()
            print(f"{row['id']} {row['result']} {row['detail']}", flush=True)
            if not options.check:
                save(table, [row])

    print(f"MUTANTS {len(runnable)} rows run in {time.monotonic() - started:.0f} s", flush=True)
    if options.environment:
        subprocess.run(["ccache", "--show-stats"], env=options.environment)
    if options.check:
        return report(selected)

    kept = save(table, selected)

    # Summary
    counts = {}
    for row in kept:
        counts[row["result"]] = counts.get(row["result"], 0) + 1
    print(" ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    waived = [row for row in kept if row["note"].startswith("waived:")]
    open_rows = [row for row in kept if row["result"] in ("survived", "timeout")
                 and not row["note"].startswith("waived:")
                 and not (row["note"].startswith("equivalent:")
                          and "eqy proves it equivalent" in row["detail"])]
    for row in open_rows:
        print(f"OPEN {row['id']} {row['result']} {row['file']}:{row['line']} {row['new']}")
    if len(waived) > MAXIMUM_WAIVED:
        print(f"FAIL {len(waived)} waived rows, at most {MAXIMUM_WAIVED} allowed")
        return 1
    return 1 if open_rows else 0


if __name__ == "__main__":
    sys.exit(main())
