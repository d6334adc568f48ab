#!/usr/bin/env python3
"""Checks the reports of the routed block for a release."""

import argparse
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")

# the first flop of a synchronizer takes an asynchronous input under a false path
UNTIMED_ENDPOINT = re.compile(r"^(\S+\.)?u_\w*sync\w*\.meta_q\S*/D$")

# the two slack readings of the same layout must agree to this many picoseconds
SLACK_AGREEMENT_PS = 0.5

PORTS = r"\[get_ports (?:\{([^}]*)\}|(\S+?))\]"


class Report:
    def __init__(self):
        self.misses = []

    def row(self, name, value, target, passed):
        print(f"{name:34s} {value:>14s}   {target}")
        if not passed:
            self.misses.append(name)

    def stop(self, message):
        print(f"layout report: {message}")
        sys.exit(1)


def read_json(report, path):
    if not path.exists():
        report.stop(f"{path} is missing")
    return json.loads(path.read_text())


def metric(report, metrics, key, source):
    if key not in metrics:
        report.stop(f"{source} has no {key}")
    return metrics[key]


def number(report, path, word):
    if word == "none":
        return None
    try:
        return float(word)
    except ValueError:
        report.stop(f"{path}: {word} is not a number")


def read_final_checks(report, path):
    if not path.exists():
        report.stop(f"{path} is missing, so the final checks did not run to the end")
    values = {}
    unrouted = []
    groups = {}
    endpoints = {}
    matched = {}
    crossings = {}
    lines = path.read_text().splitlines()
    if not lines or lines[-1] != "complete":
        report.stop(f"{path} does not end with its closing line")
    for line in lines[:-1]:
        words = line.split()
        if len(words) == 3 and words[0] in ("setup_slack", "hold_slack", "setup_tns", "hold_tns"):
            values[(words[0], words[1])] = float(words[2])
        elif len(words) == 2 and words[0] == "unrouted_net":
            unrouted.append(words[1])
        elif len(words) == 5 and words[0] == "group_slack" and words[3] in ("setup", "hold"):
            groups[(words[1], words[2], words[3])] = number(report, path, words[4])
        elif len(words) == 3 and words[0] == "matched_endpoint":
            endpoints.setdefault(words[1], []).append(words[2])
        elif len(words) == 7 and words[0] == "matched_delay":
            matched[(words[1], words[2])] = [number(report, path, w) for w in words[3:]]
        elif len(words) == 9 and words[0] == "crossing" and all(w.isdigit() for w in words[4:7]):
            paths, bounded, hold = (int(w) for w in words[4:7])
            crossings[(words[1], words[2], words[3])] = (
                paths, bounded, hold, number(report, path, words[7]), words[8])
        elif len(words) == 2 and re.fullmatch(r"-?\d+", words[1]):
            values[words[0]] = int(words[1])
        else:
            report.stop(f"{path}: line not understood: {line}")
    return values, unrouted, groups, endpoints, matched, crossings


def count_drc(report, path):
    if not path.exists():
        report.stop(f"{path} is missing")
    text = path.read_text()
    count = len(re.findall(r"^violation type:", text, re.M))
    if text.strip() and count == 0:
        report.stop(f"{path} holds text but no violation entries that could be counted")
    return count


def read_check_setup(report, path):
    if not path.exists():
        report.stop(f"{path} is missing")
    untimed = []
    expected = None
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith(("wrote ", "generated-by")):
            continue
        match = re.match(r"^Warning: There (?:is|are) (\d+) unconstrained endpoints?\.$", line)
        if match:
            expected = int(match.group(1))
        elif expected is not None and line.startswith("  "):
            untimed.append(line.strip())
        else:
            report.stop(f"{path}: unexpected line: {line}")
    if expected is not None and expected != len(untimed):
        report.stop(f"{path}: {expected} unconstrained endpoints announced, {len(untimed)} listed")
    return untimed


def expand_ports(report, netlist, design):
    if not netlist.exists():
        report.stop(f"{netlist} is missing")
    text = netlist.read_text()
    header = re.search(r"^module\s+" + design + r"\b.*?;(.*?)^\s*(wire|[A-Za-z_]\w*\s+\S+\s*\()",
                       text, re.S | re.M)
    if not header:
        report.stop(f"{netlist}: no port declarations of {design} found")
    ports = {"input": [], "output": []}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);", header.group(1), re.M):
        for name in (n.strip() for n in names.split(",")):
            if msb:
                low, high = sorted((int(msb), int(lsb)))
                ports[direction] += [f"{name}[{i}]" for i in range(low, high + 1)]
            else:
                ports[direction].append(name)
    if not ports["input"] or not ports["output"]:
        report.stop(f"{netlist}: port list of {design} incomplete")
    return ports


def read_port_delays(report, sdc):
    if not sdc.exists():
        report.stop(f"{sdc} is missing")
    delays = {"input": {}, "output": {}}
    clocks = {}
    for line in sdc.read_text().splitlines():
        match = re.match(r"^create_clock\b.*-name\s+(\S+).*" + PORTS, line)
        if match:
            for port in (match.group(2) or match.group(3)).split():
                clocks[port] = match.group(1)
        match = re.match(r"^set_(input|output)_delay\b(.*)" + PORTS + r"\s*$", line)
        if not match:
            continue
        direction, options, braced, bare = match.groups()
        names = braced or bare
        kinds = {k for k in ("min", "max") if f"-{k}" in options.split()} or {"min", "max"}
        for name in names.split():
            delays[direction].setdefault(name, set()).update(kinds)
    return delays, clocks


def port_has(delays, port, kind):
    bus = port.split("[")[0]
    return kind in delays.get(port, set()) or kind in delays.get(bus, set())


def bus_bits(ports, bus):
    return [p for p in ports if p == bus or re.fullmatch(re.escape(bus) + r"\[\d+\]", p)]


def spread(values):
    values = list(values)
    return max(values) - min(values)


def crossing_section(report, opts, clocks, crossings):
    asked = set()
    for pair in opts.crossing:
        source, _, target = pair.partition(":")
        if source not in clocks or target not in clocks or source == target:
            report.stop(f"crossing {pair} does not name two clocks of the final constraints")
        asked.add((source, target))
    for source in sorted(clocks):
        for target in sorted(clocks):
            if source == target:
                continue
            for corner in CORNERS:
                if (source, target, corner) not in crossings:
                    report.stop(f"final checks give no crossing from {source} to {target} at {corner}")
                paths, bounded, hold, slack, endpoint = crossings[(source, target, corner)]
                label = f"crossing {source} to {target} {corner}"
                if (source, target) not in asked:
                    report.row(f"{label} endpoints", f"{paths}", "= 0, no crossing expected",
                               paths == 0)
                    continue
                report.row(f"{label} endpoints", f"{paths}", "> 0", paths > 0)
                report.row(f"{label} unbounded", f"{paths - bounded}", "= 0", paths == bounded)
                if slack is None:
                    report.row(f"{label} worst slack", "no paths", "timed paths", False)
                else:
                    report.row(f"{label} worst slack", f"{slack:.1f} ps", ">= 0", slack >= 0)
                    print(f"  at {endpoint}, {hold} endpoints with a hold check")
    unknown = sorted({p for p in crossings if p[0] not in clocks or p[1] not in clocks})
    if unknown:
        report.stop(f"final checks give crossings of unknown clocks: {unknown[0]}")


def matched_section(report, opts, ports, endpoints, matched):
    bits = bus_bits(ports["input"], opts.matched)
    if not bits:
        report.stop(f"no input {opts.matched} to match")
    unexpected = sorted(set(endpoints) - set(bits)) + sorted({k[0] for k in matched} - set(bits))
    if unexpected:
        report.stop(f"matched delays given for other ports: {', '.join(unexpected)}")
    for bit in bits:
        index = bit[len(opts.matched):].strip("[]") or "0"
        pattern = re.escape(opts.matched_endpoint.format(bit=index)) + r"\S*/D"
        found = endpoints.get(bit)
        if not found:
            report.stop(f"final checks give no endpoint of {bit}")
        passed = len(found) == 1 and re.fullmatch(pattern, found[0]) is not None
        report.row(f"{bit} samples at", found[0] if len(found) == 1 else f"{len(found)} pins",
                   opts.matched_endpoint.format(bit=index) + "/D only", passed)
        for extra in found[1:]:
            print(f"  also reaches: {extra}")
    for corner in CORNERS:
        rows = {}
        for bit in bits:
            if (bit, corner) not in matched:
                report.stop(f"final checks give no matched delay of {bit} at {corner}")
            rise, fall, clock_rise, clock_fall = matched[(bit, corner)]
            if None in (rise, fall, clock_rise, clock_fall):
                report.row(f"{bit} pin to sampling D {corner}", "no path or clock",
                           "a timed path to a clocked register", False)
                continue
            rows[bit] = (rise, fall, clock_rise, clock_fall)
            report.row(f"{bit} pin to sampling D {corner}", f"rise {rise:.1f} / fall {fall:.1f} ps",
                       f"(clock at the register {clock_rise:.1f} / {clock_fall:.1f} ps)", True)
        if len(rows) != len(bits):
            continue
        spreads = [spread(v[i] for v in rows.values()) for i in range(4)]
        print(f"  pin to D spread {corner}: rise {spreads[0]:.1f} / fall {spreads[1]:.1f} ps, "
              f"clock skew at the registers {max(spreads[2:]):.1f} ps")
        offsets = [spread(v[i] - v[i + 2] for v in rows.values()) for i in (0, 1)]
        report.row(f"{opts.matched} D minus clock spread {corner}",
                   f"rise {offsets[0]:.1f} / fall {offsets[1]:.1f} ps",
                   f"< {opts.matched_spread:g} ps", max(offsets) < opts.matched_spread)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", help="the flow's work folder")
    parser.add_argument("--design", required=True)
    parser.add_argument("--matched", help="input bus whose bits must reach their registers with "
                        "matched delays")
    parser.add_argument("--matched-endpoint", help="register that samples bit {bit}")
    parser.add_argument("--matched-spread", type=float, help="ps")
    parser.add_argument("--crossing", action="append", default=[], metavar="FROM:TO",
                        help="clocks whose crossing paths must all be bounded")
    opts = parser.parse_args()
    if opts.matched and (opts.matched_endpoint is None or opts.matched_spread is None):
        parser.error("--matched needs --matched-endpoint and --matched-spread")

    work = pathlib.Path(opts.work)
    tail = pathlib.Path(PLATFORM) / opts.design / "base"
    results, logs, reports = work / "results" / tail, work / "logs" / tail, work / "reports" / tail
    report = Report()

    final = read_json(report, logs / "6_report.json")
    route = read_json(report, logs / "5_2_route.json")
    values, unrouted, groups, endpoints, matched, crossings = read_final_checks(
        report, reports / "final_checks.txt")
    ports = expand_ports(report, results / "6_final.v", opts.design)
    delays, clocks = read_port_delays(report, results / "6_final.sdc")
    if not clocks:
        report.stop("the final constraints define no clock")

    def value(key):
        if key not in values:
            report.stop(f"final checks lack {key}")
        return values[key]

    # cells and routing
    area = metric(report, final, "finish__design__instance__area__stdcell", "6_report.json")
    cells = metric(report, final, "finish__design__instance__count__stdcell", "6_report.json")
    report.row("standard cells", f"{cells}", "", True)
    report.row("standard-cell area", f"{area:.1f} um2", "", True)
    report.row("signal nets", f"{value('signal_nets')}", "", True)
    report.row("nets without wires", f"{value('unrouted_nets')}", "= 0", value("unrouted_nets") == 0)
    for name in unrouted:
        print(f"  unrouted: {name}")
    report.row("opens and dead ends in the metal", f"{value('wiring_faults')}", "= 0",
               value("wiring_faults") == 0)
    router_drc = metric(report, route, "detailedroute__route__drc_errors", "5_2_route.json")
    report.row("router DRC violations", f"{router_drc}", "= 0", router_drc == 0)
    route_report = count_drc(report, reports / "5_route_drc.rpt")
    report.row("router DRC report entries", f"{route_report}", "= 0", route_report == 0)
    final_drc = count_drc(report, reports / "final_drc.rpt")
    report.row("DRC of the final layout", f"{final_drc}", "= 0", final_drc == 0)
    route_antenna = metric(report, route, "detailedroute__antenna__violating__nets", "5_2_route.json")
    report.row("antenna nets after routing", f"{route_antenna}", "= 0", route_antenna == 0)
    report.row("antenna violations, final layout", f"{value('antenna_violations')}", "= 0",
               value("antenna_violations") == 0)

    # slack at each corner
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = value((f"{check}_slack", corner))
            tns = value((f"{check}_tns", corner))
            report.row(f"{check} worst slack {corner}", f"{slack:.1f} ps", ">= 0", slack >= 0)
            report.row(f"{check} total negative slack {corner}", f"{tns:.1f} ps", "= 0", tns == 0)
    for check, key in (("setup", "finish__timing__setup__ws"), ("hold", "finish__timing__hold__ws")):
        flow = metric(report, final, key, "6_report.json")
        worst = min(value((f"{check}_slack", corner)) for corner in CORNERS)
        report.row(f"{check} slack of the flow's report", f"{flow:.1f} ps",
                   f"equals the worst corner ({worst:.1f} ps)",
                   abs(flow - worst) <= SLACK_AGREEMENT_PS)

    # worst slack of each clock, and of each exception group that has paths
    names = sorted({g for g, _, _ in groups} | set(clocks.values()))
    for corner in CORNERS:
        for name in names:
            for check in ("setup", "hold"):
                if (name, corner, check) not in groups:
                    report.stop(f"final checks give no {check} slack of {name} at {corner}")
                slack = groups[(name, corner, check)]
                label = f"{check} worst slack {corner} {name}"
                if slack is not None:
                    report.row(label, f"{slack:.1f} ps", ">= 0", slack >= 0)
                elif name in clocks.values():
                    report.row(label, "no paths", "timed paths", False)

    for key in ("finish__timing__drv__max_slew", "finish__timing__drv__max_cap",
                "finish__timing__drv__max_fanout"):
        count = metric(report, final, key, "6_report.json")
        report.row(key.split("__")[-1].replace("_", " ") + " violations", f"{count}", "= 0", count == 0)
    errors = metric(report, final, "finish__flow__errors__count", "6_report.json")
    report.row("flow errors", f"{errors}", "= 0", errors == 0)

    # constraints on every port
    untimed = read_check_setup(report, reports / "final_check_setup.rpt")
    unexpected = [e for e in untimed if not UNTIMED_ENDPOINT.match(e)]
    report.row("unconstrained endpoints", f"{len(untimed)}", "synchronizer inputs only",
               not unexpected)
    for endpoint in untimed:
        print(f"  {'unexpected' if endpoint in unexpected else 'synchronizer'}: {endpoint}")
    missing = []
    for direction in ("input", "output"):
        for port in ports[direction]:
            if port in clocks:
                continue
            for kind in ("min", "max"):
                if not port_has(delays[direction], port, kind):
                    missing.append(f"{port} {kind}")
    timed_ports = len(ports["input"]) + len(ports["output"]) - len(clocks)
    report.row("port bits with min and max delay", f"{timed_ports - len({m.split()[0] for m in missing})}",
               f"all {timed_ports}", not missing)
    for item in missing[:20]:
        print(f"  no {item.split()[1]} delay: {item.split()[0]}")

    crossing_section(report, opts, set(clocks.values()), crossings)

    if opts.matched:
        matched_section(report, opts, ports, endpoints, matched)
    elif endpoints or matched:
        report.stop("final checks give matched delays that were not asked for")

    if report.misses:
        print("missed: " + ", ".join(report.misses))
        sys.exit(1)


if __name__ == "__main__":
    main()
