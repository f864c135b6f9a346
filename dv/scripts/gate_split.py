#!/usr/bin/env python3
"""Cut modules out of the synthesized netlist so that each can be verilated on its own.

Every input file is copied to the output folder. A module named by --cut that the netlist
keeps under a hierarchical name (\\umt_scl_core$umt_engine.u_core) moves, with the kept
modules below it, into <module>.v under its plain name, and every instance of it is
renamed to match. A name given to --cut that is already a plain module (a synthesis part) stays
in its file. A name that matches no module, or more than one, gives exit code 1.
"""

import argparse
import os
import re
import sys

HEADER = re.compile(r"^module (\\([^$\s]+)\$(\S+) |(\w+)\s*\()")


def fail(text):
    print(f"gate split: {text}")
    sys.exit(1)


def blocks(path):
    """The file as a list of (module name, path of a kept module, text) up to each endmodule."""
    found = []
    lines = []
    name = kept_path = None
    with open(path, encoding="utf-8") as source:
        for line in source:
            lines.append(line)
            header = HEADER.match(line)
            if header:
                name = header.group(2) or header.group(4)
                kept_path = header.group(3)
            if line.startswith("endmodule"):
                found.append((name, kept_path, "".join(lines)))
                lines = []
                name = kept_path = None
    if "".join(lines).strip():
        found.append((None, None, "".join(lines)))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--cut", action="append", default=[])
    parser.add_argument("netlists", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    files = {path: blocks(path) for path in args.netlists}

    # the kept path of each cut module, or None for a plain module
    cuts = {}
    for module in args.cut:
        plain = [path for path in files for name, kept, _ in files[path] if name == module and not kept]
        kept = [kept for path in files for name, kept, _ in files[path] if name == module and kept]
        if len(plain) + len(kept) != 1:
            fail(f"{module} is defined {len(plain) + len(kept)} times in the netlist")
        cuts[module] = kept[0] if kept else None

    renames = [(re.compile(re.escape(f"\\{module}${path} ")), f"{module} ")
               for module, path in cuts.items() if path]
    cut_files = {module: [] for module, path in cuts.items() if path}

    # a kept module goes with the deepest cut above it
    def owner(kept_path):
        above = [(len(path), module) for module, path in cuts.items()
                 if path and kept_path and (kept_path == path or kept_path.startswith(path + "."))]
        return max(above)[1] if above else None

    for path, found in files.items():
        rest = []
        for name, kept_path, text in found:
            for pattern, plain in renames:
                text = pattern.sub(plain, text)
            module = owner(kept_path)
            (cut_files[module] if module else rest).append(text)
        with open(os.path.join(args.out, os.path.basename(path)), "w", encoding="utf-8") as out:
            out.write("".join(rest))
    for module, texts in cut_files.items():
        with open(os.path.join(args.out, f"{module}.v"), "w", encoding="utf-8") as out:
            out.write("".join(texts))


if __name__ == "__main__":
    main()
