#!/usr/bin/env python3
"""Planted one-line faults, each run on its own copy of the RTL."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "build", "test", "waiver",
           "result"]

# files of each unit, and the test that is expected to catch its faults
UNITS = {
    "pm_sort": (["umt_pm_sort.sv", "umt_pm_sort_order.sv", "umt_pm_sort_merge.sv"], "unit pm_sort"),
    "ratercv": (["umt_ratercv.sv", "umt_ratercv_order.sv", "umt_ratercv_scram.sv",
                 "umt_ratercv_ybuf.sv"], "unit ratercv"),
    "crc": (["umt_crc.sv", "umt_crc_paths.sv"], "unit crc"),
    "screen": (["umt_screen.sv"], "unit screen"),
    "out": (["umt_out.sv"], "ring_full 25"),
    "llr_in": (["umt_llr_in.sv"], "stream_framing 24"),
    "sched": (["umt_sched.sv", "umt_sched_enum.sv", "umt_sched_merge.sv", "umt_sched_dispatch.sv",
               "umt_sched_close.sv"], "unit sched"),
    "nodes": (["umt_nodes.sv", "umt_nodes_pattern.sv", "umt_nodes_sum.sv", "umt_nodes_least.sv"],
              "unit nodes"),
    "scl_core": (["umt_scl_core.sv", "umt_scl_core_beta.sv", "umt_scl_ctrl.sv", "umt_scl_pe.sv",
                  "umt_scl_pe_chan.sv", "umt_scl_pe_mem.sv", "umt_scl_pe_lanes.sv",
                  "umt_scl_pe_path.sv", "umt_scl_pe_xbar.sv", "umt_psum.sv", "umt_psum_group.sv",
                  "umt_psum_info.sv"],
                 "unit scl_core"),
    "engine": (["umt_engine.sv", "umt_engine_verdict.sv"], "blind_slot 11"),
    "codecfg": (["umt_codecfg.sv"], "unit codecfg"),
    "regs": (["umt_regs.sv", "umt_regs_axil.sv", "umt_regs_status.sv", "umt_regs_tables.sv",
              "umt_regs_desc.sv", "umt_regs_cand.sv", "umt_regs_rnti.sv"],
             "regs_access 21"),
}

# Rows whose change reaches the ports only through a parent module are proved at that
# parent's ports by sby tasks on the mutated copy. The mutated module and every module above
# it up to the parent get a _mutant suffix, and every task must pass.
PARENT_PROOFS = {
    "m48": (["umt_sched_merge", "umt_sched"], "umt_sched_busy.sby", ["prove", "cover"]),
}

# the model of every mutant testbench is compiled at -O0, because its build takes far longer
# than its test
SIM_OPT = "-O0"

OPERATORS = ["invert_cond", "eq_ne", "relation", "off_by_one", "and_or", "drop_term",
             "stuck_0", "stuck_1"]

# words of a target name that mark control state, handshakes and counters
CONTROL_WORDS = {
    "state", "valid", "ready", "fire", "busy", "done", "start", "count", "cnt", "idx",
    "index", "ptr", "last", "phase", "step", "sel", "gnt", "grant", "req", "pop", "push",
    "full", "empty", "abort", "stall", "enable", "en", "we", "beat", "pending", "wait",
    "run", "active", "issue", "issued", "mark", "marks", "pass", "open", "take", "accept",
    "clear", "flip", "commit", "armed", "outstanding", "xfer", "sent", "cycle",
    "level", "round", "slot", "hunt", "drop", "stage", "go", "next", "visit"}

SKIP_START = ("//", "`", "localparam", "parameter", "typedef", "import", "module", "input",
              "output", "logic", "wire", "function", "task", "return", "for (genvar", ".",
              "end", "begin", "default", "case", "unique", "always", "initial", "automatic",
              "int ", "genvar")

ASSIGN = re.compile(r"^(?P<lhs>(assign\s+)?[A-Za-z_][\w.\[\]:+\-\s']*?)\s*"
                    r"(?P<op><=|=|\|=|&=|\^=)\s*(?P<rhs>.+);$")
IF_LINE = re.compile(r"^(?P<head>(end\s+else\s+)?(else\s+)?if\s*)\((?P<cond>.*)\)"
                     r"(?P<tail>\s*begin|\s+[^;]+;)$")
FOR_LINE = re.compile(r"^for\s*\(.*;.*;.*\)\s*begin$")
RELATION = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])")
SIZED = re.compile(r"(?<![\w$])(\d+)'([dbh])([0-9a-fA-F_]+)")
PLAIN = re.compile(r"(?<![\w'$.\[:])(\d+)(?![\w'.])")
LITERAL = re.compile(r"'[01]|\d+|\d+'[bdh][0-9a-fA-F_]+")
OPERAND = r"(!?~?[A-Za-z_][\w.]*(\[[^\[\]]*\])*|\d+'[bdh][0-9a-fA-F_]+)"
DROP = re.compile(r"\s(&&|\|\||\+|-|\^|\||&)\s" + OPERAND + r"(?=\s*[;)])")


def statement(text):
    """Split a line into (kind, prefix, expression, suffix) or None."""
    body = text.strip()
    if not body or body.startswith(SKIP_START) or "//" in body:
        return None
    match = IF_LINE.match(body)
    if match:
        return ("if", match.group("head") + "(", match.group("cond"), ")" + match.group("tail"))
    if FOR_LINE.match(body):
        head, cond, tail = body.split(";", 2)
        return ("for", head + ";", cond, ";" + tail)
    match = ASSIGN.match(body)
    # a constant default at the top of a combinational block is nearly always overwritten
    if match and match.group("op") == "=" and LITERAL.fullmatch(match.group("rhs").strip()):
        return None
    if match and "(" not in match.group("lhs"):
        return ("assign", body[:match.start("rhs")], match.group("rhs"), ";")
    return None


def mutate(operator, kind, expression):
    if operator == "invert_cond":
        if kind == "if":
            return "!(" + expression + ")"
        return None
    if operator == "eq_ne":
        for old, new in (("==", "!="), ("!=", "==")):
            if old in expression:
                return expression.replace(old, new, 1)
        return None
    if operator == "relation":
        match = RELATION.search(expression)
        if not match:
            return None
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return expression[:match.start()] + swap + expression[match.end():]
    if operator == "off_by_one":
        match = SIZED.search(expression)
        if match and int(match.group(1)) > 1:
            width, radix, digits = int(match.group(1)), match.group(2), match.group(3)
            value = int(digits.replace("_", ""), {"d": 10, "b": 2, "h": 16}[radix])
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = f"{width}'d{value}"
            return expression[:match.start()] + text + expression[match.end():]
        match = PLAIN.search(expression)
        if match:
            value = int(match.group(1)) + 1
            return expression[:match.start()] + str(value) + expression[match.end():]
        return None
    if operator == "and_or":
        for old, new in (("&&", "||"), ("||", "&&"), (" & ", " | "), (" | ", " & ")):
            if old in expression:
                return expression.replace(old, new, 1)
        return None
    if operator == "drop_term":
        match = DROP.search(expression)
        if match:
            return expression[:match.start()] + expression[match.end():]
        return None
    if operator in ("stuck_0", "stuck_1") and kind == "assign":
        value = "'0" if operator == "stuck_0" else "'1"
        literal = expression.strip()
        # an enum target takes no '0 or '1 without a cast, so the copy would not build
        if re.fullmatch(r"[A-Z][A-Z0-9_]*", literal):
            return None
        if re.fullmatch(r"'0|0|\d+'[bdh]0+", literal) and operator == "stuck_0":
            return None
        if re.fullmatch(r"'1|1'b1", literal) and operator == "stuck_1":
            return None
        return value
    return None


def classify(kind, prefix):
    if kind in ("if", "for"):
        return "control"
    name = prefix.replace("assign", "").split("<=")[0].split("=")[0].split(":")[-1]
    name = re.sub(r"\[[^\]]*\]", "", name)
    words = {word.rstrip("0123456789") for word in re.split(r"[^A-Za-z0-9]+", name.lower())}
    handshake = any(word.endswith(("valid", "ready")) for word in words)
    return "control" if handshake or words & CONTROL_WORDS else "datapath"


def candidates(unit, file_name):
    """Every line of a file that one operator can change, with its fault."""
    path = ROOT / "rtl" / file_name
    lines = path.read_text().splitlines()
    in_body = False
    reset_depth = 0
    in_checker = False
    result = []
    for number, text in enumerate(lines, 1):
        if not in_body:
            in_body = text.strip() == ");"
            continue

        # reset branches and checker code are left alone
        body = text.strip()
        if body.startswith(("`ifndef UMT_ASSERT_OFF", "`ifndef SYNTHESIS")):
            in_checker = True
        if in_checker:
            in_checker = not body.startswith("`endif")
            continue
        if reset_depth:
            reset_depth -= len(re.findall(r"\bend\b", body))
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", body))
            else:
                reset_depth = 0
            continue
        if re.match(r"if \(!rst_ni\) begin$", body):
            reset_depth = 1
            continue

        parsed = statement(text)
        if not parsed:
            continue
        kind, prefix, expression, suffix = parsed
        usable = []
        for operator in OPERATORS:
            changed = mutate(operator, kind, expression)
            if changed is not None and changed != expression:
                usable.append((operator, changed))
        if not usable:
            continue
        # stuck-at only where no other operator applies
        preferred = [entry for entry in usable if not entry[0].startswith("stuck")]
        usable = preferred or usable
        operator, changed = usable[number % len(usable)]
        indent = text[:len(text) - len(text.lstrip())]
        new = indent + prefix + changed + suffix
        result.append({"unit": unit, "file": "rtl/" + file_name, "line": str(number),
                       "class": classify(kind, prefix), "operator": operator,
                       "old": text.strip(), "new": new.strip()})
    return result


def random_file(seed, path):
    """A fixed byte stream for shuf --random-source, so a draw can be repeated."""
    with open(path, "wb") as out:
        for block in range(4096):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(items, seed, scratch):
    source = scratch / f"random_{seed}.bin"
    random_file(seed, source)
    keys = "\n".join(f"{item['file']}:{item['line']}" for item in items) + "\n"
    out = subprocess.run(["shuf", f"--random-source={source}"], input=keys, text=True,
                         capture_output=True, check=True).stdout.split()
    index = {f"{item['file']}:{item['line']}": item for item in items}
    return [index[key] for key in out]


def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: unparsed table line: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def changed_lines(revision, file_name):
    """Line numbers of a file that were added or changed since a revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl/" + file_name], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    scratch = Path(args.build_dir).resolve() / "mutants"
    scratch.mkdir(parents=True, exist_ok=True)

    pool = []
    for unit in args.units:
        if unit not in UNITS:
            sys.exit(f"mutants: unknown unit {unit}")
        for file_name in UNITS[unit][0]:
            changed = changed_lines(args.since, file_name) if args.since else None
            pool += [item for item in candidates(unit, file_name)
                     if (item["file"], item["line"]) not in taken
                     and (changed is None or int(item["line"]) in changed)]

    # a draw of one class restores the balance after rows of the other class left the table
    kinds = [args.kind] if args.kind else ["control", "datapath"]
    picked = []
    for number, kind in enumerate(kinds):
        share = (args.count + len(kinds) - 1 - number) // len(kinds)
        items = [item for item in pool if item["class"] == kind]
        picked += shuffled(items, f"{args.seed}:{kind}", scratch)[:share]

    lines = []
    if not TABLE.exists():
        lines.append("id\t" + "\t".join(COLUMNS[1:]))
    only = f", {args.kind} only" if args.kind else ""
    only += f", lines changed since {args.since}" if args.since else ""
    lines.append(f"# draw seed {args.seed}{only}: {' '.join(args.units)}")
    for item in picked:
        test = UNITS[item["unit"]][1]
        row = [f"m{next_id:02d}", item["unit"], item["file"], item["line"], item["class"],
               item["operator"], item["old"], item["new"], "small", test, "", "not run"]
        lines.append("\t".join(row))
        next_id += 1
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "a") as out:
        out.write("\n".join(lines) + "\n")
    for text in lines[1:] if lines[0].startswith("id") else lines:
        print(text)


def apply(row, rtl):
    """Apply one row to a copy of rtl/. Returns (line number, None) or (None, reason)."""
    path = rtl / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        found = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return None, "gone"
        number = found[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return number, None


def same_tree(first, second):
    """True when two folders hold the same files with the same bytes."""
    def files(root):
        return {path.relative_to(root): path for path in root.rglob("*") if path.is_file()}
    left, right = files(first), files(second)
    return left.keys() == right.keys() and all(
        left[name].read_bytes() == right[name].read_bytes() for name in left)


def workspace(place, keep=False):
    """A tree that holds its own rtl/ and links the rest of the project.

    With keep, a tree whose rtl/ still equals the project's is kept with its build, and
    the testbench build below decides for itself whether anything has to be rebuilt.
    """
    if not re.search(r"^SIM_OPT \?=", (ROOT / "Makefile").read_text(), re.MULTILINE):
        sys.exit("mutants: the Makefile has no SIM_OPT setting")
    if (keep and (place / "rtl").is_dir() and same_tree(place / "rtl", ROOT / "rtl")
            and (place / "Makefile").is_symlink()):
        return place
    if place.exists():
        shutil.rmtree(place)
    place.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", place / "rtl")
    for name in ("Makefile", "dv", "syn", "sw", "formal"):
        if (ROOT / name).exists():
            (place / name).symlink_to(ROOT / name)
    return place


def seed_runtime(place, reference, build_name, test):
    """Copy the Verilator runtime objects of the reference build, which no mutant changes."""
    words = test.split()
    folder = Path("build") / build_name / ("unit/" + words[1] if words[0] == "unit" else "tb")
    source = reference / folder
    if not source.is_dir():
        return
    (place / folder).mkdir(parents=True, exist_ok=True)
    for path in source.glob("verilated*.[od]"):
        shutil.copy2(path, place / folder / path.name)


def run_test(place, build_name, test, timeout, jobs, log):
    """Build and run a test in a workspace with the test runner.

    Returns (verdict, detail, build seconds, run seconds).
    """
    words = test.split()
    if words[0] == "unit":
        arguments = ["unit", words[1], "1"]
        run_name = f"unit_{words[1]}_1"
        bench = f"unit_{words[1]}"
    else:
        arguments = ["test", words[0], words[1]]
        run_name = f"{words[0]}_{words[1]}"
        bench = "tb"
    out = place / "build" / build_name
    # the settings go in the environment, because Verilator calls MAKE, and the make flags
    # of an outer make would override them
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "COV_DIR")}
    environment.update(BUILD=build_name, OUT=str(out), JOBS=str(jobs), SHARDS="1", MAKE="make",
                       TEST_TIMEOUT=str(timeout), SIM_OPT=SIM_OPT, BUILD_DIR="build")
    result = subprocess.run(["dv/scripts/run_tests.sh", *arguments], cwd=place, env=environment,
                            capture_output=True, text=True, stdin=subprocess.DEVNULL)

    # the runner's own log files and times
    logs = out / "logs"
    seconds = {}
    if (logs / "times.txt").exists():
        for text in (logs / "times.txt").read_text().splitlines():
            name, _, value = text.rpartition(" ")
            seconds[name] = float(value)
    run_log = logs / f"{run_name}.log"
    with open(log, "a") as handle:
        handle.write(result.stdout + result.stderr)
        for path in (logs / f"{bench}_build.log", run_log):
            if path.exists():
                handle.write(f"\n{path.name}:\n" + path.read_text(errors="replace"))
    times = (seconds.get(f"build {bench}", 0.0), seconds.get(f"run {run_name}", 0.0))

    verdicts = re.findall(r"^(PASS|FAIL|KNOWN FAIL) [^:\n]*(?:: (.*))?$", result.stdout, re.MULTILINE)
    if not verdicts:
        return ("crash", f"the test runner gave no verdict (exit code {result.returncode})") + times
    outcome, reason = verdicts[-1]
    if outcome == "PASS":
        return judge(run_log.read_text(errors="replace"), 0) + times
    if "build failed" in reason:
        return ("no-build", "see " + Path(log).name) + times
    if reason.startswith("timed out"):
        return ("timeout", f"stopped after {timeout} s") + times
    text = run_log.read_text(errors="replace") if run_log.exists() else ""
    return judge(text, 1) + times


def judge(text, returncode):
    """Verdict of a finished run from its log and exit code.

    A run fails only by a test's FAILED line or an assertion. Any other ending, such as a
    crash or an exit without a result line, is no verdict on the design.
    """
    lines = [line for line in text.splitlines() if re.match(r"TEST \S+ (PASSED|FAILED)", line)]
    failed = [line for line in lines if " FAILED" in line]
    first_error = re.search(r"^(?:\[\d+\] )?%Error: (.*)$", text, re.MULTILINE)
    assertion = re.search(r"Assertion failed in (\S+?):", text)

    # the top-level testbench counts assertion errors and names the first one only by
    # pointing at it, so that line becomes the detail
    if failed:
        detail = failed[0].split(": ", 1)[-1]
        if "first %Error line" in detail and first_error:
            named = re.search(r"Assertion failed in (\S+?):", first_error.group(1))
            cause = f"assertion {named.group(1)} failed" if named else first_error.group(1)
            detail = f"{cause} ({detail.split(', the first %Error line')[0]})"
        return "failed", detail
    if assertion:
        return "failed", f"assertion {assertion.group(1)} failed"
    if len(lines) == 1 and returncode == 0:
        return "passed", lines[0]
    errors = [line for line in text.splitlines() if line.startswith(("%Error", "%Fatal"))]
    cause = f": {errors[0]}" if errors else ""
    return "crash", f"exit code {returncode} with {len(lines)} result lines{cause}"


def run(args):
    rows = read_table()
    if args.unit_benches or args.one_per_unit:
        rows = [row for row in rows if row["test"].startswith("unit ")]
    # a row joins the CI set once the table records its kill
    if args.one_per_unit:
        first = {}
        for row in rows:
            if row["result"].startswith("killed"):
                first.setdefault(row["unit"], row)
        rows = list(first.values())
    if args.ids:
        wanted = set(args.ids)
        rows = [row for row in rows if row["id"] in wanted]
        missing = wanted - {row["id"] for row in rows}
        if missing:
            sys.exit(f"mutants: no row {' '.join(sorted(missing))}")
    if not rows:
        sys.exit("mutants: the table has no rows")
    base = Path(args.build_dir).resolve() / "mutants"
    base.mkdir(parents=True, exist_ok=True)

    # every named test must pass on the unchanged RTL first, one workspace per testbench
    reference = {}

    def bench(row):
        return (row["build"], row["test"] if row["test"].startswith("unit ") else "tb")

    def reference_place(group):
        return base / "work" / f"ref_{group[0]}_{group[1].replace(' ', '_')}"

    def reference_runs(group):
        build_name = group[0]
        place = workspace(reference_place(group), keep=True)
        tests = sorted({row["test"] for row in rows if bench(row) == group})
        results = []
        for test in tests:
            slug = f"ref_{build_name}_{test.replace(' ', '_')}"
            log = base / f"{slug}.log"
            log.write_text("")
            results.append((build_name, test) + run_test(place, build_name, test, args.timeout,
                                                         args.build_jobs, log))
        return results

    def mutant_run(row):
        key = (row["build"], row["test"])
        if reference[key][0] != "passed":
            return row, "error", "test fails on the unchanged RTL", 0.0, None
        place = workspace(base / "work" / row["id"])
        number, reason = apply(row, place / "rtl")
        if reason:
            shutil.rmtree(place)
            return row, reason, "old text not found in " + row["file"], 0.0, None
        log = base / f"{row['id']}.log"
        log.write_text("")
        start = time.monotonic()
        seed_runtime(place, reference_place(bench(row)), row["build"], row["test"])
        # a mutant may run four times as long as the unchanged RTL before it is stopped
        limit = max(300, int(4 * reference[key][1]))
        verdict, detail, _, _ = run_test(place, row["build"], row["test"], limit, args.build_jobs, log)
        shutil.rmtree(place, ignore_errors=True)
        verdict = {"failed": "killed", "passed": "survived"}.get(verdict, verdict)
        return row, verdict, detail, time.monotonic() - start, number

    def report(row, verdict, detail, seconds, number):
        moved = "" if number in (None, int(row["line"])) else f" (now line {number})"
        waived = verdict == "survived" and row["waiver"]
        proved = waived and "proves" in row["waiver"]
        shown = "survived, proved equivalent" if proved else "survived, waived" if waived else verdict
        counts[shown] = counts.get(shown, 0) + 1
        text = (f"{row['id']} {row['unit']} {row['file']}:{row['line']}{moved} "
                f"{row['test']} ({row['build']}): {shown} in {seconds:.0f} s")
        if verdict != "survived":
            text += f": {detail}"
        print(text, flush=True)
        lines.append(f"{row['id']}\t{shown}\t{seconds:.0f}\t{detail}")
        if verdict != "killed" and not waived:
            bad.append(row["id"])

    # a row starts as soon as the reference run of its testbench has passed
    counts = {}
    bad = []
    lines = []
    groups = sorted({bench(row) for row in rows}, key=lambda group: group[1] != "tb")
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        waiting = {pool.submit(reference_runs, group): group for group in groups}
        started = []
        for future in concurrent.futures.as_completed(waiting):
            for build_name, test, verdict, detail, build_time, run_time in future.result():
                reference[(build_name, test)] = (verdict, run_time)
                print(f"reference {build_name} {test}: {verdict}, build {build_time:.0f} s, "
                      f"run {run_time:.0f} s" + ("" if verdict == "passed" else f" ({detail})"),
                      flush=True)
            started += [pool.submit(mutant_run, row) for row in rows
                        if bench(row) == waiting[future]]
        for future in concurrent.futures.as_completed(started):
            report(*future.result())
    lines.sort()
    (base / "results.tsv").write_text("\n".join(lines) + "\n")

    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} run, {summary}")
    if bad:
        print(f"mutants: not killed: {' '.join(bad)}")
        return 1
    return 0


def prove_parent(name, row, place):
    """Run the sby tasks of a row on its mutated copy. Returns (status, line, seconds)."""
    modules, sby_file, tasks = PARENT_PROOFS[name]
    work = place / "work"
    shutil.copytree(ROOT / "rtl", work)
    number, reason = apply(row, work)
    if reason:
        print(f"{name}: {reason}, old text not found in {row['file']}")
        return "ERROR", None, 0.0
    if Path(row["file"]).stem != modules[0]:
        print(f"{name}: {row['file']} does not hold {modules[0]}")
        return "ERROR", number, 0.0

    # each renamed module sits in a file of its own name
    pattern = re.compile(r"\b(" + "|".join(modules) + r")\b")
    (place / "mutant").mkdir()
    for module in modules:
        text = (work / f"{module}.sv").read_text()
        renamed = pattern.sub(lambda match: match.group(1) + "_mutant", text)
        if not re.search(rf"^module {module}_mutant\b", renamed, re.MULTILINE):
            print(f"{name}: module {module} not found in rtl/{module}.sv")
            return "ERROR", number, 0.0
        (place / "mutant" / f"{module}_mutant.sv").write_text(renamed)
    shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", place / "rtl")
    shutil.copytree(ROOT / "formal", place / "formal")

    status = "PASS"
    start = time.monotonic()
    for task in tasks:
        log = place / f"{task}.log"
        try:
            with open(log, "w") as out:
                subprocess.run(["sby", "-f", "-d", str(place / task), sby_file, task],
                               cwd=place / "formal", stdout=out, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL)
        except OSError as error:
            print(f"{name}: sby did not start: {error}")
            return "ERROR", number, time.monotonic() - start
        found = re.findall(r"DONE \(([A-Z]+), rc=(\d+)\)", log.read_text(errors="replace"))
        result = found[-1][0] if found else "ERROR"
        if result == "PASS" and found[-1][1] != "0":
            result = "ERROR"
        print(f"{name} {sby_file} {task}: {result}", flush=True)
        if result != "PASS" and status == "PASS":
            status = result
    return status, number, time.monotonic() - start


def prove(args):
    """Equivalence of each row's copy with the unchanged RTL, by eqy on the row's module or
    by the sby tasks of PARENT_PROOFS at a parent module's ports."""
    rows = {row["id"]: row for row in read_table()}
    missing = [name for name in args.ids if name not in rows]
    if missing:
        sys.exit(f"mutants: no row {' '.join(missing)}")
    sources = [text.strip() for text in (ROOT / "rtl" / "umt_large.f").read_text().splitlines()
               if re.match(r"[^+-].*\.s?v$", text.strip())]
    failed = []
    for name in args.ids:
        row = rows[name]
        place = Path(args.build_dir).resolve() / "mutants" / "prove" / name
        if place.exists():
            shutil.rmtree(place)
        place.mkdir(parents=True)
        if name in PARENT_PROOFS:
            status, number, seconds = prove_parent(name, row, place)
            top = PARENT_PROOFS[name][0][-1]
            print(f"{name} {row['file']}:{number} ({top}): sby {status} in {seconds:.0f} s",
                  flush=True)
            if status != "PASS":
                failed.append(name)
            continue
        for side in ("gold", "gate"):
            (place / side).mkdir(parents=True)
            shutil.copytree(ROOT / "rtl", place / side / "rtl")
        number, reason = apply(row, place / "gate" / "rtl")
        if reason:
            print(f"{name}: {reason}, old text not found in {row['file']}")
            failed.append(name)
            continue

        # the row's own module is the top, elaborated as synthesis sees it
        top = Path(row["file"]).stem
        defines = "-D SYNTHESIS" + (" -D UMT_BUILD_SMALL" if row["build"] == "small" else "")
        config = []
        for side in ("gold", "gate"):
            files = " ".join(str(place / side / source) for source in sources)
            config += [f"[{side}]",
                       f"read_slang {defines} -I {place / side / 'rtl'} {files} --top {top} "
                       "--unroll-limit 1000000",
                       f"prep -top {top}", "memory_map", ""]
        config += ["[strategy sat]", "use sat", f"depth {args.depth}", ""]
        (place / f"{name}.eqy").write_text("\n".join(config))
        log = place / "eqy.log"
        start = time.monotonic()
        with open(log, "w") as out:
            result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", str(place / "eqy"),
                                     str(place / f"{name}.eqy")], cwd=place, stdout=out,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
        seconds = time.monotonic() - start
        status = "ERROR"
        for verdict in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT"):
            if (place / "eqy" / verdict).exists():
                status = verdict
        if result.returncode != 0 and status == "PASS":
            status = "ERROR"
        print(f"{name} {row['file']}:{number} ({top}): eqy {status} in {seconds:.0f} s", flush=True)
        if status != "PASS":
            failed.append(name)
    if failed:
        print(f"mutants: not proved equivalent: {' '.join(failed)}")
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.environ.get("BUILD_DIR", "build"))
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--seed", required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--class", dest="kind", choices=["control", "datapath"])
    drawing.add_argument("--since", help="only lines added or changed since this revision")
    drawing.add_argument("units", nargs="+")
    running = commands.add_parser("run")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--build-jobs", type=int, default=1)
    running.add_argument("--timeout", type=int, default=3600)
    running.add_argument("--unit-benches", action="store_true",
                         help="only the rows whose test is a unit testbench")
    running.add_argument("--one-per-unit", action="store_true",
                         help="only the first killed row of each unit whose test is a unit "
                         "testbench")
    running.add_argument("ids", nargs="*")
    proving = commands.add_parser("prove")
    proving.add_argument("--jobs", type=int, default=2)
    proving.add_argument("--depth", type=int, default=5)
    proving.add_argument("ids", nargs="+")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prove":
        return prove(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
