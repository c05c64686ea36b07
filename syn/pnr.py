#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import synth  # noqa: E402

ROOT = synth.ROOT
TOP = "cal_fce"


# SUB-UNITS
# A unit past what one run handles here is laid out as blocks, each a module of the unit with
# a run of its own, and the unit's run places their abstracts. The list gives the blocks of
# every such unit. Every instance of a block module uses the same layout.
SUB_UNITS = {
    "cal_flow_cache": ("cal_cache_state",),
    "cal_frag_table": ("cal_frag_park_bank",),
    "cal_parser": ("cal_parser_build",),
}


def run_flow(flow_home, work, design, nickname, target, extra, log):
    """One ORFS run. A unit or sub-unit is named as the flow names a block of its parent, so
    that the parent finds its abstract where the flow's block support looks for it."""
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
    if status.returncode != 0:
        return False

    # The block support reads a block's timing model as <block>_typ.lib, but with CORNERS set
    # the flow writes one model per corner. The slow corner's serves synthesis.
    if target == "generate_abstract":
        results = work / "results" / "asap7" / nickname / "base"
        shutil.copy2(results / f"{design}_WC.lib", results / f"{design}_typ.lib")
    return True


def lay_out(flow_home, work, design, nickname, target, extra):
    """A unit or sub-unit, after the blocks it places. Returns the number of failures."""
    failed = 0
    blocks = SUB_UNITS.get(design, ())
    results = work / "results" / "asap7"

    # Stopped after synthesis, a unit takes its sub-units as black boxes, so that the size of
    # every piece shows without a layout. Such a black box has no area for the pass that keeps
    # hierarchy, and the unit is flattened instead, as it would be anyway.
    for block in blocks:
        failed += lay_out(flow_home, work, block, f"{nickname}_{block}",
                          "synth" if target == "synth" else "generate_abstract",
                          extra + ["PNR_BLOCK=1"])
    if target == "synth":
        block_list = ([f"SYNTH_BLACKBOXES={' '.join(blocks)}", "SYNTH_HIERARCHICAL=0"]
                      if blocks else [])
    else:
        missing = [block for block in blocks
                   if not (results / f"{nickname}_{block}" / "base" / f"{block}_typ.lib").exists()]
        if missing:
            print(f"FAIL pnr {design}, no abstract of {' '.join(missing)}")
            return failed + 1
        block_list = [f"BLOCKS={' '.join(blocks)}"] if blocks else []

    log = work / f"{nickname.removeprefix(TOP + '_')}.log"
    if not run_flow(flow_home, work, design, nickname, target, extra + block_list, log):
        print(f"FAIL pnr {design}, flow stopped, log {log}")
        return failed + 1
    if target not in ("generate_abstract", "finish"):
        stat = work / "reports" / "asap7" / nickname / "base" / "synth_stat.txt"
        text = stat.read_text() if stat.exists() else ""
        cells = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", text, re.MULTILINE)
        size = f"{int(cells[-1]):,} cells after synthesis" if cells else "no cell count"
        print(f"NOTE pnr {nickname} stopped after {target} as asked, {size}, no sign-off figures")
        return failed + 1
    report = subprocess.run([sys.executable, str(ROOT / "syn" / "pnr_report.py"),
                             "--work", str(work), "--design", nickname])
    return failed + (report.returncode != 0)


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
        failed += lay_out(flow_home, work, unit, f"{TOP}_{unit}", options.target, extra)

    # TOP ASSEMBLY
    # Every unit of the top is placed as a block, so the top itself holds only the reset
    # synchronizer and the wiring between units. It needs the abstract of each of them.
    if TOP in options.designs:
        blocks = [module.split("$")[0] for module in synth.kept_modules(TOP)]
        missing = [block for block in blocks
                   if not (work / "results" / "asap7" / f"{TOP}_{block}" / "base"
                           / f"{block}_typ.lib").exists()]
        if missing:
            print(f"FAIL pnr {TOP}, no abstract of {' '.join(missing)}")
            return 1
        log = work / f"{TOP}.log"
        if not run_flow(flow_home, work, TOP, TOP, "finish",
                        extra + [f"BLOCKS={' '.join(blocks)}"], log):
            print(f"FAIL pnr {TOP}, flow stopped, log {log}")
            return 1
        report = subprocess.run([sys.executable, str(ROOT / "syn" / "pnr_report.py"),
                                 "--work", str(work), "--design", TOP])
        failed += report.returncode != 0
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
