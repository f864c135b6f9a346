#!/usr/bin/env python3
import argparse
import re
import sys

# spec fields that the register header leaves out on purpose
EXCEPTIONS = {
    ("ABORT_COUNT", "ABORT records queued"):
        "the count is read as the whole register, whose other bits read 0",
    ("OVERRUN_COUNT", "overrun slots"):
        "the count is read as the whole register, whose other bits read 0",
}

# spec field labels that do not name their header field
REGISTER_NAMES = {
    ("BUILD", "cells/2"): ["UMT_BUILD_CELLS_HALF"],
    ("BUILD", "PEs per path"): ["UMT_BUILD_PES"],
    ("BUILD", "descriptors"): ["UMT_BUILD_DESCS"],
    ("BUILD", "candidates/4"): ["UMT_BUILD_CANDS_QUARTER"],
    ("SLOT", "slot counter"): ["UMT_SLOT_COUNT"],
    ("COMMIT", "target slot"): ["UMT_COMMIT_SLOT"],
    ("COMMIT", "target"): ["UMT_COMMIT_SLOT"],
    ("CORESET_COMMIT", "first slot"): ["UMT_COMMIT_SLOT"],
    ("CORESET_COMMIT", "armed"): ["UMT_COMMIT_ARMED"],
    ("CORESET_COMMIT", "slot"): ["UMT_COMMIT_SLOT"],
    ("TABLE_STATUS", "commit armed"): ["UMT_TABLE_STATUS_ARMED"],
    ("TABLE_STATUS", "pending valid"): ["UMT_TABLE_STATUS_PENDING"],
    ("TABLE_STATUS", "CORESET commit armed"): ["UMT_TABLE_STATUS_CORESET_ARMED"],
    ("TABLE_STATUS", "active valid"): ["UMT_TABLE_STATUS_ACTIVE"],
    ("TABLE_STATUS", "pending slot"): ["UMT_TABLE_STATUS_PENDING_SLOT"],
    ("ERR_FIRST", "first error code"): ["UMT_ERR_FIRST_CODE"],
    ("IRQ_STATUS", "SLOT_END written"): ["UMT_IRQ_SLOT_END"],
    ("IRQ_STATUS", "ring fill at or above RING_IRQ_FILL"): ["UMT_IRQ_RING_FILL"],
    ("IRQ_STATUS", "any error"): ["UMT_IRQ_ERROR"],
    ("IRQ_ENABLE", "enables of IRQ_STATUS"):
        ["UMT_IRQ_SLOT_END", "UMT_IRQ_RING_FILL", "UMT_IRQ_ERROR"],
    ("RING_BASE_LO", "base address bits 31:5"): ["UMT_RING_BASE_LO"],
    ("RING_BASE_HI", "base address bits 39:32"): ["UMT_RING_BASE_HI"],
    ("RING_SIZE", "log2 of the ring size in records"): ["UMT_RING_SIZE_LOG2"],
    ("RING_WR_IDX", "write index"): ["UMT_RING_IDX"],
    ("RING_RD_IDX", "read index"): ["UMT_RING_IDX"],
    ("RING_IRQ_FILL", "fill threshold"): ["UMT_RING_IDX"],
    ("RING_ERR_IDX", "first failing ring index"): ["UMT_RING_IDX"],
    ("RING_ERR_IDX", "valid"): ["UMT_RING_ERR_VALID"],
    ("RING_ISSUE_IDX", "issue index"): ["UMT_RING_IDX"],
    ("RNTI_SET", "RNTI mask"): ["UMT_RNTI_SET_MASK"],
}

REGISTER_PREFIX = {
    "SCREEN_THRESH": "UMT_SCREEN",
    "SCREEN_QUALITY": "UMT_SCREEN",
    "CORESET_CFG0": "UMT_CORESET",
    "CORESET_CFG1": "UMT_CORESET",
    "DESC0": "UMT_DESC",
    "DESC1": "UMT_DESC",
    "DESC2": "UMT_DESC",
    "DESC3": "UMT_DESC",
}

RECORD_NAMES = {
    ("DCI", "RNTI index"): "UMT_DCI_RNTI_IDX",
    ("DCI", "RNTI value"): "UMT_DCI_RNTI",
    ("DCI", "reported metric"): "UMT_DCI_METRIC",
    ("DCI", "reliability figure"): "UMT_DCI_RELIABILITY",
    ("DCI", "saturated fraction"): "UMT_DCI_SAT_FRAC",
    ("DCI", "a CCE of the candidate is all-zero"): "UMT_DCI_CCE_ZERO",
    ("DCI", "a CCE of the candidate is saturated"): "UMT_DCI_CCE_SAT",
    ("DTX", "smallest reported metric"): "UMT_DTX_METRIC",
    ("DTX", "an RNTI of the mask matched the CRC"): "UMT_DTX_CRC_MATCH",
    ("DTX", "failed screen tests"): "UMT_DTX_FAIL",
    ("SKIP", "size select"): "UMT_SKIP_SIZE_SEL",
    ("SKIP", "candidate index"): "UMT_SKIP_CAND_IDX",
    ("SKIP", "v of a PBCH pair"): "UMT_SKIP_V",
    ("ABORT", "RNTI mask"): "UMT_ABORT_RNTI_MASK",
    ("ABORT", "v of a PBCH decode"): "UMT_ABORT_V",
    ("PBCH", "reported metric"): "UMT_PBCH_METRIC",
    ("PBCH", "failed screen tests"): "UMT_PBCH_FAIL",
    ("PBCH", "saturated fraction"): "UMT_PBCH_SAT_FRAC",
    ("PBCH", "a CCE of the candidate is all-zero"): "UMT_PBCH_CCE_ZERO",
    ("PBCH", "a CCE of the candidate is saturated"): "UMT_PBCH_CCE_SAT",
    ("PBCH", "reliability figure"): "UMT_PBCH_RELIABILITY",
    ("PBCH", "payload a'_0 to a'_31 of TS 38.212 clause 7.1.3"): "UMT_PBCH_PAYLOAD",
    ("SLOT_END", "overrun slots since the previous SLOT_END was queued"):
        "UMT_SLOT_END_OVERRUN",
}

# code names of the specification that the header spells otherwise
CODE_NAMES = {
    "never dispatched": "QUEUED",
}

IDENTIFIER = re.compile(r"^[A-Za-z][A-Za-z0-9_]*$")
BITS = re.compile(r"^(\d+)(?::(\d+))?$")


def bit_span(bits):
    """(high, low) of a bit or bit range such as 31 or 15:8, or None."""
    match = BITS.match(bits)
    if not match:
        return None
    high = int(match.group(1))
    return high, int(match.group(2)) if match.group(2) else high


class Checker:
    def __init__(self, header):
        self.errors = []
        self.defines = {}
        self.offsets = {}
        self.claimed = set()
        self.excepted = set()
        self.read_header(header)

    def fail(self, text):
        self.errors.append(text)

    # header

    def read_header(self, path):
        with open(path) as handle:
            text = handle.read()
        for match in re.finditer(r"^#define\s+(UMT_\w+)(\([a-z]\))?\s+(.*)$", text, re.M):
            name, argument, body = match.groups()
            body = body.strip()
            if argument:
                offset = re.fullmatch(r"\(\s*(0x[0-9A-Fa-f]+)u\s*\+\s*(\d+)u\s*\*.*\)", body)
                if offset:
                    self.offsets[name] = (int(offset.group(1), 16), int(offset.group(2)))
                continue
            literal = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", body)
            if literal:
                self.defines[name] = int(literal.group(1), 0)
            elif re.fullmatch(r"UMT_\w+", body):
                self.defines[name] = body

    def value(self, name):
        value = self.defines.get(name)
        while isinstance(value, str):
            value = self.defines.get(value)
        return value

    def field(self, name, kind):
        low = self.value(name + ("_LSB" if kind == "record" else "_SHIFT"))
        width = self.value(name + "_WIDTH")
        if low is None or width is None:
            return None
        return low, width

    # comparisons

    def compare_field(self, where, spec_range, names, kind):
        high, low = spec_range
        position = low
        for name in names:
            found = self.field(name, kind)
            if found is None:
                self.fail(f"{where}: bits {high}:{low} in the specification, no {name} in the header")
                return
            self.claimed.add(name)
            header_low, width = found
            if header_low != position:
                self.fail(f"{where}: {name} starts at bit {header_low}, the specification at {position}")
            position = header_low + width
        if position - 1 != high:
            self.fail(f"{where}: {'+'.join(names)} ends at bit {position - 1}, "
                      f"the specification at {high}")

    def compare_constant(self, where, name, expected):
        found = self.value(name)
        self.claimed.add(name)
        if found is None:
            self.fail(f"{where}: {name} is missing from the header, the specification gives {expected}")
        elif found != expected:
            shown = [hex(value) if isinstance(value, int) and value > 255 else value
                     for value in (found, expected)]
            self.fail(f"{where}: {name} is {shown[0]} in the header, {shown[1]} in the specification")

    def compare_codes(self, where, prefix, text, shifted=False):
        entries = re.findall(r"(\d+)\s+([A-Za-z][A-Za-z_ ]*?)(?=,|$)", text)
        if not entries:
            self.fail(f"{where}: no codes in '{text}'")
        for code, label in entries:
            label = CODE_NAMES.get(label.strip(), label.strip())
            name = prefix + label.upper().replace(" ", "_")
            self.compare_constant(where, name, (1 << int(code)) if shifted else int(code))

    def compare_bit_list(self, where, prefix, text):
        for bit, label in enumerate(part.strip() for part in text.split(",")):
            if not IDENTIFIER.match(label):
                self.fail(f"{where}: unparsed bit name '{label}'")
                continue
            self.compare_constant(where, prefix + label.upper(), 1 << bit)

    # tables of the specification

    @staticmethod
    def tables(lines):
        """Simple tables as lists of rows, each row a list of cells, continuation lines joined."""
        found = []
        index = 0
        while index < len(lines):
            if not re.fullmatch(r"=+( +=+)+", lines[index].rstrip()):
                index += 1
                continue
            border = lines[index].rstrip()
            starts = [match.start() for match in re.finditer(r"=+", border)]

            def split(line):
                cells = []
                for column, start in enumerate(starts):
                    end = starts[column + 1] if column + 1 < len(starts) else None
                    cells.append(line[start:end].strip() if end else line[start:].strip())
                return cells

            heading = split(lines[index + 1])
            rows = []
            row_lines = []
            index += 3
            while index < len(lines) and lines[index].rstrip() != border:
                line = lines[index]
                if line.strip():
                    cells = split(line)
                    if rows and not cells[0]:
                        rows[-1] = [" ".join(filter(None, pair)) for pair in zip(rows[-1], cells)]
                        row_lines[-1].append(index + 1)
                    else:
                        rows.append(cells)
                        row_lines.append([index + 1])
                index += 1
            found.append((heading, rows, row_lines))
            index += 1
        return found

    def check_registers(self, rows, row_lines):
        for cells, line in zip(rows, row_lines):
            offset_text, register, _access, fields = cells
            where = f"line {line[0]} {register}"
            array = re.fullmatch(r"(\w+)\[([a-z])\]", register)
            offset = re.fullmatch(r"0x([0-9A-F]+)(?:\+(\d+)([a-z]))?", offset_text)
            if not offset or (array is None) != (offset.group(2) is None):
                self.fail(f"{where}: unparsed offset '{offset_text}'")
                continue
            name = array.group(1) if array else register
            base = int(offset.group(1), 16)
            if array:
                header = self.offsets.get("UMT_" + name)
                if header != (base, int(offset.group(2))):
                    self.fail(f"{where}: header window UMT_{name} is {header}, the specification "
                              f"{hex(base)} + {offset.group(2)}{array.group(2)}")
            else:
                self.compare_constant(where, "UMT_" + name, base)
            self.check_register_fields(where, name, fields)

    def check_register_fields(self, where, register, text):
        if register == "ID":
            self.compare_constant(where, "UMT_ID_VALUE", int(text, 0))
            return
        if register == "ERR_STATUS":
            if not text.startswith("one sticky bit per error"):
                self.fail(f"{where}: unparsed fields '{text}'")
            return
        segments = re.split(r"\[(\d+)(?::(\d+))?\]", text)
        if len(segments) < 4:
            self.fail(f"{where}: unparsed fields '{text}'")
            return
        for index in range(1, len(segments), 3):
            high = int(segments[index])
            low = int(segments[index + 1]) if segments[index + 1] else high
            body = segments[index + 2]
            label = re.split(r"[,(.;]", body)[0].strip()
            key = (register, label)
            if key in EXCEPTIONS:
                self.excepted.add(key)
                continue
            names = REGISTER_NAMES.get(key)
            if names is None and IDENTIFIER.match(label):
                names = [REGISTER_PREFIX.get(register, "UMT_" + register) + "_" + label.upper()]
            if names is None:
                self.fail(f"{where}: unparsed field '[{high}:{low}] {label}'")
                continue
            self.compare_field(f"{where} {label}", (high, low), names, "register")
            reset = re.search(r"reset (\d+)", body)
            if len(names) == 1 and (reset or self.value(names[0] + "_RESET") is not None):
                self.compare_constant(f"{where} {label} reset", names[0] + "_RESET",
                                      int(reset.group(1)) if reset else None)
            span = re.search(r"(\d+) to (\d+)", body)
            if len(names) == 1 and self.value(names[0] + "_MIN") is not None:
                self.compare_constant(f"{where} {label} minimum", names[0] + "_MIN",
                                      int(span.group(1)) if span else None)
                self.compare_constant(f"{where} {label} maximum", names[0] + "_MAX",
                                      int(span.group(2)) if span else None)
            if register == "CAND" and label == "AL":
                levels = re.search(r"\((\d+) to (\d+) for AL(\d+) to AL(\d+)\)", body)
                if not levels:
                    self.fail(f"{where}: unparsed aggregation level codes '{body}'")
                    continue
                for code in range(int(levels.group(1)), int(levels.group(2)) + 1):
                    self.compare_constant(f"{where} AL codes", f"UMT_AL{1 << code}", code)

    def check_header_table(self, rows, row_lines):
        for (bits, field, meaning), line in zip(rows, row_lines):
            where = f"line {line[0]} header {field}"
            span = bit_span(bits)
            if not span or not IDENTIFIER.match(field):
                self.fail(f"{where}: unparsed row '{bits} {field}'")
                continue
            self.compare_field(where, span, ["UMT_REC_" + field], "record")
            if field == "TYPE":
                self.compare_codes(where, "UMT_REC_", meaning)

    def check_candidate(self, text):
        paragraph = re.search(r"records then describe the candidate in bits (\d+):(\d+): (.*?)\n\n",
                              text, re.S)
        if not paragraph:
            self.fail("candidate fields: paragraph not found")
            return
        body = " ".join(paragraph.group(3).split())
        entries = re.findall(r"([A-Z_]+)(?: code)?(?: \([^)]*\))? in (\d+):(\d+)", body)
        names = [entry[0] for entry in entries]
        if sorted(names) != sorted(["DESC", "A", "FIRST_CCE", "AL", "CELL"]):
            self.fail(f"candidate fields: unparsed, found {names}")
        covered = set()
        for name, high, low in entries:
            self.compare_field(f"candidate {name}", (int(high), int(low)), ["UMT_REC_" + name], "record")
            covered |= set(range(int(low), int(high) + 1))
        if covered != set(range(int(paragraph.group(2)), int(paragraph.group(1)) + 1)):
            self.fail(f"candidate fields do not cover bits {paragraph.group(1)}:{paragraph.group(2)}")
        pbch = re.search(r"A PBCH pair or decode has A = (\d+) and AL code (\d+)", body)
        if not pbch:
            self.fail("candidate fields: no A and AL code of a PBCH pair")
            return
        self.compare_constant("PBCH candidate", "UMT_PBCH_A", int(pbch.group(1)))
        self.compare_constant("PBCH candidate", "UMT_PBCH_AL", int(pbch.group(2)))

    def check_record_size(self, text):
        size = re.search(r"Records are (\d+) bits, .*? at ring address\s+base \+ (\d+) \(index", text, re.S)
        if not size:
            self.fail("records: size and ring address not found")
            return
        words = self.value("UMT_REC_WORDS")
        self.claimed.add("UMT_REC_WORDS")
        if words is None or 32 * words != int(size.group(1)):
            self.fail(f"records: UMT_REC_WORDS is {words}, the specification gives {size.group(1)} bits")
        self.compare_constant("records", "UMT_REC_BYTES", int(size.group(2)))

    def check_records(self, rows, row_lines):
        for (record, bits, text), line in zip(rows, row_lines):
            where = f"line {line[0]} {record}"
            span = bit_span(bits)
            if not span or not IDENTIFIER.match(record):
                self.fail(f"{where}: unparsed row '{record} {bits} {text}'")
                continue
            high, low = span
            label = re.split(r"[,(:;]", text)[0].strip()
            name = RECORD_NAMES.get((record, label))
            if name is None and IDENTIFIER.match(label):
                name = f"UMT_{record}_{label.upper()}"
            if name is None:
                self.fail(f"{where}: unparsed field '{label}'")
                continue
            where = f"{where} {label}"
            if (record, label) == ("DCI", "payload"):
                self.compare_constant(where, "UMT_DCI_PAYLOAD_LSB", low)
                self.compare_constant(where, "UMT_DCI_PAYLOAD_MAX_BITS", high - low + 1)
                self.claimed.add("UMT_DCI_PAYLOAD")
            else:
                self.compare_field(where, (high, low), [name], "record")
            rest = text.split(":", 1)[1] if ":" in text else ""
            if label == "failed screen tests":
                self.compare_bit_list(where, "UMT_DTX_FAIL_", rest)
            elif (record, label) == ("ABORT", "stage"):
                self.compare_codes(where, "UMT_ABORT_", rest)
            elif (record, label) == ("PBCH", "RESULT"):
                self.compare_codes(where, "UMT_PBCH_", rest)
            elif (record, label) == ("SLOT_END", "flags"):
                flags = re.findall(r"\[(\d+)\] ([A-Z_]+)", rest)
                if not flags:
                    self.fail(f"{where}: unparsed flags '{rest}'")
                for bit, flag in flags:
                    self.compare_constant(where, "UMT_SLOT_END_" + flag, 1 << int(bit))

    def check_codes(self, rows, row_lines, prefix):
        for cells, line in zip(rows, row_lines):
            code, name = cells[0], cells[1]
            if not code.isdigit() or not IDENTIFIER.match(name):
                self.fail(f"line {line[0]}: unparsed code row '{code} {name}'")
                continue
            self.compare_constant(f"line {line[0]} {name}", prefix + name, int(code))

    # header names that no specification entry claimed

    def check_unclaimed(self):
        fields = set()
        for name in self.defines:
            for suffix in ("_LSB", "_SHIFT"):
                if name.endswith(suffix):
                    fields.add(name[: -len(suffix)])
        for name in sorted(fields - self.claimed):
            self.fail(f"header field {name} is not in the specification")
        coded = re.compile(r"UMT_(REC|SKIP|ERR|ABORT|PBCH|SLOT_END|DTX_FAIL)_[A-Z0-9_]+$|UMT_AL\d+$")
        parts = ("_LSB", "_SHIFT", "_WIDTH", "_RESET", "_MIN", "_MAX", "_MAX_BITS")
        for name in sorted(self.defines):
            if not coded.match(name) or name.endswith(parts) or name in self.claimed:
                continue
            if any(name.startswith(field + "_") for field in fields):
                continue
            self.fail(f"header constant {name} is not in the specification")

    def run(self, spec_path):
        with open(spec_path) as handle:
            text = handle.read()
        lines = text.split("\n")
        seen = {"registers": 0, "header": 0, "records": 0, "errors": 0, "skips": 0}
        for heading, rows, row_lines in self.tables(lines):
            if heading == ["Offset", "Name", "Access", "Fields"]:
                self.check_registers(rows, row_lines)
                seen["registers"] += 1
            elif heading == ["Bits", "Field", "Meaning"]:
                self.check_header_table(rows, row_lines)
                seen["header"] += 1
            elif heading == ["Record", "Bits", "Field"]:
                self.check_records(rows, row_lines)
                seen["records"] += 1
            elif heading[:2] == ["Code", "Name"]:
                self.check_codes(rows, row_lines, "UMT_ERR_")
                self.compare_constant("error table", "UMT_NUM_ERR", len(rows))
                seen["errors"] += 1
            elif heading[:2] == ["#", "Reason"]:
                self.check_codes(rows, row_lines, "UMT_SKIP_")
                seen["skips"] += 1
        for kind, count in seen.items():
            if count == 0:
                self.fail(f"no {kind} table in the specification")
        self.check_candidate(text)
        self.check_record_size(text)
        self.check_unclaimed()
        for register, label in sorted(set(EXCEPTIONS) - self.excepted):
            self.fail(f"exception {register} '{label}' names no field of the specification")


def main():
    parser = argparse.ArgumentParser(
        description="Compare the register and record fields of the interface specification "
        "with the register header.")
    parser.add_argument("--spec", default="doc/interface.rst")
    parser.add_argument("--header", default="sw/umt_regs.h")
    arguments = parser.parse_args()
    try:
        checker = Checker(arguments.header)
        checker.run(arguments.spec)
    except (OSError, ValueError, IndexError) as error:
        print(f"check_header: cannot check: {error}")
        return 1
    for error in checker.errors:
        print(f"check_header: {error}")
    if checker.errors:
        print(f"check_header: {len(checker.errors)} differences")
        return 1
    for (register, label), reason in EXCEPTIONS.items():
        print(f"check_header: {register} '{label}' has no header field, {reason}")
    print(f"check_header: {len(checker.claimed)} header names agree with the specification")
    return 0


if __name__ == "__main__":
    sys.exit(main())
