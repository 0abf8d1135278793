#!/usr/bin/env python3
"""Writes the vector folders of tb_bmb_smax, with expected values from dv/model/bmb_numerics.py
for INT8 pages, from the FP8 score and weight functions below for FP8 pages, and from the
summary key function below for the candidates of scoring pages."""
import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import bmb_numerics as nm  # noqa: E402

TOKENS = 16
MAX_ROWS = 16
SLOTS = 8
ACC_HALF_WORDS = 32
LSE_EMPTY = 0xFF800000
DOT_BITS = 28
K_EXP_BIAS = 15
V_EXP_BIAS = 13
FINE = nm.RESIDUAL_BITS


# Bit packing, most significant field first as in the SystemVerilog structs

def pack(fields):
    value = 0
    for width, field in fields:
        assert 0 <= field < (1 << width), (width, field)
        value = (value << width) | field
    return value


def signed_bits(value, width):
    assert -(1 << (width - 1)) <= value < (1 << (width - 1)), (value, width)
    return value & ((1 << width) - 1)


def smax_cmd(k_slot, d128, fp8, bank, qbuf, rows, group, row_pos, key_pos, ctx_len, window, causal,
             tile_first, tile_last, no_pages, score=0, score_abort=0, cand=0, top_k=0):
    return pack([(3, k_slot), (1, d128), (1, fp8), (1, bank), (1, qbuf), (4, rows - 1), (5, group),
                 (32, row_pos), (32, key_pos), (32, ctx_len), (32, window), (1, causal),
                 (1, tile_first), (1, tile_last), (1, no_pages), (1, score), (1, score_abort),
                 (11, cand), (6, top_k)])


CMD_BITS = 167
KEY_BITS = 16
CAND_BITS = 1 + 36


def cand_line(key, page, keep, last, aborted, top_k, marker=False):
    """Expected candidate: a marker flag (only keep, last, aborted and top_k are compared)
    above the packed cand_t."""
    return pack([(1, int(marker)), (KEY_BITS, signed_bits(key, KEY_BITS)), (11, page), (1, int(keep)),
                 (1, int(last)), (1, int(aborted)), (6, top_k)])


def norm_cmd(desc_end, qid, rows, d128, out_addr, lse_addr, acc_half, acc_full, no_pages):
    return pack([(1, desc_end), (4, qid), (4, rows - 1), (1, d128), (40, out_addr),
                 (40, lse_addr), (1, acc_half), (1, acc_full), (1, no_pages)])


def p_row(p_list, control):
    p_bits = sum(p << (8 * t) for t, p in enumerate(p_list))
    return pack([(128, p_bits), (1, int(control["clear"])), (6, control["old_shift"]),
                 (8, signed_bits(control["part_shift"], 8))])


def row_state(state):
    return pack([(48, state.L), (16, signed_bits(state.m, 16)), (16, signed_bits(state.eacc, 16)),
                 (1, int(not state.started_m)), (1, int(state.started_a))])


def bf16(sign, ef, frac):
    return (sign << 15) | (ef << 7) | frac


# Tiles and pages as the generator builds them

class Page:
    def __init__(self, key_pos, kscale, vscale, dots, values):
        self.key_pos = key_pos
        self.kscale = kscale
        self.vscale = vscale
        self.dots = dots
        self.values = values
        self.fp8 = False
        self.k_et = [K_EXP_BIAS] * TOKENS
        self.v_et = [V_EXP_BIAS] * TOKENS


# FP8 pages, from Numerics (Scores, and step 4 of Online softmax). A token's scale
# exponent takes Et - 15 (K) or Et - 13 (V), which is 0 for an INT8 page.

def fp8_score(dot, qm, qe, kscale_bits, k_et):
    ef = (kscale_bits >> 7) & 0xFF
    km = 0 if ef == 0 else 128 + (kscale_bits & 0x7F)
    shift = qe + (ef - 134 + k_et - K_EXP_BIAS) + 10 - FINE
    prod = abs(dot) * qm * km
    if shift >= 0:
        mag = prod << shift
    else:
        mag = nm.rshr(prod, -shift)
    mag = min(mag, (1 << 23) - 1)
    return -mag if dot < 0 else mag


def fp8_weights(state, scores, masked, vscale, v_et):
    """One row on one page: P row, accumulator control and the next row state."""
    new = nm.RowState(**vars(state))
    visible = [t for t in range(TOKENS) if not masked[t]]
    no_data = dict(clear=not state.started_a, old_shift=0, part_shift=0)
    if not visible:
        return [0] * TOKENS, no_data, new

    ceiling = (max(scores[t] for t in visible) + 1023) >> 10
    m_next = ceiling if not state.started_m else max(state.m, ceiling)
    if state.started_m:
        total = 0 if m_next - state.m >= 48 else state.L >> (m_next - state.m)
    else:
        total = 0
    new.started_m = True
    new.m = m_next

    folds = {}
    for t in visible:
        d = 1024 * m_next - scores[t]
        n = d >> 10
        i = (d >> 5) & 31
        u = d & 31
        table = nm.EXP2_TABLE
        e = table[i] - (((table[i] - table[i + 1]) * u + 16) >> 5)
        if n < 48:
            total += (e << 17) >> n
        ef = (vscale[t] >> 7) & 0xFF
        vm = 0 if ef == 0 else 128 + (vscale[t] & 0x7F)
        if e * vm:
            folds[t] = (e * vm, ef - 134 + v_et[t] - V_EXP_BIAS - n)
    new.L = total % (1 << 48)
    if not folds:
        return [0] * TOKENS, no_data, new

    bmax = max(z.bit_length() - 1 + e - 15 for z, e in folds.values())
    p_row = [0] * TOKENS
    for t, (z, e) in folds.items():
        p_row[t] = min(255, nm.rshr(z, bmax + 8 - e))
    pexp = bmax - 7 + m_next
    b = 128 * sum(p_row)

    bound = 1 << 30
    if not state.started_a:
        new.started_a, new.eacc, new.bound = True, pexp, b
        return p_row, dict(clear=True, old_shift=0, part_shift=0), new
    g = pexp - state.eacc
    if g > 8 or (g >= 1 and state.bound + (b << g) >= bound):
        old_shift = min(g, 63)
        new.eacc = pexp
        new.bound = (state.bound >> old_shift) + 1 + b
        return p_row, dict(clear=False, old_shift=old_shift, part_shift=0), new
    if g >= 1:
        new.bound = state.bound + (b << g)
        return p_row, dict(clear=False, old_shift=0, part_shift=g), new
    bt = 1 if -g >= 32 else (b >> -g) + 1
    if state.bound + bt < bound:
        new.bound = state.bound + bt
        return p_row, dict(clear=False, old_shift=0, part_shift=max(g, -63)), new
    new.eacc = state.eacc + 1
    bt = 1 if 1 - g >= 32 else (b >> (1 - g)) + 1
    new.bound = (state.bound >> 1) + 1 + bt
    return p_row, dict(clear=False, old_shift=1, part_shift=max(g - 1, -63)), new


# Scoring pages, from Numerics (Scores) for an INT8 K row, with the key of Sparse top-k
# selection: the largest S of an entry over the tile's rows, shifted right by 4 and clamped
# to 16 bits

def summary_score(dot, qm, qe, kscale_bits):
    ef = (kscale_bits >> 7) & 0xFF
    km = 0 if ef == 0 else 128 + (kscale_bits & 0x7F)
    sh = qe + (ef - 134) + 10 - FINE
    prod = abs(dot) * qm * km
    if sh >= 0:
        mag = prod << sh
    elif -sh >= 64:
        mag = 0
    else:
        mag = (prod + (1 << (-sh - 1))) >> -sh
    mag = min(mag, (1 << 23) - 1)
    return -mag if dot < 0 else mag


def summary_key(column, qscale, kscale_bits):
    """Key of one summary entry from its dots with every row of the tile."""
    scores = [summary_score(dot, qm, qe, kscale_bits) for dot, (qm, qe) in zip(column, qscale)]
    return max(-(1 << 15), min((1 << 15) - 1, max(scores) >> 4))


class SummaryPage:
    def __init__(self, index, kscale, dots):
        self.index = index
        self.kscale = kscale
        self.dots = dots
        self.abort = False


class ScorePhase:
    """Scoring phase of a sparse tile: summary pages 0 to ceil(cand / 16) - 1, or fewer
    when an abort closes it early with a zeroed page."""

    def __init__(self, cand, top_k, pages, hoist=False):
        self.cand = cand
        self.top_k = top_k
        self.pages = pages
        self.hoist = hoist


class ScoreMarker:
    """Scoring phase of an aborted tile that never started: one command, one candidate.
    With hoist it goes ahead of the attention phase of the sparse tile before it."""

    def __init__(self, top_k, hoist=False):
        self.top_k = top_k
        self.hoist = hoist


def hoisted(item):
    if isinstance(item, ScoreMarker):
        return item.hoist
    return item.score_phase is not None and item.score_phase.hoist


def program(items):
    """Phases in program order. A tile's scoring phase, or a scoring marker, that is
    hoisted goes ahead of the attention phase of the sparse tile before it."""
    order = []
    placed = set()
    for index, item in enumerate(items):
        if id(item) in placed and isinstance(item, ScoreMarker):
            continue
        if isinstance(item, ScoreMarker):
            order.append(("M", item))
            continue
        if item.score_phase and id(item) not in placed:
            order.append(("S", item))
        following = items[index + 1] if index + 1 < len(items) else None
        if item.score_phase and following is not None and hoisted(following):
            order.append(("M" if isinstance(following, ScoreMarker) else "S", following))
            placed.add(id(following))
        order.append(("A", item))
    return order


class Tile:
    def __init__(self, rows, group, row_pos, ctx_len, window, causal, d128, qscale, pages):
        self.rows = rows
        self.group = group
        self.row_pos = row_pos
        self.ctx_len = ctx_len
        self.window = window
        self.causal = causal
        self.d128 = d128
        self.qscale = qscale
        self.pages = pages
        self.desc_end = False
        self.score_phase = None


def page_range(rows, group, row_pos, ctx_len, window, causal):
    p_first = row_pos
    p_last = row_pos + (rows - 1) // group
    t_lo = max(0, p_first - window + 1) if window > 0 else 0
    t_hi = min(ctx_len - 1, p_last if causal else ctx_len - 1)
    if t_lo > t_hi:
        return []
    return list(range(t_lo >> 4, (t_hi >> 4) + 1))


def random_qscale(rng, d):
    row = [bf16(rng.randrange(2), rng.randrange(120, 130), rng.randrange(128)) for _ in range(d)]
    _, (qm, qe) = nm.quantize_row(row, d, True)
    return qm, qe


def random_scale(rng, zero_chance=0.0, ef_lo=116, ef_hi=126):
    if rng.random() < zero_chance:
        return 0x0000
    return bf16(0, rng.randrange(ef_lo, ef_hi + 1), rng.randrange(128))


def random_page(rng, key_pos, rows, d, dot_bits, zero_chance=0.0, k_exp=(116, 126), v_exp=(116, 126)):
    kscale = [random_scale(rng, zero_chance, *k_exp) for _ in range(TOKENS)]
    vscale = [random_scale(rng, zero_chance, *v_exp) for _ in range(TOKENS)]
    limit = (1 << dot_bits) - 1
    dots = [[rng.randint(-limit, limit) << FINE for _ in range(TOKENS)] for _ in range(rows)]
    values = [[rng.randint(-127, 127) for _ in range(d)] for _ in range(TOKENS)]
    return Page(key_pos, kscale, vscale, dots, values)


def random_tile(rng, d128=None, max_pages=6, zero_chance=0.0):
    d128 = rng.randrange(2) if d128 is None else d128
    d = 128 if d128 else 64
    group = rng.choice([1, 1, 2, 3, 4, 5, 8, 16])
    tokens = rng.randint(1, 16 // group)
    rows = group * tokens
    ctx_len = rng.randint(1, 16 * max_pages)
    causal = rng.randrange(2)
    window = rng.choice([0, 0, rng.randint(1, 40)])
    row_pos = rng.randint(max(0, ctx_len - 40), ctx_len + 8)
    pages = page_range(rows, group, row_pos, ctx_len, window, causal)
    qscale = [random_qscale(rng, d) for _ in range(rows)]
    # Score spreads from a fraction of a log2 unit up to saturation
    dot_bits = rng.randint(12, 21)
    k_low = rng.randint(104, 122)
    page_list = [random_page(rng, 16 * page, rows, d, dot_bits, zero_chance, k_exp=(k_low, k_low + 4))
                 for page in pages]
    return Tile(rows, group, row_pos, ctx_len, window, causal, d128, qscale, page_list)


# Scores equal to the dot product over 16: QM = 2^15, K scale 2^-1 (KM = 128), QE = -24

EXACT_QSCALE = (1 << 15, -24)
EXACT_KSCALE = bf16(0, 126, 0)


def level_page(rng, key_pos, rows, d, level, spread, vscale=None, values=None):
    """Scores around level (log2 units) with the row maximum exactly at level."""
    dots = []
    for _ in range(rows):
        row = [(level * 1024 - rng.randint(0, spread)) << FINE for _ in range(TOKENS)]
        row[rng.randrange(TOKENS)] = level * 1024 << FINE
        dots.append(row)
    if vscale is None:
        vscale = [bf16(0, 120, rng.randrange(128)) for _ in range(TOKENS)]
    if values is None:
        values = [[rng.randint(-127, 127) for _ in range(d)] for _ in range(TOKENS)]
    return Page(key_pos, [EXACT_KSCALE] * TOKENS, vscale, dots, values)


def level_tile(rng, levels, rows=16, d128=0, spread=6000):
    d = 128 if d128 else 64
    pages = [level_page(rng, 16 * index, rows, d, level, spread) for index, level in enumerate(levels)]
    return Tile(rows, 1, 16 * len(levels) + 100, 16 * len(levels), 0, 0, d128,
                [EXACT_QSCALE] * rows, pages)


# Cases

def case_random(rng):
    tiles = [random_tile(rng) for _ in range(24)]
    return tiles, False


def case_growth(rng):
    tiles = [level_tile(rng, [0, 8, 8, 17, 17, 25, 34, 26, 33]),
             level_tile(rng, [0, 9, 18, 27, 27, 36], rows=7),
             level_tile(rng, [5, 4, -3, 13, 21, 30, 29], rows=12, d128=1)]
    return tiles, False


def case_plateau(rng):
    # DR-4: 32,768 tokens, the first page at 0 and every later page on a plateau 8 units
    # above, with one V dimension at +127 for every token
    d = 64
    levels = [0] + [8] * 2047
    pages = []
    for index, level in enumerate(levels):
        values = [[127] + [rng.randint(-127, 127) for _ in range(d - 1)] for _ in range(TOKENS)]
        pages.append(level_page(rng, 16 * index, 16, d, level, 1024, values=values))
    plateau = Tile(16, 1, 2000, 16 * len(levels), 0, 0, 0, [EXACT_QSCALE] * 16, pages)
    # Small spread keeps the bound near 2^30 so that the half-rescale branch shows up
    climb = level_tile(rng, [0] + [8] * 12 + [0] * 30 + [1] * 8, spread=300)
    return [plateau, climb], False


def case_zero_scales(rng):
    tiles = []
    for _ in range(6):
        tile = random_tile(rng, zero_chance=0.4)
        tiles.append(tile)
    tile = level_tile(rng, [0, 3, 1])
    tile.pages[1].vscale = [0x0000] * TOKENS
    tile.pages[2].kscale = [0x0000] * TOKENS
    tiles.append(tile)
    tile = level_tile(rng, [2, 2])
    tile.pages[0].vscale = [0x0000] * TOKENS
    tiles.append(tile)
    # Every V scale of the tile zero: rows are seen but never start the accumulator
    tile = level_tile(rng, [1, 4, 2], rows=5)
    for page in tile.pages:
        page.vscale = [0x0000] * TOKENS
    tiles.append(tile)
    # Zero K scales under the largest query exponent that a BF16 row can give, where a
    # zero scale read as a small one would still make a score
    qscale = [(rng.randrange(1 << 15, 1 << 16), 103) for _ in range(8)]
    pages = [random_page(rng, 16 * page, 8, 64, 18) for page in range(2)]
    for page in pages:
        page.kscale = [0x0000] * TOKENS
    tiles.append(Tile(8, 2, 40, 32, 0, 1, 0, qscale, pages))
    return tiles, False


def case_masks(rng):
    tiles = []
    for _ in range(16):
        d128 = rng.randrange(2)
        d = 128 if d128 else 64
        group = rng.choice([1, 2, 4, 16])
        tokens = rng.randint(1, 16 // group)
        rows = group * tokens
        ctx_len = rng.randint(1, 70)
        causal = rng.randrange(2)
        window = rng.choice([0, rng.randint(1, 6), rng.randint(7, 30)])
        row_pos = rng.randint(0, ctx_len + 4)
        pages = page_range(rows, group, row_pos, ctx_len, window, causal)
        qscale = [random_qscale(rng, d) for _ in range(rows)]
        page_list = [random_page(rng, 16 * page, rows, d, 19) for page in pages]
        tiles.append(Tile(rows, group, row_pos, ctx_len, window, causal, d128, qscale, page_list))
    # A tile outside its window and context: no pages at all
    tiles.append(Tile(4, 1, 500, 20, 3, 1, 0, [EXACT_QSCALE] * 4, []))
    # Rows that see nothing on the first page but keys on the second
    page_list = [random_page(rng, 16 * page, 8, 64, 18) for page in range(2)]
    tiles.append(Tile(8, 1, 20, 32, 4, 1, 0, [EXACT_QSCALE] * 8, page_list))
    return tiles, False


def case_empty_tiles(rng):
    # Two tiles with pages, two without, then one with pages on the first one's Q buffer,
    # so the empty tiles' hand-backs wait on their mac markers between busy tiles
    def paged():
        while True:
            tile = random_tile(rng, max_pages=3)
            if tile.pages:
                return tile

    def empty():
        d128 = rng.randrange(2)
        rows = rng.choice([1, 4, 8, 16])
        qscale = [random_qscale(rng, 128 if d128 else 64) for _ in range(rows)]
        return Tile(rows, 1, 200, 100, 10, 1, d128, qscale, [])

    tiles = []
    for _ in range(4):
        tiles += [paged(), paged(), empty(), empty(), paged()]
    tiles += [empty(), paged(), empty(), empty(), empty(), paged()]
    return tiles, False


def case_saturation(rng):
    tiles = []
    for big in range(3):
        rows = 16
        qscale = [(rng.randrange(1 << 15, 1 << 16), rng.randint(-30, 40)) for _ in range(rows)]
        pages = []
        for index in range(3):
            kscale = [bf16(0, rng.randint(100, 200), rng.randrange(128)) for _ in range(TOKENS)]
            vscale = [random_scale(rng) for _ in range(TOKENS)]
            dots = [[rng.randint(-(1 << 21) + 1, (1 << 21) - 1) << FINE for _ in range(TOKENS)] for _ in range(rows)]
            values = [[rng.randint(-127, 127) for _ in range(64)] for _ in range(TOKENS)]
            pages.append(Page(16 * index, kscale, vscale, dots, values))
        tiles.append(Tile(rows, 1, 100, 48, 0, 0, 0, qscale, pages))
    # V scales near the top and bottom of BF16: outputs overflow to Inf or flush to 0
    for v_exp in ((246, 254), (1, 12)):
        qscale = [random_qscale(rng, 64) for _ in range(8)]
        pages = [random_page(rng, 16 * page, 8, 64, 18, k_exp=(118, 122), v_exp=v_exp) for page in range(2)]
        tiles.append(Tile(8, 2, 40, 32, 0, 1, 0, qscale, pages))
    return tiles, False


def case_long(rng):
    tiles = []
    for d128 in (0, 1):
        d = 128 if d128 else 64
        qscale = [random_qscale(rng, d) for _ in range(16)]
        pages = [random_page(rng, 16 * page, 16, d, 19) for page in range(64)]
        tiles.append(Tile(16, 2, 1024, 1024, 0, 0, d128, qscale, pages))
    return tiles, False


def case_rate(rng):
    qscale = [random_qscale(rng, 64) for _ in range(16)]
    pages = [random_page(rng, 16 * page, 16, 64, 19) for page in range(64)]
    return [Tile(16, 1, 1024, 1024, 0, 0, 0, qscale, pages)], True


def case_tile_rate(rng):
    tiles = []
    for index in range(8):
        qscale = [random_qscale(rng, 64) for _ in range(16)]
        pages = [random_page(rng, 16 * page, 16, 64, 19) for page in range(2)]
        tiles.append(Tile(16, 1, 1024, 32, 0, 0, 0, qscale, pages))
    return tiles, True


def case_score_floor(rng):
    # Near-full products (|dot| x QM x KM >= 2^48) at sh = -48 and -49 still round to a
    # score of 2 or 1, while sh = -50 rounds to 0. Every score of these rows is that small,
    # so P and m depend on the two lowest shift amounts that are not forced to 0.
    tiles = []
    for qexp_list in ([-16], [-15, -16, -17]):
        rows = 16
        qscale = [(rng.randrange(0xF000, 0x10000), rng.choice(qexp_list)) for _ in range(rows)]
        pages = []
        for index in range(3):
            kscale = [bf16(0, 124 + 16 - rng.choice([44, 45, 46]), rng.randrange(112, 128))
                      for _ in range(TOKENS)]
            vscale = [random_scale(rng) for _ in range(TOKENS)]
            dots = []
            for _ in range(rows):
                row = [rng.choice([-1, 1]) * rng.randint(2_000_000, 127 * 127 * 128) << FINE for _ in range(TOKENS)]
                row[rng.randrange(TOKENS)] = 127 * 127 * 128 << FINE
                dots.append(row)
            values = [[rng.randint(-127, 127) for _ in range(128)] for _ in range(TOKENS)]
            pages.append(Page(16 * index, kscale, vscale, dots, values))
        tiles.append(Tile(rows, 1, 100, 48, 0, 0, 1, qscale, pages))

    floor_hits = 0
    for tile in tiles:
        for page in tile.pages:
            for row, (qm, qe) in enumerate(tile.qscale):
                for bits, dot in zip(page.kscale, page.dots[row]):
                    ef = (bits >> 7) & 0xFF
                    prod = abs(dot) * qm * (128 + (bits & 0x7F))
                    floor_hits += prod >= 1 << 48 and -(qe + ef - 128) in (48, 49)
    assert floor_hits >= 100, floor_hits
    return tiles, False


def query_row(rng, d, exponent_lo, exponent_hi):
    row = [bf16(rng.randrange(2), rng.randint(exponent_lo, exponent_hi), rng.randrange(128)) for _ in range(d)]
    for spot in rng.sample(range(d), d // 8):
        row[spot] = bf16(rng.randrange(2), max(1, exponent_lo - rng.randint(1, 12)), rng.randrange(128))
    return row


def case_combined_dot(rng):
    # Dots of real quantized query rows, INT8 and residual, with INT8 K rows, so every
    # low-order residue of the combined dot shows up
    tiles = []
    for index in range(10):
        d128 = index & 1
        d = 128 if d128 else 64
        group = rng.choice([1, 2, 4, 8, 16])
        rows = group * rng.randint(1, 16 // group)
        q_exp = rng.randint(120, 130)
        quantized = [nm.quantize_query_row(query_row(rng, d, q_exp - 2, q_exp), d) for _ in range(rows)]
        ctx_len = rng.randint(17, 64)
        pages = []
        for page in range(-(-ctx_len // 16)):
            k_rows = [[rng.randint(-127, 127) for _ in range(d)] for _ in range(TOKENS)]
            k_rows[rng.randrange(TOKENS)] = [127 * (1 - 2 * (j & 1)) for j in range(d)]
            dots = [[nm.combined_dot(q, r, k) for k in k_rows] for q, r, _ in quantized]
            kscale = [random_scale(rng, 0.05, 116, 124) for _ in range(TOKENS)]
            vscale = [random_scale(rng) for _ in range(TOKENS)]
            values = [[rng.randint(-127, 127) for _ in range(d)] for _ in range(TOKENS)]
            pages.append(Page(16 * page, kscale, vscale, dots, values))
        qscale = [scale for _, _, scale in quantized]
        tiles.append(Tile(rows, group, ctx_len - 1, ctx_len, 0, rng.randrange(2), d128, qscale, pages))
    return tiles, False


def case_dot_extremes(rng):
    # Dots at the ends of the 26-bit range and at every residue mod 16, with sh from -50 to 2
    # so that the new shift meets saturation, exact left shifts and the rounding floor
    edges = [(1 << 25) - 1, (1 << 25) - 16, (1 << 24), (1 << 24) + 8, (1 << 24) - 1, 1, 8, 15, 16, 17, 0]
    targets = [-50, -49, -48, -30, -27, -26, -25, -22, -10, -4, -3, -2, -1, 0, 1, 2]
    tiles = []
    for d128 in (0, 1):
        d = 128 if d128 else 64
        k_exp = 120
        qscale = []
        for row in range(MAX_ROWS):
            qm, _ = random_qscale(rng, d)
            qscale.append((qm, targets[row] - (k_exp - 134) - 6))
        pages = []
        for index in range(3):
            kscale = [bf16(0, k_exp, rng.randrange(128)) for _ in range(TOKENS)]
            vscale = [random_scale(rng) for _ in range(TOKENS)]
            dots = []
            for _ in range(MAX_ROWS):
                row = [rng.choice([-1, 1]) * rng.choice(edges) for _ in range(TOKENS)]
                row[rng.randrange(TOKENS)] = (rng.randint(0, (1 << 21) - 1) << 4) + rng.randrange(16)
                row[rng.randrange(TOKENS)] = -rng.randint(1, (1 << 25) - 1)
                dots.append(row)
            values = [[rng.randint(-127, 127) for _ in range(d)] for _ in range(TOKENS)]
            pages.append(Page(16 * index, kscale, vscale, dots, values))
        tiles.append(Tile(MAX_ROWS, 1, 100, 48, 0, 0, d128, qscale, pages))
    return tiles, False


def token_exponent(rng):
    return rng.choice([1, 15, rng.randint(1, 15), rng.randint(1, 15), rng.randint(10, 15)])


def make_fp8(rng, tile):
    for page in tile.pages:
        page.fp8 = True
        page.k_et = [token_exponent(rng) for _ in range(TOKENS)]
        page.v_et = [token_exponent(rng) for _ in range(TOKENS)]
    return tile


def case_fp8(rng):
    # FP8 tiles with token exponents from 1 to 15 among INT8 tiles, at both head sizes.
    # Dots reach the FP8 range (|dot| up to 2^27 - 16), and the V slots of D = 128 pages
    # turn READY late in the testbench.
    tiles = []
    for index in range(16):
        tile = random_tile(rng, d128=index & 1, max_pages=5)
        fp8 = index % 4 != 3
        if fp8:
            make_fp8(rng, tile)
            for page in tile.pages:
                bits = rng.randint(14, 23)
                limit = (1 << bits) - 1
                page.dots = [[rng.randint(-limit, limit) << FINE for _ in range(TOKENS)] for _ in page.dots]
        tiles.append(tile)
    # Full-range dots with K exponents that bring the product back into range
    for d128 in (0, 1):
        d = 128 if d128 else 64
        qscale = [random_qscale(rng, d) for _ in range(MAX_ROWS)]
        pages = []
        for index in range(3):
            page = random_page(rng, 16 * index, MAX_ROWS, d, 19, k_exp=(120, 128))
            page.dots = [[rng.choice([-1, 1]) * rng.choice([(1 << 27) - 1, (1 << 27) - 16, 1 << 26, rng.randint(1, (1 << 27) - 1)])
                          for _ in range(TOKENS)] for _ in range(MAX_ROWS)]
            pages.append(page)
        tiles.append(make_fp8(rng, Tile(MAX_ROWS, 1, 100, 48, 0, 0, d128, qscale, pages)))
    # Level tiles where only the V exponents set the block exponent
    for d128 in (0, 1):
        tile = make_fp8(rng, level_tile(rng, [0, 3, 9, 4, 20], rows=9, d128=d128))
        for page in tile.pages:
            page.k_et = [K_EXP_BIAS] * TOKENS
        tiles.append(tile)
    return tiles, False


# Sparse tiles: a scoring phase over the summary pages, then the attention phase over the
# selected pages in rank order and the window pages

def summary_page(rng, index, rows, dot_bits, k_exp=(116, 126), zero_chance=0.0):
    kscale = [random_scale(rng, zero_chance, *k_exp) for _ in range(TOKENS)]
    limit = (1 << dot_bits) - 1
    dots = [[rng.randint(-limit, limit) for _ in range(TOKENS)] for _ in range(rows)]
    return SummaryPage(index, kscale, dots)


def sparse_tile(rng, d128=None, rows=None, cand=None, top_k=None, hoist=True, dot_bits=None):
    d128 = rng.randrange(2) if d128 is None else d128
    d = 128 if d128 else 64
    if rows is None:
        group = rng.choice([1, 1, 2, 4, 8, 16])
        rows = group * rng.randint(1, 16 // group)
    else:
        group = rng.choice([g for g in (1, 2, 4, 8, 16) if rows % g == 0])
    tokens = rows // group
    cand = rng.randint(1, 70) if cand is None else cand
    top_k = rng.randint(1, 12) if top_k is None else top_k
    last = cand + rng.randint(0, 1)
    ctx_len = 16 * last + rng.randint(1, 16)
    causal = rng.randrange(2)
    row_pos = max(0, ctx_len - tokens - rng.randint(0, 3))
    qscale = [random_qscale(rng, d) for _ in range(rows)]
    selected = rng.sample(range(cand), min(top_k, cand))
    pages = [random_page(rng, 16 * page, rows, d, 19) for page in selected + list(range(cand, last + 1))]
    tile = Tile(rows, group, row_pos, ctx_len, 0, causal, d128, qscale, pages)
    bits = rng.randint(10, 24) if dot_bits is None else dot_bits
    k_low = rng.randint(104, 124)
    summaries = [summary_page(rng, j, rows, bits, k_exp=(k_low, k_low + 4)) for j in range(-(-cand // 16))]
    tile.score_phase = ScorePhase(cand, top_k, summaries, hoist)
    return tile


def case_scoring(rng):
    # Sparse tiles at both head sizes and every row count, with and without the next
    # tile's scoring phase ahead of the attention phase, among dense tiles
    tiles = [random_tile(rng, max_pages=3)]
    for index in range(14):
        tiles.append(sparse_tile(rng, rows=index % 16 + 1 if index < 10 else None, hoist=index % 3 != 0))
        if index % 5 == 4:
            tiles.append(random_tile(rng, max_pages=3))
    return tiles, False


def case_scoring_keys(rng):
    # Keys from exact scores S = dot / 16: the clamp at 32767 and -32768, the floor of
    # negative keys, ties between rows and between entries, rows all below zero, and
    # saturated scores of 2^23 - 1 from large scales
    edges = [(1 << 19) - 1, 1 << 19, (1 << 19) + 5, -(1 << 19), -(1 << 19) - 1, -(1 << 19) - 17, -1, -15,
             -16, -17, 0, 15, 16, 31, 32, 47, 1000, -1000, (1 << 20) + 3, -(1 << 21) + 1]
    tiles = []
    for rows in (1, 3, 8, 9, 16):
        tile = sparse_tile(rng, d128=rows % 2, rows=rows, cand=rng.choice([16, 23, 40, 48]), hoist=rows != 1)
        tile.qscale = [EXACT_QSCALE] * rows
        for spage in tile.score_phase.pages:
            spage.kscale = [EXACT_KSCALE] * TOKENS
            for row in range(rows):
                spage.dots[row] = [16 * rng.choice(edges) + rng.choice([0, 0, 7, 8, -8]) for _ in range(TOKENS)]
            if rows > 1:
                tie = rng.choice(edges)
                for row in rng.sample(range(rows), 2):
                    spage.dots[row][rng.randrange(TOKENS)] = 16 * tie
            for token in rng.sample(range(TOKENS), 3):
                for row in range(rows):
                    spage.dots[row][token] = -16 * rng.randint(1, 1 << 19)
        tiles.append(tile)
    for d128 in (0, 1):
        tile = sparse_tile(rng, d128=d128, rows=16, cand=33, dot_bits=24)
        tile.qscale = [(rng.randrange(1 << 15, 1 << 16), rng.randint(-30, 40)) for _ in range(16)]
        for spage in tile.score_phase.pages:
            spage.kscale = [bf16(0, rng.randint(100, 200), rng.randrange(128)) for _ in range(TOKENS)]
            spage.kscale[rng.randrange(TOKENS)] = 0x0000
        tiles.append(tile)
    return tiles, False


def case_scoring_abort(rng):
    # Scoring markers of tiles that never started, alone, back to back and between a
    # scoring phase and its attention phase, and phases closed early by a zeroed page
    # whose attention phase is a no_pages marker
    def aborted(pages_before):
        tile = sparse_tile(rng, cand=rng.randint(16 * pages_before + 1, 16 * pages_before + 40))
        phase = tile.score_phase
        phase.pages = phase.pages[:pages_before + 1]
        closing = phase.pages[-1]
        closing.abort = True
        closing.kscale = [0x0000] * TOKENS
        closing.dots = [[0] * TOKENS for _ in range(tile.rows)]
        tile.pages = []
        return tile

    tiles = [ScoreMarker(rng.randint(1, 32)), sparse_tile(rng), ScoreMarker(rng.randint(1, 32), hoist=True),
             sparse_tile(rng), aborted(0), random_tile(rng, max_pages=2), ScoreMarker(32), ScoreMarker(1),
             sparse_tile(rng, hoist=False), aborted(2), sparse_tile(rng), ScoreMarker(7, hoist=True),
             aborted(1), sparse_tile(rng), ScoreMarker(3)]
    return tiles, False


def case_score_rate(rng):
    # Forty summary pages of eight rows at D = 64, which the array computes in 32 cycles
    # each, so smax must take one every 32 cycles
    tile = sparse_tile(rng, d128=0, rows=8, cand=640, top_k=4)
    tile.group = 8
    return [tile], 32


CASES = {
    "scoring": case_scoring,
    "scoring_keys": case_scoring_keys,
    "scoring_abort": case_scoring_abort,
    "score_rate": case_score_rate,
    "fp8": case_fp8,
    "random": case_random,
    "growth": case_growth,
    "plateau": case_plateau,
    "zero_scales": case_zero_scales,
    "masks": case_masks,
    "empty_tiles": case_empty_tiles,
    "saturation": case_saturation,
    "long": case_long,
    "rate": case_rate,
    "tile_rate": case_tile_rate,
    "score_floor": case_score_floor,
    "combined_dot": case_combined_dot,
    "dot_extremes": case_dot_extremes,
}


# Reference run and file output

def masked_row(tile, row, key_pos):
    position = tile.row_pos + row // tile.group
    flags = []
    for token in range(TOKENS):
        key = key_pos + token
        flags.append(key >= tile.ctx_len or (tile.causal and key > position)
                     or (tile.window != 0 and key + tile.window <= position))
    return flags


def hex_line(value, width):
    return f"{value:0{(width + 3) // 4}x}"


def emit_scores(files, stats, tile, tile_number, page_count, rng):
    """Commands, score rows and expected candidates of a scoring phase. Its commands carry
    a context and masks under which a softmax page would see no key, and V scales and
    token exponents that must not be read."""
    phase = tile.score_phase
    qbuf = tile_number & 1
    for index, spage in enumerate(phase.pages):
        bank = page_count & 1
        slot = page_count % SLOTS
        page_count += 1
        last_page = index == len(phase.pages) - 1
        files["cmd"].append(hex_line(smax_cmd(slot, tile.d128, 0, bank, qbuf, tile.rows, tile.group, 0,
                                              256 * spage.index, 1, rng.choice([0, 3]), 1, int(index == 0),
                                              int(last_page), 0, score=1, score_abort=int(spage.abort),
                                              cand=phase.cand, top_k=phase.top_k), CMD_BITS))
        kline = sum(bits << (16 * t) for t, bits in enumerate(spage.kscale))
        files["page"].append(hex_line((rng.getrandbits(256) << 256) | kline, 512))
        files["ptile"].append(hex_line(tile_number, 8))
        files["exp"].append(hex_line(rng.getrandbits(128), 128))
        for row in range(MAX_ROWS):
            files["pexp"].append(hex_line(0, 143))
            if row >= tile.rows:
                files["score"].append(hex_line(0, TOKENS * DOT_BITS))
                continue
            dots = spage.dots[row]
            assert all(abs(dot) < 1 << 25 for dot in dots), dots
            files["score"].append(hex_line(sum(signed_bits(dot, DOT_BITS) << (DOT_BITS * t)
                                               for t, dot in enumerate(dots)), TOKENS * DOT_BITS))
        for token in range(TOKENS):
            column = [spage.dots[row][token] for row in range(tile.rows)]
            key = summary_key(column, tile.qscale, spage.kscale[token])
            model = [nm.score(dot, qm, qe, spage.kscale[token]) for dot, (qm, qe) in zip(column, tile.qscale)]
            assert key == max(-(1 << 15), min((1 << 15) - 1, max(model) >> 4)), (key, model)
            logical = 16 * spage.index + token
            keep = logical < phase.cand
            files["cand"].append(hex_line(cand_line(key, logical, keep, last_page and token == TOKENS - 1,
                                                    spage.abort, phase.top_k), CAND_BITS))
            stats["key_high"] += key == (1 << 15) - 1
            stats["key_low"] += key == -(1 << 15)
            stats["key_negative"] += key < 0
            stats["dropped"] += not keep
        stats["score_pages"] += 1
        stats["aborted_pages"] += spage.abort
    return page_count


def emit(name, items, rate, out_dir, rng):
    out = out_dir / name
    out.mkdir(parents=True, exist_ok=True)
    files = {key: [] for key in ("cmd", "page", "exp", "score", "qscale", "pexp", "rowexp", "norm", "acc",
                                 "cand", "ptile")}
    expect = {}
    done_qids = []
    stats = {key: 0 for key in ("clear", "grow", "rescale", "same", "half", "idle", "saturated", "left_shift",
                                "p255", "empty_rows", "unstarted_rows", "no_page_tiles", "inf", "flushed",
                                "lse_split", "fp8_rows", "score_pages", "aborted_pages", "score_markers",
                                "key_high", "key_low", "key_negative", "dropped")}
    tiles = [item for item in items if isinstance(item, Tile)]
    tile_number = {id(tile): index for index, tile in enumerate(tiles)}

    page_count = 0
    small_tiles = 0
    out_base = 0x10_0000_0000
    lse_base = 0x20_0000_0fc0
    qid = 0
    desc_tiles = 0

    # One descriptor per three tiles, so desc_end markers land between tiles
    for tile_index, tile in enumerate(tiles):
        if desc_tiles == 2 or tile_index == len(tiles) - 1:
            tile.desc_end = True
            desc_tiles = 0
        else:
            desc_tiles += 1

    for tile in tiles:
        for row in range(MAX_ROWS):
            qm, qe = tile.qscale[row] if row < tile.rows else (0, 0)
            files["qscale"].append(hex_line(pack([(16, signed_bits(qe, 16)), (16, qm)]), 32))

    for kind, tile in program(items):
        if kind == "M":
            stats["score_markers"] += 1
            files["cmd"].append(hex_line(smax_cmd(0, rng.randrange(2), 0, rng.randrange(2), rng.randrange(2),
                                                  rng.randint(1, 16), 1, 0, 0, 0, 0, 0, 1, 1, 1, score=1,
                                                  score_abort=1, top_k=tile.top_k), CMD_BITS))
            files["cand"].append(hex_line(cand_line(0, 0, False, True, True, tile.top_k, marker=True), CAND_BITS))
            continue
        tile_index = tile_number[id(tile)]
        qbuf = tile_index & 1
        if kind == "S":
            page_count = emit_scores(files, stats, tile, tile_index, page_count, rng)
            continue
        d = 128 if tile.d128 else 64
        rows = tile.rows
        states = [nm.new_row_state() for _ in range(rows)]
        accs = [[0] * d for _ in range(rows)]

        if not tile.pages:
            stats["no_page_tiles"] += 1
            files["cmd"].append(hex_line(smax_cmd(0, tile.d128, 0, 0, qbuf, rows, tile.group, tile.row_pos, 0,
                                                  tile.ctx_len, tile.window, tile.causal, 1, 1, 1), CMD_BITS))
        for index, page in enumerate(tile.pages):
            bank = page_count & 1
            slot = page_count % SLOTS
            page_count += 1
            files["cmd"].append(hex_line(smax_cmd(slot, tile.d128, int(page.fp8), bank, qbuf, rows, tile.group,
                                                  tile.row_pos, page.key_pos, tile.ctx_len, tile.window,
                                                  tile.causal, int(index == 0), int(index == len(tile.pages) - 1),
                                                  0), CMD_BITS))
            kline = sum(bits << (16 * t) for t, bits in enumerate(page.kscale))
            vline = sum(bits << (16 * t) for t, bits in enumerate(page.vscale))
            files["page"].append(hex_line((vline << 256) | kline, 512))
            files["ptile"].append(hex_line(tile_index, 8))
            # The slot's exponent entries. Those of an INT8 page are noise that must not be used.
            if page.fp8:
                k_entries, v_entries = page.k_et, page.v_et
            else:
                k_entries = [rng.randrange(16) for _ in range(TOKENS)]
                v_entries = [rng.randrange(16) for _ in range(TOKENS)]
            files["exp"].append(hex_line(sum(et << (4 * t) for t, et in enumerate(k_entries + v_entries)), 128))
            for row in range(MAX_ROWS):
                if row >= rows:
                    files["score"].append(hex_line(0, TOKENS * DOT_BITS))
                    files["pexp"].append(hex_line(0, 143))
                    continue
                dots = page.dots[row]
                assert all(abs(dot) < 1 << (DOT_BITS - 1) for dot in dots), dots
                files["score"].append(hex_line(sum(signed_bits(dot, DOT_BITS) << (DOT_BITS * t)
                                                   for t, dot in enumerate(dots)), TOKENS * DOT_BITS))
                qm, qe = tile.qscale[row]
                masked = masked_row(tile, row, page.key_pos)
                scores = [fp8_score(dot, qm, qe, page.kscale[t], page.k_et[t]) for t, dot in enumerate(dots)]
                weights = fp8_weights(states[row], scores, masked, page.vscale, page.v_et)
                if page.fp8:
                    stats["fp8_rows"] += 1
                else:
                    # INT8 pages take the reference model, which the FP8 functions must match
                    model_scores = [nm.score(dot, qm, qe, page.kscale[t]) for t, dot in enumerate(dots)]
                    assert model_scores == scores, (model_scores, scores)
                    model_weights = nm.smax_page(states[row], model_scores, masked, page.vscale)
                    assert repr(model_weights) == repr(weights), (model_weights, weights)
                p_list, control, states[row] = weights
                files["pexp"].append(hex_line(p_row(p_list, control), 143))
                stats["saturated"] += sum(abs(score) == nm.SCORE_MAX for score in scores)
                stats["left_shift"] += sum(qe + ((bits >> 7) & 0xFF) - 128 >= 0 and (bits >> 7) & 0xFF
                                           and dot != 0 for bits, dot in zip(page.kscale, dots))
                stats["p255"] += p_list.count(255)
                if not any(p_list):
                    stats["idle"] += 1
                elif control["clear"]:
                    stats["clear"] += 1
                elif control["part_shift"] > 0:
                    stats["grow"] += 1
                elif control["old_shift"] > 0 and control["part_shift"] == 0:
                    stats["rescale"] += 1
                elif control["old_shift"] == 1:
                    stats["half"] += 1
                else:
                    stats["same"] += 1
                for j in range(d):
                    part = sum(p_list[t] * page.values[t][j] for t in range(TOKENS))
                    accs[row][j] = nm.acc_update(accs[row][j], part, control["clear"],
                                                 control["old_shift"], control["part_shift"])

        for row in range(MAX_ROWS):
            state = states[row] if row < rows else nm.new_row_state()
            files["rowexp"].append(hex_line(row_state(state), 82))

        # Accumulator file as bmb_mac leaves it for this tile
        acc_full = int(rows * d > 1024)
        acc_half = 0
        if not acc_full:
            acc_half = small_tiles & 1
            small_tiles += 1
        base = 0 if acc_full else acc_half * ACC_HALF_WORDS
        words = [0] * 64
        for row in range(rows):
            for block in range(d // 32):
                word = sum((accs[row][block * 32 + i] & 0xFFFFFFFF) << (32 * i) for i in range(32))
                words[base + row * (d // 32) + block] = word
        files["acc"].extend(hex_line(word, 1024) for word in words)

        out_addr = out_base
        lse_addr = lse_base
        out_base += rows * 2 * d + 32 * rng.randrange(4)
        lse_base += 4 * rows
        files["norm"].append(hex_line(norm_cmd(0, qid, rows, tile.d128, out_addr, lse_addr, acc_half,
                                               acc_full, int(not tile.pages)), 93))
        if (lse_addr & 0xFFF) + 4 * rows > 0x1000:
            stats["lse_split"] += 1
        for row in range(rows):
            values, lse = nm.norm_row(accs[row], states[row])
            stats["empty_rows"] += not states[row].started_m
            stats["unstarted_rows"] += states[row].started_m and not states[row].started_a
            stats["inf"] += sum(bits & 0x7FFF == 0x7F80 for bits in values)
            stats["flushed"] += sum(bits == 0 and acc != 0 for bits, acc in zip(values, accs[row]))
            for j, bits in enumerate(values):
                put_bytes(expect, out_addr + row * 2 * d + 2 * j, bits, 2, qid)
            put_bytes(expect, lse_addr + 4 * row, lse, 4, qid)
        if tile.desc_end:
            files["norm"].append(hex_line(norm_cmd(1, qid, 1, 0, 0, 0, 0, 0, 0), 93))
            done_qids.append(qid)
            qid = (qid + 1) & 15

    for key, lines in files.items():
        (out / f"{key}.hex").write_text("\n".join(lines) + "\n" if lines else "0\n")
    with open(out / "wexp.hex", "w") as handle:
        for addr, owner in sorted(expect):
            data, mask = expect[(addr, owner)]
            handle.write(f"{addr:010x} {data:064x} {mask:08x} {owner:x}\n")
    (out / "done.hex").write_text("".join(f"{q:x}\n" for q in done_qids) or "0\n")
    meta = [("CMDS", len(files["cmd"])), ("PAGES", page_count), ("TILES", len(tiles)),
            ("NORMS", len(files["norm"])), ("BEATS", len(expect)), ("DONES", len(done_qids)),
            ("CANDS", len(files["cand"])), ("RATE", int(bool(rate))),
            ("RATE_CYCLES", 64 if rate is True else int(rate))]
    (out / "meta.txt").write_text("".join(f"{key} {value}\n" for key, value in meta))
    return stats


def put_bytes(expect, addr, value, count, qid):
    """Expected bytes by (beat address, qid), since one LSE beat can serve two descriptors."""
    for offset in range(count):
        byte_addr = addr + offset
        beat = byte_addr & ~31
        lane = byte_addr & 31
        assert all(not (mask >> lane) & 1 for (other, _), (_, mask) in expect.items() if other == beat), \
            hex(byte_addr)
        data, mask = expect.get((beat, qid), (0, 0))
        data |= ((value >> (8 * offset)) & 0xFF) << (8 * lane)
        mask |= 1 << lane
        expect[(beat, qid)] = (data, mask)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=0x5A17)
    parser.add_argument("--case", action="append", choices=sorted(CASES))
    args = parser.parse_args()
    names = args.case or sorted(CASES)
    args.out_dir.mkdir(parents=True, exist_ok=True)
    (args.out_dir / "cases.txt").write_text("".join(f"{name}\n" for name in names))
    for name in names:
        rng = random.Random(f"{args.seed}:{name}")
        items, rate = CASES[name](rng)
        stats = emit(name, items, rate, args.out_dir, rng)
        tiles = [item for item in items if isinstance(item, Tile)]
        pages = sum(len(tile.pages) for tile in tiles)
        summary = " ".join(f"{key}={value}" for key, value in stats.items())
        print(f"{name}: {len(tiles)} tiles, {pages} pages, control {summary}")


if __name__ == "__main__":
    main()
