#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent / "scripts")]
import draw  # noqa: E402
import run_tests  # noqa: E402

ROOT = draw.ROOT
MAXIMUM_WAIVED = 2


def prepare(folder, snapshot):
    """A fresh copy of the snapshot's rtl/, with its dv/ and Makefile seen through links."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(snapshot / "rtl", folder / "rtl")
    for name in ("dv", "Makefile"):
        (folder / name).symlink_to(snapshot / name)


def locate(row, snapshot):
    """Line of the row's old text nearest to the recorded one, None when the line is gone."""
    path = snapshot / row["file"]
    lines = path.read_text().splitlines() if path.exists() else []
    found = [number for number, text in enumerate(lines, 1) if text.strip() == row["old"]]
    return min(found, key=lambda number: abs(number - int(row["line"])), default=None)


def plant(folder, row, number):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))


def tree_build(bench):
    """The tree's own build of a bench when it is newer than every source, else None."""
    binary = ROOT / "build" / "sim" / bench / "sim"
    sources = [ROOT / "Makefile"] + [path for folder in ("rtl", "dv") for path in
                                     (ROOT / folder).rglob("*") if path.suffix in
                                     (".sv", ".svh", ".f", ".vlt", ".mk", ".v")]
    if binary.exists() and all(path.stat().st_mtime < binary.stat().st_mtime for path in sources):
        return binary.parent
    return None


def prove(folder, row, snapshot):
    """eqy of the mutated module against the snapshot's, return (proved, where)."""
    top = re.search(r"^module\s+(\w+)", (folder / row["file"]).read_text(), re.MULTILINE)
    if not shutil.which("eqy") or not top:
        return False, "eqy is not on PATH" if top else "no module in the mutated file"
    names = sorted(path.name for path in (snapshot / "rtl").glob("*.sv"))
    names.sort(key=lambda name: (name != "cal_pkg.sv", not name.endswith("_pkg.sv")))
    work = folder / "eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir()
    script = ""
    for side, rtl in (("gold", snapshot / "rtl"), ("gate", folder / "rtl")):
        files = " ".join(str(rtl / name) for name in names)
        script += f"[{side}]\nread_slang --top {top[1]} {files}\nprep -top {top[1]}\n\n"
    (work / "mutant.eqy").write_text(script + "[strategy sat]\nuse sat\ndepth 5\n")
    where = f"eqy log {run_tests.shown(work / 'eqy.log')}"
    with (work / "eqy.log").open("w") as handle:
        try:
            status = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=1200)
        except subprocess.TimeoutExpired:
            return False, f"no end after 1200 s, {where}"
    return status.returncode == 0, where


def proved(row):
    return row["note"].startswith("equivalent:") and "eqy proves it equivalent" in row["detail"]


def run_row(row, tests, baseline, options):
    """Return (result, detail, line), result killed, survived, timeout, not-run or removed."""
    number = locate(row, options.snapshot)
    if number is None:
        return "removed", "line gone", row["line"]
    bench = tests[row["test"]][1]
    folder = options.work / row["id"]
    prepare(folder, options.snapshot)
    plant(folder, row, number)
    moved = f"line moved from {row['line']}, " if str(number) != row["line"] else ""
    start = time.monotonic()
    error = run_tests.build(bench, options.build_jobs, folder, folder, options.environment)
    build_seconds = time.monotonic() - start
    if error:
        # Only an error in the mutated file removes the row, anything else is a broken run.
        log = (folder / ("build-" + bench.replace("/", "-") + ".log")).read_text(errors="replace")
        if row["file"] in log:
            return "removed", f"does not build, {error[len('build failed, '):]}", str(number)
        return "not-run", f"build failed outside {row['file']}, {error}", row["line"]
    timeout = max(options.minimum_timeout, options.timeout_factor * baseline[row["test"]])
    status, detail, seconds = run_tests.run(tests[row["test"]], timeout, folder,
                                            folder / "build" / "sim", folder)
    if not options.keep:
        shutil.rmtree(folder / "build", ignore_errors=True)
    result = {"fail": "killed", "pass": "survived", "timeout": "timeout"}[status]
    detail = re.sub(r", log .*$", "", detail)
    detail = f"{moved}{detail} ({seconds:.0f} s, build {build_seconds:.0f} s)"
    if result == "survived" and row["note"].startswith("equivalent:"):
        equal, where = prove(folder, row, options.snapshot)
        verdict = "eqy proves it equivalent" if equal else "eqy finds no equivalence"
        detail += f", {verdict}, {where}"
    return result, detail, str(number)


def save(table, finished):
    """Write finished rows into the table as it stands now. A removed row leaves a comment."""
    rows, comments = draw.read_table(table)
    done = {row["id"]: row for row in finished}
    kept = []
    for row in (done.get(row["id"], row) for row in rows):
        if row["result"] == "removed":
            comments.append(f"# removed {row['id']} ({row['detail']}): {row['file']}:{row['line']} "
                            f"{row['operator']} | {row['old']} | {row['new']}")
        else:
            kept.append(row)
    draw.write_table(kept, comments, table)
    return kept


def report(selected):
    """One CI line a row. A survivor noted as a gap or waived is KNOWN, anything else FAIL."""
    failed = 0
    for row in selected:
        name = f"mutant-{row['id']}"
        where = f"{row['unit']} {row['file']}:{row['line']}, {row['test']}"
        if row["result"] == "killed":
            print(f"PASS {name} killed ({where}): {row['detail']}")
        elif row["result"] == "survived" and proved(row):
            print(f"PASS {name} survived, proved equivalent by eqy ({where})")
        elif row["result"] == "survived" and row["note"].startswith(("gap:", "waived:")):
            print(f"KNOWN {name} survived ({where}), {row['note']}")
        else:
            failed += 1
            print(f"FAIL {name} {row['result']} ({where}): {row['detail']}")
    return 1 if failed else 0


def prove_rows(selected, options):
    failed = 0
    for row in (row for row in selected if row["note"].startswith("equivalent:")):
        name = f"mutant-{row['id']}-eqy"
        number = locate(row, options.snapshot)
        if number is None:
            failed += 1
            print(f"FAIL {name}, line gone from {row['file']}")
            continue
        folder = options.work / row["id"]
        prepare(folder, options.snapshot)
        plant(folder, row, number)
        start = time.monotonic()
        equal, where = prove(folder, row, options.snapshot)
        failed += not equal
        verdict = "PASS {} proved equivalent" if equal else "FAIL {} not proved"
        print(f"{verdict.format(name)} in {time.monotonic() - start:.0f} s, {where}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Run each mutant of the table in a copy of rtl/.")
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs of one build")
    parser.add_argument("--ids", default="", help="row ids, all rows if empty")
    parser.add_argument("--units", default="", help="units, all units if empty")
    parser.add_argument("--timeout-factor", type=float, default=5.0,
                        help="wall-clock limit as a multiple of the test's own time")
    parser.add_argument("--minimum-timeout", type=float, default=60.0)
    parser.add_argument("--keep", action="store_true", help="keep each mutant's build")
    parser.add_argument("--check", action="store_true",
                        help="print one PASS, FAIL or KNOWN line a row, leave the table as it is")
    parser.add_argument("--prove", action="store_true",
                        help="only rerun the eqy proof of each row noted as equivalent")
    parser.add_argument("--no-cache", action="store_true", help="compile without ccache")
    parser.add_argument("--reuse-tree", action="store_true",
                        help="take the unmutated build from build/sim/ when it is up to date")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--table", type=Path, default=draw.TABLE)
    options = parser.parse_args()
    options.work = options.work.resolve()
    options.snapshot = options.work / "snapshot"
    started = time.monotonic()

    # Every copy of one C++ file that Verilator writes the same is compiled once.
    options.environment = None
    if not options.no_cache and shutil.which("ccache"):
        options.environment = dict(os.environ, OBJCACHE="ccache")
        for key, value in (("CCACHE_DIR", options.work / "ccache"),
                           ("CCACHE_BASEDIR", options.work),
                           ("CCACHE_NOHASHDIR", "1"), ("CCACHE_MAXSIZE", "8G"),
                           ("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,"
                                                 "include_file_ctime")):
            options.environment.setdefault(key, str(value))

    table = options.table.resolve()
    rows, _ = draw.read_table(table)
    ids = set(options.ids.replace(",", " ").split())
    units = set(options.units.replace(",", " ").split())
    selected = [row for row in rows if (not ids or row["id"] in ids)
                and (not units or row["unit"] in units)]
    if not selected:
        sys.exit(f"no row of {table} matches the ids and units given")

    # Every copy of a run sees the same sources, whatever happens to the tree meanwhile.
    shutil.rmtree(options.snapshot, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", options.snapshot / "rtl")
    shutil.copytree(ROOT / "dv", options.snapshot / "dv",
                    ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy2(ROOT / "Makefile", options.snapshot / "Makefile")
    tests = {row[0]: row for row in run_tests.read_table(options.snapshot / "dv" / "tests.list", 2)}
    if options.prove:
        return prove_rows(selected, options)
    print(f"NOTE C++ compiled {'through ccache' if options.environment else 'without ccache'}",
          flush=True)

    # BASELINE
    # The unmutated copy must pass every test in use, and its time sets the wall-clock limit.
    runnable = [row for row in selected if row["test"] in tests]
    for row in selected:
        if row not in runnable:
            row["result"], row["detail"] = "not-run", "test not in dv/tests.list"
    base = options.work / "base"
    prepare(base, options.snapshot)
    benches = sorted({tests[row["test"]][1] for row in runnable})
    errors = {}
    for bench in benches:
        folder = tree_build(bench) if options.reuse_tree else None
        if folder:
            (base / "build" / "sim").mkdir(parents=True, exist_ok=True)
            (base / "build" / "sim" / bench).symlink_to(folder)
            print(f"BASELINE build {bench} taken from {run_tests.shown(folder)}", flush=True)
    fresh = [bench for bench in benches if not (base / "build" / "sim" / bench).exists()]

    def build_base(bench):
        start = time.monotonic()
        error = run_tests.build(bench, options.build_jobs, base, base, options.environment)
        return error, time.monotonic() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for bench, (error, seconds) in zip(fresh, pool.map(build_base, fresh)):
            errors[bench] = error
            print(f"BASELINE build {bench} {error or 'ok'} {seconds:.0f} s", flush=True)
    names = sorted({row["test"] for row in runnable})
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        outcomes = dict(zip(names, pool.map(
            lambda name: ("fail", errors[tests[name][1]], 0.0) if errors.get(tests[name][1])
            else run_tests.run(tests[name], 1800, base, base / "build" / "sim", base), names)))
    baseline = {name: outcome[2] for name, outcome in outcomes.items() if outcome[0] == "pass"}
    for name, (status, detail, seconds) in sorted(outcomes.items()):
        print(f"BASELINE {name} {status} {detail}", flush=True)
    for row in runnable:
        if row["test"] not in baseline:
            row["result"] = "not-run"
            row["detail"] = f"{row['test']} fails without a mutant: {outcomes[row['test']][1]}"
    runnable = [row for row in runnable if row["test"] in baseline]
    if not options.check:
        save(table, [row for row in selected if row not in runnable])

    # MUTANTS
    # Rows noted as equivalent start first, because a survivor goes on to an eqy proof of up to
    # 20 minutes, and the rows of the top-level bench next, so that neither trails the run.
    # Each row is saved as it ends, so a stopped run keeps what it finished.
    runnable.sort(key=lambda row: (not row["note"].startswith("equivalent:"),
                                   tests[row["test"]][1] != "tb_fce"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(run_row, row, tests, baseline, options): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            row["result"], row["detail"], row["line"] = future.result()
            print(f"{row['id']} {row['result']} {row['detail']}", flush=True)
            if not options.check:
                save(table, [row])
    print(f"MUTANTS {len(runnable)} rows run in {time.monotonic() - started:.0f} s", flush=True)
    if options.check:
        return report(selected)

    # SUMMARY
    kept = save(table, selected)
    results = sorted({row["result"] for row in kept})
    counts = [f"{sum(row['result'] == result for row in kept)} {result}" for result in results]
    print(" ".join(counts))
    waived = [row for row in kept if row["note"].startswith("waived:")]
    open_rows = [row for row in kept if row["result"] in ("survived", "timeout")
                 and not row["note"].startswith("waived:") and not proved(row)]
    for row in open_rows:
        print(f"OPEN {row['id']} {row['result']} {row['file']}:{row['line']} {row['new']}")
    if len(waived) > MAXIMUM_WAIVED:
        print(f"FAIL {len(waived)} waived rows, at most {MAXIMUM_WAIVED} allowed")
        return 1
    return 1 if open_rows else 0


if __name__ == "__main__":
    sys.exit(main())
