Numerics
========

This section defines every bit of the datapath arithmetic. The RTL and the reference
model (``dv/model/bmb_numerics.py``) both follow it exactly, so the engine's outputs,
log-sum-exp values and appended bytes are compared bit for bit. The constant tables are
in ``rtl/bmb_tables_pkg.sv``, written by ``rtl/gen_tables.py`` from the formulas below.

We write ``rshr(v, s)`` for a right shift with rounding half up, ``(v + 2^(s-1)) >> s``
for s of at least 1, ``v`` for s = 0, and 0 for s of 64 or more. ``>>`` on a signed value
is an arithmetic shift.

Inputs
------

A BF16 value has a sign, an 8-bit exponent field ``ef`` and a 7-bit fraction ``f``. A
normal value is ``(-1)^s x M x 2^(ef - 134)`` with the integer mantissa
``M = 128 + f``. An exponent field of 0 is read as zero, so subnormals flush. Infinities
and NaNs must not be given to the engine. K and V are INT8, FP8 E4M3 or INT4, chosen per
descriptor, and each token has one BF16 K scale and one BF16 V scale. An INT4 token also
has one 4-bit sub-scale per group of 32 elements of its K row and of its V row.

An E4M3 byte has a sign, a 4-bit exponent field ``e`` and a 3-bit fraction ``m``. A byte
with ``e`` of 1 to 15 is normal and worth ``(8 + m) x 2^(e - 10)``, and a byte with
``e = 0`` is subnormal and worth ``m x 2^-9``. There are no infinities. The two bytes
0x7F and 0xFF (exponent 15, fraction 7) are NaN, so the largest magnitude is 448
(0x7E). The dequantized value of a stored byte is its E4M3 value times the token's BF16
scale, and a NaN byte is read as 0.

Row quantizer
-------------

Query rows and appended K and V rows are quantized by absmax. For a row of D values the
absmax ``a`` is the element of largest magnitude. Because BF16 magnitudes order like
their integer bits, this is an integer compare. Let ``MA`` be its mantissa, ``EA`` its
exponent field and ``fa`` its fraction.

If every element is zero, every output is 0, the K or V scale is 0x0000 and the query
scale is zero. Otherwise each element ``x`` with mantissa ``MX`` (0 for a zero element),
exponent field ``ex`` and sign ``s`` becomes

.. code-block:: text

   RQ[f]  = floor(2^24 x 127 / (128 + f) + 1/2)          f = 0..127
   k      = EA - ex
   mag    = min(127, rshr(MX x RQ[fa], 24 + k))
   q      = s ? -mag : mag

The K or V scale is ``a / 127`` rounded to nearest even in BF16. For each fraction
``f`` a table gives the rounded value of ``(128 + f) / 127`` as a 7-bit fraction and an
exponent step of 0 or 1, and the scale's exponent field is ``EA - 7 + step``. A scale
whose exponent field would be 0 or less is written as 0x0000. For example an absmax of
1.0 gives a scale of 0x3C01 (0.0078735).

An append of an FP8 descriptor writes E4M3 bytes instead, through the same table
multiply with a second table. Each element ``x`` is scaled by ``448 / a`` and rounded to
nearest even on the E4M3 grid, with ``rne(v, s)`` the integer nearest to ``v / 2^s``,
ties to even. The rounding is taken on the table product ``y``, so an element whose
``x x 448 / a`` is an exact tie may round either way, as the table entry falls:

.. code-block:: text

   RF[f] = floor(2^22 x 448 / (128 + f) + 1/2)         f = 0..127
   k     = EA - ex
   y     = MX x RF[fa]                         x x 448 / a  is  y x 2^-(22 + k)
   xs    = max(floor(log2 y) - 22 - k, -6) - 3         exponent of one fraction step
   n     = rne(y, 22 + k + xs)                         0..16
   if n = 16:              n = 8, xs = xs + 1
   if n >= 8:              e = xs + 10, m = n - 8
   else:                   e = 0, m = n
   if e = 15 and m = 7:    m = 6                       saturate at 448
   byte  = n = 0 ? 0x00 : {s, e, m}

A zero element (``MX = 0``) writes 0x00. The shift ``22 + k + xs`` is always 13 or
more. The absmax element itself becomes 0x7E or 0xFE (448), and the quantizer never
writes NaN or a negative zero. An all-zero row writes zero bytes and a zero scale.

The scale of an FP8 row is ``a / 448`` rounded to nearest even in BF16. For each fraction
``f`` a table gives the rounded value of ``(128 + f) / 112``, brought into [1, 2), as a
7-bit fraction and a step of 0 or 1, and the scale's exponent field is ``EA - 9 + step``.
A scale whose exponent field would be 0 or less is written as 0x0000, and the row's
bytes are written as computed, as for INT8. An absmax of 1.0 gives 0x3B12 (0.0022278),
and an absmax of 448.0 gives 0x3F80 (1.0).

A query row's scale also carries ``log2(e) / sqrt(D)``, so that scores come out in
base-2 units. The constant ``log2(e) / sqrt(D) / 127`` is ``KD x 2^-25`` with

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - D
     - KD
     - Value of KD x 2^-25
   * - 64
     - 0xBA1E (47,646)
     - 0.00141997
   * - 128
     - 0x839B (33,691)
     - 0.00100407

and the query scale is kept as a 16-bit mantissa ``QM = rshr(MA x KD, 8)`` with the
exponent ``QE = EA - 134 - 25 + 8``.

A query row also gets a residual row, which holds the rounding error of each INT8
element in sixteenths of the same unit. With ``mag`` as above,

.. code-block:: text

   fine  = rshr(MX x RQ[fa], 20 + k)             the element in 1/16 units
   dr    = fine - 16 x mag                       -8..8
   r     = clamp(s ? -dr : dr, -8, 7)            4-bit signed residual

so the element is represented as ``q + r / 16`` in units of the row scale. For a zero
row, or a zero element, ``r`` is 0. K and V rows of an append get no residual.

INT4 encode
-----------

An append of an INT4 descriptor quantizes each K and V row in groups of 32 consecutive
elements (group ``j`` holds elements ``32 j`` to ``32 j + 31``, D/32 groups a row). The row
absmax ``A`` is found as above, with mantissa ``MA``, exponent field ``EA`` and fraction
``fa``. The group absmax ``a_j`` is the element of largest magnitude in group ``j``, by the
same integer compare of the 15 magnitude bits, with mantissa ``Mj`` (0 when its exponent
field ``ej`` is 0) and exponent field ``ej``. A row whose ``EA`` is 0 is an all-zero row and
writes zero nibbles, zero sub-scales and the scale 0x0000. Every other row is encoded as
follows.

The sub-scale is ``g_j = ceil(15 a_j / A)``, taken exactly and without a divide, as the
number of integers ``k`` in 0..14 for which

.. code-block:: text

   k x MA x 2^(EA - ej)  <  15 x Mj

This gives 0 for a group whose elements are all zero (``Mj = 0``), 15 for a group that
holds an element equal in magnitude to ``A``, and 1 to 15 for every other group. The
hardware compares the 14 multiples ``k x MA`` (k = 1..14) with
``T = floor((15 x Mj - 1) / 2^(EA - ej))``, counting ``k x MA <= T``, and adds 1 for
``k = 0`` when ``Mj`` is not 0. For integers the two tests are the same.

Each element ``x`` with mantissa ``MX`` (0 for an exponent field of 0), exponent field
``ex`` and sign ``s`` is scaled by ``105 / (A g_j)`` through the table multiply of the INT8
path, with a reciprocal formed once for each group from two tables:

.. code-block:: text

   R4[f]  = floor(2^21 x 105 / (128 + f) + 1/2)         f = 0..127,  below 2^21
   G[g]   = floor(2^20 / g + 1/2)                       g = 1..15,   G[1] = 2^20
   RG     = rshr(R4[fa] x G[g_j], 20)                   21 bits
   k      = EA - ex
   y      = MX x RG                                     x x 105 / (A g_j)  is about  y x 2^-(21 + k)
   mag    = min(7, rne(y, 21 + k))
   q      = s ? -mag : mag                              4-bit two's complement

with ``rne(v, s)`` the integer nearest to ``v / 2^s``, ties to even, as for FP8. A group
with ``g_j = 0`` writes zero nibbles. The exact value ``x x 105 / (A g_j)`` is at most 7,
so the clamp never acts on real data, and the quantizer never writes -8 or a negative
zero. The rounding is taken on the table product ``y``, so an element whose
``x x 105 / (A g_j)`` is an exact tie rounds as ``y`` falls, and goes to even only where
``y`` itself is exact (both cases are shown below). For ``k`` of 9 or more ``y`` is
below ``2^(20 + k)`` and the element is 0. The element equal in magnitude to ``A`` becomes
7 or -7, because its group has ``g_j = 15``.

The scale of an INT4 row is ``A / 105`` rounded to nearest even in BF16. For each fraction
``f`` a table gives the rounded value of ``(128 + f) / 105``, brought into [1, 2), as a
7-bit fraction and a step of 0 or 1 (the step is 1 from ``f = 82`` up), and the scale's
exponent field is ``EA - 7 + step``. A scale whose exponent field would be 0 or less is
written as 0x0000, and the row's nibbles and sub-scales are written as computed, as for
INT8.

For example, a row with ``A`` = 1.0 (``MA`` = 128, ``EA`` = 127, ``fa`` = 0) gets the scale
0x3C1C (0.0095215), and ``R4[0]`` is 1,720,320.

- The group holding 1.0 has ``g`` = 15 and ``RG`` = 114,688. The element 1.0 gives
  ``y = 128 x 114,688 = 7 x 2^21`` and ``q`` = 7.
- A group whose absmax is 0.5 (0x3F00) has ``k x 128 x 2 < 15 x 128`` for k = 0..7, so
  ``g`` = 8 and ``RG`` = 215,040. Its element 0.5 gives ``y`` = 27,525,120, which is
  6.5625 x 2^22, and ``q`` = 7. Its element 0.30078 (0x3E9A, ``MX`` = 154, ``k`` = 2) gives
  ``y`` = 33,116,160, which is 3.9478 x 2^23, and ``q`` = 4.
- A group of zeros has ``g`` = 0 and zero nibbles.

A row with ``A`` = 15.0 (0x4170, ``MA`` = 240, ``EA`` = 130, ``fa`` = 112) shows groups at
exactly ``k x A / 15``. Its scale is 0x3E12 (0.142578), and ``R4[112]`` is 917,504.

- A group whose absmax is 5.0 (``Mj`` = 160, ``ej`` = 129) counts ``480 k < 2400``, so
  ``g`` = 5, which is exactly ``15 x 5 / 15``. The next BF16 value, 5.03125 (``Mj`` = 161),
  counts ``480 k < 2415`` and gets ``g`` = 6. With ``g`` = 5, ``RG`` = 183,501 and the element
  5.0 gives 7. Its element 2.5 is an exact tie at 3.5, and ``y`` = 29,360,160 is 32 above
  ``7 x 2^22``, so it rounds to 4.
- A group whose absmax is 7.0 gets ``g`` = 7 and ``RG`` = 2^17 exactly, so its elements
  0.5, 1.5, 2.5 and 3.5 are exact ties and round to 0, 2, 2 and 4.

INT4 decode
-----------

An INT4 element is a 4-bit two's complement ``q`` from -8 to 7, element ``2i`` of a row in
the low nibble of byte ``i``. Its value is ``s x g x q`` with ``s`` the token's K or V scale
and ``g`` its group's sub-scale, read as an unsigned 4-bit value. The decoder loads the
exact product ``g x q``, from -120 to 105 (-120 only for a host-written -8), as the
integer operand in place of an INT8 byte, so a group with ``g = 0`` reads as zeros
whatever its nibbles. ``Et`` is taken as 15 for K and 13 for V as for INT8, so an INT4
page adds 0 to the scale exponents and everything after the decoder treats it as an
INT8 page with the same token scales.

FP8 decode
----------

The array multiplies integers, so an FP8 page is turned into integers against a
per-token exponent before it is loaded, and the token's scale takes the rest. For every
token of an FP8 page the token exponent ``Et`` is the largest ``eff`` over the D bytes of
its K row, and separately over the D bytes of its V row:

.. code-block:: text

   eff = 1 for a zero, subnormal or NaN byte, else its exponent field      1..15

Each byte then decodes to a signed integer with the same rounding as everywhere else,
K to 10 bits and V to 8 bits:

.. code-block:: text

   M, e  = 8 + m, e for a normal byte;  m, 1 for a subnormal or zero byte
   sh    = e - Et + 5   (K)             e - Et + 3   (V)
   mag   = sh >= 0 ? M << sh : rshr(M, -sh)
   kd    = sign ? -mag : mag            0 for a NaN byte        |kd| <= 480, |vd| <= 120

A decoded K value times ``2^(Et - 15)`` and a decoded V value times ``2^(Et - 13)`` is the
E4M3 value, exactly when no bits were shifted out. A byte whose exponent is within 5 of
its token's (K) or within 3 (V) keeps every bit. INT8 bytes are used as they are, with
``Et`` taken as 15 for K and 13 for V, so the adds below are 0 for an INT8 page.

Scores
------

The array forms the exact dot products of the INT8 query row and of its residual row
with a K row (INT8, or decoded FP8), and the score bank combines them into one exact
28-bit signed value,

.. code-block:: text

   dot = 16 x sum(q x k) + sum(r x k)            |dot| < 2^25 for INT8 K, < 2^27 for FP8 K

The largest FP8 dot is ``16 x 127 x 480 x 128 + 8 x 480 x 128`` = 125,337,600, and one
lane's sum over a 32-dimension slice stays below 2^21. The softmax scales the dot to a
fixed-point score in log2 units with 10 fraction bits:

.. code-block:: text

   KM   = K scale mantissa (0 when its exponent field is 0),  KEXP = ef - 134 + Et - 15
   prod = |dot| x QM x KM
   sh   = QE + KEXP + 10 - 4
   mag  = min(2^23 - 1, sh >= 0 ? prod << sh : rshr(prod, -sh))
   S    = sign(dot) x mag

An all-zero K token has scale 0 and therefore the score 0. It is not masked.

Masks and page ranges
---------------------

Row r of a tile belongs to query token ``u = r / G`` (counted, not divided) at position
``p``. A key at position ``t`` is masked when ``t >= ctx_len``, when CAUSAL is set and
``t > p``, or when the window W is not 0 and ``t + W <= p``. A masked score takes no part
in anything below. A tile reads only pages that hold a key visible to at least one of its
rows: from ``max(0, p_first - W + 1)`` (or 0 without a window) to
``min(ctx_len - 1, p_last)`` (or ``ctx_len - 1`` without CAUSAL), in whole pages. When the
first is above the last the tile reads no page and every row is empty.

Page selection
--------------

A sparse tile scores each candidate page by its summary row. The summary row is INT8
with its BF16 scale, so the score of tile row r against the summary of logical page L is
the score S of Scores with the summary row in place of a K row and Et = 15, that is
KEXP = ef - 134. The tile's own quantized query rows and residual rows are used, and no
mask applies. The candidate's key is the largest score over the tile's R rows, taken
down to 16 bits:

.. code-block:: text

   Mx  = max over r < R of S(r, L)                  24-bit signed, 10 fraction bits
   key = max(-32768, min(32767, Mx >> 4))            16-bit signed, 6 fraction bits

The key saturates for scores of 512 log2 units or more in magnitude. Candidates are
ranked by key, the largest first, and candidates with equal keys keep increasing page
order, so the lower page ranks first. The selection is the first min(top_k, c) pages of
that order. For example, with top_k = 2 and keys 40, 75, 40 and 75 for pages 0 to 3, the
rank order is 1, 3, 0, 2 and pages 1 and 3 are selected, ranked in that order.

The tile's online softmax then runs over its page list (Interface, Sparse page selection)
exactly as Online softmax describes, with the row state cleared at the first selected
page. Selected pages are full and visible to every row, so every score on them takes
part. An appended summary row is quantized as an INT8 K row by Row quantizer.

Online softmax
--------------

Each row carries its state from page to page within a tile: the integer running maximum
``m`` in log2 units, the row sum ``L`` (48 bits with 32 fraction bits, worth
``L x 2^(m - 32)``), the accumulator exponent ``Eacc``, a magnitude bound ``U`` and two
flags, started_m (a key was visible) and started_a (the accumulator holds data). The
state is cleared at the first page of a tile. For one row on one page:

1. A row with no visible key on the page gets an all-zero P row. Its accumulator control
   is ``clear = !started_a``, no shifts. Its state is unchanged.
2. ``Mx`` is the largest visible score and ``mc = (Mx + 1023) >> 10``, its ceiling. The new
   maximum is ``m' = mc`` for the row's first visible page, else ``max(m, mc)``, and the old
   sum becomes ``L >> (m' - m)`` (0 for shifts of 48 or more).
3. Each visible score gives ``d = 1024 m' - S``, with ``n = d >> 10``, ``i`` the next 5 bits
   and ``u`` the low 5 bits. The exponential is read from a 33-entry table with linear
   interpolation, and the row sum adds a term truncated to 32 fraction bits:

   .. code-block:: text

      T[k] = floor(2^15 x 2^(-k/32) + 1/2)                   k = 0..32
      E    = T[i] - (((T[i] - T[i+1]) x u + 16) >> 5)        16384..32768
      c    = n >= 48 ? 0 : (E << 17) >> n
      L    = L_old + sum of c

4. The V scale is folded into each weight, ``Z = E x VM`` with ``VM`` the V scale mantissa
   (0 for a zero scale) and the exponent ``e = VE - n`` where ``VE = ef - 134 + Et - 13``
   with the token's V exponent. For a
   non-zero Z the leading bit sits at ``lz = floor(log2 Z) + e - 15``. The block exponent
   is ``Bmax``, the largest ``lz`` of the row on this page, and every weight is rounded to
   an unsigned 8-bit P under it:

   .. code-block:: text

      P   = min(255, rshr(Z, Bmax + 8 - e))       0 for masked keys and Z = 0
      Pexp = Bmax - 7 + m'                        value of one P unit is 2^Pexp
      b   = 128 x sum of P                        bound on any page partial

   If every visible Z is 0 the P row is zero and the accumulator is left as in step 1,
   but the row sum keeps the update of step 3.

5. The accumulator control follows the page exponent, with ``BOUND = 2^30``:

   .. code-block:: text

      if !started_a:         clear, Eacc = Pexp, U = b
      else g = Pexp - Eacc
        g > 8, or 1 <= g <= 8 and U + (b << g) >= BOUND:
                             old_shift = min(g, 63), Eacc = Pexp,
                             U = (U >> old_shift) + 1 + b
        1 <= g <= 8:         part_shift = g, U = U + (b << g)
        g <= 0:              bt = (-g >= 32) ? 1 : (b >> -g) + 1
                             if U + bt < BOUND: part_shift = max(g, -63), U = U + bt
                             else old_shift = 1, part_shift = max(g - 1, -63),
                                  Eacc = Eacc + 1,
                                  U = (U >> 1) + 1 + ((1 - g >= 32) ? 1 : (b >> (1 - g)) + 1)

   The old contents are shifted only when a page's exponent grows by more than 8, which
   is the deferred rescale, or when the bound would be reached. A page partial is never
   shifted left by more than 8, and the bound keeps the accumulator below 2^31 for any
   data, so the saturation below is a backstop that ordinary data never reaches.

Because the reference follows each page's block exponent, which includes the V scale, a
long tail of pages far below the maximum keeps about 8 significant bits per page instead
of rounding to nothing.

PV accumulate
-------------

The page partial of row r and dimension j is the exact sum of ``P x v`` over the 16
tokens (v INT8, or decoded FP8 V of at most 120), below 2^19 + 2^15 in magnitude. Each accumulator word is updated in one
read-modify-write:

.. code-block:: text

   part' = part_shift >= 0 ? part << part_shift : rshr(part, -part_shift)
   old'  = clear ? 0 : rshr(old, old_shift)
   new   = saturate(old' + part')      to [-(2^31 - 1), 2^31 - 1]

Normalization
-------------

At the end of a tile each row's state goes to bmb_norm. An empty row (no visible key in
the tile) writes +0.0 in every output and 0xFF80_0000 as its log-sum-exp. A row whose
accumulator never started (every visible V scale was zero) writes zeros and a normal
log-sum-exp. For the other rows:

1. ``nl = floor(log2 L)`` and ``X`` is the 16 bits of L from its leading one, truncated.
2. The reciprocal starts from a 32-entry seed indexed by the 5 bits below the leading one
   and takes two Newton steps, each truncated:

   .. code-block:: text

      R0[i] = floor(2^16 / (1 + (i + 0.5) / 32) + 1/2)        i = 0..31
      Y0    = R0[X[14:10]]
      t     = X x Yk,  Yk+1 = (Yk x (2^32 - t)) >> 31         k = 0, 1
      Y     = Y2                                              about 2^31 / X

3. Each output is ``A x Y x 2^(Eacc - m + 16 - nl)`` for the signed accumulator A. The
   exact product is rounded to BF16, to nearest even on the bits below the 7 fraction
   bits, with a carry renormalizing the exponent. A zero product gives 0x0000. A biased
   exponent of 255 or more gives an infinity of the product's sign, and one of 0 or less
   gives 0x0000.
4. The log-sum-exp is written in base 2, ``log2`` of the sum of ``2^(S / 1024)`` over the
   row's visible keys. A host that wants natural units multiplies it by ln 2.

   .. code-block:: text

      LG[i] = floor(2^16 x log2(1 + i / 32) + 1/2)             i = 0..32
      lg    = LG[i] + (((LG[i+1] - LG[i]) x X[9:0] + 512) >> 10),  i = X[14:10]
      F     = (m - 32 + nl) x 2^16 + lg
      LSE   = F / 2^16 rounded to nearest even in FP32 (0 for F = 0)

Error budget
------------

The target compares the outputs with float64 attention over the dequantized K and V and
the BF16 queries. The dequantized K and V are exactly what the engine reads, so their own
INT8 rounding is not counted. What remains is as follows.

- Query rounding. An INT8 query alone is rounded to 1 part in 254 of its absmax, which
  moves each score by up to about 0.5 % of its spread, and at spreads of 40 nats two
  competing tokens can then trade weight by over 1 % of the V difference. The residual
  row cuts the rounding error to 1/32 of an INT8 step (1/16 on the few elements whose
  residual clamps at 7), which makes this term about 16 times smaller. We chose 4 bits because the broadcast takes one cycle whatever the width, so
  only the residual store grows with it, and 3 bits would leave the query term close to
  the other terms together.
- FP8 decode. A K byte more than 5 binades below the largest of its token loses low
  bits, and so does a V byte more than 3 below. The K error passes through the
  exponential, which is why K keeps 10 bits, while a V element moves an output by at
  most half a step of one token's V. Accuracy is measured over FP8 heads as over INT8
  ones.
- Score rounding to 2^-10 log2 units and the interpolated exponential, each below 0.1 %.
- P rounding to 8 bits under a per-row, per-page block exponent. The largest weight on a
  page keeps at least 7 bits, and tokens far below it lose theirs, but those carry little
  weight. Averaged over many tokens the rounding is unbiased.
- The accumulator alignment shift and the rescale, each rounding half an accumulator unit
  against a page partial of up to 2^19.
- The reciprocal, about 2^-16 after two Newton steps, and the BF16 output rounding of
  2^-9, which alone is 0.2 % of the output's own magnitude.

The README gives the measured figures and the make target that measured them.
