#!/usr/bin/env python3

import argparse
import math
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
    "cal_flow_cache": ("cal_cache_state_bank",),
    "cal_frag_table": ("cal_frag_park_bank",),
    "cal_parser": ("cal_parser_tail", "cal_parser_walk"),
    "cal_rule_search": ("cal_search_match",),
}

# TOP FLOORPLAN
# The units are placed in rows in pipeline order, each row running back under the one
# before, with a channel around every unit. The channels carry the wiring from the unit pins
# on M4 to M7 up to M8 and M9, which cross the units.
PIPELINE = ("cal_parser", "cal_hash", "cal_flow_cache", "cal_miss_tracker", "cal_rule_search",
            "cal_frag_table", "cal_update_ctrl", "cal_result_arb", "cal_regs")
CHANNEL = 12.0  # um around every unit
EDGE = 4.05  # um from die to core, for the top-level pins
ASPECT = 2.0  # die width over height
SITE = (0.054, 0.27)  # um
PORT_UNITS = (("hdr_*", "cal_parser"), ("res_*", "cal_result_arb"), ("p*", "cal_regs"))


def run_flow(flow_home, work, design, nickname, target, extra, log, blocks=()):
    """One ORFS run. A unit or sub-unit is named as the flow names a block of its parent, so
    that the parent finds its abstract where the flow's block support looks for it."""
    sources = work / "sources" / design
    sources.mkdir(parents=True, exist_ok=True)
    synth.copy_sources(f"rtl/{TOP}.f", sources, [])

    # The source file of every block placed by the run is left out. The frontend then takes
    # the block from the timing model that the flow reads before the sources, with no
    # parameters on its instances, which the library cell would not declare.
    listing = sources / "sources.mk"
    text = listing.read_text()
    for block in blocks:
        text, count = re.subn(rf" \S+/{block}\.sv(?=\s)", "", text)
        if count != 1:
            with log.open("w") as handle:
                handle.write(f"no single source file {block}.sv in the file list\n")
            return False
    listing.write_text(text)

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


def budget_library(netlist, block, path):
    """A timing model of a black box that holds every port to the budget of syn/constraint.sdc,
    an input captured at the port delay before the next edge and an output launched at the
    port delay after the edge, as if a flop sat at each port."""
    sdc = (ROOT / "syn" / "constraint.sdc").read_text()
    period = float(re.search(r"^set clock_period ([\d.]+)", sdc, re.MULTILINE).group(1))
    share = float(re.search(r"set port_delay_max \[expr \{([\d.]+) \*", sdc).group(1))
    delay = f"{share * period:.1f}"
    text = netlist.read_text()
    header = re.search(rf"^module {block}\(.*?^\s*endmodule", text, re.MULTILINE | re.DOTALL)
    widths, pins = set(), []
    for direction, high, low, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", header.group(0), re.MULTILINE):
        width = int(high) - int(low) + 1 if high else 0
        if width:
            widths.add(width)
        if name == "clk":
            pins.append("    pin (clk) { direction : input ; clock : true ; capacitance : 0.6 ; }\n")
            continue
        if direction == "input":
            arc = ("timing_type : setup_rising ; "
                   f"rise_constraint (scalar) {{ values (\"{delay}\") ; }} "
                   f"fall_constraint (scalar) {{ values (\"{delay}\") ; }}")
            load = "capacitance : 0.6 ; "
        else:
            arc = ("timing_type : rising_edge ; "
                   f"cell_rise (scalar) {{ values (\"{delay}\") ; }} "
                   f"cell_fall (scalar) {{ values (\"{delay}\") ; }} "
                   "rise_transition (scalar) { values (\"20\") ; } "
                   "fall_transition (scalar) { values (\"20\") ; }")
            load = ""
        kind = f"bus ({name}) {{ bus_type : bus{width} ;" if width else f"pin ({name}) {{"
        pins.append(f"    {kind} direction : {direction} ; {load}"
                    f"timing () {{ related_pin : \"clk\" ; {arc} }} }}\n")
    types = "".join(f"  type (bus{width}) {{ base_type : array ; data_type : bit ; "
                    f"bit_width : {width} ; bit_from : {width - 1} ; bit_to : 0 ; downto : true ; }}\n"
                    for width in sorted(widths))
    path.write_text(f"library ({block}_budget) {{\n  delay_model : table_lookup ;\n"
                    "  time_unit : \"1ps\" ;\n  capacitive_load_unit (1, ff) ;\n"
                    "  voltage_unit : \"1V\" ;\n  current_unit : \"1mA\" ;\n"
                    "  pulling_resistance_unit : \"1kohm\" ;\n"
                    f"{types}  cell ({block}) {{\n    area : 0 ;\n{''.join(pins)}  }}\n}}\n")


def time_synthesis(flow_home, work, design, nickname, blocks):
    """Setup at the slow corner of a synthesized unit or sub-unit with syn/sta.tcl, its black
    boxes held to the port budget. Returns the number of failures."""
    results = work / "results" / "asap7"
    netlist = results / nickname / "base" / "1_2_yosys.v"
    command = ["make", "--no-print-directory", "-s", "-C", str(flow_home),
               f"DESIGN_CONFIG={ROOT / 'syn' / 'config.mk'}", f"WORK_HOME={work}",
               f"SYN_WORK={work / 'sources' / design}", f"DESIGN_NAME={design}",
               f"DESIGN_NICKNAME={nickname}", "print-WC_LIB_FILES"]
    output = subprocess.run(command, capture_output=True, text=True).stdout
    libraries = output.strip().partition(":")[2].split()
    for block in blocks:
        libraries.append(str(work / f"{block}_budget.lib"))
        budget_library(results / f"{nickname}_{block}" / "base" / "1_2_yosys.v", block,
                       Path(libraries[-1]))
    environment = dict(os.environ, DESIGN_NAME=design, STA_LIBS=" ".join(libraries),
                       STA_NETLIST=str(netlist), STA_TOP=design,
                       STA_SDC=str(ROOT / "syn" / "constraint.sdc"))
    log = work / f"{nickname.removeprefix(TOP + '_')}_sta.log"
    with log.open("w") as handle:
        subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(ROOT / "syn" / "sta.tcl")],
                       env=environment, stdout=handle, stderr=subprocess.STDOUT)
    timing = log.read_text()
    slack = re.search(r"^worst slack max\s+(-?[\d.]+)", timing, re.MULTILINE)
    tns = re.search(r"^tns max\s+(-?[\d.]+)", timing, re.MULTILINE)
    setup = timing.partition("SECTION setup")[2].partition("data arrival time")[0]
    start = re.search(r"^Startpoint: (\S+)", setup, re.MULTILINE)
    pins = re.findall(r"^\s*-?[\d.]+\s+-?[\d.]+ [v^] (\S+) \(", setup, re.MULTILINE)
    if not libraries or not slack or not tns or not start or not pins or "Error" in timing:
        print(f"FAIL pnr {nickname}, no synthesis timing, log {log}")
        return 1
    print(f"NOTE pnr {nickname} worst setup slack {slack.group(1)} ps, tns {tns.group(1)} ps, "
          f"path {start.group(1)} to {pins[-1]}, slow corner before placement, port budgets"
          + (f" at {' '.join(blocks)}" if blocks else ""))
    return 0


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

    # A black box has no LEF master to link, so the run ends with the netlist, which is then
    # read by the netlist reader of OpenROAD alone.
    log = work / f"{nickname.removeprefix(TOP + '_')}.log"
    netlist = results / nickname / "base" / "1_2_yosys.v"
    last = str(netlist) if target == "synth" and blocks else target
    if not run_flow(flow_home, work, design, nickname, last, extra + block_list, log,
                    blocks if target != "synth" else ()):
        print(f"FAIL pnr {design}, flow stopped, log {log}")
        return failed + 1
    if last == str(netlist):
        script = work / f"{nickname}_read.tcl"
        script.write_text(f"read_verilog {netlist}\n")
        reader = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", str(script)],
                                capture_output=True, text=True)
        errors = re.findall(r"^\[ERROR.*$", reader.stdout + reader.stderr, re.MULTILINE)
        if reader.returncode != 0 or errors:
            print(f"FAIL pnr {design}, netlist not read: {' '.join(errors) or reader.returncode}")
            return failed + 1
    if target not in ("generate_abstract", "finish"):
        stat = work / "reports" / "asap7" / nickname / "base" / "synth_stat.txt"
        text = stat.read_text() if stat.exists() else ""
        cells = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", text, re.MULTILINE)
        size = f"{int(cells[-1]):,} cells after synthesis" if cells else "no cell count"
        print(f"NOTE pnr {nickname} stopped after {target} as asked, {size}, no sign-off figures")
        if target == "synth":
            failed += time_synthesis(flow_home, work, design, nickname, blocks)
        return failed + 1
    report = subprocess.run([sys.executable, str(ROOT / "syn" / "pnr_report.py"),
                             "--work", str(work), "--design", nickname])
    return failed + (report.returncode != 0)


def snap(value, step):
    return round(math.ceil(value / step - 1e-6) * step, 3)


def floorplan(units):
    """Die size, the lower left corner of every unit and the pin region of every port group,
    for units given as (instance, module, width, height) in pipeline order."""
    area = sum((width + CHANNEL) * (height + CHANNEL) for _, _, width, height in units)
    row_limit = max(max(width for _, _, width, _ in units) + 2 * CHANNEL,
                    math.sqrt(area * ASPECT))
    rows = [[]]
    for unit in units:
        used = CHANNEL + sum(width + CHANNEL for _, _, width, _ in rows[-1])
        if rows[-1] and used + unit[2] + CHANNEL > row_limit:
            rows.append([])
        rows[-1].append(unit)
    core_width = snap(max(CHANNEL + sum(width + CHANNEL for _, _, width, _ in row)
                          for row in rows), SITE[0])
    core_height = snap(CHANNEL + sum(max(height for *_, height in row) + CHANNEL
                                     for row in rows), SITE[1])
    die = (round(core_width + 2 * EDGE, 3), round(core_height + 2 * EDGE, 3))

    # ROWS
    places = {}
    top = EDGE + core_height - CHANNEL
    for index, row in enumerate(rows):
        bottom = top - max(height for *_, height in row)
        forward = index % 2 == 0
        x = EDGE + CHANNEL if forward else EDGE + core_width - CHANNEL
        for instance, module, width, height in row:
            if not forward:
                x -= width
            places[instance] = (module, snap(x, SITE[0]), snap(bottom, SITE[1]), width, height)
            x += width + CHANNEL if forward else -CHANNEL
        top = bottom - CHANNEL

    # PINS
    # Each port group goes on the die edge nearest its unit, along the span of that unit.
    regions = {}
    for pattern, module in PORT_UNITS:
        for _, x, y, width, height in (place for place in places.values() if place[0] == module):
            distances = {"left": x, "right": die[0] - x - width, "bottom": y,
                         "top": die[1] - y - height}
            edge = min(distances, key=distances.get)
            low, high = (y, y + height) if edge in ("left", "right") else (x, x + width)
            regions[pattern] = f"{edge}:{low:.3f}-{high:.3f}"
    return die, core_width, core_height, places, regions


def assemble_top(flow_home, work, target, extra, partial):
    """The top level from the unit abstracts. Returns the number of failures."""
    results = work / "results" / "asap7"
    units = [(module.split("$")[0], module.split(".")[-1]) for module in synth.kept_modules(TOP)]
    present = [(instance, unit) for unit, instance in units
               if (results / f"{TOP}_{unit}" / "base" / f"{unit}_typ.lib").exists()]
    missing = sorted({unit for unit, _ in units} - {unit for _, unit in present})
    if not present or (missing and not partial):
        print(f"FAIL pnr {TOP}, no abstract of {' '.join(missing)}")
        return 1

    # The floorplan files change without the flow noticing, so every top run starts afresh.
    for folder in ("results", "logs", "reports", "objects"):
        shutil.rmtree(work / folder / "asap7" / TOP, ignore_errors=True)

    # FLOORPLAN
    sizes = []
    for instance, unit in sorted(present, key=lambda item: PIPELINE.index(item[1])):
        lef = (results / f"{TOP}_{unit}" / "base" / f"{unit}.lef").read_text()
        size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", lef, re.MULTILINE)
        sizes.append((instance, unit, float(size.group(1)), float(size.group(2))))
    die, core_width, core_height, places, regions = floorplan(sizes)
    plan = work / "floorplan"
    plan.mkdir(exist_ok=True)
    (plan / f"{TOP}_units.tcl").write_text("".join(
        f"place_macro -macro_name {instance} -location {{{x} {y}}} -orientation R0\n"
        for instance, (_, x, y, _, _) in places.items()))
    (plan / f"{TOP}_pins.tcl").write_text(
        "proc port_names {pattern} {\n"
        "  set names {}\n"
        "  foreach port [[ord::get_db_block] getBTerms] {\n"
        "    if {[string match $pattern [$port getName]]} {\n"
        "      lappend names [$port getName]\n"
        "    }\n"
        "  }\n"
        "  return $names\n"
        "}\n" + "".join(
            f"set_io_pin_constraint -region {region} -pin_names [port_names {{{pattern}}}]\n"
            for pattern, region in regions.items()))
    print(f"NOTE pnr {TOP} floorplan {die[0]:.1f} x {die[1]:.1f} um, "
          + ", ".join(f"{instance} at {x:.1f} {y:.1f}"
                      for instance, (_, x, y, _, _) in places.items()))
    arguments = [f"BLOCKS={' '.join(unit for _, unit in present)}",
                 f"DIE_AREA=0 0 {die[0]} {die[1]}",
                 f"CORE_AREA={EDGE} {EDGE} {EDGE + core_width} {EDGE + core_height}",
                 "CORE_UTILIZATION=", f"MACRO_PLACEMENT_TCL={plan / f'{TOP}_units.tcl'}",
                 f"PRE_IO_PLACEMENT_TCL={plan / f'{TOP}_pins.tcl'}"]

    # PARTIAL TOP
    # A trial takes the missing units as black boxes and then removes them from the netlist,
    # so that the floorplan, the grid and the pins of the units at hand can be tried.
    if missing:
        netlist = results / TOP / "base" / "1_2_yosys.v"
        log = work / f"{TOP}_netlist.log"
        if not run_flow(flow_home, work, TOP, TOP, str(netlist),
                        extra + arguments + [f"SYNTH_BLACKBOXES={' '.join(missing)}",
                                             "SYNTH_HIERARCHICAL=0"], log,
                        [unit for _, unit in present]):
            print(f"FAIL pnr {TOP}, flow stopped, log {log}")
            return 1
        text = netlist.read_text()
        instance_pattern = re.compile(
            r"^(?:[ \t]*\(\*[^\n]*\*\)\n)*[ \t]*(\w+) (\S+) \(\n.*?^[ \t]*\);\n",
            re.MULTILINE | re.DOTALL)
        removed = []
        text = instance_pattern.sub(
            lambda match: removed.append(match.group(1)) or "" if match.group(1) in missing
            else match.group(0), text)
        if sorted(removed) != missing:
            print(f"FAIL pnr {TOP}, removed {' '.join(sorted(removed)) or 'nothing'} "
                  f"from the netlist instead of {' '.join(missing)}")
            return 1
        netlist.write_text(text)
        print(f"NOTE pnr {TOP} trial without {' '.join(missing)}, never signed off")

    # FLOW
    last = target if target in ("synth", "floorplan", "place", "cts", "grt", "route") else "finish"
    log = work / f"{TOP}.log"
    if not run_flow(flow_home, work, TOP, TOP, last, extra + arguments, log,
                    [unit for _, unit in present]):
        print(f"FAIL pnr {TOP}, flow stopped, log {log}")
        return 1
    if last != "finish":
        print(f"NOTE pnr {TOP} stopped after {last}, no sign-off figures")
        return 1
    report = subprocess.run([sys.executable, str(ROOT / "syn" / "pnr_report.py"),
                             "--work", str(work), "--design", TOP])
    if missing:
        print(f"NOTE pnr {TOP} figures above are of a trial without {' '.join(missing)}")
        return 1
    return report.returncode != 0


def main():
    parser = argparse.ArgumentParser(description="Lay out units, then the top from their abstracts.")
    parser.add_argument("designs", nargs="+", help=f"units, and {TOP} for the top assembly")
    parser.add_argument("--work", default="build/pnr")
    parser.add_argument("--cores", default="")
    parser.add_argument("--target", default="generate_abstract",
                        help="last flow target, synth to stop after synthesis")
    parser.add_argument("--partial", action="store_true",
                        help=f"assemble {TOP} from the units that have an abstract, as a trial")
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
    if TOP in options.designs:
        failed += assemble_top(flow_home, work, options.target, extra, options.partial)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
