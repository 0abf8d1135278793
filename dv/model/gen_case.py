#!/usr/bin/env python3
"""Host model: lays out a case in memory, runs the reference model and writes the case files."""
import argparse
import json
import math
import pathlib
import sys
import time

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


class Pool:
    def __init__(self, d, pool_pages):
        self.d = d
        self.pool_pages = pool_pages
        self.kv_base = 0
        self.scale_base = 0


# Descriptor list from the case file

def expand_random(spec, rng):
    params = dict(RANDOM_DEFAULTS)
    params.update(spec)
    seqs = []
    for s in range(params["sequences"]):
        d = int(rng.choice(params["d"]))
        lo, hi = params["ctx_len"]
        seqs.append(dict(seq=s + 1, d=d, ctx=int(rng.integers(lo, hi + 1))))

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
        descs.append(entry)
        rows += group * q_count
    return descs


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
    def __init__(self, case):
        self.case = case
        self.rng = np.random.default_rng(case.get("seed", 1))
        self.alloc = Allocator(self.rng)
        self.mem = ref.Memory()
        if "random" in case:
            self.descs = [normalize(e) for e in expand_random(case["random"], self.rng)]
        else:
            self.descs = [normalize(e) for e in case["descriptors"]]
        self.seqs = {}
        self.pools = []

    def build(self):
        self.plan_sequences()
        self.place_pools()
        self.fill_pages()
        self.place_ring()
        self.place_descriptors()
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

    def place_pools(self):
        shared = self.case.get("shared_pool", False)
        groups = {}
        for seq in self.seqs.values():
            key = seq.d if shared else ("own", seq.seq_id)
            groups.setdefault(key, []).append(seq)
        for members in groups.values():
            need = sum(s.need_pages for s in members)
            pool_pages = self.case.get("pool_pages") or 2 * need + 3
            if pool_pages < need:
                raise ValueError("pool_pages too small")
            pool = Pool(members[0].d, pool_pages)
            pool.kv_base = self.alloc.take(pool_pages * 32 * pool.d, 4096)
            pool.scale_base = self.alloc.take(pool_pages * 64, 64)
            free = list(self.rng.permutation(pool_pages))
            for seq in members:
                seq.pool = pool
                seq.pages = [int(free.pop()) for _ in range(seq.need_pages)]
                bt_bytes = -(-4 * seq.need_pages // 32) * 32
                seq.bt_ptr = self.alloc.take(bt_bytes, 32)
                table = np.full(bt_bytes // 4, 0xFFFFFFFF, dtype="<u4")
                table[:seq.need_pages] = seq.pages
                self.mem.write(seq.bt_ptr, table.tobytes())
            self.pools.append(pool)

    def token_rows(self, count, d):
        magnitude = np.exp(self.rng.normal(0.0, 0.5, size=(count, 1)))
        return self.rng.normal(0.0, 1.0, size=(count, d)) * magnitude

    def fill_pages(self):
        zero_k = {}
        zero_v = {}
        for desc in self.descs:
            zero_k.setdefault(desc["seq"], set()).update(desc.get("zero_k", []))
            zero_v.setdefault(desc["seq"], set()).update(desc.get("zero_v", []))
        for seq in self.seqs.values():
            d = seq.d
            tokens = 16 * seq.need_pages
            k_rows = self.token_rows(tokens, d)
            v_rows = self.token_rows(tokens, d)
            for pos in zero_k[seq.seq_id]:
                if pos < tokens:
                    k_rows[pos] = 0.0
            for pos in zero_v[seq.seq_id]:
                if pos < tokens:
                    v_rows[pos] = 0.0
            k_q, k_s, seq.k_float = host_quantize(k_rows)
            v_q, v_s, seq.v_float = host_quantize(v_rows)
            for logical, page in enumerate(seq.pages):
                span = slice(16 * logical, 16 * logical + 16)
                base = seq.pool.kv_base + page * 32 * d
                self.mem.write(base, k_q[span].tobytes() + v_q[span].tobytes())
                scales = seq.pool.scale_base + 64 * page
                self.mem.write(scales, k_s[span].astype("<u2").tobytes() + v_s[span].astype("<u2").tobytes())

    def place_ring(self):
        count = len(self.descs)
        self.ring_size = max(2, 1 << count.bit_length())
        self.cpl_size = self.ring_size
        self.ring_base = self.alloc.take(64 * self.ring_size, 64)
        self.cpl_base = self.alloc.take(32 * self.cpl_size, 32)

    def place_descriptors(self):
        for index, desc in enumerate(self.descs):
            seq = self.seqs[desc["seq"]]
            d = seq.d
            rows = desc["q_count"] * desc["group"]
            fields = dict(
                seq_id=desc["seq"],
                flags=(ref.FLAG_D128 if d == 128 else 0) | (ref.FLAG_CAUSAL if desc["causal"] else 0),
                group=desc["group"], q_count=desc["q_count"], app_count=desc["app_count"],
                q_pos=desc["q_pos"], ctx_len=desc["ctx_len"], window=desc["window"],
                pool_pages=seq.pool.pool_pages,
                q_ptr=self.alloc.take(rows * 2 * d, 32),
                out_ptr=self.alloc.take(rows * 2 * d, 32),
                lse_ptr=self.alloc.take(rows * 4, 32),
                bt_ptr=seq.bt_ptr, kv_base=seq.pool.kv_base, scale_base=seq.pool.scale_base,
                app_ptr=self.alloc.take(desc["app_count"] * 4 * d, 32))
            misalign = desc.get("misalign")
            if misalign:
                fields[misalign] += 32 if misalign in ("kv_base", "scale_base") else 16
            fields.update(desc.get("override", {}))
            malformed = ref.is_malformed(fields)

            if not malformed:
                self.write_appends(desc, seq, fields)
            self.write_queries(desc, seq, fields, malformed)
            self.mem.write(self.ring_base + 64 * index, ref.encode_descriptor(fields))

    def write_appends(self, desc, seq, fields):
        d = seq.d
        count = desc["app_count"]
        if count == 0:
            return
        app_pos = desc["ctx_len"] - count
        k_rows = self.token_rows(count, d)
        v_rows = self.token_rows(count, d)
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


# Case files

def hex_beat(data):
    return f"{int.from_bytes(data, 'little'):064x}"


def write_case(builder, result, outdir):
    outdir.mkdir(parents=True, exist_ok=True)
    with open(outdir / "mem.hex", "w") as out:
        for addr, data in builder.initial.beats():
            out.write(f"{addr:010x} {hex_beat(data)}\n")

    with open(outdir / "expect.hex", "w") as out:
        for addr in sorted(result.writes.beats):
            data, mask = result.writes.beats[addr]
            out.write(f"{addr:010x} {hex_beat(data)} {mask:08x}\n")

    with open(outdir / "reads.txt", "w") as out:
        for pool in builder.pools:
            out.write(f"POOL {pool.kv_base:010x} {pool.pool_pages * 32 * pool.d:x}\n")
            out.write(f"POOL {pool.scale_base:010x} {pool.pool_pages * 64:x}\n")
        for (addr, size), count in sorted(result.page_reads.items()):
            out.write(f"KV {addr:010x} {size:x} {count:x}\n")
        for (addr, size), count in sorted(result.scale_reads.items()):
            out.write(f"KV {addr:010x} {size:x} {count:x}\n")
        for addr, extent in sorted(result.bt_extent.items()):
            out.write(f"BT {addr:010x} {-(-extent // 32) * 32:x}\n")

    with open(outdir / "cfg.txt", "w") as out:
        out.write(f"RING_BASE {builder.ring_base:010x}\n")
        out.write(f"RING_SIZE {builder.ring_size:x}\n")
        out.write(f"CPL_BASE {builder.cpl_base:010x}\n")
        out.write(f"CPL_SIZE {builder.cpl_size:x}\n")
        out.write(f"NDESC {len(builder.descs):x}\n")
        for index, status in enumerate(result.status):
            out.write(f"EXPECT_STATUS_{index} {status:x}\n")


def generate(case_path, outdir, trace=False):
    case = json.loads(pathlib.Path(case_path).read_text())
    builder = CaseBuilder(case)
    memory = builder.build()
    builder.initial = memory.copy()
    result = ref.run(memory, builder.ring_base, len(builder.descs), builder.cpl_base,
                     builder.ring_size, builder.cpl_size, trace)
    if result.writes.conflicts:
        raise ValueError(f"case writes {len(result.writes.conflicts)} bytes twice with different values")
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
    bad = sum(1 for s in result.status if s != ref.ST_OK)
    print(f"{pathlib.Path(args.case).stem}: {len(builder.descs)} descriptors ({bad} not OK), "
          f"{len(result.tiles)} tiles, {rows} rows, {pages} page reads, {time.time() - start:.1f} s")


if __name__ == "__main__":
    sys.exit(main())
