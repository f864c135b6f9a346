#!/usr/bin/env python3
"""Constant tables of Umtata-SCL and the frozen-set cases of the codecfg testbench.

The reliability sequence, the input-bit interleaver pattern and the sub-block
interleaver pattern come from py3gpp (TS 38.212 tables 5.3.1.2-1, 5.3.1.1-1 and
5.4.1.1-1). Every table is checked against py3gpp before anything is written.
"""

import argparse
import sys

import numpy as np
import py3gpp
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

K_IL_MAX = 164
CRC_W = 24
CRC_POLY = (1 << 24) | sum(1 << e for e in (23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0))
REL_ROW = 16
ROM_MAX_BITS = 4096
IL_ROW = 8
CODE_SIZES = (128, 256, 512)
LLRS_PER_CCE = 108
MAX_A = 140
ALS = (1, 2, 4, 8, 16)
MODES = {"repetition": 0, "puncturing": 1, "shortening": 2}
COMMAND = "python3 dv/scripts/gen_tables.py --pkg rtl/umt_tables_pkg.sv " \
          "--cases dv/tests/cases/codecfg_frozen.txt"


def fail(message):
    print(f"gen_tables: {message}", file=sys.stderr)
    sys.exit(1)


# standard tables

def reliability(n):
    """Positions below n, least reliable first."""
    return [int(q) for q in frozen_pos_table if q < n]


def subblock_perm():
    probe = subblock_interleaving(np.arange(32))
    return [int(v) for v in probe]


def subblock_pattern(n):
    return [int(v) for v in subblock_interleaving(np.arange(n))]


def il_pattern():
    return [int(v) for v in polar_precode_interleave(K_IL_MAX)]


# crc-24c arithmetic over gf(2), bit i is the coefficient of x^i

def poly_mod(value):
    for bit in range(value.bit_length() - 1, CRC_W - 1, -1):
        if (value >> bit) & 1:
            value ^= CRC_POLY << (bit - CRC_W)
    return value


def x_pow_mod(exponent):
    return poly_mod(1 << exponent)


def ones_contribution(k):
    """Remainder of the 24 leading ones placed ahead of a k-bit block."""
    value = 0
    for i in range(CRC_W):
        value ^= x_pow_mod(k + i)
    return value


# code parameters, independent of the rtl

def code_params(a_bits, al):
    e = LLRS_PER_CCE * al
    k = max(a_bits, 12) + CRC_W
    log_e = int(np.ceil(np.log2(e)))
    if e <= 9 / 8 * 2 ** (log_e - 1) and k / e < 9 / 16:
        n1 = log_e - 1
    else:
        n1 = log_e
    n2 = int(np.ceil(np.log2(8 * k)))
    n_log2 = max(min(n1, n2, 9), 5)
    n = 1 << n_log2
    if e >= n:
        mode = "repetition"
    elif 16 * k <= 7 * e:
        mode = "puncturing"
    else:
        mode = "shortening"
    return k, e, n_log2, mode


def prefreeze_limit(e, n):
    """Positions below this are frozen when puncturing."""
    if 4 * e >= 3 * n:
        return int(np.ceil(3 * n / 4 - e / 2))
    return int(np.ceil(9 * n / 16 - e / 4))


def frozen_mask(k, e, n, mode):
    pattern = subblock_pattern(n)
    excluded = set()
    if mode == "puncturing":
        excluded.update(pattern[:n - e])
        excluded.update(range(prefreeze_limit(e, n)))
    elif mode == "shortening":
        excluded.update(pattern[e:])
    order, _ = generate_5g_ranking(0, n, sort=False)
    usable = [int(q) for q in order if int(q) not in excluded]
    if len(usable) < k:
        fail(f"only {len(usable)} usable positions for K = {k}, E = {e}")
    info = set(usable[len(usable) - k:])
    return [0 if q in info else 1 for q in range(n)]


# checks against py3gpp

def check_tables():
    perm = subblock_perm()
    if sorted(perm) != list(range(32)) or perm[:5] != [0, 1, 2, 4, 3]:
        fail("sub-block interleaver pattern is not a permutation of 0 to 31")
    for n in CODE_SIZES:
        order = reliability(n)
        if sorted(order) != list(range(n)):
            fail(f"reliability sequence for N = {n} is not a permutation")
        ranked, _ = generate_5g_ranking(0, n, sort=False)
        if [int(q) for q in ranked] != order:
            fail(f"reliability sequence for N = {n} disagrees with py3gpp's ranking")
        if subblock_pattern(n) != [perm[m * 32 // n] * (n // 32) + m % (n // 32) for m in range(n)]:
            fail(f"sub-block pattern for N = {n} disagrees with the 32-entry pattern")
    pattern = il_pattern()
    if sorted(pattern) != list(range(K_IL_MAX)):
        fail("interleaver pattern is not a permutation of 0 to 163")


def check_repetition_info_sets():
    """At AL8 and AL16 every A is repetition at N = 512, as in py3gpp's encoder."""
    for al in (8, 16):
        for a_bits in range(1, MAX_A + 1):
            k, e, n_log2, mode = code_params(a_bits, al)
            if mode != "repetition" or n_log2 != 9:
                fail(f"A = {a_bits} AL{al} is not repetition at N = 512")
            mask = frozen_mask(k, e, 512, mode)
            _, info = generate_5g_ranking(k, 512)
            if sorted(q for q in range(512) if not mask[q]) != [int(q) for q in info]:
                fail(f"info set of A = {a_bits} AL{al} disagrees with py3gpp")


def crc_syndrome(c_prime, k):
    """Syndrome built the way the rtl builds it, from c' and the constant tables."""
    pattern = il_pattern()
    syndrome = ones_contribution(k)
    index = 0
    for m in range(K_IL_MAX):
        if pattern[m] >= K_IL_MAX - k:
            if c_prime[index]:
                syndrome ^= x_pow_mod(K_IL_MAX - 1 - pattern[m])
            index += 1
    return syndrome


def check_crc(rng):
    for a_bits in (1, 11, 12, 13, 39, 57, 100, 139, 140):
        for _ in range(8):
            k = max(a_bits, 12) + CRC_W
            payload = np.concatenate([rng.integers(0, 2, a_bits), np.zeros(k - CRC_W - a_bits, int)])
            rnti = int(rng.integers(0, 1 << 16))
            block = py3gpp.nrCRCEncode(np.concatenate([np.ones(CRC_W, int), payload]), "24C", mask=rnti)
            c = block[CRC_W:, 0].astype(int)
            c_prime = c[polar_precode_interleave(k)]
            syndrome = crc_syndrome(c_prime, k)
            if syndrome != rnti:
                fail(f"syndrome {syndrome:06x} for A = {a_bits} is not the rnti {rnti:04x}")
            c_prime[int(rng.integers(0, k))] ^= 1
            if crc_syndrome(c_prime, k) == rnti:
                fail(f"a single bit error passes the crc for A = {a_bits}")


# output

def pack_rows(values, width, per_row):
    rows = []
    for start in range(0, len(values), per_row):
        word = 0
        for lane, value in enumerate(values[start:start + per_row]):
            word |= value << (lane * width)
        rows.append(word)
    return rows


def sv_case(name, index_width, data_width, rows):
    digits = (data_width + 3) // 4
    lines = [f"  function automatic logic [{data_width - 1}:0] {name}(logic [{index_width - 1}:0] index);",
             "    case (index)"]
    labels = [f"{index_width}'d{index}:" for index in range(len(rows))]
    pad = max(len(label) for label in labels + ["default:"]) + 1
    for label, row in zip(labels, rows):
        lines.append(f"      {label:<{pad}}return {data_width}'h{row:0{digits}x};")
    lines.append(f"      {'default:':<{pad}}return '0;")
    lines += ["    endcase", "  endfunction", ""]
    return lines


def sv_rom(name, index_width, elem_width, per_row, rows):
    """Case-statement lookups of at most ROM_MAX_BITS each, joined by a wrapper."""
    data_width = elem_width * per_row
    per_part = max(1, min(per_row, ROM_MAX_BITS // ((1 << index_width) * elem_width)))
    if per_part == per_row:
        return sv_case(name, index_width, data_width, rows)
    lines = []
    parts = []
    for part, first in enumerate(range(0, per_row, per_part)):
        count = min(per_part, per_row - first)
        width = count * elem_width
        mask = (1 << width) - 1
        part_rows = [(row >> (first * elem_width)) & mask for row in rows]
        lines += sv_case(f"{name}_part{part}", index_width, width, part_rows)
        parts.append(f"{name}_part{part}(index)")
    joined = ", ".join(reversed(parts))
    lines += [f"  function automatic logic [{data_width - 1}:0] {name}(logic [{index_width - 1}:0] index);",
              f"    return {{{joined}}};", "  endfunction", ""]
    return lines


def write_pkg(path):
    perm = subblock_perm()
    inverse = [0] * 32
    for index, value in enumerate(perm):
        inverse[value] = index
    pattern = il_pattern()
    columns = [x_pow_mod(K_IL_MAX - 1 - v) for v in pattern]
    il_rows = -(-K_IL_MAX // IL_ROW)

    lines = [f"// Generated by {COMMAND}; do not edit.", "package umt_tables_pkg;", ""]
    lines += ["  localparam int unsigned REL_ROW = 16;", "  localparam int unsigned IL_ROW = 8;",
              f"  localparam int unsigned IL_ROWS = {il_rows};", ""]
    lines.append("  // reliability sequence restricted to N, least reliable first, 16 per row")
    for n in CODE_SIZES:
        rows = pack_rows(reliability(n), 9, REL_ROW)
        lines += sv_rom(f"rel_seq_{n}", (len(rows) - 1).bit_length(), 9, REL_ROW, rows)
    lines.append("  // place of each position in that sequence, 16 positions per row")
    for n in CODE_SIZES:
        rank = [0] * n
        for place, q in enumerate(reliability(n)):
            rank[q] = place
        rows = pack_rows(rank, 9, REL_ROW)
        lines += sv_rom(f"rel_rank_{n}", (len(rows) - 1).bit_length(), 9, REL_ROW, rows)
    lines.append("  // sub-block interleaver pattern P and its inverse")
    lines += sv_rom("subblock_pattern", 5, 5, 1, perm)
    lines += sv_rom("subblock_inverse", 5, 5, 1, inverse)
    lines.append("  // input-bit interleaver pattern for K_IL_max = 164, 8 entries per row")
    lines += sv_rom("il_pattern_row", 5, 8, IL_ROW, pack_rows(pattern, 8, IL_ROW))
    lines.append("  // crc-24c column x^(163 - pattern) mod g of each pattern entry, 8 per row")
    lines += sv_rom("crc_column_row", 5, CRC_W, IL_ROW, pack_rows(columns, CRC_W, IL_ROW))
    lines.append("  // remainder of the 24 leading ones ahead of a K-bit block")
    ones = [ones_contribution(k) for k in range(K_IL_MAX + 1)]
    lines += sv_rom("crc_ones", 8, 1, CRC_W, ones)
    lines += ["endpackage", ""]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))


def write_cases(path):
    count = 0
    with open(path, "w", encoding="ascii") as handle:
        for al_code, al in enumerate(ALS):
            for a_bits in range(1, MAX_A + 1):
                k, e, n_log2, mode = code_params(a_bits, al)
                if k > e:
                    continue
                mask = frozen_mask(k, e, 1 << n_log2, mode)
                mask += [1] * (512 - len(mask))
                word = sum(bit << q for q, bit in enumerate(mask))
                handle.write(f"{a_bits} {al_code} {n_log2} {MODES[mode]} {k} {e} {word:0128x}\n")
                count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pkg", help="SystemVerilog package to write")
    parser.add_argument("--cases", help="frozen-set case file to write")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    check_tables()
    check_repetition_info_sets()
    check_crc(np.random.default_rng(args.seed))
    if args.pkg:
        write_pkg(args.pkg)
    if args.cases:
        count = write_cases(args.cases)
        print(f"gen_tables: {count} frozen-set cases")
    print("gen_tables: tables agree with py3gpp")


if __name__ == "__main__":
    main()
