#!/usr/bin/env python3
import argparse
import glob
import json
import os
import re
import sys

CLOCK_PERIOD_PS = 1740.0
CORNERS = ("WC", "BC")
CONSTRAINTS = os.path.join(os.path.dirname(os.path.abspath(__file__)), "constraint.sdc")
FINISH = "finish__design__instance__"
# OpenSTA's path group of the recovery and removal checks
ASYNC_GROUP = "asynchronous"


class ReportError(Exception):
    pass


def read_list(path):
    entries = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) < 10:
                raise ReportError(f"{path}: short entry '{line.strip()}'")
            boxes = [] if fields[2] == "-" else fields[2].split(",")
            units = [] if fields[3] == "-" else fields[3].split(",")
            entries[fields[0]] = {"module": fields[1], "boxes": boxes, "units": units,
                                  "params": fields[4], "note": " ".join(fields[10:])}
    for name, entry in entries.items():
        for unit in entry["units"]:
            if unit not in entries:
                raise ReportError(f"{path}: macro unit {unit} of {name} has no entry")
    return entries


def reset_levels(entries):
    """Depth of every entry in the layout hierarchy: 0 for an entry that no other entry names,
    and one more than the deepest entry that cuts its module out or places it as a macro unit."""
    levels = {}

    def level(name, below):
        if name in below:
            raise ReportError(f"hierarchy loop at {name}")
        if name not in levels:
            parents = [parent for parent, entry in entries.items()
                       if entries[name]["module"] in entry["boxes"] or name in entry["units"]]
            levels[name] = max((level(parent, below | {name}) + 1 for parent in parents),
                               default=0)
        return levels[name]

    for name in entries:
        level(name, set())
    return levels


def reset_budget(path):
    """Clock period, maximum input delay and reset step of the constraint file."""
    values = dict(re.findall(r"^set (clk_period|input_delay_max|reset_step) (-?[0-9.]+)$",
                             read_text(path), re.M))
    for name in ("clk_period", "input_delay_max", "reset_step"):
        if name not in values:
            raise ReportError(f"{path}: no {name}")
    return {name: float(value) for name, value in values.items()}


def abstract_faults(unit, entries, out, build):
    """The abstract files that a block's run must leave for its parents."""
    stem = os.path.join(out, unit, "results", f"asap7/{unit}_{build}/base", entries[unit]["module"])
    files = [stem + ".lef", stem + "_WC.lib", stem + "_BC.lib"]
    return [os.path.basename(path) for path in files if not os.path.isfile(path)]


def read_text(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path, errors="replace") as handle:
        return handle.read()


def metrics(path, keys):
    try:
        values = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    for key in keys:
        if not isinstance(values.get(key), (int, float)):
            raise ReportError(f"{path}: no {key}")
    return values


def worst_paths(path):
    """Worst hold and setup path of the flow's final report, and of its asynchronous group."""
    found = {}
    for check, section in re.findall(r"^finish report_checks -path_delay (min|max)\n-+\n(.*?)\n=====",
                                     read_text(path), re.M | re.S):
        # one path per path group and corner, so keep the one with the least slack
        for text in re.split(r"^(?=Startpoint: )", section, flags=re.M)[1:]:
            start = re.search(r"^Startpoint: (\S+)", text, re.M)
            end = re.search(r"^Endpoint: (\S+)", text, re.M)
            corner = re.search(r"^Corner: (\S+)", text, re.M)
            group = re.search(r"^Path Group: (\S+)", text, re.M)
            slack = re.search(r"^\s+(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", text, re.M)
            if not (start and end and corner and group and slack):
                raise ReportError(f"{path}: unparsed {check} path")
            figures = (corner.group(1), float(slack.group(1)), start.group(1), end.group(1))
            keys = [check] + ([f"{check} {ASYNC_GROUP}"] if group.group(1) == ASYNC_GROUP else [])
            for key in keys:
                if key not in found or figures[1] < found[key][1]:
                    found[key] = figures
    if not {"min", "max"} <= set(found):
        raise ReportError(f"{path}: no worst setup and hold path")
    return found


def reset_checks(path, corners):
    """Recovery and removal at every corner, and the worst release of rst_ni, from the
    report that the final step writes after the flow's own."""
    pins = None
    checks = {}
    release = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if not fields or not fields[0].startswith("umt_"):
            continue
        if fields[0] == "umt_async_pins" and len(fields) == 2 and fields[1].isdigit():
            pins = int(fields[1])
            continue
        if fields[0] not in ("umt_reset", "umt_reset_release") or len(fields) not in (4, 6):
            raise ReportError(f"{path}: unparsed line '{line}'")
        target = checks if fields[0] == "umt_reset" else release
        if (fields[1], fields[2]) in target:
            raise ReportError(f"{path}: second line '{line}'")
        if len(fields) == 4 and fields[3] == "none":
            target[(fields[1], fields[2])] = None
        elif len(fields) == 4 and fields[3] == "no_port" and target is release:
            target[(fields[1], fields[2])] = "no_port"
        elif len(fields) == 6 and re.match(r"^-?[0-9.]+$", fields[3]):
            target[(fields[1], fields[2])] = (float(fields[3]), fields[4], fields[5])
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    if pins is None:
        raise ReportError(f"{path}: no count of asynchronous pins")
    for corner in corners:
        for check in ("recovery", "removal"):
            if (corner, check) not in checks:
                raise ReportError(f"{path}: no {check} line at {corner}")
            if pins and checks[(corner, check)] is None:
                raise ReportError(f"{path}: {pins} asynchronous pins and no {check} path at {corner}")
        for delay in ("max", "min"):
            if (corner, delay) not in release:
                raise ReportError(f"{path}: no {delay} release line of rst_ni at {corner}")
    return pins, checks, release


def max_port_delays(sdc, text):
    """Maximum input delays of rst_ni and maximum output delays of the reset pins of cut-out
    units in the final constraints. Every port with a delay, a driving cell, an input
    transition or a load must have separate minimum and maximum delays of its direction at
    both edges."""
    reset = []
    cut = {}
    bounds = {"input": {}, "output": {}}
    shared = {"input": set(), "output": set()}
    for line in text.splitlines():
        if line.startswith(("set_driving_cell ", "set_input_transition ", "set_load ")):
            match = re.match(r"^set_(driving_cell|input_transition|load) .*"
                             r"\[get_ports \{([^{}]+)\}\]$", line)
            if not match:
                raise ReportError(f"{sdc}: unparsed line '{line}'")
            kind = "output" if match.group(1) == "load" else "input"
            for port in match.group(2).split():
                bounds[kind].setdefault(port, set())
            continue
        if not line.startswith(("set_input_delay ", "set_output_delay ")):
            continue
        match = re.match(r"^set_(input|output)_delay (-?[0-9.]+) (.*)\[get_ports \{([^{}]+)\}\]$",
                         line)
        if not match:
            raise ReportError(f"{sdc}: unparsed line '{line}'")
        kind, value, options, ports = match.groups()
        options = options.split()

        # write_sdc leaves out -min and -max when both delays are equal, and -rise and -fall
        # likewise, so such a line sets both
        edges = [edge for edge in ("rise", "fall") if f"-{edge}" in options] or ["rise", "fall"]
        limits = [limit for option, limit in (("-min", "minimum"), ("-max", "maximum"))
                  if option in options]
        minimum = "minimum" in limits
        covered = {(limit, edge) for limit in limits or ["minimum", "maximum"] for edge in edges}
        for port in ports.split():
            if not limits:
                shared[kind].add(port)
            bounds[kind].setdefault(port, set()).update(covered)
            if kind == "output" and port.endswith("__rst_ni"):
                delays = cut.setdefault(port, [])
                if not minimum:
                    delays.append(float(value))
            elif kind == "input" and port == "rst_ni" and not minimum:
                reset.append(float(value))

    # one message for every gap, with the edge named where only one edge lacks the delay
    gaps = {}
    for kind in ("input", "output"):
        for limit in ("minimum", "maximum"):
            for name in (limit, f"rise {limit}", f"fall {limit}"):
                gaps[f"no {name} {kind} delay"] = []
            for port, have in sorted(bounds[kind].items()):
                edges = [edge for edge in ("rise", "fall") if (limit, edge) not in have]
                if edges:
                    name = limit if len(edges) == 2 else f"{edges[0]} {limit}"
                    gaps[f"no {name} {kind} delay"].append(port)
        gaps[f"no separate minimum and maximum {kind} delay"] = sorted(shared[kind])
    faults = [f"{gap} of {', '.join(ports[:5])}"
              + (f" and {len(ports) - 5} more" if len(ports) > 5 else "")
              for gap, ports in gaps.items() if ports]
    if faults:
        raise ReportError(f"{sdc}: {'; '.join(faults)}")
    return reset, cut


def time_and_memory(log_dir):
    seconds = 0.0
    peak_kb = 0
    logs = sorted(glob.glob(os.path.join(log_dir, "[0-9]_*.log")))
    if not logs:
        raise ReportError(f"{log_dir}: no step logs")
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    for log in logs:
        match = None
        for match in pattern.finditer(read_text(log)):
            pass
        if match is None:
            raise ReportError(f"{log}: no elapsed time, the step did not finish")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def summarize(unit, out, build):
    folder = f"asap7/{unit}_{build}/base"
    log_dir = os.path.join(out, unit, "logs", folder)
    report_dir = os.path.join(out, unit, "reports", folder)
    sdc = os.path.join(out, unit, "results", folder, "6_final.sdc")

    # the detailed route step stops the flow on an unrouted net, so a final report means
    # every net is routed
    route = metrics(os.path.join(log_dir, "5_2_route.json"),
                    ["detailedroute__route__net", "detailedroute__route__drc_errors"])
    finish = metrics(os.path.join(log_dir, "6_report.json"),
                     [FINISH + "count__stdcell", FINISH + "count__macros", FINISH + "area",
                      FINISH + "count__class:tap_cell", FINISH + "area__class:tap_cell",
                      "finish__design__core__area", "finish__timing__setup__ws",
                      "finish__timing__setup__tns", "finish__timing__hold__ws"])
    sdc_text = read_text(sdc)
    period = re.findall(r"^create_clock -name clk_i -period ([0-9.]+) ", sdc_text, re.M)
    if len(period) != 1:
        raise ReportError(f"{sdc}: no single period of clk_i")

    # the ports refer to clk_port, whose latency the run sets from its own clock tree
    latency = re.findall(r"^set_clock_latency -source (-?[0-9.]+) \[get_clocks \{clk_port\}\]",
                         sdc_text, re.M)
    if len(latency) != 1:
        raise ReportError(f"{sdc}: no single source latency of clk_port")

    # tap and end cells are left out of the cells and the area
    physical = ("tap_cell", "endcap_cell")
    area = finish[FINISH + "area"] - sum(finish.get(f"{FINISH}area__class:{kind}", 0)
                                          for kind in physical)
    figures = {
        "cells": finish[FINISH + "count__stdcell"]
                 - sum(finish.get(f"{FINISH}count__class:{kind}", 0) for kind in physical),
        "macros": finish[FINISH + "count__macros"],
        "area_um2": area,
        "utilization_pct": 100.0 * area / finish["finish__design__core__area"],
        "routed_nets": route["detailedroute__route__net"],
        "drc": route["detailedroute__route__drc_errors"],
        "setup_ws": finish["finish__timing__setup__ws"],
        "setup_tns": finish["finish__timing__setup__tns"],
        "hold_ws": finish["finish__timing__hold__ws"],
        "clock_period": float(period[0]),
        "port_latency": float(latency[0]),
        "paths": worst_paths(os.path.join(report_dir, "6_finish.rpt")),
    }
    for check, key in (("max", "setup_ws"), ("min", "hold_ws")):
        if abs(figures["paths"][check][1] - figures[key]) > 0.05:
            raise ReportError(f"{report_dir}: worst {check} path disagrees with {key}")

    # The final report's asynchronous group holds the worst recovery and removal path of
    # both corners, so the setup and hold figures include them.
    figures["reset_pins"], figures["reset"], figures["release"] = reset_checks(
        os.path.join(report_dir, "6_reset.rpt"), CORNERS)
    for check, name in (("max", "recovery"), ("min", "removal")):
        listed = [figures["reset"][(corner, name)] for corner in CORNERS
                  if figures["reset"][(corner, name)] is not None]
        group = figures["paths"].get(f"{check} {ASYNC_GROUP}")
        if (group is None) != (not listed) or (
                group is not None and abs(group[1] - min(entry[0] for entry in listed)) > 0.05):
            raise ReportError(f"{report_dir}: {name} of 6_reset.rpt disagrees with 6_finish.rpt")

    # every reset pin of the run and every reset pin of a cut-out unit hangs on rst_ni
    figures["reset_delay"], cut_resets = max_port_delays(sdc, sdc_text)
    figures["cut_reset_pins"] = len(cut_resets)
    figures["cut_reset_delays"] = [value for values in cut_resets.values() for value in values]
    reset_port = any(entry != "no_port" for entry in figures["release"].values())
    if reset_port and not figures["reset_delay"]:
        raise ReportError(f"{sdc}: no maximum input delay of rst_ni")
    if figures["reset_delay"] and not reset_port:
        raise ReportError(f"{sdc}: a maximum input delay of rst_ni, a port that 6_reset.rpt lacks")
    for (corner, delay), entry in figures["release"].items():
        if not isinstance(entry, tuple) and (figures["reset_pins"] or cut_resets):
            raise ReportError(f"{report_dir}: {figures['reset_pins']} asynchronous pins and "
                              f"{figures['cut_reset_pins']} reset pins of cut-out units, "
                              f"and no {delay} path from rst_ni at {corner}")
    figures["seconds"], figures["peak_kb"] = time_and_memory(log_dir)
    return figures


def verdict(figures):
    faults = []
    if abs(figures["clock_period"] - CLOCK_PERIOD_PS) > 0.05:
        faults.append(f"clock period {figures['clock_period']:.1f} ps")
    if figures["drc"]:
        faults.append(f"{figures['drc']} router DRC violations")
    if figures["setup_ws"] < 0:
        faults.append(f"setup {figures['setup_ws']:.1f} ps")
    if figures["hold_ws"] < 0:
        faults.append(f"hold {figures['hold_ws']:.1f} ps")
    for (corner, check), entry in sorted(figures["reset"].items()):
        if entry is not None and entry[0] < 0:
            faults.append(f"{check} {entry[0]:.1f} ps at {corner}")
    return faults


def reset_level_faults(figures, level, budget):
    """Reset budgets of the final constraints that are not those of the entry's level."""
    faults = []
    input_delay = budget["input_delay_max"] + level * budget["reset_step"]
    output_delay = budget["clk_period"] - input_delay - budget["reset_step"]
    for name, delays, wanted in (("rst_ni input delay", figures["reset_delay"], input_delay),
                                 ("cut-out reset pin output delay", figures["cut_reset_delays"],
                                  output_delay)):
        stale = sorted({value for value in delays if abs(value - wanted) > 0.05})
        if stale:
            faults.append(f"{name} {', '.join(f'{value:.1f}' for value in stale)} ps where reset "
                          f"level {level} needs {wanted:.1f} ps")
    return faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--out")
    parser.add_argument("--build", default="small")
    parser.add_argument("--level", action="store_true",
                        help="print the reset level of each unit and stop")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    if not args.level and args.out is None:
        parser.error("--out is required")

    try:
        entries = read_list(args.list)
        levels = reset_levels(entries)
        budget = None if args.level else reset_budget(CONSTRAINTS)
    except ReportError as error:
        print(f"pnr: {error}", file=sys.stderr)
        return 1
    if args.level:
        for unit in args.units:
            if unit not in entries:
                print(f"pnr: {unit} is not in {args.list}", file=sys.stderr)
                return 1
            print(levels[unit])
        return 0

    failed = False
    print(f"{'unit':<28} {'cells':>7} {'area um2':>9} {'util':>5} {'macros':>6} {'routed':>7} "
          f"{'drc':>4} {'setup':>7} {'tns':>9} {'hold':>6} {'wall':>8} {'peak GB':>7}  verdict")
    for unit in args.units:
        if unit not in entries:
            print(f"{unit:<28} FAIL: not in {args.list}")
            failed = True
            continue
        try:
            figures = summarize(unit, args.out, args.build)
        except (ReportError, ValueError) as error:
            print(f"{unit:<28} FAIL: {error}")
            failed = True
            continue
        faults = verdict(figures) + reset_level_faults(figures, levels[unit], budget)

        # a parent is timed and routed against its units' abstracts, and a unit that a
        # parent places must leave its own
        for macro in entries[unit]["units"]:
            missing = abstract_faults(macro, entries, args.out, args.build)
            if missing:
                faults.append(f"no abstract of {macro} ({', '.join(missing)})")
        parents = [name for name, entry in entries.items() if unit in entry["units"]]
        if parents and abstract_faults(unit, entries, args.out, args.build):
            faults.append(f"no abstract for {', '.join(parents)}")
        failed = failed or bool(faults)
        minutes, seconds = divmod(int(figures["seconds"]), 60)
        print(f"{unit:<28} {figures['cells']:>7.0f} {figures['area_um2']:>9.1f} "
              f"{figures['utilization_pct']:>4.1f}% {figures['macros']:>6.0f} "
              f"{figures['routed_nets']:>7.0f} {figures['drc']:>4} {figures['setup_ws']:>7.1f} "
              f"{figures['setup_tns']:>9.1f} {figures['hold_ws']:>6.1f} "
              f"{minutes // 60:>2}:{minutes % 60:02}:{seconds:02} {figures['peak_kb'] / 1048576:>7.1f}  "
              f"{'FAIL: ' + ', '.join(faults) if faults else 'pass'}")
        for check, kind in (("max", "setup"), ("min", "hold")):
            corner, slack, start, end = figures["paths"][check]
            print(f"    worst {kind} {slack:.1f} ps at {corner} from {start} to {end}")
        print(f"    port clock latency {figures['port_latency']:.1f} ps")
        budgets = ["no rst_ni port, so no input delay to check"]
        if figures["reset_delay"]:
            budgets = [f"rst_ni input delay {figures['reset_delay'][0]:.1f} ps"]
        if figures["cut_reset_delays"]:
            low, high = min(figures["cut_reset_delays"]), max(figures["cut_reset_delays"])
            spread = f"{low:.1f}" if high == low else f"{low:.1f} to {high:.1f}"
            count = figures["cut_reset_pins"]
            plural = "s" if count > 1 else ""
            budgets.append(f"output delay {spread} ps at the reset pin{plural} of {count} "
                           f"cut-out unit{plural}")
        print(f"    reset level {levels[unit]}: {', '.join(budgets)}")
        if figures["reset_pins"]:
            print("    " + ", ".join(
                f"{check} {figures['reset'][(corner, check)][0]:.1f} ps at {corner}"
                for check in ("recovery", "removal") for corner in CORNERS)
                + f", {figures['reset_pins']} asynchronous pins")
        else:
            print("    no asynchronous pin, no recovery or removal check")
        for delay, kind in (("max", "setup or recovery"), ("min", "hold or removal")):
            found = [(entry, corner) for (corner, check), entry in figures["release"].items()
                     if check == delay and isinstance(entry, tuple)]
            if found:
                entry, corner = min(found)
                print(f"    release of rst_ni, {kind}: {entry[0]:.1f} ps at {corner} to {entry[2]}")
        if entries[unit]["units"]:
            print(f"    macros from {', '.join(entries[unit]['units'])}")
        if entries[unit]["params"] != "-":
            print(f"    parameters {entries[unit]['params']}: {entries[unit]['note']}")
    if failed:
        print("pnr: failed")
        return 1
    print("pnr: every unit routed with no DRC violation and no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
