#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
NUMBER = r"-?[0-9]+(?:\.[0-9]*)?(?:[eE][-+]?[0-9]+)?"
NO_PATH = 1.0e20


class CheckError(Exception):
    pass


# TOP LEVEL
def read_top(path):
    text = re.sub(r"//[^\n]*", "", path.read_text())
    header = re.search(r"\bmodule\s+(\w+)\s*#\s*\(.*?\)\s*\((.*?)\);", text, re.S)
    if not header:
        raise CheckError(f"no module header in {path}")
    top_ports = {}
    for declaration in header.group(2).split(","):
        match = re.fullmatch(r"\s*(input|output)\s+wire\s*(\[[^\]]*\])?\s*(\w+)\s*", declaration)
        if not match:
            raise CheckError(f"unparsed port of {path}: {declaration.strip()}")
        top_ports[match.group(3)] = match.group(1)

    instances = []
    pattern = r"^\s*(nyk_\w+)\s*#\s*\((?:[^()]|\([^()]*\))*\)\s*(u_\w+)\s*\((.*?)\);"
    for match in re.finditer(pattern, text, re.S | re.M):
        module, instance, body = match.groups()
        connections = {}
        for item in body.split(","):
            connection = re.fullmatch(r"\s*\.(\w+)\s*\(\s*(\w+)\s*\)\s*", item)
            if not connection:
                raise CheckError(f"unparsed connection of {instance}: {item.strip()}")
            connections[connection.group(1)] = connection.group(2)
        instances.append((module, instance, connections))
    if not instances or len(instances) != len(re.findall(r"^\s*nyk_\w+\s*#", text, re.M)):
        raise CheckError(f"unparsed unit instances in {path}")
    return top_ports, instances


# UNIT REPORTS
def flow_variables(unit, names):
    command = ["make", "-s", "-f", f"{os.environ['FLOW_HOME']}/Makefile",
               f"DESIGN_CONFIG={ROOT / 'syn' / 'config.mk'}", f"DESIGN_NAME={unit}"]
    command += [f"print-{name}" for name in names]
    output = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    values = {}
    for line in output.splitlines():
        name, _, value = line.partition(": ")
        if name in names:
            values[name] = value.split()
    for name in names:
        if not values.get(name):
            raise CheckError(f"{unit}: the flow gives no {name}")
    return values


def run_sta(script, unit, corner, libraries, work, sta, **settings):
    results = work / "results" / "asap7" / unit / "base"
    out = work / f"{script}_{corner}.txt"
    out.unlink(missing_ok=True)
    for name in ("6_final.v", "6_final.spef", "6_final.sdc"):
        if not (results / name).exists():
            return f"{unit} {corner}: {name} missing"
    environment = dict(os.environ, UNIT=unit, RESULTS=str(results), OUT=str(out),
                       LIB_FILES=" ".join(libraries), **settings)
    with open(work / f"{script}_{corner}.log", "w") as log:
        status = subprocess.run([sta, "-no_init", "-exit", str(ROOT / "syn" / f"{script}.tcl")],
                                env=environment, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0:
        return f"{unit} {corner}: sta exit {status}, see {work / f'{script}_{corner}.log'}"
    return None


def slack(text):
    if text == "INF":
        return None
    value = float(text)
    return None if abs(value) >= NO_PATH else value


def read_ports(path):
    if not path.exists():
        raise CheckError(f"{path} missing")
    report = {"period": None, "latency": None, "ports": {}, "through": {}}
    ended = False
    for line in path.read_text().splitlines():
        words = line.split()
        if ended:
            raise CheckError(f"{path.name}: line after end: {line}")
        if re.fullmatch(rf"period {NUMBER}", line):
            report["period"] = float(words[1])
        elif re.fullmatch(rf"latency min {NUMBER} median {NUMBER} max {NUMBER}", line):
            report["latency"] = (float(words[2]), float(words[4]), float(words[6]))
        elif re.fullmatch(rf"port \S+ (input|output)( ({NUMBER}|INF)){{4}}", line):
            values = [slack(word) for word in words[3:]]
            report["ports"][words[1]] = (words[2], {"rise": (values[0], values[2]),
                                                    "fall": (values[1], values[3])})
        elif re.fullmatch(rf"through \S+ \S+ max {NUMBER} min {NUMBER}", line):
            report["through"].setdefault(words[2], []).append((words[1], float(words[4]), float(words[6])))
        elif line == "end":
            ended = True
        else:
            raise CheckError(f"{path.name}: unparsed line: {line}")
    if not ended or report["period"] is None or report["latency"] is None:
        raise CheckError(f"{path} is cut short")
    return report


def read_uncertainty(path):
    if not path.exists():
        raise CheckError(f"{path} missing")
    values = re.findall(rf"^set_clock_uncertainty\s+({NUMBER})\s+\S+\s*$", path.read_text(), re.M)
    other = re.findall(r"^set_clock_uncertainty.*$", path.read_text(), re.M)
    if len(values) != 1 or len(other) != 1:
        raise CheckError(f"{path.name}: expected one plain set_clock_uncertainty, found {len(other)}")
    return float(values[0])


def port_of(bit):
    return bit.split("[")[0]


def bit_suffix(bit):
    return bit[len(port_of(bit)):]


# PATHS BETWEEN UNITS
class Corner:
    def __init__(self, reports, connections, top_ports, drivers, shifts):
        self.reports = reports
        self.connections = connections
        self.top_ports = top_ports
        self.drivers = drivers
        self.shifts = shifts
        self.period = next(iter(reports.values()))["period"]
        self.arrivals = {}
        self.pending = set()
        self.from_top = set()

    def source(self, instance, input_bit):
        net = self.connections[instance][port_of(input_bit)]
        if self.top_ports.get(net) == "input":
            return None
        if net not in self.drivers:
            raise CheckError(f"{instance}.{port_of(input_bit)}: net {net} has no driver")
        driver, port = self.drivers[net]
        return driver, port + bit_suffix(input_bit)

    # Latest and earliest arrival at an output on each edge, each with the units it
    # came through
    def arrival(self, instance, output_bit):
        key = (instance, output_bit)
        if key in self.arrivals:
            return self.arrivals[key]
        if key in self.pending:
            raise CheckError(f"loop through {instance}.{output_bit} between units")
        self.pending.add(key)
        ports = self.reports[instance]["ports"]
        if output_bit not in ports or ports[output_bit][0] != "output":
            raise CheckError(f"{instance}: output {output_bit} not in the report")
        shift = self.shifts[instance]
        edges = {}
        for edge, (late, early) in ports[output_bit][1].items():
            edges[edge] = [(self.period - late - shift, [instance]) if late is not None else None,
                           (early - shift, [instance]) if early is not None else None]

        # A path through the unit is taken at its worst edge on both edges of the output
        for input_bit, delay_max, delay_min in self.reports[instance]["through"].get(output_bit, []):
            source = self.source(instance, input_bit)
            if source is None:
                self.from_top.add(f"{input_bit} > {instance}.{output_bit}")
                continue
            before = self.arrival(*source).values()
            lates = [late for late, _ in before if late is not None]
            earlies = [early for _, early in before if early is not None]
            for bounds in edges.values():
                if lates:
                    worst = max(lates, key=lambda item: item[0])
                    candidate = (worst[0] + delay_max, worst[1] + [instance])
                    if bounds[0] is None or candidate[0] > bounds[0][0]:
                        bounds[0] = candidate
                if earlies:
                    worst = min(earlies, key=lambda item: item[0])
                    candidate = (worst[0] + delay_min, worst[1] + [instance])
                    if bounds[1] is None or candidate[0] < bounds[1][0]:
                        bounds[1] = candidate
        self.pending.discard(key)
        self.arrivals[key] = edges
        return edges


def check(work_root, top_path, sta, jobs, rerun, clock_model):
    top_ports, units = read_top(top_path)
    module_of = {instance: module for module, instance, _ in units}
    connections = {instance: ports for _, instance, ports in units}

    # sta on every routed unit at every corner
    corners = None
    tasks = []
    for module, instance, _ in units:
        values = flow_variables(module, ["CORNERS"])
        if corners is None:
            corners = values["CORNERS"]
        elif values["CORNERS"] != corners:
            raise CheckError(f"{module}: corners {values['CORNERS']} differ from {corners}")
        libraries = flow_variables(module, [f"{corner}_LIB_FILES" for corner in corners])
        for corner in corners:
            tasks.append((module, corner, libraries[f"{corner}_LIB_FILES"], work_root / module))
    if rerun:
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            failures = [failure for failure in pool.map(lambda task: run_sta("unit_ports", *task, sta), tasks)
                        if failure]
        if failures:
            raise CheckError("; ".join(failures))

    uncertainty = None
    for module, _, _ in units:
        value = read_uncertainty(work_root / module / "results" / "asap7" / module / "base" / "6_final.sdc")
        if uncertainty is not None and value != uncertainty:
            raise CheckError(f"{module}: clock uncertainty {value} differs from {uncertainty}")
        uncertainty = value

    reports = {corner: {instance: read_ports(work_root / module_of[instance] / f"unit_ports_{corner}.txt")
                        for instance in module_of} for corner in corners}

    # nets between units
    drivers = {}
    receivers = {}
    for module, instance, ports in units:
        for port, net in ports.items():
            if port == "clk":
                continue
            kinds = {direction for bit, (direction, _) in reports[corners[0]][instance]["ports"].items()
                     if port_of(bit) == port}
            if len(kinds) != 1:
                raise CheckError(f"{instance}.{port} is not in the report of {module} with one direction")
            if "output" in kinds:
                if net in drivers:
                    raise CheckError(f"net {net} has two drivers")
                drivers[net] = (instance, port)
            else:
                receivers.setdefault(net, []).append((instance, port))
    nets = sorted(net for net in drivers if net in receivers and net not in top_ports)

    # both halves together at each corner
    summary = {"corners": corners, "nets": len(nets), "latency": {}, "from_top": set()}
    results = []
    for corner in corners:
        periods = {report["period"] for report in reports[corner].values()}
        if max(periods) - min(periods) > 0.01:
            raise CheckError(f"{corner}: clock periods differ between units: {sorted(periods)}")
        for instance, report in reports[corner].items():
            summary["latency"][(corner, instance)] = report["latency"]
        if clock_model == "balanced":
            shifts = {instance: report["latency"][1] for instance, report in reports[corner].items()}
        else:
            shifts = {instance: 0.0 for instance in reports[corner]}
        timing = Corner(reports[corner], connections, top_ports, drivers, shifts)
        period = timing.period
        counts = {"bits": 0, "constant": 0, "unregistered": 0}
        for net in nets:
            driver, output = drivers[net]
            bits = sorted(bit for bit in reports[corner][driver]["ports"] if port_of(bit) == output)
            for receiver, port in receivers[net]:
                for bit in bits:
                    input_bit = port + bit_suffix(bit)
                    if input_bit not in reports[corner][receiver]["ports"]:
                        raise CheckError(f"{receiver}: input {input_bit} not in the report")
                    capture = reports[corner][receiver]["ports"][input_bit][1]
                    launch = timing.arrival(driver, bit)
                    counts["bits"] += 1
                    if all(value is None for pair in launch.values() for value in pair):
                        counts["constant"] += 1
                        continue
                    if all(value is None for pair in capture.values() for value in pair):
                        counts["unregistered"] += 1
                        continue
                    shift = shifts[receiver]
                    name = net + bit_suffix(bit)
                    for edge in ("rise", "fall"):
                        (latest, earliest), (late, early) = launch[edge], capture[edge]
                        if latest is not None and late is not None:
                            setup = period - uncertainty - latest[0] - (period - late + shift)
                            results.append((corner, "setup", setup, name, latest[1] + [receiver]))
                        if earliest is not None and early is not None:
                            hold = earliest[0] + early + shift - uncertainty
                            results.append((corner, "hold", hold, name, earliest[1] + [receiver]))
        summary.update(counts)
        summary["from_top"] |= timing.from_top
    return summary, results


# WHOLE TOP
def check_top(work, top, sta, jobs):
    corners = flow_variables(top, ["CORNERS"])["CORNERS"]
    libraries = flow_variables(top, [f"{corner}_LIB_FILES" for corner in corners])
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        failures = [failure for failure in pool.map(
            lambda corner: run_sta("top_unit_paths", top, corner, libraries[f"{corner}_LIB_FILES"],
                                   work, sta), corners) if failure]
    if failures:
        raise CheckError("; ".join(failures))
    paths = []
    for corner in corners:
        path = work / f"top_unit_paths_{corner}.txt"
        if not path.exists():
            raise CheckError(f"{path} missing")
        lines = path.read_text().splitlines()
        if not lines or lines[-1] != "end":
            raise CheckError(f"{path} is cut short")
        for line in lines[:-1]:
            words = line.split()
            if re.fullmatch(r"registers u_\w+ [0-9]+", line) or re.fullmatch(r"path \S+ \S+ (max|min) none", line):
                continue
            if not re.fullmatch(rf"path \S+ \S+ (max|min) {NUMBER} \S+ \S+", line):
                raise CheckError(f"{path.name}: unparsed line: {line}")
            kind = "setup" if words[3] == "max" else "hold"
            paths.append((corner, kind, float(words[4]), words[1], words[2], words[5], words[6]))
    return corners, paths


def main_top(arguments):
    try:
        corners, paths = check_top(arguments.work / arguments.whole_top, arguments.whole_top,
                                   arguments.sta, arguments.jobs)
    except (CheckError, subprocess.CalledProcessError, OSError, KeyError, ValueError) as error:
        print(f"top paths FAIL {error}")
        return 1
    problems = []
    for corner in corners:
        for kind in ("setup", "hold"):
            chosen = sorted((p for p in paths if p[0] == corner and p[1] == kind), key=lambda p: p[2])
            if not chosen:
                problems.append(f"no {kind} path between units at {corner}")
                continue
            print(f"top paths {kind}_slack {corner} {chosen[0][2]:.1f}")
            for _, _, value, start_unit, end_unit, start, end in chosen[:arguments.paths]:
                print(f"  {value:8.1f}  {start_unit} > {end_unit}  {start}  {end}")
            if chosen[0][2] < 0:
                problems.append(f"{kind} slack {chosen[0][2]:.1f} ps at {corner}")
    for problem in problems:
        print(f"top paths FAIL {problem}")
    print(f"top paths {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="folder of the unit layouts (build/pnr)")
    parser.add_argument("--top", type=Path, default=ROOT / "rtl" / "nyk_fec.v")
    parser.add_argument("--sta", default=os.environ.get("STA", "sta"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--clock", choices=("balanced", "ports"), default="balanced",
                        help="clock at every unit's registers at once, or at every unit's clk port at once")
    parser.add_argument("--paths", type=int, default=10, help="worst paths listed per check")
    parser.add_argument("--reuse", action="store_true", help="read the port reports of an earlier run")
    parser.add_argument("--whole-top", metavar="TOP",
                        help="time the paths between units in the layout of the whole top instead")
    arguments = parser.parse_args()
    if arguments.whole_top:
        return main_top(arguments)

    try:
        summary, results = check(arguments.work, arguments.top, arguments.sta, arguments.jobs,
                                 not arguments.reuse, arguments.clock)
    except (CheckError, subprocess.CalledProcessError, OSError, KeyError, ValueError) as error:
        print(f"unit paths FAIL {error}")
        return 1

    problems = []
    print(f"unit paths clock {arguments.clock}")
    print(f"unit paths nets {summary['nets']} bits {summary['bits']}"
          f" constant {summary['constant']} unregistered {summary['unregistered']}")
    for (corner, instance), (low, median, high) in sorted(summary["latency"].items()):
        print(f"unit paths latency {corner} {instance} {low:.1f} {median:.1f} {high:.1f}")
    for corner in summary["corners"]:
        for kind in ("setup", "hold"):
            chosen = sorted((r for r in results if r[0] == corner and r[1] == kind), key=lambda r: r[2])
            if not chosen:
                problems.append(f"no {kind} path at {corner}")
                continue
            print(f"unit paths {kind}_slack {corner} {chosen[0][2]:.1f}")
            seen = set()
            for _, _, value, bit, route in chosen:
                key = (port_of(bit), tuple(route))
                if key in seen:
                    continue
                seen.add(key)
                print(f"  {value:8.1f}  {bit:24s} {' > '.join(route)}")
                if len(seen) == arguments.paths:
                    break
            if chosen[0][2] < 0:
                problems.append(f"{kind} slack {chosen[0][2]:.1f} ps at {corner}")
    for path in sorted(summary["from_top"]):
        print(f"unit paths from_top_port {path}")
    for problem in problems:
        print(f"unit paths FAIL {problem}")
    print(f"unit paths {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
