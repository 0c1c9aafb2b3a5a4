#!/usr/bin/env python3
import math
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")


def parse_signoff(path, errors):
    figures = {"slack": {}, "path": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "slack" and len(words) == 4:
                figures["slack"][(words[1], words[2])] = float(words[3])
            elif words[0] == "path" and len(words) == 6:
                figures["path"][(words[1], words[2])] = (float(words[3]), words[4], words[5])
            elif words[0] == "reset_pins" and len(words) == 6 and words[2:5:2] == ["timed", "tied"]:
                figures["reset_pins"] = (int(words[1]), int(words[3]), int(words[5]))
            elif words[0] == "nets" and len(words) == 4 and words[2] == "unrouted":
                figures["nets"] = (int(words[1]), int(words[3]))
            elif words[0] == "cells" and len(words) == 4 and words[2] == "macros":
                figures["cells"] = (int(words[1]), int(words[3]))
            else:
                raise ValueError
        except ValueError:
            errors.append(f"{path.name}:{number}: unparsed line '{line}'")
    return figures


def count_drc(path):
    text = path.read_text()
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def main():
    if len(sys.argv) != 4:
        print("usage: check_reports.py UNIT REPORTS_DIR RESULTS_DIR", file=sys.stderr)
        return 2
    unit = sys.argv[1]
    reports = Path(sys.argv[2])
    results = Path(sys.argv[3])
    errors = []

    # FILES
    needed = {
        "signoff": reports / "signoff.rpt",
        "drc": reports / "5_route_drc.rpt",
        "sdc": results / "6_final.sdc",
        "netlist": results / "6_final.v",
    }
    missing = [str(path) for path in needed.values() if not path.is_file()]
    if missing:
        for path in missing:
            print(f"{unit}: missing {path}")
        print(f"{unit}: FAIL")
        return 1

    figures = parse_signoff(needed["signoff"], errors)
    drc = count_drc(needed["drc"])

    # TIMING
    for corner in CORNERS:
        for check in CHECKS:
            slack = figures["slack"].get((corner, check))
            if slack is None:
                errors.append(f"no {check} slack at the {corner} corner")
            elif not math.isfinite(slack) or abs(slack) >= 1e9:
                errors.append(f"no {check} path timed at the {corner} corner")
            elif slack < 0.0:
                path = figures["path"].get((corner, check))
                where = f" from {path[1]} to {path[2]}" if path else ""
                errors.append(f"{check} slack {slack:.3f} ns at the {corner} corner{where}")

    # RESET
    if "reset_pins" not in figures:
        errors.append("no count of reset pins")
    else:
        pins, timed, _ = figures["reset_pins"]
        if timed != pins:
            errors.append(f"{pins - timed} of {pins} reset pins have no recovery check")
    sdc = needed["sdc"].read_text()
    if re.search(r"^\s*set_false_path\b", sdc, re.MULTILINE):
        errors.append("the routed constraints still hold a false path")
    for kind in ("set_input_delay", "set_output_delay"):
        for limit in ("-min", "-max"):
            if not re.search(rf"^\s*{kind}\b.*\s{limit}\b", sdc, re.MULTILINE):
                errors.append(f"the routed constraints lack {kind} {limit}")

    # ROUTING
    if "nets" not in figures:
        errors.append("no count of routed nets")
    elif figures["nets"][1] != 0:
        errors.append(f"{figures['nets'][1]} of {figures['nets'][0]} nets unrouted")
    if drc != 0:
        errors.append(f"{drc} DRC violations in {needed['drc'].name}")
    if "cells" not in figures:
        errors.append("no cell count")

    cells, macros = figures.get("cells", (0, 0))
    slacks = " ".join(
        f"{check}_{corner} {figures['slack'].get((corner, check), float('nan')):.3f}"
        for check in CHECKS
        for corner in CORNERS
    )
    print(f"{unit}: cells {cells} macros {macros} drc {drc} {slacks}")
    for error in errors:
        print(f"{unit}: {error}")
    print(f"{unit}: {'FAIL' if errors else 'PASS'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
