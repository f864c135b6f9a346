#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_KINDS = {"block"} | BRANCH_KINDS
POINT = re.compile(r"^C '(.*)' (\d+)$")
SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")
LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
PLAN_FILE = "dv/tb/umt_coverage.svh"


class Failure(Exception):
    pass


def expected_runs(build, full):
    """Names of the suite's runs, as the test runner lists them."""
    environment = dict(os.environ, BUILD=build, FULL="1" if full else "0")
    listed = subprocess.run(["dv/scripts/run_tests.sh", "list"], env=environment,
                            capture_output=True, text=True)
    if listed.returncode != 0:
        raise Failure(listed.stderr.strip() or "the test runner listed no runs")
    return listed.stdout.split()


def read_unreachable(path):
    points = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split(None, 1)
            if not words or words[0].startswith("#"):
                continue
            if len(words) != 2:
                raise Failure(f"{path}:{number}: needs a cover point and a reason")
            points[words[0]] = f"{path}:{number}"
    return points


def parse_span(text, path):
    lines = set()
    for part in text.split(","):
        match = SPAN.match(part)
        if not match:
            raise Failure(f"{path}: unparsed line span '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_points(path):
    points = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                raise Failure(f"{path}:{number}: unparsed line")
            keys = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                key, sep, value = field.partition("\x02")
                if not sep:
                    raise Failure(f"{path}:{number}: unparsed key '{field}'")
                keys[key] = value
            points.append((keys, int(match.group(2))))
    return points


def source_file(name):
    if os.path.isabs(name):
        name = os.path.relpath(name)
    return os.path.normpath(name)


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+)\s+(/\S*?/\.\./\S*?/|/\S*?/|\d+(?:-\d+)?)\s+(\S.*)$", text)
            if not match:
                raise Failure(f"{path}:{number}: needs a file, a line range or /pattern/, and a reason")
            rules.append({"where": f"{path}:{number}", "glob": match.group(1),
                          "select": match.group(2), "reason": match.group(3), "used": 0})
    return rules


def excluded_lines(rules, name, source):
    lines = set()
    for rule in rules:
        if not fnmatch.fnmatch(name, rule["glob"]):
            continue
        select = rule["select"]
        if "/../" in select:
            start, end = (re.compile(part) for part in select[1:-1].split("/../"))
            found = set()
            inside = False
            for index, text in enumerate(source):
                if not inside and start.search(text):
                    inside = True
                if inside:
                    found.add(index + 1)
                    if end.search(text) and not start.search(text):
                        inside = False
        elif select.startswith("/"):
            pattern = re.compile(select[1:-1])
            found = {index + 1 for index, text in enumerate(source) if pattern.search(text)}
        else:
            found = parse_span(select, rule["where"])
        if found:
            rule["used"] += 1
        lines |= found
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--unreachable", default="dv/coverage/unreachable_points.txt")
    parser.add_argument("--full", action="store_true", help="also expect the runs of the full list")
    args = parser.parse_args()
    errors = []

    # every run of the suite must have left its file, a known failure too
    files = []
    for run in expected_runs(args.build, args.full):
        path = os.path.join(args.data, run + ".dat")
        if os.path.isfile(path):
            files.append(path)
        else:
            errors.append(f"{run} left no coverage file")

    if not files:
        raise Failure("no coverage file to merge")
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise Failure("verilator_coverage is not on PATH")
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run([tool, "--write", merged] + files, check=True)
    subprocess.run([tool, "--write-info", os.path.join(args.out, "merged.info"), merged],
                   check=True, stdout=subprocess.DEVNULL)

    # line and branch points of rtl/, summed over instances
    rules = read_exclusions(args.exclusions)
    arms = defaultdict(int)
    lines = defaultdict(int)
    plan = defaultdict(int)
    design = defaultdict(int)
    for keys, count in read_points(merged):
        kind = keys.get("t")
        if kind in ("user", "covergroup"):
            name = source_file(keys.get("f", ""))
            label = keys.get("h", "?")
            if name == PLAN_FILE:
                plan[label.split("u_coverage.", 1)[-1]] += count
            elif name.startswith("rtl/"):
                design[f"{name} {label.rsplit('.', 1)[-1]}"] += count
            continue
        if kind not in ("line", "branch"):
            raise Failure(f"coverage point of unknown type '{kind}'")
        name = source_file(keys.get("f", ""))
        if not name.startswith("rtl/"):
            continue
        comment = keys.get("o")
        if comment not in LINE_KINDS or "l" not in keys:
            raise Failure(f"{name}: coverage point of unknown kind '{comment}'")
        if comment in BRANCH_KINDS:
            arms[(name, int(keys["l"]), keys.get("n", ""), comment)] += count
        for line in parse_span(keys["S"], name) if "S" in keys else ():
            lines[(name, line)] += count

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    missed = defaultdict(list)
    excluded = {}
    for name in sorted({key[0] for key in lines} | {key[0] for key in arms}):
        with open(name, errors="replace") as handle:
            excluded[name] = excluded_lines(rules, name, handle.read().split("\n"))
    dropped = [0, 0]
    for (name, line), count in lines.items():
        if line in excluded[name]:
            dropped[0] += 1
            continue
        per_file[name][1] += 1
        if count:
            per_file[name][0] += 1
        else:
            missed[name].append(line)
    for (name, line, _, _), count in arms.items():
        if line in excluded[name]:
            dropped[1] += 1
            continue
        per_file[name][3] += 1
        if count:
            per_file[name][2] += 1
    for rule in rules:
        if not rule["used"]:
            errors.append(f"{rule['where']}: exclusion matches no line of an instrumented file")

    # report
    total = [0, 0, 0, 0]
    print(f"{'file':40} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for name in sorted(per_file):
        counts = per_file[name]
        total = [a + b for a, b in zip(total, counts)]
        print(f"{name:40} {counts[0]:>7}/{counts[1]:<7} {percent(counts[0], counts[1]):6.1f} "
              f"{counts[2]:>7}/{counts[3]:<7} {percent(counts[2], counts[3]):6.1f}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"{'total':40} {total[0]:>7}/{total[1]:<7} {line_pct:6.1f} "
          f"{total[2]:>7}/{total[3]:<7} {branch_pct:6.1f}")

    print(f"excluded by {len(rules)} rules of {args.exclusions}: {dropped[0]} lines, {dropped[1]} branches")

    with open(os.path.join(args.out, "missed_lines.txt"), "w") as handle:
        for name in sorted(missed):
            handle.write(f"{name} {','.join(str(line) for line in sorted(missed[name]))}\n")

    # points that no valid slot can hit leave the plan's count and must stay at zero
    unreachable = read_unreachable(args.unreachable)
    for name, where in sorted(unreachable.items()):
        if name not in plan:
            errors.append(f"{where}: {name} is not a cover point of the test plan")
        elif plan[name]:
            errors.append(f"{where}: {name} is listed as unreachable but was hit {plan[name]} times")
    counted = {name: count for name, count in plan.items() if name not in unreachable}

    for title, points in (("test plan cover points", counted), ("design cover points", design)):
        hits = sum(1 for count in points.values() if count)
        print(f"{title}: {hits} of {len(points)} hit")
        for name in sorted(points):
            print(f"  {'hit   ' if points[name] else 'missed'} {name} {points[name]}")
    print(f"unreachable cover points of the test plan: {len(unreachable)}")
    for name in sorted(unreachable):
        print(f"  unreachable {name} {plan.get(name, 0)}")
    if not plan:
        errors.append("the database holds no cover point of the test plan")
    missed_points = sum(1 for count in counted.values() if not count)
    if missed_points:
        errors.append(f"{missed_points} cover points of the test plan were not hit")

    if total[1] == 0 or total[3] == 0:
        errors.append("no rtl line or branch in the database")
    if line_pct < LINE_GOAL:
        errors.append(f"line coverage {line_pct:.1f}% is below {LINE_GOAL:.0f}%")
    if branch_pct < BRANCH_GOAL:
        errors.append(f"branch coverage {branch_pct:.1f}% is below {BRANCH_GOAL:.0f}%")
    for error in errors:
        print(f"coverage: {error}")
    if errors:
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
