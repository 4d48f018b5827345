#!/usr/bin/env python3

import fnmatch
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read(path, misses):
    if not os.path.isfile(path):
        misses.append(f"missing report {path}")
        return None
    with open(path) as handle:
        return handle.read()


def sdc_port_delays(text):
    """Ports named by set_input_delay and set_output_delay, split by -min and -max,
    and the statements whose ports could not be read."""
    delays = {"min": [], "max": []}
    unparsed = []
    statements = text.replace("\\\n", " ").splitlines()
    for line in statements:
        if not re.match(r"\s*set_(input|output)_delay\b", line):
            continue
        line = re.sub(r"-reference_pin\s+\[get_pins\s+\{[^}]*\}\]", "", line)
        lists = re.findall(r"get_ports\s+(?:\{([^}]*)\}|([^\s\[\]{}$]+)\])", line)
        others = re.search(r"\$|all_inputs|all_outputs|get_pins|get_nets", line)
        if not lists or others or len(lists) != line.count("get_ports"):
            unparsed.append(line.strip())
            continue
        names = [name for braced, bare in lists for name in (braced or bare).split()]
        sides = [side for side in ("min", "max") if f"-{side}" in line.split()]
        for side in sides or ["min", "max"]:
            delays[side].extend(names)
    return delays, unparsed


def covered(port, patterns):
    return port in patterns or any(fnmatch.fnmatchcase(port, p) for p in patterns if "*" in p)


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: check_layout.py FLOW_DIR DESIGN RUNTIME_FILE")
    flow, design, runtime_file = sys.argv[1:]
    reports = os.path.join(flow, "reports", "asap7", design, "base")
    results = os.path.join(flow, "results", "asap7", design, "base")
    misses = []
    figures = {}

    # SIGN-OFF REPORT OF THE FINISHED LAYOUT
    signoff = read(os.path.join(reports, "6_signoff.rpt"), misses) or ""
    ports = {}
    for line in signoff.splitlines():
        words = line.split()
        if words[:1] == ["slack"] and len(words) == 4:
            figures[(words[1], words[2])] = float(words[3])
        elif words[:1] == ["port"] and len(words) == 3:
            ports[words[1]] = words[2]
        elif words[:1] in (["nets"], ["unrouted"]) and len(words) == 2:
            figures[words[0]] = int(words[1])
        elif words[:1] == ["design_area"]:
            area = re.search(r"area\s+([\d.]+)\s+\S+\s+([\d.]+)%", line)
            if area:
                figures["area"] = float(area.group(1))
                figures["utilization"] = float(area.group(2))
    for corner in CORNERS:
        for check in CHECKS:
            slack = figures.get((corner, check))
            if slack is None:
                misses.append(f"no {check} slack at {corner}")
            elif slack < 0:
                misses.append(f"{check} slack {slack:.2f} ps at {corner}")
    for key in ("nets", "unrouted", "area"):
        if key not in figures:
            misses.append(f"no {key} figure")
    if figures.get("nets") == 0:
        misses.append("no signal net")
    if figures.get("unrouted", 0) > 0:
        misses.append(f"{figures['unrouted']} unrouted nets")

    # ROUTER DRC
    drc = read(os.path.join(reports, "5_route_drc.rpt"), misses)
    if drc is not None:
        figures["drc"] = len(re.findall(r"^\s*violation type", drc, re.MULTILINE))
        if figures["drc"] or drc.strip() and not figures["drc"]:
            misses.append(f"router DRC report not clean ({figures['drc']} violations)")

    # PORT DELAYS
    sdc = read(os.path.join(results, "6_1_fill.sdc"), misses)
    if not ports:
        misses.append("no port list")
    if sdc is not None:
        delays, unparsed = sdc_port_delays(sdc)
        for statement in unparsed:
            misses.append(f"port delay not understood: {statement[:120]}")
        clocks = set(re.findall(r"create_clock\b.*get_ports\s+\{?([^}\]\s]+)", sdc))
        if not clocks:
            misses.append("no clock port")
        for port in sorted(ports):
            if port in clocks or ports[port] == "inout":
                continue
            for side in ("min", "max"):
                if not covered(port, delays[side]):
                    misses.append(f"no {side} delay on port {port}")

    runtime = read(runtime_file, misses)
    figures["runtime"] = int(runtime.split()[1]) if runtime and runtime.split()[:1] == ["runtime"] else None

    def show(key):
        value = figures.get(key)
        return "none" if value is None else f"{value:.1f}"

    summary = (
        f"{design}: area {figures.get('area', 'none')} um^2, utilization {figures.get('utilization', 'none')}%, "
        f"WC setup {show(('WC', 'setup'))} hold {show(('WC', 'hold'))}, "
        f"BC setup {show(('BC', 'setup'))} hold {show(('BC', 'hold'))} ps, "
        f"DRC {figures.get('drc', 'none')}, unrouted {figures.get('unrouted', 'none')} of {figures.get('nets', 'none')} nets, "
        f"{len(ports)} ports, runtime {figures['runtime']} s"
    )
    print(summary)
    for miss in misses[:20]:
        print(f"  miss: {miss}")
    if len(misses) > 20:
        print(f"  ... {len(misses) - 20} more misses")
    print(("FAIL " if misses else "PASS ") + design)
    sys.exit(1 if misses else 0)


if __name__ == "__main__":
    main()
