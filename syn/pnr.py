#!/usr/bin/env python3

import argparse
import os
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import synth  # noqa: E402

ROOT = synth.ROOT
TOP = "cal_fce"


def run_flow(flow_home, work, design, target, extra, log):
    """One ORFS run. A unit is named as the flow names a block of the top, so that the top
    finds its abstract where the flow's block support looks for it."""
    nickname = design if design == TOP else f"{TOP}_{design}"
    sources = work / "sources" / design
    sources.mkdir(parents=True, exist_ok=True)
    synth.copy_sources(f"rtl/{TOP}.f", sources, [])
    command = ["make", "--no-print-directory", "-C", str(flow_home),
               f"DESIGN_CONFIG={ROOT / 'syn' / 'config.mk'}", f"WORK_HOME={work}",
               f"SYN_WORK={sources}", f"DESIGN_NAME={design}", f"DESIGN_NICKNAME={nickname}",
               f"POST_FINAL_REPORT_TCL={ROOT / 'syn' / 'signoff.tcl'}", *extra, target]
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        status = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    return nickname, status.returncode == 0


def main():
    parser = argparse.ArgumentParser(description="Lay out units, then the top from their abstracts.")
    parser.add_argument("designs", nargs="+", help=f"units, and {TOP} for the top assembly")
    parser.add_argument("--work", default="build/pnr")
    parser.add_argument("--cores", default="")
    parser.add_argument("--target", default="generate_abstract",
                        help="last flow target of a unit, synth to stop after synthesis")
    options = parser.parse_args()

    flow_home = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    work = (ROOT / options.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    extra = [f"NUM_CORES={options.cores}"] if options.cores else []
    units = [design for design in options.designs if design != TOP]
    unknown = [unit for unit in units if unit not in synth.UNITS]
    if unknown:
        print(f"FAIL pnr, not a unit of {TOP}: {' '.join(unknown)}")
        return 1

    # UNITS
    failed = 0
    for unit in units:
        log = work / f"{unit}.log"
        nickname, finished = run_flow(flow_home, work, unit, options.target, extra, log)
        if not finished:
            print(f"FAIL pnr {unit}, flow stopped, log {log}")
            failed += 1
            continue
        if options.target != "generate_abstract":
            print(f"NOTE pnr {unit} stopped after {options.target} as asked, no sign-off figures")
            failed += 1
            continue
        report = subprocess.run([sys.executable, str(ROOT / "syn" / "pnr_report.py"),
                                 "--work", str(work), "--design", nickname])
        failed += report.returncode != 0

    # TOP ASSEMBLY
    # Every unit of the top is placed as a block, so the top itself holds only the reset
    # synchronizer and the wiring between units. It needs the abstract of each of them.
    if TOP in options.designs:
        blocks = [module.split("$")[0] for module in synth.kept_modules(TOP)]
        missing = [block for block in blocks
                   if not (work / "results" / "asap7" / f"{TOP}_{block}" / "base"
                           / f"{block}.lef").exists()]
        if missing:
            print(f"FAIL pnr {TOP}, no abstract of {' '.join(missing)}")
            return 1
        log = work / f"{TOP}.log"
        _, finished = run_flow(flow_home, work, TOP, "finish",
                               extra + [f"BLOCKS={' '.join(blocks)}"], log)
        if not finished:
            print(f"FAIL pnr {TOP}, flow stopped, log {log}")
            return 1
        report = subprocess.run([sys.executable, str(ROOT / "syn" / "pnr_report.py"),
                                 "--work", str(work), "--design", TOP])
        failed += report.returncode != 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
