"""Bit-exact arithmetic of the Bamburgh-ATTN datapath (quantizer, FP8 and INT4 decode, score, softmax, accumulate, norm)."""
import math
import struct
from dataclasses import dataclass
from fractions import Fraction

QCONST_MANT_D64 = 0xBA1E
QCONST_MANT_D128 = 0x839B
QCONST_EXP = -25

RESIDUAL_BITS = 4
DOT_BITS = 28
SCORE_MAX = 2**23 - 1
ROWSUM_BITS = 48
ACC_MAX = 2**31 - 1
BOUND = 2**30
LSE_EMPTY = 0xFF800000

FP8_MAX = 448
FP8_RECIP_BITS = 22
FP8_MIN_EXP = -6
FP8_MAN_BITS = 3
FP8_NAN = 0x7F
K_EXP_BIAS = 15
V_EXP_BIAS = 13
K_DECODE_SHIFT = 5
V_DECODE_SHIFT = 3

KEY_SHIFT = 4
KEY_MIN = -(1 << 15)
KEY_MAX = (1 << 15) - 1

INT4_GROUP = 32
INT4_MAX = 7
INT4_LEVELS = 105
SUBSCALE_MAX = 15
INT4_RECIP_BITS = 21
SUBSCALE_RECIP_BITS = 20


# Integer helpers

def rshr(value, shift):
    """Round-half-up right shift of a signed int by shift >= 0."""
    if shift <= 0:
        return value
    if shift >= 64:
        return 0
    return (value + (1 << (shift - 1))) >> shift


def _round_half_up(value):
    return math.floor(value + Fraction(1, 2))


def _round_half_even(value):
    low = math.floor(value)
    rest = value - low
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and low % 2 == 1):
        return low + 1
    return low


def rne(value, shift):
    """Nearest integer to value / 2^shift for value >= 0, shift >= 1, ties to even."""
    low = value >> shift
    rest = value - (low << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and low & 1):
        low += 1
    return low


# Tables

def build_quant_recip():
    """RQ[f] = round(2^24 * 127 / (128 + f)), f = 0..127."""
    return [_round_half_up(Fraction(127 * 2**24, 128 + f)) for f in range(128)]


def build_fp8_recip():
    """RF[f] = round(2^22 * 448 / (128 + f)), f = 0..127."""
    return [_round_half_up(Fraction(FP8_MAX << FP8_RECIP_BITS, 128 + f)) for f in range(128)]


def build_int4_recip():
    """R4[f] = round(2^21 * 105 / (128 + f)), f = 0..127."""
    return [_round_half_up(Fraction(INT4_LEVELS << INT4_RECIP_BITS, 128 + f)) for f in range(128)]


def build_subscale_recip():
    """G[g] = round(2^20 / g), g = 1..15 (entry 0 unused)."""
    return [0] + [_round_half_up(Fraction(1 << SUBSCALE_RECIP_BITS, g)) for g in range(1, SUBSCALE_MAX + 1)]


def build_scale_table(divisor=127):
    """(SCM[f], SCE[f]) for the BF16 rounding of (128 + f) / divisor, brought into [1, 2)."""
    table = []
    for f in range(128):
        value = Fraction(128 + f, divisor)
        expo = 1 if value >= 2 else 0
        mant = _round_half_even(value / 2**expo * 128)
        if mant == 256:
            mant, expo = 128, expo + 1
        table.append((mant - 128, expo))
    return table


def build_exp2_table():
    """T[k] = round(2^15 * 2^(-k/32)), k = 0..32."""
    return [math.floor(2**15 * 2 ** (-k / 32) + 0.5) for k in range(33)]


def build_recip_seed():
    """R0[i] = round(2^16 / (1 + (i + 0.5) / 32)), i = 0..31."""
    return [_round_half_up(Fraction(2**16) / (1 + Fraction(2 * i + 1, 64))) for i in range(32)]


def build_log2_table():
    """LG[i] = round(2^16 * log2(1 + i / 32)), i = 0..32."""
    return [math.floor(2**16 * math.log2(1 + i / 32) + 0.5) for i in range(33)]


QUANT_RECIP = build_quant_recip()
SCALE_TABLE = build_scale_table()
FP8_RECIP = build_fp8_recip()
FP8_SCALE_TABLE = build_scale_table(112)
INT4_RECIP = build_int4_recip()
SUBSCALE_RECIP = build_subscale_recip()
INT4_SCALE_TABLE = build_scale_table(INT4_LEVELS)
EXP2_TABLE = build_exp2_table()
RECIP_SEED = build_recip_seed()
LOG2_TABLE = build_log2_table()


# Float formats

def bf16_fields(bits):
    """BF16 bits -> (sign, ef, frac) with subnormals flushed (ef 0, frac 0)."""
    sign = (bits >> 15) & 1
    ef = (bits >> 7) & 0xFF
    frac = bits & 0x7F
    if ef == 0:
        frac = 0
    return sign, ef, frac


def bf16_to_float(bits):
    """BF16 bits -> Python float, subnormals read as zero."""
    sign, ef, frac = bf16_fields(bits)
    if ef == 0:
        return 0.0
    if ef == 255:
        return float("nan") if frac else (-math.inf if sign else math.inf)
    value = math.ldexp(128 + frac, ef - 134)
    return -value if sign else value


def _round_magnitude(mag, exp2, frac_bits):
    """Round mag * 2^exp2 (mag > 0) to frac_bits below the leading one, nearest even.

    Returns (mantissa with the leading one, unbiased exponent of the leading one)."""
    lead = mag.bit_length() - 1
    drop = lead - frac_bits
    if drop > 0:
        mant = mag >> drop
        rest = mag & ((1 << drop) - 1)
        half = 1 << (drop - 1)
        if rest > half or (rest == half and (mant & 1)):
            mant += 1
    else:
        mant = mag << (-drop)
    expo = lead + exp2
    if mant >> (frac_bits + 1):
        mant >>= 1
        expo += 1
    return mant, expo


def bf16_from_scaled(value, exp2):
    """Signed int value * 2^exp2 -> BF16 bits, nearest even, flush to +0, overflow to Inf."""
    if value == 0:
        return 0x0000
    sign = 1 if value < 0 else 0
    mant, expo = _round_magnitude(abs(value), exp2, 7)
    ef = expo + 127
    if ef >= 255:
        return 0xFF80 if sign else 0x7F80
    if ef <= 0:
        return 0x0000
    return (sign << 15) | (ef << 7) | (mant & 0x7F)


def fp32_from_scaled(value, exp2):
    """Signed int value * 2^exp2 -> FP32 bits, nearest even (no subnormal or overflow range used)."""
    if value == 0:
        return 0x00000000
    sign = 1 if value < 0 else 0
    mant, expo = _round_magnitude(abs(value), exp2, 23)
    ef = expo + 127
    if ef >= 255:
        return 0xFF800000 if sign else 0x7F800000
    if ef <= 0:
        return 0x00000000
    return (sign << 31) | (ef << 23) | (mant & 0x7FFFFF)


def float_to_bf16_rne(value):
    """Python float -> BF16 bits, nearest even, subnormal results flushed to signed zero."""
    if math.isnan(value):
        return 0x7FC0
    if math.isinf(value):
        return 0xFF80 if value < 0 else 0x7F80
    if value == 0.0:
        return 0x8000 if math.copysign(1.0, value) < 0 else 0x0000
    fraction, expo = math.frexp(abs(value))
    mag = int(fraction * 2**53)
    bits = bf16_from_scaled(mag, expo - 53)
    if value < 0 and bits != 0:
        bits |= 0x8000
    return bits


def fp32_to_float(bits):
    """FP32 bits -> Python float."""
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def e4m3_is_nan(byte):
    return byte & 0x7F == FP8_NAN


def e4m3_value(byte):
    """E4M3 byte -> exact Fraction, None for NaN."""
    if e4m3_is_nan(byte):
        return None
    e = (byte >> 3) & 15
    m = byte & 7
    value = Fraction(m, 2**9) if e == 0 else Fraction(8 + m) * Fraction(2) ** (e - 10)
    return -value if byte & 0x80 else value


# Row quantizer

def _quantize(bf16_bits, d, residual):
    """Shared absmax quantizer -> (q list, r list or None, absmax fields or None)."""
    fields = [bf16_fields(bits) for bits in bf16_bits[:d]]
    keys = [(ef << 7) | frac for _, ef, frac in fields]
    top = max(range(d), key=lambda i: (keys[i], -i))
    if keys[top] == 0:
        return [0] * d, [0] * d if residual else None, None

    _, ea, fa = fields[top]
    recip = QUANT_RECIP[fa]
    low = 1 << (RESIDUAL_BITS - 1)
    q_list = []
    r_list = []
    for sign, ef, frac in fields:
        mx = 0 if ef == 0 else 128 + frac
        k = ea - ef if ef != 0 else 0
        mag = min(rshr(mx * recip, 24 + k), 127)
        q_list.append(-mag if sign else mag)
        if residual:
            fine = rshr(mx * recip, 24 - RESIDUAL_BITS + k)
            dr = fine - (mag << RESIDUAL_BITS)
            r_list.append(max(-low, min(low - 1, -dr if sign else dr)))
    return q_list, r_list if residual else None, (ea, fa)


def quantize_query_row(bf16_bits, d):
    """D BF16 bit patterns of a query row -> (INT8 list, 4-bit residual list, (QM, QE))."""
    q_list, r_list, peak = _quantize(bf16_bits, d, True)
    if peak is None:
        return q_list, r_list, (0, 0)
    ea, fa = peak
    kd = QCONST_MANT_D128 if d == 128 else QCONST_MANT_D64
    qm = rshr((128 + fa) * kd, 8)
    qe = ea - 134 + QCONST_EXP + 8
    return q_list, r_list, (qm, qe)


def query_fine_row(q_list, r_list):
    """INT8 and residual rows -> the row in residual units, whose dot with a K row is the combined dot."""
    return [(q << RESIDUAL_BITS) + r for q, r in zip(q_list, r_list)]


def combined_dot(q_list, r_list, k_list):
    """16 x sum(q k) + sum(r k), exact."""
    return (sum(q * k for q, k in zip(q_list, k_list)) << RESIDUAL_BITS) + \
        sum(r * k for r, k in zip(r_list, k_list))


def quantize_row(bf16_bits, d, q_fold):
    """D BF16 bit patterns -> (INT8 list, BF16 scale bits) for K and V rows.

    With q_fold the row is a query row and the result is (row in residual units, (QM, QE)),
    the list being 16 q + r, so that its plain dot with a K row is the combined dot."""
    if q_fold:
        q_list, r_list, scale = quantize_query_row(bf16_bits, d)
        return query_fine_row(q_list, r_list), scale

    q_list, _, peak = _quantize(bf16_bits, d, False)
    if peak is None:
        return q_list, 0x0000
    ea, fa = peak
    scm, sce = SCALE_TABLE[fa]
    scale_ef = ea - 7 + sce
    scale = 0x0000 if scale_ef <= 0 else (scale_ef << 7) | scm
    return q_list, scale


def _fp8_scale(ea, fa):
    scm, sce = FP8_SCALE_TABLE[fa]
    scale_ef = ea - 9 + sce
    return 0x0000 if scale_ef <= 0 else (scale_ef << 7) | scm


def fp8_encode(sign, mx, k, recip):
    """One element with mantissa MX, k binades below the absmax, against RF[fa] -> E4M3 byte."""
    if mx == 0:
        return 0x00
    y = mx * recip
    xs = max(y.bit_length() - 1 - FP8_RECIP_BITS - k, FP8_MIN_EXP) - FP8_MAN_BITS
    n = rne(y, FP8_RECIP_BITS + k + xs)
    if n == 16:
        n, xs = 8, xs + 1
    if n == 0:
        return 0x00
    if n >= 8:
        e, m = xs + 10, n - 8
    else:
        e, m = 0, n
    if e == 15 and m == 7:
        m = 6
    return (sign << 7) | (e << 3) | m


def quantize_fp8_row(bf16_bits, d):
    """D BF16 bit patterns of an appended K or V row -> (E4M3 byte list, BF16 scale bits)."""
    fields = [bf16_fields(bits) for bits in bf16_bits[:d]]
    keys = [(ef << 7) | frac for _, ef, frac in fields]
    top = max(range(d), key=lambda i: (keys[i], -i))
    if keys[top] == 0:
        return [0] * d, 0x0000

    _, ea, fa = fields[top]
    recip = FP8_RECIP[fa]
    out = []
    for sign, ef, frac in fields:
        mx = 0 if ef == 0 else 128 + frac
        out.append(fp8_encode(sign, mx, ea - ef, recip))
    return out, _fp8_scale(ea, fa)


# INT4 encode

def subscale(ma, ea, mj, ej):
    """ceil(15 a_j / A) as the count of k in 0..14 with k MA 2^(EA - ej) < 15 Mj."""
    return sum(1 for k in range(SUBSCALE_MAX) if k * ma << (ea - ej) < SUBSCALE_MAX * mj)


def int4_encode(sign, mx, k, recip):
    """One element with mantissa MX, k binades below the absmax, against RG -> signed q in -7..7."""
    if mx == 0:
        return 0
    mag = min(INT4_MAX, rne(mx * recip, INT4_RECIP_BITS + k))
    return -mag if sign else mag


def quantize_int4_row(bf16_bits, d):
    """D BF16 bit patterns of an appended K or V row -> (q list, sub-scale list of D/32, BF16 scale bits)."""
    fields = [bf16_fields(bits) for bits in bf16_bits[:d]]
    keys = [(ef << 7) | frac for _, ef, frac in fields]
    groups = d // INT4_GROUP
    top = max(range(d), key=lambda i: (keys[i], -i))
    if keys[top] == 0:
        return [0] * d, [0] * groups, 0x0000

    _, ea, fa = fields[top]
    ma = 128 + fa
    q_list = []
    g_list = []
    for group in range(groups):
        span = range(INT4_GROUP * group, INT4_GROUP * group + INT4_GROUP)
        peak = max(span, key=lambda i: (keys[i], -i))
        _, ej, fj = fields[peak]
        g = subscale(ma, ea, 0 if ej == 0 else 128 + fj, ej)
        g_list.append(g)
        if g == 0:
            q_list += [0] * INT4_GROUP
            continue
        recip = rshr(INT4_RECIP[fa] * SUBSCALE_RECIP[g], SUBSCALE_RECIP_BITS)
        for i in span:
            sign, ef, frac = fields[i]
            mx = 0 if ef == 0 else 128 + frac
            q_list.append(int4_encode(sign, mx, ea - ef, recip))

    scm, sce = INT4_SCALE_TABLE[fa]
    scale_ef = ea - 7 + sce
    scale = 0x0000 if scale_ef <= 0 else (scale_ef << 7) | scm
    return q_list, g_list, scale


# INT4 layout and decode

def nibble(value):
    """Signed 4-bit field -> int."""
    value &= 15
    return value - 16 if value & 8 else value


def pack_int4(q_list):
    """Signed 4-bit values -> bytes, element 2i in the low nibble of byte i."""
    return bytes((q_list[i] & 15) | (q_list[i + 1] & 15) << 4 for i in range(0, len(q_list), 2))


def unpack_int4(row):
    """Bytes -> signed 4-bit values, low nibble first."""
    out = []
    for byte in row:
        out += [nibble(byte), nibble(byte >> 4)]
    return out


def pack_subscales(g_list):
    """Sub-scales of one token (D/32 nibbles) -> its D/64 bytes of the sub-scale block, low nibble first."""
    return bytes((g_list[i] & 15) | (g_list[i + 1] & 15) << 4 for i in range(0, len(g_list), 2))


def token_subscales(block, token, d):
    """The D/32 sub-scales of one token from its page's 32-byte sub-scale block."""
    groups = d // INT4_GROUP
    first = token * groups
    return [block[n // 2] >> (4 * (n & 1)) & 15 for n in range(first, first + groups)]


def int4_decode_row(q_list, g_list):
    """Signed nibbles and the token's sub-scales -> the integer operands g x q."""
    return [g_list[i // INT4_GROUP] * q for i, q in enumerate(q_list)]


# FP8 decode

def fp8_eff(byte):
    """Exponent a byte contributes to its token exponent Et: 1 for zero, subnormal and NaN."""
    e = (byte >> 3) & 15
    return 1 if e == 0 or e4m3_is_nan(byte) else e


def token_exponent(row):
    """Et of one K or V row of bytes."""
    return max(fp8_eff(byte) for byte in row)


def fp8_decode(byte, et, decode_shift):
    """E4M3 byte -> signed integer against Et, decode_shift 5 for K and 3 for V (NaN gives 0)."""
    if e4m3_is_nan(byte):
        return 0
    e = (byte >> 3) & 15
    m = byte & 7
    if e == 0:
        mant, e = m, 1
    else:
        mant = 8 + m
    sh = e - et + decode_shift
    mag = mant << sh if sh >= 0 else rshr(mant, -sh)
    return -mag if byte & 0x80 else mag


def decode_k_row(row):
    """K row bytes -> (decoded list, exponent add Et - 15)."""
    et = token_exponent(row)
    return [fp8_decode(byte, et, K_DECODE_SHIFT) for byte in row], et - K_EXP_BIAS


def decode_v_row(row):
    """V row bytes -> (decoded list, exponent add Et - 13)."""
    et = token_exponent(row)
    return [fp8_decode(byte, et, V_DECODE_SHIFT) for byte in row], et - V_EXP_BIAS


def fp8_decode_table(decode_shift):
    """table[et][byte] of fp8_decode for et 1..15 (row 0 unused)."""
    return [[0] * 256] + [[fp8_decode(byte, et, decode_shift) for byte in range(256)] for et in range(1, 16)]


# Score

def score(dot, qm, qe, kscale_bits, k_add=0):
    """Combined dot (28-bit), Q scale (QM 16-bit, QE int), K scale BF16 bits and the token's Et - 15
    (0 for INT8) -> S (log2 units, 10 fraction bits)."""
    _, ef, frac = bf16_fields(kscale_bits)
    km = 0 if ef == 0 else 128 + frac
    kexp = ef - 134 + k_add
    prod = abs(dot) * qm * km
    sh = qe + kexp + 10 - RESIDUAL_BITS
    mag = prod << sh if sh >= 0 else rshr(prod, -sh)
    mag = min(mag, SCORE_MAX)
    return -mag if dot < 0 else mag


def score_key(best):
    """Largest score of a summary entry over the tile's rows -> its signed 16-bit selection key."""
    return min(KEY_MAX, max(KEY_MIN, best >> KEY_SHIFT))


def key_saturates(best):
    return not KEY_MIN <= best >> KEY_SHIFT <= KEY_MAX


# Online softmax

@dataclass
class RowState:
    started_m: bool = False
    m: int = 0
    L: int = 0
    started_a: bool = False
    eacc: int = 0
    bound: int = 0


def new_row_state():
    """Fresh per-row state for the first page of a tile."""
    return RowState()


def _exp2_frac(fr):
    i = fr >> 5
    u = fr & 31
    return EXP2_TABLE[i] - (((EXP2_TABLE[i] - EXP2_TABLE[i + 1]) * u + 16) >> 5)


def smax_page(state, scores, masked, vscale_bits, v_add=None):
    """16 scores S, 16 mask flags, 16 V scale BF16 bits, RowState -> (16 P values, control dict, RowState).

    v_add holds each token's Et - 13 for an FP8 page and is all 0 (or None) for INT8."""
    state = RowState(**vars(state))
    v_add = v_add if v_add is not None else [0] * len(scores)
    idle = dict(clear=not state.started_a, old_shift=0, part_shift=0)
    live = [t for t in range(len(scores)) if not masked[t]]
    p_list = [0] * len(scores)
    if not live:
        return p_list, idle, state

    # Running maximum and row sum
    mx = max(scores[t] for t in live)
    mc = (mx + 1023) >> 10
    if not state.started_m:
        m_new = mc
        l_old = 0
    else:
        m_new = max(state.m, mc)
        drop = m_new - state.m
        l_old = 0 if drop >= ROWSUM_BITS else state.L >> drop
    state.started_m = True

    weight = {}
    shift_n = {}
    row_sum = l_old
    for t in live:
        diff = m_new * 1024 - scores[t]
        n = diff >> 10
        e = _exp2_frac(diff & 1023)
        weight[t] = e
        shift_n[t] = n
        if n < ROWSUM_BITS:
            row_sum += (e << 17) >> n
    state.L = row_sum & ((1 << ROWSUM_BITS) - 1)
    state.m = m_new

    # V scale fold
    z_val = {}
    e_val = {}
    lz = {}
    for t in live:
        _, ef, frac = bf16_fields(vscale_bits[t])
        vm = 0 if ef == 0 else 128 + frac
        z = weight[t] * vm
        if z == 0:
            continue
        z_val[t] = z
        e_val[t] = (ef - 134 + v_add[t]) - shift_n[t]
        lz[t] = z.bit_length() - 1 + e_val[t] - 15
    if not z_val:
        return p_list, idle, state

    bmax = max(lz.values())
    for t in z_val:
        sh = bmax + 8 - e_val[t]
        p_list[t] = min(255, rshr(z_val[t], sh))
    pexp = bmax - 7 + m_new
    b = 128 * sum(p_list)

    # Accumulator control
    if not state.started_a:
        control = dict(clear=True, old_shift=0, part_shift=0)
        state.eacc = pexp
        state.bound = b
        state.started_a = True
        return p_list, control, state

    g = pexp - state.eacc
    if g > 8 or (1 <= g <= 8 and state.bound + (b << g) >= BOUND):
        shift = min(g, 63)
        control = dict(clear=False, old_shift=shift, part_shift=0)
        state.eacc = pexp
        state.bound = (state.bound >> shift) + 1 + b
    elif 1 <= g <= 8:
        control = dict(clear=False, old_shift=0, part_shift=g)
        state.bound = state.bound + (b << g)
    else:
        s = -g
        bt = 1 if s >= 32 else (b >> s) + 1
        if state.bound + bt < BOUND:
            control = dict(clear=False, old_shift=0, part_shift=max(g, -63))
            state.bound = state.bound + bt
        else:
            control = dict(clear=False, old_shift=1, part_shift=max(g - 1, -63))
            state.eacc += 1
            bt1 = 1 if s + 1 >= 32 else (b >> (s + 1)) + 1
            state.bound = (state.bound >> 1) + 1 + bt1
    return p_list, control, state


# PV accumulate

def acc_update(old, part, clear, old_shift, part_shift):
    """32-bit accumulator, exact page partial, control fields -> new saturated accumulator."""
    base = 0 if clear else rshr(old, old_shift)
    shifted = part << part_shift if part_shift >= 0 else rshr(part, -part_shift)
    return max(-ACC_MAX, min(ACC_MAX, base + shifted))


# Normalization

def _leading16(row_sum):
    nl = row_sum.bit_length() - 1
    x = row_sum >> (nl - 15) if nl >= 15 else row_sum << (15 - nl)
    return nl, x


def reciprocal(x):
    """X in [2^15, 2^16) -> Y about 2^31 / X (seed plus two Newton steps)."""
    y = RECIP_SEED[(x >> 10) & 31]
    for _ in range(2):
        t = x * y
        y = (y * (2**32 - t)) >> 31
    return y


def lse_bits(state):
    """Row state -> FP32 base-2 log-sum-exp bits (empty row: -Inf)."""
    if not state.started_m:
        return LSE_EMPTY
    nl, x = _leading16(state.L)
    i = (x >> 10) & 31
    w = x & 1023
    lg = LOG2_TABLE[i] + (((LOG2_TABLE[i + 1] - LOG2_TABLE[i]) * w + 512) >> 10)
    f = (state.m - 32 + nl) * 65536 + lg
    return fp32_from_scaled(f, -16)


def norm_row(acc_values, state):
    """D signed 32-bit accumulators and the row's final RowState -> (D BF16 bits, FP32 LSE bits)."""
    d = len(acc_values)
    if not state.started_m:
        return [0x0000] * d, LSE_EMPTY
    lse = lse_bits(state)
    if not state.started_a:
        return [0x0000] * d, lse
    nl, x = _leading16(state.L)
    y = reciprocal(x)
    expo = state.eacc - state.m + 16 - nl
    return [bf16_from_scaled(a * y, expo) for a in acc_values], lse
