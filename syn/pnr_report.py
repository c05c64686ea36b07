#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

LINE = re.compile(
    r"^(?:(?P<check>setup|hold) (?P<corner>\w+) (?P<kind>worst|tns) (?P<slack>-?[\d.]+|none)"
    r"|(?P<pair_check>setup|hold) (?P<pair_corner>\w+) between (?P<start>\S+) (?P<end>\S+) "
    r"worst (?P<pair_slack>-?[\d.]+)"
    r"|power (?P<power_corner>\w+) (?P<power>[-+\d.eE]+)"
    r"|(?P<name>area|utilization|macros|unrouted) (?P<value>[\d.]+))$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")


def read_signoff(path, corners):
    figures, errors = {}, []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = LINE.match(line.strip())
        if not match:
            errors.append(f"{path}:{number}: unparsed line: {line}")
        elif match["check"]:
            value = None if match["slack"] == "none" else float(match["slack"])
            figures[(match["check"], match["corner"], match["kind"])] = value
        elif match["pair_check"]:
            figures.setdefault("pairs", []).append(
                (match["pair_corner"], match["pair_check"], match["start"], match["end"],
                 float(match["pair_slack"])))
        elif match["power_corner"]:
            figures[("power", match["power_corner"])] = float(match["power"])
        else:
            figures[match["name"]] = float(match["value"])
    expected = [(check, corner, kind) for corner in corners for check in ("setup", "hold")
                for kind in ("worst", "tns")]
    expected += [("power", corner) for corner in corners]
    expected += ["area", "utilization", "macros", "unrouted"]
    errors += [f"{path}: missing {key if isinstance(key, str) else ' '.join(key)}"
               for key in expected if key not in figures]
    return figures, errors


def main():
    parser = argparse.ArgumentParser(description="Sign-off figures of one layout.")
    parser.add_argument("--work", required=True, help="WORK_HOME of the flow")
    parser.add_argument("--design", required=True, help="DESIGN_NICKNAME of the layout")
    parser.add_argument("--corners", default="WC BC")
    options = parser.parse_args()

    corners = options.corners.split()
    work = Path(options.work)
    reports = work / "reports" / "asap7" / options.design / "base"
    logs = work / "logs" / "asap7" / options.design / "base"
    signoff = reports / "6_signoff.rpt"
    route_log = logs / "5_2_route.log"
    for path in (signoff, route_log):
        if not path.exists():
            print(f"FAIL pnr {options.design}, no report {path}")
            return 1

    figures, errors = read_signoff(signoff, corners)
    counts = VIOLATIONS.findall(route_log.read_text(errors="replace"))
    if not counts:
        errors.append(f"{route_log}: no violation count from the detailed router")
    for error in errors:
        print(f"FAIL pnr {options.design}, {error}")
    if errors:
        return 1

    # FIGURES
    drc = int(counts[-1])
    name = options.design
    print(f"PNR {name} area {figures['area']:.0f} um2, utilization {figures['utilization']:.0f}%, "
          f"macros {figures['macros']:.0f}")
    for corner in corners:
        print(f"PNR {name} {corner} setup worst {figures[('setup', corner, 'worst')]} ps "
              f"tns {figures[('setup', corner, 'tns')]} ps, hold worst "
              f"{figures[('hold', corner, 'worst')]} ps tns {figures[('hold', corner, 'tns')]} ps, "
              f"power {figures[('power', corner)] * 1000:.3g} mW")
    for corner, check, start, end, slack in figures.get("pairs", []):
        print(f"PNR {name} {corner} {check} worst {slack} ps from {start} to {end}")
    print(f"PNR {name} routing DRC {drc}, unrouted nets {figures['unrouted']:.0f}")

    # SIGN-OFF
    failures = []
    if drc:
        failures.append(f"{drc} routing DRC violations")
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']:.0f} nets not routed")
    for corner in corners:
        for check in ("setup", "hold"):
            worst = figures[(check, corner, "worst")]
            if worst is None:
                failures.append(f"no {check} path timed at {corner}")
            elif worst < 0:
                failures.append(f"negative {check} slack at {corner}")
    if failures:
        print(f"FAIL pnr {name}, " + ", ".join(failures))
        return 1
    print(f"PASS pnr {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
