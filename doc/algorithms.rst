Encoder algorithms
==================

This note fixes every decision the encoder makes, to the bit, so that the
reference model can be written from it alone. Where a rule is standard H.264
behaviour (ITU-T H.264, the clause is named) we give only the clause. All
arithmetic is on integers. ``>>`` is an arithmetic shift, ``/`` never appears
on signals, and ties are always broken by a fixed order given with each rule.

Notation
--------

* ``QP`` is the luma QP of the macroblock, ``QPc`` the chroma QP from
  ``chroma_qp_index_offset`` and Table 8-15.
* Vectors are in quarter pel. ``mvd = mv - pred``.
* ``se_len(v)`` is the length of the signed Exp-Golomb code of ``v``,
  ``ue_len(k) = 2*floor(log2(k+1)) + 1``, and ``se_len(v) = ue_len(2v-1)``
  for ``v > 0`` and ``ue_len(-2v)`` otherwise.
* ``mv_bits(mv, pred) = se_len(mv.x - pred.x) + se_len(mv.y - pred.y)``.

Constant tables
---------------

The two lambda tables are indexed by QP 0..51. ``LAMBDA_MODE_Q4`` holds
``max(1, round(16 * 0.85 * 2^((QP-12)/3)))`` and ``LAMBDA_MOTION_Q2`` holds
``max(1, round(4 * sqrt(0.85 * 2^((QP-12)/3))))``, with ``round`` to the
nearest integer and halves rounded away from zero.

.. code-block:: text

   LAMBDA_MODE_Q4 =
     1 1 1 2 2 3 3 4 5 7 9 11 14 17 22 27 34 43 54 69 86 109 137 173 218 274
     345 435 548 691 870 1097 1382 1741 2193 2763 3482 4387 5527 6963 8773
     11053 13926 17546 22107 27853 35092 44214 55706 70185 88427 111411

   LAMBDA_MOTION_Q2 =
     1 1 1 1 1 2 2 2 2 3 3 3 4 4 5 5 6 7 7 8 9 10 12 13 15 17 19 21 23 26 30
     33 37 42 47 53 59 66 74 83 94 105 118 132 149 167 187 210 236 265 297 334

   QSTEP_Q4 (16 times the quantizer step, early-skip scaling) =
     10 11 13 14 16 18 20 22 25 28 32 36 40 45 50 57 63 71 80 90 101 113 127
     143 160 180 202 226 254 285 320 359 403 453 508 570 640 718 806 905 1016
     1140 1280 1437 1613 1810 2032 2281 2560 2874 3225 3620

IME and FME take QP as the frame QP of the slot (descriptor field QP), for
their lambda and for the early-skip scaling. Mode decision takes the QP of
the macroblock.

The motion cost of a vector is
``mcost(mv, pred) = (LAMBDA_MOTION_Q2[QP] * mv_bits(mv, pred)) >> 2``.
The mode cost of a candidate is ``J = 16 * SSD + LAMBDA_MODE_Q4[QP] * R``,
where SSD is over luma and both chroma planes of the macroblock and R is
its exact bit count (section Mode decision).

Picture and source
------------------

* The coded picture is the MB-aligned picture: ``16 * ceil(W/16)`` by
  ``16 * ceil(H/16)`` luma samples for a configured size W x H.
* A source sample at column ``x >= W`` takes the value at column ``W-1`` of
  the same row, and a sample at row ``y >= H`` takes row ``H-1``. Chroma
  uses ``W/2`` and ``H/2`` the same way. The fetch unit never reads a source
  row at or below H (H/2 for chroma), nor a byte at or right of W rounded up
  to a multiple of 16.
* A reference sample at ``(x, y)`` outside the MB-aligned picture takes the
  value at ``(clip(x, 0, 16*WMB-1), clip(y, 0, 16*HMB-1))``, as in ITU-T
  H.264 clause 8.4.2.2. The reference is the decoded picture including its
  padded rows and columns.

Fetch
-----

The fetch unit reads the source and the reference in groups of four MB
columns of one MB row (columns ``4G`` to ``4G+3``, fewer at the right
edge), because one 64-byte burst at byte ``64G`` of a picture row carries
exactly those four columns. It takes MB tokens in order, keeps up to eight
of them, and hands a token to IME once its source slot and, in P frames,
every window group it needs are complete.

Source prefetch
~~~~~~~~~~~~~~~

* The first token of a group takes ``n = min(4, WMB - 4G)`` source slots
  in ring order and waits until all ``n`` are free. MB ``4G + k`` gets
  slot ``base + k`` (modulo 8).
* A group is read by 24 bursts in this order: luma rows
  ``min(16y + r, H - 1)`` for ``r`` = 0..15, then chroma rows
  ``min(8y + r, H/2 - 1)`` for ``r`` = 0..7. Each burst has
  ``min(4, ceil((W - 64G)/16))`` beats, so no beat starts at or past
  column ``W``, and beat ``k`` is row ``r`` of slot ``base + k``.
* In the last MB column, a luma byte at column ``W`` or beyond takes the
  byte at ``W - 1``, and a chroma byte takes the byte at ``W - 2`` or
  ``W - 1`` of the same parity (the last Cb and Cr pair).
* ``src_release`` frees the oldest slot still held. Slots of a killed
  frame are freed by the fetch unit at once.

Reference window
~~~~~~~~~~~~~~~~

* A window group holds strips ``4G`` to ``4G+3`` of MB row ``y``: 56 luma
  rows, picture rows ``clip(16y - 20 + i, 0, 16*HMB - 1)``, and 28
  interleaved chroma rows ``clip(8y - 10 + i, 0, 8*HMB - 1)``. It is read by
  84 bursts of ``min(4, WMB - 4G)`` beats, luma rows first.
* MB ``(x, y)`` needs strips ``max(0, x-3)`` to ``min(WMB-1, x+3)``, that
  is groups ``floor(max(0, x-3)/4)`` to ``floor(min(WMB-1, x+3)/4)``.
  Accepting a P-frame token asks for the next group of the row when the
  token needs it. ``x = 0`` starts the row at ``G = 0``.
* Groups are numbered in the order they are asked for. Group ``s`` is
  written into entry ``s mod 4`` (banks ``4*(s mod 4)`` to
  ``4*(s mod 4) + 3``, one bank per strip) and may start only when
  ``s - s_old < 4``, where ``s_old`` is the first group needed by the oldest
  macroblock that any reader still holds, or by the oldest waiting token.
  A reader holds a macroblock from its hand-off to IME until that reader's
  ``win_done``.
* Columns are not stored outside the MB-aligned picture. A read clamps
  each column as in section Picture and source: luma to 0 or
  ``16*WMB - 1``, chroma to the first or last Cb and Cr pair. MD's read
  waits while FME reads one of the three banks it needs.
* I frames ask for no group. Their macroblocks still pass through the
  readers and are released with ``win_done``.

Read master
~~~~~~~~~~~

* One AR register is shared by the source and window engines, which
  alternate when both have a burst ready. At most 16 reads are
  outstanding. Responses are matched to a tag queue per RID, in order
  within each ID.
* A SLVERR or DECERR beat raises ``err_valid`` once for its frame slot.
  The burst is not counted, so the macroblocks that need it are never
  handed on. The report is armed again by the next frame's first token on
  that slot.
* For a killed slot no new burst is issued, a group request not yet
  started is dropped, and data of its outstanding reads is discarded.
  Queued tokens and requests of the slot are dropped in the cycle after the
  kill, also when they wait behind those of a live frame.
  ``busy`` stays high while any read, token, request, source slot or held
  window macroblock of the slot remains.

Figures
~~~~~~~

A group costs 24 source and 84 window bursts, so a P frame whose width is a
multiple of four MBs takes 27 read bursts per MB, and an I frame six. The
fetch unit test measures them on a 20x4-MB P frame under the throughput
memory profile (read latency 20 to 120 cycles, 10% ``arready``
backpressure) with an IME model that takes 560 cycles per MB.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Target
     - Measured (``make unit``, test fetch)
   * - Read bursts per MB
     - 27
     - 27.00
   * - Cycles a token waits for IME (fetch lead), per MB
     - one four-MB group ahead
     - 546 on average
   * - Cycles IME waits for a token, per MB
     -
     - 15.9 on average, nearly all at the frame's first MB

Integer motion estimation
-------------------------

* Every offset ``dx`` in -32..+32 and ``dy`` in -16..+16 around the
  co-located macroblock is evaluated for all 41 partitions.
* The partition cost is ``SAD + mcost(4*(dx,dy), pred_est)``, using one
  estimated predictor ``pred_est`` for every partition of the macroblock.
* Each partition keeps the offset of lowest cost. Ties go to the smaller
  ``dy``, then the smaller ``dx``.
* The sub-type of each 8x8 is the one with the lowest sum of its
  partitions' costs. Ties go to 8x8, then 8x4, 4x8, 4x4.
* From level_idc 31 upwards the four sub-types are chosen together: the
  combination with the lowest total cost among those of at most eight
  vectors (8x8 counts one, 8x4 and 4x8 two, 4x4 four). Ties go to the
  combination whose sub-type codes, read as a base-4 number with the first
  8x8 most significant, are smallest. Any two macroblocks then carry at
  most 16 vectors, which keeps MaxMvsPer2Mb of ITU-T H.264 Table A-1.

Estimated predictor
~~~~~~~~~~~~~~~~~~~

``pred_est`` is the 16x16 median prediction of ITU-T H.264 clause 8.4.1.3
with these neighbours, and with slice boundaries ignored:

* A, the left macroblock: IME's own best 16x16 vector of that macroblock,
  with reference index 0. Unavailable in column 0.
* B, C and D: the final vectors written by mode decision for the
  bottom-left 4x4 block of the macroblock above (B) and above right (C),
  and for the bottom-right 4x4 block of the macroblock above left (D).
  A neighbour coded intra has reference index -1 and vector zero. A
  neighbour outside the picture is unavailable, and C is replaced by D
  when C is unavailable.

Early skip
~~~~~~~~~~

``skip_est`` is the P_Skip vector of ITU-T H.264 clause 8.4.1.1 computed
from the same neighbours A and B and the median above. Early skip is raised
when the stream's threshold ``T`` is nonzero, ``skip_est`` is an integer
vector inside the search range, and
``SAD16x16(skip_est) * 16 < T * QSTEP_Q4[QP]``. Mode decision honours the
flag only where the exact P_Skip vector equals ``skip_est``.

Search pipeline
~~~~~~~~~~~~~~~

gv_ime compares one current row with one window row per cycle, at all 65
horizontal offsets at once (1,040 absolute differences). Rows go in the
order ``dy = -16 .. +16``, and within each ``dy`` the current rows 0 to 15,
so a macroblock takes 33 x 16 = 528 row cycles. The source rows are read
during the first ``dy`` and kept for the rest of the search.

* Row SADs of the four 4x4 columns are summed over four rows into 4x4 SADs.
  A group of four rows ends every fourth cycle, and the partition SADs of
  that group are formed from the group and from the groups above it.
* Four min trees take one partition each per cycle, 65 offsets wide. Each
  tree adds the motion cost of the offset and keeps the lowest cost, the
  left (smaller ``dx``) entry winning a tie. The four cycles after a group
  carry these partitions:

  .. list-table::
     :header-rows: 1

     * - Cycle after the group
       - Trees 0 to 3
     * - 1
       - the four 4x4 of the group
     * - 2
       - the two 8x4, then (odd groups) the two left 4x8
     * - 3
       - (odd groups) the two right 4x8 and the two 8x8
     * - 4
       - 16x8 after groups 1 and 3, the two 8x16 and 16x16 after group 3

* The tree result replaces the partition's best only at a strictly lower
  cost. Because ``dy`` rises through the search, this keeps the smaller
  ``dy`` on a tie.
* The motion cost needs no multiplier in the search. At the start of a
  macroblock we form ``LAMBDA_MOTION_Q2[QP] * (2m + 1)`` for ``m = 0..11``,
  look up the ``x`` term for each of the 65 offsets and the ``y`` term for
  each of the 33 rows, and add the two before the ``>> 2``.

Partition indices follow ``GV_PART_*``. Inside a group they run in
``mbPartIdx`` then ``subMbPartIdx`` order: 16x8 top then bottom, 8x16 left
then right, 8x8 in raster order, and for each 8x8 ``b`` the 8x4 at
``9 + 2b`` (top, bottom), the 4x8 at ``17 + 2b`` (left, right) and the 4x4 at
``25 + 4b`` in raster order.

Sub-types are decided on the exact costs, and the 16-bit saturation applies
to the result fields only. From level_idc 31 we search the sub-types from
the last 8x8 to the first, keeping for every vector budget up to eight the
cheapest choice of the blocks after the current one. A tie keeps the lower
sub-type code, which gives the smallest base-4 number among equal totals.
Below level 31 every sub-type counts as one vector, so the same search
reduces to the independent choice.

The estimated predictor takes A from our own last 16x16 vector, and B, C
and D from a line buffer of the MD done broadcast. The buffer keeps two MB
rows by the parity of ``mb_y``, so mode decision can write row ``r`` while
row ``r-1`` is read. The hold compares MD's finished count of the slot with
the rule of the architecture. The SAD of ``skip_est`` for early skip is
taken from the 16x16 tree input when the search passes that offset.

.. list-table:: IME result (``GV_IR_*``)
   :header-rows: 1

   * - Field
     - Contents
   * - ``GV_IR_PART_LSB + 36p``
     - vector x (10 bits), vector y (10 bits) in quarter pel, cost (16 bits,
       saturated) of partition ``p``
   * - ``GV_IR_SUB_LSB``
     - sub-type of 8x8 block ``b`` in bits ``2b+1:2b``
   * - ``GV_IR_PRED_LSB``
     - ``pred_est``, x in the low 10 bits
   * - ``GV_IR_ESKIP``
     - early-skip flag
   * - ``GV_IR_SKIPMV_LSB``
     - ``skip_est``, x in the low 10 bits

An I-frame macroblock passes with a zero result and still pulses
``win_done``. A killed macroblock is dropped at once with no output and no
``win_done``.

The unit test (``make unit``, tb_ime) measured at most 559 cycles from
taking a macroblock, or from the release of its hold, to its result. The
limit is 600.

Quarter-pel refinement
----------------------

* Refined partitions: 16x16, the two 16x8, the two 8x16, and the
  partitions of each 8x8 under IME's sub-type. Each starts from its own
  IME vector.
* The cost of a position is ``SATD + mcost(mv, pred_est)``.
  ``SATD`` sums, over the partition's 4x4 blocks, ``(sum |T|) >> 1`` with
  ``T = H * D * H`` and ``H`` the unnormalized 4x4 Hadamard matrix
  (rows ``1 1 1 1``, ``1 1 -1 -1``, ``1 -1 -1 1``, ``1 -1 1 -1``).
* Half-pel step: the centre and the eight positions at offsets
  (-2,-2), (0,-2), (2,-2), (-2,0), (2,0), (-2,2), (0,2), (2,2), in that
  order. Quarter-pel step: the best half-pel position and the eight
  positions at the same offsets divided by two, in the same order. The
  lowest cost wins, and a tie keeps the earlier position (the centre first).
* Luma samples at fractional positions follow ITU-T H.264 clause
  8.4.2.2.1, chroma samples clause 8.4.2.2.2 at the final vectors.
* The cost of a candidate is the sum of its partitions' best costs.

Refinement schedule
~~~~~~~~~~~~~~~~~~~

gv_fme works through a list of partitions: 16x16, 16x8 top and bottom,
8x16 left and right, then the partitions of each 8x8 in block order under
IME's sub-type. Every partition gets a half step and a quarter step, and
the steps are issued in the order half 0, half 1, half 2, quarter 0,
half 3, quarter 1 and so on. A quarter step is held back only while the
half result of its partition is still in the pipeline.

* A half step reads ``H + 6`` window rows of 32 bytes, covering every
  integer position of its nine candidates, and keeps them. The quarter step
  of the same partition replays its rows from that copy, because they lie
  inside the rows of the half step. Nine gv_interp_luma lanes make the nine
  predictions, one row per cycle each. Lanes whose integer row is one lower
  take the current row, the others the row before it.
* Nine SATD lanes transform the difference to the source 4x4 block by 4x4
  block and add ``(sum |T|) >> 1``. After the motion cost the lowest lane
  wins, and a tie goes to the lower lane (the centre first).
* The rows of every quarter step are written to a scratch memory, and the
  winner's rows are copied into the prediction buffer.
* One gv_interp_chroma lane predicts Cb and Cr of each partition at its
  final vector, in partition order. Its window reads use the cycles in
  which no half step reads the window.

A window read that would start right of column +32 starts at +32, and the
samples are taken further into the 32 bytes. The same holds for chroma.

.. list-table:: Prediction buffer
   :header-rows: 1

   * - Read (``pred_rd_*``)
     - Contents, one cycle later
   * - ``buf, cand, chroma = 0, row 0..15``
     - 16 luma samples of the candidate, column 0 in the low byte
   * - ``buf, cand, chroma = 1, row 0..7``
     - 8 interleaved Cb and Cr pairs, Cb of pair 0 in the low byte

Two buffers alternate. ``out_buf`` names the buffer of the macroblock, and
``pred_release`` frees the older of the buffers handed out. We free a buffer
ourselves when its slot is killed. An I-frame macroblock passes with a zero
result, holds no buffer and gets no release.

.. list-table:: FME result (``GV_FR_*``)
   :header-rows: 1

   * - Field
     - Contents
   * - ``GV_FR_CAND_LSB + 346c``
     - candidate ``c`` (``GV_CAND_*``): the vector of every 4x4 block in
       raster order (x, then y, 10 bits each), the cost (18 bits, saturated)
       and, for the 8x8 candidate, the sub-types
   * - ``GV_FR_PRED_LSB``, ``GV_FR_ESKIP``, ``GV_FR_SKIPMV_LSB``
     - passed on from IME

The interpolators are shared with the skip compensation of mode decision.
Each takes one reference row a cycle and gives one predicted row exactly
four cycles after the input row that completes its window. There is no
stall input, and the fraction of an output row is the one given with that
completing row.

.. list-table:: Interpolator ports
   :header-rows: 1

   * - Port
     - gv_interp_luma
     - gv_interp_chroma
   * - ``in_valid``, ``in_first``
     - a row, and the first row of a block
     - the same
   * - ``in_frac_x``, ``in_frac_y``
     - quarter fraction (2 bits each)
     - eighth fraction (3 bits each)
   * - ``in_row``
     - 21 samples at integer columns -2..18 of the block
     - 9 Cb and Cr pairs at chroma columns 0..8
   * - ``out_valid``, ``out_row``
     - 16 samples
     - 8 Cb and Cr pairs
   * - Rows per block of height H
     - ``H + 5`` from row -2, output row ``k`` after input row ``k + 5``
     - ``H + 1`` from row 0, output row ``k`` after input row ``k + 1``

The unit test (``make unit``, tb_fme) measured 334 cycles per macroblock
with every sub-type 8x8 and 538 with every sub-type 4x4, the longest
schedule. The limit is 560.

Transform and quantization
--------------------------

Every residual 4x4 block goes through the forward core transform
``C = Cf * X * transpose(Cf)`` with ``Cf`` rows ``1 1 1 1``, ``2 1 -1 -2``,
``1 -1 -1 1`` and ``1 -2 2 -1``, which ITU-T H.264 clause 8.5.12 inverts. A
coefficient ``c`` in row ``i`` and column ``j`` is quantized as

``level = sign(c) * ((|c| * MF(QP%6, class) + f) >> qbits)``,
``qbits = 15 + QP/6``,

where QP/6 and QP%6 come from a constant table. The position class is 0 when
``i`` and ``j`` are both even, 1 when both are odd and 2 otherwise. The same
classes select the dequantization factor ``v`` (normAdjust4x4 of clause
8.5.9).

.. list-table:: Quantization factor MF and dequantization factor v
   :header-rows: 1

   * - QP%6
     - MF class 0
     - MF class 1
     - MF class 2
     - v class 0
     - v class 1
     - v class 2
   * - 0
     - 13107
     - 5243
     - 8066
     - 10
     - 16
     - 13
   * - 1
     - 11916
     - 4660
     - 7490
     - 11
     - 18
     - 14
   * - 2
     - 10082
     - 4194
     - 6554
     - 13
     - 20
     - 16
   * - 3
     - 9362
     - 3647
     - 5825
     - 14
     - 23
     - 18
   * - 4
     - 8192
     - 3355
     - 5243
     - 16
     - 25
     - 20
   * - 5
     - 7282
     - 2893
     - 4559
     - 18
     - 29
     - 23

The rounding offset is ``f = (1 << qbits) / 3`` for intra macroblocks and
``(1 << qbits) / 6`` for inter macroblocks, both integer quotients of
constants. Chroma blocks use ``QPc``, which gv_tq derives itself from the
macroblock QP and ``chroma_qp_index_offset`` through ``Clip3(0, 51, QP +
offset)`` and Table 8-15. Levels leave gv_tq in the frame zig-zag scan of
Table 8-13. In Intra 16x16 luma and chroma AC blocks, scan position 0 holds
no level, because the DC term takes the DC path.

Reconstruction is clause 8.5.12 with flat scaling lists
(``LevelScale4x4 = 16 * v``). For every QP this equals
``d = (level * v) << (QP/6)``. The residual sample is ``(h + 32) >> 6`` and
the reconstructed sample is ``Clip1(pred + residual)``. Distortion is the
sum of squared differences between source and reconstruction.

DC paths
~~~~~~~~

The DC terms are collected from the forward transforms of their blocks and
arranged by block position (block row ``by`` and column ``bx``, element
``4*by + bx`` for luma, ``chroma4x4BlkIdx`` for chroma).

* Intra 16x16 luma DC: ``T = H * D * H`` with the Hadamard matrix ``H`` of
  the SATD, each term shifted ``>> 1``, then quantized with
  ``MF(QP%6, class 0)``, ``qbits + 1`` and offset ``2f``. The levels in
  zig-zag scan of the 4x4 DC matrix form Intra16x16DCLevel. The decoder's
  ``dcY`` of clause 8.5.10 at a block position becomes ``d00`` of the block
  at that position.
* Chroma DC, per plane: ``T = [1 1; 1 -1] * D * [1 1; 1 -1]`` without a
  shift, quantized with ``MF(QPc%6, class 0)``, ``qbits_c + 1`` and offset
  ``2f_c``, where ``qbits_c = 15 + QPc/6`` and ``f_c`` follows from
  ``qbits_c``. The levels are ``c0`` to ``c3`` in raster order, and
  ``dcC`` of clause 8.5.11 becomes ``d00`` of each chroma block.

The AC blocks of these macroblocks are reconstructed only after the DC path
has returned ``dcY`` or ``dcC``, so mode decision passes each block through
gv_tq a second time with its dequantized DC. The second pass gives the same
levels as the first.

Invalid residuals
~~~~~~~~~~~~~~~~~

Clauses 8.5.10 to 8.5.12 bound ``dcY``, ``dcC`` and the intermediate values
``d``, ``e``, ``f``, ``g`` and ``h`` to -32768..32767 for 8-bit video. A
candidate whose reconstruction leaves this range is invalid, like a
candidate with a level that level_prefix 15 cannot carry. gv_tq flags the
first case and gv_rate the second.

Rate estimator
--------------

The rate of a candidate is its exact CAVLC length, counted with the
five-part method of CAVLC bit-length estimation (section 2.1.2): coeff_token,
the trailing ones' sign flags, the levels, total_zeros and run_before. Each
part follows ITU-T H.264 clause 9.2, and the code lengths of Tables 9-5, 9-7,
9-8, 9-9 (a) and 9-10 are typed into the RTL as constant tables.

The context of a coeff_token is nC from clause 9.2.1:

.. list-table::
   :header-rows: 1

   * - Neighbours A (left) and B (above)
     - nC
   * - both available
     - ``(nA + nB + 1) >> 1``
   * - only A available
     - ``nA``
   * - only B available
     - ``nB``
   * - neither available
     - 0
   * - chroma DC
     - -1

A neighbour block outside the picture or in another slice is not
available. ``constrained_intra_pred_flag`` is 0, so intra and inter
neighbours count alike. ``nA`` and ``nB`` are the total_coeff of the
neighbouring blocks as coded, with these cases:

* a block of a P_Skip macroblock, or a block that the coded_block_pattern
  leaves out, counts 0;
* a block of an I_PCM macroblock counts 16;
* an Intra 16x16 block counts its AC total_coeff, and the
  Intra16x16DCLevel block takes the nC of block 0;
* chroma AC blocks use the neighbouring blocks of the same plane.

The coeff_token column is chosen by nC in the ranges 0..1, 2..3, 4..7 and 8
or more (a 6-bit code), with its own table for nC = -1.

Levels are coded in reverse scan order after the trailing ones. The first
suffixLength is 1 when TotalCoeff exceeds 10 and TrailingOnes is below 3,
and 0 otherwise. With ``levelCode = 2*|level| - 2`` for a positive level and
``2*|level| - 1`` for a negative one, reduced by 2 for the first level when
TrailingOnes is below 3, the length of a level is:

* at suffixLength 0: ``levelCode + 1`` below 14, 19 below 30, and 28 when
  ``levelCode - 30`` is below 4096;
* at suffixLength 1 to 6: ``(levelCode >> suffixLength) + 1 + suffixLength``
  while that prefix is below 15, and 28 when
  ``levelCode - (15 << suffixLength)`` is below 4096.

Any other level needs a level_prefix of 16 or more, which Constrained
Baseline does not allow. gv_rate then marks the block uncodable, its bit
count has no meaning, and the candidate is invalid. After each level,
suffixLength becomes 1 if it was 0, and then grows by one, up to 6, when
``|level| > 3 << (suffixLength - 1)``.

total_zeros is coded when TotalCoeff is above 0 and below maxNumCoeff (16,
15 for Intra 16x16 and chroma AC blocks, 4 for chroma DC). run_before is
coded for every coefficient but the lowest while zerosLeft is above 0, from
the table for ``min(zerosLeft, 7)``.

The worked example of CAVLC bit-length estimation (section 2.1.2.6) is a
directed test: the block {-2, -2, 1, 10, 0, 3, -1, 8, -4, 1, 5, -1, 4, 1, 0,
0} in scan order with nA = 8 and nB = 6 has nC = 7, TotalCoeff 13 and
TrailingOnes 1, and takes 9 + 1 + 51 + 3 + 9 = 73 bits.

The syntax elements of a macroblock add these lengths:

.. list-table::
   :header-rows: 1

   * - Element
     - Length
   * - mb_skip_run
     - ue(v), before every coded macroblock of a P slice
   * - mb_type
     - ue(v)
   * - sub_mb_type
     - ue(v), 1, 3, 3 or 5 bits for 8x8, 8x4, 4x8 and 4x4
   * - prev_intra4x4_pred_mode_flag, rem_intra4x4_pred_mode
     - 1 bit for the predicted mode, 4 bits otherwise
   * - intra_chroma_pred_mode
     - ue(v), 1, 3, 3 or 5 bits for DC, horizontal, vertical and plane
   * - mvd_l0
     - se(v) per component
   * - coded_block_pattern
     - me(v) through Table 9-4, intra column for Intra 4x4 and inter
       column for inter macroblocks, absent for Intra 16x16
   * - mb_qp_delta
     - se(v), present for Intra 16x16 and whenever coded_block_pattern is
       not 0

Only the residual blocks that the macroblock codes are counted. Intra
16x16 always codes its DC block and codes the 16 AC blocks when the luma
part of coded_block_pattern is 15. Other macroblocks code the four 4x4
blocks of an 8x8 block when its coded_block_pattern bit is set. Both chroma
DC blocks are coded when the chroma part is 1 or 2, and the eight chroma AC
blocks when it is 2. A skipped macroblock counts 0 bits.

Mode decision
-------------

Shortlist sizes are design parameters with the values below.

* Candidates: P_Skip (P frames), the four FME candidates, Intra 16x16,
  Intra 4x4 and I_PCM, each predicted intra candidate with its chroma
  mode.
* Shortlists: the ``K_INTER = 3`` FME candidates of lowest FME cost (ties
  to 16x16, 16x8, 8x16, 8x8 in that order), the ``K_I16 = 2`` available
  Intra 16x16 modes of lowest SATD (ties to the lower mode number), and the
  ``K_C = 2`` available chroma modes of lowest Cb plus Cr SATD (ties to the
  lower mode number).
* Intra 4x4: per block in decoding order, the available modes are ranked by
  ``SATD + ((LAMBDA_MOTION_Q2[QP] * (mode == predicted ? 1 : 4)) >> 2)``, and
  the best ``K_I4 = 4`` (ties to the lower mode number) are coded in full.
  The block's choice is the lowest ``16 * SSD + LAMBDA_MODE_Q4[QP] * bits``,
  where bits counts the mode syntax and the block's residual with its real
  nC. Ties go to the lower mode number.
* Chroma of intra candidates: the ``K_C`` chroma modes are coded in full and
  the lowest ``16 * SSD + LAMBDA_MODE_Q4[QP] * bits`` is used by both intra
  candidates.
* Final choice: the lowest J among the valid candidates. Ties go to P_Skip,
  then the inter candidates in FME order, then Intra 16x16, then Intra 4x4,
  then I_PCM.
* A candidate is invalid when its macroblock_layer() exceeds 3,200 bits or a
  level cannot be coded with level_prefix at most 15. I_PCM is always valid.
  Its SSD is zero, so its cost is ``J = LAMBDA_MODE_Q4[QP] * R`` with R as
  given below. On noise at low QP it wins against a P_Skip of high
  distortion, and it is the choice when every other candidate is invalid.
* A macroblock without mb_qp_delta (P_Skip, or coded_block_pattern zero
  outside Intra 16x16) takes QP_pred as its QP, for deblocking and for the
  next macroblock's prediction.

Rate and distortion of a candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* R of a coded candidate is ``ue_len(mb_skip_run)`` of the skips pending
  before it (P slices only) plus its whole macroblock_layer(): mb_type,
  sub_mb_type, the intra prediction modes, mvd pairs, coded_block_pattern,
  mb_qp_delta when present, and every coded residual block with its real
  nC. A block of an 8x8 whose coded_block_pattern bit is zero, Intra 16x16
  AC blocks when the luma pattern is zero, and chroma blocks left out by the
  chroma pattern add no bits.
* R of P_Skip is zero. Its skip is charged to the next coded macroblock or
  to the closing run of the slice.
* The mvd of a partition is taken against the exact predictor of ITU-T
  H.264 clause 8.4.1.3 from the final vectors of the neighbours, so only
  the predictor differs from FME's estimate. The vector of a partition is
  the FME vector of its top-left 4x4 block.
* The luma pattern bit of an 8x8 is one when any of its blocks has a
  nonzero level (no coefficient is dropped after quantization). The chroma
  pattern is 2 when an AC level is nonzero, else 1 when a DC level is
  nonzero, else 0.
* SSD covers the 256 luma and 128 chroma samples of the reconstruction.
  The candidate is coded at the rate-control QP of the macroblock, and
  lambda is taken at that QP.
* R of I_PCM is ``ue_len(mb_skip_run)`` (P slices),
  ``ue_len(mb_type)``, pcm_alignment_zero_bits up to the next byte of the
  RBSP and 3,072 sample bits. The alignment is counted from the first bit
  of the slice header, so it depends on the exact slice header length
  (section Slice fit) and on the bits of the slice so far.

Schedule
~~~~~~~~

Candidates are compared in the order below, and a candidate replaces the
best one only when its J is strictly lower. The order gives the tie rules
above.

#. P_Skip (P frames): the exact P_Skip vector of clause 8.4.1.1 from the
   final neighbour vectors, luma and chroma prediction from the window.
#. The three shortlisted FME candidates, in candidate index order.
#. The four Intra 16x16 modes are ranked by luma SATD, and the two of the
   shortlist are coded in mode order with the kept chroma.
#. Intra 4x4, block by block in decoding order with the kept chroma. Each
   block's four trial modes are coded in mode order against the
   reconstruction of the blocks already chosen, and the winner's
   reconstruction feeds the next block. A trial's bits are its mode bits
   (1 for the predicted mode, else 4) and its block's CAVLC bits with the
   real nC, counted whether or not its 8x8 ends up coded.
#. I_PCM. Its J depends only on the slice position and QP, so we compare it
   with the new best at every comparison above, which gives the same choice.

The kept chroma is chosen before the first intra candidate. The four
chroma modes are ranked by SATD (Cb plus Cr), and the two of the shortlist
are coded in mode order. The chroma result with the lower
``16 * SSD + LAMBDA_MODE_Q4[QP] * bits`` is kept, where bits are
``ue_len(intra_chroma_pred_mode)`` and the chroma residual bits.

Early skip is honoured when the FME flag is set and the exact P_Skip
vector equals FME's estimated skip vector. MD then codes P_Skip and the
three FME candidates only, and neither the chroma modes nor the Intra 4x4
candidate are started. I_PCM is still compared, as at every evaluation.

The work itself runs in another order, so that the window reads of P_Skip
are hidden. FME reads the window most cycles and MD yields to it, so the 30
window reads of the P_Skip compensation take several times 30 cycles.

* The P_Skip compensation starts in the fifth cycle of the load, once the
  neighbour vectors are in. Its rows go straight into a reconstruction
  region of their own, and its J is set when the last row is in. The first
  comparison waits for it.
* The prediction of the first FME candidate is read during the load,
  beside the source.
* In P frames the two chroma modes are coded first, then the three FME
  candidates. The chroma modes overwrite the chroma prediction, so the
  first FME candidate's 8 chroma rows are read again once the last chroma
  block has been sent. The second and third FME candidates are each read
  once the one before has sent its last block, while that one drains and
  is compared.
* The Intra 16x16 candidates and Intra 4x4 follow as in I frames, where the
  order is chroma modes, Intra 16x16, Intra 4x4.

Every block of every candidate goes through the same units: gv_tq
transforms, quantizes and reconstructs one block a cycle,
two gv_rate lanes count the residual bits, gv_rate_mb adds the syntax of
the macroblock, and gv_intra ranks the intra modes and returns their
predictions. Results come back in issue order with a tag, which names the
block, the candidate kind and whether the levels, the reconstruction or
both are wanted. Lane 0 takes every block in the cycle its levels leave
gv_tq, with nC from the total_coeff of the neighbours already returned,
and lane 1 takes the DC blocks.

.. list-table:: Latencies in cycles
   :header-rows: 1

   * - Step
     - Cycles
   * - Levels and total_coeff after the block enters gv_tq
     - 6
   * - Residual bits of a block after its levels
     - 6
   * - Reconstruction and SSD after the block enters gv_tq
     - 12
   * - Dequantized DC after the DC operation
     - 8
   * - Macroblock bits and J after the request to gv_rate_mb
     - 4
   * - Intra 4x4 ranking and predictions after the neighbours
     - 8

Inter and intra candidates other than Intra 4x4 are coded one at a time:

* An inter candidate sends its 16 luma blocks and then the first pass of
  its 8 chroma blocks. Each chroma plane starts its DC operation when its
  fourth AC block returns its levels, and the chroma blocks go through
  gv_tq a second time with ``dcC`` for their reconstruction.
* An Intra 16x16 candidate sends its 16 luma blocks for levels and DC
  terms, starts the luma DC operation after the sixteenth, and sends the
  blocks again with ``dcY`` for their reconstruction.
* A chroma candidate codes its 8 chroma blocks in the same two passes.
* J is formed once every result of the candidate is back.

The Intra 16x16 and chroma search starts when the macroblock is loaded and
runs beside the P_Skip compensation. The prediction rows of a
shortlisted mode are read back from gv_intra (16 luma or 8 chroma rows,
two cycles of latency) before its candidate is coded.

The Intra 4x4 candidate also starts when the macroblock is loaded and runs
beside all others, because its chain of blocks is the longest path of the
decision. Its block takes these steps:

#. The neighbours come from the candidate's own reconstruction and the
   line buffers, and gv_intra ranks the nine modes.
#. The four trials enter gv_tq back to back. They take precedence over
   the other candidates, whose next block waits one cycle for each trial.
#. The rate and the reconstruction of a trial return together, 12 cycles
   after it entered. Its J is formed in the next cycle and compared in the
   one after.
#. The winner's levels, samples, total_coeff and mode are stored, and the
   next block's neighbours are taken from them.

A block takes 24 to 27 cycles this way, so the candidate takes at most
about 430 cycles from the load. Its J is formed once the earlier
candidates are compared, with the kept chroma.

Measured cost of this schedule (unit test ``tb_md`` under the make target
``unit``, 235 macroblocks of I and P frames 2 to 8 macroblocks wide and 2
or 3 high in the default build, and the 108 macroblocks of its I frames in
the build without the inter path). The testbench holds the window port for
FME in bursts of 2 to 31 cycles, which leaves MD about one cycle in four.

.. list-table::
   :header-rows: 1

   * - Figure
     - Budget
     - Measured
   * - First decision, token acceptance to the final record
     - 640
     - 610 largest and 505 mean (482 and 479 without the inter path)
   * - One Intra 4x4 block, search to choice
     - 36
     - 27 largest

Bound assertions hold both budgets in every run. A macroblock that is
decided again for slice fit takes a second pass, which the budget does not
cover (1,096 cycles largest with the output waits of the test).

Slice fit
---------

With a nonzero slice_max_bytes, mode decision keeps the exact size of the
open slice as if it were closed after the current macroblock. The size in
bytes is

``1 + ceil((H + B + C + 1) / 8)``

where 1 is the NAL header byte, ``H`` the slice header bits, ``B`` the sum
of ``GV_R_EST_BITS`` of the slice's macroblocks so far including the
current one, ``C`` the closing run code ``ue_len(run)`` when skips are
pending (zero otherwise), and the final 1 the rbsp_stop_one_bit before the
alignment zeros. The limit is ``slice_max_bytes - EP_RES``, because
emulation prevention bytes come on top of the RBSP.

Slice header length
~~~~~~~~~~~~~~~~~~~

``H`` is exact and uses the field values of section Bitstream:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - first_mb_in_slice
     - ``ue_len(first macroblock address)``
   * - slice_type (7 or 5)
     - 7 on I slices, 5 on P slices
   * - pic_parameter_set_id
     - 1
   * - frame_num
     - 16
   * - idr_pic_id (IDR only)
     - ``ue_len(idr_pic_id)``
   * - num_ref_idx_active_override_flag and ref_pic_list_modification_flag_l0 (P only)
     - 2
   * - dec_ref_pic_marking
     - 2 on IDR slices, 1 otherwise
   * - slice_qp_delta
     - ``se_len(slice QP - 26)``
   * - disable_deblocking_filter_idc
     - ``ue_len(idc)``
   * - slice_alpha_c0_offset_div2, slice_beta_offset_div2 (idc not 1)
     - ``se_len`` of each

Fit rule
~~~~~~~~

* When a macroblock, coded or skipped, takes the closed size over the
  limit and it is not the first macroblock of its slice, a new slice
  starts at that macroblock. The macroblock is decided again with the
  availability of the new slice, which costs one more mode decision pass.
  The previous slice closes with the skips pending before the macroblock.
  Its record carries ``GV_R_SLICE_START``, the closing run in
  ``GV_R_END_RUN`` and its code length in ``GV_R_END_BITS``.
* The new slice's QP is the frame QP, which becomes QP_pred of that
  macroblock, and its pending skip run starts at zero. The macroblock's QP
  is bounded again around this QP_pred (section Rate control, subsection
  Macroblock QP).
* A macroblock that exceeds the limit as the first of its slice is coded
  alone and flagged ``GV_R_OVERSIZE``.
* The last macroblock of the frame carries ``GV_R_SLICE_END`` and the
  closing run of the last slice.
* When the last macroblock of the frame starts its own slice and is
  skipped, its record carries the closing run of the previous slice in
  ``GV_R_END_RUN`` and ``GV_R_END_BITS`` as usual. The writer closes the
  one-macroblock slice with ``mb_skip_run`` = 1 (3 bits), and mode decision
  counts these 3 bits in the closed size of that slice and in ``mb_bits``.

Rate control
------------

Rate control works in the log domain. Bits fall by about half for every six
QP steps, so a ratio of two bit counts becomes a QP step of six times the
difference of their base-2 logarithms, and no division is needed. The frame
law sets the frame QP from a complexity learnt on the last frame of the same
type. The macroblock law then steers each macroblock's QP so that the frame
lands on its plan, from the bits spent so far and the model error they show.

The configuration comes from the frame's active configuration (CBR, QP,
QP_MIN, QP_MAX, I_QP_OFFSET ``IO``, TARGET ``T``, BUCKET ``B``, FULLNESS,
MB_RC). ``clip3(a, b, x)`` is ``min(max(x, a), b)``, ``>>`` on a signed
value rounds toward minus infinity, and every sum below is exact in the
width given.

Fixed-point primitives
~~~~~~~~~~~~~~~~~~~~~~

Logarithms are unsigned Q4 values (sixteenths). For ``x >= 1`` let ``p``
be the position of the leading one of ``x`` (``2^p <= x < 2^(p+1)``) and
``f`` the four bits below it, ``f = (x >> (p - 4)) & 15`` for ``p >= 4`` and
``f = (x << (4 - p)) & 15`` otherwise. Then

``L(x) = 16 * p + LOG2_FRAC[f]``, and ``L(0) = 0``.

``LOG2_FRAC[f] = round(16 * log2(1 + (2f + 1) / 32))`` takes the middle of
each sixteenth, so the error of ``L`` stays within 0.07 of an octave:

.. code-block:: text

   LOG2_FRAC = 1 2 3 5 6 7 8 9 10 11 12 13 13 14 15 16

A bit count ``b`` spent at QP ``q`` is carried to the frame QP ``QPF`` by
``scale(b, q) = (b * EXP6_Q8[r] * 2^a) >> 8`` (rounded down), where
``q - QPF = 6a + r`` with ``r`` in 0..5. For ``a >= 0`` this is
``(b * EXP6_Q8[r]) << a >> 8``, and for ``a < 0`` it is
``(b * EXP6_Q8[r]) >> (8 - a)``. The table holds ``round(256 * 2^(r/6))``:

.. code-block:: text

   EXP6_Q8 = 256 287 323 362 406 456

A step in Q4 becomes QP steps as ``(6 * D + 8) >> 4``.

The law has five constants. They were chosen on the reference model alone
(``make rate-model``) over the 60-frame runs of ``make rate`` on two clips,
testsrc2 at 176x144 and the 320x240 clip of mandelbrot, a cut to testsrc2
and a noise section (recipe ``mandelbrot_cut_noise_qvga``). SHARE_SHIFT,
SHARE_LIMIT and M_LIMIT came with the first statement of the law and kept
their values over those runs, and RAMP (first 160) and M_DEAD were set on
them. No constant was chosen on any other clip. The clips of ``make
rate-unseen-model`` were added with the constants fixed, and so were the
clips of ``make rate-new-model``.

The model error was first measured against the whole row plan, the
profile's share blended with a uniform share. On the unseen bars it read
rows that were skipped in the previous frame and again in the current one
as content far cheaper than the model, because the uniform half of the plan
gives them bits that they never spend. It is now measured against the
profile's share alone, so such rows carry no weight in it. No constant
changed with it.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Use
   * - SHARE_SHIFT
     - 3
     - share of the bucket's distance from its mid level taken into one frame's plan
   * - SHARE_LIMIT
     - 5
     - that share is bounded to ``T >> SHARE_LIMIT``
   * - RAMP
     - 320
     - the weight of the model error reaches 16/16 at 16/RAMP of the profile's share
   * - M_LIMIT
     - 48
     - bound of the model error term, in Q4 octaves
   * - M_DEAD
     - 10
     - dead zone of the model error term, in Q4 octaves

Stream state
~~~~~~~~~~~~

Each stream keeps the following state. A stream reset and the block reset
clear the initialised flag and every valid flag.

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - initialised
     - 1
     - set at the stream's first request
   * - ``F``
     - 32, unsigned
     - bucket fullness in bits
   * - ``C_I``, ``C_P`` and their valid flags
     - 13, signed Q4
     - complexity of the last DONE I frame and P frame
   * - profile valid, ``PW``, ``PH``
     - 1, 7, 7
     - a usable row profile and the frame size it was taken at
   * - ``RT``
     - 31
     - sum of the profile's rows
   * - ``R[r]``, ``r`` in 0..PH-1
     - 24 each
     - the profile, one word per macroblock row, held in a RAM

Frame QP
~~~~~~~~

At dispatch the control unit asks for the frame QP of a frame of ``N``
macroblocks, I (IDR or not) or P. When the initialised flag is clear it is
set and ``F = FULLNESS``.

With CBR clear, ``QPF = clip3(0, 51, QP + IO)`` with ``IO`` added for I
frames only, and ``T' = T``.

With CBR set, the frame's plan is

* ``d = F - (B >> 1)``, signed,
* ``e = clip3(-(T >> SHARE_LIMIT), T >> SHARE_LIMIT, d >> SHARE_SHIFT)``,
* ``T' = min(2^24 - 1, T - e)``.

A bucket above its mid level means the stream has spent more than its
target, so the plan falls. The bound keeps ``T'`` within ``T >> SHARE_LIMIT``
of ``T``. ``C`` is ``C_I`` for an I frame and ``C_P`` for a P frame.
When that complexity is valid,

``QPF = clip3(QP_MIN, QP_MAX, (C - 6 * (L(T') - L(N)) + 8) >> 4)``,

and otherwise ``QPF = clip3(QP_MIN, QP_MAX, QP + IO)`` with ``IO`` added
for I frames only.

The response carries ``QPF`` and ``T'``, which the control unit writes into
the descriptor fields QP and TARGET. When the frame starts in its slot, rate
control records with the slot whether the frame is CBR, its ``T``, ``B``
and whether it is an I frame. A configuration committed while the frame is
in flight therefore applies from the next dispatch of the stream. A
retarget, a resize or a new bucket take effect at that dispatch through
``T'`` and ``N``, with no settling period, and ``F`` and both
complexities carry across it.

Frame completion
~~~~~~~~~~~~~~~~

When a frame completes DONE with ``NB`` bits (the bitstream writer's count
of the frame's NAL units, start codes, headers and emulation prevention
included, its bytes in the ring times 8), the stream's state changes as
follows. A frame that does not complete DONE (OVERFLOW, ABORTED, CANCELLED,
BUS_ERROR or CONFIG_ERROR) changes nothing except the profile's valid flag,
which its frame start cleared. Other streams are never touched.

1. For a CBR frame, ``F = clip3(0, B, F + NB - T)`` with the frame's own
   ``T`` and ``B``, computed without overflow.
2. For every frame, the frame's measured complexity is
   ``CM = 16 * QPF + 6 * (L(S_N) - L(s_N)) + 6 * (L(NB) - L(N))``, with the
   slot's sums of section Macroblock QP after all ``N`` reports. The first
   two terms are the frame's average macroblock QP in Q4, each macroblock
   weighted by its bits, so no division by ``N`` is needed. The complexity
   of the frame's type becomes ``(C + CM) >> 1`` when it was valid and
   ``CM`` otherwise, and its valid flag is set. The average damps the
   frame law, which otherwise overshoots from frame to frame on content
   whose bits change faster than one octave per six QP steps.
3. For every frame, the profile becomes the rows the frame wrote, ``RT``
   their sum, ``PW`` and ``PH`` the frame's size, and it is marked valid.

Macroblock QP
~~~~~~~~~~~~~

The QP moves within a frame only when the frame's descriptor has MB_RC set
(MB_RC and CBR). Otherwise every macroblock requests ``QPF``. The slot's
sums below run in every frame, because the completion uses them.

For a frame of ``W`` by ``H`` macroblocks (``N = W * H``) with plan ``T'``
and frame QP ``QPF``, mode decision reports for each macroblock ``j`` in
raster order its bits ``b_j`` (``mb_bits``, its final decision with the
skip-run and slice-end bits charged as section Slice fit says, and a
slice's closing run counted in the macroblock whose record carries it,
which is the next slice's first or the frame's last) and its coded QP
``q_j`` (the QP of its record: ``QP_j`` below when the macroblock carries
mb_qp_delta, and otherwise QP_pred). After ``k`` reports the slot holds

* ``s_k``, the sum of ``b_j`` for ``j < k`` (27 bits),
* ``S_k``, the sum of ``scale(b_j, q_j)`` for ``j < k`` (35 bits),
* ``P_k``, the sum of ``v(j / W)`` for ``j < k`` (46 bits), the plan of
  the reported macroblocks, with ``P_N`` the plan of the whole frame
  (``2 * N * RT`` with the profile, ``N`` without it),
* ``U_k``, the sum of ``u(j / W)`` for ``j < k`` (45 bits), the profile's
  share of the reported macroblocks, with ``U_N`` that of the whole frame
  (``N * RT`` with the profile, ``N`` without it).

Row ``r`` of the plan weighs ``v(r) = R[r] * H + RT`` per macroblock when
the profile is used, and ``v(r) = 1`` otherwise. That is the previous
frame's row share blended half and half with a uniform share, so that a row
that was nearly free in the previous frame still gets at least half of a
uniform row's bits. The profile's own share of row ``r`` is
``u(r) = R[r] * H`` per macroblock with the profile and ``u(r) = 1``
without it. The profile is used when, at the frame start, it is
valid, ``PW = W``, ``PH = H`` and ``RT > 0``. The frame start then clears
the stream's profile valid flag, because the frame overwrites the rows as it
runs: when the last macroblock of row ``r`` is reported, ``R[r]`` becomes
``min(2^24 - 1, sum of scale(b_j, q_j) over the row)``. The plan only ever
reads the previous frame's word of a row, before the frame writes it.

Macroblock ``i`` requests a QP computed from ``k = max(0, i - 1)``
reports. The request of macroblock ``i`` depends on the reports up to
macroblock ``i - 2``, which gives rate control the whole decision time of
macroblock ``i - 1`` to compute it. The budget left is ``BL = T' - s_k``,
signed.

* When ``BL <= 0`` the budget is spent and ``q_i = QP_MAX``.
* Otherwise

  - ``w`` is the number of ``n`` in 1..16 for which
    ``RAMP * U_k >= n * U_N``, the weight of the model error in
    sixteenths,
  - ``g = clip3(-M_LIMIT, M_LIMIT, L(S_k) + L(U_N) - L(U_k) - L(T'))``,
    the model error ``m = S_k / (T' * U_k / U_N)`` in Q4 octaves,
  - ``lm = g - M_DEAD`` when ``g > M_DEAD``, ``lm = g + M_DEAD`` when
    ``g < -M_DEAD``, and ``lm = 0`` otherwise or when ``w = 0``,
  - ``lr = L(P_N - P_k) + L(T') - L(P_N) - L(BL)``, the plan of the
    macroblocks not yet reported over the budget left,
  - ``D = ((w * lm) >> 4) + lr``,
  - ``q_i = clip3(QP_MIN, QP_MAX, QPF + ((6 * D + 8) >> 4))``.

With ``k = 0``, ``lr = 0`` and ``w = 0``, so the first two macroblocks of a
frame request ``QPF``. ``m`` is the ratio of the bits spent to the bits that
the previous frame's profile foretells for the same macroblocks, both at
the frame QP, so a frame whose content costs more or less than the
complexity foretold moves its QP at once instead of only after the error
has built up. Its weight ramps from 0 to 1 over the first twentieth of the
profile's share, so that the first macroblocks' noise is not taken for a
model error. Rows that were free in the previous frame add nothing to
``U_k``, so while a frame runs through them the weight stays where it was
and ``g`` is not lowered by the bits they do not spend. The budget term
still plans with ``v``, so such a row keeps the half of a uniform row that
protects a row which turns expensive. The dead zone keeps the term out of
frames that match the model to within about 1.5 times either way, where
the row plan, not the content, explains most of the error.

Mode decision bounds the request in every decision pass:
``QP_i = clip3(max(0, QP_pred - DQP_MAX), min(51, QP_pred + DQP_MAX), q_i)``.
QP_pred is the slice QP at the first macroblock of a slice and otherwise the
QP of the previous macroblock in decoding order. The slice QP is always the
frame QP, also for a slice opened by a second decision pass. No report comes
between the two passes of a macroblock, so the second pass takes the same
``q_i``, now bounded around ``QPF``. Every candidate is evaluated at
``QP_i``. A chosen mode without mb_qp_delta keeps QP_pred as its QP, and the
rate of a mode with mb_qp_delta counts ``se_len(QP_i - QP_pred)``, which the
writer emits. With MB_RC 0, ``q_i = QPF = QP_pred = QP_i`` everywhere.

The host sets TARGET to the bit rate divided by the frame rate, rounded
down. An aborted or cancelled frame, or a new frame in the slot, restarts
the slot's sums at the next frame start.

Landing after a content jump
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These bounds say where a frame lands when its content costs ``m`` times
what the plan assumed at ``QPF``. The figure is ``R = s_N / T'``, the
macroblock bits over the plan, because the headers are outside the
macroblock law. The bounds are first-order. The plan is taken as
continuous, the profile's share as equal to the plan's (``U_k / U_N =
P_k / P_N``, as it is without a profile or with a uniform one), the content
as ``m`` times the plan everywhere with its bits halving every six QP
steps, and neither QP_MIN nor QP_MAX is reached. The model error's move to
the profile's share changes nothing in them under these assumptions.

From ``16 / RAMP`` of the plan on, ``w`` is 16 and ``g`` is ``16 log2 m``.
The model error term then takes out all of the error but the dead zone,
and the budget term is left with a residual ratio ``r``:

* ``r = m`` when ``|log2 m| <= M_DEAD / 16``,
* ``r = 2^(M_DEAD / 16) = 1.54`` above that, and ``r = 0.65`` below it.

With ``x`` the share of the plan not yet reported, the budget term codes
each macroblock at ``r * BL / x`` times its plan, so ``BL`` falls as
``x^r``.

Content below the model (``m < 1``). From ``x0 = 1 - 16 / RAMP`` on,
``BL <= T' * (x / x0)^r``. The last request sees the plan of the last two
macroblocks ahead, because of the one report of delay, so

``R >= 1 - ((2 / N) / (1 - 16 / RAMP))^r``.

At ``N = 99`` this is 0.918. A law without the model error term has
``r = m`` and lands near 0.79 at ``m = 0.4`` and 0.62 at ``m = 0.25``.
Content that is cheaper towards the end of the frame than its plan lands
lower.

Content above the model (``m > 1``). The budget term pays back what the
frame overspends while the QP can still rise, so the overshoot is bounded
by the overspend before the QP reaches the content, none of it paid back.
That is the first two macroblocks, the ramp over ``16 / RAMP`` of the plan,
and the ``c = ceil(6 * log2(m / r) / DQP_MAX)`` macroblocks that the QP
takes to climb to the model error term's step. The climb starts again at
every slice start, where QP_pred is ``QPF``. With ``n`` slice starts after
the first macroblock,

``R <= 1 + (m - 1) * ((2 + c * (1 + n)) / N + 16 / RAMP)``.

At ``N = 99``, DQP_MAX 4 and no slice start this is 1.136 at ``m = 2.5``
and 1.302 at ``m = 4``.

A hot last row (DR-10). The profile gives every row at least half of a
uniform row, ``T' / (2N)`` a macroblock. When the last row's content costs
``b`` bits a macroblock at ``QPF``, the row's first two macroblocks are
coded before its first report counts, the QP then climbs DQP_MAX a
macroblock, and no plan is left to pay back. The rows before it are taken
to land on their plan. The bound leaves out the model error term, which in
this row can only raise the QP, because the row's bits enter ``S_k`` while
its nearly free profile adds almost nothing to ``U_k``. With ``a = 2 N b / T'``,
``c = ceil(6 * log2(a) / DQP_MAX)`` and ``n`` slice starts in the row,

``R <= 1 + (2 + c * (1 + n)) * (b - T' / (2N)) / T'``.

At ``b = 100``, ``T' = 6,000``, ``N = 99`` and DQP_MAX 2 this is 1.093.

Request bus
~~~~~~~~~~~

The control unit asks for the frame QP once per dispatched frame with a
pulse on ``rc_req_valid`` and waits for the one-cycle ``rc_rsp_valid`` pulse
(``rc_rsp_qp`` is ``QPF``, ``rc_rsp_target`` is ``T'``). With the request
it gives ``rc_req_nmb`` (14 bits, ``N`` of the frame's configuration). It
sends ``rc_upd_*`` once per DONE frame and ``rc_clr_*`` at a stream reset.
At most one request and one update wait at a time, and updates come at
least eight cycles apart. Mode decision gives ``mb_bits_qp`` (the coded QP
``q_j``, 6 bits) with every ``mb_bits`` report. The 128-bit ``rc_req_cfg`` carries the
frame's configuration:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 5:0
     - QP
   * - 11:6
     - QP_MIN
   * - 17:12
     - QP_MAX
   * - 23:18
     - I_QP_OFFSET (signed)
   * - 24
     - CBR
   * - 25
     - MB_RC
   * - 28:26
     - DQP_MAX
   * - 55:32
     - TARGET
   * - 87:56
     - BUCKET
   * - 119:88
     - FULLNESS
   * - 31:29, 127:120
     - 0

Deblocking
----------

The deblocking filter follows ITU-T H.264 clause 8.7 with the decisions
below. Edges are filtered per macroblock in decoding order: luma vertical
edges left to right, luma horizontal edges top to bottom, then chroma the
same way. Results equal a decoder's picture bit for bit.

Edge strength
~~~~~~~~~~~~~

For a luma line across an edge between 4x4 blocks ``p`` and ``q`` (one
reference frame, frame macroblocks only):

.. list-table::
   :header-rows: 1

   * - bS
     - Condition, first match
   * - 0
     - the edge is not filtered (see below)
   * - 4
     - MB edge and ``p`` or ``q`` is in an intra or I_PCM macroblock
   * - 3
     - internal edge of an intra or I_PCM macroblock
   * - 2
     - ``p`` or ``q`` has nonzero luma coefficients (``GV_F_NZ``)
   * - 1
     - the vectors differ by 4 or more quarter pels in x or y
   * - 0
     - otherwise

A chroma line takes the bS of the luma line it covers: chroma edges 0 and 4
use luma edges 0 and 8, and chroma line ``k`` uses luma line ``2k``.

* The left MB edge is not filtered in column 0, the top MB edge not in row
  0. With ``disable_deblocking_filter_idc`` 1 nothing is filtered. With idc
  2 an MB edge is not filtered when the neighbour's slice index differs.
* ``qPp`` and ``qPq`` are the QPs of the two macroblocks (``GV_F_QP``), 0
  for I_PCM. Chroma uses ``QPc`` of each side from ``chroma_qp_index_offset``
  and Table 8-15 before averaging.
* ``indexA = clip(qPav + 2*slice_alpha_c0_offset_div2, 0, 51)`` and
  ``indexB`` likewise with ``slice_beta_offset_div2``, with
  ``qPav = (qPp + qPq + 1) >> 1``. Alpha, beta and tc0 come from Tables
  8-16 and 8-17.

Schedule and line buffer
~~~~~~~~~~~~~~~~~~~~~~~~

* A working area in flops holds the previous and the current macroblock
  with four luma and two chroma rows above them. Loading takes 24
  reconstruction reads plus six line-buffer reads in parallel. The filter
  then handles one line a cycle in two pipeline stages, 192 lines per
  macroblock. Lines in flight never share a sample.
* The line buffer keeps luma rows 12 to 15 and chroma rows 6 and 7 of
  every macroblock of the row above (96 bytes per MB, 11,520 bytes for 120
  MBs). A second buffer keeps the above row's intra flag, bottom nonzero
  flags and vectors, QP, I_PCM flag and slice index.

Writeback
~~~~~~~~~

A sample is written once it is final:

* luma rows 0 to 12 and chroma rows 0 to 6 of MB ``x - 1`` after MB ``x``
  of the same row, and of the row's last MB after that MB itself;
* luma rows 13 to 15 and chroma row 7 of MB ``(x, y-1)`` after MB
  ``(x, y)``;
* every row of the last MB row after its own macroblock and right
  neighbour.

Final rows are gathered per group of four MB columns into one of two
staging halves. A group becomes one burst of four beats per final picture
row, at byte ``64G``: its luma rows, its chroma rows, then the rows of the
MB row above. That is 20 bursts in the first MB row, 24 in the middle rows
and 28 in the last (24 when the picture is one MB row high). Beats past the picture width carry
no strobes, so no byte outside the MB-aligned picture is written. A
macroblock waits before its output step while the half it writes is still
being sent.

``done_valid`` for a frame follows the last B response of its last burst,
with ``GV_ST_BUS_ERROR`` if any B response of the frame was an error. A
killed frame stops at once, sends no new burst, finishes the W beats of a
burst already accepted, and reports nothing.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Target
     - Measured (``make unit``, test dbf)
   * - Cycles between MB starts, AW and W ready 90%, B delay 0 to 40
     - 400
     - 327 at most

Bitstream
---------

Every slice is written with ``nal_ref_idc = 3`` and four-byte start codes.
An IDR frame is preceded by an SPS and a PPS. The field values are:

.. list-table::
   :header-rows: 1

   * - Syntax element
     - Value
   * - profile_idc
     - 66
   * - constraint_set0_flag, constraint_set1_flag
     - 1, 1 (the other constraint flags and reserved bits are 0)
   * - level_idc
     - the stream's configured level
   * - seq_parameter_set_id, pic_parameter_set_id
     - 0, 0
   * - log2_max_frame_num_minus4
     - 12 (frame_num is 16 bits)
   * - pic_order_cnt_type
     - 2
   * - max_num_ref_frames, gaps_in_frame_num_value_allowed_flag
     - 1, 0
   * - pic_width_in_mbs_minus1, pic_height_in_map_units_minus1
     - WMB - 1, HMB - 1
   * - frame_mbs_only_flag, direct_8x8_inference_flag
     - 1, 1
   * - frame_cropping_flag
     - 1 when W or H is not a multiple of 16, with
       frame_crop_right_offset = (16*WMB - W)/2 and
       frame_crop_bottom_offset = (16*HMB - H)/2, left and top 0
   * - vui_parameters_present_flag
     - 0
   * - entropy_coding_mode_flag, bottom_field_pic_order_in_frame_present_flag
     - 0, 0
   * - num_slice_groups_minus1
     - 0
   * - num_ref_idx_l0_default_active_minus1, num_ref_idx_l1_default_active_minus1
     - 0, 0
   * - weighted_pred_flag, weighted_bipred_idc
     - 0, 0
   * - pic_init_qp_minus26, pic_init_qs_minus26
     - 0, 0
   * - chroma_qp_index_offset
     - the stream's configured offset
   * - deblocking_filter_control_present_flag
     - 1
   * - constrained_intra_pred_flag, redundant_pic_cnt_present_flag
     - 0, 0

Slice header fields:

* first_mb_in_slice,
* slice_type 7 for I and 5 for P,
* pic_parameter_set_id 0,
* frame_num, 0 at an IDR and then one more per completed frame, modulo
  65,536,
* idr_pic_id on IDR slices, one more per completed IDR, modulo 65,536,
* num_ref_idx_active_override_flag 0 and ref_pic_list_modification_flag_l0
  0 on P,
* dec_ref_pic_marking with no_output_of_prior_pics_flag 0 and
  long_term_reference_flag 0 on IDR, and adaptive_ref_pic_marking_mode_flag
  0 otherwise,
* slice_qp_delta equal to the slice QP minus 26,
* disable_deblocking_filter_idc as configured, and the two offsets when it
  is not 1.

The slice QP is the QP_pred of its first macroblock, which is the frame QP
for every slice.

We derive the slice QP from the record of the slice's first macroblock as
``GV_R_QP - GV_R_DQP``. MD keeps ``GV_R_DQP`` at 0 when the macroblock has
no mb_qp_delta, so the value is the first macroblock's QP_pred either way.

NAL units
~~~~~~~~~

Every NAL unit starts with the four bytes 00 00 00 01 and the header byte
0x67 (SPS), 0x68 (PPS), 0x65 (IDR slice) or 0x61 (other slice). Emulation
prevention applies to every byte after the header byte. A 0x03 is inserted
before any byte of value 0 to 3 that follows two zero bytes of the payload,
and the inserted byte restarts the zero count.

Slices
~~~~~~

* A record with ``GV_R_SLICE_START`` that is not the frame's first
  macroblock closes the previous slice before anything else: in a P slice
  ``ue(GV_R_END_RUN)`` when the run is not zero, then
  rbsp_slice_trailing_bits. The new slice header follows.
* The frame's first record starts a slice whether or not its flag is set.
  On an IDR frame the SPS and the PPS come first.
* After the frame's last record (``GV_TOK_FRM_LAST``, which also carries
  ``GV_R_SLICE_END``) the last slice closes the same way with that record's
  ``GV_R_END_RUN``.
* When the frame's last record also starts a slice, its ``GV_R_END_RUN``
  and ``GV_R_END_BITS`` belong to the previous slice. The final one-macroblock
  slice then closes with mb_skip_run 1 when that macroblock is skipped and
  with no run otherwise, and that closing is not compared against the record.

Macroblock layer
~~~~~~~~~~~~~~~~

The writer takes every value from the record and decides nothing itself,
apart from the I_PCM mb_type. In syntax order it writes:

* mb_skip_run (``GV_R_SKIP_RUN``) before every coded macroblock of a P
  slice, a run of zero included. A skipped macroblock writes nothing.
* mb_type as ``GV_R_MBTYPE``, except I_PCM, which is written as 25 in an I
  slice and 30 in a P slice whatever the field holds.
* For I_PCM, pcm_alignment_zero_bits and then the 384 samples. Level block
  ``b`` entry ``i`` (low 8 bits) is sample ``16*b + i`` in syntax order:
  256 luma in raster order, then 64 Cb and 64 Cr in raster order.
* For P_8x8 (mb_type 3 in a P slice), the four sub_mb_type values of
  ``GV_R_SUBTYPE``, the first 8x8 in the low bits.
* For Intra 4x4, per block in decoding order, a single 1 when the code in
  ``GV_R_I4MODE`` is 8, otherwise a 0 and the three low bits of the code as
  rem_intra4x4_pred_mode.
* intra_chroma_pred_mode (``GV_R_CMODE``) for Intra 4x4 and Intra 16x16.
* ``GV_R_NMVD`` mvd pairs, x then y, in record order. No ref_idx is written.
* coded_block_pattern except for Intra 16x16, mapped through ITU-T H.264
  Table 9-4 with the Intra_4x4 column for Intra 4x4 and the Inter column for
  P macroblocks.
* mb_qp_delta when coded_block_pattern is not zero or the macroblock is
  Intra 16x16.
* The residual blocks below, in this order, each as in ITU-T H.264 clause
  9.2 with nC from ``GV_R_NC``.

.. list-table::
   :header-rows: 1

   * - Block index
     - Written when
     - maxNumCoeff
     - Level buffer entries
   * - 16 (Intra 16x16 DC)
     - Intra 16x16
     - 16
     - scan positions 0..15 at 0..15
   * - 0..15 (luma, decoding order)
     - bit ``b/4`` of coded_block_pattern
     - 15 for Intra 16x16, else 16
     - scan 1..15 at 0..14 for Intra 16x16, else 0..15 at 0..15
   * - 17, 18 (Cb and Cr DC)
     - chroma pattern 1 or 2
     - 4 (nC -1)
     - 0..3
   * - 19..22, 23..26 (Cb and Cr AC)
     - chroma pattern 2
     - 15
     - scan 1..15 at 0..14

TotalCoeff and TrailingOnes come from the levels themselves. The bound
checker asserts that the nonzero count equals ``GV_R_TC`` of the block and
that no level needs a level_prefix above 15.

Bit counts
~~~~~~~~~~

The writer counts the bits of each macroblock (its mb_skip_run, then
macroblock_layer with the PCM alignment bits) and the bits of each closing
run. A skipped macroblock counts 0, and a closing run that is not written
counts 0. The bound checker asserts that these equal ``GV_R_EST_BITS`` and
``GV_R_END_BITS``.

Output and completion
~~~~~~~~~~~~~~~~~~~~~

Bytes leave in beats of 16, first byte in bits 7:0. Only the beat with
``bs_last`` may be shorter, and it may be empty. The frame report holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - done_bits
     - 8 times the frame's bytes, start codes, header bytes and emulation
       prevention bytes included (the output DMA's byte count of a DONE
       frame, times 8)
   * - done_qp_sum
     - sum of ``GV_R_QP`` over every record of the frame, skipped ones
       included
   * - done_oversize
     - number of NAL units longer than slice_max_bytes (header byte and
       payload with emulation prevention bytes, start code excluded),
       saturating at 255, and 0 when slice_max_bytes is 0

A killed slot gets no report. Its records are dropped at once without a
release, and its bytes still in the writer are discarded. A beat already
offered to the output DMA stays offered, and the output DMA drops it.

Throughput
~~~~~~~~~~

The sequencer issues one syntax element a cycle, and four cycles pass
between a macroblock's release and the next one's first element. A
residual block takes its TotalCoeff plus three cycles (read, load and the
total_zeros and run_before element), two with no coefficient and one when
it is left out, so coefficients flow at one a cycle. The packer takes an
element when at most 8 bits remain after the byte it drains in that cycle,
and drains one byte a cycle. The emulation prevention stage passes one
byte a cycle, its own inserted bytes included. A full 16-byte beat leaves
for the output DMA in the cycle the next byte enters it. The two rates
overlap only through the bytes held between them (architecture note,
section Bitstream and completion), so a macroblock takes about the cycles
of its blocks under 8 bits a cycle plus the bytes of its blocks above. The
3,200-bit limit on macroblock_layer is 400 bytes, or 600 cycles even with
an emulation prevention byte after every second payload byte, but a
macroblock that mixes both kinds of block takes up to 680 cycles against
the 640-cycle stage budget (verification note, Known issues). The
bitstream writer's unit test (``make unit``, tb_bsw) ran 58 frames of 99
macroblocks in 924,857 cycles, about 160 cycles per macroblock, with the
output ready 70% of the time.
This is random content, not the 1080p throughput run.

CABAC entropy coding
--------------------

A stream codes its slices with CAVLC (Constrained Baseline, profile_idc 66)
or with CABAC (Main, profile_idc 77). Both kinds stay within the same
bounds: I and P slices, one reference frame, 4:2:0, frame macroblocks, no
weighted prediction and no 8x8 transform. Every decision of the sections
above holds for CABAC streams too, except where this section replaces it:
the rate of a candidate, the slice fit and the slice data. The reference
model implements the section (``make model``). The RTL does not have it
yet.

The standard's clause 9.3 defines the coding. We give only what the
encoder decides beyond it and the figures that verification needs.

Configuration
~~~~~~~~~~~~~

ENTROPY is a PPS field, so a change takes effect only at an IDR with a new
SPS and PPS, like a change of WIDTH or HEIGHT. CABAC_INIT_IDC is written
in every P slice header and takes effect at any frame boundary. The fields
below are planned for the interface note and are not in the RTL.

.. list-table:: Planned register fields
   :header-rows: 1

   * - Register
     - Field
     - Meaning
   * - CAPS (0x004)
     - [9] CABAC
     - the build codes CABAC streams
   * - CFG_SEQ (0x24)
     - [16] ENTROPY
     - 0 CAVLC (Constrained Baseline), 1 CABAC (Main). A change is a
       sequence-level change, so the frame it applies to is an IDR.
   * - CFG_CABAC (0x58, new, RW, shadow, reset 0)
     - [1:0] CABAC_INIT_IDC
     - cabac_init_idc of P slices, 0 to 2
   * - CFG_STATUS.RESULT
     - code 10
     - ENTROPY 1 in a build without CAPS.CABAC, or CABAC_INIT_IDC 3

The SPS and PPS of a CABAC stream differ from the table of section
Bitstream in three fields: profile_idc 77, constraint_set0_flag 0 with
constraint_set1_flag 1, and entropy_coding_mode_flag 1. A P slice header
carries cabac_init_idc after dec_ref_pic_marking, so the slice header
length ``H`` of section Slice fit gains ``ue_len(CABAC_INIT_IDC)`` on P
slices.

Slice data
~~~~~~~~~~

* cabac_alignment_one_bit fills the slice header up to the next byte.
* Every macroblock of a P slice starts with mb_skip_flag. There is no
  mb_skip_run, so ``GV_R_SKIP_RUN``, ``GV_R_END_RUN`` and
  ``GV_R_END_BITS`` are 0.
* end_of_slice_flag follows every macroblock, skipped ones included. It is
  1 after the slice's last macroblock, and the encoder then flushes
  (clause 9.3.4.5). The flush writes the rbsp_stop_one_bit, and
  rbsp_alignment_zero_bit follows.
* I_PCM codes the terminate bin of its mb_type as 1 and flushes, then
  writes pcm_alignment_zero_bit and the 384 samples, and restarts the
  arithmetic encoder (clause 9.3.1.2). The contexts keep their states.
* cabac_zero_words follow the slice when the bin rule of subsection Writer
  requires them.

Contexts
~~~~~~~~

The encoder uses 248 context variables: ctxIdx 3 to 23, 40 to 53, 60 to 69
and 73 to 275. Each holds pStateIdx (6 bits) and valMPS. MD and the writer
each hold a set. Both initialize every context at the start of every slice
by clause 9.3.1.1 from the (m, n) of Tables 9-12, 9-13, 9-15 and 9-17 to
9-21, with SliceQPY the slice QP, the I column in I slices and the column
of CABAC_INIT_IDC in P slices. A slice that MD opens for slice fit
initializes MD's set before the macroblock is decided again. Both units
initialize four contexts a cycle, 62 cycles, which the slice header
absorbs.

Binarization and context selection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every element follows clause 9.3.2 for its binarization and clause
9.3.3.1 for its ctxIdx. The tables below name the bins the encoder codes.

.. list-table::
   :header-rows: 1

   * - Element
     - Bins and ctxIdx
   * - mb_skip_flag
     - one bin, ``11 + a + b``
   * - mb_type, I slice
     - Table 9-36. Bin 0 at ``3 + a + b``, the terminate bin, then 6 (luma
       pattern 15), 7 (chroma pattern nonzero), 8 (chroma pattern 2, only
       when the previous bin is 1), 9 and 10 (prediction mode, high bit
       first)
   * - mb_type, P slice
     - prefix of Table 9-37 at 14, 15 and 16 (16x16 and 8x8) or 17 (16x8
       and 8x16). An intra macroblock codes prefix 1 at 14 and the Table
       9-36 string at 17, the terminate bin, 18, 19, 19 (chroma pattern 2)
       and 20 for every later bin
   * - sub_mb_type
     - Table 9-38 at 21, 22, 23
   * - prev_intra4x4_pred_mode_flag, rem_intra4x4_pred_mode
     - 68, then three bins at 69, least significant bit first
   * - intra_chroma_pred_mode
     - truncated unary up to 3, bin 0 at ``64 + a + b``, later bins at 67
   * - mvd_l0
     - UEG3, uCoff 9, signed. Prefix bin 0 at ``40 + inc`` (x) or
       ``47 + inc`` (y), bins 1, 2 and 3 at offset 3, 4 and 5, bins 4 to 8
       at offset 6. Suffix and sign bypass.
   * - coded_block_pattern
     - four luma bins in 8x8 order at ``73 + a + 2b``, chroma bin 0 at
       ``77 + a + 2b``, chroma bin 1 (pattern 2, coded when the pattern is
       nonzero) at ``81 + a + 2b``
   * - mb_qp_delta
     - unary of the mapped value of Table 9-3, bin 0 at ``60 + p``, bin 1
       at 62, later bins at 63
   * - coded_block_flag
     - ``85 + 4 * cat + a + 2b``
   * - significant_coeff_flag, last_significant_coeff_flag
     - ``105`` or ``166`` plus 0, 15, 29, 44, 47 for cat 0 to 4, plus the
       scan position (``min(position, 2)`` for cat 3)
   * - coeff_abs_level_minus1
     - UEG0, uCoff 14. Prefix at ``227`` plus 0, 10, 20, 30, 39 for cat 0
       to 4 plus the increment of clause 9.3.3.1.3. Suffix bypass.
   * - coeff_sign_flag
     - bypass
   * - end_of_slice_flag
     - terminate bin

The block categories are 0 Intra 16x16 DC (16 coefficients), 1 Intra
16x16 AC (15), 2 luma 4x4 (16), 3 chroma DC (4) and 4 chroma AC (15), in
the levels layout of section Macroblock layer.

``a`` comes from the left neighbour and ``b`` from the upper one.
Neighbours in another slice or outside the picture are unavailable.
``p`` comes from the previous macroblock in decoding order, when it is in
the slice.

.. list-table:: Neighbour terms (1 when the condition holds)
   :header-rows: 1

   * - Element
     - Condition
   * - mb_skip_flag
     - the neighbour is available and not P_Skip
   * - mb_type bin 0, I slice
     - the neighbour is available and Intra 16x16 or I_PCM
   * - intra_chroma_pred_mode
     - the neighbour is available, Intra 4x4 or Intra 16x16, and its
       chroma mode is not DC
   * - coded_block_pattern, luma
     - the neighbouring 8x8 (in the same macroblock or the neighbour) is
       available, not in I_PCM, and its pattern bit is 0, P_Skip included
   * - coded_block_pattern, chroma bin 0 (bin 1)
     - the neighbour is available and I_PCM, or is neither P_Skip nor
       I_PCM with a chroma pattern above 0 (equal to 2)
   * - mb_qp_delta (``p``)
     - the previous macroblock is neither P_Skip nor I_PCM, codes
       mb_qp_delta, and its mb_qp_delta is not 0
   * - coded_block_flag
     - the neighbouring block's flag, with the cases below
   * - mvd_l0 bin 0
     - ``inc`` is 0 for ``s < 3``, 1 for ``s`` from 3 to 32 and 2 above,
       where ``s`` is the sum of the absolute mvd of the same component of
       the 4x4 blocks left of and above the partition's top-left block. A
       block outside the slice, in P_Skip or in an intra macroblock counts
       0.

The flag of a neighbouring block for coded_block_flag is:

* 1 for a block of I_PCM, and for an unavailable neighbour of an intra
  macroblock,
* 0 for an unavailable neighbour of an inter macroblock, for a block of
  P_Skip, and for a block its macroblock does not code (an 8x8 whose
  pattern bit is 0, an Intra 16x16 DC block of a macroblock that is not
  Intra 16x16, chroma DC under chroma pattern 0, chroma AC under chroma
  pattern below 2),
* otherwise 1 when the block has a nonzero level.

Inside the current macroblock every neighbouring block comes before the
block in decoding order, so its flag is known when the block is costed.

MD keeps these neighbour data in its line buffers for the macroblock above
and to the left: the macroblock class (P_Skip, inter, Intra 4x4, Intra
16x16, I_PCM), the coded_block_pattern, a chroma mode nonzero bit, the
flags of the bottom row and right column of luma and chroma AC blocks and
of the three DC blocks, and ``min(|mvd|, 33)`` of each component for the
bottom row and right column of 4x4 blocks. Clipping at 33 leaves every
``inc`` unchanged. The writer keeps the same data from the records on its
own.

Estimator
~~~~~~~~~

The rate of a candidate, ``R8``, is in 1/256 bit. It sums a cost over every
bin the candidate codes: its mb_skip_flag in P slices, its
macroblock_layer bins and its end_of_slice_flag, counted as 0.

* A context-coded bin costs ``COST[2 * pStateIdx + (binVal != valMPS)]``
  from the context's state before the bin. The state then moves by Table
  9-45, as in the coder.
* A bypass bin costs 256.
* A terminate bin of value 0 costs 2.
* The terminate bin of I_PCM costs 2,560 with the flush, and I_PCM adds
  ``256 * (6 + 3072)`` for its alignment, the restart and the samples.

``COST`` has 128 entries of 11 bits. Entry ``2σ`` is
``round(-log2(1 - p(σ)) * 256)`` and entry ``2σ + 1`` is
``round(-log2(p(σ)) * 256)``, with ``p(σ) = 0.5 * α^σ`` the LPS
probability of state σ in the model behind Table 9-44,
``α = (0.01875 / 0.5)^(1/63)``, and halves rounded up. The script
``dv/scripts/cabac_cost_table.py`` generates the table below and the
model's copy, and the model's self-test recomputes it.

.. code-block:: text

   pStateIdx  MPS  LPS   MPS  LPS   MPS  LPS   MPS  LPS
    0.. 3     256  256   238  275   221  294   206  314
    4.. 7     192  333   180  352   168  371   157  391
    8..11     148  410   139  429   130  448   122  468
   12..15     115  487   108  506   102  525    96  545
   16..19      90  564    85  583    80  602    76  622
   20..23      72  641    68  660    64  679    60  699
   24..27      57  718    54  737    51  756    48  776
   28..31      46  795    43  814    41  833    39  853
   32..35      37  872    35  891    33  910    31  930
   36..39      29  949    28  968    26  987    25 1007
   40..43      24 1026    22 1045    21 1064    20 1084
   44..47      19 1103    18 1122    17 1141    16 1161
   48..51      15 1180    15 1199    14 1218    13 1238
   52..55      12 1257    12 1276    11 1295    11 1315
   56..59      10 1334    10 1353     9 1372     9 1392
   60..63       8 1411     8 1430     7 1449     7 1469

The estimate follows the writer's context states exactly. The state of
every context-coded bin is the state the writer will have when it codes
that bin. MD starts each macroblock from the committed set, the
states after the previous macroblock's chosen bins. Each candidate works
on its own copy of the contexts it changes, and its bins update that copy
one by one, so a bin sees the candidate's own earlier bins of the same
context. At the decision the chosen candidate's copy becomes the committed
set. In the Intra 4x4 search the chosen trial's copy carries into the next
block.

The arithmetic coder's range cannot be known in decision order, because
syntax order puts all sixteen Intra 4x4 modes, coded_block_pattern and
mb_qp_delta ahead of the first residual block, which MD decides first.
The contexts of mode, pattern, QP delta and residual elements are
disjoint, so the states are exact in either order. The real bits of a
slice differ from its estimate by the coder's rounding, which the
verification note reports (section CABAC in the reference model).

The mode cost of a candidate in a CABAC stream is
``J = 4096 * SSD + LAMBDA_MODE_Q4[QP] * R8``, which is 256 times the CAVLC
form. The per-block choices use the same form with the rate of their own
bins:

* An Intra 4x4 trial pays its prev_intra4x4_pred_mode_flag and
  rem_intra4x4_pred_mode bins and its residual bins under the pending rule
  below. The ranking by SATD is unchanged.
* A chroma trial pays its intra_chroma_pred_mode bins and its chroma DC
  and AC blocks under its chroma pattern. Its coded_block_pattern bins are
  not charged, as in CAVLC.

A candidate other than I_PCM is invalid when ``R8`` exceeds
``3200 * 256``, the standard's macroblock limit, or when it fails the bin
bound below. The 3,200-bit test of CAVLC and the level_prefix limit do not
apply. ``GV_R_EST_BITS`` is ``(R8 + 128) >> 8``, and rate control takes it
as ``mb_bits``, with no closing run.

Pending coded_block_flag
~~~~~~~~~~~~~~~~~~~~~~~~

A luma 4x4 block's coded_block_flag is coded only when its 8x8 has a
pattern bit of 1, which MD learns when the 8x8's last block is decided
(DR-26). MD therefore holds the flag-0 bins of all-zero blocks within each
8x8:

#. A block with a nonzero level first codes, in block order, the held
   flag-0 bins of the earlier blocks of its 8x8, each with its own
   ``a`` and ``b``, and then its own flag and levels. Its trial pays for
   all of them.
#. An all-zero block after a nonzero block of the same 8x8 codes its flag
   0 at once.
#. An all-zero block before any nonzero block of its 8x8 is held and
   costs nothing yet.
#. When the 8x8 ends all zero, the held bins are dropped.

The held bins belong to the trial's context copy, so they carry into the
next block with the chosen trial. An Intra 16x16 candidate and the chroma
blocks are costed once their patterns are known, which gives the same
bins. An RTL that costs them earlier holds their flags the same way within
the Intra 16x16 AC group and the chroma DC and AC groups.

Bin bound
~~~~~~~~~

MD bounds each candidate to what the writer codes in the 640-cycle stage
budget (DR-29). The writer's binarizer groups the bins of a macroblock, in
syntax order, into coder entries, and the coder takes each entry in one
cycle (architecture note, section CABAC coder). The cycle count of a
candidate is

``W = 4 + E (+ 384 for I_PCM)``,

where ``E`` is the number of entries of its bins from mb_skip_flag (in P
slices) to end_of_slice_flag, 4 cycles are the gap between two
macroblocks, and 384 cycles carry pcm_alignment_zero_bit and the samples
of I_PCM. This is rule R4 of the architecture note (section CABAC coder,
subsection Throughput rule).

An entry never holds bins of two syntax elements. Each element of the
slice data is one, except for these groupings:

* The significance map of a block, all its significant_coeff_flag and
  last_significant_coeff_flag bins, is one element.
* A coeff_sign_flag belongs to the coeff_abs_level_minus1 before it.
* mb_type is one element, the prefix and suffix of an intra macroblock in
  a P slice included.
* coded_block_pattern, prefix and suffix, is one element.
* Each component of an mvd_l0 is an element, and so are
  prev_intra4x4_pred_mode_flag and rem_intra4x4_pred_mode.

Within an element the bins form entries as follows:

.. list-table::
   :header-rows: 1

   * - Bins
     - Entries
   * - context run: bins 4 to 13 of a coeff_abs_level_minus1 prefix, bins
       4 to 8 of an mvd_l0 prefix, bins 2 and later of mb_qp_delta (each
       on one ctxIdx)
     - ``ceil(k / 4)`` for a run of ``k`` bins
   * - bypass run: the suffix and sign of an mvd_l0 component, or of a
       coeff_abs_level_minus1 whose prefix has more than four bins
     - ``ceil(k / 16)`` for a run of ``k`` bins
   * - level entry: bins 0 to 3 of a coeff_abs_level_minus1 prefix, with
       the coeff_sign_flag when the prefix ends within them (a magnitude
       of at most 4)
     - 1
   * - terminate bin (of mb_type, and end_of_slice_flag)
     - 1
   * - single bins: every other context-coded bin. Consecutive single
       bins of one element share an entry, up to four and on any contexts.
       A run or a terminate bin ends the group.
     - ``ceil(k / 4)`` for a group of ``k`` bins

A coefficient of magnitude 1 to 4 therefore takes one entry, 5 to 8 three,
9 to 12 four, 13 and 14 five, and 15 or more four plus the bypass entries
of its suffix and sign. A coded_block_flag takes one entry, and a P_Skip
macroblock has ``W = 6``. The binarizer sends each group of single bins as
a quad entry and each level entry as a level entry. It may send a context
run as context entries of up to 16 bins, and the coder takes an entry of
``n`` bins in ``ceil(n / 4)`` cycles, which gives the same count. Because
no entry spans two elements, ``W`` does not depend on the order in which
MD costs the elements, and the held coded_block_flag bins of subsection
Pending coded_block_flag count one entry each when they are applied.

A candidate other than I_PCM with ``W > 640`` is invalid, so MD falls
back to the next candidate by J, and I_PCM always remains. An Intra 4x4
candidate is tested as a whole. A block of sixteen levels of 15 takes 89
cycles, and a P_L0_16x16 macroblock of sixteen such blocks needs 4,080
luma context-coded bins and 1,436 cycles (``make model``,
gvm_cabac_selftest), so it is never chosen. The bound also caps MD's own
work per candidate.

As a study option, the reference model counts ``W`` by another rule with
``-w NAME``, where ``r4`` is the rule above and the default, ``base`` and
``r1`` to ``r3`` are the other rules of the architecture note (section
CABAC coder, subsection Throughput rule), and ``none`` refuses no
candidate. The option has no register, and MD keeps the rule above.

Slice closing
~~~~~~~~~~~~~

The closed size of the open slice, in bytes, is

``C = 1 + ceil(H / 8) + ceil(D / 8) + 4 + floor(D / 4096)``,
``D = ceil((S8 + 2560) / 256)``,

where ``H`` is the slice header length (the alignment bits come from the
rounding up), ``S8`` the sum of ``R8`` of the slice's macroblocks so far
including the current one, 2,560 the last end_of_slice_flag with the
flush, and ``4 + floor(D / 4096)`` bytes the arithmetic coder margin.

The standard limits the bins of a picture to
``(32 / 3) * NumBytesInVclNALunits + (RawMbBits * PicSizeInMbs) / 32``
(clause 7.4.2.10), with RawMbBits 3,072. We apply the limit per slice with
the slice's share of the picture term, which is sufficient for the
picture. With ``B`` the bins and ``N`` the macroblocks of the slice so far,
when ``32 * C < 3 * B - 288 * N`` the closed size grows by
``3 * ceil((3 * B - 288 * N - 32 * C) / 96)`` bytes, the cabac_zero_words
the writer will append (DR-28). The fit rule of section Slice fit then
applies with the limit ``slice_max_bytes - EP_RES``. A new slice
initializes MD's contexts before the macroblock is decided again.

Writer
~~~~~~

gv_bsw gains a CABAC path beside the CAVLC one: a binarizer that reads the
record, a context memory with its initialization, the ctxIdxInc logic on
the writer's own neighbour data, and the arithmetic encoder of clause
9.3.4.2 with outstanding bits, terminate and flush. Its bits enter the
existing NAL, emulation prevention and packing stage. It codes any
macroblock that passes the bin bound within the 640-cycle budget.

After a slice's NAL unit is formed, with ``L`` its
NumBytesInNALunit (header byte and emulation prevention bytes, no start
code), the writer appends cabac_zero_words while
``32 * L + 288 * N < 3 * B``. Each adds 00 00 03 to the NAL unit and 3 to
``L``. OVERSIZE counts every NAL unit whose ``L``, words included, exceeds
slice_max_bytes, as for CAVLC.

Bound checker
~~~~~~~~~~~~~

For every macroblock of a CABAC stream, the writer must code exactly the
bins that MD costed for the chosen candidate. MD costs in decision order
and the writer codes in syntax order, so one running signature would
differ (DR-30). The checker keeps one signature per class instead, and the
classes have disjoint contexts:

.. list-table::
   :header-rows: 1

   * - Class
     - Bins
   * - 0
     - mb_skip_flag, mb_type (with its terminate bin), end_of_slice_flag
   * - 1
     - sub_mb_type
   * - 2
     - prev_intra4x4_pred_mode_flag, rem_intra4x4_pred_mode
   * - 3
     - intra_chroma_pred_mode
   * - 4
     - mvd_l0
   * - 5
     - coded_block_pattern
   * - 6
     - mb_qp_delta
   * - 7 to 11
     - residual of block category 0 to 4

A class signature is a CRC-32 (polynomial 0x04C11DB7, most significant
bit first, initial value 0xFFFFFFFF, no final inversion) over one 17-bit
word per context-coded bin, ``{ctxIdx[8:0], pStateIdx[5:0], valMPS,
binVal}`` with the state before the bin, fed most significant bit first.
Each class also counts its context-coded, bypass and terminate bins. MD
hands the twelve signatures and counts to the checker with the record. The checker
compares every class after the writer's end_of_slice_flag of the
macroblock. The last end_of_slice_flag of a slice is 1 where MD costed 0,
so terminate bins are compared by count only.
