#!/usr/bin/env python3
"""Checks the FP8 and INT4 arithmetic and the sparse selection of the model against ml_dtypes, exact fractions and
plain implementations and, given a case, runs it through the model alone."""
import argparse
import math
import pathlib
import shutil
import sys
import tempfile
from collections import Counter
from fractions import Fraction

import ml_dtypes
import numpy as np

import accuracy
import bmb_numerics as nm
import bmb_refmodel as ref
import gen_case


def e4m3_float(byte):
    return float(np.array([byte], dtype=np.uint8).view(ml_dtypes.float8_e4m3fn)[0])


def check_values():
    bad = 0
    for byte in range(256):
        ours = nm.e4m3_value(byte)
        theirs = e4m3_float(byte)
        if ours is None:
            bad += not math.isnan(theirs)
        else:
            bad += float(ours) != theirs
    return bad == 0, f"E4M3 values: {bad} of 256 bytes differ from ml_dtypes"


def is_tie(value):
    """True when an exact positive value lies halfway between two E4M3 grid points."""
    if value == 0:
        return False
    binade = max(math.floor(math.log2(value)), nm.FP8_MIN_EXP)
    if Fraction(2) ** binade > value:
        binade -= 1
    binade = max(binade, nm.FP8_MIN_EXP)
    steps = value / Fraction(2) ** (binade - nm.FP8_MAN_BITS)
    return steps.denominator == 2


def check_quantizer():
    """Every absmax mantissa, element mantissa and binade distance against ml_dtypes of x * 448 / a.

    The table route rounds 448 / a before the E4M3 rounding, so an exact tie can land on the odd
    side. Those are counted, and any other difference fails."""
    ties = []
    other = []
    total = 0
    for ma in range(128, 256):
        recip = nm.FP8_RECIP[ma - 128]
        exact_recip = Fraction(nm.FP8_MAX << nm.FP8_RECIP_BITS, ma) == recip
        for mx in range(128, 256):
            for k in range(0 if mx <= ma else 1, 26):
                total += 1
                ours = nm.fp8_encode(0, mx, k, recip)
                value = Fraction(mx * nm.FP8_MAX, ma) / 2**k
                theirs = int(np.array([float(value)]).astype(ml_dtypes.float8_e4m3fn).view(np.uint8)[0])
                if ours == theirs:
                    continue
                if is_tie(value) and not exact_recip:
                    ties.append((ma, mx, k, ours, theirs))
                else:
                    other.append((ma, mx, k, ours, theirs))
    lines = [f"FP8 quantizer: of {total:,} elements, {len(ties)} exact ties that the RF table rounds to odd, "
             f"{len(other)} other differences from ml_dtypes"]
    for ma, mx, k, ours, theirs in (ties[:4] + other[:8]):
        lines.append(f"  MA {ma} MX {mx} k {k}: spec 0x{ours:02X}, ml_dtypes 0x{theirs:02X}")
    return not other, "\n".join(lines)


def check_signs_and_rows(rng):
    """Random rows: sign symmetry, the absmax element at 448, no NaN or negative zero."""
    problems = 0
    for _ in range(400):
        d = int(rng.choice([64, 128]))
        spread = rng.uniform(0, 30)
        rows = rng.normal(size=d) * np.exp2(rng.uniform(-spread, 0, size=d)) * np.exp2(rng.uniform(-100, 100))
        bits = [int(b) for b in gen_case.to_bf16(rows)]
        codes, scale = nm.quantize_fp8_row(bits, d)
        flipped, scale_flipped = nm.quantize_fp8_row([b ^ 0x8000 for b in bits], d)
        keys = [b & 0x7FFF if b & 0x7F80 else 0 for b in bits]
        top = keys.index(max(keys))
        problems += scale != scale_flipped
        problems += any(c != (f ^ 0x80 if f else 0) for c, f in zip(codes, flipped))
        problems += any(nm.e4m3_is_nan(c) or c == 0x80 for c in codes)
        problems += max(keys) > 0 and codes[top] & 0x7F != 0x7E
    return problems == 0, f"FP8 rows: {problems} problems in 400 random rows"


def check_scales():
    bad = []
    for ea in range(1, 255):
        for fa in range(128):
            bits = nm.quantize_fp8_row([(ea << 7) | fa], 1)[1]
            value = Fraction(128 + fa, 128) * Fraction(2) ** (ea - 127) / nm.FP8_MAX
            theirs = int(np.array([float(value)]).astype(ml_dtypes.bfloat16).view(np.uint16)[0])
            if theirs & 0x7F80 == 0:
                theirs = 0
            if bits != theirs:
                bad.append((ea, fa, bits, theirs))
    examples = nm.quantize_fp8_row([0x3F80], 1)[1], nm.quantize_fp8_row([0x43E0], 1)[1]
    good = not bad and examples == (0x3B12, 0x3F80)
    return good, f"FP8 scales: {len(bad)} of 32,512 differ from ml_dtypes, 1.0 gives 0x{examples[0]:04X}, 448 gives 0x{examples[1]:04X}"


def check_decode():
    """Decoded values against ml_dtypes: exact when no bit is shifted out, else within half a unit."""
    bad = 0
    for et in range(1, 16):
        for byte in range(256):
            if nm.fp8_eff(byte) > et:
                continue
            theirs = e4m3_float(byte)
            if math.isnan(theirs):
                bad += nm.fp8_decode(byte, et, nm.K_DECODE_SHIFT) != 0 or nm.fp8_decode(byte, et, nm.V_DECODE_SHIFT) != 0
                continue
            for shift, bias, limit in ((nm.K_DECODE_SHIFT, nm.K_EXP_BIAS, 480), (nm.V_DECODE_SHIFT, nm.V_EXP_BIAS, 120)):
                decoded = nm.fp8_decode(byte, et, shift)
                unit = 2.0 ** (et - bias)
                error = abs(decoded * unit - theirs)
                exact = max((byte >> 3) & 15, 1) - et + shift >= 0
                bad += abs(decoded) > limit
                bad += error != 0 if exact else error > unit / 2
    return bad == 0, f"FP8 decode: {bad} problems over Et 1 to 15"


def check_scores(rng):
    """Scores of FP8 K rows against float64 q . k log2(e) / sqrt(D), which catches a wrong Et add."""
    worst = 0.0
    for _ in range(300):
        d = int(rng.choice([64, 128]))
        q_bits = [int(b) for b in gen_case.to_bf16(rng.normal(size=d))]
        top = int(rng.integers(1, 16))
        k_codes = [int(s) << 7 | int(e) << 3 | int(m) for s, e, m in
                   zip(rng.integers(0, 2, d), rng.integers(0, top + 1, d), rng.integers(0, 8, d))]
        k_codes = [c - 1 if nm.e4m3_is_nan(c) else c for c in k_codes]
        k_scale = int(gen_case.to_bf16([np.exp2(rng.uniform(-12, 0))])[0])
        fine, (qm, qe) = nm.quantize_row(q_bits, d, True)
        k_dec, k_add = nm.decode_k_row(k_codes)
        s = nm.score(sum(a * b for a, b in zip(fine, k_dec)), qm, qe, k_scale, k_add)
        if abs(s) == nm.SCORE_MAX:
            continue
        query = gen_case.from_bf16(np.array(q_bits, dtype=np.uint16))
        keys = np.array([float(nm.e4m3_value(c)) for c in k_codes]) * gen_case.from_bf16(np.array([k_scale], dtype=np.uint16))[0]
        expected = float(query @ keys) * math.log2(math.e) / math.sqrt(d)
        span = np.abs(query).sum() * np.abs(keys).max() * math.log2(math.e) / math.sqrt(d)
        # one score unit of 2^-10 is allowed on top of the query rounding
        worst = max(worst, max(abs(s / 1024 - expected) - 2**-10, 0.0) / max(span, 1e-30))
    return worst < 0.01, f"FP8 scores: worst error {100 * worst:.3f} % of the score span (beyond 2^-10)"


def bf16_bits(value):
    return int(np.array([value], dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)[0])


def exact_bf16(bits):
    sign, ef, frac = nm.bf16_fields(bits)
    value = Fraction(0) if ef == 0 else Fraction(128 + frac) * Fraction(2) ** (ef - 134)
    return -value if sign else value


def int4_row(rng, d):
    """A BF16 row with groups of very different sizes, zero groups and subnormals now and then."""
    groups = d // nm.INT4_GROUP
    rows = rng.normal(size=d) * np.repeat(np.exp2(rng.uniform(-6, 0, size=groups)), nm.INT4_GROUP)
    rows *= np.exp2(rng.uniform(-60, 60))
    if rng.random() < 0.3:
        group = int(rng.integers(0, groups))
        rows[nm.INT4_GROUP * group:nm.INT4_GROUP * group + nm.INT4_GROUP] = 0.0
    if rng.random() < 0.1:
        rows[int(rng.integers(0, d))] = 1e-39
    return [int(b) for b in gen_case.to_bf16(rows)]


def check_int4_encode(rng):
    """Random rows against exact fractions: g = ceil(15 a_j / A) exactly, q the nearest of x 105 / (A g)
    except within 2^-13 of a half, where the table product decides, and the scale against ml_dtypes."""
    near = 0
    bad = []
    for _ in range(600):
        d = int(rng.choice([64, 128]))
        bits = int4_row(rng, d)
        q_list, g_list, scale = nm.quantize_int4_row(bits, d)
        values = [exact_bf16(b) for b in bits]
        top = max(abs(v) for v in values)
        flipped = nm.quantize_int4_row([b ^ 0x8000 for b in bits], d)
        if flipped != ([-q for q in q_list], g_list, scale):
            bad.append("sign")
        theirs = bf16_bits(float(top / nm.INT4_LEVELS))
        if scale != (0 if theirs & 0x7F80 == 0 else theirs):
            bad.append(f"scale of {float(top)}")
        for group, g in enumerate(g_list):
            span = values[nm.INT4_GROUP * group:nm.INT4_GROUP * group + nm.INT4_GROUP]
            peak = max(abs(v) for v in span)
            expect_g = math.ceil(nm.SUBSCALE_MAX * peak / top) if top else 0
            if g != expect_g:
                bad.append(f"g {g} for {expect_g}")
                continue
            for i, value in enumerate(span):
                q = q_list[nm.INT4_GROUP * group + i]
                if g == 0:
                    bad += ["g0 nibble"] if q else []
                    continue
                exact = value * nm.INT4_LEVELS / (top * g)
                nearest = math.floor(abs(exact) + Fraction(1, 2))
                if abs(exact) % 1 == Fraction(1, 2) and nearest % 2:
                    nearest -= 1
                nearest = int(math.copysign(min(nearest, 7), value)) if nearest else 0
                if q == nearest:
                    continue
                if abs(abs(exact) % 1 - Fraction(1, 2)) < Fraction(1, 2**13) and abs(q - nearest) == 1:
                    near += 1
                else:
                    bad.append(f"q {q} for {float(exact):.6f}")
    text = f"INT4 encode: {len(bad)} problems in 600 random rows, {near} elements within 2^-13 of a half round the other way"
    return not bad, text + "".join(f"\n  {item}" for item in bad[:8])


def check_int4_examples():
    """The worked rows of the INT4 encode in Numerics."""
    row = [0] * 64
    row[0], row[32], row[33] = 0x3F80, 0x3F00, 0x3E9A
    first = nm.quantize_int4_row(row, 64)
    row = [0] * 128
    row[0], row[32], row[33], row[64], row[96] = 0x4170, 0x40A0, 0x4020, 0x40A1, 0x40E0
    row[97:101] = [0x3F00, 0x3FC0, 0x4020, 0x4060]
    second = nm.quantize_int4_row(row, 128)
    good = (first[0][:1] + first[0][32:34] == [7, 7, 4] and first[1] == [15, 8] and first[2] == 0x3C1C
            and second[0][32:34] == [7, 4] and second[0][97:101] == [0, 2, 2, 4] and second[1] == [15, 5, 6, 7]
            and second[2] == 0x3E12 and nm.INT4_RECIP[0] == 1720320 and nm.INT4_RECIP[112] == 917504)
    return good, "INT4 worked examples: " + ("as in Numerics" if good else f"differ: {first} {second}")


def check_int4_zero_rows():
    """All-zero and all-subnormal rows write zero nibbles, zero sub-scales and a zero scale."""
    problems = 0
    for d in (64, 128):
        for bits in ([0] * d, [0x8000] * d, [0x0001 + (i % 0x7F) for i in range(d)], [0x8040] * d):
            q, g, scale = nm.quantize_int4_row(bits, d)
            problems += any(q) or any(g) or scale != 0
            packed = nm.pack_int4(q) + nm.pack_subscales(g)
            problems += any(packed)
    return problems == 0, f"INT4 zero rows: {problems} problems"


def check_int4_boundary():
    """Group absmax at exactly k A / 15 gives g = k, and the next BF16 value up gives k + 1."""
    problems = 0
    cases = 0
    for mant, picks in gen_case.INT4_BOUNDARY.items():
        for expo in (-100, 0, 90):
            top = gen_case.to_bf16([mant * 2.0 ** expo])[0]
            for k, _ in picks:
                at = int(gen_case.to_bf16([k * mant / 15 * 2.0 ** expo])[0])
                for peak, expect in ((at, k), (at + 1, k + 1), (at - 1, k)):
                    row = [int(top)] + [0] * 31 + [peak] + [0] * 31
                    _, g, _ = nm.quantize_int4_row(row, 64)
                    problems += g != [15, expect]
                    cases += 1
    return problems == 0, f"INT4 sub-scale boundary: {problems} of {cases} groups off"


def check_int4_round_trip(rng):
    """Encode, pack into a page, read back through the model's page decode, and compare with the rows."""
    problems = 0
    worst = 0.0
    for _ in range(40):
        d = int(rng.choice([64, 128]))
        rows = [int4_row(rng, d) for _ in range(16)]
        encoded = [nm.quantize_int4_row(bits, d) for bits in rows]
        packed = b"".join(nm.pack_int4(q) for q, _, _ in encoded)
        block = bytearray(32)
        for token, (_, g, _) in enumerate(encoded):
            at = token * d // 64
            block[at:at + d // 64] = nm.pack_subscales(g)
        decoded = ref.decode_int4_rows(packed, bytes(block), d)
        for token, (q, g, scale) in enumerate(encoded):
            problems += nm.unpack_int4(nm.pack_int4(q)) != q
            problems += nm.token_subscales(block, token, d) != g
            problems += decoded[token].tolist() != nm.int4_decode_row(q, g)
            values = [exact_bf16(b) for b in rows[token]]
            top = max(abs(v) for v in values)
            if top == 0 or scale == 0:
                continue
            step = exact_bf16(scale)
            for i, value in enumerate(values):
                error = abs(step * int(decoded[token][i]) - value)
                # half a step of the group, and the BF16 rounding of A / 105 over seven steps
                share = float(error / (top / nm.INT4_LEVELS * max(g[i // nm.INT4_GROUP], 1)))
                worst = max(worst, share)
                problems += share > 0.5 + 7 * 2**-8 + 2**-12
    return problems == 0, f"INT4 round trip: {problems} problems, worst error {worst:.4f} of a group step"


def check_int4_test_rows():
    """The generator's INT4 test rows reach what they are for: exact ties of q, and groups at exactly k A / 15."""
    builder = gen_case.CaseBuilder({"seed": 5, "descriptors": []})
    ties = 0
    exact_groups = 0
    rows = 0
    for kind in ("ties", "boundary"):
        for d in (64, 128):
            for _ in range(40):
                bits = [int(b) for b in gen_case.to_bf16(builder.int4_test_row(kind, d))]
                _, g_list, _ = nm.quantize_int4_row(bits, d)
                values = [exact_bf16(b) for b in bits]
                top = max(abs(v) for v in values)
                rows += 1
                for group, g in enumerate(g_list[1:], 1):
                    span = values[nm.INT4_GROUP * group:nm.INT4_GROUP * group + nm.INT4_GROUP]
                    exact_groups += kind == "boundary" and max(abs(v) for v in span) * nm.SUBSCALE_MAX == g * top
                    if kind == "ties":
                        ties += sum(1 for v in span if (abs(v) * nm.INT4_LEVELS / (top * g)) % 1 == Fraction(1, 2))
    good = ties >= 80 and exact_groups >= 80
    return good, f"INT4 test rows: {ties} exact ties of q and {exact_groups} groups at k A / 15 in {rows} rows"


def check_int4_decode():
    """Host nibbles of -8 with g = 15 reach -120, and g = 0 reads zero whatever the nibbles."""
    q = [-8, 7, -7, 1] * 8 + [-8, 5, 3, -1] * 8
    values = nm.int4_decode_row(nm.unpack_int4(nm.pack_int4(q)), [15, 0])
    good = values[:4] == [-120, 105, -105, 15] and not any(values[32:])
    return good, "INT4 decode: -8 x 15 gives -120 and g = 0 reads zero" if good else f"INT4 decode: {values[:4]}"


# Sparse selection

def spec_malformed(raw):
    """The descriptor rules of the sparse fields, read from the raw bytes."""
    flags = raw[2]
    window = int.from_bytes(raw[16:18], "little")
    top_k, local = raw[18], raw[19]
    summary = flags >> 4 & 1
    sum_bt = int.from_bytes(raw[59:64], "little")
    if flags >> 5:
        return True
    if top_k > 32 or (top_k and (not summary or window or not local)):
        return True
    return bool(summary and sum_bt & 31)


def check_sparse_fields(rng):
    """Byte positions of window, top_k, L and sum_bt_ptr, and the malformed rules, over a valid base descriptor."""
    base = dict(seq_id=3, flags=0, group=2, q_count=1, app_count=0, q_pos=10, ctx_len=40, window=0, top_k=0, local=0,
                pool_pages=64, q_ptr=0x1000, out_ptr=0x2000, lse_ptr=0x3000, bt_ptr=0x4000, kv_base=0x10000,
                scale_base=0x20000, app_ptr=0x5000, sum_bt_ptr=0)
    bad = 0
    cases = 0
    for _ in range(3000):
        desc = dict(base)
        desc["flags"] = int(rng.choice([0, 1, 2, 3, 4, 8]) | rng.choice([0, 0x10, 0x20, 0x40, 0x80, 0x30]))
        desc["flags"] &= ~0x0C if desc["flags"] & 0x0C == 0x0C else 0xFF
        desc["top_k"] = int(rng.choice([0, 1, 2, 31, 32, 33, 255]))
        desc["local"] = int(rng.choice([0, 1, 7, 255]))
        desc["window"] = int(rng.choice([0, 0, 1, 65535]))
        desc["sum_bt_ptr"] = int(rng.choice([0, 32, 48, 1, 1 << 39, (1 << 40) - 32]))
        raw = ref.encode_descriptor(desc)
        decoded = ref.decode_descriptor(raw)
        cases += 1
        bad += decoded != desc
        bad += raw[18] != desc["top_k"] or raw[19] != desc["local"]
        bad += int.from_bytes(raw[16:18], "little") != desc["window"]
        bad += int.from_bytes(raw[59:64], "little") != desc["sum_bt_ptr"]
        bad += ref.is_malformed(decoded) != spec_malformed(raw)
    return bad == 0, f"Sparse descriptor fields: {bad} problems in {cases} descriptors"


def exact_score(dot, qm, qe, kscale):
    """S of Numerics from exact fractions: round half up, saturate to 24 bits."""
    _, ef, frac = nm.bf16_fields(kscale)
    km = 0 if ef == 0 else 128 + frac
    value = Fraction(abs(dot) * qm * km) * Fraction(2) ** (qe + ef - 134 + 10 - nm.RESIDUAL_BITS)
    mag = min(math.floor(value + Fraction(1, 2)), nm.SCORE_MAX)
    return -mag if dot < 0 else mag


def plain_keys(q_rows, summaries, scales, d, clamp=True):
    """Keys from the query rows and summaries: exact scores, the largest over the rows, floor(Mx / 16) clamped."""
    quantized = [nm.quantize_row(bits, d, True) for bits in q_rows]
    keys = []
    for row, scale in zip(summaries, scales):
        best = max(exact_score(sum(int(a) * int(b) for a, b in zip(fine, row)), qm, qe, scale)
                   for fine, (qm, qe) in quantized)
        key = math.floor(Fraction(best, 16))
        keys.append(max(-32768, min(32767, key)) if clamp else key)
    return keys


def random_summaries(rng, count, d):
    """INT8 summary rows with scales over a wide range, an all-zero row and a zero scale now and then."""
    rows = rng.integers(-127, 128, size=(count, d))
    expo = rng.uniform(-20, 6, size=count)
    scales = [int(b) for b in gen_case.to_bf16(np.exp2(expo))]
    for t in range(count):
        draw = rng.random()
        if draw < 0.05:
            rows[t] = 0
            scales[t] = 0
        elif draw < 0.1:
            scales[t] = 0
    return rows, scales


def check_summary_keys(rng):
    """Model keys against exact fractions, and against float64 q . s log2(e) / sqrt(D), saturation included."""
    bad = 0
    worst = 0.0
    saturated = [0, 0]
    for _ in range(150):
        d = int(rng.choice([64, 128]))
        rows_q = int(rng.integers(1, 17))
        q = rng.normal(size=(rows_q, d)) * np.exp2(rng.uniform(-4, 4))
        q_bits = [[int(b) for b in gen_case.to_bf16(row)] for row in q]
        summaries, scales = random_summaries(rng, 16, d)
        q_int = np.array([nm.quantize_row(bits, d, True)[0] for bits in q_bits], dtype=np.int64)
        q_scale = [nm.quantize_row(bits, d, True)[1] for bits in q_bits]
        keys = ref.summary_keys(q_int, q_scale, summaries, scales)
        bad += keys != plain_keys(q_bits, summaries, scales, d)
        query = gen_case.from_bf16(np.array(q_bits, dtype=np.uint16))
        values = summaries * gen_case.from_bf16(np.array(scales, dtype=np.uint16))[:, None]
        best = (query @ values.T).max(axis=0) * math.log2(math.e) / math.sqrt(d)
        span = np.abs(query).sum(axis=1).max() * np.abs(values).max(axis=1) * math.log2(math.e) / math.sqrt(d)
        for t, key in enumerate(keys):
            if best[t] >= 513:
                bad += key != 32767
                saturated[0] += 1
            elif best[t] <= -513:
                bad += key != -32768
                saturated[1] += 1
            elif abs(best[t]) < 500:
                # a key unit is 2^-6 log2 units, and the Q rounding is within 1 % of the span
                error = max(abs(key / 64 - best[t]) - 2**-6, 0.0) / max(span[t], 1e-30)
                worst = max(worst, error)
    good = bad == 0 and worst < 0.01 and min(saturated) > 0
    return good, (f"Summary keys: {bad} differ from exact fractions or saturate wrongly, worst error "
                  f"{100 * worst:.3f} % of the score span, {saturated[0]} high and {saturated[1]} low saturated keys")


def insertion_select(keys, candidates, top_k):
    """The top-k list as bmb_topk keeps it: entries in page order, each inserted below every entry whose key is
    at least its own, the last entry dropped once the list holds top_k."""
    entries = []
    for page in range(-(-candidates // 16) * 16):
        if page >= candidates:
            continue
        place = sum(1 for key, _ in entries if key >= keys[page])
        entries.insert(place, (keys[page], page))
        if len(entries) > top_k:
            entries.pop()
    return [page for _, page in entries]


def check_selection_order(rng):
    """Rank and selection of the model against the insertion list, with many equal and saturated keys."""
    bad = 0
    ties = 0
    for _ in range(3000):
        candidates = int(rng.integers(1, 128))
        top_k = int(rng.integers(1, 33))
        pool = rng.integers(-40000, 40000, size=int(rng.integers(1, 12)))
        keys = [max(-32768, min(32767, int(key))) for key in rng.choice(pool, size=candidates)]
        chosen = ref.rank_pages(keys)[:min(top_k, candidates)]
        bad += chosen != insertion_select(keys, candidates, top_k)
        ties += len(chosen) < candidates and keys[chosen[-1]] in [keys[p] for p in range(candidates) if p not in chosen]
    return bad == 0, (f"Selection order: {bad} of 3000 differ from the insertion list, "
                      f"{ties} with a tie across the boundary")


def check_sparse_span():
    """Candidates and window of every tile against the visibility rule, pages counted one by one."""
    bad = 0
    tiles = 0
    for ctx in (1, 15, 16, 17, 31, 32, 33, 100, 256, 257, 1000):
        for causal in (False, True):
            for local in (1, 2, 3, 9):
                for q_pos in sorted({0, 5, max(0, ctx - 20), max(0, ctx - 3), ctx - 1, ctx + 7}):
                    for group in (1, 3, 16):
                        desc = dict(flags=ref.FLAG_CAUSAL if causal else 0, ctx_len=ctx, q_pos=q_pos, window=0,
                                    local=local, group=group, q_count=20)
                        per_tile = 16 // group
                        for first in range(0, 20, per_tile):
                            last_token = min(20, first + per_tile) - 1
                            candidates, last = ref.sparse_span(desc, first, last_token)
                            tiles += 1
                            rows = [q_pos + first + r // group for r in range(group * (last_token - first + 1))]
                            seen = [t for t in range(ctx) if not causal or t <= rows[0]]
                            end = max(t // 16 for t in seen)
                            full = [page for page in range(end + 1)
                                    if all(16 * page + t < ctx and (not causal or 16 * page + t <= min(rows))
                                           for t in range(16))]
                            dense = ref.tile_page_range(desc, first, last_token)
                            bad += candidates != max(0, end + 1 - local)
                            bad += any(page not in full for page in range(candidates))
                            bad += list(range(candidates)) + list(range(candidates, last + 1)) != list(dense)
    return bad == 0, f"Sparse tile span: {bad} problems over {tiles} tiles"


def check_summary_appends(rng):
    """Summary rows a descriptor appends: which pages, where, and the INT8 K-row quantizer, in every pool format."""
    bad = 0
    rows = 0
    for fmt in ref.KV_FORMATS:
        for d in (64, 128):
            for app_pos, count in ((0, 16), (0, 15), (15, 1), (16, 1), (20, 44), (31, 2), (100, 300), (47, 0)):
                mem = ref.Memory()
                ctx = app_pos + count
                table = [int(p) for p in rng.permutation(40)[:-(-max(ctx, 1) // 256)]]
                table[-1] = 40 if rng.random() < 0.3 and len(table) > 1 else table[-1]
                flags = ref.FLAG_SUMMARY | fmt << ref.FLAG_KV_FORMAT_SHIFT | (ref.FLAG_D128 if d == 128 else 0)
                desc = dict(flags=flags, ctx_len=ctx, app_count=count, app_ptr=0x100000, sum_bt_ptr=0x8000,
                            pool_pages=40, kv_base=0x1000000, scale_base=0x200000)
                mem.write(0x8000, np.array(table, dtype="<u4").tobytes())
                completed = [p // 16 for p in range(app_pos, ctx) if p % 16 == 15]
                source = 0x100000 + 4 * d * count
                payload = gen_case.to_bf16(rng.normal(size=(len(completed), d)))
                if len(completed) > 1:
                    payload[1] = 0
                mem.write(source, payload.astype("<u2").tobytes())
                expected = []
                for i, logical in enumerate(completed):
                    page = table[logical // 16]
                    if page >= 40:
                        continue
                    q_list, scale = nm.quantize_row([int(b) for b in payload[i]], d, False)
                    page_size = 16 * d if fmt == ref.KV_INT4 else 32 * d
                    side = 128 if fmt == ref.KV_INT4 else 64
                    row = np.array(q_list, dtype=np.int8).tobytes()
                    expected.append((0x1000000 + page_size * page + d * (logical % 16), row))
                    expected.append((0x200000 + side * page + 2 * (logical % 16), scale.to_bytes(2, "little")))
                    bad += i == 1 and (any(q_list) or scale != 0)
                    rows += 1
                bad += list(ref.summary_writes(mem, desc, d)) != expected
                desc["flags"] &= ~ref.FLAG_SUMMARY
                bad += bool(list(ref.summary_writes(mem, desc, d)))
    return bad == 0, f"Summary appends: {bad} problems over {rows} rows in INT8, FP8 and INT4 pools"


SPARSE_CASE = {
    "seed": 11,
    "descriptors": [
        {"seq": 1, "d": 64, "ctx_len": 600, "q_count": 2, "group": 8, "top_k": 6, "local": 2, "plant": [2, 30]},
        {"seq": 1, "d": 64, "ctx_len": 640, "app_count": 40, "q_count": 1, "group": 16, "top_k": 8, "local": 1,
         "tie": True, "causal": True},
        {"seq": 2, "d": 128, "ctx_len": 900, "app_count": 3, "q_count": 3, "group": 5, "top_k": 32, "local": 4,
         "kv_format": "fp8", "saturate": True},
        {"seq": 3, "d": 64, "ctx_len": 300, "app_count": 300, "q_count": 4, "group": 1, "top_k": 3, "local": 1,
         "kv_format": "int4", "sum_host": False, "causal": True},
        {"seq": 4, "d": 128, "ctx_len": 40, "q_count": 1, "group": 3, "top_k": 2, "local": 5},
        {"seq": 5, "d": 64, "ctx_len": 520, "app_count": 10, "q_count": 6, "group": 3, "top_k": 4, "local": 3,
         "kv_format": "int4", "tie": True},
        {"seq": 6, "d": 128, "ctx_len": 2000, "app_count": 1, "q_count": 2, "group": 2, "top_k": 20, "local": 2,
         "kv_format": "int4", "plant": 3, "saturate": True},
    ],
}


def check_sparse_case():
    """A sparse case through the generator and the model: selections against the insertion list over plainly
    computed keys, reads against what each tile must read, and the generator's options."""
    with tempfile.TemporaryDirectory() as folder:
        case = pathlib.Path(folder) / "sparse.json"
        case.write_text(gen_case.json.dumps(SPARSE_CASE))
        builder, result = gen_case.generate(case, pathlib.Path(folder) / "out")
        reads = (pathlib.Path(folder) / "out" / "reads.txt").read_text()
    key_lines = {tuple(int(word, 16) for word in line.split()[1:3]): line.split()[3:]
                 for line in reads.splitlines() if line.startswith("KEYS ")}
    problems = []
    expected = {}
    found = dict(planted=0, tied=0, saturated=0, dense=0)
    for tile in result.tiles:
        fields = builder.fields[tile.desc_index]
        d = 128 if fields["flags"] & ref.FLAG_D128 else 64
        sel = tile.selection
        want = expected.setdefault(tile.desc_index, Counter())
        pages = tile.logical_pages
        if sel is None or not sel.candidates:
            found["dense"] += sel is not None
        else:
            first = tile.tile * (16 // fields["group"])
            rows = tile.rows
            q_rows = [builder.mem.read_u16s(fields["q_ptr"] + 2 * d * (fields["group"] * first + r), d)
                      for r in range(rows)]
            keys = []
            wide = []
            seq = builder.seqs[fields["seq_id"]]
            for index in range(-(-sel.candidates // 16)):
                row, scale = ref.summary_slot(fields, d, seq.sum_pages[index], 0)
                want[(row, 16 * d)] += 1
                want[(scale, 32)] += 1
                count = min(16, sel.candidates - 16 * index)
                summaries = builder.mem.read_i8s(row, 16 * d).reshape(16, d)[:count]
                keys += plain_keys(q_rows, summaries, builder.mem.read_u16s(scale, 16)[:count], d)
                wide += plain_keys(q_rows, summaries, builder.mem.read_u16s(scale, 16)[:count], d, clamp=False)
            chosen = insertion_select(keys, sel.candidates, fields["top_k"])
            left = [keys[page] for page in range(sel.candidates) if page not in chosen]
            tie = int(bool(left) and keys[chosen[-1]] == max(left))
            clamped = int(any(not -32768 <= key <= 32767 for key in wide))
            if key_lines.get((tile.desc_index, tile.tile)) != [str(tie), str(clamped)]:
                problems.append(f"desc {tile.desc_index} tile {tile.tile}: KEYS {key_lines.get((tile.desc_index, tile.tile))}, "
                                f"tie {tie} saturated {clamped}")
            if chosen != sel.selected or keys != sel.keys:
                problems.append(f"desc {tile.desc_index} tile {tile.tile}: selection {sel.selected} for {chosen}")
            if pages != chosen + list(range(sel.candidates, sel.last + 1)):
                problems.append(f"desc {tile.desc_index} tile {tile.tile}: page order {pages}")
            plant = builder.descs[tile.desc_index].get("plant", [])
            found["planted"] += len(set(plant) & set(chosen))
            if len(plant) <= len(chosen) and not set(plant) <= set(chosen):
                problems.append(f"desc {tile.desc_index} tile {tile.tile}: planted pages {plant} not all in {chosen}")
            boundary = keys[chosen[-1]]
            found["tied"] += sum(1 for key in keys if key == boundary) > 1
            found["saturated"] += sum(1 for key in keys if key in (-32768, 32767))
        pool = builder.seqs[fields["seq_id"]]
        for logical in pages:
            page = builder.mem.read_u32(fields["bt_ptr"] + 4 * logical)
            want[(pool.pool.kv_base + ref.page_bytes(fields, d) * page, ref.page_bytes(fields, d))] += 1
            want[(pool.pool.scale_base + ref.side_bytes(fields) * page, ref.side_bytes(fields))] += 1
    for k, fp in enumerate(result.footprints):
        if dict(fp.kv) != dict(expected.get(k, {})):
            problems.append(f"desc {k}: KV lines differ from the reads its tiles need")
    engine = Counter(result.page_reads) + Counter(result.scale_reads)
    if engine != sum((Counter(fp.kv) for fp in result.footprints), Counter()):
        problems.append("the model's page and scale reads differ from the footprints")
    if reads.count("SELECT") != sum(1 for t in result.tiles if t.selection and t.selection.candidates):
        problems.append("reads.txt lacks SELECT lines")
    good = not problems and found["planted"] and found["tied"] and found["saturated"] and found["dense"]
    text = (f"Sparse case: {len(result.tiles)} tiles, {found['dense']} without candidates, {found['planted']} planted "
            f"pages selected, {found['tied']} tiles with a tie at the boundary, {found['saturated']} saturated keys, "
            f"{len(problems)} problems")
    return good, text + "".join(f"\n  {item}" for item in problems[:8])


def run_case(case, outdir):
    outdir = pathlib.Path(outdir)
    gen_case.generate(case, outdir)

    # The model's own writes stand in for the testbench's written.hex
    shutil.copyfile(outdir / "expect.hex", outdir / "written.hex")
    tally = accuracy.Tally()
    accuracy.check_case(outdir, tally)
    return accuracy.report(tally)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", nargs="?")
    parser.add_argument("outdir", nargs="?")
    parser.add_argument("--skip-numerics", action="store_true", help="run only the case")
    args = parser.parse_args()
    if (args.case is None) != (args.outdir is None):
        parser.error("a case needs an output folder")

    passed = True
    if not args.skip_numerics:
        rng = np.random.default_rng(7)
        for check in (check_values, check_quantizer, lambda: check_signs_and_rows(rng), check_scales,
                      check_decode, lambda: check_scores(rng), lambda: check_int4_encode(rng), check_int4_examples,
                      check_int4_zero_rows, check_int4_boundary, lambda: check_int4_round_trip(rng),
                      check_int4_test_rows, check_int4_decode, lambda: check_sparse_fields(rng),
                      lambda: check_summary_keys(rng), lambda: check_selection_order(rng), check_sparse_span,
                      lambda: check_summary_appends(rng), check_sparse_case):
            good, text = check()
            print(("ok    " if good else "FAIL  ") + text)
            passed &= good
    if args.case:
        passed &= run_case(args.case, args.outdir)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
