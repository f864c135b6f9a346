#!/usr/bin/env python3
"""Link the netlists of the synthesis parts for timing.

Checks that every black-boxed part instance carries the parameters that the part's own run
used, writes each netlist without them (OpenSTA reads no instance parameters), and lists
the netlists and timing models that each part's timing run reads. Any failure gives exit
code 1.
"""

import argparse
import os
import re
import sys

MODULE = re.compile(r"^module (\S+)\s*\(")
CELL = re.compile(r"^  (\S+) (#\(|(\S+)\s*\()\s*$")
PARAM = re.compile(r"^    \.(\S+)\((.*)\),?$")
NAME_END = re.compile(r"^  \) (\S+)\s*\($")


def fail(text):
    print(f"synth link: {text}")
    sys.exit(1)


def scan(path, parts, own_part=None, out=None):
    """Part instances of a netlist as (module, instance, part, parameters)."""
    found = []
    module = None
    pending = None
    try:
        source = open(path, encoding="utf-8")
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    with source:
        for line in source:
            if pending is not None:
                param = PARAM.match(line)
                end = NAME_END.match(line)
                if param:
                    pending[1][param.group(1)] = param.group(2)
                    continue
                if not end:
                    fail(f"{path}: unparsed parameter line of a {pending[0]} instance: {line.strip()}")
                name = end.group(1).strip().lstrip("\\")
                found.append((module, name, pending[0], pending[1]))
                if out:
                    out.write(f"  {pending[0]} {end.group(1)} (\n")
                pending = None
                continue
            header = MODULE.match(line)
            if header:
                module = header.group(1).lstrip("\\")
                if module in parts and module != own_part:
                    fail(f"{path} defines part {module}, which its own run must supply")
            cell = CELL.match(line)
            if cell and cell.group(1) in parts:
                if cell.group(2) == "#(":
                    pending = (cell.group(1), {})
                    continue
                found.append((module, cell.group(3).strip().lstrip("\\"), cell.group(1), {}))
            if out:
                out.write(line)
    if pending is not None:
        fail(f"{path} ends inside a {pending[0]} instance")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--parts", nargs="+", required=True)
    parser.add_argument("--models", nargs="*", default=[])
    parser.add_argument("--free-params", nargs="*", default=[])
    parser.add_argument("--probe", required=True)
    args = parser.parse_args()
    parts = set(args.parts)
    if args.top not in parts:
        fail(f"the top {args.top} is not among the parts")
    link = os.path.join(args.work, "link")
    os.makedirs(link, exist_ok=True)

    # parameters of each part as its own run elaborated it
    own = {part: params for _, _, part, params in scan(args.probe, parts)}
    for part in parts - {args.top} - set(own):
        fail(f"the parameter probe has no instance of {part}")

    children = {part: [] for part in args.parts}
    with open(os.path.join(link, "instances.txt"), "w", encoding="utf-8") as listing:
        for part in args.parts:
            netlist = os.path.join(args.work, "results", "asap7", f"{part}_{args.build}", "base",
                                   "1_2_yosys.v")
            if not os.path.isfile(netlist):
                fail(f"no netlist for part {part}: {netlist} is missing")
            with open(os.path.join(link, f"{part}.v"), "w", encoding="utf-8") as out:
                found = scan(netlist, parts, part, out)
            for module, name, child, params in found:
                if child == args.top:
                    fail(f"{part} instantiates the top {child}")
                for key in sorted(set(params) | set(own[child])):
                    if f"{child}.{key}" in args.free_params:
                        continue
                    if params.get(key) != own[child].get(key):
                        fail(f"{part} {module} instance {name}: parameter {key} is "
                             f"{params.get(key)}, the {child} run used {own[child].get(key)}")
                children[part].append(child)
                listing.write(f"{part} {module} {name} {child}\n")

    # every part below the top is instantiated, and the hierarchy has no loop
    reached = set()

    def visit(part, trail):
        if part in trail:
            fail(f"part loop: {' '.join(trail + [part])}")
        reached.add(part)
        for child in children[part]:
            visit(child, trail + [part])

    visit(args.top, [])
    for part in parts - reached:
        fail(f"part {part} is not instantiated below {args.top}")

    # each part's timing run reads its own netlist, the netlists of its sub-parts and the
    # models of the modelled sub-parts, whose insides their own runs time. A model line names
    # the stem of its two corner libraries (<stem>_WC.lib and <stem>_BC.lib).
    for part in args.parts:
        lines = []

        def collect(node, root):
            if node in args.models and not root:
                entry = f"model {os.path.join(args.work, f'model_{node}')}"
            else:
                entry = f"netlist {os.path.join(link, f'{node}.v')}"
            if entry in lines:
                return
            lines.append(entry)
            if root or node not in args.models:
                for child in children[node]:
                    collect(child, False)

        collect(part, True)
        with open(os.path.join(link, f"{part}.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines) + "\n")
    print(f"synth link: {len(args.parts)} parts linked below {args.top}")


if __name__ == "__main__":
    main()
