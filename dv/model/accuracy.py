#!/usr/bin/env python3
"""Float64 attention check of the outputs a run wrote (written.hex) against the case's own INT8, FP8 or INT4 data.

A sparse tile is checked over the pages the selection rule picks, and the selection is compared with the float64
top-k of the summaries (recall)."""
import argparse
import math
import pathlib
import sys

import numpy as np

try:
    import ml_dtypes
except ImportError:
    sys.exit("accuracy: the ml_dtypes package is missing (pip install ml-dtypes)")

import bmb_numerics as nm
import bmb_refmodel as ref

WORST_TARGET = 1.5
MEAN_TARGET = 0.25
LSE_EMPTY = 0xFF800000


def load_hex(memory, path, masked):
    with open(path) as lines:
        for line in lines:
            parts = line.split()
            if not parts:
                continue
            addr = int(parts[0], 16)
            data = int(parts[1], 16).to_bytes(32, "little")
            if not masked:
                memory.write(addr, data)
                continue
            mask = int(parts[2], 16)
            for lane in range(32):
                if mask >> lane & 1:
                    memory.write(addr + lane, data[lane:lane + 1])


def load_cfg(path):
    cfg = {}
    for line in open(path):
        parts = line.split()
        if len(parts) == 2:
            cfg[parts[0]] = int(parts[1], 16)
    return cfg


def bf16_array(raw):
    bits = np.frombuffer(raw, dtype="<u2").astype(np.uint16)
    out = bits.view(ml_dtypes.bfloat16).astype(np.float64)

    # The engine reads an exponent field of 0 as zero, so subnormals and -0 become +0 here too
    out[(bits & 0x7F80) == 0] = 0.0
    return out


def e4m3_array(raw):
    out = np.frombuffer(raw, dtype=np.uint8).view(ml_dtypes.float8_e4m3fn).astype(np.float64)

    # A NaN byte is read as 0
    out[np.isnan(out)] = 0.0
    return out


def int4_array(raw, block, d):
    """16 packed INT4 rows and their sub-scale block -> 16 x D values g x q, as floats."""
    codes = np.frombuffer(raw, dtype=np.uint8).astype(np.int64).reshape(16, d // 2)
    q = np.stack([codes & 15, codes >> 4], axis=2).reshape(16, d)
    q = np.where(q >= 8, q - 16, q)
    nibbles = np.frombuffer(block, dtype=np.uint8).astype(np.int64)
    nibbles = np.stack([nibbles & 15, nibbles >> 4], axis=1).reshape(-1)
    groups = d // 32
    sub = nibbles[:16 * groups].reshape(16, groups)
    return (q * np.repeat(sub, 32, axis=1)).astype(np.float64)


def dequantized_kv(memory, desc, d, tokens):
    fp8 = ref.kv_format(desc) == ref.KV_FP8
    int4 = ref.kv_format(desc) == ref.KV_INT4
    pages = -(-tokens // 16)
    keys = np.zeros((16 * pages, d))
    values = np.zeros((16 * pages, d))
    for logical in range(pages):
        page = memory.read_u32(desc["bt_ptr"] + 4 * logical)
        base = desc["kv_base"] + page * ref.page_bytes(desc, d)
        side = desc["scale_base"] + page * ref.side_bytes(desc)
        scales = bf16_array(memory.read(side, 64))
        if int4:
            k_int = int4_array(memory.read(base, 8 * d), memory.read(side + ref.SUBSCALE_K, 32), d)
            v_int = int4_array(memory.read(base + 8 * d, 8 * d), memory.read(side + ref.SUBSCALE_V, 32), d)
        elif fp8:
            k_int = e4m3_array(memory.read(base, 16 * d)).reshape(16, d)
            v_int = e4m3_array(memory.read(base + 16 * d, 16 * d)).reshape(16, d)
        else:
            k_int = memory.read_i8s(base, 16 * d).reshape(16, d)
            v_int = memory.read_i8s(base + 16 * d, 16 * d).reshape(16, d)
        span = slice(16 * logical, 16 * logical + 16)
        keys[span] = k_int * scales[:16, None]
        values[span] = v_int * scales[16:, None]
    return keys[:tokens], values[:tokens]


class Tally:
    def __init__(self):
        self.heads = 0
        self.fp8_heads = 0
        self.int4_heads = 0
        self.elements = 0
        self.share_sum = 0.0
        self.worst = 0.0
        self.worst_where = ""
        self.lse_worst = 0.0
        self.empty_rows = 0
        self.empty_bad = 0
        self.over = 0
        self.lse_rows = 0
        self.sparse_heads = 0
        self.sparse_tiles = 0
        self.recall_hits = 0
        self.recall_total = 0

    def add_row(self, where, out, expected, v_max, fp8=False, int4=False, sparse=False):
        error = np.abs(out - expected)
        if v_max > 0:
            share = error / v_max
        else:
            share = np.where(error > 0, np.inf, 0.0)
        self.heads += 1
        self.fp8_heads += fp8
        self.int4_heads += int4
        self.sparse_heads += sparse
        self.elements += len(share)
        self.share_sum += float(share.sum())
        if share.max() > WORST_TARGET / 100:
            self.over += 1
        if share.max() > self.worst:
            self.worst = float(share.max())
            self.worst_where = where


def check_case(casedir, tally, quantized_q=None):
    casedir = pathlib.Path(casedir)
    memory = ref.Memory()
    load_hex(memory, casedir / "mem.hex", masked=False)
    load_hex(memory, casedir / "written.hex", masked=True)
    cfg = load_cfg(casedir / "cfg.txt")

    for index in range(cfg["NDESC"]):
        raw = memory.read(cfg["RING_BASE"] + 64 * (index & (cfg["RING_SIZE"] - 1)), 64)
        desc = ref.decode_descriptor(raw)
        record = memory.read(cfg["CPL_BASE"] + 32 * (index & (cfg["CPL_SIZE"] - 1)), 32)
        if record[2] != ref.ST_OK or ref.is_malformed(desc) or desc["q_count"] == 0:
            continue
        d = 128 if desc["flags"] & ref.FLAG_D128 else 64
        causal = bool(desc["flags"] & ref.FLAG_CAUSAL)
        group = desc["group"]
        ctx = desc["ctx_len"]
        keys, values = dequantized_kv(memory, desc, d, ctx)
        positions = np.arange(ctx)
        sparse = bool(desc["top_k"])
        row_pages = sparse_pages(memory, desc, d, tally) if sparse else None

        for row in range(desc["q_count"] * group):
            pos = desc["q_pos"] + row // group
            visible = positions <= pos if causal else np.ones(ctx, dtype=bool)
            if desc["window"]:
                visible &= positions + desc["window"] > pos
            if sparse:
                visible &= np.isin(positions // 16, row_pages[row])
            query = bf16_array(memory.read(desc["q_ptr"] + row * 2 * d, 2 * d))
            out = bf16_array(memory.read(desc["out_ptr"] + row * 2 * d, 2 * d))
            lse = int.from_bytes(memory.read(desc["lse_ptr"] + 4 * row, 4), "little")
            where = f"{casedir.name} desc {index} row {row}"

            if not visible.any():
                tally.empty_rows += 1
                if out.any() or lse != LSE_EMPTY:
                    tally.empty_bad += 1
                continue

            scores = keys[visible] @ query / math.sqrt(d)
            top = scores.max()
            weights = np.exp(scores - top)
            expected = weights @ values[visible] / weights.sum()
            v_max = np.abs(values[visible]).max()
            fp8 = ref.kv_format(desc) == ref.KV_FP8
            int4 = ref.kv_format(desc) == ref.KV_INT4
            tally.add_row(where, out, expected, v_max, fp8, int4, sparse)

            if quantized_q is not None:
                quantized_q.add_row(where, out, int8_query_reference(memory, desc, d, row, keys, values, visible), v_max,
                                    fp8, int4, sparse)

            lse_nats = np.frombuffer(lse.to_bytes(4, "little"), dtype="<f4")[0] * math.log(2)
            lse_error = abs(lse_nats - (top + math.log(weights.sum())))
            tally.lse_worst = max(tally.lse_worst, float(lse_error))
            tally.lse_rows += 1


def sparse_pages(memory, desc, d, tally):
    """Logical pages each row of a sparse descriptor attends to, by the selection rule, and the recall of each tile
    against the float64 top-k of its summaries."""
    group = desc["group"]
    per_tile = ref.MAX_ROWS // group
    out = []
    for first in range(0, desc["q_count"], per_tile):
        last = min(desc["q_count"], first + per_tile) - 1
        q_int, q_scale = ref.tile_queries(memory, desc, d, first, last)
        sel = ref.select_pages(memory, desc, d, q_int, q_scale, first, last)
        rows = group * (last - first + 1)
        out += [np.array(sel.pages)] * rows
        if not sel.candidates:
            continue
        queries = np.stack([bf16_array(memory.read(desc["q_ptr"] + (group * first + r) * 2 * d, 2 * d))
                            for r in range(rows)])
        scores = []
        for index, page in enumerate(sel.summary_pages):
            row, scale = ref.summary_slot(desc, d, page, 0)
            summaries = memory.read_i8s(row, 16 * d).reshape(16, d) * bf16_array(memory.read(scale, 32))[:, None]
            count = min(16, sel.candidates - 16 * index)
            scores += (queries @ summaries[:count].T).max(axis=0).tolist()
        top = sorted(range(sel.candidates), key=lambda page: (-scores[page], page))[:len(sel.selected)]
        tally.sparse_tiles += 1
        tally.recall_hits += len(set(top) & set(sel.selected))
        tally.recall_total += len(top)
    return out


def int8_query_reference(memory, desc, d, row, keys, values, visible):
    """Float64 attention with the query replaced by the quantizer's INT8 row times its absmax / 127."""
    bits = memory.read_u16s(desc["q_ptr"] + row * 2 * d, d)
    q_int, _, _ = nm.quantize_query_row(bits, d)
    absmax = np.abs(bf16_array(memory.read(desc["q_ptr"] + row * 2 * d, 2 * d))).max()
    query = np.array(q_int) * absmax / 127.0
    scores = keys[visible] @ query / math.sqrt(d)
    weights = np.exp(scores - scores.max())
    return weights @ values[visible] / weights.sum()


def report(tally):
    worst = 100.0 * tally.worst
    mean = 100.0 * tally.share_sum / max(tally.elements, 1)
    counts = [f"{count} {name}" for count, name in ((tally.fp8_heads, "FP8"), (tally.int4_heads, "INT4"),
                                                    (tally.sparse_heads, "sparse")) if count]
    formats = f" ({', '.join(counts)})" if counts else ""
    print(f"accuracy: worst {worst:.3f}% mean {mean:.4f}% over {tally.heads} heads{formats} "
          f"(targets {WORST_TARGET}% and {MEAN_TARGET}%)")
    lse = f"worst LSE error {tally.lse_worst:.4f} nats; " if tally.lse_rows else ""
    print(f"  worst at {tally.worst_where or '-'}; {lse}"
          f"empty rows {tally.empty_rows} ({tally.empty_bad} wrong); heads over {WORST_TARGET}%: {tally.over}")
    if tally.sparse_tiles:
        recall = 100.0 * tally.recall_hits / max(tally.recall_total, 1)
        print(f"  sparse recall {recall:.2f}% of the float64 top-k over {tally.sparse_tiles} tiles with candidates "
              f"({tally.recall_hits} of {tally.recall_total} pages)")
    return worst <= WORST_TARGET and mean <= MEAN_TARGET and tally.empty_bad == 0 and tally.heads > 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("casedirs", nargs="+")
    parser.add_argument("--split", action="store_true",
                        help="also compare against a reference that uses the INT8 query rows")
    args = parser.parse_args()
    tally = Tally()
    quantized_q = Tally() if args.split else None
    for casedir in args.casedirs:
        check_case(casedir, tally, quantized_q)
    passed = report(tally)
    if quantized_q is not None:
        print("against the INT8-query reference:")
        report(quantized_q)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
