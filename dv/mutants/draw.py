#!/usr/bin/env python3

import argparse
import glob
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.tsv"
SEED = "calamansi-fce-mutants"
TOTAL = 30
MINIMUM_SHARE = 2

# UNITS
UNITS = {
    "parser": (["rtl/cal_parser*.sv"], "parser_unit_seed2"),
    "hash": (["rtl/cal_hash*.sv"], "fce_profiles"),
    "flow_cache": (["rtl/cal_flow_cache.sv", "rtl/cal_cache_*.sv", "rtl/cal_result_arb.sv"],
                   "cache_random_seed1"),
    "miss_tracker": (["rtl/cal_miss_tracker.sv", "rtl/cal_tracker_*.sv"], "tracker_random_seed1"),
    "rule_search": (["rtl/cal_rule_search.sv", "rtl/cal_search_*.sv"], "search_random_seed1"),
    "update_ctrl": (["rtl/cal_update_*.sv"], "search_random_seed1"),
    "frag_table": (["rtl/cal_frag_*.sv"], "frag_random_seed1"),
    "registers": (["rtl/cal_regs.sv"], "fce_reset"),
}

# TABLE
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "test", "result", "old", "new",
           "detail", "note"]
HEADER = """\
# Mutation table of the RTL units.
# Every row is a deliberate test bug. dv/mutants/run.py plants it in a copy of rtl/ under
# build/mutants/ and runs the named test on that copy. None of these is a switch, option or
# variant of the design, and rtl/ itself is never edited.
# Rows come from dv/mutants/draw.py (shuf over the statement lines of each unit, half on control
# logic, one operator from dv/mutants/operators.txt). A row leaves the table only when its
# mutant does not build or its line is gone, and later draws only add rows.
# result: pending (not run yet), killed (the test failed), survived (the test passed),
# timeout (wall-clock limit, no kill), not-run (reason in detail). detail is written by run.py.
# note is written by hand for a survivor: "equivalent: why", "waived: why" (two at most) or
# "gap: the stimulus that would kill it".
"""


def read_table(table=TABLE):
    """Rows as dicts, and the comment lines as they stand."""
    rows, comments = [], []
    for line in table.read_text().splitlines() if table.exists() else []:
        if line.startswith("#") or not line:
            comments.append(line)
        elif not line.startswith("id\t"):
            fields = line.split("\t")
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows, comments or HEADER.splitlines()


def write_table(rows, comments, table=TABLE):
    lines = comments + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[key] for key in COLUMNS) for row in rows]
    table.write_text("\n".join(lines) + "\n")


# LINES
# Statement lines only. Declarations, block headers, port connections and the reset test
# itself are left out, and a line counts as control by its form or by the meaning of the
# signal it assigns.
SKIPPED = re.compile(
    r"^(`|module|endmodule|package|endpackage|import|input|output|inout|logic|wire|reg|bit|byte|"
    r"int|integer|genvar|localparam|parameter|typedef|function|endfunction|task|endtask|"
    r"automatic|always\w*|initial|final|for|foreach|while|repeat|generate|endgenerate|"
    r"((unique0?|priority)\s+)?case[zx]?\b|endcase|\.|\)|\}|if\s*\(\s*!\s*rst_n\s*\))")
USER_DECLARATION = re.compile(r"^(?!(assign|if|else|return|end)\b)\w+(::\w+)?(\s*\[[^\]]*\])*"
                              r"\s+\w+(\s*\[[^\]]*\])*\s*(,|;|=[^=].*;)$")
CASE_LABEL = re.compile(r"^((?:[\w']+|\{[^}]*\})(?:\s*,\s*(?:[\w']+|\{[^}]*\}))*)\s*:(?!:)")
ASSIGNED = re.compile(r"^(?:assign\s+)?([\w.]+)[^=<]*?(?:<=|=)(?!=)")
CONTROL_WORDS = set(
    "valid ready enable en hold state fsm busy stall go pop push grant request req full empty "
    "done start commit force pending write yield avail accept drop clear flush wait load fire "
    "last active idle install touch release append stale scrub hit miss merge".split())


def classify(code):
    if re.match(r"^(end\s+)?(else\s+)?if\b", code) or CASE_LABEL.match(code):
        return "control"
    assigned = ASSIGNED.match(code)
    if assigned:
        name = re.sub(r"_(q|d|n|s\d+|next)$", "", assigned.group(1).split(".")[0].lower())
        if name.split("_")[-1] in CONTROL_WORDS or name.startswith("is_"):
            return "control"
    return "control" if re.search(r"\bstate\w*(\[[^\]]*\])?\s*(==|!=)", code) else "data"


def read_operators():
    operators = []
    for line in (HERE / "operators.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            operators.append(line.split(" ", 2))
    return operators


def candidates(unit, operators):
    """(file, line, text, class, operators that change it) for each statement line of a unit."""
    found = []
    files = sorted({path for pattern in UNITS[unit][0]
                    for path in glob.glob(pattern, root_dir=ROOT)})
    for file in files:
        lines = (ROOT / file).read_text().splitlines()
        code = [line.split("//", 1)[0].rstrip() for line in lines]
        changed = {}
        for name, _, script in operators:
            changed[name] = subprocess.run(["sed", "-E", script], input="\n".join(code) + "\n",
                                           capture_output=True, text=True,
                                           check=True).stdout.split("\n")
        continued = False
        for index, text in enumerate(code):
            stripped = text.strip()
            skip = continued or not stripped or SKIPPED.match(stripped) or \
                USER_DECLARATION.match(stripped)
            continued = bool(re.match(r"^(localparam|parameter)\b", stripped) or continued) and \
                not stripped.endswith(";")
            if skip:
                continue
            kind = classify(stripped)
            usable = [name for name, scope, _ in operators if changed[name][index] != text
                      and scope in ("any", kind)]
            if usable:
                found.append((file, index + 1, lines[index], kind, usable, changed))
    return found


# SHUF
def shuf(items, count, key, folder):
    """shuf with a random source made from the seed and the key, so every draw repeats."""
    source = folder / "random.bin"
    source.write_bytes(b"".join(hashlib.sha256(f"{SEED}/{key}/{block}".encode()).digest()
                                for block in range(4096)))
    arguments = ["shuf", f"--random-source={source}"] + (["-n", str(count)] if count else [])
    return subprocess.run(arguments, input="".join(item + "\n" for item in items),
                          capture_output=True, text=True, check=True).stdout.split()


def allocate(sizes, total):
    """Shares of total, at least MINIMUM_SHARE a unit, the rest by candidate count."""
    rest = total - MINIMUM_SHARE * len(sizes)
    exact = {unit: rest * size / sum(sizes.values()) for unit, size in sizes.items()}
    shares = {unit: MINIMUM_SHARE + int(exact[unit]) for unit in sizes}
    left = total - sum(shares.values())
    for unit in sorted(sizes, key=lambda unit: (int(exact[unit]) - exact[unit], unit))[:left]:
        shares[unit] += 1
    return shares


def main():
    parser = argparse.ArgumentParser(
        description="Draw mutant lines with shuf until the table holds its total, half on control.")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    parser.add_argument("--candidates", action="store_true", help="print every candidate line")
    options = parser.parse_args()
    operators = read_operators()
    rows, comments = read_table()
    lines = {unit: candidates(unit, operators) for unit in UNITS}
    if options.candidates:
        for unit, found in lines.items():
            for file, number, text, kind, usable, _ in found:
                print(f"{unit}\t{kind}\t{file}:{number}\t{','.join(usable)}\t{text.strip()}")
        return 0

    # The first draw takes each unit's share, with the odd row alternating between control and
    # data. A later draw refills each class over every unit and never takes a line again.
    pools = []
    if not rows:
        extra = True
        for unit, share in sorted(allocate({unit: len(found) for unit, found in lines.items()},
                                           TOTAL).items()):
            control = share // 2 + (share % 2 if extra else 0)
            extra ^= bool(share % 2)
            pools += [([unit], "control", control, f"{unit}/control"),
                      ([unit], "data", share - control, f"{unit}/data")]
    else:
        for kind in ("control", "data"):
            count = TOTAL // 2 - sum(row["class"] == kind for row in rows)
            pools.append((list(UNITS), kind, count, f"refill/{kind}/M{len(rows) + 1:02d}"))
    taken = {(row["file"], row[key]) for row in rows for key in ("line", "old")}
    for line in comments:
        removed = re.match(r"^# removed \w+ \([^)]*\): (\S+):(\d+) \w+ \| (.*) \| ", line)
        if removed:
            taken |= {removed.group(1, 2), (removed.group(1), removed.group(3).strip())}

    number = max([int(row["id"][1:]) for row in rows], default=0)
    new_rows = []
    with tempfile.TemporaryDirectory() as folder:
        for units, kind, count, key in pools:
            pool = {f"{file}:{line}": (unit, file, line, text, usable, changed)
                    for unit in units
                    for file, line, text, line_kind, usable, changed in lines[unit]
                    if line_kind == kind and (file, str(line)) not in taken
                    and (file, text.strip()) not in taken}
            if count <= 0:
                continue
            if len(pool) < count:
                sys.exit(f"{key}: {len(pool)} lines for {count} rows")
            for place in shuf(sorted(pool), count, key, Path(folder)):
                unit, file, line, text, usable, changed = pool[place]
                operator = shuf(usable, None, place, Path(folder))[0]
                comment = text[len(text.split("//", 1)[0].rstrip()):]
                number += 1
                new_rows.append({"id": f"M{number:02d}", "unit": unit, "class": kind, "file": file,
                                 "line": str(line), "operator": operator, "test": UNITS[unit][1],
                                 "result": "pending", "old": text.strip(),
                                 "new": (changed[operator][line - 1] + comment).strip(),
                                 "detail": "", "note": ""})

    for row in new_rows:
        print("\t".join(row[key] for key in COLUMNS))
    if not new_rows:
        print(f"nothing to draw: the table has {len(rows)} rows")
    elif not options.dry_run:
        write_table(rows + new_rows, comments)
        print(f"{len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
