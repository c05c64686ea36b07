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
OPERATORS = HERE / "operators.txt"

SEED = "calamansi-fce-mutants"
TOTAL = 30
MINIMUM_SHARE = 2
RESERVED_SHARE = 4  # for a unit whose RTL is missing at the draw

# UNITS
# name, RTL files, preferred test, testbench to fall back on
UNITS = [
    ("parser", ["rtl/cal_parser*.sv"], "parser_unit_seed2", "tb_parser"),
    ("hash", ["rtl/cal_hash*.sv"], "fce_profiles", "tb_fce"),
    ("flow_cache", ["rtl/cal_flow_cache.sv", "rtl/cal_cache_*.sv", "rtl/cal_result_arb.sv"],
     "cache_random_seed1", "tb_cache"),
    ("miss_tracker", ["rtl/cal_miss_tracker.sv", "rtl/cal_tracker_*.sv"], "tracker_random_seed1",
     "tb_tracker"),
    ("rule_search", ["rtl/cal_rule_search.sv", "rtl/cal_search_*.sv"], "search_random_seed1",
     "tb_search"),
    ("update_ctrl", ["rtl/cal_update_*.sv"], "search_random_seed1", "tb_search"),
    ("frag_table", ["rtl/cal_frag_*.sv"], "frag_random_seed1", "tb_frag"),
    ("registers", ["rtl/cal_regs.sv"], "fce_reset", "tb_fce"),
]
UNIT_READY_FILE = {"frag_table": "rtl/cal_frag_table.sv"}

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

# LINE CLASSIFICATION
DECLARATION = re.compile(
    r"^(module|endmodule|package|endpackage|import|export|input|output|inout|logic|wire|reg|bit|"
    r"byte|int|integer|longint|shortint|genvar|localparam|parameter|typedef|function|endfunction|"
    r"task|endtask|interface|endinterface|modport|generate|endgenerate|automatic|const|var)\b")
BLOCK_HEADER = re.compile(
    r"^(always_ff|always_comb|always_latch|always|initial|final|for|foreach|while|repeat|"
    r"(unique0?\s+|priority\s+)?case[zx]?)\b")
USER_DECLARATION = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(,|;|=[^=].*;)$")
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
STATEMENT_WORDS = {"assign", "if", "else", "return", "begin", "end", "case", "unique", "priority",
                   "for", "always_ff", "always_comb", "always", "default"}
CASE_LABEL = re.compile(r"^((?:[\w']+|\{[^}]*\})(?:\s*,\s*(?:[\w']+|\{[^}]*\}))*|default)\s*:(?!:)\s*")
CONTROL_WORDS = {"valid", "ready", "enable", "en", "hold", "state", "fsm", "busy", "stall", "go",
                 "pop", "push", "grant", "request", "req", "full", "empty", "done", "start",
                 "commit", "force", "pending", "write", "yield", "avail", "accept", "drop",
                 "clear", "flush", "wait", "load", "fire", "last", "active", "idle",
                 "install", "touch", "release", "append", "stale", "scrub", "hit", "miss", "merge"}
STUCK_WORDS = {"valid", "ready", "enable", "en", "hold", "busy", "stall", "go", "pop", "push",
               "grant", "request", "req", "write", "load", "fire", "start", "force", "yield",
               "accept", "clear", "flush"}
STAGE_SUFFIX = re.compile(r"_(q|d|n|s\d+|next)$")
IDENTIFIER = re.compile(r"[A-Za-z_]\w*")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def meaning(name):
    """Last word of a signal name, past its stage suffix."""
    words = STAGE_SUFFIX.sub("", name.lower()).split("_")
    return words[-1]


def is_control_name(name):
    return meaning(name) in CONTROL_WORDS or name.lower().startswith("is_")


def left_side(code):
    """Return the assigned expression of a statement line, or None."""
    body = re.sub(r"^assign\s+", "", code)
    match = re.match(r"^([\w\.\[\]\{\}:, '+\-*]+?)\s*(<=|=)(?!=)", body)
    if not match or body.startswith(("if", "return", "(")):
        return None
    return match.group(1)


def classify(code):
    """Return control or data for the start of a statement."""
    if re.match(r"^(end\s+)?(else\s+)?if\b", code) or CASE_LABEL.match(code):
        return "control"
    side = left_side(code)
    if side and any(is_control_name(name) for name in IDENTIFIER.findall(side.split("[")[0])):
        return "control"
    if re.search(r"\bstate\w*(\[[^\]]*\])?\s*(==|!=)", code):
        return "control"
    return "data"


def statement_lines(path):
    """Yield (number, text, class, continuation) for the statement lines of one RTL file."""
    in_header = in_declaration = in_instance = in_typedef = False
    open_class = None  # class of a statement that continues on the next line
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = strip_comment(text).strip()
        if not code or code.startswith("`"):
            continue
        if in_typedef:
            if code.startswith("}"):
                in_typedef = False
            continue
        if in_header:
            if re.match(r"^\)\s*;$", code):
                in_header = False
            continue
        if in_declaration:
            if code.endswith(";"):
                in_declaration = False
            continue
        if in_instance:
            if re.match(r"^\)\s*;$", code):
                in_instance = False
            continue
        first = IDENTIFIER.match(code)
        first_word = first.group(0) if first else ""
        if first_word in ("module", "interface") and not code.endswith(";"):
            in_header = True
            continue
        if first_word == "typedef" and code.endswith("{"):
            in_typedef = True
            continue
        if DECLARATION.match(code) or (USER_DECLARATION.match(code)
                                       and first_word not in STATEMENT_WORDS):
            if not code.endswith(";"):
                in_declaration = True
            continue
        if INSTANCE.match(code) and first_word not in STATEMENT_WORDS:
            in_instance = True
            continue
        if code.startswith((".", ")")):
            continue
        if open_class is not None:
            kind, continuation = open_class, True
        else:
            bare = re.sub(r"^(end\s*)?(else\s*)?", "", code)
            label = CASE_LABEL.match(bare)
            if BLOCK_HEADER.match(bare) and not label:
                continue
            if bare in ("", "begin", "end", "endcase", "else") or (
                    label and bare[label.end():] in ("", "begin") and label.group(1) == "default"):
                continue
            if re.match(r"^if\s*\(\s*!\s*rst_n\s*\)", bare):
                continue  # the reset branch itself is not drawn, its reset values are
            kind, continuation = classify(code), False
        if code.endswith((";", "begin", "end", ":")) or re.search(r"\)\s*begin$", code):
            open_class = None
        elif continuation or re.match(r"^(end\s+)?(else\s+)?if\b|^assign\b", code) or \
                left_side(code) is not None or code.startswith("return"):
            open_class = kind
        yield number, text, kind, continuation


# OPERATORS
def closing(text, start):
    """Index of the bracket closing the one at start, or None when it closes on a later line."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    opener = text[start]
    for index in range(start, len(text)):
        if text[index] == opener:
            depth += 1
        elif text[index] == pairs[opener]:
            depth -= 1
            if depth == 0:
                return index
    return None


def operand_end(text, start):
    """End of the operand that begins at start, or None when it cannot be told on this line."""
    index = start
    while index < len(text) and text[index] in "!~-":
        index += 1
    if index >= len(text):
        return None
    if text[index] in "({":
        end = closing(text, index)
        if end is None:
            return None
        index = end + 1
    else:
        match = re.match(r"[\w']+", text[index:])
        if not match:
            return None
        index += match.end()
        if text[index - 1] == "'" and index < len(text) and text[index] == "(":
            end = closing(text, index)
            if end is None:
                return None
            index = end + 1
    while index < len(text):
        if text[index] == "[":
            end = closing(text, index)
            if end is None:
                return None
            index = end + 1
        elif text[index] == "." and re.match(r"\.[A-Za-z_]", text[index:]):
            index += re.match(r"\.\w+", text[index:]).end()
        elif text[index] == "'" and index + 1 < len(text) and text[index + 1] == "(":
            end = closing(text, index + 1)
            if end is None:
                return None
            index = end + 1
        else:
            break
    return index


def if_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    end = closing(code, start)
    if end is None:
        return None
    return start, end


def nonblocking_position(code, continuation):
    if continuation:
        return None
    body = re.sub(r"^(end\s+)?(else\s+)?", "", code)
    if body.startswith(("if", "assign", "return", "(")):
        return None
    match = re.match(r"^[\w\.\[\]\{\}:, '+\-*]+?\s(<=)\s", code)
    return match.start(1) if match else None


def op_negate_condition(code, kind, continuation):
    span = if_condition(code)
    if span is None:
        return None
    start, end = span
    return code[:start] + "(!(" + code[start + 1:end] + "))" + code[end + 1:]


def op_swap_equality(code, kind, continuation):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return code[:match.start(1)] + new + code[match.end(1):]


def op_swap_relational(code, kind, continuation):
    skip = nonblocking_position(code, continuation)
    for match in re.finditer(r" (<=|>=|<|>) ", code):
        if match.start(1) == skip:
            continue
        swap = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[match.group(1)]
        return code[:match.start(1)] + swap + code[match.end(1):]
    return None


def op_swap_logic(code, kind, continuation):
    match = re.search(r"(?<=\s)(&&|\|\||&|\|)(?=\s)", code)
    if not match:
        return None
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(1)]
    return code[:match.start(1)] + swap + code[match.end(1):]


def op_invert_constant(code, kind, continuation):
    match = re.search(r"(?<![\w'])(1'b[01]|'[01])(?![\w'])", code)
    if not match:
        return None
    swap = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[match.group(1)]
    return code[:match.start(1)] + swap + code[match.end(1):]


def op_off_by_one(code, kind, continuation):
    sized = re.compile(r"(?<![\w'])(\d+)'([bdh])([0-9a-fA-F_]+)(?![\w'])")
    bare = re.compile(r"(?<![\w'.])(\d+)(?![\w'.])")
    found = [match for match in (sized.search(code), bare.search(code)) if match]
    if found:
        match = min(found, key=lambda item: item.start())
        if match.re is sized:
            width, base, digits = int(match.group(1)), match.group(2), match.group(3)
            radix = {"b": 2, "d": 10, "h": 16}[base]
            value = int(digits.replace("_", ""), radix)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = {"b": format(value, "b").zfill(len(digits.replace("_", ""))),
                    "d": str(value),
                    "h": format(value, "X").zfill(len(digits.replace("_", "")))}[base]
            return code[:match.start()] + f"{width}'{base}{text}" + code[match.end():]
        return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
    match = re.search(r"\[([A-Za-z_][\w\.]*)\]", code)
    if not match:
        return None
    return code[:match.start(1)] + match.group(1) + " + 1" + code[match.end(1):]


def op_drop_term(code, kind, continuation):
    skip = nonblocking_position(code, continuation)
    for match in re.finditer(r"(?<=\S) (\+|-|\|\||\||\^) (?=\S)", code):
        if match.start(1) == skip:
            continue
        end = operand_end(code, match.end())
        if end is None:
            continue
        rest = code[end:]
        if rest and not re.match(r"^(\s*[;),:?}\]]|\s+(\+|-|\||\|\||\^|&&|&|==|!=|<|>)\s)", rest):
            continue
        return code[:match.start()] + code[end:]
    return None


def op_swap_mux_arms(code, kind, continuation):
    for match in re.finditer(r"\? ", code):
        first_start = match.end()
        first_end = operand_end(code, first_start)
        if first_end is None or not code[first_end:].startswith(" : "):
            continue
        second_start = first_end + 3
        second_end = operand_end(code, second_start)
        if second_end is None:
            continue
        first, second = code[first_start:first_end], code[second_start:second_end]
        return code[:first_start] + second + " : " + first + code[second_end:]
    return None


def op_stuck_enable(code, kind, continuation):
    if kind != "control":
        return None
    span = if_condition(code)
    if span is not None:
        start, end = span
        return code[:start] + "(1'b1)" + code[end + 1:]
    if continuation or not code.endswith(";"):
        return None
    side = left_side(code)
    if side is None or side.count("[") or side.count("{") or side.count("."):
        return None
    if meaning(side.split()[-1]) not in STUCK_WORDS:
        return None
    match = re.match(r"^(.*?\S\s*(?:<=|=)\s*)(.+);$", code)
    if not match:
        return None
    value = "1'b0" if match.group(2).strip() == "1'b1" else "1'b1"
    return match.group(1) + value + ";"


OPERATOR_FUNCTIONS = {
    "negate_condition": op_negate_condition,
    "swap_equality": op_swap_equality,
    "swap_relational": op_swap_relational,
    "swap_logic": op_swap_logic,
    "invert_constant": op_invert_constant,
    "off_by_one": op_off_by_one,
    "drop_term": op_drop_term,
    "swap_mux_arms": op_swap_mux_arms,
    "stuck_enable": op_stuck_enable,
}


def read_operators():
    names = []
    for line in OPERATORS.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line.split()[0])
    unknown = [name for name in names if name not in OPERATOR_FUNCTIONS]
    if unknown:
        sys.exit(f"unknown operators in {OPERATORS.name}: {' '.join(unknown)}")
    return names


def mutate(text, operator, kind, continuation):
    """Apply one operator to a source line and return the new line, or None."""
    indent = text[:len(text) - len(text.lstrip())]
    code = text.strip()
    comment = ""
    if "//" in code:
        code, comment = code.split("//", 1)
        code, comment = code.rstrip(), "  //" + comment
    new = OPERATOR_FUNCTIONS[operator](code, kind, continuation)
    if new is None or new == code:
        return None
    return indent + new + comment


# SHUF
def random_source(key, folder):
    """Write a reproducible byte stream for shuf --random-source."""
    path = folder / ("random-" + re.sub(r"[^\w.-]", "_", key) + ".bin")
    with path.open("wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{SEED}/{key}/{block}".encode()).digest())
    return path


def shuf(items, count, key, folder):
    listing = folder / "items.txt"
    listing.write_text("".join(item + "\n" for item in items))
    arguments = ["shuf", f"--random-source={random_source(key, folder)}", str(listing)]
    if count is not None:
        arguments[1:1] = ["-n", str(count)]
    output = subprocess.run(arguments, check=True, capture_output=True, text=True).stdout
    return output.splitlines()


# TABLE
def read_table(table=TABLE):
    rows, extra = [], []
    if not table.exists():
        return rows, extra
    for line in table.read_text().splitlines():
        if not line or line.startswith("#"):
            extra.append(line)
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows, extra


def write_table(rows, comments, table=TABLE):
    lines = [HEADER.rstrip("\n")]
    lines += [line for line in comments if line.startswith(("# reserved ", "# removed "))]
    lines.append("\t".join(COLUMNS))
    for row in rows:
        lines.append("\t".join(row[column] for column in COLUMNS))
    table.write_text("\n".join(lines) + "\n")


def tests_by_name():
    tests = {}
    for line in (ROOT / "dv" / "tests.list").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            fields = line.split()
            tests[fields[0]] = fields[1]
    return tests


def unit_test(preferred, bench, tests):
    if preferred in tests:
        return preferred
    for name, name_bench in tests.items():
        if name_bench == bench:
            return name
    return preferred


def allocate(sizes, total):
    """Shares of total over the units, at least MINIMUM_SHARE each, the rest by size."""
    shares = {unit: MINIMUM_SHARE for unit in sizes}
    rest = total - MINIMUM_SHARE * len(sizes)
    weight = sum(sizes.values())
    exact = {unit: rest * size / weight for unit, size in sizes.items()}
    for unit in sizes:
        shares[unit] += int(exact[unit])
    left = total - sum(shares.values())
    for unit in sorted(sizes, key=lambda unit: (int(exact[unit]) - exact[unit], unit))[:left]:
        shares[unit] += 1
    return shares


def refill(rows, comments, candidates, operators, dry_run):
    """Draw the rows that left the table again, one shuf per class over the lines of every unit."""
    taken = {(row["file"], row["line"]) for row in rows} | {(row["file"], row["old"]) for row in rows}
    for line in comments:
        match = re.match(r"^# removed \w+ \([^)]*\): (\S+):(\d+) \w+ \| (.*) \| ", line)
        if match:
            taken |= {(match.group(1), match.group(2)), (match.group(1), match.group(3).strip())}
    missing = {kind: TOTAL // 2 - sum(row["class"] == kind for row in rows)
               for kind in ("control", "data")}
    if sum(max(count, 0) for count in missing.values()) == 0:
        print(f"nothing to draw: the table has {len(rows)} rows")
        return 0

    tests = tests_by_name()
    test_of = {unit: unit_test(preferred, bench, tests) for unit, _, preferred, bench in UNITS}
    number = max([int(row["id"][1:]) for row in rows], default=0)
    new_rows = []
    with tempfile.TemporaryDirectory() as folder:
        folder = Path(folder)
        for kind in ("control", "data"):
            if missing[kind] <= 0:
                continue
            pool = {f"{file}:{line}": (unit, file, line, text, continuation)
                    for unit, lines in candidates.items()
                    for file, line, text, line_kind, continuation, _ in lines
                    if line_kind == kind and (file, str(line)) not in taken
                    and (file, text.strip()) not in taken}
            source = f"refill/{kind}/M{number + 1:02d}"
            for key in shuf(sorted(pool), missing[kind], source, folder):
                unit, file, line, text, continuation = pool[key]
                for operator in shuf(operators, None, key, folder):
                    new = mutate(text, operator, kind, continuation)
                    if new is not None:
                        break
                number += 1
                new_rows.append({"id": f"M{number:02d}", "unit": unit, "class": kind,
                                 "file": file, "line": str(line), "operator": operator,
                                 "test": test_of[unit], "result": "pending", "old": text.strip(),
                                 "new": new.strip(), "detail": "", "note": ""})

    for row in new_rows:
        print("\t".join(row[column] for column in COLUMNS))
    if dry_run:
        return 0
    write_table(rows + new_rows, comments)
    print(f"{len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


def main():
    parser = argparse.ArgumentParser(
        description="Draw mutant lines from the unit RTL with shuf and add them to the table.")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    parser.add_argument("--candidates", action="store_true",
                        help="print every candidate line with its class and operators")
    parser.add_argument("--refill", action="store_true",
                        help="draw the rows that bring the table back to its total, over every unit")
    options = parser.parse_args()

    operators = read_operators()
    rows, comments = read_table()
    drawn_units = {row["unit"] for row in rows}
    reserved = {}
    for line in comments:
        match = re.match(r"^# reserved (\w+) (\d+)$", line)
        if match:
            reserved[match.group(1)] = int(match.group(2))

    # Candidate lines of every unit whose RTL is complete
    candidates = {}
    for unit, patterns, _, _ in UNITS:
        ready = UNIT_READY_FILE.get(unit)
        files = sorted({Path(path) for pattern in patterns for path in glob.glob(str(ROOT / pattern))})
        if not files or (ready and not (ROOT / ready).exists()):
            continue
        lines = []
        for path in files:
            for number, text, kind, continuation in statement_lines(path):
                usable = [name for name in operators if mutate(text, name, kind, continuation)]
                if usable:
                    lines.append((str(path.relative_to(ROOT)), number, text, kind, continuation,
                                  usable))
        candidates[unit] = lines

    if options.candidates:
        for unit, lines in candidates.items():
            for file, number, text, kind, continuation, usable in lines:
                print(f"{unit}\t{kind}\t{file}:{number}\t{','.join(usable)}\t{text.strip()}")
        return 0

    if options.refill:
        return refill(rows, comments, candidates, operators, options.dry_run)

    # Shares
    if not rows:
        missing = [unit for unit, _, _, _ in UNITS if unit not in candidates]
        reserved = {unit: RESERVED_SHARE for unit in missing}
        sizes = {unit: len(lines) for unit, lines in candidates.items()}
        shares = allocate(sizes, TOTAL - sum(reserved.values()))
    else:
        shares = {unit: reserved[unit] for unit in candidates
                  if unit in reserved and unit not in drawn_units}
        reserved = {unit: share for unit, share in reserved.items() if unit not in shares}
    if not shares:
        print("nothing to draw: every unit with RTL is in the table already")
        return 0

    # Control and data halves, the odd row alternating between units
    split = {}
    extra_control = True
    for unit in sorted(shares):
        control = shares[unit] // 2
        if shares[unit] % 2:
            control += 1 if extra_control else 0
            extra_control = not extra_control
        split[unit] = (control, shares[unit] - control)

    tests = tests_by_name()
    number = max([int(row["id"][1:]) for row in rows], default=0)
    new_rows = []
    with tempfile.TemporaryDirectory() as folder:
        folder = Path(folder)
        for unit, _, preferred, bench in UNITS:
            if unit not in shares:
                continue
            test = unit_test(preferred, bench, tests)
            for kind, count in zip(("control", "data"), split[unit]):
                pool = {f"{file}:{line}": (file, line, text, continuation, usable)
                        for file, line, text, line_kind, continuation, usable in candidates[unit]
                        if line_kind == kind}
                if len(pool) < count:
                    sys.exit(f"{unit} has {len(pool)} {kind} lines for {count} rows")
                for key in shuf(sorted(pool), count, f"{unit}/{kind}", folder):
                    file, line, text, continuation, _ = pool[key]
                    # The operator order is shuffled with a source seeded by the line's place, and
                    # the first operator that changes the line is taken.
                    for operator in shuf(operators, None, key, folder):
                        new = mutate(text, operator, kind, continuation)
                        if new is not None:
                            break
                    number += 1
                    new_rows.append({"id": f"M{number:02d}", "unit": unit, "class": kind,
                                     "file": file, "line": str(line), "operator": operator,
                                     "test": test, "result": "pending", "old": text.strip(),
                                     "new": new.strip(), "detail": "", "note": ""})

    for row in new_rows:
        print("\t".join(row[column] for column in COLUMNS))
    if options.dry_run:
        return 0
    comments = [line for line in comments if not line.startswith("# reserved ")]
    comments += [f"# reserved {unit} {share}" for unit, share in sorted(reserved.items())]
    write_table(rows + new_rows, comments)
    print(f"{len(new_rows)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
