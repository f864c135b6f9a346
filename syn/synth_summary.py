#!/usr/bin/env python3
"""Synthesis figures of one flow run, from the parts' statistics and timing logs.

A missing report, section or line, a line that does not parse, a path pin outside every
known instance, a path list out of slack order, a named path group without a path, an
empty register path table that the top's timing run does not report as empty, a timing log
that lists paths without a worst setup or hold slack or a module whose worst slack has
neither a figure nor a bound gives exit code 1.
"""

import argparse
import os
import re
import sys

FLOP = re.compile(r"^(ASYNC_)?DFF|^DHL|^DLL|^SDF")
MACRO = re.compile(r"^fake(ram|regfile)")
NUMBER = r"[0-9][0-9.eE+-]*"
GROUPS = ("scl_read_stage", "scl_calc_stage", "slot_tick_to_tables")
CLOSE_SLACK_PS = 150.0
# OpenSTA's worst slack of a check without a path is INF (1e30 s), printed in ps
NO_PATH_PS = 1e20

# OpenSTA groups paths by the clock that captures them. The port delays refer to the virtual
# clock, so its group holds exactly the paths to output ports.
REGISTER_GROUP = "clk_i"
PORT_GROUP = "clk_port"
# recovery and removal checks at the reset pins of the registers
ASYNC_GROUP = "asynchronous"

# instance path of a unit below umt_top, deepest first
ENGINE_UNITS = [
    ("u_core.u_pe", "scl pe"),
    ("u_core.u_ctrl", "scl ctrl"),
    ("u_core.u_nodes", "scl nodes"),
    ("u_core.u_pm_sort", "scl pm_sort"),
    ("u_core.u_psum", "scl psum"),
    ("u_core", "scl core, other"),
    ("u_verdict.u_crc", "crc"),
    ("u_verdict.u_screen", "screen"),
    ("u_ratercv", "ratercv"),
    ("u_codecfg", "codecfg"),
    ("", "engine, other"),
]
TOP_UNITS = ["u_sched", "u_regs", "u_llr_in", "u_out"]
ROW_ORDER = [name for _, name in ENGINE_UNITS] + [u[2:] for u in TOP_UNITS] + ["top, other"]


def fail(text):
    print(f"synth summary: {text}")
    sys.exit(1)


def read(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    return []


def join(*names):
    return ".".join(name for name in names if name)


def full_pin(prefix, pin):
    return f"{prefix}/{pin}" if prefix else pin


def parse_stat(lines, parts):
    """Local cells, area, flops and macros of every module, part instances left out."""
    modules = {}
    current = None
    in_cells = False
    for line in lines:
        header = re.match(r"^=== (.*) ===$", line)
        if header:
            name = header.group(1).lstrip("\\")
            current = None if name == "design hierarchy" else name
            in_cells = False
            if current is not None:
                modules[current] = {"cells": None, "area": None, "flops": 0, "macros": 0}
            continue
        if current is None:
            continue
        module = modules[current]
        cells = re.match(rf"^\s+([0-9]+)\s+(?:{NUMBER}\s+)?cells$", line)
        if cells:
            module["cells"] = int(cells.group(1))
            in_cells = True
            continue
        area = re.match(rf"^\s+Chip area for module '\\?(.*)': ({NUMBER})$", line)
        if area:
            module["area"] = float(area.group(2))
            in_cells = False
            continue
        if in_cells:
            kind = re.match(rf"^\s+([0-9]+)\s+(?:(?:{NUMBER}|-)\s+)?(\S+)$", line)
            if kind:
                count, cell = int(kind.group(1)), kind.group(2)
                if FLOP.search(cell):
                    module["flops"] += count
                if MACRO.search(cell):
                    module["macros"] += count
                if cell in parts:
                    module["cells"] -= count
            elif line.strip():
                in_cells = False
    if not modules:
        fail("no module sections in a statistics report")
    for name, module in modules.items():
        if module["area"] is None:
            fail(f"no chip area for module {name}")
        # yosys leaves out the cell line of a module without cells
        if module["cells"] is None:
            if module["area"]:
                fail(f"no cell count for module {name}")
            module["cells"] = 0
    return modules


def module_path(module, part):
    """umt_nodes$umt_engine.u_core.u_nodes in part umt_engine is u_core.u_nodes."""
    if module == part:
        return ""
    if "$" not in module or not module.split("$", 1)[1].startswith(part + "."):
        return None
    return module.split("$", 1)[1][len(part) + 1 :]


def unit_of(path):
    """(engine index or None, unit row) of an instance path below umt_top."""
    engine = re.match(r"^g_engine\[([0-9]+)\]\.u_engine(?:\.(.*))?$", path)
    if engine:
        rest = engine.group(2) or ""
        for prefix, name in ENGINE_UNITS:
            if prefix == "" or rest == prefix or rest.startswith(prefix + "."):
                return int(engine.group(1)), name
    for unit in TOP_UNITS:
        if path == unit or path.startswith(unit + "."):
            return None, unit[2:]
    return None, "top, other"


def parse_sta(path):
    """Timing figures, paths and named groups of one part's timing log."""
    timing = None
    totals = {}
    reset = {}
    paths = []
    register_paths = []
    groups = {}
    ports = {}
    run = None
    count = None
    register_count = None
    path_groups = {}
    endpoint = None
    # sections of the log whose report states that STA found no path
    section = None
    empty = set()
    for line in read(path):
        if line.startswith("Warning") and re.match(r"^Warning (19[89]|20[01]):", line):
            fail(f"{path}: unlinked instance or port: {line}")
        fields = line.split()
        if line.startswith("Endpoint:"):
            endpoint = line
        elif endpoint is not None and not line.startswith("Path Group:"):
            endpoint += line
        if line.startswith("Path Group:") and timing is None:
            if len(fields) != 3 or endpoint is None:
                fail(f"{path}: unparsed line: {line}")
            path_groups[fields[2]] = "output port" in endpoint
        if line.startswith("Path Group:"):
            endpoint = None
        if line.startswith("UMT_CHECKS "):
            if len(fields) != 2 or section is not None:
                fail(f"{path}: unparsed line: {line}")
            section = fields[1]
            continue
        if line.strip() == "No paths found." and section is not None:
            empty.add(section)
            continue
        if line.startswith(("UMT_TIMING ", "UMT_HOLD ", "UMT_REG_HOLD ")):
            match = re.match(
                rf"^(UMT_\S+) worst_(setup|hold)_slack_ps (-?{NUMBER}) tns_ps (-?{NUMBER}) "
                r"violating_endpoints ([0-9]+)$", line)
            if not match or match.group(1) in totals:
                fail(f"{path}: unparsed timing line: {line}")
            worst_slack = float(match.group(3))
            totals[match.group(1)] = (None if abs(worst_slack) >= NO_PATH_PS else worst_slack,
                                      float(match.group(4)), int(match.group(5)))
            if match.group(1) == "UMT_TIMING":
                timing = totals["UMT_TIMING"]
        elif line.startswith("UMT_RESET "):
            if len(fields) == 3 and fields[2] in ("none", "no_port"):
                reset[fields[1]] = fields[2]
            elif len(fields) == 6 and re.match(rf"^-?{NUMBER}$", fields[2]) and fields[3].isdigit():
                reset[fields[1]] = (float(fields[2]), int(fields[3]), fields[4], fields[5])
            else:
                fail(f"{path}: unparsed line: {line}")
        elif line.startswith(("UMT_PATH ", "UMT_REG_PATH ", "UMT_GROUP ", "UMT_PORT ")):
            tag = fields[0]
            listed = tag in ("UMT_PATH", "UMT_REG_PATH")
            key = fields[1] if not listed else None
            rest = fields[1:] if listed else fields[2:]
            if tag == "UMT_PORT" and key == section:
                section = None
            if rest == ["none"] and not listed:
                (groups if tag == "UMT_GROUP" else ports)[key] = None
                continue
            if len(rest) != 4 or not re.match(rf"^-?{NUMBER}$", rest[0]) or not rest[1].isdigit():
                fail(f"{path}: unparsed line: {line}")
            entry = (float(rest[0]), int(rest[1]), rest[2], rest[3])
            if tag == "UMT_PATH":
                paths.append(entry)
            elif tag == "UMT_REG_PATH":
                register_paths.append(entry)
            else:
                (groups if tag == "UMT_GROUP" else ports)[key] = entry
        elif line.startswith(("UMT_PATH_END ", "UMT_REG_PATH_END ")):
            if len(fields) != 2 or not fields[1].isdigit():
                fail(f"{path}: unparsed line: {line}")
            if fields[0] == "UMT_PATH_END":
                count = int(fields[1])
            else:
                if section != "register":
                    fail(f"{path}: register path list outside its section")
                register_count = int(fields[1])
                section = None
        elif line.startswith("UMT_STA_RUN "):
            run = (float(fields[1]), int(fields[3]))
    if timing is None or count is None or run is None:
        fail(f"{path}: timing, path list or run time missing")
    if "UMT_HOLD" not in totals or set(reset) != {"recovery", "removal"}:
        fail(f"{path}: hold figures or reset release lines missing")
    if register_count is not None and "UMT_REG_HOLD" not in totals:
        fail(f"{path}: register path list without its hold figures")
    if count != len(paths):
        fail(f"{path} lists {len(paths)} paths, not {count}")

    # a listed setup path has a hold check at its endpoint
    for tag, listed in (("UMT_TIMING", paths), ("UMT_HOLD", paths),
                        ("UMT_REG_HOLD", register_paths)):
        if listed and totals.get(tag, (None,))[0] is None:
            fail(f"{path} lists paths but has no worst slack in {tag}")
    if section is not None:
        fail(f"{path}: section {section} has no result line")
    if register_count is None and register_paths:
        fail(f"{path}: register path list without its count")
    if register_count is not None and register_count != len(register_paths):
        fail(f"{path} lists {len(register_paths)} register paths, not {register_count}")
    if register_count == 0 and "register" not in empty:
        fail(f"{path}: empty register path list without a report that states it")
    # the sort uses the unrounded slacks, so neighbours can be out of order by the last
    # printed digit
    for listed in (paths, register_paths):
        if any(later[0] < earlier[0] - 0.11 for earlier, later in zip(listed, listed[1:])):
            fail(f"{path}: path list not sorted by slack")

    # The path list is cut at a count per path group. An endpoint left out of the register
    # group has at least the slack of that group's last listed path, and the port group can
    # leave out only output ports. A group of another clock would leave no bound.
    # The path lists leave out the asynchronous group, whose paths end at reset pins.
    for group, to_port in path_groups.items():
        if (group == PORT_GROUP and not to_port) or (group in (REGISTER_GROUP, ASYNC_GROUP)
                                                      and to_port):
            fail(f"{path}: path group {group} has a worst path to the wrong kind of endpoint")
    if paths and not path_groups:
        fail(f"{path}: a path list without a worst path of its group")
    if set(path_groups) - {REGISTER_GROUP, PORT_GROUP, ASYNC_GROUP}:
        floor = -float("inf")
    else:
        in_group = [entry for entry in paths
                    if PORT_GROUP not in path_groups or "/" in entry[3]]
        floor = in_group[-1][0] if in_group else float("inf")
    return {"timing": timing, "totals": totals, "reset": reset, "paths": paths, "register_paths": register_paths,
            "register_count": register_count, "groups": groups, "ports": ports, "run": run,
            "floor": floor, "empty": empty}


def run_figures(log):
    """Wall seconds and peak KB of a flow step log, from its time line."""
    for line in reversed(read(log)):
        match = re.match(r"^Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec\..*"
                         r"Peak memory: ([0-9]+)KB\.$", line)
        if match:
            hours, minutes, seconds, peak = match.groups()
            return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds), int(peak)
    fail(f"no time line in {log}")
    return None


def table(rows, header):
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    line = "  ".join("=" * width for width in widths)
    print(line)
    print("  ".join(str(header[i]).ljust(widths[i]) for i in range(len(header))))
    print(line)
    for row in rows:
        print("  ".join(str(row[i]).ljust(widths[i]) for i in range(len(header))))
    print(line)


def clock(seconds):
    return f"{int(seconds) // 3600}:{int(seconds) // 60 % 60:02d}:{int(seconds) % 60:02d}"


def main():
    parser = argparse.ArgumentParser()
    for name in ("--work", "--build", "--top", "--target"):
        parser.add_argument(name, required=True)
    parser.add_argument("--parts", nargs="+", required=True)
    parser.add_argument("--models", nargs="*", default=[])
    args = parser.parse_args()
    work, top, parts = args.work, args.top, args.parts

    def part_file(kind, part, name):
        return os.path.join(work, kind, "asap7", f"{part}_{args.build}", "base", name)

    # instances of every part below the top
    children = {part: [] for part in parts}
    for line in read(os.path.join(work, "link", "instances.txt")):
        fields = line.split()
        if len(fields) != 4 or fields[0] not in children:
            fail(f"unparsed instance line: {line}")
        children[fields[0]].append(fields[1:])
    prefixes = {part: [] for part in parts}

    def place(part, prefix):
        prefixes[part].append(prefix)
        for module, name, child in children[part]:
            place(child, join(prefix, module_path(module, part), name))

    place(top, "")

    # cells, area, flops and macros of every module instance
    total = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0}
    units, known, own, members = {}, {}, {}, {}
    for part in parts:
        if not prefixes[part]:
            fail(f"part {part} has no instance below {top}")
        modules = parse_stat(read(part_file("reports", part, "synth_stat.txt")), set(parts))
        own[part] = {key: sum(m[key] for m in modules.values()) for key in total}
        for module, figures in modules.items():
            path = module_path(module, part)
            if path is None:
                fail(f"module {module} of part {part} has no instance path")
            for prefix in prefixes[part]:
                full = join(prefix, path)
                known[full] = module.split("$", 1)[0]
                members.setdefault(known[full], []).append((part, figures))
                for key in total:
                    total[key] += figures[key]
                if top != "umt_top":
                    continue
                engine, name = unit_of(full)
                slot = units.setdefault(name, {}).setdefault(
                    engine, {"cells": 0, "area": 0.0, "flops": 0, "macros": 0})
                for key in total:
                    slot[key] += figures[key]
    models = {prefix: part for part in args.models for prefix in prefixes[part]}

    def pin_unit(pin, part):
        """Unit of a pin in a part's timing log."""
        names = pin.replace("\\", "").split("/")
        if len(names) == 1:
            return "port" if part == top else None
        owner = join(prefixes[part][0], ".".join(names[:-1]))
        if owner in models:
            return f"{models[owner]} model"
        parent = join(prefixes[part][0], ".".join(names[:-2]))
        if parent not in known:
            return None
        if top != "umt_top":
            return parent or top
        return unit_of(parent)[1]

    def pin_module(pin, part):
        return known[join(prefixes[part][0], ".".join(pin.replace("\\", "").split("/")[:-2]))]

    # a part's endpoints are timed in its own run and in its parents' runs up to a model
    parents = {part: [p for p in parts for _, _, child in children[p] if child == part]
               for part in parts}

    def floor(part):
        above = [] if part == top or part in args.models else [floor(p) for p in parents[part]]
        return min([timing[part]["floor"]] + above)

    # timing of every part; the top and the modelled parts each time their own endpoints
    timing = {part: parse_sta(os.path.join(work, f"sta_{part}.log")) for part in parts}
    worst = min((timing[part]["timing"][0] for part in parts
                 if timing[part]["timing"][0] is not None), default=None)
    if worst is None:
        fail("no setup path in any part")
    roots = [top] + [part for part in args.models if part != top]
    tns = sum(timing[part]["timing"][1] * len(prefixes[part]) for part in roots)
    violating = sum(timing[part]["timing"][2] * len(prefixes[part]) for part in roots)

    print(f"{args.target}:")
    print(f"cells {total['cells']}, area {total['area']:.1f} um2, flops {total['flops']}, "
          f"RAM macros {total['macros']}")
    print(f"setup and recovery at 1740 ps, both corners: worst slack {worst:.1f} ps, total "
          f"negative slack {tns:.1f} ps, {violating} failing endpoints")

    # hold and removal: the whole run of the top and of each model, and the register paths
    # alone, which the sub-parts time with their ports false
    hold = min((timing[part]["totals"]["UMT_HOLD"][0] for part in parts
                if timing[part]["totals"]["UMT_HOLD"][0] is not None), default=None)
    if hold is None:
        fail("no hold path in any part")
    hold_tns = sum(timing[part]["totals"]["UMT_HOLD"][1] * len(prefixes[part]) for part in roots)
    hold_violating = sum(timing[part]["totals"]["UMT_HOLD"][2] * len(prefixes[part])
                         for part in roots)
    register_hold = [timing[part]["totals"]["UMT_HOLD"][0] for part in parts if part != top]
    if "UMT_REG_HOLD" in timing[top]["totals"]:
        register_hold.append(timing[top]["totals"]["UMT_REG_HOLD"][0])
    if not register_hold:
        fail(f"sta_{top}.log: no hold figures of the register paths")
    register_hold = [slack for slack in register_hold if slack is not None]
    print(f"hold and removal, both corners, ideal clock: worst slack {hold:.1f} ps, total "
          f"negative slack {hold_tns:.1f} ps, {hold_violating} failing endpoints; "
          + (f"register paths alone {min(register_hold):.1f} ps" if register_hold
             else f"no register hold path in {parts[0] if len(parts) == 1 else 'any part'}"))

    # release of rst_ni, timed from the top's port through every part and model below it
    for check in ("recovery", "removal"):
        entry = timing[top]["reset"][check]
        if entry == "none":
            fail(f"sta_{top}.log: rst_ni reaches no reset pin for {check}")
        if entry == "no_port":
            print(f"reset release: {top} has no rst_ni port")
            break
        print(f"reset release, {check}: {entry[0]:.1f} ps, {entry[2]} to {entry[3]}")
    wall = float(read(os.path.join(work, "wall_s"))[0])
    peak = int(read(os.path.join(work, "peak_kb"))[-1])
    print(f"wall time {clock(wall)}, peak memory {peak / 1048576:.1f} GB (largest process)")

    rows = []
    for part in parts:
        seconds, kilobytes = 0.0, 0
        for step in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
            step_seconds, step_kb = run_figures(part_file("logs", part, step))
            seconds, kilobytes = seconds + step_seconds, max(kilobytes, step_kb)
        sta_seconds, sta_kb = timing[part]["run"]
        slack = timing[part]["timing"][0]
        rows.append((part, len(prefixes[part]), own[part]["cells"], own[part]["flops"],
                     "no path" if slack is None else f"{slack:.1f}", clock(seconds),
                     f"{kilobytes / 1048576:.2f}", clock(sta_seconds), f"{sta_kb / 1048576:.2f}"))
    print("\nparts, each synthesized once; cells and flops of one instance without its sub-parts")
    table(rows, ("part", "instances", "cells", "flops", "worst slack ps", "synthesis",
                 "GB", "timing", "GB"))

    if top == "umt_top":
        engines = sorted(e for entry in units.values() for e in entry if e is not None)
        if not engines:
            fail("no engine found in the statistics reports")
        for name in ROW_ORDER:
            if name not in units and name != "top, other":
                fail(f"no module of unit '{name}' in the statistics reports")
        first = engines[0]
        rows = []
        for name in ROW_ORDER:
            entry = units.get(name)
            if entry is None:
                continue
            one = entry[first] if first in entry else entry[None]
            every = {key: sum(slot[key] for slot in entry.values()) for key in total}
            rows.append((name, one["cells"], f"{one['area']:.1f}", one["flops"], one["macros"],
                         every["cells"], f"{every['area']:.1f}"))
        print(f"\nper unit, engine {first} and all {len(set(engines))} engines")
        table(rows, ("unit", "cells", "area um2", "flops", "macros", "cells, all", "area, all"))

    # register paths of all parts, one per pair of start and end unit. The top's own
    # register list adds the paths that its endpoint list leaves out behind a port path.
    groups, close, ends = {}, {}, {}
    for part in parts:
        listed = [(path, False) for path in timing[part]["paths"]]
        listed += [(path, True) for path in timing[part]["register_paths"]]
        for (slack, depth, start, end), register_only in listed:
            units_of = (pin_unit(start, part), pin_unit(end, part))
            if None in units_of:
                fail(f"sta_{part}.log: cannot place {start} or {end} in a unit")
            if register_only and "port" in units_of:
                fail(f"sta_{part}.log: register path list has a port path from {start} to {end}")
            if units_of[1] != "port" and not register_only:
                module = units_of[1] if units_of[1].endswith(" model") else pin_module(end, part)
                ends[module] = min(slack, ends.get(module, slack))
            if "port" in units_of:
                continue
            row = (slack, depth, full_pin(prefixes[part][0], start), full_pin(prefixes[part][0], end))
            if units_of not in groups or slack < groups[units_of][0]:
                groups[units_of] = row
            if slack < CLOSE_SLACK_PS:
                close.setdefault(row[2:], row)
    if groups:
        print("\nten worst register paths, one per pair of start and end unit, from the worst "
              "endpoints of every part")
        table([(f"{row[0]:.1f}", row[1], start, end, row[2], row[3])
               for (start, end), row in sorted(groups.items(), key=lambda item: item[1][0])[:10]],
              ("slack ps", "depth", "start unit", "end unit", "start pin", "end pin"))
    elif timing[top]["register_count"] is None:
        fail(f"no register-to-register path in the timing logs, and sta_{top}.log has no "
             "register path list")
    else:
        # parse_sta has checked that the top's report states the empty set
        print(f"\nno register-to-register path: the timing run of {top} with its ports false "
              "reports no path, and every sub-part lists none")

    rows = []
    for name in GROUPS:
        # a part whose ports are false can hold the registers of a group but not its path
        reported = [part for part in parts if name in timing[part]["groups"]]
        found = [(timing[part]["groups"][name], part) for part in reported
                 if timing[part]["groups"][name] is not None]
        if not reported and top != "umt_top":
            continue
        if not found:
            fail(f"path group {name} has no path in any part")
        (slack, depth, start, end), part = min(found)
        if not rows:
            print("\nnamed paths")
        rows.append((name, f"{slack:.1f}", depth, part, full_pin(prefixes[part][0], start),
                     full_pin(prefixes[part][0], end)))
    if rows:
        table(rows, ("group", "slack ps", "depth", "part", "start pin", "end pin"))

    for name in ("input", "output"):
        entry = timing[top]["ports"].get(name)
        if entry is None:
            fail(f"no worst {name} port path in sta_{top}.log")
        print(f"worst {name} port path: {entry[0]:.1f} ps, depth {entry[1]}, "
              f"{entry[2]} to {entry[3]}")
    # logs written before the register path list have no port-to-port line either
    if "input_to_output" in timing[top]["ports"]:
        entry = timing[top]["ports"]["input_to_output"]
        if entry is not None:
            print(f"worst port-to-port path: {entry[0]:.1f} ps, depth {entry[1]}, "
                  f"{entry[2]} to {entry[3]}")
        elif "input_to_output" in timing[top]["empty"]:
            print("no port-to-port path")
        else:
            fail(f"sta_{top}.log: no port-to-port path without a report that states it")
    elif timing[top]["register_count"] is not None:
        fail(f"no port-to-port line in sta_{top}.log")

    def slack_text(module, bound, sequential):
        found = ends.get(module)
        if found is not None and found <= bound:
            return f"{found:.1f}"
        if found is None and not sequential:
            return "no register"
        if bound == float("inf"):
            return "unconstrained"
        return f"at least {bound:.1f}" if bound > -float("inf") else None

    def spread(values, form):
        low, high = min(values), max(values)
        return form.format(low) if low == high else f"{form.format(low)} to {form.format(high)}"

    rows = []
    forms = {"cells": "{}", "area": "{:.1f}", "flops": "{}", "macros": "{}"}
    for module in sorted(members):
        figures = [entry for _, entry in members[module]]
        bound = min(floor(part) for part, _ in members[module])
        sequential = any(entry["flops"] or entry["macros"] for entry in figures)
        rows.append([module, len(figures)]
                    + [spread([entry[key] for entry in figures], form)
                       for key, form in forms.items()]
                    + [slack_text(module, bound, sequential)])
    model_rows = []
    for model in args.models:
        if model != top:
            bound = min(floor(part) for part in parents[model])
            model_rows.append((model, slack_text(model + " model", bound, True)))

    unbounded = [row[0] for row in rows if row[-1] is None]
    unbounded += [f"the inputs of the {model} model" for model, text in model_rows if text is None]
    if unbounded:
        fail("no worst slack and no bound, because a timing run that times it has a path "
             f"group of another clock: {', '.join(unbounded)}")

    print("\nper module, one instance without its kept submodules, and the worst setup slack "
          "into its registers and RAM macros")
    table(rows, ("module", "instances", "cells", "area um2", "flops", "macros",
                 "worst slack ps"))
    for model, text in model_rows:
        print(f"paths into {model} from outside end at its model inputs: worst slack {text} ps")

    print(f"\nregister paths under {CLOSE_SLACK_PS:.0f} ps: {len(close)}")
    if close:
        table([(f"{row[0]:.1f}", row[1], row[2], row[3])
               for row in sorted(close.values())[:20]],
              ("slack ps", "depth", "start pin", "end pin"))


if __name__ == "__main__":
    main()
