#!/usr/bin/env python3
"""Synthesis figures of one run, from its Yosys statistics and its timing log.

A missing report, section or line, or a line that does not parse, gives exit code 1.
"""

import re
import sys

FLOP = re.compile(r"^(ASYNC_)?DFF|^DHL|^DLL|^SDF")
MACRO = re.compile(r"^fake(ram|regfile)")
NUMBER = r"[0-9][0-9.eE+-]*"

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


def parse_stat(lines):
    """Local cells, area, flops and macros of every module."""
    modules = {}
    current = None
    in_cells = False
    hierarchy = False
    for line in lines:
        header = re.match(r"^=== (.*) ===$", line)
        if header:
            name = header.group(1).lstrip("\\")
            hierarchy = name == "design hierarchy"
            current = None if hierarchy else name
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
            elif line.strip():
                in_cells = False
    if not modules:
        fail("no module sections in the statistics report")
    for name, module in modules.items():
        if module["area"] is None:
            fail(f"no chip area for module {name}")
        if module["cells"] is None:
            module["cells"] = 0
    return modules


def instance_path(module, top):
    """umt_nodes$umt_top.g_engine[0].u_engine.u_core.u_nodes gives the part after the top."""
    if module == top:
        return ""
    if "$" not in module:
        return None
    path = module.split("$", 1)[1]
    if path == top:
        return ""
    if not path.startswith(top + "."):
        return None
    return path[len(top) + 1 :]


def unit_of(path):
    """(engine index or None, unit row) of an instance path below the top."""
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


def pin_unit(pin):
    """Unit of a timing path pin, from its hierarchical instance name."""
    if "/" not in pin:
        return "port"
    path = pin.rsplit("/", 1)[0].replace("/", ".").replace("\\", "")
    engine, name = unit_of(path)
    return name if engine is None else f"{name} (engine {engine})"


def register_stem(pin):
    """Register name of a pin in a single-unit run, without bit index and cell suffix."""
    name = pin.rsplit("/", 1)[0].replace("\\", "")
    name = re.sub(r"\$_[A-Za-z0-9_]*_$", "", name)
    return re.sub(r"\[[0-9]+\]", "", name)


def parse_sta(lines):
    timing = None
    paths = []
    count = None
    for line in lines:
        if line.startswith("UMT_TIMING "):
            match = re.match(
                rf"^UMT_TIMING worst_setup_slack_ps (-?{NUMBER}) tns_ps (-?{NUMBER}) "
                r"violating_endpoints ([0-9]+)$",
                line,
            )
            if not match:
                fail(f"unparsed timing line: {line}")
            timing = (float(match.group(1)), float(match.group(2)), int(match.group(3)))
        elif line.startswith("UMT_PATH_END "):
            match = re.match(r"^UMT_PATH_END ([0-9]+)$", line)
            if not match:
                fail(f"unparsed line: {line}")
            count = int(match.group(1))
        elif line.startswith("UMT_PATH "):
            fields = line.split()
            if len(fields) != 4:
                fail(f"unparsed path line: {line}")
            try:
                slack = float(fields[1])
            except ValueError:
                fail(f"unparsed path slack: {line}")
            paths.append((slack, fields[2], fields[3]))
    if timing is None:
        fail("no UMT_TIMING line in the timing log")
    if count is None:
        fail("no UMT_PATH_END line in the timing log")
    if count != len(paths):
        fail(f"the timing log lists {len(paths)} paths, not {count}")
    return timing, paths


def table(rows, header):
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    line = "  ".join("=" * width for width in widths)
    print(line)
    print("  ".join(str(header[i]).ljust(widths[i]) for i in range(len(header))))
    print(line)
    for row in rows:
        print("  ".join(str(row[i]).ljust(widths[i]) for i in range(len(header))))
    print(line)


def main():
    if len(sys.argv) != 4:
        fail("usage: synth_summary.py STAT_REPORT STA_LOG TOP")
    stat_path, sta_path, top = sys.argv[1:]
    modules = parse_stat(read(stat_path))
    timing, paths = parse_sta(read(sta_path))

    units = {}
    engines = set()
    total = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0}
    for module, figures in modules.items():
        path = instance_path(module, top)
        if path is None:
            continue
        for key in total:
            total[key] += figures[key]
        if top != "umt_top":
            continue
        engine, name = unit_of(path)
        if engine is not None:
            engines.add(engine)
        entry = units.setdefault(name, {})
        slot = entry.setdefault(engine, {"cells": 0, "area": 0.0, "flops": 0, "macros": 0})
        for key in total:
            slot[key] += figures[key]
    if total["cells"] == 0:
        fail(f"no cells counted below {top}")

    print(f"cells {total['cells']}, area {total['area']:.1f} um2, flops {total['flops']}, "
          f"RAM macros {total['macros']}")
    worst, tns, violating = timing
    print(f"slow corner at 1740 ps: worst setup slack {worst:.1f} ps, total negative slack "
          f"{tns:.1f} ps, {violating} violating endpoints")

    if top == "umt_top":
        if not engines:
            fail("no engine found in the statistics report")
        for name in ROW_ORDER:
            if name not in units and name != "top, other":
                fail(f"no module of unit '{name}' in the statistics report")
        rows = []
        first = min(engines)
        for name in ROW_ORDER:
            if name not in units:
                continue
            entry = units[name]
            if first in entry:
                one = entry[first]
                every = {key: sum(slot[key] for slot in entry.values()) for key in total}
                rows.append((name, one["cells"], f"{one['area']:.1f}", one["flops"],
                             one["macros"], every["cells"], f"{every['area']:.1f}"))
            else:
                one = entry[None]
                rows.append((name, one["cells"], f"{one['area']:.1f}", one["flops"],
                             one["macros"], one["cells"], f"{one['area']:.1f}"))
        print(f"\nper unit, engine {first} and all {len(engines)} engines")
        table(rows, ("unit", "cells", "area um2", "flops", "macros", "cells, all",
                     "area, all"))

    if not paths:
        fail("no timing paths in the timing log")
    # the whole block groups paths by unit, a single unit by register
    if top == "umt_top":
        label, place = "unit", pin_unit
    else:
        label, place = "register", register_stem
    groups = {}
    for slack, start, end in paths:
        if "/" not in start or "/" not in end:
            continue
        key = (re.sub(r" \(engine [0-9]+\)", "", place(start)),
               re.sub(r" \(engine [0-9]+\)", "", place(end)))
        if key not in groups or slack < groups[key][0]:
            groups[key] = (slack, start, end)
    worst_groups = sorted(groups.items(), key=lambda item: item[1][0])[:10]
    print(f"\nten worst register paths, one per (start {label}, end {label}), from the "
          f"{len(paths)} worst endpoints")
    table([(f"{slack:.1f}", place(start), place(end), start, end)
           for _, (slack, start, end) in worst_groups],
          ("slack ps", f"start {label}", f"end {label}", "start pin", "end pin"))

    for label, select in (("input", lambda s, e: "/" not in s),
                          ("output", lambda s, e: "/" not in e)):
        chosen = [path for path in paths if select(path[1], path[2])]
        if chosen:
            slack, start, end = min(chosen)
            print(f"worst {label} path: {slack:.1f} ps, {start} to {end}")
        else:
            print(f"worst {label} path: none among the {len(paths)} worst endpoints")


if __name__ == "__main__":
    main()
