"""Transaction-level reference model of the Bamburgh-ATTN engine."""
from collections import Counter
from dataclasses import dataclass, field

import numpy as np

import bmb_numerics as nm

PAGE_TOKENS = 16
MAX_CONTEXT = 32768
MAX_GROUP = 16
MAX_ROWS = 16
DESC_BYTES = 64
CPL_BYTES = 32
BEAT = 32
CHUNK = 4096
BT_BEAT_PAGES = 8
BT_LINE_PAGES = 16
WALK_LINES = 4

ST_OK = 0
ST_MALFORMED = 1
ST_PAGE_RANGE = 2
ST_READ_ERROR = 3
ST_WRITE_ERROR = 4
ST_ABORTED = 5
ST_PAGE_ALIAS = 6
ERR_FETCH = 8
ERR_CPL = 9
STATUS_NAMES = ["OK", "MALFORMED", "PAGE_RANGE", "READ_ERROR", "WRITE_ERROR", "ABORTED", "PAGE_ALIAS"]
STOP_STATUSES = {ST_PAGE_RANGE, ST_READ_ERROR, ST_WRITE_ERROR, ST_ABORTED, ST_PAGE_ALIAS}

RESP_SLVERR = 2
RESP_DECERR = 3

FLAG_D128 = 0x01
FLAG_CAUSAL = 0x02
FLAG_KV_FORMAT_SHIFT = 2
FLAG_KV_FORMAT = 0x0C
FLAG_SUMMARY = 0x10
FLAG_RESERVED = 0xE0
KV_INT8 = 0
KV_FP8 = 1
KV_INT4 = 2
KV_FORMATS = (KV_INT8, KV_FP8, KV_INT4)
SIDE_BYTES = 64
INT4_SIDE_BYTES = 128
SUBSCALE_K = 64
SUBSCALE_V = 96
TOPK_MAX = 32
SUMMARY_ENTRIES = 16

# name, byte offset, width in bytes
DESC_FIELDS = [
    ("seq_id", 0, 2),
    ("flags", 2, 1),
    ("group", 3, 1),
    ("q_count", 4, 2),
    ("app_count", 6, 2),
    ("q_pos", 8, 4),
    ("ctx_len", 12, 4),
    ("window", 16, 2),
    ("top_k", 18, 1),
    ("local", 19, 1),
    ("pool_pages", 20, 4),
    ("q_ptr", 24, 5),
    ("out_ptr", 29, 5),
    ("lse_ptr", 34, 5),
    ("bt_ptr", 39, 5),
    ("kv_base", 44, 5),
    ("scale_base", 49, 5),
    ("app_ptr", 54, 5),
    ("sum_bt_ptr", 59, 5),
]


class Memory:
    """Sparse byte-addressed memory held in 4 KB chunks."""

    def __init__(self):
        self.chunks = {}

    def copy(self):
        other = Memory()
        other.chunks = {key: bytearray(value) for key, value in self.chunks.items()}
        return other

    def read(self, addr, length):
        out = bytearray()
        while length > 0:
            base = addr & ~(CHUNK - 1)
            offset = addr - base
            take = min(length, CHUNK - offset)
            chunk = self.chunks.get(base)
            out += chunk[offset:offset + take] if chunk is not None else bytes(take)
            addr += take
            length -= take
        return bytes(out)

    def write(self, addr, data):
        pos = 0
        while pos < len(data):
            base = addr & ~(CHUNK - 1)
            offset = addr - base
            take = min(len(data) - pos, CHUNK - offset)
            chunk = self.chunks.setdefault(base, bytearray(CHUNK))
            chunk[offset:offset + take] = data[pos:pos + take]
            addr += take
            pos += take

    def read_u32(self, addr):
        return int.from_bytes(self.read(addr, 4), "little")

    def read_u16s(self, addr, count):
        return np.frombuffer(self.read(addr, 2 * count), dtype="<u2").tolist()

    def read_i8s(self, addr, count):
        return np.frombuffer(self.read(addr, count), dtype=np.int8).astype(np.int64)

    def beats(self):
        """Yields (address, 32 bytes) of every beat that is not all zero, in address order."""
        for base in sorted(self.chunks):
            chunk = self.chunks[base]
            for offset in range(0, CHUNK, BEAT):
                beat = chunk[offset:offset + BEAT]
                if any(beat):
                    yield base + offset, bytes(beat)


class WriteLog:
    """Bytes written by the engine, per beat, with the final value and a byte mask."""

    def __init__(self):
        self.beats = {}
        self.conflicts = []

    def write(self, addr, data, loose=False):
        for i, value in enumerate(data):
            byte_addr = addr + i
            beat_addr = byte_addr & ~(BEAT - 1)
            lane = byte_addr - beat_addr
            entry = self.beats.setdefault(beat_addr, [bytearray(BEAT), 0])
            if entry[1] >> lane & 1 and entry[0][lane] != value and not loose:
                self.conflicts.append(byte_addr)
            entry[0][lane] = value
            entry[1] |= 1 << lane


def decode_descriptor(raw):
    desc = {}
    for name, offset, width in DESC_FIELDS:
        desc[name] = int.from_bytes(raw[offset:offset + width], "little")
    return desc


def encode_descriptor(desc):
    raw = bytearray(DESC_BYTES)
    for name, offset, width in DESC_FIELDS:
        raw[offset:offset + width] = (desc.get(name, 0) & ((1 << (8 * width)) - 1)).to_bytes(width, "little")
    return bytes(raw)


def kv_format(desc):
    return (desc["flags"] & FLAG_KV_FORMAT) >> FLAG_KV_FORMAT_SHIFT


def is_int4(desc):
    return kv_format(desc) == KV_INT4


def page_bytes(desc, d):
    """Bytes of one page of K and V rows."""
    return 16 * d if is_int4(desc) else 32 * d


def side_bytes(desc):
    """Bytes of one page's side-table entry."""
    return INT4_SIDE_BYTES if is_int4(desc) else SIDE_BYTES


def same_page_mask(desc, d):
    """Page-number bits that tell pages apart in 40-bit memory, as the pending table keys them."""
    return (1 << (40 - (page_bytes(desc, d).bit_length() - 1))) - 1


def is_malformed(desc):
    if desc["flags"] & FLAG_RESERVED or kv_format(desc) not in KV_FORMATS:
        return True
    if desc["group"] == 0 or desc["group"] > MAX_GROUP:
        return True
    if desc["ctx_len"] == 0 or desc["ctx_len"] > MAX_CONTEXT:
        return True
    if desc["app_count"] > desc["ctx_len"]:
        return True
    for name in ("q_ptr", "out_ptr", "lse_ptr", "bt_ptr", "app_ptr"):
        if desc[name] % 32:
            return True
    if sparse_malformed(desc):
        return True
    return desc["kv_base"] % 4096 != 0 or desc["scale_base"] % side_bytes(desc) != 0


def has_summary(desc):
    return bool(desc["flags"] & FLAG_SUMMARY)


def sparse_malformed(desc):
    top_k = desc.get("top_k", 0)
    if top_k > TOPK_MAX:
        return True
    if top_k and (not has_summary(desc) or desc["window"] != 0 or desc.get("local", 0) == 0):
        return True
    return has_summary(desc) and desc.get("sum_bt_ptr", 0) % 32 != 0


def tile_page_range(desc, first_token, last_token):
    """Logical pages a tile reads, as a range (possibly empty)."""
    causal = bool(desc["flags"] & FLAG_CAUSAL)
    window = desc["window"]
    p_first = desc["q_pos"] + first_token
    p_last = desc["q_pos"] + last_token
    t_lo = max(0, p_first - window + 1) if window > 0 else 0
    t_hi = min(desc["ctx_len"] - 1, p_last if causal else desc["ctx_len"] - 1)
    if t_lo > t_hi:
        return range(0)
    return range(t_lo >> 4, (t_hi >> 4) + 1)


def key_masked(desc, key_pos, query_pos):
    if key_pos >= desc["ctx_len"]:
        return True
    if desc["flags"] & FLAG_CAUSAL and key_pos > query_pos:
        return True
    return desc["window"] != 0 and key_pos + desc["window"] <= query_pos


# Sparse selection

@dataclass
class Selection:
    """Scoring result of one tile of a sparse descriptor."""
    candidates: int
    last: int
    # physical page of each summary page read, None when its table entry is out of range
    summary_pages: list = field(default_factory=list)
    # key of each candidate page, None when its summary page is out of range
    keys: list = field(default_factory=list)
    selected: list = field(default_factory=list)
    # a candidate's largest score lies beyond the key range
    saturated: bool = False

    @property
    def tie(self):
        """The last selected key equals the best key left out, so page order decides between them."""
        ranked = rank_pages(self.keys)
        count = len(self.selected)
        return 0 < count < len(ranked) and self.keys[ranked[count - 1]] == self.keys[ranked[count]]

    @property
    def window(self):
        return range(self.candidates, self.last + 1)

    @property
    def pages(self):
        """Attention page order: selected pages by rank, then the window in page order."""
        return list(self.selected) + list(self.window)


def sparse_span(desc, first_token, last_token):
    """Candidate count c and last page of a tile of a sparse descriptor."""
    ctx = desc["ctx_len"]
    p_first = desc["q_pos"] + first_token
    end = (min(p_first, ctx - 1) if desc["flags"] & FLAG_CAUSAL else ctx - 1) >> 4
    candidates = max(0, end - desc["local"] + 1)
    return candidates, tile_page_range(desc, first_token, last_token)[-1]


def summary_entry(mem, desc, index):
    return mem.read_u32(desc["sum_bt_ptr"] + 4 * index)


def summary_slot(desc, d, page, slot):
    """Addresses of the summary row and its BF16 scale at a slot of a summary page."""
    row = desc["kv_base"] + page_bytes(desc, d) * page + d * slot
    return row % (1 << 40), (desc["scale_base"] + side_bytes(desc) * page + 2 * slot) % (1 << 40)


def summary_maxima(q_int, q_scale, rows, scales):
    """Largest score of each summary row over the query rows, the row scored as an INT8 K token."""
    dots = q_int @ rows.T
    return [max(nm.score(int(dots[r, t]), qm, qe, scales[t]) for r, (qm, qe) in enumerate(q_scale)) for t in range(rows.shape[0])]


def summary_keys(q_int, q_scale, rows, scales):
    return [nm.score_key(best) for best in summary_maxima(q_int, q_scale, rows, scales)]


def rank_pages(keys):
    """Candidates by key, largest first, lower page first among equal keys."""
    return sorted((page for page, key in enumerate(keys) if key is not None), key=lambda page: (-keys[page], page))


def select_pages(mem, desc, d, q_int, q_scale, first_token, last_token):
    candidates, last = sparse_span(desc, first_token, last_token)
    sel = Selection(candidates, last)
    for index in range(-(-candidates // SUMMARY_ENTRIES)):
        count = min(SUMMARY_ENTRIES, candidates - SUMMARY_ENTRIES * index)
        page = summary_entry(mem, desc, index)
        if page >= desc["pool_pages"]:
            sel.summary_pages.append(None)
            sel.keys += [None] * count
            continue
        sel.summary_pages.append(page)
        row, scale = summary_slot(desc, d, page, 0)
        rows = mem.read_i8s(row, SUMMARY_ENTRIES * d).reshape(SUMMARY_ENTRIES, d)[:count]
        maxima = summary_maxima(q_int, q_scale, rows, mem.read_u16s(scale, SUMMARY_ENTRIES)[:count])
        sel.keys += [nm.score_key(best) for best in maxima]
        sel.saturated |= any(nm.key_saturates(best) for best in maxima)
    sel.selected = rank_pages(sel.keys)[:min(desc["top_k"], candidates)]
    return sel


def tile_queries(mem, desc, d, first_token, last_token):
    """Quantized query rows of a tile, in residual units, and their (QM, QE)."""
    group = desc["group"]
    rows = group * (last_token - first_token + 1)
    row0 = first_token * group
    q_int = np.zeros((rows, d), dtype=np.int64)
    q_scale = []
    for r in range(rows):
        bits = mem.read_u16s(desc["q_ptr"] + (row0 + r) * 2 * d, d)
        values, scale = nm.quantize_row(bits, d, True)
        q_int[r] = values
        q_scale.append(scale)
    return q_int, q_scale


def completed_pages(desc):
    """Logical pages whose last token the descriptor appends, each taking a summary row when SUMMARY is set."""
    if not has_summary(desc) or desc["app_count"] == 0:
        return range(0)
    return range((desc["ctx_len"] - desc["app_count"]) >> 4, desc["ctx_len"] >> 4)


def summary_source(desc, d, index):
    return desc["app_ptr"] + 4 * d * desc["app_count"] + 2 * d * index


def summary_writes(mem, desc, d):
    """(address, bytes) of the summary appends, rows quantized as INT8 K rows, pages out of range skipped."""
    for index, logical in enumerate(completed_pages(desc)):
        page = summary_entry(mem, desc, logical // SUMMARY_ENTRIES)
        if page >= desc["pool_pages"]:
            continue
        q_list, scale = nm.quantize_row(mem.read_u16s(summary_source(desc, d, index), d), d, False)
        row, scale_addr = summary_slot(desc, d, page, logical % SUMMARY_ENTRIES)
        yield row, np.array(q_list, dtype=np.int8).tobytes()
        yield scale_addr, scale.to_bytes(2, "little")


def _rshr_array(values, shift):
    if shift <= 0:
        return values
    if shift >= 64:
        return np.zeros_like(values)
    return (values + (1 << (shift - 1))) >> shift


FP8_K_DECODE = np.array(nm.fp8_decode_table(nm.K_DECODE_SHIFT), dtype=np.int64)
FP8_V_DECODE = np.array(nm.fp8_decode_table(nm.V_DECODE_SHIFT), dtype=np.int64)
FP8_EFF = np.array([nm.fp8_eff(byte) for byte in range(256)], dtype=np.int64)


def decode_fp8_rows(rows, table, bias):
    """16 x D bytes of an FP8 page half -> (decoded rows, per-token exponent adds Et - bias)."""
    et = FP8_EFF[rows].max(axis=1)
    return table[et[:, None], rows], et - bias


def decode_int4_rows(rows, block, d):
    """16 packed INT4 rows and their 32-byte sub-scale block -> 16 x D integer operands g x q."""
    raw = np.frombuffer(rows, dtype=np.uint8).astype(np.int64).reshape(16, d // 2)
    q = np.stack([raw & 15, raw >> 4], axis=2).reshape(16, d)
    q = np.where(q >= 8, q - 16, q)
    nibbles = np.frombuffer(block, dtype=np.uint8).astype(np.int64)
    nibbles = np.stack([nibbles & 15, nibbles >> 4], axis=1).reshape(-1)
    groups = d // nm.INT4_GROUP
    g = nibbles[:16 * groups].reshape(16, groups)
    return q * np.repeat(g, nm.INT4_GROUP, axis=1)


def acc_update_row(old, part, control):
    """Vector form of bmb_numerics.acc_update for one row of int64 values."""
    base = np.zeros_like(old) if control["clear"] else _rshr_array(old, control["old_shift"])
    shift = control["part_shift"]
    shifted = part << shift if shift >= 0 else _rshr_array(part, -shift)
    return np.clip(base + shifted, -nm.ACC_MAX, nm.ACC_MAX)


@dataclass
class TileRecord:
    desc_index: int
    tile: int
    rows: int
    logical_pages: list
    physical_pages: list
    selection: Selection = None


@dataclass
class Footprint:
    """What one descriptor reads and writes if nothing stops it, at beat granularity."""
    index: int
    seq: int
    malformed: bool
    reads_sure: set = field(default_factory=set)
    reads_maybe: set = field(default_factory=set)
    writes: set = field(default_factory=set)
    kv: Counter = field(default_factory=Counter)
    bt_extent: int = 0
    range_sure: bool = False
    alias_sure: bool = False
    alias_maybe: bool = False
    walk_jobs: list = field(default_factory=list)
    bt_beats: tuple = (0, 0)
    forbid: list = field(default_factory=list)
    regions: list = field(default_factory=list)
    slots: list = field(default_factory=list)
    app_source: tuple = (0, 0)
    pages: set = field(default_factory=set)
    # summary-table walk jobs, the summary pages they need, and the table extent and beat bounds
    sum_jobs: list = field(default_factory=list)
    sum_needed: set = field(default_factory=set)
    sum_extent: int = 0
    sum_bt_beats: tuple = (0, 0)
    # the last tile scores candidates, so its attention phase may wait while the next descriptor starts
    holds_last: bool = False
    bt_most: int = 0
    sum_bt_most: int = 0


@dataclass
class Faults:
    """Injected error responses, keyed by beat address: (resp, count), count 0 for every access."""
    reads: dict = field(default_factory=dict)
    writes: dict = field(default_factory=dict)
    fetch_index: int = -1
    cpl_index: int = -1
    # cycle at the ports of the error response of a fault whose release the host plans
    taken: dict = field(default_factory=dict)

    def read_hit(self, beats):
        return any(b in self.reads for b in beats)

    def write_hit(self, beats):
        return any(b in self.writes for b in beats)

    def taken_at(self, beats, table):
        cycles = [self.taken[b] for b in beats if b in table and b in self.taken]
        return min(cycles) if cycles else None


@dataclass
class HostAction:
    """One host step: the records known in when it runs and the RING_TAIL in force."""
    kind: str
    arg: int
    records: int
    tail: int
    refused: bool = False
    once: bool = False
    # the ABORT is written while the sequence's first faulting read is outstanding, so it reaches
    # every posted descriptor of the sequence before any error response does
    ahead: bool = False


@dataclass
class HostPlan:
    actions: list = field(default_factory=list)
    first_tail: int = 0
    posted_records: list = field(default_factory=list)


@dataclass
class ModelResult:
    writes: WriteLog = field(default_factory=WriteLog)
    status: list = field(default_factory=list)
    status_sets: list = field(default_factory=list)
    reach: list = field(default_factory=list)
    descriptors: list = field(default_factory=list)
    footprints: list = field(default_factory=list)
    desc_writes: list = field(default_factory=list)
    tiles: list = field(default_factory=list)
    page_reads: Counter = field(default_factory=Counter)
    scale_reads: Counter = field(default_factory=Counter)
    bt_extent: dict = field(default_factory=dict)
    errors: list = field(default_factory=list)
    error_certain: bool = False
    trace: list = field(default_factory=list)


# How far an abort from outside the descriptor reaches it
REACH_NONE = 0
REACH_MAYBE = 1
REACH_QUEUED = 2
REACH_FETCHED = 3


def beats_of(addr, size):
    first = addr & ~(BEAT - 1)
    return set(range(first, addr + size, BEAT)) if size > 0 else set()


def footprint(mem, index, desc):
    """Reads and writes of one descriptor from its fields and the block table, without the arithmetic."""
    fp = Footprint(index, desc["seq_id"], is_malformed(desc))
    if fp.malformed:
        return fp
    d = 128 if desc["flags"] & FLAG_D128 else 64
    ctx_pages = -(-desc["ctx_len"] // PAGE_TOKENS)
    fp.bt_extent = 4 * ctx_pages

    def entry(logical):
        return mem.read_u32(desc["bt_ptr"] + 4 * logical)

    def bad(logical):
        return entry(logical) >= desc["pool_pages"]

    int4 = is_int4(desc)
    kv_bytes = page_bytes(desc, d)
    side = side_bytes(desc)
    row = d // 2 if int4 else d
    sub = d // 64

    def page_addr(page):
        return (desc["kv_base"] + kv_bytes * page) % (1 << 40), (desc["scale_base"] + side * page) % (1 << 40)

    needed = set()

    # appends
    app_pos = desc["ctx_len"] - desc["app_count"]
    fp.app_source = (desc["app_ptr"], 4 * d * desc["app_count"] + 2 * d * len(completed_pages(desc)))
    fp.reads_sure |= beats_of(*fp.app_source)
    for i in range(desc["app_count"]):
        pos = app_pos + i
        needed.add(pos >> 4)
        if bad(pos >> 4):
            continue
        base, scales = page_addr(entry(pos >> 4))
        slot = pos & 15
        pieces = [(base + slot * row, row), (base + 16 * row + slot * row, row), (scales + 2 * slot, 2),
                  (scales + 32 + 2 * slot, 2)]
        if int4:
            pieces += [(scales + SUBSCALE_K + slot * sub, sub), (scales + SUBSCALE_V + slot * sub, sub)]
        for addr, size in pieces:
            fp.writes |= beats_of(addr, size)
        fp.slots += pieces
        fp.regions += pieces
        fp.pages.add(base)

    # The first bad or repeated entry of the append range, in logical order, decides
    if desc["app_count"]:
        first = app_pos >> 4
        job = range(first, ((desc["ctx_len"] - 1) >> 4) + 1)
        fp.walk_jobs.append(job)
        # Entries that address the same memory share the limit of 16 tokens with writes outstanding
        same = same_page_mask(desc, d)
        tokens = Counter()
        for logical in job:
            if bad(logical):
                break
            if logical > first and entry(logical) == entry(logical - 1):
                fp.alias_sure = True
                break
            lo = max(app_pos, PAGE_TOKENS * logical)
            hi = min(desc["ctx_len"], PAGE_TOKENS * logical + PAGE_TOKENS)
            tokens[entry(logical) & same] += hi - lo
            fp.alias_maybe |= tokens[entry(logical) & same] > PAGE_TOKENS

    # tiles
    per_tile = MAX_ROWS // desc["group"]
    token = 0
    while token < desc["q_count"]:
        last = min(desc["q_count"], token + per_tile) - 1
        rows = desc["group"] * (last - token + 1)
        row0 = desc["group"] * token
        fp.reads_sure |= beats_of(desc["q_ptr"] + 2 * d * row0, 2 * d * rows)
        pages = tile_page_range(desc, token, last)
        maybe = False
        if desc["top_k"]:
            scored = len(fp.sum_jobs)
            pages, maybe = sparse_footprint(mem, fp, desc, d, token, last)
            fp.holds_last = last + 1 == desc["q_count"] and len(fp.sum_jobs) > scored
        elif pages:
            fp.walk_jobs.append(pages)
        for logical in pages:
            needed.add(logical)
            if bad(logical):
                continue
            base, scales = page_addr(entry(logical))
            fp.kv[(base, kv_bytes)] += 1
            fp.kv[(scales, side)] += 1
            (fp.reads_maybe if maybe else fp.reads_sure).update(beats_of(base, kv_bytes) | beats_of(scales, side))
            fp.pages.add(base)
        fp.writes |= beats_of(desc["out_ptr"] + 2 * d * row0, 2 * d * rows)
        fp.writes |= beats_of(desc["lse_ptr"] + 4 * row0, 4 * rows)
        fp.regions += [(desc["out_ptr"] + 2 * d * row0, 2 * d * rows), (desc["lse_ptr"] + 4 * row0, 4 * rows)]
        token = last + 1

    # Block table: beats of needed entries are read and the rest of the context may be. Only the
    # entries of pages the descriptor reads or appends to are range-checked.
    for logical in range(ctx_pages):
        beat = (desc["bt_ptr"] + 4 * logical) & ~(BEAT - 1)
        (fp.reads_sure if logical in needed else fp.reads_maybe).add(beat)
        if bad(logical):
            fp.range_sure |= logical in needed
            base, scales = page_addr(entry(logical))
            fp.forbid += [(base, kv_bytes), (scales, side)]
    summary_table_footprint(mem, fp, desc, d)
    fp.reads_maybe -= fp.reads_sure
    fp.range_sure &= not fp.alias_sure

    # The walker reads each beat of the jobs once while they fit in its lines, and otherwise at
    # least once and at most once per job that needs it
    job_beats = [{logical // BT_BEAT_PAGES for logical in job} for job in fp.walk_jobs]
    lines = {logical // BT_LINE_PAGES for job in fp.walk_jobs for logical in job}
    # Summary-table lines share the walker's four lines with the block table's
    lines |= {("summary", index // BT_LINE_PAGES) for job in fp.sum_jobs for index in job}
    least = len(set().union(*job_beats))
    fp.bt_most = sum(len(beats) for beats in job_beats)
    fp.bt_beats = (least, least if len(lines) <= WALK_LINES else fp.bt_most)
    sum_beats = [{index // BT_BEAT_PAGES for index in job} for job in fp.sum_jobs]
    least = len(set().union(*sum_beats))
    fp.sum_bt_most = sum(len(beats) for beats in sum_beats)
    fp.sum_bt_beats = (least, least if len(lines) <= WALK_LINES else fp.sum_bt_most)
    return fp


def sparse_footprint(mem, fp, desc, d, first_token, last_token):
    """Summary reads and walk jobs of one tile of a sparse descriptor, and its attention pages.

    The selection is taken from the summaries in memory when the descriptor runs. When a summary
    page is out of range the tile stops in its scoring phase, so its pages are only possible reads."""
    q_int, q_scale = tile_queries(mem, desc, d, first_token, last_token)
    sel = select_pages(mem, desc, d, q_int, q_scale, first_token, last_token)
    if not sel.candidates:
        fp.walk_jobs.append(sel.window)
        return sel.window, False
    fp.sum_jobs.append(range(len(sel.summary_pages)))
    for index, page in enumerate(sel.summary_pages):
        fp.sum_needed.add(index)
        if page is None:
            continue
        row, scale = summary_slot(desc, d, page, 0)
        fp.kv[(row, SUMMARY_ENTRIES * d)] += 1
        fp.kv[(scale, BEAT)] += 1
        fp.reads_sure |= beats_of(row, SUMMARY_ENTRIES * d) | beats_of(scale, BEAT)
        fp.pages.add(row)
    fp.walk_jobs += [range(page, page + 1) for page in sel.selected] + [sel.window]
    return sel.pages, None in sel.summary_pages


def summary_table_footprint(mem, fp, desc, d):
    """Summary appends, summary-table beats and out-of-range summary pages of a descriptor."""
    if not has_summary(desc):
        return
    appended = completed_pages(desc)
    if appended:
        fp.sum_jobs.append(range(appended[0] // SUMMARY_ENTRIES, appended[-1] // SUMMARY_ENTRIES + 1))
    for logical in appended:
        index = logical // SUMMARY_ENTRIES
        fp.sum_needed.add(index)
        page = summary_entry(mem, desc, index)
        if page >= desc["pool_pages"]:
            continue
        row, scale = summary_slot(desc, d, page, logical % SUMMARY_ENTRIES)
        pieces = [(row, d), (scale, 2)]
        for addr, size in pieces:
            fp.writes |= beats_of(addr, size)
        fp.slots += pieces
        fp.regions += pieces
        fp.pages.add(summary_slot(desc, d, page, 0)[0])
    for index in sorted(fp.sum_needed):
        fp.reads_sure.add((desc["sum_bt_ptr"] + 4 * index) & ~(BEAT - 1))
        page = summary_entry(mem, desc, index)
        if page >= desc["pool_pages"]:
            fp.range_sure = True
            row, scale = summary_slot(desc, d, page, 0)
            fp.forbid += [(row, SUMMARY_ENTRIES * d), (scale, BEAT)]
    if fp.sum_needed:
        fp.sum_extent = 4 * (max(fp.sum_needed) + 1)


def footprints(mem, descs):
    """Footprints in ring order. A sparse tile's pages depend on the summaries, so each descriptor sees
    the summary appends of the ones before it and its own."""
    if not any(has_summary(desc) for desc in descs):
        return [footprint(mem, index, desc) for index, desc in enumerate(descs)]
    scratch = mem.copy()
    out = []
    for index, desc in enumerate(descs):
        if has_summary(desc) and not is_malformed(desc):
            for addr, data in summary_writes(scratch, desc, 128 if desc["flags"] & FLAG_D128 else 64):
                scratch.write(addr, data)
        out.append(footprint(scratch, index, desc))

    # A held last attention phase and the next descriptor of another sequence walk in turn, and each may
    # take the other's walker lines, so both get only the bound of one read per job
    for index, fp in enumerate(out[:-1]):
        after = out[index + 1]
        if fp.holds_last and not after.malformed and after.seq != fp.seq:
            for item in (fp, after):
                item.bt_beats = (item.bt_beats[0], item.bt_most)
                item.sum_bt_beats = (item.sum_bt_beats[0], item.sum_bt_most)
    return out


def decide(footprints, faults, plan):
    """Status sets of every descriptor in ring order, and the error events ERR_STATUS may record."""
    sets = []
    reaches = []
    errors = []
    certain = False

    # Host aborts and clears per sequence with their place in the plan, and the earlier descriptors
    # of each sequence. An abort counts from the first action equal to it.
    first_place = {}
    aborts = {}
    clears = {}
    for place, action in enumerate(plan.actions):
        key = (action.kind, action.arg, action.records, action.tail, action.refused, action.once)
        first_place.setdefault(key, place)
        if action.kind == "abort" and not action.refused:
            aborts.setdefault(action.arg, []).append((first_place[key], action))
        if action.kind == "clear":
            clears.setdefault(action.arg, []).append((place, action))
    earlier = {}

    for k, fp in enumerate(footprints):
        if fp.malformed:
            sets.append({ST_MALFORMED})
            reaches.append(REACH_NONE)
            continue

        events = []
        if fp.range_sure:
            events.append((ST_PAGE_RANGE, True))
        if fp.alias_sure:
            events.append((ST_PAGE_ALIAS, True))
        elif fp.alias_maybe:
            events.append((ST_PAGE_ALIAS, False))
        if faults.read_hit(fp.reads_sure):
            events.append((ST_READ_ERROR, True))
        elif faults.read_hit(fp.reads_maybe):
            events.append((ST_READ_ERROR, False))
        if faults.write_hit(fp.writes):
            events.append((ST_WRITE_ERROR, True))

        # A read and a write error taken in planned cycles: the first one stops the
        # descriptor, and the read in the same cycle
        read_at = faults.taken_at(fp.reads_sure, faults.reads)
        write_at = faults.taken_at(fp.writes, faults.writes)
        if read_at is not None and write_at is not None:
            later = ST_WRITE_ERROR if read_at <= write_at else ST_READ_ERROR
            events = [event for event in events if event[0] != later]

        reach = REACH_NONE
        seq_clears = clears.get(fp.seq, [])
        for place, action in aborts.get(fp.seq, []):
            cleared = any(c_place > place and c.tail <= k for c_place, c in seq_clears)
            if cleared or k < action.records:
                continue
            reach = max(reach, REACH_FETCHED if k >= action.tail else REACH_MAYBE)
        posted = plan.posted_records[k] if k < len(plan.posted_records) else 0
        start = max((c.tail for _, c in seq_clears if c.tail <= k), default=0)
        same = earlier.setdefault(fp.seq, [])
        for j in same:
            other = footprints[j]
            if j < start or other.malformed:
                continue
            if ST_OK not in sets[j]:
                reach = max(reach, REACH_FETCHED if j < posted else REACH_QUEUED)
            elif len(sets[j]) > 1:
                reach = max(reach, REACH_MAYBE)

        own = {status for status, _ in events}
        if not any(sure for _, sure in events):
            own.add(ST_OK)
        if any(a.ahead and a.records <= k < a.tail for _, a in aborts.get(fp.seq, [])):
            sets.append({ST_ABORTED})
            reaches.append(REACH_QUEUED)
            same.append(k)
            continue
        if reach == REACH_FETCHED:
            status = {ST_ABORTED}
        elif reach == REACH_QUEUED:
            status = (own - {ST_OK}) | {ST_ABORTED}
        elif reach == REACH_MAYBE:
            status = own | {ST_ABORTED}
        else:
            status = own
            certain |= any(sure for _, sure in events)
        if reach != REACH_FETCHED:
            errors += [(code, fp.seq, k) for code, _ in events]
        sets.append(status)
        reaches.append(reach)
        same.append(k)
    return sets, reaches, errors, certain


class Engine:
    """Runs descriptors from a ring against a memory, in ring order."""

    def __init__(self, memory, trace=False):
        self.mem = memory
        self.result = ModelResult()
        self.keep_trace = trace
        self.log = None
        self.loose = False

    # Bytes of a descriptor that cannot complete OK take any value, so they conflict with nothing
    def write(self, addr, data):
        self.mem.write(addr, data)
        self.result.writes.write(addr, data, self.loose)
        if self.log is not None:
            self.log.write(addr, data, self.loose)

    def run_ring(self, ring_base, ndesc, cpl_base, ring_size=None, cpl_size=None, faults=None, plan=None, raws=None):
        ring_mask = (ring_size or 1 << 16) - 1
        cpl_mask = (cpl_size or 1 << 16) - 1
        faults = faults or Faults()
        plan = plan or HostPlan(first_tail=ndesc)
        # In a ring smaller than the case the descriptors share entries, and the host passes them in order
        if raws is None:
            raws = [self.mem.read(ring_base + DESC_BYTES * (index & ring_mask), DESC_BYTES) for index in range(ndesc)]
        descs = [decode_descriptor(raw) for raw in raws]
        fps = footprints(self.mem, descs)
        sets, reaches, errors, certain = decide(fps, faults, plan)
        self.result.footprints = fps
        self.result.status_sets = sets
        self.result.reach = reaches
        self.result.errors = errors
        if faults.fetch_index >= 0:
            self.result.errors.append((ERR_FETCH, 0, faults.fetch_index))
            certain = True
        if faults.cpl_index >= 0:
            self.result.errors.append((ERR_CPL, descs[faults.cpl_index]["seq_id"], faults.cpl_index))
            certain = True
        self.result.error_certain = certain

        for index, desc in enumerate(descs):
            status = min(sets[index])
            self.log = WriteLog()
            self.loose = ST_OK not in sets[index]
            if reaches[index] != REACH_FETCHED:
                self.run_descriptor(index, desc, numerics=ST_OK in sets[index])
            else:
                self.result.descriptors.append(desc)
            self.result.desc_writes.append(self.log)
            self.log = None
            self.loose = False
            self.result.status.append(status)
            record = bytearray(CPL_BYTES)
            record[0:2] = desc["seq_id"].to_bytes(2, "little")
            record[2] = status
            record[4:8] = (index & ring_mask).to_bytes(4, "little")
            self.write(cpl_base + CPL_BYTES * (index & cpl_mask), bytes(record))
        return self.result

    def run_descriptor(self, index, desc, numerics=True):
        """Appends every token with a valid page, then runs the tiles when the descriptor can complete OK."""
        self.result.descriptors.append(desc)
        if is_malformed(desc):
            return ST_MALFORMED
        desc = dict(desc, d=128 if desc["flags"] & FLAG_D128 else 64, fp8=kv_format(desc) == KV_FP8, int4=is_int4(desc))
        self.append(desc)
        for addr, data in summary_writes(self.mem, desc, desc["d"]):
            self.write(addr, data)
        if not numerics:
            return ST_ABORTED
        token = 0
        tile = 0
        per_tile = MAX_ROWS // desc["group"]
        while token < desc["q_count"]:
            last = min(desc["q_count"], token + per_tile) - 1
            self.run_tile(index, tile, desc, token, last)
            token = last + 1
            tile += 1
        return ST_OK

    # Block table and pages

    def translate(self, desc, logical):
        bt = desc["bt_ptr"]
        extent = self.result.bt_extent.get(bt, 0)
        self.result.bt_extent[bt] = max(extent, 4 * (logical + 1))
        page = self.mem.read_u32(bt + 4 * logical)
        if page >= desc["pool_pages"]:
            raise ValueError(f"page {page} out of range in descriptor seq {desc['seq_id']}")
        return page

    def page_base(self, desc, page):
        return desc["kv_base"] + page * page_bytes(desc, desc["d"])

    def scale_base(self, desc, page):
        return desc["scale_base"] + side_bytes(desc) * page

    def score_summaries(self, desc, q_int, q_scale, first_token, last_token):
        """Selection of a sparse tile, with the reads of its summary pages. Without candidates it is a dense tile."""
        d = desc["d"]
        sel = select_pages(self.mem, desc, d, q_int, q_scale, first_token, last_token)
        for page in sel.summary_pages:
            if page is None:
                raise ValueError(f"summary page out of range in descriptor seq {desc['seq_id']}")
            row, scale = summary_slot(desc, d, page, 0)
            self.result.page_reads[(row, SUMMARY_ENTRIES * d)] += 1
            self.result.scale_reads[(scale, BEAT)] += 1
        return sel

    # Append

    def append(self, desc):
        d = desc["d"]
        app_pos = desc["ctx_len"] - desc["app_count"]
        for i in range(desc["app_count"]):
            pos = app_pos + i
            if self.mem.read_u32(desc["bt_ptr"] + 4 * (pos >> 4)) >= desc["pool_pages"]:
                continue
            page = self.translate(desc, pos >> 4)
            slot = pos & 15
            src = desc["app_ptr"] + i * 4 * d
            k_src = self.mem.read_u16s(src, d)
            v_src = self.mem.read_u16s(src + 2 * d, d)
            base = self.page_base(desc, page)
            scales = self.scale_base(desc, page)
            if desc["int4"]:
                k_q, k_sub, k_scale = nm.quantize_int4_row(k_src, d)
                v_q, v_sub, v_scale = nm.quantize_int4_row(v_src, d)
                row = d // 2
                self.write(base + slot * row, nm.pack_int4(k_q))
                self.write(base + 16 * row + slot * row, nm.pack_int4(v_q))
                self.write(scales + 2 * slot, k_scale.to_bytes(2, "little"))
                self.write(scales + 32 + 2 * slot, v_scale.to_bytes(2, "little"))
                self.write(scales + SUBSCALE_K + slot * d // 64, nm.pack_subscales(k_sub))
                self.write(scales + SUBSCALE_V + slot * d // 64, nm.pack_subscales(v_sub))
                continue
            if desc["fp8"]:
                k_bytes, k_scale = nm.quantize_fp8_row(k_src, d)
                v_bytes, v_scale = nm.quantize_fp8_row(v_src, d)
                k_row = bytes(k_bytes)
                v_row = bytes(v_bytes)
            else:
                k_q, k_scale = nm.quantize_row(k_src, d, False)
                v_q, v_scale = nm.quantize_row(v_src, d, False)
                k_row = np.array(k_q, dtype=np.int8).tobytes()
                v_row = np.array(v_q, dtype=np.int8).tobytes()
            self.write(base + slot * d, k_row)
            self.write(base + 16 * d + slot * d, v_row)
            self.write(scales + 2 * slot, k_scale.to_bytes(2, "little"))
            self.write(scales + 32 + 2 * slot, v_scale.to_bytes(2, "little"))

    # Tile

    def run_tile(self, index, tile, desc, first_token, last_token):
        d = desc["d"]
        group = desc["group"]
        rows = group * (last_token - first_token + 1)
        row0 = first_token * group

        q_int, q_scale = tile_queries(self.mem, desc, d, first_token, last_token)
        query_pos = [desc["q_pos"] + first_token + r // group for r in range(rows)]

        states = [nm.new_row_state() for _ in range(rows)]
        acc = np.zeros((rows, d), dtype=np.int64)
        pages = tile_page_range(desc, first_token, last_token)
        selection = None
        if desc["top_k"]:
            selection = self.score_summaries(desc, q_int, q_scale, first_token, last_token)
            pages = selection.pages
        physical = []
        for logical in pages:
            page = self.translate(desc, logical)
            physical.append(page)
            base = self.page_base(desc, page)
            scales = self.scale_base(desc, page)
            self.result.page_reads[(base, page_bytes(desc, d))] += 1
            self.result.scale_reads[(scales, side_bytes(desc))] += 1

            k_scale = self.mem.read_u16s(scales, 16)
            v_scale = self.mem.read_u16s(scales + 32, 16)
            if desc["int4"]:
                k_int = decode_int4_rows(self.mem.read(base, 8 * d), self.mem.read(scales + SUBSCALE_K, 32), d)
                v_int = decode_int4_rows(self.mem.read(base + 8 * d, 8 * d), self.mem.read(scales + SUBSCALE_V, 32), d)
                k_add = [0] * 16
                v_add = [0] * 16
            elif desc["fp8"]:
                raw = np.frombuffer(self.mem.read(base, 32 * d), dtype=np.uint8).astype(np.int64).reshape(32, d)
                k_int, k_add = decode_fp8_rows(raw[:16], FP8_K_DECODE, nm.K_EXP_BIAS)
                v_int, v_add = decode_fp8_rows(raw[16:], FP8_V_DECODE, nm.V_EXP_BIAS)
                k_add = k_add.tolist()
                v_add = v_add.tolist()
            else:
                k_int = self.mem.read_i8s(base, 16 * d).reshape(16, d)
                v_int = self.mem.read_i8s(base + 16 * d, 16 * d).reshape(16, d)
                k_add = [0] * 16
                v_add = [0] * 16
            dots = q_int @ k_int.T
            p_rows = np.zeros((rows, 16), dtype=np.int64)
            controls = []
            for r in range(rows):
                qm, qe = q_scale[r]
                scores = [nm.score(int(dots[r, t]), qm, qe, k_scale[t], k_add[t]) for t in range(16)]
                masked = [key_masked(desc, logical * 16 + t, query_pos[r]) for t in range(16)]
                p_list, control, states[r] = nm.smax_page(states[r], scores, masked, v_scale, v_add)
                p_rows[r] = p_list
                controls.append(control)
                if self.keep_trace:
                    self.result.trace.append(dict(desc=index, tile=tile, page=logical, row=r,
                                                  scores=scores, masked=masked, p=p_list,
                                                  control=dict(control)))
            partial = p_rows @ v_int
            for r in range(rows):
                acc[r] = acc_update_row(acc[r], partial[r], controls[r])

        self.result.tiles.append(TileRecord(index, tile, rows, list(pages), physical, selection))

        # Normalize and write
        for r in range(rows):
            out_bits, lse = nm.norm_row([int(a) for a in acc[r]], states[r])
            row = row0 + r
            self.write(desc["out_ptr"] + row * 2 * d, np.array(out_bits, dtype="<u2").tobytes())
            self.write(desc["lse_ptr"] + 4 * row, lse.to_bytes(4, "little"))


def run(memory, ring_base, ndesc, cpl_base, ring_size=None, cpl_size=None, trace=False, faults=None, plan=None, raws=None):
    """Runs NDESC descriptors from the ring on memory (modified in place) and returns a ModelResult."""
    engine = Engine(memory, trace)
    return engine.run_ring(ring_base, ndesc, cpl_base, ring_size, cpl_size, faults, plan, raws)
