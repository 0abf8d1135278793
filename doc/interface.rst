Interface
=========

Bamburgh-ATTN is one block on one clock. The host writes descriptors into a ring in
memory and programs the ring through APB registers. The engine fetches each
descriptor, appends the new tokens to the paged KV cache, computes the attention of the
query rows against the context, writes the outputs and log-sum-exp values, and writes a
completion record into a second ring. All data moves through one AXI4 read master and
one AXI4 write master.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Engine clock, 400 MHz target, also the APB and AXI clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB control
   * - ``i_paddr``
     - in
     - 12
     - APB byte address of a 32-bit register
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
   * - ``o_prdata``
     - out
     - 32
     - APB read data
   * - ``o_pready``
     - out
     - 1
     - High in the access phase when out of reset (no wait states), low in reset
   * - ``o_pslverr``
     - out
     - 1
     - Access to an unmapped offset, or an ABORT refused because the aborted set is
       full
   * - ``o_arvalid``, ``i_arready``
     - out, in
     - 1
     - AXI4 read address handshake
   * - ``o_arid``
     - out
     - 5
     - Read ID, 0 to 23
   * - ``o_araddr``
     - out
     - 40
     - Byte address, 32-byte aligned
   * - ``o_arlen``
     - out
     - 8
     - Beats minus one, at most 15
   * - ``o_arsize``, ``o_arburst``
     - out
     - 3, 2
     - Always 32 bytes (5) and INCR (1)
   * - ``i_rvalid``, ``o_rready``
     - in, out
     - 1
     - Read data handshake, ``o_rready`` is high whenever out of reset
   * - ``i_rid``, ``i_rdata``, ``i_rresp``, ``i_rlast``
     - in
     - 5, 256, 2, 1
     - Read data
   * - ``o_awvalid``, ``i_awready``
     - out, in
     - 1
     - AXI4 write address handshake
   * - ``o_awid``
     - out
     - 5
     - Always 0
   * - ``o_awaddr``, ``o_awlen``, ``o_awsize``, ``o_awburst``
     - out
     - 40, 8, 3, 2
     - As for reads
   * - ``o_wvalid``, ``i_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``o_wdata``, ``o_wstrb``, ``o_wlast``
     - out
     - 256, 32, 1
     - Write data and byte strobes
   * - ``i_bvalid``, ``o_bready``
     - in, out
     - 1
     - Write response handshake, ``o_bready`` is high whenever out of reset
   * - ``i_bid``, ``i_bresp``
     - in
     - 5, 2
     - Write response
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, the OR of ``INT_STATUS & INT_ENABLE``

AXI usage
---------

Every burst starts on a 32-byte boundary, has 1 to 16 beats of 32 bytes and never
crosses a 4 KB boundary. Reads use IDs 0 to 23 and never more than 24 reads are
outstanding. The read data of different IDs may return in any order and with their
beats interleaved. ``o_rready`` and ``o_bready`` stay high, because every read has its
landing place reserved before the address is issued. All writes use ID 0, so their
responses return in issue order. A burst's data is complete inside the engine before
its address or its first W beat is issued, so the W beats of a burst are sent without
gaps while ``i_wready`` is high. W bursts come in the order of their AWs, but neither
waits for the other, so a burst's first W beat can come before, with or after its AW.
A slave may hold ``i_awready`` until it sees ``o_wvalid``, or ``i_wready`` until it has
taken the AW.

Registers
---------

Registers are 32 bits wide at the byte offsets below. Fields not listed read as 0 and
ignore writes. Any other offset, an unaligned one included, is unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - VERSION
     - RO
     - 0x0001_0000
   * - 0x004
     - CTRL
     - RW
     - Bit 0 ENABLE. Descriptor fetch runs while it is 1. A 0 to 1 change sets
       RING_HEAD and CPL_TAIL to 0
   * - 0x008
     - STATUS
     - RO
     - Bit 0 IDLE (nothing queued, in flight or outstanding), bit 1 FETCH_STOPPED
       (a ring error stopped descriptor fetch, see Ring errors). Entries posted in the
       ring and not yet fetched count for IDLE while ENABLE is 1 and FETCH_STOPPED is 0
   * - 0x010
     - RING_BASE_LO
     - RW
     - Descriptor ring base bits 31:6, bits 5:0 read as 0
   * - 0x014
     - RING_BASE_HI
     - RW
     - Descriptor ring base bits 39:32 in bits 7:0
   * - 0x018
     - RING_SIZE
     - RW
     - Entries in the ring, a power of two from 2 to 65,536
   * - 0x01C
     - RING_TAIL
     - RW
     - Host producer index, the entry after the last one written
   * - 0x020
     - RING_HEAD
     - RO
     - Engine consumer index, the oldest entry that has not landed (see Aborted set).
       The host may rewrite every entry before it
   * - 0x024
     - CPL_BASE_LO
     - RW
     - Completion ring base bits 31:5, bits 4:0 read as 0
   * - 0x028
     - CPL_BASE_HI
     - RW
     - Completion ring base bits 39:32 in bits 7:0
   * - 0x02C
     - CPL_SIZE
     - RW
     - Records in the completion ring, a power of two from 2 to 65,536
   * - 0x030
     - CPL_HEAD
     - RW
     - Host consumer index of the completion ring
   * - 0x034
     - CPL_TAIL
     - RO
     - Engine producer index, the next record the engine writes
   * - 0x038
     - INT_STATUS
     - W1C
     - Bit 0 CPL (a record was written), bit 1 RING_ERR (a descriptor fetch or a
       completion-record write returned an error), bit 2 SEQ_ABORT (a record with
       status PAGE_RANGE, READ_ERROR, WRITE_ERROR, ABORTED or PAGE_ALIAS was written).
       An event that reaches the register in the cycle of the clearing write sets its
       bit
   * - 0x03C
     - INT_ENABLE
     - RW
     - Enables for the INT_STATUS bits
   * - 0x040
     - ERR_STATUS
     - RO, bit 31 W1C
     - Bit 31 VALID, bits 27:24 CODE, bits 15:0 SEQ_ID of the first error since
       VALID was last cleared. Writing 1 to bit 31 clears the record, after which
       every field reads 0
   * - 0x044
     - ABORT_SEQ
     - RW
     - Bits 15:0, the sequence that ABORT_CTRL acts on
   * - 0x048
     - ABORT_CTRL
     - RW
     - Write: bit 0 ABORT, bit 1 CLEAR. Read: bits 1:0 read 0, bit 8 PRESENT
       (ABORT_SEQ is in the aborted set), bit 9 FULL (the set holds 16 sequences),
       bits 20:16 COUNT (sequences in the set)
   * - 0x04C
     - ERR_INDEX
     - RO
     - Bits 15:0, the ring index that belongs to ERR_STATUS, 0 while VALID is 0

The descriptor ring is empty when RING_HEAD equals RING_TAIL, so the host keeps at most
RING_SIZE - 1 descriptors outstanding. The engine holds at most 16 descriptors at a time. A
descriptor is held from the read address of its fetch until the B response of its
completion record, so a fetch never makes a 17th, and a B response frees its entry for
fetches in later cycles only. The engine writes a record only while
(CPL_TAIL + 1) mod CPL_SIZE differs from CPL_HEAD, so a full completion ring stalls
retirement but loses nothing. Writes to RING_BASE, RING_SIZE, CPL_BASE and CPL_SIZE
are ignored while ENABLE is 1. The host clears ENABLE only when STATUS.IDLE is 1.

An event at the AXI ports reaches a register a few cycles after the port takes its R beat
or B response, and reads show it from the next cycle. Counted to the access phase of the
first read that shows it, the lag is 2 cycles for CPL_TAIL, ERR_STATUS and ERR_INDEX,
3 for INT_STATUS and STATUS, and one cycle more for ERR_STATUS, ERR_INDEX,
INT_STATUS.RING_ERR, STATUS.FETCH_STOPPED and STATUS.IDLE when the event is the last beat
of a descriptor fetch. RING_HEAD and ABORT_CTRL (PRESENT, FULL and COUNT) show a landing
or an error's entry into the aborted set from the next cycle, which is at the earliest 4
cycles after the descriptor's last fetch beat or 3 cycles after the error's event (see
Aborted set).

Descriptor
----------

A descriptor is 64 bytes at ring base + 64 x index. Fields are little-endian.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bytes
     - Field
     - Meaning
   * - 0-1
     - seq_id
     - Sequence and KV head the descriptor works on
   * - 2
     - flags
     - Bit 0 D128 (head dimension 128, else 64), bit 1 CAUSAL, bits 3:2 KV_FORMAT (0 INT8,
       1 FP8 E4M3, 2 INT4, 3 reserved), bit 4 SUMMARY (the sequence keeps page summaries),
       other bits 0
   * - 3
     - group
     - Query heads per KV head G, 1 to 16
   * - 4-5
     - q_count
     - Query tokens, 0 for an append-only descriptor
   * - 6-7
     - app_count
     - Tokens to append
   * - 8-11
     - q_pos
     - Position of the first query token
   * - 12-15
     - ctx_len
     - Context length after the append, 1 to 32,768
   * - 16-17
     - window
     - Sliding window W in tokens, 0 for none
   * - 18
     - top_k
     - Pages selected per tile, 0 for dense attention, 1 to 32 for sparse attention
   * - 19
     - local
     - Local window L in pages of a sparse descriptor, 1 to 255
   * - 20-23
     - pool_pages
     - Physical pages in the KV pool
   * - 24-28
     - q_ptr
     - BF16 query rows
   * - 29-33
     - out_ptr
     - BF16 output rows
   * - 34-38
     - lse_ptr
     - FP32 log-sum-exp values
   * - 39-43
     - bt_ptr
     - Block table
   * - 44-48
     - kv_base
     - KV pool base, 4 KB aligned
   * - 49-53
     - scale_base
     - Scale table base, 64-byte aligned, 128-byte aligned for INT4
   * - 54-58
     - app_ptr
     - BF16 K and V rows to append
   * - 59-63
     - sum_bt_ptr
     - Summary block table, read only when SUMMARY is set

Pointers are 40-bit byte addresses, 32-byte aligned unless the table says otherwise. A
descriptor is malformed when a reserved flag bit is set, KV_FORMAT is 3, G is 0 or above
16, ctx_len is 0 or above 32,768, app_count exceeds ctx_len, or a pointer is misaligned.
The alignment of scale_base depends on the format, so an INT4 descriptor whose
scale_base is 64-byte but not 128-byte aligned is malformed, and the same scale_base is
correct for INT8 or FP8. sum_bt_ptr is checked only when SUMMARY is set. A sparse
descriptor is also malformed when top_k is above 32, or when top_k is not 0 and SUMMARY
is clear, W is not 0 or L is 0. A dense or append-only descriptor may set SUMMARY, and
L is ignored when top_k is 0. A malformed descriptor reads and writes nothing and completes
with status MALFORMED.

The context holds positions 0 to ctx_len - 1, and the appended tokens take the last
app_count of them. Query token i sits at position q_pos + i, and its G query heads are
rows i x G to i x G + G - 1. A key at position t is visible to a query at position p
when t < ctx_len, when t <= p if CAUSAL is set, and when p - t < W if W is not 0. A query
position may lie beyond the context. A row with no visible key is empty.

The query tokens are cut into tiles of TQ = floor(16 / G) tokens in position order, and
the last tile takes the rest, so a tile has at most 16 rows. Row r of a tile is query
token r / G of the tile and head r mod G. For example G = 3 with q_count = 12 gives tiles
of 5, 5 and 2 tokens. Each tile reads its Q rows once. A dense tile's outputs do not
depend on the cut, but a sparse tile's selection does (Sparse page selection).

Memory layouts
--------------

For head dimension D, physical page P of an INT8 or FP8 pool takes 32 x D bytes at
kv_base + 32 x D x P. Its first half holds the K rows of its 16 tokens and the second
half the V rows, each row D bytes in the descriptor's KV_FORMAT (INT8, or FP8 E4M3 as
defined in Numerics). INT4 pages are half as large and have a larger scale entry, as
described under INT4 pages below.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Data
     - Address
     - Contents
   * - K row of token j of page P
     - kv_base + 32 D P + D j
     - D bytes
   * - V row of token j of page P
     - kv_base + 32 D P + 16 D + D j
     - D bytes
   * - Scale line of page P
     - scale_base + 64 P
     - 16 BF16 K scales (token j at byte 2j), then 16 BF16 V scales at byte 32 + 2j
   * - Block table entry of logical page L
     - bt_ptr + 4 L
     - 32-bit physical page number, table padded by the host to 32 bytes
   * - Query row r
     - q_ptr + 2 D r
     - D BF16
   * - Output row r
     - out_ptr + 2 D r
     - D BF16
   * - Log-sum-exp of row r
     - lse_ptr + 4 r
     - FP32, 0xFF80_0000 for an empty row
   * - K row of appended token i
     - app_ptr + 4 D i
     - D BF16
   * - V row of appended token i
     - app_ptr + 4 D i + 2 D
     - D BF16
   * - Completion record n
     - cpl_base + 32 n
     - 32 bytes, below

Token position t lives in logical page t / 16 and token slot t mod 16 of that page. The
numeric formats of the scales, outputs and log-sum-exp are given in the numerics
section of the design.

KV_FORMAT applies to every page a descriptor appends to or reads. INT8 and FP8 share the
page layout, block table and scale lines, and an element's value is its INT8 or E4M3
value times its token's K or V scale. The engine cannot tell the format of a page, so
the host must read a page with the format it was written in. A descriptor that reads an
INT8 page as FP8, or the other way round, completes OK with meaningless outputs. A
descriptor that reads an INT8 or FP8 page as INT4, or the other way round, also
completes OK with meaningless outputs, and it reads other addresses than the writer
wrote, because INT4 pages and side entries have other sizes. An E4M3 NaN byte in the
cache (0x7F or 0xFF) is data, not an error. It is read as 0 and the descriptor completes
with its usual status. The engine's own appends never write a NaN or a negative zero.

INT4 and INT8 or FP8 pages of one pool overlap in memory. With the same kv_base and D,
the data of INT4 page P lies in the first or second half of INT8 page P / 2, and with
the same scale_base the side entry of INT4 page P covers the scale lines of INT8 pages
2P and 2P + 1. The engine orders appends and reads by page number (see Ordering), not by
address, so it keeps no order between such overlapping pages of different formats.
A host that gives memory to a sequence of another format must first have the completion
records of every descriptor that used it.

The completion record is written as one beat with all strobes set.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bytes
     - Field
     - Meaning
   * - 0-1
     - seq_id
     - From the descriptor
   * - 2
     - status
     - Status code, below
   * - 3
     - flags
     - 0
   * - 4-7
     - ring_index
     - Ring index of the descriptor
   * - 8-31
     - reserved
     - 0

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - Completed
   * - 1
     - MALFORMED
     - Descriptor fields out of range, nothing done
   * - 2
     - PAGE_RANGE
     - A block-table entry was at or above pool_pages
   * - 3
     - READ_ERROR
     - A read of the descriptor returned an error response
   * - 4
     - WRITE_ERROR
     - A write of the descriptor returned an error response
   * - 5
     - ABORTED
     - Aborted by the host, or because its sequence was aborted
   * - 6
     - PAGE_ALIAS
     - The block table maps two logical pages of the append to one physical page

INT4 pages
----------

A descriptor with KV_FORMAT 2 keeps K and V as 4-bit two's complement integers q, two to
a byte. Element 2i of a row is the low nibble of byte i and element 2i + 1 the high
nibble. A row of D elements is cut into D / 32 groups of 32 consecutive elements (group c
holds elements 32c to 32c + 31), and each group has an unsigned 4-bit sub-scale g of 0
to 15. Each token keeps one BF16 K scale and one BF16 V scale s as in the other formats,
and an element's value is s x g x q.

Physical page P takes 16 x D bytes at kv_base + 16 x D x P, with the K rows of its 16
tokens first and the V rows after them. Its side entry takes 128 bytes at
scale_base + 128 x P and holds the token scales and both sub-scale blocks. Block tables,
pool_pages and PAGE_RANGE work as for INT8, and token position t is still token slot
t mod 16 of logical page t / 16.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Data
     - Address
     - Contents
   * - K row of token j of page P
     - kv_base + 16 D P + (D / 2) j
     - D / 2 bytes, element 2i in the low nibble of byte i
   * - V row of token j of page P
     - kv_base + 16 D P + 8 D + (D / 2) j
     - D / 2 bytes, as the K row
   * - Token scales of page P
     - scale_base + 128 P
     - 64 bytes laid out as the INT8 scale line, BF16 K scale of token j at byte 2j,
       V scale at byte 32 + 2j
   * - K sub-scale block of page P
     - scale_base + 128 P + 64
     - 32 bytes, sub-scale of group c of token j at nibble j D / 32 + c
   * - V sub-scale block of page P
     - scale_base + 128 P + 96
     - 32 bytes, as the K block

Nibble n of a sub-scale block is in byte n / 2 of the block, the low nibble when n is
even. At D = 64 the two groups of token j fill byte j (group 0 in the low nibble), and
bytes 16 to 31 of each block are unused. The engine never writes them and ignores them
when it reads. At D = 128 the four groups of token j fill bytes 2j and 2j + 1.

For example, at D = 128 element 70 of the V row of token 5 in page 3 is the low nibble
of byte 35 of that row, which starts at kv_base + 7,488. It is in group 2, which is
nibble 22 of the V block, the low nibble of byte 11 at scale_base + 491, and its
token's V scale is at scale_base + 426.

The engine forms g x q as an integer of -120 to 105 and loses nothing on the way to the
array. A nibble of 8 (q = -8) written by the host is legal and is read exactly, as
s x g x (-8), but the engine's own appends never write it. A group whose sub-scale is 0
reads as zeros whatever its nibbles hold. An append quantizes each row to a token scale,
D / 32 sub-scales and D elements as Numerics, INT4 encode, defines.

Each token that an INT8 or FP8 descriptor appends is written as four bursts, its K row,
its V row and their two scales. An INT4 token is written as six, with its two sub-scale
writes added. Each write other than the rows is one beat whose strobes select only the
token's own bytes, so the bytes of the other tokens in the side entry are never written.
For token j of page P:

.. list-table::
   :header-rows: 1
   :widths: 20 38 42

   * - Write
     - Address
     - Beats and strobes
   * - K row
     - kv_base + 16 D P + (D / 2) j
     - D / 64 beats, every strobe set
   * - V row
     - kv_base + 16 D P + 8 D + (D / 2) j
     - D / 64 beats, every strobe set
   * - K token scale
     - scale_base + 128 P
     - 1 beat, strobes of bytes 2j and 2j + 1
   * - V token scale
     - scale_base + 128 P + 32
     - 1 beat, strobes of bytes 2j and 2j + 1
   * - K sub-scales
     - scale_base + 128 P + 64
     - 1 beat, strobe of byte j (D = 64), or of bytes 2j and 2j + 1 (D = 128)
   * - V sub-scales
     - scale_base + 128 P + 96
     - 1 beat, strobe of byte j (D = 64), or of bytes 2j and 2j + 1 (D = 128)

The order of a token's six writes among themselves is not defined, and the rules of
Ordering apply to each of them. A read of an INT4 page reads its 16 x D data bytes and
its whole side entry, the sub-scale blocks included. An error response on any of these
reads is a READ_ERROR of the descriptor, and one on any of the six writes a WRITE_ERROR,
as Errors and abort describes.

Sparse page selection
---------------------

A descriptor with top_k above 0 is sparse. Each of its tiles attends to the top_k pages
of its context whose summaries score highest against the tile's queries, plus a local
window of the newest L pages, instead of to every page. The choice is part of this
specification, bit for bit, so the outputs of a sparse descriptor are as exact as those
of a dense one.

A sequence that uses selection keeps one summary row per full page of its context. The
host decides what the row is, for example the mean of the page's 16 K rows. The engine
stores, quantizes and scores it. Summary rows live in summary pages, which are ordinary
physical pages of the descriptor's pool. The summary block table at sum_bt_ptr lists
them as 32-bit page numbers, so summary page j, which holds the summaries of logical
pages 16j to 16j + 15, is physical page sum_bt[j]. Like the KV block table it must be
padded to 32 bytes. Summary pages are INT8 whatever KV_FORMAT says.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Data
     - Address
     - Contents
   * - Summary row of logical page L
     - kv_base + B x P + D x (L mod 16), with P = sum_bt[L / 16]
     - D INT8 bytes
   * - Scale of that row
     - scale_base + E x P + 2 x (L mod 16)
     - BF16, at the K scale position of token slot L mod 16

B is the page size of the pool, 32 x D for INT8 and FP8 and 16 x D for INT4, and E is
the side entry size, 64 or 128. So a summary row sits where the K row of token slot
L mod 16 would sit in an INT8 page, and the rest of the summary page and its side entry
is unused.

Tiles of a sparse descriptor are cut as for any descriptor (Descriptor). For a tile whose
first query token is at position p0, let e be the logical page of min(p0, ctx_len - 1)
when CAUSAL is set, and of ctx_len - 1 otherwise. The candidates are the logical pages 0
to c - 1, with c = max(0, e - L + 1). Every candidate is full and visible to every row of
the tile. The window is the pages from c to the last page that a row of the tile can see,
which is at least one page.

- When c is 0, the tile is dense: it reads pages 0 to its last as Numerics, Masks and
  page ranges, gives them.
- Otherwise the tile reads summary pages 0 to ceil(c / 16) - 1 and scores every candidate
  as Numerics, Page selection, defines. The selected pages are the first min(top_k, c)
  candidates in rank order. The tile then attends to its page list, the selected pages in
  rank order followed by the window pages in increasing order, with the usual masks.

For example, a decode step at position 4,095 with L = 2 and top_k = 32 has e = 255 and
c = 254. It reads summary pages 0 to 15 (254 candidates), selects 32 of pages 0 to 253,
and attends to those 32 pages and then to pages 254 and 255.

Each tile of a sparse descriptor reads each of its selected pages and window pages
exactly once, each of its summary pages exactly once (the 16 x D bytes of summary rows
and the 32 bytes of their scales), and no other page. A tile with c = 0 reads as a dense
tile.

A descriptor with SUMMARY set that appends tokens also appends summaries. Every appended
position p with p mod 16 = 15 completes logical page p / 16, and the payload brings that
page's BF16 summary row after the appended K and V rows, at
app_ptr + 4 x D x app_count + 2 x D x i for the i-th completed page in position order.
The engine quantizes the row as an INT8 K row (Numerics, Row quantizer) and writes it and
its scale to the summary page as two writes:

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Write
     - Address
     - Beats and strobes
   * - Summary row
     - kv_base + B x P + D x (L mod 16)
     - D / 32 beats, every strobe set
   * - Its scale
     - scale_base + E x P
     - 1 beat, strobes of bytes 2 (L mod 16) and 2 (L mod 16) + 1

A descriptor's summary writes come after its KV appends, and the rules of Ordering apply
to summary pages as to any page. So a summary page is read only after every summary write
to it by the same or an earlier descriptor has its B response, and a summary write waits
until the earlier descriptors of its sequence have read what they read. The host may
also write summary rows itself, in the same format. A summary page that is also a KV page
of the sequence, or that another sequence uses, is a host error that the engine does not
look for.

An error response on a summary page, on its scale beat or on a summary-table beat is a
READ_ERROR of the descriptor, one on a summary write is a WRITE_ERROR, and a summary-table
entry that the descriptor uses at or above pool_pages is PAGE_RANGE. The summary pages that
one descriptor's appends write are checked like the pages of its append range (Repeated
append pages), so a summary page whose entry equals that of the summary page before it
gives PAGE_ALIAS. Abort works as for any page.

Ordering
--------

Descriptors complete in ring order. A completion record is written only after every
output, log-sum-exp and append write of its descriptor has its B response, and records
are written in ring order.

Requests can meet on one address or resource in these cases:

- An append and a read of the same page. The read of a descriptor's page is issued only
  after every append write to that page by the same or an earlier descriptor has its B
  response, so a descriptor always reads its own appended tokens. For an INT4 page this
  covers all six writes of every such token, and the page's side-entry reads wait as its
  data reads do.
- An append and an earlier read of the same page. An append write of a descriptor is
  issued only after every page read of the earlier queued descriptors of the same
  sequence has returned its data, so a speculative rollback that rewrites a slot never
  changes what an earlier step reads.
- Two appends to one token slot. They are written in descriptor order and the later
  value stays.
- Two sequences on one page. Different sequences must never share a page, and the
  engine does not check it.
- An APB write to RING_TAIL or CPL_HEAD while the engine updates RING_HEAD or CPL_TAIL.
  These are separate registers with one writer each, so both take effect. The engine
  samples RING_TAIL and CPL_HEAD every cycle.
- A completion record and a host read of the completion ring. The host reads a record
  only after CPL_TAIL has moved past it, and CPL_TAIL moves only after the record's B
  response.
- Output buffers of different descriptors that overlap. Outputs are written in
  descriptor order, so the later descriptor's values stay.

Errors and abort
----------------

A descriptor is aborted by the first of these events that reaches it, and its
completion record carries the status of that event:

.. list-table::
   :header-rows: 1
   :widths: 44 16 40

   * - Event
     - Status
     - Descriptors aborted
   * - An error response (SLVERR or DECERR) to a read of the descriptor's work: a
       K or V page burst, a scale line, an INT4 sub-scale burst, Q rows, append source
       rows, block-table beats, or a summary page, its scales or summary-table beats
     - READ_ERROR
     - This one and every later one of its sequence
   * - An error response to a write of the descriptor: output rows, log-sum-exp
       values, appended K or V rows, their scales or their INT4 sub-scales, or appended
       summary rows and their scales
     - WRITE_ERROR
     - This one and every later one of its sequence
   * - A block-table or summary-table entry of a page that the descriptor appends to or
       reads is at or above pool_pages (other entries in the same block-table beats are not checked)
     - PAGE_RANGE
     - This one and every later one of its sequence
   * - A logical page of the append range has the same block-table entry as the logical
       page before it, or too many appended tokens wait on one page (see Repeated
       append pages)
     - PAGE_ALIAS
     - This one and every later one of its sequence
   * - The host writes ABORT for the sequence
     - ABORTED
     - Every queued descriptor of the sequence whose record has not been written
   * - The sequence is in the aborted set when the descriptor lands in the queue
       (see Aborted set), or an earlier descriptor of the sequence is aborted while
       this one is queued
     - ABORTED
     - This one

A malformed descriptor always completes with MALFORMED, and it aborts nothing.
"Later" means later in ring order. An abort never reaches an earlier descriptor of the
same sequence, so those complete as if nothing had happened. A descriptor that is
already aborted keeps its first status, whatever happens to it afterwards, and its
status is also fixed once its completion record has been issued. When several events
reach one descriptor in the same cycle, READ_ERROR wins over WRITE_ERROR, which wins over
PAGE_RANGE and PAGE_ALIAS, which win over ABORTED. An error reaches its descriptor one
cycle after its event as Abort latency defines it, and a host ABORT in its access phase.
For example, when the RLAST of a failing Q-row read is taken in the access phase of the
host's ABORT of its sequence, the descriptor completes with ABORTED and the error is not
recorded. With the RLAST one cycle earlier it completes with READ_ERROR and the error is
recorded. Descriptors of other sequences are never affected and stay bit-exact.

A descriptor that is aborted issues no further read or write of its own once the abort
has reached the read and write request paths (see Abort latency). Reads and writes that
were requested before then are issued, and their data is dropped. A request counts as
issued once the read or write master has taken it, so the reads in the read master's
address queue and the bursts already held in the write master's buffer can still appear
on AXI after the abort. So some of its output rows, log-sum-exp values and appended
tokens may have been written and the rest are not. The host must treat every output of
an aborted descriptor as unknown, and every token slot it appends to (K row, V row,
their two scales and, for INT4, the token's sub-scale bytes) as unknown until it
rewrites it. Nothing else in the page or its scale line or side entry is written. For a
PAGE_RANGE entry nothing is read from or written to any page for that entry, and no
page stands in for it. For PAGE_ALIAS found at a repeated page, no token of that page is
written. For PAGE_ALIAS found at the count limit, the chunks that were added to the page
before the failing one may have been written, and the rest are not. Block-table beats
whose read was requested before the abort reached the walker may still be read, but no
beat past the last page of the descriptor's context is ever read.

An aborted descriptor keeps its queue entry until every read it issued has returned
and every write it issued has its B response. Its completion record is then written in
ring order like any other. Every page within the context of an aborted descriptor is
read at most once per tile, and none beyond it.

Abort latency
~~~~~~~~~~~~~

An abort reaches the read and write request paths of every descriptor it aborts at most
8 cycles after its event. Cycle 0 is the cycle of the event:

- for a host ABORT, the APB access phase of the write that sets ABORT_CTRL.ABORT;
- for READ_ERROR, the cycle in which the last beat (RLAST) of the failing read burst is
  taken;
- for WRITE_ERROR, the cycle in which the failing B response is taken;
- for PAGE_RANGE and PAGE_ALIAS, the cycle in which the engine finds the bad entry or
  the full count, which comes before it requests anything for the failing page or chunk.

From cycle 8 on, no new read or write burst of an aborted descriptor is requested from
the read or write master. This holds for the descriptor that the event names and for
the later descriptors of its sequence. A burst that was requested before cycle 8 is
still issued when the master takes it, which can be many cycles later when the master
has no free read ID or no room in its write buffer.

Only a few such requests can be waiting in cycle 8, so what still appears on AXI is
bounded. On the read side, the block-table walker and the page and row reads can each
hold one request that the read master has not yet taken, and the read master holds at
most 2 reads in its address queue that it has taken but not yet issued on AR. A line
of block table that sits on two 4 KB pages is read as two 1-beat reads, and the walker
requests the second as soon as the first is taken, so the pair counts as requested with
its first read and the walker can add one read more. On the
write side, the output writer (output rows and log-sum-exp values) and the append writer
(appended rows and their scales) can each hold one burst request, and the write master
holds at most 64 beats of bursts that it has taken but not yet sent on W. A burst is
taken into the write master whole, before its address is issued. An append burst is one
K or V row (D / 32 beats, or D / 64 for INT4) or one scale or sub-scale beat, and any
other burst has at most 16 beats.
Descriptor fetches and completion records do not belong to a descriptor's own reads and
writes.

So from cycle 8 on, the descriptors that one event aborts have together at most 5 reads
accepted on AR and at most 64 + 16 + D / 32 write beats in bursts accepted on AW. For
example, when the host's ABORT access phase is in cycle 1,000, a scale-line read of a
D = 128 sequence can still be requested in cycle 1,007 and issued in cycle 1,040, but no
read or write of it is requested in cycle 1,008 or later, and from cycle 1,008 on at most
5 reads and 84 write beats of the sequence appear.

Block-table reads follow the same rule. A block-table read requested before cycle 8 is
still issued and its beats are read, although its line is no longer used. The two beats
of a line go as one 2-beat read, or as a pair of 1-beat reads when they sit on two 4 KB
pages, and only the reads and pairs already requested by cycle 8 are issued. No beat past
the last page of the descriptor's context is ever read.

Repeated append pages
~~~~~~~~~~~~~~~~~~~~~

The append range of a descriptor is the logical pages that hold its appended positions,
from (ctx_len - app_count) / 16 to (ctx_len - 1) / 16. It is empty when app_count is 0,
and then no append walk job is sent (ctx_len = 17 would otherwise give page 1). The engine
checks the pages in logical order as it reaches each one, before any token of that page is
written. A page whose entry is at or above pool_pages gives PAGE_RANGE. Otherwise, a page
after the first whose entry equals the entry of the page before it, compared on all 32
bits, gives PAGE_ALIAS. The first page that fails decides the status, and later pages are
not checked. An out-of-range page is never counted toward the limit below. When it would
also fail that limit in the same step, PAGE_RANGE wins.

For example, take app_count = 48 at positions 0 to 47, so pages 0 to 2 are appended to.
With entries 7, 7, 9 the status is PAGE_ALIAS, and positions 0 to 15 may have been
written to page 7. With entries 7, 7 and an out-of-range third entry it is still
PAGE_ALIAS, because page 1 fails first. With 7, an out-of-range entry and the same
entry again it is PAGE_RANGE.

Equal entries for logical pages that are not next to each other are also a host error,
and the engine does not check them. The tokens of both logical pages are then written
into the one physical page in position order. The engine can keep the writes of at most
16 tokens of one descriptor outstanding on one page. An append that would go past it
aborts the descriptor with PAGE_ALIAS there instead. Chunks of that page that were
accepted before it may already be written. Whether this happens depends on how fast
the earlier writes to that page complete, so with such a block table the descriptor can
complete with OK or with PAGE_ALIAS.

For this limit, entries count as one page when they agree in their low 29 bits at
D = 64, or in their low 28 bits at D = 128. INT4 pages are half as large, so for an INT4
descriptor the entries must agree in their low 30 bits at D = 64 and 29 bits at D = 128.
These are the entries that address the same memory within the 40-bit address space, so
the limit never fires for distinct pages. For example, at D = 64 entries 5 and 2^28 + 5
(with pool_pages above both) are two pages, and an append of 32 tokens across them
completes with OK however slowly the writes complete. For an INT4 descriptor at D = 64
the same holds for entries 5 and 2^29 + 5.

Aborted set
~~~~~~~~~~~

The engine keeps a set of up to 16 aborted sequences. A sequence enters the set when the
host writes ABORT for it or after an error event aborts one of its descriptors, and
leaves it only when the host writes CLEAR or on reset. While a sequence is in the set,
every well-formed descriptor of it that lands in the queue completes with ABORTED and
reads and writes nothing.

The host aborts a sequence by writing its seq_id to ABORT_SEQ and then 1 to
ABORT_CTRL.ABORT. This may happen at any time, also while pages of the sequence are in
flight. A write of ABORT for a sequence with nothing queued only enters it in the set.
A write of ABORT for a sequence already in the set changes nothing. If the set is full
and the sequence is not in it, the write is refused with PSLVERR and nothing changes.

The host clears a sequence by writing its seq_id to ABORT_SEQ and 1 to
ABORT_CTRL.CLEAR, normally after the records of its aborted descriptors have been
written and after it has rewritten any page that an aborted append may have touched.
Descriptors of the sequence that are already aborted stay aborted, and those that land
after the CLEAR run normally. A CLEAR for a sequence not in the set changes nothing. A
write with both bits set changes nothing.

An ABORT or CLEAR takes effect in the access phase of its APB write. A descriptor is
checked against the set when it lands in the queue. Descriptors land in ring order, at
most one a cycle, each from the third cycle after the last beat of its fetch is taken on
R, and none lands in the access phase of an APB access to ABORT_CTRL (a read or a write
at any offset from 0x048 to 0x04B). A descriptor that lands after an ABORT of its
sequence reads and writes nothing, and one that landed before it is aborted as a queued
one, to which Abort latency applies. For example, with the ABORT access phase in cycle
500, a descriptor whose last fetch beat is taken in cycle 497 or later lands in cycle
501 or later and reads and writes nothing, and one whose last fetch beat was taken in
cycle 496 or earlier may land by cycle 499 and be aborted as a queued one. A descriptor
whose last fetch beat is taken in one of the three cycles before the access phase of a
CLEAR, or later, lands after the CLEAR and runs normally.

An error event enters the sequence of its descriptor in the first cycle, from the second
cycle after the event, that has no landing and no ABORT_CTRL access phase. Until then a
descriptor of that sequence that lands is aborted as though the sequence were in the
set, and a host ABORT can take the last free entry first. For example, with 15 sequences
in the set, when a read of a descriptor of sequence Y returns SLVERR with its RLAST
taken 1 or 2 cycles before the access phase of an ABORT of sequence X, which is not in
the set, the ABORT is accepted, X takes the sixteenth entry and the descriptor of Y
waits for a CLEAR.

If an error event must enter a sequence into a full set, the descriptor that had the
error does not retire until the host has cleared a sequence and this one has entered the
set. Until then a descriptor of that sequence that lands is still aborted. Retirement is
in ring order, so completions stop until the host clears a sequence. ERR_STATUS and
ABORT_CTRL.FULL tell the host why.

Error record and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

ERR_STATUS and ERR_INDEX keep the first error after ERR_STATUS.VALID was cleared. Later
errors do not change them until the host writes 1 to ERR_STATUS bit 31. An error reaches
the record one cycle after its event as Abort latency defines it, a CPL_ERROR one cycle
after its B response and a FETCH_ERROR two cycles after its RLAST. An error that reaches
the record in the cycle of that write is recorded. For example, when the RLAST of a
failing Q-row read is taken in cycle 1,000 and the access phase of the clear is in cycle
1,001, ERR_STATUS reads VALID with READ_ERROR after the clear. Of several errors that
reach the record in one cycle, a FETCH_ERROR is recorded, else a CPL_ERROR, else the
error of the earliest descriptor in ring order, with the status order above for one
descriptor. So when the RLAST of a failing read and the failing B response of a write of
the same descriptor are taken in one cycle, ERR_STATUS records READ_ERROR and the
descriptor completes with READ_ERROR. An error that reaches a descriptor already aborted
is not recorded, and a CPL_ERROR is recorded whatever the status of its record.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - CODE
     - Error
     - SEQ_ID and ERR_INDEX
   * - 2
     - PAGE_RANGE
     - The descriptor's seq_id and ring index
   * - 3
     - READ_ERROR
     - The descriptor's seq_id and ring index
   * - 4
     - WRITE_ERROR
     - The descriptor's seq_id and ring index
   * - 6
     - PAGE_ALIAS
     - The descriptor's seq_id and ring index
   * - 8
     - FETCH_ERROR, a descriptor read returned an error
     - SEQ_ID 0 and the ring index of the descriptor that failed
   * - 9
     - CPL_ERROR, a completion-record write returned an error
     - The seq_id and ring index of the descriptor whose record failed

Host aborts, descriptors aborted because of an earlier one, and MALFORMED descriptors
are not errors in this sense and are not recorded. INT_STATUS.SEQ_ABORT is set once for
every record written with status PAGE_RANGE, READ_ERROR, WRITE_ERROR, ABORTED or
PAGE_ALIAS, in the same cycle as CPL. A record whose own write fails still counts as
written for CPL and SEQ_ABORT.

Ring errors
~~~~~~~~~~~

An error response to a descriptor fetch or to a completion-record write is a ring
error. The engine stops fetching descriptors, sets STATUS.FETCH_STOPPED and
INT_STATUS.RING_ERR, and records FETCH_ERROR or CPL_ERROR as above. It requests no fetch
after the cycle that follows the failing RLAST or B response, but fetch reads already
requested may still be issued. After a fetch error their descriptors are discarded, and
after a completion-write error they run as fetched ones.

- For a fetch error, the descriptor that failed and every descriptor fetched after it
  are discarded. They are never started and get no record. RING_HEAD stays at the
  descriptor that failed. Descriptors before it run on and complete.
- For a completion-write error, the descriptor counts as completed. CPL_TAIL moves past
  its record on the B response, as for a good write. Descriptors already fetched run on
  and complete, and their records are written.

To restart, the host waits for STATUS.IDLE, clears CTRL.ENABLE, may reprogram the ring
registers, writes 0 to RING_TAIL and CPL_HEAD, and sets CTRL.ENABLE again. The 0 to 1
change of ENABLE sets RING_HEAD and CPL_TAIL to 0 and clears FETCH_STOPPED. The host
then posts the descriptors again from index 0. The aborted set, INT_STATUS and
ERR_STATUS are kept across a restart.

Reset
-----

The block has one clock and one reset, so a reset always covers the whole block. While
``i_rst_n`` is low ``o_pready`` is low, every AXI valid output is low, and
``o_rready`` and ``o_bready`` are low, so no port accepts a transfer. Every register
returns to its reset value: CTRL is 0, the ring registers are 0, INT_STATUS, INT_ENABLE,
ERR_STATUS and ABORT_SEQ are 0 and the aborted set is empty.
Transfers that were outstanding on AXI when reset was asserted are forgotten, so the
system must reset the interconnect and memory with the block. The first APB access in
the cycle after reset ends completes normally.
