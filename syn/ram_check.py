#!/usr/bin/env python3

import json
import os
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
LIB_DIR = FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM"
FLOP_BITS_MAX = 4096

# Memories of the design: wrapper, depth, width, instances, name
MEMORIES = [
    ("cal_sram_sp", 256, 328, 8, "cache key"),
    ("cal_sram_sp", 256, 24, 8, "cache result"),
    ("cal_sram_sp", 2048, 740, 2, "rule store bank"),
    ("cal_sram_sp", 4096, 29, 1, "action"),
    ("cal_regfile", 16, 328, 1, "mask groups"),
    ("cal_regfile", 32, 328, 1, "miss keys"),
    ("cal_regfile", 64, 357, 4, "fragment key"),
    ("cal_regfile", 256, 294, 1, "fragment state"),
    ("cal_regfile", 256, 39, 1, "fragment result"),
]

# Arrays at the flop limit must stay in flops.
FLOP_SHAPES = [
    ("cal_sram_sp", 64, 64, "flop single port"),
    ("cal_regfile", 128, 32, "flop register file"),
]


def macro_shape(name):
    depth, width = name.rsplit("_", 1)[1].split("x")
    return int(depth), int(width)


def elaborate(wrapper, depth, width, libraries, work):
    names = [library.stem for library in libraries]
    stat_file = work / f"{wrapper}_{depth}x{width}.json"
    script = "".join(f"read_liberty -lib {library}; " for library in libraries)
    script += ("read_slang -D SYNTHESIS "
               + " ".join(f"--blackboxed-module {name}" for name in names)
               + f" --top {wrapper} -G DEPTH={depth} -G WIDTH={width} rtl/{wrapper}.sv; "
               + f"hierarchy -check -top {wrapper}; proc; opt; memory; opt; "
               + f"tee -q -o {stat_file} stat -width -json")
    subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, check=True)
    module = next(iter(json.loads(stat_file.read_text())["modules"].values()))
    return module["num_cells_by_type"]


def summarize(cells):
    macros = {name: count for name, count in cells.items() if name.startswith("fake")}
    memories = sum(count for name, count in cells.items() if name.startswith("$mem"))
    flop_bits = 0
    for name, count in cells.items():
        kind, _, bits = name.rpartition("_")
        if "dff" in kind and bits.isdigit():
            flop_bits += int(bits) * count
    return macros, memories, flop_bits


def main():
    libraries = sorted(LIB_DIR.glob("fakeram*.lib")) + sorted(LIB_DIR.glob("fakeregfile*.lib"))
    if not libraries:
        print(f"FAIL no macro libraries in {LIB_DIR}")
        return 1
    failures = 0
    total = 0
    with tempfile.TemporaryDirectory() as directory:
        work = Path(directory)
        for wrapper, depth, width, instances, label in MEMORIES:
            macros, memories, flop_bits = summarize(
                elaborate(wrapper, depth, width, libraries, work))
            capacity = sum(count * macro_shape(name)[0] * macro_shape(name)[1]
                           for name, count in macros.items())
            per_instance = sum(macros.values())
            total += per_instance * instances
            tiles = ", ".join(f"{count} {name}" for name, count in sorted(macros.items()))
            problems = []
            if len(macros) != 1:
                problems.append("not one macro type")
            if memories:
                problems.append(f"{memories} memories left unmapped")
            if capacity < depth * width:
                problems.append("macros smaller than the array")
            if flop_bits > 16:
                problems.append(f"{flop_bits} flop bits beside the macros")
            status = "FAIL" if problems else "ok"
            failures += bool(problems)
            print(f"MEMORY {label} {depth}x{width} x{instances}: {tiles or 'no macro'} per instance, "
                  f"{per_instance * instances} macros, {flop_bits} flop bits {status} "
                  + "; ".join(problems))
        for wrapper, depth, width, label in FLOP_SHAPES:
            macros, memories, flop_bits = summarize(
                elaborate(wrapper, depth, width, libraries, work))
            ok = not macros and not memories and flop_bits >= depth * width
            failures += not ok
            print(f"MEMORY {label} {depth}x{width}: {flop_bits} flop bits, "
                  f"{sum(macros.values())} macros {'ok' if ok else 'FAIL'}")
    print(f"MEMORY total {total} macros")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
