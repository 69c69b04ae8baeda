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
  address outside the W x H planes.
* A reference sample at ``(x, y)`` outside the MB-aligned picture takes the
  value at ``(clip(x, 0, 16*WMB-1), clip(y, 0, 16*HMB-1))``, as in ITU-T
  H.264 clause 8.4.2.2. The reference is the decoded picture including its
  padded rows and columns.

Integer motion estimation
-------------------------

(gv_ime fills in the search pipeline; the decisions below are fixed.)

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

Quarter-pel refinement
----------------------

(gv_fme fills in its schedule; the decisions below are fixed.)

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

Transform and quantization
--------------------------

The transforms are the forward core transform and Hadamard transforms
that invert ITU-T H.264 clause 8.5. Quantization of a coefficient ``c``
at position ``i`` is

``level = sign(c) * ((|c| * MF(QP%6, i) + f) >> qbits)``,
``qbits = 15 + QP/6`` (QP/6 is the integer quotient from a constant table),

with the usual multiplication factors ``MF`` (13107, 5243, 8066 at the
three position classes for ``QP%6 = 0``, and so on). The rounding offset is
``f = (1 << qbits) / 3`` (integer quotient of constants) for intra
macroblocks and ``(1 << qbits) / 6`` for inter macroblocks.

* Intra 16x16 luma DC: the sixteen DC terms go through the 4x4 Hadamard,
  are shifted ``>> 1``, and are quantized with ``MF(QP%6, 0)``,
  ``qbits + 1`` and offset ``2f``.
* Chroma DC: the four DC terms go through the 2x2 Hadamard and are
  quantized with ``MF(QPc%6, 0)``, ``qbits_c + 1`` and offset ``2f``.
* Dequantization and reconstruction are ITU-T H.264 clause 8.5 exactly.

Levels that the Constrained Baseline syntax cannot carry (a level_prefix
above 15) make the candidate invalid (section Mode decision).

Mode decision
-------------

(gv_md fills in the schedule; shortlist sizes are design parameters with
the values below.)

* Candidates: P_Skip (P frames), the four FME candidates, Intra 16x16 and
  Intra 4x4, each intra candidate with its chroma mode.
* Shortlists: the ``K_INTER = 2`` FME candidates of lowest FME cost (ties
  to 16x16, 16x8, 8x16, 8x8 in that order), the ``K_I16 = 2`` available
  Intra 16x16 modes of lowest SATD (ties to the lower mode number), and the
  ``K_C = 2`` available chroma modes of lowest Cb plus Cr SATD (ties to the
  lower mode number).
* Intra 4x4: per block in decoding order, the available modes are ranked by
  ``SATD + (LAMBDA_MOTION_Q2[QP] * (mode == predicted ? 1 : 4)) >> 2``, and
  the best ``K_I4 = 3`` (ties to the lower mode number) are coded in full.
  The block's choice is the lowest ``16 * SSD + LAMBDA_MODE_Q4[QP] * bits``,
  where bits counts the mode syntax and the block's residual with its real
  nC. Ties go to the lower mode number.
* Chroma of intra candidates: the ``K_C`` chroma modes are coded in full and
  the lowest ``16 * SSD + LAMBDA_MODE_Q4[QP] * bits`` is used by both intra
  candidates.
* Final choice: the lowest J among the coded candidates. Ties go to P_Skip,
  then the inter candidates in FME order, then Intra 16x16, then Intra 4x4.
* A candidate is invalid when its macroblock_layer() exceeds 3,200 bits or a
  level cannot be coded with level_prefix at most 15. When every candidate
  is invalid the macroblock is coded I_PCM.
* A macroblock without mb_qp_delta (P_Skip, or coded_block_pattern zero
  outside Intra 16x16) takes QP_pred as its QP, for deblocking and for the
  next macroblock's prediction.

Slice fit
---------

(gv_md fills this in.)

Rate control
------------

(gv_rc fills this in.)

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

Slice header fields: first_mb_in_slice; slice_type 7 for I and 5 for P;
pic_parameter_set_id 0; frame_num (0 at an IDR, then one more per
completed frame, modulo 65,536); idr_pic_id on IDR slices (one more per
completed IDR, modulo 65,536); num_ref_idx_active_override_flag 0 on P;
ref_pic_list_modification_flag_l0 0 on P; dec_ref_pic_marking with
no_output_of_prior_pics_flag 0 and long_term_reference_flag 0 on IDR, and
adaptive_ref_pic_marking_mode_flag 0 otherwise; slice_qp_delta equal to
the slice QP minus 26; disable_deblocking_filter_idc as configured, and the
two offsets when it is not 1. The slice QP is the QP_pred of its first
macroblock (the frame QP for the first slice).
