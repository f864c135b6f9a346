#!/usr/bin/env python3
"""PDCCH and PBCH vectors and the floating-point list-8 reference for Umtata-SCL."""

import argparse
import functools
import hashlib
import os
import sys

import numpy as np
import py3gpp
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave

import gen_tables as tables
from gen_tables import LLRS_PER_CCE

BANK_CCES = 256
LLR_SCALE = 8.0
LIST_SIZE = 8
DATA_SC = (0, 2, 3, 4, 6, 7, 8, 10, 11)
BUILDS = {
    "large": {"cells": 8, "desc": 32, "cand": 256},
    "small": {"cells": 2, "desc": 8, "cand": 64},
}
CLASSES_PER_CELL = 8


# code parameters, TS 38.212 clauses 5.3.1, 5.4.1 and 7.3

def code_params(a_bits, al):
    k, e, n_log2, mode = tables.code_params(a_bits, al)
    return k, e, 1 << n_log2, mode


@functools.lru_cache(maxsize=8)
def subblock_cached(n):
    return tuple(tables.subblock_pattern(n))


def subblock_pattern(n):
    return np.array(subblock_cached(n))


@functools.lru_cache(maxsize=1024)
def info_cached(k, e, n, mode):
    return tuple(q for q, frozen in enumerate(tables.frozen_mask(k, e, n, mode)) if not frozen)


def info_positions(k, e, n, mode):
    return np.array(info_cached(k, e, n, mode))


def polar_transform(u):
    x = u.copy()
    step = 1
    while step < len(x):
        for start in range(0, len(x), 2 * step):
            x[start:start + step] ^= x[start + step:start + 2 * step]
        step *= 2
    return x


def dci_crc_block(payload, rnti):
    padded = np.concatenate([payload, np.zeros(max(0, 12 - len(payload)), int)])
    block = py3gpp.nrCRCEncode(np.concatenate([np.ones(24, int), padded]), "24C", mask=rnti)
    return block[24:, 0].astype(int)


def polar_codeword(c, k, e, n, mode):
    u = np.zeros(n, int)
    u[info_positions(k, e, n, mode)] = c[polar_precode_interleave(k)]
    return polar_transform(u)


def dci_encode(payload, rnti, al):
    """Returns the E rate-matched bits of one DCI, before scrambling."""
    k, e, n, mode = code_params(len(payload), al)
    c = dci_crc_block(np.array(payload, int), rnti)
    if mode == "repetition":
        coded = py3gpp.nrPolarEncode(c, e, nmax=int(np.log2(n)), iil=True)
        return py3gpp.nrRateMatchPolar(np.array(coded, int), k, e)
    y = polar_codeword(c, k, e, n, mode)[subblock_pattern(n)]
    if mode == "puncturing":
        return y[n - e:]
    return y[:e]


@functools.lru_cache(maxsize=256)
def gold_cached(c_init, length):
    x1 = np.zeros(length + 1600 + 31, np.uint8)
    x2 = np.zeros_like(x1)
    x1[0] = 1
    x2[:31] = [(c_init >> i) & 1 for i in range(31)]
    for i in range(length + 1600):
        x1[i + 31] = x1[i + 3] ^ x1[i]
        x2[i + 31] = x2[i + 3] ^ x2[i + 2] ^ x2[i + 1] ^ x2[i]
    return (x1[1600:1600 + length] ^ x2[1600:1600 + length]).astype(int)


def gold(c_init, length):
    return gold_cached(int(c_init), int(length)).copy()


def pdcch_cinit(n_rnti, n_id):
    return (n_rnti * 65536 + n_id) % (1 << 31)


# pbch, TS 38.212 clauses 7.1.3 to 7.1.5 and TS 38.211 clause 7.3.3.1

PBCH_A = 32
PBCH_AL = 8
PBCH_E = LLRS_PER_CCE * PBCH_AL
PBCH_RES = PBCH_E // 2
PBCH_HYPOTHESES = 8
MAX_N_ID = 1007


def pbch_code():
    return code_params(PBCH_A, PBCH_AL)


def pbch_crc_block(payload):
    """a' and its CRC-24C parity, with no leading ones and no RNTI."""
    value = 0
    for bit in payload:
        value = (value << 1) | int(bit)
    parity = tables.poly_mod(value << tables.CRC_W)
    bits = [(parity >> (tables.CRC_W - 1 - i)) & 1 for i in range(tables.CRC_W)]
    return np.concatenate([np.array(payload, int), bits])


def pbch_encode(payload):
    """Returns the 864 rate-matched bits of one PBCH, before scrambling."""
    k, e, n, mode = pbch_code()
    y = polar_codeword(pbch_crc_block(payload), k, e, n, mode)[subblock_pattern(n)]
    return y[np.arange(e) % n]


def pbch_gold(n_id, v):
    """c(i + 864 v) for i below 864, with c_init = N_ID."""
    return gold(n_id, PBCH_E * (v + 1))[PBCH_E * v:]


# floating-point list decoder

def rate_recover(llr, k, e, n, mode):
    y = np.zeros(n)
    if mode == "repetition":
        np.add.at(y, np.arange(e) % n, llr)
    elif mode == "puncturing":
        y[n - e:] = llr
    else:
        y[:e] = llr
        y[e:] = 1e6
    d = np.zeros(n)
    d[subblock_pattern(n)] = y
    return d


def scl_decode(channel, info_pos, list_size=LIST_SIZE):
    """Min-sum CA-SCL with LLR-based path metrics over a batch of frames (frame, bit)."""
    frames, n_bits = channel.shape
    stages = int(np.log2(n_bits))
    frozen = np.ones(n_bits, bool)
    frozen[info_pos] = False
    alpha = [np.zeros((frames, list_size, 2 ** s)) for s in range(stages + 1)]
    left = [np.zeros((frames, list_size, 2 ** s), np.int8) for s in range(stages + 1)]
    alpha[stages][:] = channel[:, None, :]
    decided = np.zeros((frames, list_size, n_bits), np.int8)
    metric = np.full((frames, list_size), np.inf)
    metric[:, 0] = 0.0
    for i in range(n_bits):
        if i == 0:
            top = stages
        else:
            t = (i & -i).bit_length() - 1
            half = 2 ** t
            a = alpha[t + 1][:, :, :half]
            b = alpha[t + 1][:, :, half:]
            alpha[t] = b + (1 - 2 * left[t].astype(float)) * a
            top = t
        for s in range(top, 0, -1):
            half = 2 ** (s - 1)
            a = alpha[s][:, :, :half]
            b = alpha[s][:, :, half:]
            alpha[s - 1] = np.where((a < 0) == (b < 0), 1.0, -1.0) * np.minimum(abs(a), abs(b))
        leaf = alpha[0][:, :, 0]
        if frozen[i]:
            metric = metric + np.where(leaf < 0, -leaf, 0.0)
            bit = np.zeros((frames, list_size), np.int8)
        else:
            hard = (leaf < 0).astype(np.int8)
            cost = np.concatenate([metric, metric + abs(leaf)], axis=1)
            order = np.argsort(cost, axis=1, kind="stable")[:, :list_size]
            parent = order % list_size
            flip = (order >= list_size).astype(np.int8)
            bit = np.take_along_axis(hard, parent, axis=1) ^ flip
            metric = np.take_along_axis(cost, order, axis=1)
            flat = (parent + np.arange(frames)[:, None] * list_size).reshape(-1)
            for s in range(stages):
                alpha[s] = alpha[s].reshape(frames * list_size, -1)[flat].reshape(alpha[s].shape)
                left[s] = left[s].reshape(frames * list_size, -1)[flat].reshape(left[s].shape)
            decided = decided.reshape(frames * list_size, -1)[flat].reshape(decided.shape)
        decided[:, :, i] = bit
        current = bit[:, :, None]
        s = 0
        index_bits = i
        while index_bits & 1:
            current = np.concatenate([left[s] ^ current, current], axis=2)
            s += 1
            index_bits >>= 1
        left[s] = current
    return decided[:, :, info_pos], metric


def list_paths(llrs, a_bits, al):
    """Returns, per frame, the block c of every live path, smallest metric first."""
    k, e, n, mode = code_params(a_bits, al)
    info_pos = info_positions(k, e, n, mode)
    channel = np.array([rate_recover(llr, k, e, n, mode) for llr in llrs])
    bits, metric = scl_decode(channel, info_pos)
    interleave = polar_precode_interleave(k)
    paths = []
    for frame in range(len(llrs)):
        blocks = []
        for path in np.argsort(metric[frame], kind="stable"):
            if np.isfinite(metric[frame, path]):
                c = np.zeros(k, int)
                c[interleave] = bits[frame, path]
                blocks.append(c)
        paths.append(blocks)
    return paths


def reference_decode(llrs, a_bits, al, rntis):
    """Returns, per frame, {rnti: payload} for the best CRC-passing path of each RNTI."""
    k = code_params(a_bits, al)[0]
    results = []
    for blocks in list_paths(llrs, a_bits, al):
        found = {}
        for c in blocks:
            unmasked = dci_crc_block(c[: k - 24], 0)[k - 24:]
            syndrome = int("".join(map(str, unmasked ^ c[k - 24:])), 2)
            if syndrome >> 16 == 0 and syndrome in rntis and syndrome not in found:
                found[syndrome] = c[:a_bits].copy()
        results.append(found)
    return results


def pbch_reference_decode(llrs):
    """Returns, per frame, the payload of the smallest-metric path whose CRC is zero, or None."""
    results = []
    for blocks in list_paths(llrs, PBCH_A, PBCH_AL):
        passed = [c[:PBCH_A] for c in blocks if np.array_equal(pbch_crc_block(c[:PBCH_A]), c)]
        results.append(passed[0].copy() if passed else None)
    return results


# coreset mapping, TS 38.211 clauses 7.3.2.2 and 7.3.2.5

class Coreset:
    def __init__(self, base16, num_cce, duration, interleaved, bundle, il_size, shift):
        self.base16 = base16
        self.num_cce = num_cce
        self.duration = duration
        self.interleaved = interleaved
        self.bundle = bundle if interleaved else 6
        self.il_size = il_size if interleaved else 2
        self.shift = shift if interleaved else 0
        num_regs = 6 * num_cce
        self.num_bundles = num_regs // self.bundle
        if interleaved:
            columns = self.num_bundles // self.il_size
            assert columns * self.il_size == self.num_bundles
            self.f = [0] * self.num_bundles
            for r in range(self.il_size):
                for c in range(columns):
                    self.f[c * self.il_size + r] = (r * columns + c + self.shift) % self.num_bundles
        else:
            self.f = list(range(self.num_bundles))

    def cce_regs(self, cce):
        """REG indices of one CCE in stream order."""
        per_cce = 6 // self.bundle
        regs = []
        for x in range(per_cce * cce, per_cce * (cce + 1)):
            bundle = self.f[x]
            regs.extend(range(bundle * self.bundle, (bundle + 1) * self.bundle))
        return regs

    def candidate_res(self, first_cce, al):
        """(REG index, data RE) pairs of a candidate in its mapping order."""
        regs = []
        for cce in range(first_cce, first_cce + al):
            regs.extend(self.cce_regs(cce))
        regs.sort(key=lambda reg: (reg % self.duration, reg // self.duration))
        return [(reg, re) for reg in regs for re in range(len(DATA_SC))]

    def line(self, cell):
        return (f"coreset {cell} {self.base16} {self.num_cce} {self.duration} {int(self.interleaved)} "
                f"{self.bundle} {self.il_size} {self.shift}")


def random_coreset(rng, base16, max_cce):
    for _ in range(100):
        duration = int(rng.integers(1, 4))
        interleaved = bool(rng.integers(0, 2))
        if duration == 1:
            bundle = int(rng.choice([2, 6]))
        else:
            bundle = int(rng.choice([duration, 6]))
        il_size = int(rng.choice([2, 3, 6]))
        num_cce = duration * int(rng.integers(max(1, 4 // duration), max_cce // duration + 1))
        if num_cce > max_cce:
            continue
        if interleaved and (6 * num_cce // bundle) % il_size:
            continue
        return Coreset(base16, num_cce, duration, interleaved, bundle, il_size, int(rng.integers(0, 275)))
    return Coreset(base16, max_cce, 1, False, 6, 2, 0)


# one slot

class Slot:
    def __init__(self, name, build, seed, comment):
        self.name = name
        self.build = build
        self.limits = BUILDS[build]
        self.rng = np.random.default_rng(seed)
        self.seed = seed
        self.comment = comment
        self.coresets = {}
        self.desc = []
        self.cand = []
        self.pool = []
        self.sets = [0] * 16
        self.tx = []
        self.cell_esn0 = {}
        self.cces_sent = {}
        self.zero_cces = {}
        self.llr_scale = LLR_SCALE
        self.reference = True
        self.pbch_cells = set()
        self.v_masks = {}
        self.pbch_tx = []
        self.noiseless = set()
        self.fixed = {}

    def add_cell(self, cell, coreset, esn0_db, cces_sent=None):
        self.coresets[cell] = coreset
        self.cell_esn0[cell] = esn0_db
        self.cces_sent[cell] = coreset.num_cce if cces_sent is None else cces_sent

    def next_base16(self):
        top = 0
        for cs in self.coresets.values():
            top = max(top, cs.base16 * 16 + cs.num_cce)
        return (top + 15) // 16

    def add_pbch_cell(self, cell, base16, pbchs, esn0_db, coreset=None):
        """A PBCH cell of one or more PBCHs back to back, PBCH j on CCEs 8j to 8j + 7."""
        if coreset is None:
            coreset = Coreset(base16, PBCH_AL * pbchs, 1, False, 6, 2, 0)
        assert coreset.num_cce == PBCH_AL * pbchs
        self.add_cell(cell, coreset, esn0_db)
        self.pbch_cells.add(cell)

    def add_desc(self, cell, rnti_set, sizes, cinit, cands):
        first = len(self.cand)
        self.cand.extend(cands)
        self.desc.append((cell, rnti_set, list(sizes), cinit, first, len(cands)))
        assert len(self.desc) <= self.limits["desc"] and len(self.cand) <= self.limits["cand"]
        return len(self.desc) - 1

    def add_pbch_desc(self, cell, n_id, v_mask, first_cces, ignored=False):
        """One candidate per first CCE. With ignored set, RNTI_SET, TWO_SIZES, the sizes
        and the candidates' AL are drawn at random, because a PBCH descriptor ignores them."""
        if ignored:
            sizes = [int(a) for a in self.rng.integers(0, 256, int(self.rng.integers(1, 3)))]
            rnti_set = int(self.rng.integers(0, 16))
            cands = [(cce, 1 << int(self.rng.integers(0, 5))) for cce in first_cces]
        else:
            sizes = [0]
            rnti_set = 0
            cands = [(cce, PBCH_AL) for cce in first_cces]
        index = self.add_desc(cell, rnti_set, sizes, n_id, cands)
        self.v_masks[index] = v_mask
        return index

    def transmit_pbch(self, cell, first_cce, n_id, v, payload=None):
        assert cell in self.pbch_cells and first_cce % PBCH_AL == 0
        assert first_cce + PBCH_AL <= self.coresets[cell].num_cce
        assert all(t["cell"] != cell or t["cce"] != first_cce for t in self.pbch_tx)
        if payload is None:
            payload = self.rng.integers(0, 2, PBCH_A)
        self.pbch_tx.append({"cell": cell, "cce": first_cce, "n_id": n_id, "v": v,
                             "payload": np.array(payload, int)})

    def used_cces(self, cell):
        used = set()
        for t in self.tx:
            if t["cell"] == cell:
                used.update(range(t["cce"], t["cce"] + t["al"]))
        return used

    def transmit(self, desc_index, cand_index, size, rnti, payload=None, power_db=0.0):
        cell, _, _, cinit, _, _ = self.desc[desc_index]
        cce, al = self.cand[cand_index]
        assert not self.used_cces(cell) & set(range(cce, cce + al))
        if payload is None:
            payload = self.rng.integers(0, 2, size)
        self.tx.append({"cell": cell, "cce": cce, "al": al, "size": size, "rnti": rnti,
                        "cinit": cinit, "payload": np.array(payload, int), "power": power_db})

    def render(self):
        """Builds the float and quantized LLRs of every configured cell."""
        self.float_llr = {}
        self.quant = {}
        for cell, cs in self.coresets.items():
            n0 = 10 ** (-self.cell_esn0[cell] / 10)
            num_res = 6 * cs.num_cce * len(DATA_SC)
            if cell in self.noiseless:
                noise = np.zeros((num_res, 2))
            else:
                noise = self.rng.normal(0, np.sqrt(n0 / 2), (num_res, 2))
            symbols = np.zeros((num_res, 2))
            for t in self.pbch_tx:
                if t["cell"] != cell:
                    continue
                bits = pbch_encode(t["payload"]) ^ pbch_gold(t["n_id"], t["v"])
                qpsk = np.array(py3gpp.nrSymbolModulate(bits, "qpsk"))
                start = t["cce"] * PBCH_RES // PBCH_AL
                symbols[start:start + PBCH_RES, 0] = qpsk.real
                symbols[start:start + PBCH_RES, 1] = qpsk.imag
            for t in self.tx:
                if t["cell"] != cell:
                    continue
                bits = dci_encode(t["payload"], t["rnti"], t["al"])
                bits ^= gold(t["cinit"], len(bits))
                amplitude = 10 ** (t["power"] / 20) / np.sqrt(2)
                qpsk = np.array(py3gpp.nrSymbolModulate(bits, "qpsk"))
                res = cs.candidate_res(t["cce"], t["al"])
                index = np.array([reg * len(DATA_SC) + re for reg, re in res])
                symbols[index, 0] = qpsk.real * np.sqrt(2) * amplitude
                symbols[index, 1] = qpsk.imag * np.sqrt(2) * amplitude
            llr = 2 * np.sqrt(2) * (symbols + noise) / n0
            self.float_llr[cell] = llr
            stream = []
            for cce in range(self.cces_sent[cell]):
                if cell in self.pbch_cells:
                    stream.append(llr[cce * LLRS_PER_CCE // 2:(cce + 1) * LLRS_PER_CCE // 2].reshape(-1))
                    continue
                for reg in cs.cce_regs(cce):
                    stream.append(llr[reg * len(DATA_SC):(reg + 1) * len(DATA_SC)].reshape(-1))
            values = np.concatenate(stream) if stream else np.zeros(0)
            quant = np.clip(np.round(values * self.llr_scale), -128, 127).astype(int)
            for cce in self.zero_cces.get(cell, []):
                if cce < self.cces_sent[cell]:
                    quant[cce * LLRS_PER_CCE:(cce + 1) * LLRS_PER_CCE] = 0
            if cell in self.fixed:
                quant = np.array(self.fixed[cell], int)
                assert len(quant) == self.cces_sent[cell] * LLRS_PER_CCE
            self.quant[cell] = quant

    def candidate_llr(self, t):
        cs = self.coresets[t["cell"]]
        res = cs.candidate_res(t["cce"], t["al"])
        llr = self.float_llr[t["cell"]]
        values = np.concatenate([llr[reg * len(DATA_SC) + re] for reg, re in res])
        return values * (1 - 2 * gold(t["cinit"], len(values)))

    def pbch_llr(self, t, v=None):
        """The float LLRs of a PBCH descrambled under hypothesis v, its own by default."""
        start = t["cce"] * PBCH_RES // PBCH_AL
        values = self.float_llr[t["cell"]][start:start + PBCH_RES].reshape(-1)
        return values * (1 - 2 * pbch_gold(t["n_id"], t["v"] if v is None else v))

    def pbch_decisions(self):
        """1 for every PBCH that the reference decodes to its payload under its own v."""
        if not self.reference:
            return [t.get("ok", 1) for t in self.pbch_tx]
        if not self.pbch_tx:
            return []
        found = pbch_reference_decode([self.pbch_llr(t) for t in self.pbch_tx])
        return [int(f is not None and np.array_equal(f, t["payload"])) for f, t in zip(found, self.pbch_tx)]

    def write(self, path, command, mode="w"):
        if not hasattr(self, "quant"):
            self.render()
        rntis = {e["value"] for e in self.pool if e["valid"]}
        lines = [f"# generated by {command}", f"# {self.comment}", f"case {self.name}",
                 f"build {self.build}",
                 f"seed {self.seed}", f"scale {self.llr_scale:g}"]
        for cell in sorted(self.coresets):
            lines.append(self.coresets[cell].line(cell))
            if cell in self.pbch_cells:
                lines.append(f"pbch_cell {cell}")
        for index, (cell, rnti_set, sizes, cinit, first, count) in enumerate(self.desc):
            size1 = sizes[1] if len(sizes) > 1 else 0
            fields = (f"{index} {cell} {rnti_set} {len(sizes) - 1} {sizes[0]} {size1} {cinit:08x} "
                      f"{first} {count}")
            if index in self.v_masks:
                lines.append(f"pbch_desc {fields} {self.v_masks[index]:02x}")
            else:
                lines.append(f"desc {fields}")
        for index, (cce, al) in enumerate(self.cand):
            lines.append(f"cand {index} {cce} {int(np.log2(al))}")
        for index, entry in enumerate(self.pool):
            lines.append(f"rnti {index} {int(entry['valid'])} {entry['value']:04x}")
        for index, mask in enumerate(self.sets):
            if mask:
                lines.append(f"set {index} {mask:04x}")
        for t in self.tx:
            ok = t.get("ok", 1)
            if self.reference:
                found = reference_decode([self.candidate_llr(t)], t["size"], t["al"], rntis)[0]
                ok = int(t["rnti"] in found and np.array_equal(found[t["rnti"]], t["payload"]))
            payload = "".join(str(b) for b in t["payload"])
            lines.append(f"tx {t['cell']} {t['cce']} {int(np.log2(t['al']))} {t['size']} "
                         f"{t['rnti']:04x} {t['cinit']:08x} {ok} {payload}")
        for t, ok in zip(self.pbch_tx, self.pbch_decisions()):
            payload = "".join(str(b) for b in t["payload"])
            lines.append(f"pbch_tx {t['cell']} {t['cce']} {t['n_id']} {t['v']} {ok} {payload}")
        for cell in sorted(self.coresets):
            quant = self.quant[cell]
            lines.append(f"block {cell} {len(quant)} {self.cell_esn0[cell]:g}")
            padded = np.concatenate([quant, np.zeros((-len(quant)) % 16, int)]) & 0xFF
            for beat in padded.reshape(-1, 16):
                lines.append("".join(f"{v:02x}" for v in beat[::-1]))
        lines.append("end")
        with open(path, mode) as handle:
            handle.write("\n".join(lines) + "\n")

    def make_pool(self, count=16):
        values = self.rng.choice(np.arange(1, 0xFFF0), count, replace=False)
        self.pool = [{"valid": True, "value": int(v)} for v in values]
        return [e["value"] for e in self.pool]

    def set_mask(self, index, members):
        self.sets[index] = sum(1 << m for m in members)


# case builders

def aligned_cces(rng, num_cce, al, count, avoid=()):
    starts = [c for c in range(0, num_cce - al + 1, al) if c not in avoid]
    count = min(count, len(starts))
    return sorted(int(c) for c in rng.choice(starts, count, replace=False))


def blind_slot(build, seed):
    slot = Slot(f"blind_slot_{build}_{seed}", build, seed,
                "random search spaces over random coresets")
    rng = slot.rng
    limits = slot.limits
    pool = slot.make_pool()
    for s in range(16):
        members = rng.choice(16, int(rng.integers(1, 17)), replace=False)
        slot.set_mask(s, members)
    slot.pool[int(rng.integers(0, 16))]["valid"] = False
    num_cells = limits["cells"] if build == "small" else int(rng.integers(3, limits["cells"] + 1))
    for cell in range(num_cells):
        base16 = slot.next_base16()
        room = min(BANK_CCES - 16 * base16, 48 if build == "large" else 96)
        if room < 16:
            break
        slot.add_cell(cell, random_coreset(rng, base16, room), float(rng.uniform(1.0, 6.0)))
    desc_budget = limits["desc"]
    cells = sorted(slot.coresets)
    for cell in cells:
        cs = slot.coresets[cell]
        n_id = int(rng.integers(0, 1008))
        classes = set()
        css_desc = None
        for _ in range(int(rng.integers(1, 5))):
            if len(slot.desc) >= desc_budget:
                break
            uss = bool(rng.integers(0, 2))
            cinit = pdcch_cinit(int(rng.choice(pool)), int(rng.integers(0, 65536))) if uss \
                else pdcch_cinit(0, n_id)
            sizes = sorted(set(int(a) for a in rng.choice(np.arange(1, 141), int(rng.integers(1, 3)))))
            cands = []
            # a uss without its own scrambling id shares the css c_init, its fallback size
            # and part of its candidates, as the search-space hashing often gives
            if uss and css_desc is not None and rng.random() < 0.6:
                _, _, css_sizes, cinit, first, count = slot.desc[css_desc]
                sizes = sorted({css_sizes[0], int(rng.integers(1, 141))})
                cands = [slot.cand[c] for c in range(first, first + count) if rng.random() < 0.6]
            if len(classes | {(a, cinit) for a in sizes}) > CLASSES_PER_CELL:
                continue
            classes |= {(a, cinit) for a in sizes}
            for al in (1, 2, 4, 8, 16):
                if al > cs.num_cce:
                    continue
                for cce in aligned_cces(rng, cs.num_cce, al, int(rng.integers(0, 3))):
                    if (cce, al) not in cands:
                        cands.append((cce, al))
            room = limits["cand"] - len(slot.cand)
            if not cands or room <= 0:
                continue
            index = slot.add_desc(cell, int(rng.integers(0, 16)), sizes, cinit, cands[:room])
            if not uss and css_desc is None:
                css_desc = index
    # shared candidate under a second rnti set
    if slot.desc and len(slot.desc) < desc_budget:
        cell, rnti_set, sizes, cinit, first, count = slot.desc[0]
        slot.add_desc(cell, (rnti_set + 1) % 16, sizes, cinit, [slot.cand[first]])
    order = rng.permutation(len(slot.desc))
    for d in order:
        cell, rnti_set, sizes, cinit, first, count = slot.desc[d]
        members = [i for i in range(16) if slot.sets[rnti_set] >> i & 1 and slot.pool[i]["valid"]]
        if not members:
            continue
        for c in range(first, first + count):
            cce, al = slot.cand[c]
            if rng.random() < 0.45 or slot.used_cces(cell) & set(range(cce, cce + al)):
                continue
            size = int(rng.choice(sizes))
            if code_params(size, al)[0] > LLRS_PER_CCE * al:
                continue
            slot.transmit(d, c, size, pool[int(rng.choice(members))])
    cell = cells[-1]
    slot.zero_cces[cell] = [slot.coresets[cell].num_cce - 1]
    return slot


def single_slot(name, build, seed, pairs, esn0_db=8.0, coreset=None, comment=""):
    """Each (al, size) gets its own candidate and a transmitted dci, two per descriptor."""
    slot = Slot(name, build, seed, comment)
    rng = slot.rng
    pool = slot.make_pool()
    slot.set_mask(0, range(16))
    by_cell = [pairs[i:i + CLASSES_PER_CELL] for i in range(0, len(pairs), CLASSES_PER_CELL)]
    assert len(by_cell) <= slot.limits["cells"], name
    for cell, items in enumerate(by_cell):
        cces = 0
        for al, _ in items:
            cces = (cces + al - 1) // al * al + al
        if coreset is None:
            cs = Coreset(slot.next_base16(), max(cces, 6), 1, False, 6, 2, 0)
        else:
            cs = coreset(slot.next_base16(), cces)
        slot.add_cell(cell, cs, esn0_db)
        cinit = pdcch_cinit(0, int(rng.integers(0, 1008)))
        cce = 0
        for first in range(0, len(items), 2):
            group = items[first:first + 2]
            cands = []
            for al, _ in group:
                cce = (cce + al - 1) // al * al
                cands.append((cce, al))
                cce += al
            d = slot.add_desc(cell, 0, [size for _, size in group], cinit, cands)
            for index, (_, size) in enumerate(group):
                slot.transmit(d, slot.desc[d][4] + index, size, int(rng.choice(pool)))
    return slot


def shaped_coreset(duration, interleaved, bundle, il_size, shift):
    def build(base16, cces):
        num = max(cces, 6)
        while num % duration or (interleaved and (6 * num // bundle) % il_size):
            num += 1
        return Coreset(base16, num, duration, interleaved, bundle, il_size, shift)
    return build


def css_uss(build, seed, transmit_uss):
    kind = "uss" if transmit_uss else "css"
    slot = Slot(f"css_uss_{kind}_{build}", build, seed,
                "css and uss descriptors on the same cces and size")
    rng = slot.rng
    pool = slot.make_pool()
    slot.set_mask(0, range(16))
    slot.add_cell(0, Coreset(0, 16, 2, True, 2, 2, 17), 6.0)
    css = pdcch_cinit(0, 501)
    uss = pdcch_cinit(pool[3], 0x2A5)
    cands = [(0, 4), (8, 8)]
    d_css = slot.add_desc(0, 0, [41], css, cands)
    d_uss = slot.add_desc(0, 0, [41], uss, cands)
    for index in range(2):
        slot.transmit(d_uss if transmit_uss else d_css, index, 41, pool[3 + index])
    return slot


# slot throughput: a full slot of a = 140 candidates at n = 512

THROUGHPUT_SHAPES = [(1, False, 6, 2, 0), (2, False, 6, 2, 0), (1, True, 2, 3, 5), (2, True, 2, 6, 100),
                     (1, True, 6, 2, 7), (2, True, 6, 2, 31), (1, True, 2, 2, 200), (2, True, 2, 3, 64)]
THROUGHPUT_LAYOUT = {
    # per cell and descriptor: aggregation level 4, 8 and 16 candidate counts
    "large": [(6, 4, 2), (6, 4, 2)],
    "small": [(4, 2, 2), (6, 4, 2)],
}


def throughput_slot(build, seed):
    """Every cell of 32 cces is searched by a css and a uss descriptor over the same cces,
    so the pairs differ by scrambling init and none merge."""
    slot = Slot(f"slot_throughput_{build}", build, seed,
                "full slot of a = 140 candidates at aggregation levels 4, 8 and 16")
    rng = slot.rng
    pool = slot.make_pool()
    slot.set_mask(0, range(16))
    cell_cces = 32
    for cell in range(slot.limits["cells"]):
        duration, interleaved, bundle, il_size, shift = THROUGHPUT_SHAPES[cell % len(THROUGHPUT_SHAPES)]
        slot.add_cell(cell, Coreset(2 * cell, cell_cces, duration, interleaved, bundle, il_size, shift), 4.0)
        n_id = int(rng.integers(0, 1008))
        cinits = [pdcch_cinit(0, n_id), pdcch_cinit(int(rng.choice(pool)), int(rng.integers(0, 65536)))]
        for (al4, al8, al16), cinit in zip(THROUGHPUT_LAYOUT[build], cinits):
            cands = []
            for al, count in ((16, al16), (8, al8), (4, al4)):
                cands += [(cce, al) for cce in aligned_cces(rng, cell_cces, al, count)]
            order = rng.permutation(len(cands))
            slot.add_desc(cell, 0, [140], cinit, [cands[i] for i in order])
        # one dci per level on disjoint cces, sent with either descriptor's scrambling
        for al in (16, 8, 4):
            choices = []
            for d in range(len(slot.desc) - 2, len(slot.desc)):
                _, _, _, _, first, count = slot.desc[d]
                for c in range(first, first + count):
                    cce, cand_al = slot.cand[c]
                    if cand_al == al and not slot.used_cces(cell) & set(range(cce, cce + al)):
                        choices.append((d, c))
            if choices:
                d, c = choices[int(rng.integers(0, len(choices)))]
                slot.transmit(d, c, 140, int(rng.choice(pool)))
    return slot


def make_throughput(out_dir, command):
    os.makedirs(out_dir, exist_ok=True)
    for build, seed in (("large", 701), ("small", 702)):
        slot = throughput_slot(build, seed)
        slot.write(os.path.join(out_dir, slot.name + ".case"), command)
        print(f"{slot.name}: {len(slot.desc)} descriptors, {len(slot.cand)} candidates, "
              f"{len(slot.tx)} dcis")


def make_cases(out_dir, command):
    cases = []
    for build in ("large", "small"):
        for seed in (11, 12, 13):
            cases.append(blind_slot(build, seed + (0 if build == "large" else 100)))
        for al in (4, 8, 16):
            cases.append(single_slot(f"decode_time_{build}_al{al}", build, 200 + al, [(al, 140)],
                                     esn0_db=4.0, comment="largest dci at n = 512"))
        pairs = [(1, a) for a in range(14, 26)]
        cases.append(single_slot(f"punct_al1_{build}", build, 301, pairs, esn0_db=8.0,
                                 comment="al1 across the puncturing range into shortening"))
        pairs = [(2, a) for a in range(38, 72)]
        chunk = CLASSES_PER_CELL * BUILDS[build]["cells"] if build == "large" else 16
        for part in range(0, len(pairs), chunk):
            cases.append(single_slot(f"punct_al2_{build}_{part // chunk}", build, 302 + part,
                                     pairs[part:part + chunk], esn0_db=6.0,
                                     comment="al2 across the puncturing range into shortening"))
        cases.append(single_slot(f"punct_al4_{build}", build, 303,
                                 [(4, 139), (4, 140), (4, 100), (4, 60)], esn0_db=4.0,
                                 comment="al4 puncturing with the low-index freeze"))
        cases.append(single_slot(f"repetition_al16_{build}", build, 304,
                                 [(16, 1), (16, 5), (16, 11), (16, 12), (16, 13)], esn0_db=-4.0,
                                 comment="heavy repetition of small dcis"))
        shapes = [(2, False, 6, 2, 0), (3, False, 6, 2, 0), (1, True, 2, 2, 5), (1, True, 6, 3, 7),
                  (2, True, 2, 6, 100), (3, True, 3, 2, 274), (3, True, 6, 2, 31), (2, True, 6, 3, 1)]
        for index, shape in enumerate(shapes):
            cases.append(single_slot(f"coreset_shape{index}_{build}", build, 400 + index,
                                     [(16, 30), (8, 57), (4, 39), (2, 20), (1, 12)], esn0_db=6.0,
                                     coreset=shaped_coreset(*shape),
                                     comment="coreset of {} symbols, interleaved {}, L {}, R {}, "
                                     "shift {}".format(*shape)))
        cases.append(css_uss(build, 501, True))
        cases.append(css_uss(build, 502, False))
        clipped = single_slot(f"clipped_{build}", build, 600,
                              [(1, 20), (2, 60), (4, 140), (8, 3), (16, 140)], esn0_db=25.0,
                              comment="clipped high-snr codewords")
        cases.append(clipped)
    os.makedirs(out_dir, exist_ok=True)
    for slot in cases:
        slot.write(os.path.join(out_dir, slot.name + ".case"), command)
        print(f"{slot.name}: {len(slot.desc)} descriptors, {len(slot.cand)} candidates, "
              f"{len(slot.tx)} dcis")


# merging of identical pairs

def shared_desc(slot, cell, rnti_set, sizes, cinit, first, count):
    """A descriptor over candidate table entries that another descriptor already lists."""
    assert first + count <= len(slot.cand)
    slot.desc.append((cell, rnti_set, list(sizes), cinit, first, count))
    assert len(slot.desc) <= slot.limits["desc"]
    return len(slot.desc) - 1


def merge_shared(build, seed):
    """Shared candidates whose descriptors carry overlapping, disjoint and empty RNTI sets."""
    slots = []

    slot = Slot(f"merge_shared_{build}_overlap", build, seed, "overlapping rnti sets on shared candidates")
    pool = slot.make_pool()
    slot.set_mask(1, [0, 1, 2, 3])
    slot.set_mask(2, [2, 3, 4, 5])
    slot.set_mask(3, [6, 7])
    slot.add_cell(0, Coreset(0, 48, 2, True, 2, 2, 11), 7.0)
    cinit = pdcch_cinit(0, 321)
    d0 = slot.add_desc(0, 1, [41], cinit, [(0, 4), (8, 8), (16, 4), (24, 2)])
    d1 = shared_desc(slot, 0, 2, [41, 57], cinit, 0, 4)
    d2 = slot.add_desc(0, 3, [41], cinit, [(0, 4), (32, 8)])
    slot.transmit(d2, 4, 41, pool[7])
    slot.transmit(d0, 1, 41, pool[2])
    slot.transmit(d1, 2, 57, pool[4])
    slot.transmit(d1, 3, 41, pool[5])
    slot.transmit(d2, 5, 41, pool[6])
    slots.append(slot)

    slot = Slot(f"merge_shared_{build}_disjoint", build, seed + 1, "disjoint rnti sets on shared candidates")
    pool = slot.make_pool()
    slot.set_mask(4, [8, 9])
    slot.set_mask(5, [10, 11])
    slot.add_cell(0, Coreset(0, 24, 1, False, 6, 2, 0), 7.0)
    cinit = pdcch_cinit(pool[10], 0x155)
    d0 = slot.add_desc(0, 4, [30], cinit, [(0, 8), (8, 4), (12, 2)])
    d1 = shared_desc(slot, 0, 5, [30], cinit, 0, 3)
    d2 = slot.add_desc(0, 4, [30], cinit, [(0, 8)])
    slot.transmit(d2, 3, 30, pool[9])
    slot.transmit(d1, 1, 30, pool[10])
    slot.transmit(d0, 2, 30, pool[8])
    slots.append(slot)

    slot = Slot(f"merge_shared_{build}_creator", build, seed + 2,
                "the creating descriptor holds no rnti of the dci, empty and invalid entries")
    pool = slot.make_pool()
    slot.pool[3]["valid"] = False
    slot.pool[12]["valid"] = False
    slot.set_mask(6, [12])
    slot.set_mask(7, [1])
    slot.set_mask(8, [1, 2])
    slot.set_mask(9, [2])
    slot.set_mask(10, [3, 4])
    slot.add_cell(0, Coreset(0, 24, 3, False, 6, 2, 0), 7.0)
    slot.add_cell(1, Coreset(2, 16, 1, True, 6, 2, 40), 7.0)
    cinit = pdcch_cinit(0, 77)
    d0 = slot.add_desc(0, 6, [20], cinit, [(0, 16), (16, 4)])
    d1 = shared_desc(slot, 0, 7, [20], cinit, 0, 2)
    d2 = shared_desc(slot, 0, 8, [20], cinit, 0, 2)
    d3 = shared_desc(slot, 0, 9, [20], cinit, 0, 1)
    d4 = shared_desc(slot, 0, 10, [20], cinit, 1, 1)
    d5 = slot.add_desc(1, 7, [20], cinit, [(0, 16)])
    slot.transmit(d3, 0, 20, pool[2])
    slot.transmit(d1, 1, 20, pool[1])
    slot.transmit(d5, 2, 20, pool[1])
    assert d0 == 0 and d2 == 2 and d4 == 4
    slots.append(slot)
    return slots


def merge_cinit(build, seed):
    slot = Slot(f"merge_cinit_{build}", build, seed, "same candidates and size under two scrambling inits")
    pool = slot.make_pool()
    slot.set_mask(0, [0, 1, 2])
    slot.set_mask(1, [3, 4])
    slot.set_mask(2, [5])
    slot.add_cell(0, Coreset(0, 24, 2, True, 6, 2, 3), 7.0)
    css = pdcch_cinit(0, 500)
    uss = pdcch_cinit(pool[3], 0x2F1)
    d0 = slot.add_desc(0, 0, [41], css, [(0, 4), (8, 8)])
    d1 = shared_desc(slot, 0, 1, [41], uss, 0, 2)
    d2 = slot.add_desc(0, 2, [41], css, [(0, 4), (16, 4)])
    slot.transmit(d1, 0, 41, pool[3])
    slot.transmit(d0, 1, 41, pool[1])
    slot.transmit(d2, 3, 41, pool[5])
    return [slot]


def merge_sizes(build, seed):
    slot = Slot(f"merge_sizes_{build}", build, seed, "sizes shared by part of the descriptors")
    pool = slot.make_pool()
    slot.set_mask(0, [0, 1])
    slot.set_mask(1, [2, 3])
    slot.set_mask(2, [4])
    slot.set_mask(3, [5])
    slot.add_cell(0, Coreset(0, 40, 1, False, 6, 2, 0), 7.0)
    cinit = pdcch_cinit(0, 900)
    d0 = slot.add_desc(0, 0, [39, 57], cinit, [(0, 4), (8, 4), (16, 8)])
    d1 = shared_desc(slot, 0, 1, [57, 70], cinit, 0, 3)
    d2 = slot.add_desc(0, 2, [30, 30], cinit, [(24, 2)])
    d3 = slot.add_desc(0, 3, [45], cinit, [(32, 4), (32, 4)])
    slot.set_mask(4, [6])
    shared_desc(slot, 0, 4, [57, 39], cinit, 0, 3)
    slot.transmit(d1, 0, 57, pool[2])
    slot.transmit(d1, 1, 70, pool[3])
    slot.transmit(d0, 2, 39, pool[0])
    slot.transmit(d2, 3, 30, pool[4])
    slot.transmit(d3, 4, 45, pool[5])
    return [slot]


def write_case_files(out_dir, command, makers, describe):
    """The slots of each (prefix, maker, seed) in one case file per build, in maker order."""
    os.makedirs(out_dir, exist_ok=True)
    for build in ("large", "small"):
        for prefix, maker, seed in makers:
            path = os.path.join(out_dir, f"{prefix}_{build}.case")
            for index, slot in enumerate(maker(build, seed)):
                slot.write(path, command, "w" if index == 0 else "a")
                print(describe(slot))


def make_merge_cases(out_dir, command):
    makers = (("merge_shared", merge_shared, 700), ("merge_cinit", merge_cinit, 710),
              ("merge_sizes", merge_sizes, 720))
    write_case_files(out_dir, command, makers,
                     lambda slot: f"{slot.name}: {len(slot.desc)} descriptors, {len(slot.cand)} candidates, "
                                  f"{len(slot.tx)} dcis")


# rate-matching boundaries, TS 38.212 clauses 5.3.1 and 5.4.1.1

def prefreeze_limit(e, n, mode):
    return tables.prefreeze_limit(e, n) if mode == "puncturing" else 0


def prefreeze_binds(k, e, n, mode):
    """True when the low-index freeze removes a position that would otherwise carry info."""
    limit = prefreeze_limit(e, n, mode)
    if limit == 0:
        return False
    punctured = set(subblock_pattern(n)[: n - e].tolist())
    order, _ = generate_5g_ranking(0, n, sort=False)
    usable = [int(i) for i in order if int(i) not in punctured]
    return min(usable[len(usable) - k:]) < limit


def rate_match_state(a_bits, al):
    k, e, n, mode = code_params(a_bits, al)
    if k > e:
        return ("invalid",)
    return (n, mode, prefreeze_limit(e, n, mode), prefreeze_binds(k, e, n, mode))


def boundary_sizes(al, sizes=range(1, 141)):
    """Both sides of every size step that changes N, the mode, validity or the pre-freeze."""
    sizes = list(sizes)
    found = {sizes[0], sizes[-1]}
    for a, b in zip(sizes, sizes[1:]):
        if rate_match_state(a, al) != rate_match_state(b, al):
            found.update((a, b))
    return sorted(found)


def listed_slots(prefix, build, seed, pairs, esn0_db, comment):
    """Each (al, size) pair on its own candidate, one size per descriptor, a dci on every
    valid pair; split into slots as the build's cells, classes and descriptors allow."""
    limits = BUILDS[build]
    per_slot = min(limits["cells"] * CLASSES_PER_CELL, limits["desc"])
    chunks = [pairs[i:i + per_slot] for i in range(0, len(pairs), per_slot)]
    slots = []
    for index, chunk in enumerate(chunks):
        name = f"{prefix}_{build}" if len(chunks) == 1 else f"{prefix}_{build}_{index}"
        slot = Slot(name, build, seed + index, comment)
        rng = slot.rng
        pool = slot.make_pool()
        slot.set_mask(0, range(16))
        for cell in range(limits["cells"]):
            items = chunk[cell * CLASSES_PER_CELL:(cell + 1) * CLASSES_PER_CELL]
            if not items:
                break
            items = sorted(items, key=lambda pair: -pair[0])
            cces = sum(al for al, _ in items)
            slot.add_cell(cell, Coreset(slot.next_base16(), max(cces, 6), 1, False, 6, 2, 0), esn0_db)
            cinit = pdcch_cinit(0, int(rng.integers(0, 1008)))
            cce = 0
            for al, size in items:
                d = slot.add_desc(cell, 0, [size], cinit, [(cce, al)])
                k, e, _, _ = code_params(size, al)
                if k <= e:
                    slot.transmit(d, slot.desc[d][4], size, int(rng.choice(pool)))
                cce += al
        slots.append(slot)
    return slots


def make_corner_cases(out_dir, command):
    cases = []
    for build in ("large", "small"):
        pairs = [(al, a) for al in (1, 2, 4, 8, 16) for a in boundary_sizes(al)]
        cases += listed_slots("punct_bound", build, 310, pairs, 12.0,
                              "sizes on both sides of every rate-matching boundary")
        pairs = [(16, a) for a in (1, 2, 139, 140)]
        cases += listed_slots("repetition_al16_edges", build, 320, pairs, -4.0,
                              "heavy repetition at the smallest and largest sizes")
    os.makedirs(out_dir, exist_ok=True)
    for slot in cases:
        slot.write(os.path.join(out_dir, slot.name + ".case"), command)
        print(f"{slot.name}: {len(slot.desc)} descriptors, {len(slot.tx)} dcis")


# bler frames and reference summaries

BLER_POINTS = {
    (2, 40): (-1.5, -1.0, -0.5, 0.0, 0.5, 1.0, 1.5),
    (4, 60): (-4.0, -3.5, -3.0, -2.5, -2.0, -1.5, -1.0),
    (8, 100): (-5.5, -5.0, -4.5, -4.0, -3.5, -3.0, -2.5),
}


def bler_point(frames_dir, out_dir, esn0_db, frames, command, frames_only=False, seed=7000):
    """Writes the frames of one Es/N0 point as slots and the reference summary, whose
    decoded lines hold the reference's decision on every frame of each level.

    With frames_only the reference decode is skipped and the frames are checked against
    the committed summary instead, so a changed generator cannot pass unnoticed. The
    frames then take their decisions from the summary."""
    summary = os.path.join(out_dir, f"bler_esn0_{esn0_db:g}.ref")
    kept = []
    if frames_only:
        if not os.path.exists(summary):
            print(f"esn0 {esn0_db:g}: no summary {summary}")
            return False
        with open(summary) as handle:
            kept = [line.split() for line in handle if line.split()[0] in ("point", "decoded")]
    lines = [f"# generated by {command}", f"esn0 {esn0_db:g}", f"frames {frames}",
             f"scale {LLR_SCALE:g}"]
    made = []
    for al, size in [pair for pair, points in BLER_POINTS.items() if esn0_db in points]:
        point_seed = seed + int(round(esn0_db * 10)) * 16 + al
        rng = np.random.default_rng(point_seed)
        per_slot = BANK_CCES // al
        decisions = []
        if frames_only:
            decoded = [k for k in kept if k[0] == "decoded" and k[1] == str(al)]
            point = [k for k in kept if k[0] == "point" and k[1] == str(al)]
            if len(decoded) != 1 or len(point) != 1:
                print(f"esn0 {esn0_db:g} al {al}: the summary has no decoded line for this level")
                return False
            decisions = bits_from_hex(decoded[0][2], frames)
            if frames - sum(decisions) != int(point[0][4]):
                print(f"esn0 {esn0_db:g} al {al}: decoded line and error count of {summary} differ")
                return False
        digest = hashlib.sha256()
        for start in range(0, frames, per_slot):
            slot = Slot(f"bler_al{al}_{start // per_slot}", "large", point_seed, "bler frames")
            slot.rng = rng
            slot.reference = False
            pool = slot.make_pool(1)
            slot.set_mask(0, [0])
            count = min(per_slot, frames - start)
            slot.add_cell(0, Coreset(0, count * al, 1, False, 6, 2, 0), esn0_db)
            cands = [(f * al, al) for f in range(count)]
            slot.add_desc(0, 0, [size], pdcch_cinit(0, 1), cands)
            for f in range(count):
                slot.transmit(0, f, size, pool[0])
            slot.render()
            if not frames_only:
                llrs = [slot.candidate_llr(t) for t in slot.tx]
                for t, found in zip(slot.tx, reference_decode(llrs, size, al, {pool[0]})):
                    decisions.append(int(pool[0] in found and np.array_equal(found[pool[0]], t["payload"])))
            for f, t in enumerate(slot.tx):
                t["ok"] = decisions[start + f]
            digest.update(slot.quant[0].astype(np.int8).tobytes())
            if frames_dir:
                os.makedirs(frames_dir, exist_ok=True)
                path = os.path.join(frames_dir, f"bler_esn0_{esn0_db:g}_al{al}.case")
                slot.write(path, command, "w" if start == 0 else "a")
        errors = frames - sum(decisions)
        made.append(f"point {al} {size} {frames} {errors} {errors / frames:.5f} {point_seed} "
                    f"{digest.hexdigest()[:16]}".split())
        lines.append(" ".join(made[-1]))
        lines.append(f"decoded {al} {hex_bits(decisions)}")
        if not frames_only:
            print(f"esn0 {esn0_db:g} al {al} size {size}: {errors}/{frames} reference errors")
    if not frames_only:
        with open(summary, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        return True
    point_lines = [k for k in kept if k[0] == "point"]
    same = [k[1:4] + k[6:] for k in point_lines] == [m[1:4] + m[6:] for m in made]
    print(f"esn0 {esn0_db:g}: frames {'match' if same else 'DIFFER FROM'} {summary}")
    return same


# pbch cases, frames and noise

PBCH_PER_SLOT = BANK_CCES // PBCH_AL
PBCH_AWGN_ESN0 = -5.0
PBCH_BLER_ESN0 = (-9.5, -9.0, -8.5, -8.0, -7.5, -7.0, -6.5)


def pbch_basic(build, seed):
    """v 0 to 7 on PBCHs 0 to 7 of a cell, each PBCH its own descriptor of one hypothesis,
    at N_ID 0, 1007 and a random one, noiseless and at PBCH_AWGN_ESN0."""
    slots = []
    rng = np.random.default_rng(seed)
    n_ids = (0, MAX_N_ID, int(rng.integers(1, MAX_N_ID)))
    for noiseless in (True, False):
        kind = "noiseless" if noiseless else "awgn"
        esn0 = 0.0 if noiseless else PBCH_AWGN_ESN0
        groups = [n_ids] if build == "large" else [(n_id,) for n_id in n_ids]
        for part, group in enumerate(groups):
            name = f"pbch_basic_{build}_{kind}" + ("" if build == "large" else f"_{part}")
            n_id_text = ", ".join(str(n_id) for n_id in group)
            slot = Slot(name, build, seed + len(slots), f"pbch hypotheses 0 to 7, {kind}, n_id {n_id_text}")
            slot.rng = rng
            for cell, n_id in enumerate(group):
                slot.add_pbch_cell(cell, slot.next_base16(), PBCH_HYPOTHESES, esn0)
                if noiseless:
                    slot.noiseless.add(cell)
                order = rng.permutation(PBCH_HYPOTHESES)
                for j, v in enumerate(order):
                    slot.add_pbch_desc(cell, n_id, 1 << int(v), [PBCH_AL * j])
                    slot.transmit_pbch(cell, PBCH_AL * j, n_id, int(v))
            slots.append(slot)
    return slots


def pbch_two_ssb(build, seed):
    """Two PBCHs of consecutive SSB indices in one 16-CCE block, then a second block for
    the same cell with new payloads."""
    rng = np.random.default_rng(seed)
    n_id = int(rng.integers(0, MAX_N_ID + 1))
    first_v = 2 * int(rng.integers(0, PBCH_HYPOTHESES // 2))
    slots = []
    for name in ("first", "second"):
        slot = Slot(f"pbch_two_ssb_{build}_{name}", build, seed, f"two pbchs in one block, {name} block")
        slot.rng = rng
        slot.add_pbch_cell(0, 0, 2, PBCH_AWGN_ESN0, Coreset(0, 16, 2, True, 2, 2, 5))
        if slots:
            slot.desc, slot.cand, slot.v_masks = slots[0].desc, slots[0].cand, slots[0].v_masks
        else:
            for j in range(2):
                slot.add_pbch_desc(0, n_id, 1 << (first_v + j), [PBCH_AL * j], ignored=True)
        for j in range(2):
            slot.transmit_pbch(0, PBCH_AL * j, n_id, first_v + j)
        slots.append(slot)
    return slots


def pbch_hypotheses(build, seed):
    """One PBCH under every hypothesis from two descriptors, and some of them from a third."""
    slot = Slot(f"pbch_hypotheses_{build}", build, seed, "every hypothesis, merged across descriptors")
    n_id = int(slot.rng.integers(0, MAX_N_ID + 1))
    v = int(slot.rng.integers(0, PBCH_HYPOTHESES))
    slot.add_pbch_cell(0, 0, 1, PBCH_AWGN_ESN0)
    slot.add_pbch_desc(0, n_id, 0xFF, [0])
    slot.add_pbch_desc(0, n_id, 0xFF, [0])
    slot.add_pbch_desc(0, n_id, (1 << v) | 0x0F, [0])
    slot.transmit_pbch(0, 0, n_id, v)
    return [slot]


def make_pbch_cases(out_dir, command):
    makers = (("pbch_basic", pbch_basic, 1100), ("pbch_two_ssb", pbch_two_ssb, 1110),
              ("pbch_hypotheses", pbch_hypotheses, 1120))
    write_case_files(out_dir, command, makers,
                     lambda slot: f"{slot.name}: {len(slot.desc)} descriptors, {len(slot.pbch_tx)} pbchs, "
                                  f"{sum(slot.pbch_decisions())} decoded by the reference")


def pbch_bler_slots(esn0_db, frames, build, seed):
    """One cell of up to 32 PBCHs per slot, one descriptor of one hypothesis, v cycling by slot."""
    rng = np.random.default_rng(seed)
    slots = []
    for start in range(0, frames, PBCH_PER_SLOT):
        index = start // PBCH_PER_SLOT
        slot = Slot(f"pbch_bler_{index}", build, seed, "pbch bler frames")
        slot.rng = rng
        slot.reference = False
        count = min(PBCH_PER_SLOT, frames - start)
        n_id = int(rng.integers(0, MAX_N_ID + 1))
        v = index % PBCH_HYPOTHESES
        slot.add_pbch_cell(0, 0, count, esn0_db)
        slot.add_pbch_desc(0, n_id, 1 << v, [PBCH_AL * j for j in range(count)])
        for j in range(count):
            slot.transmit_pbch(0, PBCH_AL * j, n_id, v)
        slot.render()
        slots.append(slot)
    return slots


def bits_from_hex(text, count):
    return [(int(text[i // 4], 16) >> (3 - i % 4)) & 1 for i in range(count)]


def pbch_bler_point(frames_dir, out_dir, esn0_db, frames, command, frames_only=False, build="large",
                    seed=9000):
    """Writes the PBCH frames of one Es/N0 point and the reference summary, whose decoded
    line holds the reference's decision on every frame. With frames_only the frames are
    checked against the committed summary and take their decisions from it."""
    point_seed = seed + int(round(esn0_db * 10)) * 16
    summary = os.path.join(out_dir, f"pbch_bler_esn0_{esn0_db:g}.ref")
    slots = pbch_bler_slots(esn0_db, frames, build, point_seed)
    digest = hashlib.sha256()
    for slot in slots:
        digest.update(slot.quant[0].astype(np.int8).tobytes())
    if frames_only:
        if not os.path.exists(summary):
            print(f"esn0 {esn0_db:g}: no pbch summary {summary}")
            return False
        with open(summary) as handle:
            kept = [line.split() for line in handle if line.split()[0] in ("point", "decoded")]
        point = [k for k in kept if k[0] == "point"]
        decoded = [k for k in kept if k[0] == "decoded"]
        same = (len(point) == 1 and len(decoded) == 1 and
                point[0][1:4] + point[0][6:] == [str(PBCH_AL), str(PBCH_A), str(frames),
                                                 str(point_seed), digest.hexdigest()[:16]])
        print(f"esn0 {esn0_db:g}: pbch frames {'match' if same else 'DIFFER FROM'} {summary}")
        if not same:
            return False
        decisions = bits_from_hex(decoded[0][1], frames)
    else:
        decisions = []
        for slot in slots:
            found = pbch_reference_decode([slot.pbch_llr(t) for t in slot.pbch_tx])
            decisions += [int(f is not None and np.array_equal(f, t["payload"]))
                          for f, t in zip(found, slot.pbch_tx)]
        errors = frames - sum(decisions)
        lines = [f"# generated by {command}", f"esn0 {esn0_db:g}", f"frames {frames}",
                 f"scale {LLR_SCALE:g}",
                 f"point {PBCH_AL} {PBCH_A} {frames} {errors} {errors / frames:.5f} {point_seed} "
                 f"{digest.hexdigest()[:16]}", f"decoded {hex_bits(decisions)}"]
        with open(summary, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        print(f"esn0 {esn0_db:g} pbch: {errors}/{frames} reference errors")
    if frames_dir:
        os.makedirs(frames_dir, exist_ok=True)
        path = os.path.join(frames_dir, f"pbch_bler_esn0_{esn0_db:g}.case")
        for index, slot in enumerate(slots):
            for j, t in enumerate(slot.pbch_tx):
                t["ok"] = decisions[index * PBCH_PER_SLOT + j]
            slot.write(path, command, "w" if index == 0 else "a")
    return True


PBCH_NOISE_PBCHS = 250
PBCH_NOISE_GROUP = 4
PBCH_NOISE_ESN0 = (-14.0, -9.0, -4.0, 0.0, 4.0, 8.0, 14.0, 20.0)
PBCH_NOISE_FIXED = {"zero": (0,), "saturated": (127, -127, -128), "plus": (127,), "minus": (-127,),
                    "min": (-128,)}
PBCH_NOISE_GROUPS_PER_SLOT = {"large": 4, "small": 1}


def pbch_noise_groups(seed):
    """Groups of up to four noise-only PBCHs, each group one cell under one N_ID: Gaussian
    noise at the levels in turn (the Es/N0 at which a unit-energy signal would have been
    received), then one group of each fixed kind."""
    rng = np.random.default_rng(seed)
    groups = []
    for start in range(0, PBCH_NOISE_PBCHS, PBCH_NOISE_GROUP):
        pbchs = min(PBCH_NOISE_GROUP, PBCH_NOISE_PBCHS - start)
        esn0 = PBCH_NOISE_ESN0[len(groups) % len(PBCH_NOISE_ESN0)]
        n0 = 10 ** (-esn0 / 10)
        llr = 2 * np.sqrt(2) * rng.normal(0, np.sqrt(n0 / 2), pbchs * PBCH_E) / n0
        quant = np.clip(np.round(llr * LLR_SCALE), -128, 127).astype(int)
        groups.append({"kind": "gauss", "esn0": esn0, "llr": llr.reshape(pbchs, PBCH_E), "quant": quant,
                       "n_id": int(rng.integers(0, MAX_N_ID + 1))})
    for kind, values in PBCH_NOISE_FIXED.items():
        quant = rng.choice(values, PBCH_NOISE_GROUP * PBCH_E)
        groups.append({"kind": kind, "esn0": 0.0, "llr": quant.reshape(PBCH_NOISE_GROUP, PBCH_E) / LLR_SCALE,
                       "quant": quant, "n_id": int(rng.integers(0, MAX_N_ID + 1))})
    return groups


def pbch_noise(frames_dir, out_dir, command, frames_only=False, build="large", seed=8000):
    """Writes the noise-only PBCH slots, every PBCH under all eight hypotheses, and the
    summary with the reference's CRC passes per group, which should be none."""
    summary = os.path.join(out_dir, "pbch_noise.ref")
    groups = pbch_noise_groups(seed)
    digest = hashlib.sha256()
    lines = [f"# generated by {command}", f"seed {seed}", f"scale {LLR_SCALE:g}"]
    false_total = 0
    for index, group in enumerate(groups):
        digest.update(group["quant"].astype(np.int8).tobytes())
        passed = 0
        if not frames_only:
            llrs = [llr * (1 - 2 * pbch_gold(group["n_id"], v)) for llr in group["llr"]
                    for v in range(PBCH_HYPOTHESES)]
            passed = sum(f is not None for f in pbch_reference_decode(llrs))
        false_total += passed
        lines.append(f"group {index} {group['kind']} {group['esn0']:g} {len(group['llr'])} "
                     f"{group['n_id']} {passed}")
    pbchs = sum(len(group["llr"]) for group in groups)
    lines.append(f"noise {pbchs} {pbchs * PBCH_HYPOTHESES} {false_total} {digest.hexdigest()[:16]}")
    if frames_only:
        if not os.path.exists(summary):
            print(f"pbch noise: no summary {summary}")
            return False
        with open(summary) as handle:
            kept = [line.split() for line in handle if line.split()[0] in ("group", "noise")]
        made = [line.split() for line in lines if line.split()[0] in ("group", "noise")]
        same = len(kept) == len(made) and all(
            k[:6] == m[:6] if k[0] == "group" else k[1:3] + k[4:] == m[1:3] + m[4:]
            for k, m in zip(kept, made))
        print(f"pbch noise: frames {'match' if same else 'DIFFER FROM'} {summary}")
        if not same:
            return False
    else:
        with open(summary, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        print(f"pbch noise: {pbchs} pbchs, {pbchs * PBCH_HYPOTHESES} decodes, "
              f"{false_total} reference crc passes")
    if not frames_dir:
        return True
    os.makedirs(frames_dir, exist_ok=True)
    path = os.path.join(frames_dir, "pbch_noise.case")
    per_slot = PBCH_NOISE_GROUPS_PER_SLOT[build]
    for start in range(0, len(groups), per_slot):
        part = groups[start:start + per_slot]
        cells = ", ".join(f"{cell}: {group['kind']} {group['esn0']:g}" for cell, group in enumerate(part))
        slot = Slot(f"pbch_noise_{start // per_slot}", build, seed, f"noise-only pbchs, cells {cells}")
        slot.reference = False
        for cell, group in enumerate(part):
            slot.add_pbch_cell(cell, 2 * cell, len(group["llr"]), group["esn0"])
            slot.fixed[cell] = group["quant"]
            slot.add_pbch_desc(cell, group["n_id"], 0xFF, [PBCH_AL * j for j in range(len(group["llr"]))])
        slot.write(path, command, "w" if start == 0 else "a")
    return True


def self_test():
    rng = np.random.default_rng(1)
    ok = True
    assert np.array_equal(gold(0x1234567, 300), np.array(py3gpp.nrPRBS(0x1234567, 300), int))
    for al in (1, 2, 4, 8, 16):
        for size in (1, 11, 12, 20, 23, 24, 39, 70, 71, 84, 100, 140):
            k, e, n, mode = code_params(size, al)
            if k > e:
                continue
            payload = rng.integers(0, 2, size)
            bits = dci_encode(payload, 0xBEEF, al)
            if mode == "repetition":
                c = dci_crc_block(payload, 0xBEEF)
                coded = py3gpp.nrPolarEncode(c, e, nmax=int(np.log2(n)), iil=True)
                if not np.array_equal(coded, polar_codeword(c, k, e, n, mode)):
                    print(f"self test failed: encoder differs from nrPolarEncode at al {al} size {size}")
                    ok = False
            found = reference_decode([8.0 * (1 - 2 * bits)], size, al, {0xBEEF, 0x1234})[0]
            if 0xBEEF not in found or not np.array_equal(found[0xBEEF], payload) or 0x1234 in found:
                print(f"self test failed: al {al} size {size} {mode}")
                ok = False
    ok &= pbch_self_test(rng)
    print("self test " + ("passed" if ok else "failed"))
    return ok


def pbch_self_test(rng):
    """Every PBCH step against py3gpp where it has one, and noiseless decodes."""
    failures = []
    k, e, n, mode = pbch_code()
    if (k, e, n, mode) != (56, 864, 512, "repetition"):
        failures.append(f"code parameters {k} {e} {n} {mode}")
    payloads = [np.zeros(PBCH_A, int), np.ones(PBCH_A, int)] + [rng.integers(0, 2, PBCH_A) for _ in range(6)]
    cases = []
    for index, payload in enumerate(payloads):
        n_id = (0, MAX_N_ID, int(rng.integers(1, MAX_N_ID)))[index % 3]
        c = pbch_crc_block(payload)
        if not np.array_equal(c, py3gpp.nrCRCEncode(payload, "24C")[:, 0]):
            failures.append(f"crc differs from nrCRCEncode for payload {index}")
        coded = py3gpp.nrPolarEncode(c, e, nmax=int(np.log2(n)), iil=True)
        if not np.array_equal(polar_codeword(c, k, e, n, mode), coded):
            failures.append(f"encoder differs from nrPolarEncode for payload {index}")
        bits = pbch_encode(payload)
        if not np.array_equal(bits, py3gpp.nrRateMatchPolar(np.array(coded, int), k, e)):
            failures.append(f"rate matching differs from nrRateMatchPolar for payload {index}")
        for v in range(PBCH_HYPOTHESES):
            sequence = pbch_gold(n_id, v)
            if not np.array_equal(sequence, np.array(py3gpp.nrPBCHPRBS(n_id, v, e), int)):
                failures.append(f"gold sequence differs from nrPBCHPRBS for n_id {n_id} v {v}")
            symbols = py3gpp.nrSymbolModulate(bits ^ sequence, "qpsk")
            if not np.allclose(symbols, py3gpp.nrPBCH(n_id, v, bits)):
                failures.append(f"scrambled symbols differ from nrPBCH for n_id {n_id} v {v}")
        cases.append((payload, n_id, index % PBCH_HYPOTHESES, bits))

    # noiseless frames under their own and under the next hypothesis
    llrs = []
    for payload, n_id, v, bits in cases:
        received = 8.0 * (1 - 2 * (bits ^ pbch_gold(n_id, v)))
        llrs.append(received * (1 - 2 * pbch_gold(n_id, v)))
        llrs.append(received * (1 - 2 * pbch_gold(n_id, (v + 1) % PBCH_HYPOTHESES)))
        scrambled, crc = py3gpp.nrBCHDecode(1 - 2 * bits, 8)
        if crc != 0 or not np.array_equal(scrambled, payload):
            failures.append(f"nrBCHDecode does not return payload of n_id {n_id}")
    found = pbch_reference_decode(llrs)
    for index, (payload, n_id, v, _) in enumerate(cases):
        if found[2 * index] is None or not np.array_equal(found[2 * index], payload):
            failures.append(f"reference does not decode n_id {n_id} v {v}")
        if found[2 * index + 1] is not None:
            failures.append(f"reference passes the crc of n_id {n_id} under v {v + 1}")

    # the whole py3gpp chain from the MIB, its a' taken back by nrBCHDecode
    for trial in range(4):
        mib = rng.integers(0, 2, 24)
        sfn = int(rng.integers(0, 1024))
        n_id = int(rng.integers(0, MAX_N_ID + 1))
        coded = np.array(py3gpp.nrBCH(mib, sfn, trial % 2, 8, 0, n_id), int)
        scrambled, crc = py3gpp.nrBCHDecode(1 - 2 * coded, 8)
        if crc != 0 or not np.array_equal(pbch_encode(scrambled), coded):
            failures.append(f"encoder differs from nrBCH for sfn {sfn} n_id {n_id}")
    for failure in failures:
        print(f"self test failed: pbch {failure}")
    return not failures


# encoder vectors for the testbench transmitter

def hex_bits(bits):
    """Bits in order, the first in the top bit of the first digit, zero padded."""
    bits = list(int(b) for b in bits) + [0] * ((-len(bits)) % 4)
    return "".join(f"{8 * a + 4 * b + 2 * c + d:x}" for a, b, c, d in zip(*[iter(bits)] * 4))


def stream_positions(cs):
    """Stream REG slot (CCE x 6 + place in its stream order) of every CORESET REG."""
    place = {}
    for cce in range(cs.num_cce):
        for slot, reg in enumerate(cs.cce_regs(cce)):
            place[reg] = cce * 6 + slot
    return place


def encoder_vectors(path, command, seed=900):
    rng = np.random.default_rng(seed)
    lines = [f"# generated by {command}",
             "# code A AL RNTI CINIT PAYLOAD BITS: scrambled rate-matched bits, hex, first bit in the top",
             "# map NUM_CCE D IL L R SHIFT FIRST_CCE AL REGS: stream REG slots in mapping order"]
    count = 0
    for al in (1, 2, 4, 8, 16):
        for size in range(1, 141):
            k, e, n, mode = code_params(size, al)
            if k > e:
                continue
            payload = rng.integers(0, 2, size)
            rnti = int(rng.integers(1, 0x10000))
            cinit = int(rng.integers(0, 1 << 31))
            bits = np.array(dci_encode(payload, rnti, al), int) ^ gold(cinit, e)
            lines.append(f"code {size} {al} {rnti:04x} {cinit:08x} {hex_bits(payload)} {hex_bits(bits)}")
            count += 1
    shapes = [(12, 2, False, 6, 2, 0), (18, 3, False, 6, 2, 0), (16, 1, True, 2, 2, 5),
              (24, 1, True, 6, 3, 7), (16, 2, True, 2, 6, 100), (18, 3, True, 3, 2, 274),
              (24, 3, True, 6, 2, 31), (24, 2, True, 6, 3, 1)]
    for _ in range(8):
        cs = random_coreset(rng, 0, 48)
        shapes.append((cs.num_cce, cs.duration, cs.interleaved, cs.bundle, cs.il_size, cs.shift))
    maps = 0
    for num_cce, duration, interleaved, bundle, il_size, shift in shapes:
        cs = Coreset(0, num_cce, duration, interleaved, bundle, il_size, shift)
        place = stream_positions(cs)
        for al in (1, 2, 4, 8, 16):
            for first in range(0, num_cce - al + 1, al):
                regs = [place[reg] for reg, re in cs.candidate_res(first, al) if re == 0]
                lines.append(f"map {num_cce} {duration} {int(interleaved)} {cs.bundle} {cs.il_size} "
                             f"{cs.shift} {first} {al} " + " ".join(str(r) for r in regs))
                maps += 1
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{path}: {count} codes, {maps} candidate maps")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    cases = sub.add_parser("cases", help="directed and blind slot cases")
    cases.add_argument("--out", default="dv/tests/cases")
    bler = sub.add_parser("bler", help="bler frames and floating-point reference summaries")
    bler.add_argument("--out", default="dv/tests/cases")
    bler.add_argument("--frames-dir", default="")
    bler.add_argument("--frames", type=int, default=2000)
    bler.add_argument("--frames-only", action="store_true",
                      help="write frames and check them against the committed summaries")
    bler.add_argument("--esn0", type=float, nargs="+",
                      default=sorted({p for points in BLER_POINTS.values() for p in points}))
    merge = sub.add_parser("merge", help="slots whose search spaces share candidates")
    merge.add_argument("--out", default="dv/tests/cases")
    throughput = sub.add_parser("throughput", help="slot throughput cases")
    throughput.add_argument("--out", default="dv/tests/cases")
    sub.add_parser("selftest", help="encoder against the reference decoder, noiseless")
    sub.add_parser("corners", help="rate-matching boundary and repetition edge cases").add_argument(
        "--out", default="dv/tests/cases")
    encoder = sub.add_parser("encoder", help="vectors for the testbench transmitter")
    encoder.add_argument("--out", default="dv/tests/cases/encoder_vectors.txt")
    sub.add_parser("pbch", help="directed pbch cases").add_argument("--out", default="dv/tests/cases")
    pbch_bler = sub.add_parser("pbch-bler", help="pbch bler frames and floating-point reference summaries")
    pbch_noise_parser = sub.add_parser("pbch-noise", help="noise-only pbch frames and their summary")
    for frames_parser in (pbch_bler, pbch_noise_parser):
        frames_parser.add_argument("--out", default="dv/tests/cases")
        frames_parser.add_argument("--frames-dir", default="")
        frames_parser.add_argument("--frames-only", action="store_true",
                                   help="write frames and check them against the committed summaries")
        frames_parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    pbch_bler.add_argument("--frames", type=int, default=2000)
    pbch_bler.add_argument("--esn0", type=float, nargs="+", default=PBCH_BLER_ESN0)
    args = parser.parse_args()
    kept = []
    skip = False
    for arg in sys.argv[1:]:
        if skip:
            skip = False
        elif arg in ("--out", "--frames-dir"):
            skip = True
        else:
            kept.append(arg)
    command = " ".join(["dv/scripts/gen_vectors.py"] + kept)
    if args.command == "selftest":
        return 0 if self_test() else 1
    if not self_test():
        return 1
    if args.command == "cases":
        make_cases(args.out, command)
    elif args.command == "merge":
        make_merge_cases(args.out, command)
    elif args.command == "corners":
        make_corner_cases(args.out, command)
    elif args.command == "encoder":
        encoder_vectors(args.out, command)
    elif args.command == "throughput":
        make_throughput(args.out, command)
    elif args.command == "pbch":
        make_pbch_cases(args.out, command)
    elif args.command in ("pbch-bler", "pbch-noise"):
        if args.frames_only and not args.frames_dir:
            print("--frames-only needs --frames-dir")
            return 1
        if args.command == "pbch-noise":
            return 0 if pbch_noise(args.frames_dir, args.out, command, args.frames_only, args.build) else 1
        ok = True
        for esn0 in args.esn0:
            ok &= pbch_bler_point(args.frames_dir, args.out, esn0, args.frames, command, args.frames_only,
                                  args.build)
        return 0 if ok else 1
    else:
        if args.frames_only and not args.frames_dir:
            print("--frames-only needs --frames-dir")
            return 1
        ok = True
        for esn0 in args.esn0:
            ok &= bler_point(args.frames_dir, args.out, esn0, args.frames, command, args.frames_only)
        return 0 if ok else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
