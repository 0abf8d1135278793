#!/usr/bin/env python3
"""Host model: lays out a case in memory, runs the reference model and writes the case files."""
import argparse
import json
import math
import pathlib
import sys
import time
from fractions import Fraction

import numpy as np

import bmb_numerics as nm
import bmb_refmodel as ref

ADDR_START = 0x12_3400_0000
RANDOM_DEFAULTS = {
    "count": 16,
    "sequences": 4,
    "d": [64, 128],
    "group": [1, 2, 4, 8, 16],
    "q_count": [1, 4],
    "ctx_len": [1, 600],
    "app_count": [0, 2],
    "causal": 0.5,
    "window": 0.2,
    "window_len": [1, 300],
    "q_beyond": 0.05,
    "spread": None,
}
RANDOM_ERROR_KINDS = ["page", "scale", "q", "app", "bt", "out", "lse", "app_k", "app_scale", "range"]
RESP_CODES = {"SLVERR": ref.RESP_SLVERR, "DECERR": ref.RESP_DECERR}
# Traffic a reset or an ABORT can wait for
RESET_EVENTS = ("fetch", "read", "write", "append", "abort", "apb", "summary", "between", "attend")
# Events of the sparse phases of the sequence named by param, with the tiles with candidates each needs
PHASE_EVENTS = {"summary": 1, "between": 1, "attend": 2}
# Registers read back after a reset: none, the engine state, or every register
RESET_CHECKS = ("none", "state", "all")
KV_FORMATS = {"int8": ref.KV_INT8, "fp8": ref.KV_FP8, "int4": ref.KV_INT4}
FP8_OPTIONS = ("fp8_bytes", "fp8_exp_sweep", "fp8_exp_random", "fp8_special")
FP8_TOP = 448.0
INT4_SPECIALS = ("minus8", "g0", "g15", "zero_scale")
INT4_APP_ROWS = ("ties", "boundary")
# Reads of a summary page, its scale beat and the summary table, and writes of a summary row and scale
SUMMARY_FAULTS = ("summary", "summary_scale", "sum_bt", "summary_row", "summary_row_scale")


# BF16 and host-side quantization

def to_bf16(values):
    """float64 array -> BF16 bit patterns (uint16), nearest even, subnormals flushed."""
    f32 = np.asarray(values, dtype=np.float32)
    bits = f32.view(np.uint32).astype(np.uint64)
    rounded = ((bits + 0x7FFF + ((bits >> 16) & 1)) >> 16).astype(np.uint16)
    rounded[(rounded & 0x7F80) == 0] = 0
    return rounded


def from_bf16(bits):
    bits = np.asarray(bits, dtype=np.uint16)
    out = (bits.astype(np.uint32) << 16).view(np.float32).astype(np.float64)
    out[(bits & 0x7F80) == 0] = 0.0
    return out


def host_quantize(rows):
    """Rows of floats -> (INT8 rows, BF16 scale bits, dequantized rows) for prefilled tokens."""
    rows = from_bf16(to_bf16(rows))
    absmax = np.abs(rows).max(axis=1)
    scale_bits = to_bf16(absmax / 127.0)
    scale = from_bf16(scale_bits)
    safe = np.where(scale > 0, scale, 1.0)
    q = np.clip(np.rint(rows / safe[:, None]), -127, 127).astype(np.int8)
    q[scale == 0] = 0
    return q, scale_bits, q.astype(np.float64) * scale[:, None]


def e4m3_values():
    """Float value of every E4M3 byte, NaN for 0x7F and 0xFF."""
    codes = np.arange(256)
    e = (codes >> 3) & 15
    m = codes & 7
    mag = np.where(e == 0, m * 2.0**-9, (8 + m) * 2.0 ** (e - 10))
    values = np.where(codes & 0x80, -mag, mag)
    values[(codes & 0x7F) == 0x7F] = np.nan
    return values


E4M3_VALUES = e4m3_values()


def to_e4m3(values):
    """Floats of magnitude at most 448 -> E4M3 bytes, nearest even, subnormals kept, no negative zero."""
    mag = np.abs(values)
    _, expo = np.frexp(mag)
    step = np.ldexp(1.0, np.maximum(expo - 1, -6) - 3)
    grid = np.minimum(np.rint(mag / step) * step, FP8_TOP)
    codes = np.searchsorted(E4M3_VALUES[:0x7F], grid)
    return np.where((values < 0) & (codes > 0), codes | 0x80, codes).astype(np.uint8)


def fp8_dequantize(codes, scale_bits):
    values = E4M3_VALUES[codes]
    values[np.isnan(values)] = 0.0
    return values * from_bf16(scale_bits)[:, None]


def host_quantize_fp8(rows, top=None):
    """Rows of floats -> (E4M3 rows, BF16 scale bits, dequantized rows) for prefilled tokens.

    Each row's absmax goes to its value of top (448 unless given), which sets its largest exponent field."""
    rows = from_bf16(to_bf16(rows))
    top = np.full(len(rows), FP8_TOP) if top is None else np.asarray(top, dtype=np.float64)
    absmax = np.abs(rows).max(axis=1)
    scale_bits = to_bf16(absmax / top)
    scale = from_bf16(scale_bits)
    safe = np.where(scale > 0, scale, 1.0)
    codes = to_e4m3(np.clip(rows / safe[:, None], -top[:, None], top[:, None]))
    codes[scale == 0] = 0
    return codes, scale_bits, fp8_dequantize(codes, scale_bits)


def host_quantize_int4(rows):
    """Rows of floats -> (q rows, sub-scale rows of D/32, BF16 scale bits, dequantized rows) for prefilled tokens."""
    rows = from_bf16(to_bf16(rows))
    tokens, d = rows.shape
    groups = rows.reshape(tokens, d // nm.INT4_GROUP, nm.INT4_GROUP)
    absmax = np.abs(rows).max(axis=1)
    group_max = np.abs(groups).max(axis=2)
    safe_max = np.where(absmax > 0, absmax, 1.0)
    sub = np.clip(np.ceil(nm.SUBSCALE_MAX * group_max / safe_max[:, None]), 0, nm.SUBSCALE_MAX).astype(np.int64)
    sub[absmax == 0] = 0
    scale_bits = to_bf16(absmax / nm.INT4_LEVELS)
    scale = from_bf16(scale_bits)
    step = scale[:, None] * sub
    safe = np.where(step > 0, step, 1.0)
    q = np.clip(np.rint(groups / safe[:, :, None]), -nm.INT4_MAX, nm.INT4_MAX).astype(np.int64)
    q[step == 0] = 0
    q = q.reshape(tokens, d)
    return q, sub, scale_bits, int4_dequantize(q, sub, scale_bits)


def int4_dequantize(q, sub, scale_bits):
    per_element = np.repeat(sub, nm.INT4_GROUP, axis=1)
    return q * per_element * from_bf16(scale_bits)[:, None]


def pack_int4_rows(q):
    """Token rows of signed nibbles -> packed bytes, low nibble first."""
    nibbles = (np.asarray(q) & 15).astype(np.uint8)
    return nibbles[:, 0::2] | nibbles[:, 1::2] << 4


def subscale_block(sub):
    """Sub-scales of a page's 16 tokens -> the nibbles of its 32-byte block, token-major, low nibble first."""
    flat = (np.asarray(sub).reshape(-1) & 15).astype(np.uint8)
    block = np.zeros(32, dtype=np.uint8)
    packed = flat[0::2] | flat[1::2] << 4
    block[:len(packed)] = packed
    return block


def int4_choices():
    """Absmax mantissas of the INT4 test rows, with the group sub-scales and tie elements each allows.

    For an 8-bit mantissa MA, a group at k x MA / 15 is BF16 when that is a whole number. Its
    tie elements are the values (n + 1/2) x MA x k / 105, n = 0..6, that are BF16 (at most 8
    significant bits), in units of the row's 2^e."""
    boundary = {}
    ties = {}
    for mant in range(128, 256):
        for k in range(1, nm.SUBSCALE_MAX):
            if mant * k % 15:
                continue
            boundary.setdefault(mant, []).append((k, []))
            found = []
            for n in range(7):
                value = Fraction((2 * n + 1) * mant * k, 2 * nm.INT4_LEVELS)
                odd = value.numerator
                while odd % 2 == 0:
                    odd //= 2
                if value.denominator & (value.denominator - 1) == 0 and odd < 256:
                    found.append(float(value))
            if found:
                ties.setdefault(mant, []).append((k, found))
    return boundary, ties


INT4_BOUNDARY, INT4_TIES = int4_choices()


# Address layout

class Allocator:
    def __init__(self, rng):
        self.rng = rng
        self.cursor = ADDR_START

    def take(self, size, align):
        """Next free block; small buffers get a random start so that their bursts cross 4 KB lines."""
        start = self.cursor
        if align < 4096:
            start += 32 * int(self.rng.integers(0, 128))
        else:
            start += align * int(self.rng.integers(0, 4))
        addr = -(-start // align) * align
        self.cursor = addr + max(size, 1)
        return addr


class Sequence:
    def __init__(self, seq_id, d):
        self.seq_id = seq_id
        self.d = d
        self.need_pages = 0
        self.pages = []
        self.k_float = None
        self.v_float = None
        self.kv_format = None
        self.fp8_options = {}
        self.int4_specials = []
        self.group_spread = 0.0
        self.reads_int4 = False
        self.appended = set()
        self.context = 0
        self.forced_pages = None
        self.pool_pages = None
        # summary table and pages of a sequence with sparse or SUMMARY descriptors
        self.summary = False
        self.sum_host = True
        self.sum_count = 0
        self.sum_pages = []
        self.sum_bt_ptr = 0
        self.sum_bt_bytes = 0
        self.summary_rows = None
        # pages whose summary the host writes, and those that the host or an append writes
        self.host_summaries = set()
        self.covered = set()


class Pool:
    def __init__(self, d, pool_pages):
        self.d = d
        self.pool_pages = pool_pages
        self.kv_base = 0
        self.scale_base = 0
        self.page_bytes = 32 * d
        self.side_bytes = ref.SIDE_BYTES


# Descriptor list from the case file

def expand_random(spec, rng):
    params = dict(RANDOM_DEFAULTS)
    params.update(spec)
    seqs = []
    for s in range(params["sequences"]):
        d = int(rng.choice(params["d"]))
        lo, hi = params["ctx_len"]
        seqs.append(dict(seq=s + 1, d=d, ctx=int(rng.integers(lo, hi + 1))))
        # fp8_share draws each sequence's format, and kv_format gives every sequence one
        if "int4_share" in params:
            draw = rng.random()
            share = params["int4_share"]
            seqs[-1]["kv_format"] = "int4" if draw < share else "fp8" if draw < share + params.get("fp8_share", 0) else "int8"
        elif "fp8_share" in params:
            seqs[-1]["kv_format"] = "fp8" if rng.random() < params["fp8_share"] else "int8"
        elif "kv_format" in params:
            seqs[-1]["kv_format"] = params["kv_format"]
        # a share of the FP8 sequences takes the host rows at random largest exponents
        if "fp8_exp_random" in params and seqs[-1].get("kv_format") == "fp8":
            seqs[-1]["fp8_exp_random"] = bool(rng.random() < params["fp8_exp_random"])

    heads = params.get("heads")
    descs = []
    rows = 0
    while (heads is None and len(descs) < params["count"]) or (heads is not None and rows < heads):
        seq = seqs[int(rng.integers(0, len(seqs)))]
        app = int(rng.integers(params["app_count"][0], params["app_count"][1] + 1))
        ctx_len = max(1, min(ref.MAX_CONTEXT, seq["ctx"] + app))
        app = min(app, ctx_len)
        seq["ctx"] = ctx_len
        group = int(rng.choice(params["group"]))
        q_count = int(rng.integers(params["q_count"][0], params["q_count"][1] + 1))
        if heads is not None:
            group = min(group, heads - rows)
            q_count = max(1, min(q_count, (heads - rows) // group))
        q_pos = max(0, ctx_len - q_count)
        if rng.random() < params["q_beyond"]:
            q_pos = ctx_len + int(rng.integers(0, 40))
        window = 0
        if rng.random() < params["window"]:
            window = int(rng.integers(params["window_len"][0], params["window_len"][1] + 1))
        entry = dict(seq=seq["seq"], d=seq["d"], group=group, q_count=q_count, q_pos=q_pos,
                     ctx_len=ctx_len, app_count=app, window=window,
                     causal=bool(rng.random() < params["causal"]))
        if params["spread"] is not None:
            entry["spread"] = float(rng.uniform(params["spread"][0], params["spread"][1]))
        if "kv_format" in seq:
            entry["kv_format"] = seq["kv_format"]
            if seq["kv_format"] == "fp8":
                entry.update({name: params[name] for name in FP8_OPTIONS if name in params})
                entry.pop("fp8_exp_random", None)
                if seq.get("fp8_exp_random"):
                    entry["fp8_exp_random"] = True
            if seq["kv_format"] == "int4":
                entry.update({name: params[name] for name in ("int4_specials", "int4_app_rows", "int4_group_spread")
                              if name in params})
        descs.append(entry)
        rows += group * q_count
    return descs


def sparse_random(descs, spec, rng):
    """Turns a share of the random sequences sparse: no window, SUMMARY on every descriptor, and top_k and L drawn
    per descriptor unless it stays dense."""
    sequences = sorted({desc["seq"] for desc in descs})
    chosen = [seq for seq in sequences if rng.random() < spec.get("share", 1.0)]
    host = {seq: bool(rng.random() < spec.get("sum_host", 1.0)) for seq in chosen}
    top_k = spec.get("top_k", [1, ref.TOPK_MAX])
    local = spec.get("local", [1, 8])
    for desc in descs:
        if desc["seq"] not in host:
            continue
        desc["window"] = 0
        desc["summary"] = True
        desc["sum_host"] = host[desc["seq"]]
        if rng.random() < spec.get("dense", 0.0):
            continue
        desc["top_k"] = int(rng.integers(top_k[0], top_k[1] + 1))
        high = local[1]
        if spec.get("candidates"):
            # L stays at or below the last page of the first tile, which has the fewest candidates
            first = min(desc["q_pos"], desc["ctx_len"] - 1) if desc["causal"] else desc["ctx_len"] - 1
            high = min(high, first >> 4)
            if high < local[0]:
                raise ValueError(f"sparse: a context of {desc['ctx_len']} tokens leaves no candidates at L = {local[0]}")
        desc["local"] = int(rng.integers(local[0], high + 1))
        for option in ("plant", "saturate", "tie"):
            if rng.random() < spec.get(option, 0.0):
                desc[option] = int(rng.integers(1, 4)) if option == "plant" else True


def expand_sweep(spec):
    """Groups of one victim descriptor that the host aborts at a swept delay after its RING_TAIL write.

    Group g takes victim template g mod T at offset g div T, on sequence 101 + g mod S. Sixteen
    groups make a round that fills the aborted set, and the round ends with a check of the set, a
    refused ABORT and a CLEAR of each of its sequences. Background descriptors of other sequences
    follow each victim, and the next group is posted once the victim's sequence is done.
    """
    first, last, step = spec["offsets"]
    victims = spec["victims"]
    background = spec.get("background", [])
    per_group = spec.get("background_per_group", 1)
    follow_every = spec.get("follow_every", 0)
    sequences = spec.get("sequences", 16)
    if sequences % 16 or sequences % len(victims):
        raise ValueError("the victim sequences must be a multiple of 16 and of the victim templates")

    descs = []
    actions = []
    length = {}

    # every descriptor appends after the one before it on its sequence
    def add(template, seq):
        app = template.get("app_count", 0)
        length[seq] = length.get(seq, template["ctx_len"] - app) + app
        descs.append(dict(template, seq=seq, ctx_len=length[seq]))

    offsets = list(range(first, last + 1, step))
    groups = len(offsets) * len(victims)
    records = 0
    round_seqs = []
    used = 0
    for g in range(groups):
        template = victims[g % len(victims)]
        seq = 101 + g % sequences
        add(template, seq)
        if follow_every and g % follow_every == follow_every - 1:
            add(dict(template, q_count=1, app_count=1, causal=False), seq)
        done = len(descs)
        for _ in range(per_group if background else 0):
            extra = background[used % len(background)]
            add(extra, extra["seq"])
            used += 1
        actions.append({"records": records, "tail": len(descs)})
        actions.append({"after": offsets[g // len(victims)], "abort": seq, "check": True})
        records = done
        round_seqs.append(seq)
        if len(round_seqs) == 16 or g == groups - 1:
            actions.append({"records": len(descs), "check_set": 0})
            if len(round_seqs) == 16:
                actions.append({"now": 0, "abort": 999, "refused": True})
            actions += [{"now": 0, "clear": s} for s in round_seqs]
            records = len(descs)
            round_seqs = []
    return descs, actions


def raw_format(desc):
    """KV_FORMAT field of a descriptor: kv_format_raw if given, else from kv_format."""
    if "kv_format_raw" in desc:
        return int(desc["kv_format_raw"])
    return KV_FORMATS[desc.get("kv_format", "int8")]


def host_format(desc):
    """Format the host writes the descriptor's sequence in."""
    if "kv_format" in desc:
        return desc["kv_format"]
    names = {value: name for name, value in KV_FORMATS.items()}
    return names.get(desc.get("kv_format_raw"), "int8")


def normalize(entry):
    desc = dict(entry)
    desc.setdefault("group", 1)
    desc.setdefault("q_count", 1)
    desc.setdefault("app_count", 0)
    desc.setdefault("window", 0)
    desc.setdefault("causal", False)
    desc.setdefault("d", 64)
    if desc.get("q_pos") is None:
        desc["q_pos"] = max(0, desc["ctx_len"] - desc["q_count"])
    return desc


# Case construction

class CaseBuilder:
    """Lays out one case file. The keys of formats, pools and pages:

    Case keys
      pool_pages       pages of every pool (default twice the pages needed, plus 3)
      shared_pool      sequences of one D share a pool; INT4 sequences share their own
      physical_pages   list of {"seq", "pages", "pool_pages" (optional)}: the sequence's physical
                       pages in logical order, placed before the others are drawn and written by
                       the host like any other page, and the size of the sequence's pool (a pool
                       above 2^16 pages draws its pages one at a time)
      forced_entries   list of {"seq", "logical", "page" or "like"}: block-table entries written
                       after the host has filled the pages
      allow_mixed_format  sequences may be read in a format other than the one the host wrote

    Descriptor keys
      kv_format        "int8", "fp8" or "int4"; the first descriptor of a sequence sets the format
                       the host writes its pages in
      kv_format_raw    KV_FORMAT field written in place of the one kv_format gives (3 is malformed)
      zero_k, zero_v   token positions whose K or V row is all zero, host-written or appended
      fp8_bytes, fp8_exp_sweep, fp8_exp_random, fp8_special   FP8 host pages (see fp8_pages)
      int4_specials    list of "minus8" (nibbles of -8), "g0" (sub-scale 0 over nonzero nibbles),
                       "g15" (a sub-scale raised to 15) and "zero_scale" (scale 0x0000 over nonzero
                       data), each planted in its own token of the K and the V half of every
                       page the host writes, away from appended tokens
      int4_app_rows    "ties" or "boundary": appended rows built by int4_test_row
      int4_group_spread  binades over which the 32-element groups of host-written and appended
                       rows are scaled apart (uniform), to spread the sub-scales
      scale_misalign   bytes added to scale_base (64 makes an INT4 descriptor malformed)
      misalign         field moved off its alignment by 32 (kv_base, scale_base) or 16 bytes
      top_k, local     sparse selection of top_k pages (0 dense, 1 to 32) with a local window of
                       L pages (default 1); a sparse descriptor needs window 0
      summary          SUMMARY flag; default set on every descriptor of a sequence that has a
                       sparse or SUMMARY descriptor, which also gives the sequence a summary table
      sum_host         the host writes the summaries of the pages it filled itself (default true);
                       the first descriptor of a sequence that names it decides
      plant            logical pages, or a count of random candidate pages, whose summary rows
                       score above every other candidate of the descriptor
      saturate         a quarter of the candidates score 600 or 9000 log2 units, high and low in
                       turn, so that their keys saturate
      tie              the entries ranked around the first tile's selection boundary take the
                       boundary row, so that their keys are equal
      zero_summary     logical pages whose summary row is all zero

    Case keys for summaries
      bad_summary_entries  list of {"seq", "index", "value" (default pool_pages)}: summary-table
                       entries written out of range
      faults           also "summary" and "summary_scale" reads (desc, index of the summary page,
                       beat), "sum_bt" reads (desc, index) and "summary_row" and
                       "summary_row_scale" writes (desc, logical page, beat)

    Random keys (under "random")
      kv_format, fp8_share, int4_share   formats of the sequences: one for all, or drawn per
                       sequence (INT4 below int4_share, FP8 below int4_share + fp8_share)
      fp8_exp_random   share of the FP8 sequences written with random largest exponents
      int4_specials, int4_app_rows, int4_group_spread   passed to every descriptor of an
                       INT4 sequence
      sparse           {"share", "top_k", "local", "sum_host", "dense", "plant", "saturate", "tie",
                       "candidates"}: share of sparse sequences (1), ranges of top_k ([1, 32]) and
                       L ([1, 8]), the shares of host summaries (1), of dense SUMMARY descriptors (0)
                       and of descriptors with each option (0), and whether every tile must have
                       candidates (L is then drawn no larger than the first tile's last page)
    """

    def __init__(self, case):
        self.case = case
        self.rng = np.random.default_rng(case.get("seed", 1))
        self.alloc = Allocator(self.rng)
        self.mem = ref.Memory()
        sweep_actions = []
        if "random" in case:
            self.descs = [normalize(e) for e in expand_random(case["random"], self.rng)]
            if "sparse" in case["random"]:
                sparse_random(self.descs, case["random"]["sparse"], self.rng)
        elif "abort_sweep" in case:
            descs, sweep_actions = expand_sweep(case["abort_sweep"])
            self.descs = [normalize(e) for e in descs]
        else:
            self.descs = [normalize(e) for e in case["descriptors"]]
        fill = case.get("fill")
        if fill:
            # malformed descriptors (G = 0) that only take ring entries and records
            filler = [normalize({"seq": fill.get("first_seq", 1000) + i % fill.get("sequences", 256), "ctx_len": 1,
                                 "q_count": 0, "override": {"group": 0}}) for i in range(fill["count"])]
            self.descs[fill["at"]:fill["at"]] = filler
        self.seqs = {}
        self.pools = []
        self.fields = []
        self.faults = ref.Faults()
        self.fault_lines = []
        self.actions = list(case.get("host", [])) + sweep_actions
        self.grown = []
        self.raws = []

    def build(self):
        self.plan_sequences()
        self.place_pools()
        self.fill_pages()
        self.place_ring()
        self.place_descriptors()
        if any(seq.summary for seq in self.seqs.values()):
            self.fill_summaries()
        for entry in self.case.get("forced_entries", []):
            self.force_entry(entry["seq"], entry["logical"], entry.get("page"), entry.get("like"))
        for entry in self.case.get("bad_entries", []):
            self.bad_entry(entry["seq"], entry["logical"], entry.get("value"))
        for entry in self.case.get("bad_summary_entries", []):
            self.bad_summary_entry(entry["seq"], entry["index"], entry.get("value"))
        for fault in self.case.get("faults", []):
            self.add_fault(fault)
        if "random" in self.case:
            self.random_errors(self.case["random"].get("errors", {}))
        self.plan = self.host_plan()
        return self.mem

    def plan_sequences(self):
        for desc in self.descs:
            seq = self.seqs.get(desc["seq"])
            if seq is None:
                seq = self.seqs[desc["seq"]] = Sequence(desc["seq"], desc["d"])
            if seq.d != desc["d"]:
                raise ValueError(f"sequence {desc['seq']} mixes head dimensions")
            ctx = desc["ctx_len"] if 1 <= desc["ctx_len"] <= ref.MAX_CONTEXT else 1
            seq.need_pages = max(seq.need_pages, -(-ctx // 16))
            seq.appended.update(range(max(0, desc["ctx_len"] - desc["app_count"]), desc["ctx_len"]))
            seq.context = max(seq.context, ctx)
            seq.reads_int4 |= raw_format(desc) == ref.KV_INT4
            self.plan_format(seq, desc)
        self.plan_summaries()
        for entry in self.case.get("physical_pages", []):
            seq = self.seqs[entry["seq"]]
            seq.forced_pages = [int(page) for page in entry["pages"]]
            seq.pool_pages = entry.get("pool_pages")
            if len(seq.forced_pages) < seq.need_pages:
                raise ValueError(f"physical_pages of sequence {seq.seq_id} gives fewer pages than it needs")

    def plan_format(self, seq, desc):
        """The sequence takes the format of its first descriptor that reads or appends in one."""
        fmt = host_format(desc)
        if fmt not in KV_FORMATS:
            raise ValueError(f"sequence {desc['seq']}: unknown kv_format {fmt}")
        if raw_format(desc) not in KV_FORMATS.values():
            return
        mixed = self.case.get("allow_mixed_format") or desc.get("allow_mixed_format")
        if seq.kv_format is None:
            seq.kv_format = fmt
        elif seq.kv_format != fmt and not mixed:
            raise ValueError(f"sequence {desc['seq']} mixes KV formats without allow_mixed_format")
        options = seq.fp8_options
        for name in FP8_OPTIONS:
            if name not in desc:
                continue
            if seq.kv_format != "fp8":
                raise ValueError(f"sequence {desc['seq']}: {name} on a sequence the host writes in INT8")
            if name == "fp8_special":
                options.setdefault(name, []).extend(int(byte) for byte in desc[name])
            else:
                options[name] = desc[name]
        for kind in desc.get("int4_specials", []):
            if seq.kv_format != "int4":
                raise ValueError(f"sequence {desc['seq']}: int4_specials on a sequence the host writes in {seq.kv_format}")
            if kind not in INT4_SPECIALS:
                raise ValueError(f"sequence {desc['seq']}: unknown INT4 special {kind}")
            if kind not in seq.int4_specials:
                seq.int4_specials.append(kind)
        seq.group_spread = max(seq.group_spread, float(desc.get("int4_group_spread", 0.0)))
        if desc.get("int4_app_rows") not in (None,) + INT4_APP_ROWS:
            raise ValueError(f"sequence {desc['seq']}: int4_app_rows must be one of {', '.join(INT4_APP_ROWS)}")
        if options.get("fp8_bytes") not in (None, "uniform"):
            raise ValueError(f"sequence {desc['seq']}: fp8_bytes must be uniform")
        if sum(bool(options.get(name)) for name in ("fp8_bytes", "fp8_exp_sweep", "fp8_exp_random")) > 1:
            raise ValueError(f"sequence {desc['seq']}: fp8_bytes, fp8_exp_sweep and fp8_exp_random do not combine")

    def place_pools(self):
        shared = self.case.get("shared_pool", False)
        groups = {}
        for seq in self.seqs.values():
            # INT4 pages are laid out apart from INT8 and FP8 pages of the same D
            int4 = seq.reads_int4 or seq.kv_format == "int4"
            key = (seq.d if not int4 else (seq.d, "int4")) if shared else ("own", seq.seq_id)
            groups.setdefault(key, []).append(seq)
        for members in groups.values():
            need = sum(s.need_pages + s.sum_count for s in members)
            own = [s.pool_pages for s in members if s.pool_pages]
            pool_pages = max(own) if own else self.case.get("pool_pages") or 2 * need + 3
            if pool_pages < need:
                raise ValueError("pool_pages too small")
            pool = Pool(members[0].d, pool_pages)
            if any(s.reads_int4 or s.kv_format == "int4" for s in members):
                # room for the larger of the layouts a mixed-format sequence reads its pool in
                only_int4 = all(s.kv_format == "int4" for s in members)
                pool.page_bytes = 16 * pool.d if only_int4 else 32 * pool.d
                pool.side_bytes = ref.INT4_SIDE_BYTES
            pool.kv_base = self.alloc.take(pool_pages * pool.page_bytes, 4096)
            pool.scale_base = self.alloc.take(pool_pages * pool.side_bytes, pool.side_bytes)
            forced = {page for s in members if s.forced_pages for page in s.forced_pages}
            if any(page >= pool_pages for page in forced):
                raise ValueError("physical_pages beyond pool_pages")
            next_page = self.page_source(pool_pages, forced)
            for seq in members:
                seq.pool = pool
                if seq.forced_pages:
                    seq.pages = seq.forced_pages[:seq.need_pages]
                else:
                    seq.pages = [next_page() for _ in range(seq.need_pages)]
                bt_bytes = -(-4 * seq.need_pages // 32) * 32
                seq.bt_ptr = self.alloc.take(bt_bytes, 32)
                seq.bt_bytes = bt_bytes
                table = np.full(bt_bytes // 4, 0xFFFFFFFF, dtype="<u4")
                table[:seq.need_pages] = seq.pages
                self.mem.write(seq.bt_ptr, table.tobytes())
                if seq.summary:
                    self.place_summary_table(seq, next_page)
            self.pools.append(pool)

    def page_source(self, pool_pages, forced):
        """Draws free pages in a random order, never a forced one."""
        if pool_pages > 1 << 16:
            # too many pages to shuffle, so draw until a page is free
            taken = set(forced)

            def draw():
                while True:
                    page = int(self.rng.integers(0, pool_pages))
                    if page not in taken:
                        taken.add(page)
                        return page
            return draw
        free = [int(page) for page in self.rng.permutation(pool_pages) if int(page) not in forced]
        return free.pop

    def token_rows(self, count, d, group_spread=0.0):
        magnitude = np.exp(self.rng.normal(0.0, 0.5, size=(count, 1)))
        rows = self.rng.normal(0.0, 1.0, size=(count, d)) * magnitude
        if group_spread:
            # groups of 32 scaled apart, so that the INT4 sub-scales spread below 15
            rows *= np.repeat(2.0 ** -self.rng.uniform(0, group_spread, size=(count, d // nm.INT4_GROUP)), nm.INT4_GROUP, axis=1)
        return rows

    def fill_pages(self):
        zero_k = {}
        zero_v = {}
        for desc in self.descs:
            zero_k.setdefault(desc["seq"], set()).update(desc.get("zero_k", []))
            zero_v.setdefault(desc["seq"], set()).update(desc.get("zero_v", []))
        for seq in self.seqs.values():
            d = seq.d
            tokens = 16 * seq.need_pages
            k_rows = self.token_rows(tokens, d, seq.group_spread)
            v_rows = self.token_rows(tokens, d, seq.group_spread)
            for pos in zero_k[seq.seq_id]:
                if pos < tokens:
                    k_rows[pos] = 0.0
            for pos in zero_v[seq.seq_id]:
                if pos < tokens:
                    v_rows[pos] = 0.0
            if seq.kv_format == "int4":
                self.int4_pages(seq, k_rows, v_rows)
                continue
            if seq.kv_format == "fp8":
                k_q, k_s, v_q, v_s = self.fp8_pages(seq, k_rows, v_rows)
            else:
                k_q, k_s, seq.k_float = host_quantize(k_rows)
                v_q, v_s, seq.v_float = host_quantize(v_rows)
            for logical, page in enumerate(seq.pages):
                span = slice(16 * logical, 16 * logical + 16)
                base = seq.pool.kv_base + page * 32 * d
                self.mem.write(base, k_q[span].tobytes() + v_q[span].tobytes())
                scales = seq.pool.scale_base + 64 * page
                self.mem.write(scales, k_s[span].astype("<u2").tobytes() + v_s[span].astype("<u2").tobytes())

    def int4_pages(self, seq, k_rows, v_rows):
        """Packed rows, scales and sub-scales of a sequence's prefilled INT4 tokens, with the planted specials."""
        d = seq.d
        halves = []
        for rows in (k_rows, v_rows):
            q, sub, scale_bits, _ = host_quantize_int4(rows)
            self.plant_int4(seq, q, sub, scale_bits)
            halves.append((q, sub, scale_bits))
        (k_q, k_sub, k_s), (v_q, v_sub, v_s) = halves
        seq.k_float = int4_dequantize(k_q, k_sub, k_s)
        seq.v_float = int4_dequantize(v_q, v_sub, v_s)

        for logical, page in enumerate(seq.pages):
            span = slice(16 * logical, 16 * logical + 16)
            base = seq.pool.kv_base + page * 16 * d
            self.mem.write(base, pack_int4_rows(k_q[span]).tobytes() + pack_int4_rows(v_q[span]).tobytes())
            side = seq.pool.scale_base + ref.INT4_SIDE_BYTES * page
            blocks = []
            for sub in (k_sub, v_sub):
                block = subscale_block(sub[span])
                if d == 64:
                    # the unused upper half holds noise, which a read must ignore
                    block[16:] = self.rng.integers(0, 256, size=16)
                blocks.append(block.tobytes())
            self.mem.write(side, k_s[span].astype("<u2").tobytes() + v_s[span].astype("<u2").tobytes() + b"".join(blocks))

    def plant_int4(self, seq, q, sub, scale_bits):
        """Each special goes to its own token of every page that the host writes and no descriptor appends over,
        inside the context where the page has room."""
        for first in range(0, len(q), 16):
            live = [t for t in range(first, first + 16) if t not in seq.appended and scale_bits[t] and q[t].any()]
            inside = [t for t in live if t < seq.context]
            live = inside if len(inside) >= len(seq.int4_specials) else live
            for kind in seq.int4_specials:
                if not live:
                    break
                token = live.pop(int(self.rng.integers(0, len(live))))
                self.plant_token(kind, token, q, sub, scale_bits)

    def plant_token(self, kind, token, q, sub, scale_bits):
        groups = sub.shape[1]
        group = int(self.rng.integers(0, groups))
        span = slice(nm.INT4_GROUP * group, nm.INT4_GROUP * group + nm.INT4_GROUP)
        if kind == "minus8":
            if sub[token, group] == 0:
                sub[token, group] = int(self.rng.integers(1, nm.SUBSCALE_MAX + 1))
            where = self.rng.choice(nm.INT4_GROUP, size=int(self.rng.integers(1, 4)), replace=False)
            q[token, span][where] = -8
        elif kind == "g0":
            if not q[token, span].any():
                q[token, span] = self.rng.integers(-8, 8, size=nm.INT4_GROUP)
                q[token, span.start] = 5
            sub[token, group] = 0
        elif kind == "g15":
            below = [c for c in range(groups) if sub[token, c] < nm.SUBSCALE_MAX]
            if below:
                group = below[int(self.rng.integers(0, len(below)))]
                span = slice(nm.INT4_GROUP * group, nm.INT4_GROUP * group + nm.INT4_GROUP)
            sub[token, group] = nm.SUBSCALE_MAX
            if not q[token, span].any():
                q[token, span.start] = -3
        else:
            scale_bits[token] = 0

    def fp8_pages(self, seq, k_rows, v_rows):
        """E4M3 bytes and scales of a sequence's prefilled tokens, from the Gaussian rows or uniform bytes."""
        tokens, d = k_rows.shape
        if seq.fp8_options.get("fp8_bytes") == "uniform":
            halves = []
            for rows in (k_rows, v_rows):
                codes = self.rng.integers(0, 256, size=(tokens, d)).astype(np.uint8)
                scale_bits = to_bf16(np.exp(self.rng.normal(0.0, 0.5, size=tokens)) / FP8_TOP)
                zero = ~rows.any(axis=1)
                codes[zero] = 0
                scale_bits[zero] = 0
                halves += [codes, scale_bits]
            k_q, k_s, v_q, v_s = halves
        else:
            top = None
            if seq.fp8_options.get("fp8_exp_sweep"):
                # token t of a page has the largest exponent field t mod 15 + 1
                top = FP8_TOP * 2.0 ** (np.arange(tokens) % 16 % 15 + 1 - 15)
            if seq.fp8_options.get("fp8_exp_random"):
                # every K and V row has its absmax at 448 x 2^-k, k from 0 to 14, so Et runs from 15 to 1
                k_top = FP8_TOP * 2.0 ** -self.rng.integers(0, 15, size=tokens)
                v_top = FP8_TOP * 2.0 ** -self.rng.integers(0, 15, size=tokens)
                k_q, k_s, _ = host_quantize_fp8(k_rows, k_top)
                v_q, v_s, _ = host_quantize_fp8(v_rows, v_top)
            else:
                k_q, k_s, _ = host_quantize_fp8(k_rows, top)
                v_q, v_s, _ = host_quantize_fp8(v_rows, top)

        # one K and one V byte per page for each special value, never in an all-zero row
        for byte in seq.fp8_options.get("fp8_special", []):
            for codes, scale_bits in ((k_q, k_s), (v_q, v_s)):
                for first in range(0, tokens, 16):
                    live = [t for t in range(first, first + 16) if scale_bits[t] and codes[t].any()]
                    if not live:
                        continue
                    token = live[int(self.rng.integers(0, len(live)))]
                    codes[token, int(self.rng.integers(0, d))] = byte

        seq.k_float = fp8_dequantize(k_q, k_s)
        seq.v_float = fp8_dequantize(v_q, v_s)
        return k_q, k_s, v_q, v_s

    def place_ring(self):
        count = len(self.descs)
        default = max(2, 1 << count.bit_length())
        self.ring_size = self.case.get("ring_size", default)
        self.cpl_size = self.case.get("cpl_size", default)
        for name, size in (("ring_size", self.ring_size), ("cpl_size", self.cpl_size)):
            if size < 2 or size & (size - 1):
                raise ValueError(f"{name} must be a power of two from 2")
        # in a smaller ring the host writes each descriptor into its entry as the entry frees up
        self.wraps = self.ring_size <= count
        self.ring_base = self.alloc.take(64 * self.ring_size, 64)
        self.cpl_base = self.alloc.take(32 * self.cpl_size, 32)

    def place_descriptors(self):
        for index, desc in enumerate(self.descs):
            seq = self.seqs[desc["seq"]]
            d = seq.d
            rows = desc["q_count"] * desc["group"]
            room = desc.get("out_room", 0)
            if room % 8:
                raise ValueError(f"descriptor {index}: out_room must be a multiple of 8 rows")
            fields = dict(
                seq_id=desc["seq"],
                flags=((ref.FLAG_D128 if d == 128 else 0) | (ref.FLAG_CAUSAL if desc["causal"] else 0)
                       | raw_format(desc) << ref.FLAG_KV_FORMAT_SHIFT),
                group=desc["group"], q_count=desc["q_count"], app_count=desc["app_count"],
                q_pos=desc["q_pos"], ctx_len=desc["ctx_len"], window=desc["window"],
                pool_pages=seq.pool.pool_pages,
                q_ptr=self.alloc.take(rows * 2 * d, 32),
                out_ptr=self.alloc.take((rows + 2 * room) * 2 * d, 32) + room * 2 * d,
                lse_ptr=self.alloc.take((rows + 2 * room) * 4, 32) + room * 4,
                bt_ptr=seq.bt_ptr, kv_base=seq.pool.kv_base, scale_base=seq.pool.scale_base,
                app_ptr=self.alloc.take(desc["app_count"] * 4 * d + self.summary_payload(desc, seq), 32))
            self.sparse_fields(desc, seq, fields)
            if "same_out" in desc:
                # the output rows and log-sum-exp values of an earlier descriptor, written again
                fields["out_ptr"] = self.fields[desc["same_out"]]["out_ptr"]
                fields["lse_ptr"] = self.fields[desc["same_out"]]["lse_ptr"]
                if "out_shift" in desc:
                    self.shift_out(index, desc, fields, rows, d)
            misalign = desc.get("misalign")
            if misalign:
                fields[misalign] += 32 if misalign in ("kv_base", "scale_base") else 16
            if "scale_misalign" in desc:
                fields["scale_base"] += int(desc["scale_misalign"])
            fields.update(desc.get("override", {}))
            self.fields.append(fields)
            malformed = ref.is_malformed(fields)

            if not malformed:
                self.write_appends(desc, seq, fields)
            self.write_queries(desc, seq, fields, malformed)
            self.raws.append(ref.encode_descriptor(fields))
            if not self.wraps:
                self.mem.write(self.ring_base + 64 * index, self.raws[-1])

    def shift_out(self, index, desc, fields, rows, d):
        """Moves a shared buffer by out_shift rows, which must stay inside the earlier buffer and its out_room."""
        shift = desc["out_shift"]
        if shift % 8:
            raise ValueError(f"descriptor {index}: out_shift must be a multiple of 8 rows")
        fields["out_ptr"] += 2 * d * shift
        fields["lse_ptr"] += 4 * shift

        earlier = self.descs[desc["same_out"]]
        earlier_fields = self.fields[desc["same_out"]]
        earlier_d = self.seqs[earlier["seq"]].d
        room = earlier.get("out_room", 0)
        span = earlier["q_count"] * earlier["group"] + room
        for name, row, earlier_row in (("out_ptr", 2 * d, 2 * earlier_d), ("lse_ptr", 4, 4)):
            low = earlier_fields[name] - room * earlier_row
            high = earlier_fields[name] + span * earlier_row
            if fields[name] < low or fields[name] + rows * row > high:
                raise ValueError(f"descriptor {index}: {name} leaves the buffer and room of descriptor {desc['same_out']}")

    def write_appends(self, desc, seq, fields):
        d = seq.d
        count = desc["app_count"]
        if count == 0:
            return
        app_pos = desc["ctx_len"] - count
        k_rows = self.token_rows(count, d, desc.get("int4_group_spread", 0.0))
        v_rows = self.token_rows(count, d, desc.get("int4_group_spread", 0.0))
        kind = desc.get("int4_app_rows")
        if kind:
            k_rows = np.array([self.int4_test_row(kind, d) for _ in range(count)])
            v_rows = np.array([self.int4_test_row(kind, d) for _ in range(count)])
        for i in range(count):
            if app_pos + i in desc.get("zero_k", []):
                k_rows[i] = 0.0
            if app_pos + i in desc.get("zero_v", []):
                v_rows[i] = 0.0
        k_bits = to_bf16(k_rows)
        v_bits = to_bf16(v_rows)
        source = np.concatenate([k_bits, v_bits], axis=1).astype("<u2")
        self.mem.write(fields["app_ptr"], source.tobytes())
        seq.k_float[app_pos:app_pos + count] = from_bf16(k_bits)
        seq.v_float[app_pos:app_pos + count] = from_bf16(v_bits)

    def int4_test_row(self, kind, d):
        """A BF16 row for the INT4 encoder: rounding ties of q, or group absmaxima at exactly k x A / 15.

        The row absmax A is MA x 2^e with an 8-bit MA. A boundary group's absmax is k x A / 15 for
        a k that keeps it BF16, and now and then the next BF16 value above, which takes g = k + 1.
        A tie group has g and its absmax at g x A / 15 and elements at (n + 1/2) x A g / 105."""
        groups = d // nm.INT4_GROUP
        choices = INT4_TIES if kind == "ties" else INT4_BOUNDARY
        mant = int(self.rng.choice(sorted(choices)))
        unit = 2.0 ** int(self.rng.integers(-12, 2))
        top = mant * unit
        row = np.zeros(d)
        for group in range(groups):
            span = slice(nm.INT4_GROUP * group, nm.INT4_GROUP * group + nm.INT4_GROUP)
            picks = choices[mant]
            k, ties = picks[int(self.rng.integers(0, len(picks)))]
            peak = top if group == 0 else k * mant * unit / 15
            if kind == "boundary" and group and self.rng.random() < 0.25:
                peak = from_bf16(to_bf16([peak]))[0] + 2.0 ** (math.floor(math.log2(peak)) - 7)
            values = from_bf16(to_bf16(self.rng.uniform(-peak, peak, size=nm.INT4_GROUP)))
            if kind == "ties" and group:
                places = self.rng.choice(nm.INT4_GROUP, size=min(len(ties), 8), replace=False)
                values[places] = [tie * unit * (1 if self.rng.random() < 0.5 else -1) for tie in ties[:len(places)]]
            values[int(self.rng.integers(0, nm.INT4_GROUP))] = peak if self.rng.random() < 0.5 else -peak
            row[span] = values
        return row

    def write_queries(self, desc, seq, fields, malformed):
        d = seq.d
        group = desc["group"]
        rows = desc["q_count"] * group
        if rows == 0:
            return
        queries = self.rng.normal(0.0, 1.0, size=(rows, d))
        spread = desc.get("spread")
        if spread is not None and not malformed:
            keys = np.arange(desc["ctx_len"])
            for r in range(rows):
                pos = desc["q_pos"] + r // group
                visible = keys <= pos if desc["causal"] else np.ones(len(keys), dtype=bool)
                if desc["window"]:
                    visible &= keys + desc["window"] > pos
                if visible.sum() < 2:
                    continue
                raw = seq.k_float[keys[visible]] @ queries[r] / math.sqrt(d)
                width = raw.max() - raw.min()
                if width > 0:
                    queries[r] *= spread / width
        self.mem.write(fields["q_ptr"], to_bf16(queries).astype("<u2").tobytes())

    # Summaries for sparse selection

    def plan_summaries(self):
        """A sequence with a sparse or SUMMARY descriptor gets a summary table, one summary page per 16 pages."""
        named = set()
        for desc in self.descs:
            seq = self.seqs[desc["seq"]]
            seq.summary |= bool(desc.get("top_k") or desc.get("summary"))
            if "sum_host" in desc and seq.seq_id not in named:
                seq.sum_host = bool(desc["sum_host"])
                named.add(seq.seq_id)
        for seq in self.seqs.values():
            if seq.summary:
                seq.sum_count = -(-seq.need_pages // ref.SUMMARY_ENTRIES)

    def place_summary_table(self, seq, next_page):
        """Summary pages come from the sequence's pool and never share a page with its KV pages."""
        seq.sum_pages = [next_page() for _ in range(seq.sum_count)]
        seq.sum_bt_bytes = -(-4 * seq.sum_count // 32) * 32
        seq.sum_bt_ptr = self.alloc.take(seq.sum_bt_bytes, 32)
        table = np.full(seq.sum_bt_bytes // 4, 0xFFFFFFFF, dtype="<u4")
        table[:seq.sum_count] = seq.sum_pages
        self.mem.write(seq.sum_bt_ptr, table.tobytes())

    def summary_flag(self, desc):
        if "summary" in desc:
            return bool(desc["summary"])
        return self.seqs[desc["seq"]].summary

    def summary_payload(self, desc, seq):
        """Bytes of BF16 summary rows after the appended tokens."""
        if not self.summary_flag(desc):
            return 0
        view = dict(flags=ref.FLAG_SUMMARY, ctx_len=desc["ctx_len"], app_count=min(desc["app_count"], desc["ctx_len"]))
        return 2 * seq.d * len(ref.completed_pages(view))

    def sparse_fields(self, desc, seq, fields):
        summary = self.summary_flag(desc)
        fields["flags"] |= ref.FLAG_SUMMARY if summary else 0
        fields["sum_bt_ptr"] = seq.sum_bt_ptr if summary else 0
        fields["top_k"] = desc.get("top_k", 0)
        fields["local"] = desc.get("local", 1 if desc.get("top_k") else 0)

    def sparse_tiles(self, fields):
        """(first token, last token, candidates) of every tile of a sparse descriptor."""
        per_tile = ref.MAX_ROWS // fields["group"]
        tiles = []
        for token in range(0, fields["q_count"], per_tile):
            last = min(fields["q_count"], token + per_tile) - 1
            tiles.append((token, last, ref.sparse_span(fields, token, last)[0]))
        return tiles

    def query_floats(self, fields, d, first_row=0, rows=None):
        rows = fields["q_count"] * fields["group"] - first_row if rows is None else rows
        raw = self.mem.read(fields["q_ptr"] + 2 * d * first_row, 2 * d * rows)
        return from_bf16(np.frombuffer(raw, dtype="<u2")).reshape(rows, d)

    def fill_summaries(self):
        """Summary rows are the mean K row of each page. The host writes those of pages it filled itself
        (sum_host), and the payload of every SUMMARY append carries those of the pages it completes.
        plant, saturate and tie then reshape rows against the queries of their descriptor."""
        for seq in self.seqs.values():
            if seq.summary:
                pages = seq.k_float[:16 * seq.need_pages].reshape(seq.need_pages, 16, seq.d)
                seq.summary_rows = pages.mean(axis=1)
                seq.host_summaries = set()
                if seq.sum_host:
                    seq.host_summaries = {page for page in range(seq.need_pages)
                                          if not any(16 * page + t in seq.appended for t in range(16))}
                seq.covered = set(seq.host_summaries)
        live = [(k, desc, self.fields[k]) for k, desc in enumerate(self.descs) if not ref.is_malformed(self.fields[k])]
        for _, desc, fields in live:
            if ref.has_summary(fields):
                self.seqs[desc["seq"]].covered.update(ref.completed_pages(fields))
        for desc in self.descs:
            for page in desc.get("zero_summary", []):
                self.seqs[desc["seq"]].summary_rows[page] = 0.0

        for k, desc, fields in live:
            if not fields["top_k"] or not fields["q_count"]:
                continue
            seq = self.seqs[desc["seq"]]
            tiles = self.sparse_tiles(fields)
            candidates = max(c for _, _, c in tiles)
            if desc.get("plant"):
                self.plant_summaries(k, desc, fields, seq, candidates)
            if desc.get("saturate"):
                self.saturate_summaries(fields, seq, candidates)
            if desc.get("tie"):
                self.tie_summaries(fields, seq, tiles)

        for seq in self.seqs.values():
            if not seq.summary:
                continue
            # The host quantizes summaries as the engine does, so equal rows give equal keys whoever writes them
            view = self.summary_view(seq)
            for page in sorted(seq.host_summaries):
                q_list, scale = nm.quantize_row(to_bf16(seq.summary_rows[page]).tolist(), seq.d, False)
                row, scale_addr = ref.summary_slot(view, seq.d, seq.sum_pages[page // 16], page % 16)
                self.mem.write(row, np.array(q_list, dtype=np.int8).tobytes())
                self.mem.write(scale_addr, scale.to_bytes(2, "little"))
        for _, desc, fields in live:
            seq = self.seqs[desc["seq"]]
            for index, page in enumerate(ref.completed_pages(fields)):
                row = to_bf16(seq.summary_rows[page]).astype("<u2")
                self.mem.write(ref.summary_source(fields, seq.d, index), row.tobytes())

    def summary_view(self, seq):
        """Descriptor fields that place a sequence's summary slots."""
        fmt = KV_FORMATS[seq.kv_format or "int8"]
        return dict(flags=fmt << ref.FLAG_KV_FORMAT_SHIFT, kv_base=seq.pool.kv_base, scale_base=seq.pool.scale_base)

    def common_direction(self, fields, d):
        """A direction that every query row of the descriptor scores positively, at least 1 per unit length."""
        q = self.query_floats(fields, d)
        ridge = 0.05 * float((q * q).sum()) / len(q) + 1e-30

        # Conjugate gradients on (Q Q^T + ridge) w = 1 with matrix-vector products only, which stay quick and
        # repeatable where a threaded matrix product or solve would not
        w = np.zeros(len(q))
        residual = np.ones(len(q))
        step = residual.copy()
        size = float(residual @ residual)
        for _ in range(400):
            applied = q @ (q.T @ step) + ridge * step
            alpha = size / float(step @ applied)
            w += alpha * step
            residual -= alpha * applied
            new = float(residual @ residual)
            if new < 1e-18 * len(q):
                break
            step = residual + (new / size) * step
            size = new
        u = q.T @ w
        low = float((q @ u).min())
        return (u / low if low > 0 else u), q

    def plant_summaries(self, k, desc, fields, seq, candidates):
        """Planted pages get a summary row along the common query direction, scoring above every other candidate."""
        d = seq.d
        plant = desc["plant"]
        pool = sorted(page for page in seq.covered if page < candidates)
        if isinstance(plant, int):
            drawn = self.rng.choice(pool, size=min(plant, len(pool)), replace=False) if pool else []
            plant = sorted(int(page) for page in drawn)
        for page in plant:
            if page >= candidates or page not in seq.covered:
                raise ValueError(f"descriptor {k}: planted page {page} is no candidate with a summary")
        u, q = self.common_direction(fields, d)
        unit = math.log2(math.e) / math.sqrt(d)
        others = [page for page in pool if page not in plant]
        natural = max((float((q @ seq.summary_rows[page]).max()) * unit for page in others), default=0.0)
        target = min(max(natural, 0.0) + 24.0, 480.0 / max(float((q @ u).max()), 1.0))
        for page in plant:
            seq.summary_rows[page] = u * (target / unit)
        desc["plant"] = plant

    def saturate_summaries(self, fields, seq, candidates):
        """A quarter of the candidates (at least two) score at or beyond the key range, in turn high and low."""
        d = seq.d
        pool = sorted(page for page in seq.covered if page < candidates)
        if not pool:
            return
        count = min(len(pool), max(2, candidates // 4))
        u, _ = self.common_direction(fields, d)
        unit = math.log2(math.e) / math.sqrt(d)
        for n, page in enumerate(sorted(self.rng.choice(pool, size=count, replace=False))):
            size = 600.0 if n % 4 < 2 else 9000.0
            seq.summary_rows[page] = u * ((size if n % 2 == 0 else -size) / unit)

    def tie_summaries(self, fields, seq, tiles):
        """Entries ranked around the selection boundary of the first tile with candidates take the boundary row,
        so that they tie with it and the page order decides."""
        d = seq.d
        first = next(((token, last, c) for token, last, c in tiles if c > 0), None)
        if first is None:
            return
        token, last, candidates = first
        rows = np.zeros((candidates, d), dtype=np.int64)
        scales = []
        for page in range(candidates):
            if page in seq.covered:
                q_list, scale = nm.quantize_row(to_bf16(seq.summary_rows[page]).tolist(), d, False)
                rows[page] = q_list
                scales.append(scale)
            else:
                scales.append(0)
        q_int, q_scale = ref.tile_queries(self.mem, fields, d, token, last)
        ranked = ref.rank_pages(ref.summary_keys(q_int, q_scale, rows, scales))
        top_k = min(fields["top_k"], candidates)
        boundary = ranked[top_k - 1]
        row = seq.summary_rows[boundary].copy() if boundary in seq.covered else np.zeros(d)
        for page in ranked[max(0, top_k - 3):top_k + 2]:
            if page in seq.covered:
                seq.summary_rows[page] = row

    def summary_fault_address(self, kind, fault):
        fields = self.fields[fault["desc"]]
        seq = self.seqs[fields["seq_id"]]
        beat = 32 * fault.get("beat", 0)
        if kind == "sum_bt":
            return (seq.sum_bt_ptr + 4 * fault["index"]) & ~31
        if kind in ("summary", "summary_scale"):
            row, scale = ref.summary_slot(fields, seq.d, seq.sum_pages[fault["index"]], 0)
            return row + beat if kind == "summary" else scale
        page = fault["logical"]
        row, scale = ref.summary_slot(fields, seq.d, seq.sum_pages[page // 16], page % 16)
        return row + beat if kind == "summary_row" else scale & ~31

    def bad_summary_entry(self, seq_id, index, value=None):
        seq = self.seqs[seq_id]
        value = seq.pool.pool_pages if value is None else value
        self.mem.write(seq.sum_bt_ptr + 4 * index, int(value).to_bytes(4, "little"))

    # Errors and host actions

    def force_entry(self, seq_id, logical, page=None, like=None):
        """Block-table entry set to a page number, or to the page of logical page LIKE."""
        seq = self.seqs[seq_id]
        if (page is None) == (like is None):
            raise ValueError(f"forced entry of sequence {seq_id} needs exactly one of page and like")
        value = seq.pages[like] if like is not None else page
        self.mem.write(seq.bt_ptr + 4 * logical, int(value).to_bytes(4, "little"))

    def bad_entry(self, seq_id, logical, value=None):
        seq = self.seqs[seq_id]
        value = seq.pool.pool_pages if value is None else value
        self.mem.write(seq.bt_ptr + 4 * logical, int(value).to_bytes(4, "little"))

    def fault_address(self, fault):
        """Byte address of the beat a fault names, from the descriptor it belongs to."""
        kind = fault.get("read") or fault.get("write")
        beat = 32 * fault.get("beat", 0)
        if kind == "desc":
            return self.ring_base + 64 * fault["index"] + beat
        if kind == "cpl":
            return self.cpl_base + 32 * fault["index"]
        if kind in SUMMARY_FAULTS:
            return self.summary_fault_address(kind, fault)
        fields = self.fields[fault["desc"]]
        seq = self.seqs[fields["seq_id"]]
        d = seq.d
        kv_bytes = ref.page_bytes(fields, d)
        side = ref.side_bytes(fields)
        row = kv_bytes // 32
        if kind in ("page", "scale"):
            page = seq.pages[fault["logical"]]
            if kind == "page":
                return seq.pool.kv_base + kv_bytes * page + beat
            return seq.pool.scale_base + side * page + beat
        if kind == "bt":
            return (seq.bt_ptr + 4 * fault["logical"]) & ~31
        if kind == "q":
            return fields["q_ptr"] + 2 * d * fault["row"] + beat
        if kind == "app":
            return fields["app_ptr"] + 4 * d * fault["token"] + beat
        if kind == "out":
            return fields["out_ptr"] + 2 * d * fault["row"] + beat
        if kind == "lse":
            return (fields["lse_ptr"] + 4 * fault["row"]) & ~31
        pos = fields["ctx_len"] - fields["app_count"] + fault["token"]
        page = seq.pages[pos >> 4]
        base = seq.pool.kv_base + kv_bytes * page
        if kind == "app_k":
            return base + row * (pos & 15) + beat
        if kind == "app_v":
            return base + 16 * row + row * (pos & 15) + beat
        if kind == "app_scale":
            return (seq.pool.scale_base + side * page + 32 * fault.get("which", 0) + 2 * (pos & 15)) & ~31
        if kind == "app_sub":
            # the K (which 0) or V sub-scale bytes of an INT4 token
            return seq.pool.scale_base + side * page + ref.SUBSCALE_K + 32 * fault.get("which", 0) + d // 64 * (pos & 15)
        raise ValueError(f"unknown fault target {kind}")

    def add_fault(self, fault):
        addr = self.fault_address(fault) & ~31
        resp = RESP_CODES[fault.get("resp", "SLVERR")]
        ring = fault.get("read") == "desc" or fault.get("write") == "cpl"
        count = fault.get("count", 1 if ring else 0)
        if "at" in fault:
            self.faults.taken[addr] = int(fault["at"])
        if fault.get("read"):
            self.faults.reads[addr] = (resp, count)
            if fault["read"] == "desc":
                self.faults.fetch_index = fault["index"]
            self.fault_lines.append(f"READ {addr:010x} {resp:x} {count:x}")
        else:
            self.faults.writes[addr] = (resp, count)
            if fault["write"] == "cpl":
                self.faults.cpl_index = fault["index"]
            self.fault_lines.append(f"WRITE {addr:010x} {resp:x} {count:x}")

    def random_errors(self, spec):
        """Faults, out-of-range entries and host aborts spread over a random mix."""
        kinds = spec.get("kinds", RANDOM_ERROR_KINDS)
        good = [k for k, f in enumerate(self.fields) if not ref.is_malformed(f)]
        placed = 0
        tries = 0
        while placed < spec.get("count", 0) and tries < 1000:
            tries += 1
            k = int(self.rng.choice(good))
            desc = self.descs[k]
            seq = self.seqs[desc["seq"]]
            kind = str(self.rng.choice(kinds))
            resp = "DECERR" if self.rng.random() < 0.25 else "SLVERR"
            rows = desc["q_count"] * desc["group"]
            ctx_pages = -(-desc["ctx_len"] // 16)
            beats_per_row = 2 * seq.d // 32
            fields = self.fields[k]
            int4 = ref.is_int4(fields)
            if kind in ("page", "scale", "range", "bt"):
                logical = int(self.rng.integers(0, ctx_pages))
                if kind == "range":
                    pool_pages = seq.pool.pool_pages
                    self.bad_entry(desc["seq"], logical, int(self.rng.choice([pool_pages, pool_pages + 1, 0xFFFFFFFF])))
                else:
                    beats = ref.page_bytes(fields, seq.d) // 32 if kind == "page" else ref.side_bytes(fields) // 32
                    self.add_fault({"read": kind, "desc": k, "logical": logical, "resp": resp,
                                    "beat": int(self.rng.integers(0, beats))})
            elif kind in ("q", "out", "lse"):
                if rows == 0:
                    continue
                target = {"q": "read", "out": "write", "lse": "write"}[kind]
                self.add_fault({target: kind, "desc": k, "row": int(self.rng.integers(0, rows)), "resp": resp,
                                "beat": int(self.rng.integers(0, beats_per_row)) if kind != "lse" else 0})
            else:
                if desc["app_count"] == 0:
                    continue
                token = int(self.rng.integers(0, desc["app_count"]))
                if kind == "app":
                    self.add_fault({"read": "app", "desc": k, "token": token, "resp": resp,
                                    "beat": int(self.rng.integers(0, 2 * beats_per_row))})
                else:
                    k_beats = beats_per_row // 4 if int4 else beats_per_row // 2
                    self.add_fault({"write": kind, "desc": k, "token": token, "resp": resp,
                                    "beat": int(self.rng.integers(0, k_beats)) if kind == "app_k" else 0,
                                    "which": int(self.rng.integers(0, 2))})
            placed += 1
        for _ in range(spec.get("aborts", 0)):
            lo, hi = spec.get("abort_cycles", [2000, 40000])
            self.actions.append({"cycle": int(self.rng.integers(lo, hi + 1)),
                                 "abort": int(self.rng.choice(sorted(self.seqs)))})
        self.actions.sort(key=lambda a: a.get("cycle", 0))

    def check_pair_sweep(self, half):
        """The sweep releases a read and a write fault of descriptor k with the B taken k - half cycles after the RLAST."""
        timed = {}
        for fault in self.case.get("faults", []):
            if "at" in fault:
                kind = "read" if fault.get("read") else "write"
                if (fault["desc"], kind) in timed:
                    raise ValueError(f"descriptor {fault['desc']} has two timed {kind} faults")
                timed[(fault["desc"], kind)] = int(fault["at"])
        for k in range(2 * half + 1):
            if (k, "read") not in timed or (k, "write") not in timed:
                raise ValueError(f"pair sweep needs a timed read and write fault on descriptor {k}")
            if timed[(k, "write")] - timed[(k, "read")] != k - half:
                raise ValueError(f"pair sweep takes the B of descriptor {k} {k - half} cycles after its RLAST")
        if len(timed) != 2 * (2 * half + 1):
            raise ValueError("timed faults outside the pair sweep")
        for k in range(2 * half + 1):
            if sum(1 for desc in self.descs if desc["seq"] == self.descs[k]["seq"]) != 1:
                raise ValueError(f"descriptor {k} of the pair sweep shares its sequence")

    def check_event(self, item, kind, arg):
        """A reset of at least one cycle or an ABORT may wait for traffic. A sparse phase event must be
        able to come, so its sequence needs tiles with candidates."""
        event = item["on"]
        if kind not in ("reset", "abort") or event not in RESET_EVENTS or (kind == "reset" and arg < 1):
            raise ValueError(f"bad host event {item}")
        if event in PHASE_EVENTS:
            seq = int(item.get("param", 0))
            tiles = sum(1 for fields in self.fields if fields["seq_id"] == seq and fields["top_k"] and not ref.is_malformed(fields)
                        for _, _, candidates in self.sparse_tiles(fields) if candidates > 0)
            if tiles < PHASE_EVENTS[event]:
                raise ValueError(f"{event} event of sequence {seq}, which has {tiles} tiles with candidates")

    def host_plan(self):
        """Records known in and RING_TAIL in force at each host action, in list order.

        In a ring smaller than the case a scripted RING_TAIL is only the limit up to which the host
        posts as entries free up. The real tail is then at or below the planned one, and every
        descriptor is posted with at least the planned records in, which only widens the statuses
        the model allows.
        """
        ndesc = len(self.descs)
        tail = self.case.get("first_tail", 0 if "abort_sweep" in self.case else ndesc)
        records = 0
        plan = ref.HostPlan(first_tail=tail, posted_records=[0] * ndesc)
        self.host_lines = []
        for item in self.actions:
            trigger = next(key for key in ("records", "cycle", "after", "idle", "now", "fault_ar") if key in item)
            value = int(item[trigger]) if trigger != "idle" else 0
            if trigger == "fault_ar" and "abort" not in item:
                raise ValueError("only an ABORT waits for the AR of a faulting read")
            if trigger == "records":
                records = max(records, value)
            if trigger == "idle":
                records = max(records, tail)
            kind = next(key for key in ("tail", "abort", "clear", "both", "check_set", "records_in", "reset", "grow", "registers",
                                    "err_record", "err_clear", "pause", "busy", "clear_sweep", "order_sweep", "pair_sweep")
                        if key in item)
            arg = int(item[kind])
            grow_addr = None
            if kind == "grow":
                # The table starts without this entry and the host writes it in at this point
                grow_addr = self.seqs[arg].bt_ptr + 4 * int(item["logical"])
                self.grown.append(grow_addr)
                arg = int.from_bytes(self.mem.read(grow_addr, 4), "little")
            if kind in ("tail", "pause"):
                # a pause posts every descriptor that is left
                last = ndesc if kind == "pause" else arg
                for k in range(tail, min(last, ndesc)):
                    plan.posted_records[k] = records
                tail = max(tail, last)
            if kind == "clear":
                late = [k for k in range(tail) if self.descs[k]["seq"] == arg and k >= records]
                if late:
                    raise ValueError(f"CLEAR of sequence {arg} before the record of descriptor {late[0]}")
            if kind == "pair_sweep":
                self.check_pair_sweep(arg)
            action = ref.HostAction(kind, arg, records, tail, bool(item.get("refused")), bool(item.get("once")),
                                    trigger == "fault_ar")
            plan.actions.append(action)
            flags = ",".join(name for name in ("refused", "once", "check") if item.get(name)) or "-"
            line = f"{trigger} {value:x} {kind} {arg:x} {flags}"
            if "on" in item:
                self.check_event(item, kind, arg)
                line += f" {item['on']} {int(item.get('param', 0)):x}"
            if grow_addr is not None:
                line += f" at {grow_addr:x}"
            self.host_lines.append(line)
        if tail < ndesc:
            raise ValueError(f"the host posts only {tail} of {ndesc} descriptors")
        return plan


# Case files

def hex_beat(data):
    return f"{int.from_bytes(data, 'little'):064x}"


def byte_classes(builder, result):
    """Per beat: exact bytes, bytes exact only when their descriptor completes OK, bytes any value may take,
    and the earlier value of exact bytes that a later descriptor writes again."""
    exact = {}
    cond = {}
    may = {}
    prior = {}
    lanes = {}
    earlier = {}
    for k, log in enumerate(result.desc_writes):
        status = result.status_sets[k]
        if ref.ST_MALFORMED in status or result.reach[k] == ref.REACH_FETCHED:
            continue
        if ref.ST_OK not in status:
            for addr, size in result.footprints[k].regions:
                for a in range(addr, addr + size):
                    merge(lanes, a, ("M", 0, k), earlier)
            continue
        kind = "E" if len(status) == 1 else "C"
        for beat, (data, mask) in log.beats.items():
            for lane in range(ref.BEAT):
                if mask >> lane & 1:
                    merge(lanes, beat + lane, (kind, data[lane], k), earlier)
    for addr, value in earlier.items():
        entry = prior.setdefault(addr & ~31, [bytearray(32), 0])
        entry[0][addr & 31] = value
        entry[1] |= 1 << (addr & 31)
    for addr, (kind, value, k) in lanes.items():
        beat = addr & ~31
        lane = addr - beat
        if kind == "M":
            may[beat] = may.get(beat, 0) | 1 << lane
            continue
        table = exact if kind == "E" else cond.setdefault(k, {})
        entry = table.setdefault(beat, [bytearray(32), 0])
        entry[0][lane] = value
        entry[1] |= 1 << lane

    # completion records, checked by the host
    cpl_end = builder.cpl_base + 32 * builder.cpl_size
    for beat, (data, mask) in result.writes.beats.items():
        if builder.cpl_base <= beat < cpl_end:
            exact[beat] = [bytearray(data), mask]
    return exact, cond, may, prior


def merge(lanes, addr, new, earlier):
    old = lanes.get(addr)
    if old is None or old == new:
        lanes[addr] = new
    elif "M" in (old[0], new[0]):
        lanes[addr] = ("M", 0, new[2])
    elif old[0] == "E" and new[0] == "E" and old[1] == new[1]:
        if old[2] < new[2]:
            earlier.setdefault(addr, old[1])
        lanes[addr] = new
    elif old[0] in "EC" and new[0] == "E" and old[2] < new[2] and addr not in earlier:
        # written again by a later descriptor, whose value must stay
        if old[1] != new[1]:
            earlier[addr] = old[1]
        lanes[addr] = new
    else:
        raise ValueError(f"byte {addr:010x} written by descriptors {old[2]} and {new[2]} with no fixed final value")


def write_sparse_reads(out, builder, result):
    """Summary-table walks and the selection of every sparse tile with candidates.

    A summary table takes the WALK line of a block table (descriptor, table, bytes, fewest and most
    beats). Summary pages are listed as KV lines like other pages: for each tile, the 16 x D bytes
    of every summary page it scores and the 32-byte scale beat at the start of its side entry.
    SUMPAGE gives sequence, data address, data bytes and scale address of every summary page, whose
    rows are INT8 in any pool. SELECT gives descriptor, tile, candidates c, last page and the selected
    logical pages in rank order. The tile reads those pages, then pages c to last, each once. KEYS gives
    descriptor, tile, 1 when the last selected key equals the best key left out, and 1 when a candidate's
    key was clamped."""
    tables = {seq.sum_bt_ptr: seq.sum_bt_bytes for seq in builder.seqs.values() if seq.summary}
    for seq in builder.seqs.values():
        for page in seq.sum_pages:
            row, scale = ref.summary_slot(builder.summary_view(seq), seq.d, page, 0)
            out.write(f"SUMPAGE {seq.seq_id:x} {row:010x} {16 * seq.d:x} {scale:010x}\n")
    for k, fp in enumerate(result.footprints):
        fields = builder.fields[k]
        if not ref.has_summary(fields) or fields["sum_bt_ptr"] not in tables:
            continue
        least, most = fp.sum_bt_beats
        out.write(f"WALK {k:x} {fields['sum_bt_ptr']:010x} {tables[fields['sum_bt_ptr']]:x} {least:x} {most:x}\n")
    for tile in result.tiles:
        sel = tile.selection
        if sel is None or not sel.candidates:
            continue
        pages = "".join(f" {page:x}" for page in sel.selected)
        out.write(f"SELECT {tile.desc_index:x} {tile.tile:x} {sel.candidates:x} {sel.last:x}{pages}\n")
        out.write(f"KEYS {tile.desc_index:x} {tile.tile:x} {int(sel.tie)} {int(sel.saturated)}\n")


def write_case(builder, result, outdir):
    outdir.mkdir(parents=True, exist_ok=True)
    exact, cond, may, prior = byte_classes(builder, result)
    # A small completion ring takes many records in each entry, and only the host checks them
    cpl_end = builder.cpl_base + 32 * builder.cpl_size
    conflicts = [a for a in result.writes.conflicts
                 if not builder.cpl_base <= a < cpl_end and not prior.get(a & ~31, [0, 0])[1] >> (a & 31) & 1]
    # A descriptor whose repeated page may reach the count limit writes its slots in position order,
    # and its bytes are checked only at the end
    conflicts += [a for k, log in enumerate(result.desc_writes) if not result.footprints[k].alias_maybe for a in log.conflicts]
    repeated = {a for k, log in enumerate(result.desc_writes) if result.footprints[k].alias_maybe for a in log.conflicts}
    conflicts = [a for a in conflicts if a not in repeated]
    if conflicts:
        raise ValueError(f"case writes {len(conflicts)} bytes twice with different values")
    with open(outdir / "mem.hex", "w") as out:
        for addr, data in builder.initial.beats():
            out.write(f"{addr:010x} {hex_beat(data)}\n")

    with open(outdir / "expect.hex", "w") as out:
        for addr in sorted(exact):
            data, mask = exact[addr]
            out.write(f"{addr:010x} {hex_beat(data)} {mask:08x}\n")

    with open(outdir / "cond.hex", "w") as out:
        for k in sorted(cond):
            for addr in sorted(cond[k]):
                data, mask = cond[k][addr]
                out.write(f"{k:x} {addr:010x} {hex_beat(data)} {mask:08x}\n")
        for addr in sorted(may):
            out.write(f"M {addr:010x} {may[addr]:08x}\n")
        for addr in sorted(prior):
            data, mask = prior[addr]
            out.write(f"P {addr:010x} {hex_beat(data)} {mask:08x}\n")

    # appended bytes the host restores before it clears a sequence
    with open(outdir / "rewrite.hex", "w") as out:
        for k, log in enumerate(result.desc_writes):
            if result.status_sets[k] == {ref.ST_OK} or ref.ST_MALFORMED in result.status_sets[k]:
                continue
            slots = set()
            for addr, size in result.footprints[k].slots:
                slots |= set(range(addr, addr + size))
            for beat, (data, mask) in sorted(log.beats.items()):
                keep = 0
                for lane in range(32):
                    if mask >> lane & 1 and beat + lane in slots:
                        keep |= 1 << lane
                if keep:
                    out.write(f"{k:x} {beat:010x} {hex_beat(data)} {keep:08x}\n")

    with open(outdir / "reads.txt", "w") as out:
        for pool in builder.pools:
            out.write(f"POOL {pool.kv_base:010x} {pool.pool_pages * pool.page_bytes:x}\n")
            out.write(f"POOL {pool.scale_base:010x} {pool.pool_pages * pool.side_bytes:x}\n")
        extent = {}
        for k, fp in enumerate(result.footprints):
            if fp.malformed:
                # whole beats of its query rows and append source, which a malformed descriptor never reads
                fields = builder.fields[k]
                d = 128 if fields["flags"] & ref.FLAG_D128 else 64
                source = fields["app_count"] * 4 * d
                source += builder.summary_payload(builder.descs[k], builder.seqs[fields["seq_id"]])
                for addr, size in ((fields["q_ptr"], fields["q_count"] * fields["group"] * 2 * d),
                                   (fields["app_ptr"], source)):
                    first = -(-addr // 32) * 32
                    last = (addr + size) // 32 * 32
                    if last > first:
                        out.write(f"NOREAD {first:010x} {last - first:x} {k:x}\n")
            if fp.malformed or result.reach[k] == ref.REACH_FETCHED:
                continue
            for (addr, size), count in sorted(fp.kv.items()):
                out.write(f"KV {addr:010x} {size:x} {count:x} {k:x}\n")
            for addr, size in fp.forbid:
                out.write(f"FORBID {addr:010x} {size:x}\n")
            fields = builder.fields[k]
            kv_bytes = ref.page_bytes(fields, 128 if fields["flags"] & ref.FLAG_D128 else 64)
            for page in sorted(fp.pages):
                out.write(f"PAGE {fp.seq:x} {page:010x} {kv_bytes:x}\n")
            if fp.app_source[1]:
                out.write(f"APPSRC {k:x} {fp.app_source[0]:010x} {fp.app_source[1]:x}\n")
            bt = builder.fields[k]["bt_ptr"]
            extent[bt] = max(extent.get(bt, 0), fp.bt_extent)
            if ref.has_summary(fields):
                extent[fields["sum_bt_ptr"]] = max(extent.get(fields["sum_bt_ptr"], 0), fp.sum_extent)
        for addr, size in sorted(extent.items()):
            out.write(f"BT {addr:010x} {-(-size // 32) * 32:x}\n")

        # block-table beats each descriptor reads if it completes OK, against its sequence's table
        tables = {seq.bt_ptr: seq.bt_bytes for seq in builder.seqs.values()}
        for k, fp in enumerate(result.footprints):
            bt = builder.fields[k]["bt_ptr"]
            if bt not in tables:
                continue
            least, most = fp.bt_beats
            out.write(f"WALK {k:x} {bt:010x} {tables[bt]:x} {least:x} {most:x}\n")
        write_sparse_reads(out, builder, result)

    with open(outdir / "faults.txt", "w") as out:
        for line in builder.fault_lines:
            out.write(line + "\n")

    with open(outdir / "host.txt", "w") as out:
        for line in builder.host_lines:
            out.write(line + "\n")

    with open(outdir / "cfg.txt", "w") as out:
        out.write(f"RING_BASE {builder.ring_base:010x}\n")
        out.write(f"RING_SIZE {builder.ring_size:x}\n")
        out.write(f"CPL_BASE {builder.cpl_base:010x}\n")
        out.write(f"CPL_SIZE {builder.cpl_size:x}\n")
        out.write(f"NDESC {len(builder.descs):x}\n")
        out.write(f"FIRST_TAIL {builder.plan.first_tail:x}\n")
        for index, status in enumerate(result.status_sets):
            mask = sum(1 << s for s in status)
            out.write(f"STATUS_SET_{index} {mask:x}\n")
        for code, seq, index in result.errors:
            out.write(f"ERROR {code:x} {seq:x} {index:x}\n")
        out.write(f"ERROR_CERTAIN {int(result.error_certain):x}\n")
        out.write(f"RING_FAULT {int(builder.faults.fetch_index >= 0 or builder.faults.cpl_index >= 0):x}\n")
        error_case = bool(builder.fault_lines or builder.host_lines or any(s & ref.STOP_STATUSES for s in result.status_sets))
        out.write(f"ERROR_CASE {int(error_case):x}\n")
        out.write(f"RESET_CHECK {RESET_CHECKS.index(builder.case.get('reset_check', 'none')):x}\n")
        out.write(f"FINAL_OK {int(bool(builder.case.get('final_ok'))):x}\n")
        out.write(f"KEEP_ERRORS {int(bool(builder.case.get('keep_errors'))):x}\n")
        if builder.wraps:
            for index, raw in enumerate(builder.raws):
                out.write(f"DESC {index:x} {hex_beat(raw[:32])} {hex_beat(raw[32:])}\n")


def generate(case_path, outdir, trace=False):
    case = json.loads(pathlib.Path(case_path).read_text())
    builder = CaseBuilder(case)
    memory = builder.build()
    builder.initial = memory.copy()
    for addr in builder.grown:
        builder.initial.write(addr, (0xFFFFFFFF).to_bytes(4, "little"))
    # the host restarts the rings at the entry of the first descriptor not completed
    if (builder.wraps or builder.cpl_size < len(builder.descs)) and (builder.faults.fetch_index >= 0 or builder.faults.cpl_index >= 0):
        raise ValueError("a case with a ring error needs both rings longer than its descriptor count")
    result = ref.run(memory, builder.ring_base, len(builder.descs), builder.cpl_base,
                     builder.ring_size, builder.cpl_size, trace, builder.faults, builder.plan, builder.raws)
    write_case(builder, result, pathlib.Path(outdir))
    return builder, result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("outdir")
    args = parser.parse_args()
    start = time.time()
    builder, result = generate(args.case, args.outdir)
    rows = sum(t.rows for t in result.tiles)
    pages = sum(len(t.physical_pages) for t in result.tiles)
    bad = sum(1 for s in result.status_sets if ref.ST_OK not in s)
    open_sets = sum(1 for s in result.status_sets if len(s) > 1)
    print(f"{pathlib.Path(args.case).stem}: {len(builder.descs)} descriptors ({bad} not OK, {open_sets} timing-dependent), "
          f"{len(result.tiles)} tiles, {rows} rows, {pages} page reads, {time.time() - start:.1f} s")


if __name__ == "__main__":
    sys.exit(main())
