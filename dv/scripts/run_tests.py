#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RESULT_PASS = re.compile(r"^RESULT PASS checks=(\d+)\s*$", re.MULTILINE)
ERROR_LINE = re.compile(r"^(%Error|ERROR).*$", re.MULTILINE)
COMPLAINT = re.compile(r"^.*(%Fatal|%Error|ERROR).*$", re.MULTILINE)


def read_table(path, min_fields):
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if len(fields) < min_fields:
            sys.exit(f"{path}:{number}: expected at least {min_fields} fields")
        rows.append(fields)
    return rows


def shown(path):
    return os.path.relpath(path, ROOT)


def build(tb, jobs, log_dir, root=ROOT, environment=None):
    """Build one testbench through make, return an error string or None."""
    if not (root / "dv" / f"{tb}.f").exists():
        return f"no file list dv/{tb}.f"
    log = log_dir / ("build-" + tb.replace("/", "-") + ".log")
    with log.open("w") as handle:
        status = subprocess.run(
            ["make", "--no-print-directory", f"SIM_BUILD_JOBS={jobs}", f"build/sim/{tb}/sim"],
            cwd=root, stdout=handle, stderr=subprocess.STDOUT, env=environment)
    return f"build failed, log {shown(log)}" if status.returncode else None


def run(test, timeout, log_dir, sim_dir=ROOT / "build" / "sim", cwd=ROOT, extra=()):
    """Run one test, return (status, detail, seconds) with status pass, fail or timeout."""
    name, tb, plusargs = test[0], test[1], test[2:]
    arguments = [str(sim_dir / tb / "sim"), "+verilator+rand+reset+2", *extra]
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        arguments.append("+verilator+seed+1")
    arguments += plusargs
    log = log_dir / f"{name}.log"
    start = time.monotonic()
    with log.open("w") as handle:
        handle.write(" ".join(arguments) + "\n")
        handle.flush()
        process = subprocess.Popen(arguments, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", f"timeout after {timeout:.0f} s, log {shown(log)}", timeout
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace")
    passed = RESULT_PASS.search(text)
    if code == 0 and not ERROR_LINE.search(text) and passed and int(passed.group(1)) > 0:
        return "pass", f"checks={passed.group(1)} {seconds:.1f} s", seconds
    complaint = COMPLAINT.search(text.split("\n", 1)[-1])
    first = complaint.group(0) if complaint else f"exit code {code}, no RESULT PASS line"
    first = re.sub(r"\s+", " ", first).strip()[:140]
    return "fail", f"{first}, log {shown(log)}", seconds


def main():
    parser = argparse.ArgumentParser(description="Build and run the tests of dv/tests.list.")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=300.0, help="per-test limit in seconds")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    options = parser.parse_args()

    tests = read_table(ROOT / options.list, 2)
    names = [test[0] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"duplicate test names: {' '.join(duplicates)}")
    tests = [test for test in tests if re.search(options.filter, test[0])]
    known = {row[0]: " ".join(row[1:]) for row in read_table(ROOT / options.known, 1)}
    for name in sorted(set(known) - set(names)):
        print(f"NOTE known failure {name} is not in {options.list}")
    log_dir = ROOT / "build" / "test"
    log_dir.mkdir(parents=True, exist_ok=True)

    # Builds share the cores. The top level compiled as one file takes far longer than in
    # parts, so every build gets at least two jobs. The top-level bench takes longest, so it
    # is built first, and the tests of every bench start as soon as it is built.
    benches = sorted({test[1] for test in tests}, key=lambda tb: (tb != "tb_fce", tb))
    build_jobs = max(2, options.jobs // 2)
    errors = {}

    def execute(test):
        if errors[test[1]]:
            return "fail", errors[test[1]], 0.0
        return run(test, options.timeout, log_dir)

    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        builds = {pool.submit(build, tb, build_jobs, log_dir): tb for tb in benches}
        started = {}
        for future in concurrent.futures.as_completed(builds):
            errors[builds[future]] = future.result()
            for index, test in enumerate(tests):
                if test[1] == builds[future]:
                    started[index] = pool.submit(execute, test)
        outcomes = [started[index].result() for index in range(len(tests))]

    # VERDICT
    passed = failed = 0
    known_lines = []
    for test, (status, detail, _) in zip(tests, outcomes):
        name = test[0]
        if status == "pass":
            passed += 1
            note = " (listed as a known failure, now passes)" if name in known else ""
            print(f"PASS {name} {detail}{note}")
        elif name in known:
            known_lines.append(f"KNOWN {name} {detail}: {known[name]}")
        else:
            failed += 1
            print(f"FAIL {name} {detail}")
    for line in known_lines:
        print(line)
    if known_lines:
        print(f"{len(known_lines)} known failures, counted neither as passed nor as failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
