#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def main():
    work, top = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / top / "base"
    logs = work / "logs" / "asap7" / top / "base"
    problems = []
    figures = {}
    paths = []

    # LAYOUT REPORT
    layout = reports / "6_layout.rpt"
    lines = layout.read_text().splitlines() if layout.exists() else []
    section = None
    for line in lines:
        words = line.split()
        if re.fullmatch(r"(setup|hold)_slack (WC|BC) -?[0-9.]+", line):
            figures[f"{words[0]} {words[1]}"] = float(words[2])
        elif re.fullmatch(r"(cells|macros|nets|unrouted_nets) [0-9]+", line):
            figures[words[0]] = int(words[1])
        elif re.fullmatch(r"(area|core_area) [0-9.]+", line):
            figures[words[0]] = float(words[1])
        elif re.fullmatch(r"paths (WC|BC) (max|min)", line):
            section = line
            figures[line] = True
        elif line == "end":
            figures["end"] = True
            section = None
        elif section:
            paths.append(f"{section}: {line}")
        elif line.strip():
            problems.append(f"unparsed line in {layout.name}: {line}")

    # ROUTER
    route = logs / "5_2_route.json"
    if route.exists():
        metrics = json.loads(route.read_text())
        if "detailedroute__route__drc_errors" in metrics:
            figures["drc"] = int(metrics["detailedroute__route__drc_errors"])
    if not (reports / "5_route_drc.rpt").exists():
        problems.append("router DRC report missing")

    # SECTIONS
    wanted = [f"{kind}_slack {corner}" for corner in CORNERS for kind in ("setup", "hold")]
    wanted += ["cells", "macros", "area", "core_area", "nets", "unrouted_nets", "drc", "end"]
    wanted += [f"paths {corner} {delay}" for corner in CORNERS for delay in ("max", "min")]
    for name in wanted:
        if name not in figures:
            problems.append(f"missing: {name}")

    # TARGETS
    for name, value in figures.items():
        if name.endswith(CORNERS) and "_slack" in name and value < 0:
            problems.append(f"{name} {value} ps is negative")
    if figures.get("unrouted_nets", 0) > 0:
        problems.append(f"{figures['unrouted_nets']} nets not routed")
    if figures.get("drc", 0) > 0:
        problems.append(f"{figures['drc']} router DRC violations")

    for name, value in figures.items():
        if value is not True:
            print(f"{top} {name} {value}")
    for path in paths:
        if "No paths found" not in path:
            print(f"{top} {path}")
    for problem in problems:
        print(f"{top} FAIL {problem}")
    print(f"{top} {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
