#!/usr/bin/env python3
"""Table of the layout runs of make pnr, in reStructuredText, from the flow's final reports."""

import json
import os
import re
import sys

CORNERS = ("WC", "BC")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
SDC_DELAY = re.compile(r"^set_(input|output)_delay\s+(\S+)\s+(.*)$")
SDC_PORTS = re.compile(r"\[get_ports\s+(\{[^\]]*\}|\S+)\]")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;")


class Unfinished(Exception):
    pass


class Unreadable(Unfinished):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Unfinished("no " + os.path.basename(path))
    with open(path) as handle:
        return handle.read()


def run_time(log_dir):
    seconds = 0.0
    for name in sorted(os.listdir(log_dir)):
        if not name.endswith(".log"):
            continue
        with open(os.path.join(log_dir, name)) as handle:
            for line in handle:
                match = ELAPSED.match(line)
                if match:
                    hours = int(match.group(1) or 0)
                    seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
    return seconds


def last_step(log_dir):
    steps = sorted(name[:-4] for name in os.listdir(log_dir) if name.endswith(".log"))
    if not steps:
        return "before the first step"
    if steps[-1].endswith(".tmp"):
        return "in step " + steps[-1][:-4]
    return "after step " + steps[-1]


def figures(report_text):
    values = {}
    for line in report_text.splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "slack":
            values[(words[1], words[2])] = float(words[3])
        elif len(words) == 3 and words[0] == "violating_endpoints":
            values["violating " + words[1]] = int(words[2])
        elif len(words) == 2:
            values[words[0]] = float(words[1])
    needed = [(check, corner) for check in ("setup", "hold") for corner in CORNERS]
    needed += ["nets", "unrouted", "violating setup", "violating hold"]
    missing = [str(key) for key in needed if key not in values]
    if missing:
        raise Unfinished("gdf_pnr.rpt lacks " + ", ".join(missing))
    return values


def flow_metrics(report_json, values):
    """Cells and utilization of the flow's final report, whose worst slacks must match ours."""
    try:
        metrics = json.loads(read(report_json))
        flow = {"cells": metrics["finish__design__instance__count__stdcell"],
                "utilization": 100.0 * metrics["finish__design__instance__utilization"],
                "setup": metrics["finish__timing__setup__ws"],
                "hold": metrics["finish__timing__hold__ws"]}
    except (ValueError, KeyError) as error:
        raise Unreadable("6_report.json unreadable (%s)" % error)
    for check in ("setup", "hold"):
        ours = min(values[(check, corner)] for corner in CORNERS)
        if abs(ours - flow[check]) > 0.1:
            raise Unreadable("worst %s slack %.1f ps against %.1f ps in 6_report.json"
                             % (check, ours, flow[check]))
    return flow["cells"], flow["utilization"]


def drc_count(route_log):
    counts = VIOLATIONS.findall(read(route_log))
    if not counts:
        raise Unfinished("no violation count in 5_2_route.log")
    return int(counts[-1])


def netlist_ports(netlist, top):
    """Bits of every port of the top module of the final netlist, by direction."""
    ports = {"input": set(), "output": set()}
    inside = False
    for line in read(netlist).splitlines():
        if line.startswith("module "):
            inside = line.split()[1].split("(")[0] == top
            continue
        if inside and line.startswith("endmodule"):
            break
        match = PORT.match(line) if inside else None
        if match:
            if match.group(1) == "inout":
                raise Unreadable("inout port " + match.group(4))
            name = match.group(4).lstrip("\\")
            if match.group(2) is None:
                ports[match.group(1)].add(name)
            else:
                high, low = int(match.group(2)), int(match.group(3))
                for bit in range(min(high, low), max(high, low) + 1):
                    ports[match.group(1)].add("%s[%d]" % (name, bit))
    return ports


def port_delays(sdc_text, ports):
    """Ports without both a minimum and a maximum delay, clock ports apart."""
    clocks = set()
    found = {(direction, kind): set() for direction in ports for kind in ("min", "max")}
    for line in sdc_text.splitlines():
        if line.startswith("create_clock"):
            for group in SDC_PORTS.findall(line):
                clocks.update(group.strip("{}").split())
        match = SDC_DELAY.match(line)
        if not match:
            continue
        options = match.group(3).split()
        kinds = [kind for kind in ("min", "max") if "-" + kind in options]
        if not kinds:
            kinds = ["min", "max"]
        for group in SDC_PORTS.findall(match.group(3)):
            for name in group.strip("{}").split():
                for kind in kinds:
                    found[(match.group(1), kind)].add(name.replace("\\", ""))
    checked = 0
    missing = []
    for direction, names in ports.items():
        for name in sorted(names - clocks):
            checked += 1
            if name not in found[(direction, "min")] or name not in found[(direction, "max")]:
                missing.append(name)
    if not clocks or not checked:
        raise Unreadable("no clock or no port in 6_final.sdc and 6_final.v")
    return checked, missing


def unit_row(work, unit):
    variant = "pnr_%s_c1" % unit
    log_dir = os.path.join(work, "logs", "asap7", "gdf", variant)
    report_dir = os.path.join(work, "reports", "asap7", "gdf", variant)
    result_dir = os.path.join(work, "results", "asap7", "gdf", variant)
    if not os.path.isdir(log_dir):
        return ["``gdf_%s``" % unit, "not started"] + [""] * 10
    try:
        read(os.path.join(log_dir, "6_report.log"))
        values = figures(read(os.path.join(report_dir, "gdf_pnr.rpt")))
        cells, utilization = flow_metrics(os.path.join(log_dir, "6_report.json"), values)
        drc = drc_count(os.path.join(log_dir, "5_2_route.log"))
        ports = netlist_ports(os.path.join(result_dir, "6_final.v"), "gdf_" + unit)
        port_count, missing = port_delays(read(os.path.join(result_dir, "6_final.sdc")), ports)
    except Unreadable as reason:
        return ["``gdf_%s``" % unit, "reports not read (%s)" % reason] + [""] * 10
    except Unfinished as reason:
        state = "not finished (%s, %s)" % (last_step(log_dir), reason)
        return ["``gdf_%s``" % unit, state] + [""] * 10
    slacks = [values[(check, corner)] for check in ("setup", "hold") for corner in CORNERS]
    met = (values["unrouted"] == 0 and drc == 0 and min(slacks) >= 0.0 and not missing)
    if missing:
        port_text = "%d of %d lack a delay (%s)" % (len(missing), port_count, " ".join(missing[:4]))
    else:
        port_text = "%d of %d" % (port_count, port_count)
    return ["``gdf_%s``" % unit,
            "meets" if met else "fails",
            "{:,} of {:,}".format(int(values["nets"] - values["unrouted"]), int(values["nets"])),
            "%d" % drc] + ["%+.1f" % slack for slack in slacks] + [
            "{:,}".format(int(cells)),
            "%.1f%%" % utilization,
            "%.0f min" % (run_time(log_dir) / 60.0), port_text]


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_table.py work_dir unit...")
        return 2
    header = ["Unit", "State", "Routed nets", "DRC", "Setup WC (ps)", "Setup BC (ps)",
              "Hold WC (ps)", "Hold BC (ps)", "Cells", "Utilization", "Run time",
              "Port bits with both delays"]
    rows = [unit_row(sys.argv[1], unit) for unit in sys.argv[2:]]
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for row in [header] + rows:
        for index, cell in enumerate(row):
            print(("   * - " if index == 0 else "     - ") + cell if cell else
                  ("   * -" if index == 0 else "     -"))
    return 0 if all(row[1] == "meets" for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
