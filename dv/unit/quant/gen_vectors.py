#!/usr/bin/env python3
"""Writes the row vectors of tb_bmb_quant, with expected values from the reference model
and, for FP8 and INT4 rows, from the rules of Numerics written out here."""
import argparse
import math
import pathlib
import random
import sys
from fractions import Fraction

try:
    import ml_dtypes
    import numpy as np
except ImportError:
    sys.exit("gen_vectors: numpy and ml_dtypes are needed for the FP8 cross-check")

MODEL_DIR = pathlib.Path(__file__).resolve().parents[2] / "model"

# Record layout, least significant field first (must match tb_bmb_quant.sv)
MAX_D = 128
X_LSB = 0
Q_LSB = X_LSB + 16 * MAX_D
SCALE_LSB = Q_LSB + 8 * MAX_D
QM_LSB = SCALE_LSB + 16
QE_LSB = QM_LSB + 16
R_LSB = QE_LSB + 16
HEAD_LSB = R_LSB + 4 * MAX_D
KIND_LSB = HEAD_LSB + 4
SUB_LSB = KIND_LSB + 4
RECORD_BITS = SUB_LSB + 16
HEAD_VALID = 0x8
HEAD_D128 = 0x4
HEAD_QFOLD = 0x2
HEAD_FP8 = 0x1
KIND_INT4 = 0x1

# Append chunks the testbench runs first: (tokens, D); the testbench picks the positions
DIRECTED_CHUNKS = [(1, 64), (4, 64), (1, 128), (4, 128), (8, 64)]

# The first two Q tiles are timed by the testbench: 16 rows of D64, then 16 of D128
TIMED_TILES = [64, 128]

RANDOM_ROWS = 60
MAX_EXPONENT = 254
RESIDUAL_ROWS = 24


def bf16(sign, exponent, fraction):
    return (sign << 15) | (exponent << 7) | fraction


def row_below(rng, d, exponent, fraction, spread):
    """Random row whose largest magnitude is at most (exponent, fraction)."""
    row = []
    for _ in range(d):
        if rng.random() < 0.08:
            row.append(bf16(rng.getrandbits(1), 0, rng.getrandbits(7) if rng.random() < 0.5 else 0))
            continue
        e = exponent - min(rng.randint(0, spread), exponent)
        f = rng.randint(0, fraction) if e == exponent else rng.getrandbits(7)
        row.append(bf16(rng.getrandbits(1), e, f))
    return row


def with_peak(rng, row, exponent, fraction, sign=None):
    row = list(row)
    spot = rng.randrange(len(row))
    row[spot] = bf16(rng.getrandbits(1) if sign is None else sign, exponent, fraction)
    return row


def rows_for(rng, d, q_fold):
    rows = []

    # Every absmax mantissa, with gaps reaching past 8 so both sides of the cutoff show
    for fraction in range(128):
        exponent = rng.randint(1, MAX_EXPONENT)
        rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, rng.choice([3, 9, 12, 40])),
                              exponent, fraction))

    # Random rows over the whole exponent range
    for _ in range(RANDOM_ROWS):
        exponent = rng.randint(1, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, rng.choice([2, 8, 10, 30, 120])),
                              exponent, fraction))

    # All-zero rows: zeros of both signs and subnormals, which flush
    rows.append([0] * d)
    rows.append([0x8000] * d)
    rows.append([bf16(rng.getrandbits(1), 0, rng.getrandbits(7)) for _ in range(d)])
    rows.append([bf16(1, 0, 0x7F)] * d)

    # One huge element among tiny ones
    for exponent in (254, 200, 130):
        tiny = [bf16(rng.getrandbits(1), rng.randint(1, 60), rng.getrandbits(7)) for _ in range(d)]
        rows.append(with_peak(rng, tiny, exponent, rng.getrandbits(7)))

    # Negative maxima
    for _ in range(6):
        exponent = rng.randint(1, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, 6), exponent, fraction, sign=1))

    # Ties: the peak magnitude several times with both signs
    for _ in range(4):
        exponent = rng.randint(1, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        row = row_below(rng, d, exponent, fraction, 5)
        for spot in rng.sample(range(d), 5):
            row[spot] = bf16(rng.getrandbits(1), exponent, fraction)
        rows.append(row)

    # Subnormals mixed into normal rows
    for _ in range(6):
        exponent = rng.randint(1, 20)
        fraction = rng.getrandbits(7)
        row = row_below(rng, d, exponent, fraction, 20)
        for spot in rng.sample(range(d), d // 3):
            row[spot] = bf16(rng.getrandbits(1), 0, rng.getrandbits(7))
        rows.append(with_peak(rng, row, exponent, fraction))

    # Small absmax, where the K/V scale flushes to zero, and the top exponent
    for exponent in (1, 2, 6, 7, 8, 9, 254):
        for fraction in (0, 126, 127):
            rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, 10), exponent, fraction))

    # Elements exactly 8 and 9 binades below the peak, largest mantissas
    for _ in range(4):
        exponent = rng.randint(12, MAX_EXPONENT)
        row = [bf16(rng.getrandbits(1), exponent - rng.choice([7, 8, 9]), rng.randint(96, 127))
               for _ in range(d)]
        rows.append(with_peak(rng, row, exponent, rng.randint(0, 10)))

    rng.shuffle(rows)
    return rows


# FP8 rows, written from Numerics, Row quantizer. Subnormal BF16 inputs read as zero.
def fields(bits):
    sign, ef, frac = bits >> 15, (bits >> 7) & 0xFF, bits & 0x7F
    return (sign, 0, 0) if ef == 0 else (sign, ef, frac)


def bf16_value(bits):
    sign, ef, frac = fields(bits)
    value = Fraction(128 + frac) * Fraction(2) ** (ef - 134) if ef else Fraction(0)
    return -value if sign else value


def rne(value):
    low = math.floor(value)
    rest = value - low
    return low + 1 if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and low % 2) else low


def rf_entry(f):
    return math.floor(Fraction(2**22 * 448, 128 + f) + Fraction(1, 2))


def e4m3_rule(bits, peak):
    """E4M3 byte of one element by the rule, and what it met: (byte, tie, subnormal, carry)."""
    sign, ex, frac = fields(bits)
    _, ea, fa = fields(peak)
    if ex == 0:
        return 0, False, False, False
    k = ea - ex
    y = (128 + frac) * rf_entry(fa)
    xs = max(y.bit_length() - 1 - 22 - k, -6) - 3
    exact = Fraction(y, 2 ** (22 + k + xs))
    n = rne(exact)
    tie = exact.denominator == 2
    carry = n == 16
    if carry:
        n, xs = 8, xs + 1
    e, m = (xs + 10, n - 8) if n >= 8 else (0, n)
    if e == 15 and m == 7:
        m = 6
    if n == 0:
        return 0, tie, True, False
    return (sign << 7) | (e << 3) | m, tie, e == 0, carry


def row_scale(peak, divisor):
    """Row absmax / divisor rounded to nearest even in BF16, straight from the value."""
    value = bf16_value(peak & 0x7FFF) / divisor
    if value == 0:
        return 0
    exponent = math.floor(math.log2(value))
    while Fraction(2) ** exponent > value:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= value:
        exponent += 1
    mant = rne(value / Fraction(2) ** exponent * 128)
    if mant == 256:
        mant, exponent = 128, exponent + 1
    ef = exponent + 127
    return 0 if ef <= 0 else (ef << 7) | (mant - 128)


def row_scale_table(peak, divisor, bias):
    """The same scale through a table of Numerics, (128 + f) / divisor brought into [1, 2)
    and an exponent field of EA - bias + step, as a check of the one above."""
    _, ea, fa = fields(peak)
    value = Fraction(128 + fa, divisor)
    step = 1 if value >= 2 else 0
    mant = rne(value / 2**step * 128)
    if mant == 256:
        mant, step = 128, step + 1
    ef = ea - bias + step
    return 0 if ef <= 0 else (ef << 7) | (mant - 128)


def exact_tie(value):
    value = abs(value)
    if value == 0:
        return False
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exponent > value:
        exponent -= 1
    steps = value / Fraction(2) ** (max(exponent, -6) - 3)
    return steps.denominator == 2


def quantize_fp8(row, d):
    """(bytes, scale, events) of a K or V row, events counting what the rule met."""
    keys = [fields(bits)[1] << 7 | fields(bits)[2] for bits in row[:d]]
    top = max(keys)
    events = {"tie": 0, "subnormal": 0, "carry": 0, "negative_zero": 0, "mismatch": 0}
    if top == 0:
        return [0] * d, 0, events
    scale = row_scale(top, 448)
    if scale != row_scale_table(top, 112, 9):
        raise SystemExit(f"gen_vectors: FP8 scale table disagrees for absmax {top:04x}")
    peak_value = bf16_value(top)
    exact = [bf16_value(bits) * 448 / peak_value for bits in row[:d]]
    cast = np.array([float(v) for v in exact]).astype(ml_dtypes.float8_e4m3fn).view(np.uint8)
    out = []
    for i, bits in enumerate(row[:d]):
        byte, tie, subnormal, carry = e4m3_rule(bits, top)
        events["tie"] += tie
        events["subnormal"] += subnormal and byte != 0
        events["carry"] += carry
        events["negative_zero"] += byte == 0 and exact[i] < 0
        other = int(cast[i]) & (0x7F if int(cast[i]) & 0x7F == 0 else 0xFF)
        if other != byte:
            # RF is rounded, so an exact tie of x 448 / a can go the other way under the rule
            if not exact_tie(exact[i]) or abs((byte & 0x7F) - (other & 0x7F)) != 1:
                raise SystemExit(f"gen_vectors: element {bits:04x} of absmax {top:04x} gives"
                                 f" {byte:02x} by the rule and {other:02x} from ml_dtypes")
            events["mismatch"] += 1
        out.append(byte)
    return out, scale, events


def tie_element(rng, peak, sign):
    """Random element below the peak whose scaled value sits exactly on an E4M3 tie."""
    _, ea, fa = fields(peak)
    for _ in range(20000):
        ex = ea - min(rng.randint(0, 18), ea - 1)
        bits = bf16(sign, ex, rng.getrandbits(7))
        if (bits & 0x7FFF) <= peak and e4m3_rule(bits, peak)[1]:
            return bits
    return None


def fp8_rows(rng, d):
    rows = rows_for(rng, d, False)

    # Wide exponent spreads, so elements land in every binade and below
    for _ in range(20):
        exponent = rng.randint(20, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, rng.choice([16, 22, 40])),
                              exponent, fraction))

    # Ties: absmax fractions whose RF ends in zeros (1.0 and 1.75), filled with tie elements
    for fraction in (0, 96, 0, 96, 64, 32):
        exponent = rng.randint(25, MAX_EXPONENT)
        peak = bf16(0, exponent, fraction)
        row = row_below(rng, d, exponent, fraction, 12)
        for spot in rng.sample(range(d), d // 2):
            element = tie_element(rng, peak, rng.getrandbits(1))
            if element is not None:
                row[spot] = element
        rows.append(with_peak(rng, row, exponent, fraction))

    # Subnormal results and negative elements that round to zero: 13 to 22 binades down
    for _ in range(8):
        exponent = rng.randint(30, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        row = [bf16(rng.choice([1, 1, 0]), exponent - rng.randint(13, 22), rng.getrandbits(7))
               for _ in range(d)]
        rows.append(with_peak(rng, row, exponent, fraction))

    rows.append([0x8000] * d)
    rng.shuffle(rows)
    return rows


# INT4 rows, written from Numerics, INT4 encode. The sub-scales and the scale are taken
# straight from the values and checked against the table forms of Numerics.
INT4_GROUP = 32
INT4_RANDOM_ROWS = 40


def int4_tables():
    r4 = [math.floor(Fraction(2**21 * 105, 128 + f) + Fraction(1, 2)) for f in range(128)]
    g_recip = [0] + [math.floor(Fraction(2**20, g) + Fraction(1, 2)) for g in range(1, 16)]
    return r4, g_recip


INT4_R4, INT4_G = int4_tables()


def rne_shift(value, shift):
    return rne(Fraction(value, 2**shift))


def int4_count(peak, group_peak):
    """g by the count of Numerics, for the check of the exact ceiling."""
    _, ea, fa = fields(peak)
    _, ej, fj = fields(group_peak)
    mj = 128 + fj if ej else 0
    return sum(1 for k in range(15) if k * (128 + fa) * 2 ** (ea - ej) < 15 * mj)


def quantize_int4(row, d, events):
    """(nibble values, scale, sub-scales) of a K or V row."""
    keys = [fields(bits)[1] << 7 | fields(bits)[2] for bits in row[:d]]
    top = max(keys)
    groups = d // INT4_GROUP
    if top == 0:
        events["zero_row"] += 1
        return [0] * d, 0, [0] * groups
    scale = row_scale(top, 105)
    if scale != row_scale_table(top, 105, 7):
        raise SystemExit(f"gen_vectors: INT4 scale table disagrees for absmax {top:04x}")
    peak_value = bf16_value(top)
    _, ea, fa = fields(top)
    out = []
    subscales = []
    for j in range(groups):
        members = row[INT4_GROUP * j:INT4_GROUP * (j + 1)]
        group_peak = max(keys[INT4_GROUP * j:INT4_GROUP * (j + 1)])
        g = math.ceil(15 * bf16_value(group_peak) / peak_value)
        if g != int4_count(top, group_peak):
            raise SystemExit(f"gen_vectors: INT4 count disagrees for {group_peak:04x} under {top:04x}")
        events["subscale"].add((d, g))
        events["exact_group"] += g > 0 and 15 * bf16_value(group_peak) == g * peak_value
        subscales.append(g)
        recip = (INT4_R4[fa] * INT4_G[g] + 2**19) >> 20
        for bits in members:
            sign, ex, frac = fields(bits)
            if g == 0 or ex == 0:
                out.append(0)
                continue
            y = (128 + frac) * recip
            mag = min(7, rne_shift(y, 21 + ea - ex))
            exact = abs(bf16_value(bits)) * 105 / (peak_value * g)
            if exact > 7:
                raise SystemExit(f"gen_vectors: INT4 element {bits:04x} above 7 under {top:04x}")
            if mag != rne(exact):
                # The table product decides ties and values within its own error of one
                if abs(exact - math.floor(exact) - Fraction(1, 2)) > Fraction(1, 2**14):
                    raise SystemExit(f"gen_vectors: INT4 element {bits:04x} of absmax {top:04x}"
                                     f" gives {mag}, nearest {rne(exact)}")
                events["table_decided"] += 1
            if (exact - Fraction(1, 2)).denominator == 1:
                events["tie"] += 1
            events["seven"] += mag == 7
            out.append(-mag if sign else mag)
    return out, scale, subscales


def int4_rows(rng, d):
    rows = []
    groups = d // INT4_GROUP

    # Every absmax mantissa, over random rows
    for fraction in range(128):
        exponent = rng.randint(1, MAX_EXPONENT)
        rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, rng.choice([2, 4, 9, 12])),
                              exponent, fraction))
    for _ in range(INT4_RANDOM_ROWS):
        exponent = rng.randint(1, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, rng.choice([1, 3, 6, 30])),
                              exponent, fraction))

    # Groups far below the absmax, so every sub-scale from 1 to 15 comes up
    for _ in range(24):
        exponent = rng.randint(10, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        row = []
        for _ in range(groups):
            drop = rng.randint(0, 5)
            row += row_below(rng, INT4_GROUP, exponent - drop, rng.getrandbits(7), 3)
        rows.append(with_peak(rng, row, exponent, fraction))

    # All-zero rows: zeros of both signs and subnormals, which flush
    rows.append([0] * d)
    rows.append([0x8000] * d)
    rows.append([bf16(rng.getrandbits(1), 0, rng.getrandbits(7)) for _ in range(d)])

    # All-zero groups beside normal ones
    for _ in range(8):
        exponent = rng.randint(1, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        row = with_peak(rng, row_below(rng, d, exponent, fraction, 6), exponent, fraction)
        zero_groups = rng.sample(range(groups), rng.randint(1, groups - 1))
        for j in zero_groups:
            for i in range(INT4_GROUP * j, INT4_GROUP * (j + 1)):
                row[i] = rng.choice([0, 0x8000, bf16(rng.getrandbits(1), 0, rng.getrandbits(7))])
        if max(bits & 0x7F80 for bits in row) == 0:
            continue
        rows.append(row)

    # Groups whose absmax is exactly k A / 15, or one BF16 step either side of it, under
    # A = 15 x 2^e, where every k A / 15 is a BF16 value
    for k_first in range(1, 16, groups):
        for side in (0, 1, -1):
            e = rng.randint(10, MAX_EXPONENT - 4)
            row = []
            for j in range(groups):
                k = min(15, k_first + j)
                value = Fraction(k) * Fraction(2) ** (e - 127)
                bits = bf16_of(value) + (side if k < 15 or side < 0 else 0)
                members = row_below(rng, INT4_GROUP, (bits >> 7) & 0xFF, bits & 0x7F, 3)
                members[rng.randrange(INT4_GROUP)] = bits | (rng.getrandbits(1) << 15)
                row += members
            a_bits = bf16_of(Fraction(15) * Fraction(2) ** (e - 127))
            row[rng.randrange(d)] = a_bits | (rng.getrandbits(1) << 15)
            rows.append(row)

    # Ties. Under A = 15 x 2^e a group of absmax g x 2^e has sub-scale g, and the element
    # (2n + 1) g / 14 x 2^e sits exactly on n + 1/2. With g = 7 or 14 the table product is
    # exact and the tie goes to even, and with other g the tie at 3.5 is decided by it.
    for _ in range(6):
        e = rng.randint(10, MAX_EXPONENT - 4)
        unit = Fraction(2) ** (e - 127)
        row = []
        for j in range(groups):
            g_peak = rng.choice([7, 14, 7, 1, 2, 5])
            members = []
            for _ in range(INT4_GROUP):
                if g_peak % 7 == 0:
                    half = Fraction(2 * rng.randint(0, 6) + 1, 14) * g_peak
                else:
                    half = Fraction(g_peak, 2)
                members.append(bf16_of(half * unit) | (rng.getrandbits(1) << 15))
            members[rng.randrange(INT4_GROUP)] = bf16_of(g_peak * unit)
            row += members
        row[rng.randrange(d)] = bf16_of(15 * unit) | (rng.getrandbits(1) << 15)
        rows.append(row)

    # The absmax several times with both signs, and negative maxima
    for _ in range(4):
        exponent = rng.randint(1, MAX_EXPONENT)
        fraction = rng.getrandbits(7)
        row = row_below(rng, d, exponent, fraction, 5)
        for spot in rng.sample(range(d), 5):
            row[spot] = bf16(rng.getrandbits(1), exponent, fraction)
        rows.append(row)
        rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, 3), exponent, fraction, sign=1))

    # Small absmax, where the scale flushes to zero, and the top exponent
    for exponent in (1, 6, 7, 8, 254):
        for fraction in (0, 81, 82, 127):
            rows.append(with_peak(rng, row_below(rng, d, exponent, fraction, 10), exponent, fraction))

    # Elements 7 to 10 binades below the absmax, where the last nonzero values sit
    for _ in range(4):
        exponent = rng.randint(12, MAX_EXPONENT)
        row = [bf16(rng.getrandbits(1), exponent - rng.choice([7, 8, 9, 10]), rng.randint(64, 127))
               for _ in range(d)]
        rows.append(with_peak(rng, row, exponent, rng.randint(0, 10)))

    rng.shuffle(rows)
    return rows


def bf16_of(value):
    """BF16 bits of a positive value that BF16 holds exactly."""
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exponent > value:
        exponent -= 1
    mant = value / Fraction(2) ** exponent * 128
    if mant.denominator != 1 or not 128 <= mant < 256:
        raise SystemExit(f"gen_vectors: {value} is not a BF16 value")
    return ((exponent + 127) << 7) | (int(mant) - 128)


def residual_of(model, peak, bits):
    """dr of one element before the sign and the clamp, for choosing stimulus."""
    ea, fa = (peak >> 7) & 0xFF, peak & 0x7F
    ef, frac = (bits >> 7) & 0xFF, bits & 0x7F
    if ef == 0:
        return 0
    value = (128 + frac) * model.QUANT_RECIP[fa]
    mag = min(model.rshr(value, 24 + ea - ef), 127)
    return model.rshr(value, 20 + ea - ef) - 16 * mag


def element_with(rng, model, peak, sign, dr):
    """Random element below the peak, of the given sign, whose dr before the clamp is dr."""
    ea = (peak >> 7) & 0xFF
    while True:
        ef = ea - min(rng.randint(0, 6), ea - 1)
        frac = rng.getrandbits(7)
        bits = bf16(sign, ef, frac)
        if (bits & 0x7FFF) <= (peak & 0x7FFF) and residual_of(model, peak, bits) == dr:
            return bits


def residual_rows(rng, model, d):
    rows = []

    # Absmax a power of two, so RQ is exact and dr = 8 ties are common
    for exponent in (1, 60, 127, 200, 254):
        rows.append(with_peak(rng, row_below(rng, d, exponent, 0, rng.choice([3, 8, 12])), exponent, 0))
    rows.append(with_peak(rng, [bf16(rng.getrandbits(1), 127 - rng.randint(0, 4), 0) for _ in range(d)], 127, 0))

    # Residuals at the clamp: dr = 8 on positive elements and -dr = 8 on negative ones,
    # beside the unclamped ends, dr = -8 positive and dr = 8 negative
    for _ in range(RESIDUAL_ROWS):
        exponent = rng.randint(8, MAX_EXPONENT)
        fraction = rng.choice([0, rng.getrandbits(7)])
        peak = bf16(0, exponent, fraction)
        kinds = [(0, 8), (1, -8), (0, -8), (1, 8), (0, 0), (1, -1)]
        row = [element_with(rng, model, peak, *rng.choice(kinds)) for _ in range(d)]
        rows.append(with_peak(rng, row, exponent, fraction))

    # All-zero rows and zero elements in a clamped row
    rows.append([0] * d)
    rows.append([0x8000 if i % 2 else 0 for i in range(d)])
    row = rows[-3][:]
    for spot in rng.sample(range(d), d // 4):
        row[spot] = rng.choice([0, 0x8000, bf16(0, 0, 5)])
    rows.append(row)
    return rows


def record(model, row, d, q_fold, fp8=False, events=None, int4=False):
    subscales = []
    if int4:
        q_list, scale, subscales = quantize_int4(row, d, events)
        r_list = []
    elif fp8:
        q_list, scale, row_events = quantize_fp8(row, d)
        r_list = []
        if events is not None:
            for name, count in row_events.items():
                events[name] = events.get(name, 0) + count
    elif q_fold:
        q_list, r_list, scale = model.quantize_query_row(row, d)
    else:
        q_list, scale = model.quantize_row(row, d, False)
        r_list = []
    value = 0
    for i, bits in enumerate(row):
        value |= bits << (X_LSB + 16 * i)
    for i, q in enumerate(q_list):
        value |= (q & 0xFF) << (Q_LSB + 8 * i)
    for i, r in enumerate(r_list):
        value |= (r & 0xF) << (R_LSB + 4 * i)
    if q_fold:
        qm, qe = scale
        value |= qm << QM_LSB
        value |= (qe & 0xFFFF) << QE_LSB
    else:
        value |= scale << SCALE_LSB
    head = HEAD_VALID | (HEAD_D128 if d == 128 else 0) | (HEAD_QFOLD if q_fold else 0)
    head |= HEAD_FP8 if fp8 else 0
    value |= head << HEAD_LSB
    if int4:
        value |= KIND_INT4 << KIND_LSB
        for j, g in enumerate(subscales):
            value |= g << (SUB_LSB + 4 * j)
    return f"{value:0{RECORD_BITS // 4}x}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="vector file to write")
    parser.add_argument("--seed", type=int, default=20)
    parser.add_argument("--model-dir", default=str(MODEL_DIR))
    args = parser.parse_args()

    sys.path.insert(0, args.model_dir)
    import bmb_numerics as model

    rng = random.Random(args.seed)
    lines = []

    # Q rows, D64 and D128 in runs so the testbench can form tiles
    q_rows = {d: rows_for(rng, d, True) for d in (64, 128)}
    for d in TIMED_TILES:
        for _ in range(16):
            lines.append(record(model, q_rows[d].pop(), d, True))
    while q_rows[64] or q_rows[128]:
        d = rng.choice([size for size in (64, 128) if q_rows[size]])
        for _ in range(rng.randint(1, 20)):
            if q_rows[d]:
                lines.append(record(model, q_rows[d].pop(), d, True))

    # Residual rows come from their own generator so the rows above stay as they were
    residual_rng = random.Random(args.seed + 1)
    for d in (64, 128):
        for row in residual_rows(residual_rng, model, d):
            lines.append(record(model, row, d, True))

    # K/V rows as (K, V) pairs of one token, directed chunks first
    kv_rows = {d: rows_for(rng, d, False) for d in (64, 128)}
    for d in kv_rows:
        if len(kv_rows[d]) % 2:
            kv_rows[d].append(kv_rows[d][0])
    for tokens, d in DIRECTED_CHUNKS:
        for _ in range(2 * tokens):
            lines.append(record(model, kv_rows[d].pop(), d, False))
    while kv_rows[64] or kv_rows[128]:
        d = rng.choice([size for size in (64, 128) if kv_rows[size]])
        for _ in range(2 * rng.randint(1, 12)):
            if kv_rows[d]:
                lines.append(record(model, kv_rows[d].pop(), d, False))

    # FP8 K/V rows after the INT8 ones, in chunks of their own
    fp8_rng = random.Random(args.seed + 2)
    events = {}
    fp8_list = {d: fp8_rows(fp8_rng, d) for d in (64, 128)}
    for d in fp8_list:
        if len(fp8_list[d]) % 2:
            fp8_list[d].append(fp8_list[d][0])
    while fp8_list[64] or fp8_list[128]:
        d = fp8_rng.choice([size for size in (64, 128) if fp8_list[size]])
        for _ in range(2 * fp8_rng.randint(1, 8)):
            if fp8_list[d]:
                lines.append(record(model, fp8_list[d].pop(), d, False, True, events))

    # INT4 K/V rows last, in chunks of their own
    int4_rng = random.Random(args.seed + 3)
    int4_events = {"zero_row": 0, "subscale": set(), "exact_group": 0, "table_decided": 0,
                   "tie": 0, "seven": 0}
    int4_list = {d: int4_rows(int4_rng, d) for d in (64, 128)}
    for d in int4_list:
        if len(int4_list[d]) % 2:
            int4_list[d].append(int4_list[d][0])
    while int4_list[64] or int4_list[128]:
        d = int4_rng.choice([size for size in (64, 128) if int4_list[size]])
        for _ in range(2 * int4_rng.randint(1, 8)):
            if int4_list[d]:
                lines.append(record(model, int4_list[d].pop(), d, False, events=int4_events,
                                    int4=True))

    # Every absmax mantissa must reach each of the four row kinds, and FP8 and INT4 rows
    # of each D
    seen = set()
    fp8_seen = set()
    int4_seen = set()
    for line in lines:
        value = int(line, 16)
        head = value >> HEAD_LSB
        xs = [(value >> (X_LSB + 16 * i)) & 0x7FFF for i in range(MAX_D)]
        peak = max(x if x >> 7 else 0 for x in xs)
        if peak and (value >> KIND_LSB) & KIND_INT4:
            int4_seen.add((bool(head & HEAD_D128), peak & 0x7F))
        elif peak and head & HEAD_FP8:
            fp8_seen.add((bool(head & HEAD_D128), peak & 0x7F))
        elif peak:
            seen.add((bool(head & HEAD_D128), bool(head & HEAD_QFOLD), peak & 0x7F))
    if len(seen) != 4 * 128 or len(fp8_seen) != 2 * 128 or len(int4_seen) != 2 * 128:
        print(f"gen_vectors: only {len(seen)} of 512, {len(fp8_seen)} of 256 FP8 and"
              f" {len(int4_seen)} of 256 INT4 absmax mantissa cases present")
        return 1

    # INT4 rows must meet every sub-scale at each D, groups at exactly k A / 15, ties
    # and zero rows
    if len(int4_events["subscale"]) != 2 * 16:
        print(f"gen_vectors: only {len(int4_events['subscale'])} of 32 INT4 sub-scale cases present")
        return 1
    for name in ("zero_row", "exact_group", "table_decided", "tie", "seven"):
        if int4_events[name] < 6:
            print(f"gen_vectors: only {int4_events[name]} INT4 cases of kind {name}")
            return 1

    # The FP8 rows must meet ties, subnormal results, carries and negatives that round to zero
    for name in ("tie", "subnormal", "carry", "negative_zero"):
        if events.get(name, 0) < 20:
            print(f"gen_vectors: only {events.get(name, 0)} FP8 elements of kind {name}")
            return 1

    # Every residual value, and both clamps, must reach the Q rows of each D
    residuals = set()
    clamps = set()
    for line in lines:
        value = int(line, 16)
        head = value >> HEAD_LSB
        if not head & HEAD_QFOLD:
            continue
        d128 = bool(head & HEAD_D128)
        xs = [(value >> (X_LSB + 16 * i)) & 0xFFFF for i in range(128 if d128 else 64)]
        peak = max(x & 0x7FFF if x & 0x7F80 else 0 for x in xs)
        for i, x in enumerate(xs):
            r = (value >> (R_LSB + 4 * i)) & 0xF
            residuals.add((d128, r - 16 if r & 8 else r))
            if peak and residual_of(model, peak, x) == (-8 if x >> 15 else 8):
                clamps.add((d128, x >> 15))
    if len(residuals) != 2 * 16 or len(clamps) != 4:
        print(f"gen_vectors: {len(residuals)} of 32 residual values and {len(clamps)} of 4 clamp cases present")
        return 1

    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    print(f"gen_vectors: {len(lines)} rows written, FP8 elements with ties {events['tie']},"
          f" subnormal results {events['subnormal']}, carries {events['carry']}, negatives"
          f" rounded to zero {events['negative_zero']}, differing from ml_dtypes {events['mismatch']}")
    print(f"gen_vectors: INT4 zero rows {int4_events['zero_row']}, groups at k A / 15"
          f" {int4_events['exact_group']}, exact ties {int4_events['tie']}, elements the table"
          f" product decided {int4_events['table_decided']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
