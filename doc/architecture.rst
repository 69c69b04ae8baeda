Architecture
============

Guapore-VENC is one macroblock pipeline shared by up to 16 streams. A frame
is a job. The control unit dispatches jobs into four frame slots, and the
pipeline carries macroblocks of up to four frames, of different streams, at
once. Everything runs on ``clk`` (384 MHz, 2.604 ns) with one synchronous
active-low reset ``rst_n``. The two AXI ports run on the same clock.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Units
     - Work per macroblock
     - Budget (cycles/MB)
   * - Fetch
     - gv_fetch
     - source rows into an 8-slot buffer, reference window strips, both in
       64-byte bursts that carry four MB columns
     - one four-MB group ahead, 27 read bursts per MB on average
   * - IME
     - gv_ime
     - 65 x 33 integer positions, 41 partition SADs, estimated predictor,
       early-skip flag
     - 600
   * - FME
     - gv_fme
     - half then quarter refinement of four partition modes, chroma
       prediction
     - 560
   * - MD
     - gv_md with gv_intra, gv_tq and gv_rate, and gv_rc
     - intra search, RDO of the shortlist, reconstruction, MB QP, slice fit
     - 640
   * - Entropy and deblocking
     - gv_bsw with gv_odma, and gv_dbf
     - CAVLC writing and output, deblocking and reference writeback
     - 640 and 400

Stages work on one macroblock at a time, in raster order within a frame and
in dispatch order across frames. No unit reorders.

Unit boundaries
---------------

The top level (gv_venc_top) connects the units. Layouts of the MB token,
frame descriptor, MB record, deblocking parameters and the IME and FME
results are in ``rtl/include/gv_defs.vh``.

Handshakes
~~~~~~~~~~

* Every token transfer is valid/ready. A transfer happens in a cycle where
  both are high. While valid is high and ready low, valid and the data stay
  stable.
* A token carries its frame slot. Every unit reads the frame descriptor of
  that slot from ``desc_flat``. A descriptor is written once at dispatch and
  never changes while its frame is in flight.
* Buffers between stages are owned by the producer. The consumer reads them
  through a read port with the latency given in ``gv_defs.vh`` and returns
  each buffer with a one-cycle release pulse, oldest first.

Kill
~~~~

``slot_kill[s]`` is high from an abort, reset or bus error of slot ``s``
until the control unit has completed that frame.

* A unit drops a killed slot's tokens from its inputs at once, without work
  and without output, and abandons a killed macroblock in progress at its
  next 4x4 block boundary.
* A consumer pulses no release or done for a macroblock whose slot is
  killed in that cycle. IME's window done is an exception. It and the kill
  are registered at the same edge, and the done can meet the first cycle
  of its slot's kill. The fetch window then moves the reader to the
  same entry as the kill alone does. The owner of a buffer frees every
  entry held for a killed slot by itself, so nothing leaks and nothing is
  freed twice.
* The fetch unit issues no request for a killed slot and drops the data of
  its outstanding reads.
* A write client takes back an address of a killed slot that the write
  arbiter is not yet presenting (``c0_awgrant`` or ``c1_awgrant`` low), so
  the arbiter returns to idle without raising AWVALID. An address that is
  already presented completes with its data beats.
* The fetch unit, the deblocking writeback and the output DMA report every
  SLVERR or DECERR response, one cycle after it, on ``fetch_err``,
  ``dbf_err`` and ``odma_err`` with the frame's slot, whether or not the
  slot is already killed. The slot table kills the slot in the next cycle
  and sets its error flag while the slot is used, so the frame completes
  BUS_ERROR also when an abort or a stream reset is draining it.
* The control unit's token sequencer takes a killed frame that has not yet
  reached the head of the dispatch order out of that order at once. Such a
  frame has sent no token, so it waits for no other frame.
* ``busy[s]`` of a unit is high while the unit holds anything of slot ``s``:
  a token, a macroblock in progress, an output not yet taken, an outstanding
  AXI transaction or frame state not yet reported. The control unit
  completes a killed frame once the OR of all units' ``busy[s]`` has been
  low for two cycles.

Reset
~~~~~

The top registers ``rst_n`` once (``gv_rst_hold``, instance
``u_rst_hold``), and each unit registers that copy again at its head
(``gv_rst_pipe``, instance ``u_rst_pipe``). The logic of a unit therefore
sees a reset two cycles behind the pin, for as many cycles as the pin was
low, and every reset net starts at a flop of its own unit, which the layout
buffers and times like data. The units with a stage of their own are
gv_ctrl, gv_rc, gv_fetch, gv_ime, gv_fme, gv_md, gv_bsw, gv_dbf, gv_odma and
gv_axi_wr_arb. The blocks inside them take the reset of the unit that holds
them. All units have the same depth, so they leave reset in the same cycle.

Because the units lag the pin, the top gates both ports:

* Every VALID and READY at the ports, driven and received alike, is ANDed
  with ``ports_open`` of ``gv_rst_hold``, which is the pin ANDed with a
  flop. No port drives or accepts a transfer from the first cycle of reset,
  and no unit sees one. ``irq`` is gated the same way.
* ``gv_rst_hold`` counts the cycles since the pin rose, in a 3-bit counter
  that the pin clears and that stops at 4. The reset it sends to the units
  and the port flop are both decoded from the next value of that count, so
  a pulse of one cycle clears them from any start state. Counting the
  first cycle with the pin high as cycle 1, the units' copy is low up to
  cycle 1 (``HOLD_CYCLES``) and the port flop is set from cycle 5
  (``OPEN_CYCLE``).
* The ports do not wait for ``init_done`` of gv_ctrl, because after a pulse
  shorter than the two register stages that flag is still high from before
  the reset when the pin rises. gv_ctrl raises ``init_done`` in cycle 4, the
  cycle after its own reset ends, and the top checker asserts that it is
  high whenever the ports are open. Any initialization that gv_ctrl runs
  after reset must end before cycle 5, or the count must grow with it.

Without the gate a reset in mid-traffic would leave AWVALID high for two
more cycles, so the memory could accept an address that the block then
forgets, and the units would still take R and B beats in those cycles.

The constraints leave the paths from the reset stages out of timing until
placement has buffered their nets. The layout removes that exception before
the clock tree (``syn/reset_timing.tcl``), so that clock tree repair,
routing and the final report at both corners time every reset net. The
flop of ``gv_rst_hold`` is not among those stages. It drives only the ten
unit stages and is timed from synthesis on.

Reads into the fetch unit
~~~~~~~~~~~~~~~~~~~~~~~~~

* Source buffer: eight slots of one macroblock (luma 16 rows of 16 bytes,
  chroma 8 rows of 8 interleaved Cb and Cr pairs). IME, FME and MD each have
  a read port (slot, plane, row) with ``GV_SRC_RD_LAT`` cycles of latency.
  The fetch unit hands a token with its source slot to IME. The slot number
  travels with the token through IME and FME to MD, and MD releases the slot
  at the end of the macroblock.
* Window, IME port: ``win_rd_dy`` 0..47 selects luma row
  ``16*mb_y - 16 + dy`` and returns 80 samples from column
  ``16*mb_x - 32``, the first sample in the low byte, with the picture edge
  clamped. The macroblock is the oldest one IME holds.
* Window, FME and MD ports: ``win_rd_dy`` and ``win_rd_dx`` are signed
  offsets from the macroblock's top-left corner. Luma reads cover rows
  -20..+35 and columns -48..+32. Chroma reads cover rows -10..+17 and byte
  columns -48..+32 of the interleaved Cb and Cr plane, relative to byte
  ``16*mb_x``. A read returns 32 bytes, the first in the low byte. The
  fetch unit registers the column arithmetic and bank selection of both
  ports before it addresses the banks, so these ports have one more cycle
  of latency than the IME port's ``GV_WIN_RD_LAT``. FME's data is back
  ``GV_WIN_FME_RD_LAT`` cycles after its request, and FME drives the
  request from registers. MD's port has a
  ready and yields to FME on a bank conflict. A request that MD hands over
  waits in the request stage until its banks are free, and its data comes
  with ``win_rd_rvalid``, ``GV_WIN_FME_RD_LAT`` or more cycles after the
  request.
* Each reader pulses ``win_done`` when it no longer needs the window of its
  oldest macroblock. Readers pulse ``win_done`` for I-frame macroblocks too.

Motion search
~~~~~~~~~~~~~

* IME holds macroblock ``n`` of a P frame until MD has finished the last
  macroblock of the row above that it reads: ``n - WMB + 1`` when
  ``mb_x < WMB - 1``, ``n - WMB`` in the last column, none in row 0. IME
  learns MD's progress and the final vectors from MD's done broadcast
  (``md_done_*``), one pulse per finished, not killed, macroblock.
* IME passes I-frame macroblocks on without work. FME does the same.

Mode decision outputs
~~~~~~~~~~~~~~~~~~~~~

* MD owns two output buffers, each holding one macroblock's record, levels
  and unfiltered reconstruction. BSW and DBF each take the token with their
  own valid/ready and return the buffer with their own release pulse. MD
  reuses a buffer when both have released it.
* MD fills one output buffer per macroblock and holds that choice from the
  first write to the commit, so a release of the other buffer during the
  copy does not move it.
* MD sends a record for every macroblock, skipped ones included. A record
  with ``GV_R_SLICE_START`` set on a macroblock other than the first of the
  frame first closes the previous slice with the skip run
  ``GV_R_END_RUN``. The last macroblock of the frame carries
  ``GV_R_SLICE_END`` and closes the last slice the same way.
* Levels are read one block a cycle (16 levels of 16 bits in scan order,
  the first in the low bits). Block index 0..15 is the luma 4x4 block in
  decoding order, 16 the Intra 16x16 DC, 17 and 18 the Cb and Cr DC (four
  levels), 19..22 Cb AC and 23..26 Cr AC (15 levels, scan positions 1..15
  stored at 0..14).
* Reconstruction is read one row of 16 bytes a cycle: luma rows 0..15, and
  chroma rows 0..7 of interleaved Cb and Cr pairs.
* MD abandons a killed macroblock in an abort state that lasts until every
  block it sent to gv_tq, gv_rate and gv_intra has come back. Results that
  return meanwhile are dropped, so none reaches the candidates,
  reconstruction or output buffers, and the next macroblock is accepted only
  after the last of them. The wait follows an abandon only and costs nothing
  otherwise.

Bitstream and completion
~~~~~~~~~~~~~~~~~~~~~~~~

* BSW writes the syntax elements of the headers and macroblock layers in
  gv_bsw_elem and codes the residual blocks in gv_bsw_resid. Their CAVLC
  codes come from three constant tables, which ``rtl/bsw/gen_gv_bsw_vlc.py``
  writes from the tables of the standard: gv_bsw_token (coeff_token) and
  gv_bsw_vlc (total_zeros and run_before) in the residual coder, and
  gv_bsw_cbp (the coded_block_pattern to codeNum map) in the element coder.
* BSW sends Annex B bytes to the output DMA in beats of up to 16 bytes
  (``bs_nbytes``, the first byte in the low bits) with the frame slot. The
  beat with ``bs_last`` ends the frame and may carry no bytes.
* BSW works on a macroblock in two paths in series, the sequencer with the
  residual coder, at one syntax element or coefficient a cycle, and the
  packer with the emulation prevention stage, at one byte a cycle (rates in
  the algorithms note, section Bitstream, Throughput). About 20 bytes are
  held between them (the residual coder's element, the packer's 72 bits and
  the 8-byte FIFO), and only they let the two paths overlap. A macroblock
  therefore takes about the cycles of its parts that carry under 8 bits a
  cycle plus the output bytes of its parts that carry more, not the larger
  of its cycles and its bytes.
* BSW, the output DMA and DBF each report a frame done with its slot. The
  control unit completes a frame when all three have reported.
* The control unit's slot table (gv_ctrl_slots) holds the reports, kill
  flags, drain counts and descriptor of each slot. It offers the free slot
  for the next dispatch and the finished slot for the next completion, and
  the engine in gv_ctrl sequences both.
* The output DMA holds the end offset of a frame it has reported, and moves
  the stream's write pointer only when the control unit completes that frame
  DONE (the same pulse that updates rate control). A frame that ends
  OVERFLOW, BUS_ERROR or ABORTED leaves the pointer at its start.
* The fetch unit is the only reader on the AXI master (ARID 0 source, 1
  reference). DBF (AWID 2) and the output DMA (AWID 3) write through the
  write arbiter, which grants a whole burst at a time and routes B
  responses by BID.

CABAC coder
~~~~~~~~~~~

We have built the arithmetic coder and context memory of the CABAC path
as gv_bsw_cabac and its submodules, and the binarizer that feeds it as
gv_bsw_cabac_bins (subsection Binarizer below). gv_bsw does not
instantiate either yet. A binarizer sends bin entries on ``s_*``. The coder sends the bit stream on
``m_*`` in transfers of up to 63 bits, right-aligned with the first bit
most significant, which the packer takes as elements of ``m_len`` bits.

=================  =====  ===============================================
Port               Width  Meaning
=================  =====  ===============================================
``s_valid``        1      entry valid
``s_ready``        1      entry taken (with its last step)
``s_kind``         3      0 context, 1 bypass, 2 terminate, 3 slice start,
                          4 pair, 5 level, 6 quad
``s_ctx``          9      ctxIdx of the first bin, 0 to 275
``s_ctx_rest``     27     ctxIdx of bins 1, 2 and 3 of a quad, 9 bits
                          each from bit 0. A pair takes bin 1's and a
                          level the later prefix bins' from ``[8:0]``.
``s_bins``         16     bin values, the first bin in bit 0
``s_count``        4      number of bins minus one (context, bypass,
                          quad), or of prefix bins minus one (level)
``s_tail``         16     bypass tail of a level, the first bin in bit 0
``s_tail_count``   5      number of tail bins, 0 to 16
``s_qp``           6      SliceQPY of a slice start, clipped to 51
``s_table``        2      table of a slice start: 0 for I, 1 to 3 for P
                          with cabac_init_idc 0 to 2
``m_valid``        1      transfer valid
``m_ready``        1      transfer taken
``m_bits``         64     the bits of the transfer
``m_len``          7      number of bits, 1 to 63
``m_end``          1      the transfer holds the last bit of a flush
``busy``           1      an entry, a bit or the initialization is in the
                          coder
=================  =====  ===============================================

The entry kinds code these bins, in this order:

=============  ============================================================
Entry          Bins
=============  ============================================================
context        ``s_count + 1`` bins on ``s_ctx``
bypass         ``s_count + 1`` bypass bins
terminate      ``s_bins[0]`` with the terminate process
slice start    none. Every context is set from ``s_qp`` and ``s_table``
               and a new engine starts.
pair           bin 0 on ``s_ctx``, then bin 1 on ``s_ctx_rest[8:0]``
level          bin 0 on ``s_ctx``, bins 1 to ``s_count`` (up to 3) on
               ``s_ctx_rest[8:0]``, then ``s_tail_count`` bypass bins of
               ``s_tail``
quad           ``s_count + 1`` bins (up to 4), bin i on the i-th context
               of ``s_ctx`` and ``s_ctx_rest``
=============  ============================================================

Any context of a pair, level or quad may equal another one of the same
entry, and each bin then codes on the state that the bin before it on that
context left. A level entry carries the first four bins of a
coeff_abs_level_minus1 prefix (bin 0 on its own context, the later bins on
the second one). When the prefix ends within the entry, the tail can carry
the sign, and the checker requires the last prefix bin to be 0 whenever the
tail is not empty. A longer prefix continues as a context entry on the
second context, and its suffix and sign follow as a bypass entry.

A terminate bin of 1 flushes the engine and starts a new one, as
end_of_slice_flag and an I_PCM mb_type need, and ``m_end`` marks the
transfer that carries the last bit of the flush. A slice start must come
after reset or after a flush.

With ``m_ready`` high the coder takes entries at this rate, whatever the
contexts of consecutive entries:

==================  ==================================================
Entry               Cycles
==================  ==================================================
context, n bins     n / 4, rounded up (bins of one entry, four a cycle)
bypass, 1 to 16     1
terminate           1
slice start         24 (the entry, then 23 cycles of initialization)
pair                1
level               1
quad, 1 to 4 bins   1
==================  ==================================================

``make build/unit/cabac.ok`` measures 3.25 bins a cycle on runs of 13
context bins, 4 on runs of 16, 16 on bypass runs of 16, one entry a cycle
for single bins on one context and on alternating contexts, for pairs on one
context and on two that the step ahead writes, for levels with tails of up
to 7 bins, and for quads on one context and on three.

A transfer carries the pending bit, at most 32 bits that had been
outstanding and the new bits of a step, 63 bits in all. A longer run of
outstanding bits holds the coder for a cycle per further 32 bits. A step
brings at most 31 new bits, except a level with more than 7 tail bins,
which can bring up to 40. When the rest of a run and such a step's bits do
not fit in one transfer, the run goes first and the step's bits one cycle
later, which holds the coder for that cycle. A sign alone never does. The
packer drains a byte a cycle, so once the coder is placed in front of it, a
stretch of more than 8 bits a cycle (bypass runs and quads, for example)
will wait on the packer.

The coder is a pipeline of seven stages, all held by one enable when the
output is full:

==========  ==================  =============================================
Stage       Module              Work
==========  ==================  =============================================
read        gv_bsw_cabac_bin    splits a context entry into steps of up to
                                four bins, finds for each bin the latest
                                earlier bin of the step on the same context,
                                and reads the context of every other bin,
                                or takes the state that the step ahead
                                writes when it is the same context
state       gv_bsw_cabac_bin    runs each bin's state from its own read or
                                from the bin it follows, writes back the
                                last state of each context of the step, and
                                looks up each bin's rangeTabLPS row, each
                                value with the shift that renormalizes it
range       gv_bsw_cabac_range  codIRange through the step's context bins,
                                with each bin's shift and addend to codILow
sum         gv_bsw_cabac_range  one shift and one addend for the step, with
                                a product of codIRange for the bypass bins
                                of a bypass entry or of a level's tail
low         gv_bsw_cabac_low    codILow, and the bits and carry it shifts out
pending     gv_bsw_cabac_low    the pending bit and the count of outstanding
                                bits, and the bits that are final
output      gv_bsw_cabac_low    the final bits in transfers
==========  ==================  =============================================

A step writes at most four contexts, on four write ports, and never one
context twice, because only the last bin of the step on a context writes
it. Each of the four read ports therefore matches at most one write of the
step ahead.

The coder keeps codILow in nine bits. The bits above them that may still
take a carry are a pending bit and a 16-bit count of ones after it, which
hold the standard's first bit and bitsOutstanding. The output equals that
of the standard's encoding process bit for bit.

The context memory holds a 6-bit pStateIdx and valMPS for ctxIdx 0 to 275
in flops (gv_bsw_cabac_ctx), with four read and four write ports, and a
slice start writes twelve contexts a cycle. A read of a ctxIdx past 275
gives 0. Of these contexts, I and P slices of frame coding never code 24 to
39 (B slices) or 70 to 72 (mb_field_decoding_flag), and I slices never code
11 to 59. The field and 8x8 transform contexts above 276 are not held, and
276 itself is the terminate kind. The values of m and n are in
``rtl/bsw/cabac_init_mn.txt``, from which
``rtl/bsw/gen_gv_bsw_cabac_rom.py`` writes the constant table
gv_bsw_cabac_rom. A context that the table of a kind does not list starts
from m = 0 and n = 64. rangeTabLPS and transIdxLPS are in gv_bsw_cabac_tab.

Synthesis of the coder alone at the slow corner (``make synth_units
SYNTH_UNITS=cabac``) gives 29,812 cells, 2,698 of them registers, and an
area of 3,668.9 um2, and meets the 2.604 ns clock with 314 ps to spare by
the synthesis estimate of the layout, above the 260 ps (10% of the period)
that our layouts aim for. Its latest path runs from ``s_kind`` through the
choice of each bin's context and the match with the step ahead to the read
state of bin 1. The coder has not been laid out.

Throughput rule
^^^^^^^^^^^^^^^

MD refuses every candidate whose writer cycle count ``W`` exceeds the
640-cycle budget (algorithms note, section Bin bound). The first rule of
that section, base below, charged a cycle for each context-coded bin
outside a run, although the coder takes up to four bins of one context in
a cycle and up to 16 bypass bins in one entry. We measured what the bound
costs in compression under four candidate rules. Each rule groups the
bins of a candidate, in syntax order, into coder entries of one cycle, and
``W`` is 4 plus the entries (plus 384 for I_PCM). The grouping is the same
for all of them:

* An entry never holds bins of two syntax elements. The significance map
  of a block (its significant_coeff_flag and last_significant_coeff_flag
  bins) counts as one element, and a coeff_sign_flag goes with its
  coeff_abs_level_minus1. The two components of an mvd are two elements,
  and so are prev_intra4x4_pred_mode_flag and rem_intra4x4_pred_mode.
* A context run (bins 1 to 13 of a level prefix, bins 4 to 8 of an mvd
  prefix, bins 2 and later of mb_qp_delta) takes four bins an entry. A
  bypass run (the suffix and sign of a level or of an mvd component) is cut
  into entries of the rule's bypass size.
* A terminate bin is an entry of its own.
* Every other context-coded bin is a single bin. Consecutive single bins
  of one element share an entry up to the rule's count, on any contexts.

=====  ==========================  ====================  ===========
Rule   Single bins an entry        Bypass bins an entry  Level entry
=====  ==========================  ====================  ===========
base   1                           8                     no
R1     1                           16                    no
R2     2                           16                    no
R3     2                           16                    yes
R4     4                           16                    yes
=====  ==========================  ====================  ===========

R1 corrects the bypass rate of rule base to the coder's. A level entry
holds the first prefix bin of a coeff_abs_level_minus1 on its own context
and up to three further prefix bins on the run's context. When the prefix
ends inside the entry, the level's bypass tail (suffix and sign, up to 16
bins) is coded in the same cycle. Otherwise the rest of the prefix is a
context run and the tail a bypass run.

We chose R4. The algorithms note specifies it for MD and the writer's
binarizer, and the reference model uses it by default. The coder above
takes a pair, a level and a quad entry in one cycle each, so every entry
of R4 is one cycle of the coder, and a context run of ``n`` bins takes
``ceil(n / 4)``. With these entries the coder meets the 2.604 ns clock
with 314 ps to spare by the synthesis estimate (``make synth_units
SYNTH_UNITS=cabac``).

The reference model counts ``W`` by any rule with ``-w base``, ``-w r1``
to ``-w r4`` (the default), and ``-w none``, which refuses no candidate
and counts ``W`` as R4 does. ``make cabac-rules`` (outside CI) codes every
clip with CAVLC and with CABAC under each rule at the same constant QP and
prints the tables below. The clips follow the recipes of dv/tests/cases:
the testsrc, noise, mandelbrot and 320x240 testsrc2 clips of the model's
cases (4, 3, 3 and 3 frames), the 60-frame testsrc2 QCIF clip and the
1080p testsrc2 pair (an IDR and a P frame). The whole run took about three
minutes on two jobs. Every CABAC stream passed the model's writer check,
which also recounts ``W`` in syntax order. The target also codes every
clip and QP with the model's default rule and fails unless the result
equals that of ``-w r4``. It does not decode the streams.

CABAC over CAVLC bits, with the I_PCM macroblocks in parentheses. The
CAVLC streams had no I_PCM macroblock, and in every CABAC run each I_PCM
macroblock was forced by the bound, which had refused a candidate of lower
J in it.

================  ==  ===========  ===========  ===========  ===========  ===========  =====
Clip              QP  base         R1           R2           R3           R4           none
================  ==  ===========  ===========  ===========  ===========  ===========  =====
testsrc QCIF      14  1.187 (8)    1.187 (8)    1.076 (6)    1.029 (5)    0.822        0.822
testsrc QCIF      20  1.195 (6)    1.195 (6)    1.195 (6)    0.820        0.820        0.820
testsrc QCIF      26  1.316 (5)    1.316 (5)    0.845        0.845        0.845        0.845
testsrc QCIF      32  0.862        0.862        0.862        0.862        0.862        0.862
testsrc QCIF      38  0.882        0.882        0.882        0.882        0.882        0.882
testsrc2 QCIF     14  1.588 (325)  1.579 (321)  1.516 (297)  1.277 (194)  1.137 (121)  0.958
testsrc2 QCIF     20  1.874 (293)  1.874 (293)  1.526 (198)  1.084 (57)   0.952 (6)    0.944
testsrc2 QCIF     26  1.935 (191)  1.935 (191)  1.256 (67)   0.929 (1)    0.925        0.925
testsrc2 QCIF     32  1.003 (8)    1.003 (8)    0.985 (5)    0.947        0.947        0.947
testsrc2 QCIF     38  1.021 (3)    1.021 (3)    0.965        0.965        0.965        0.965
noise QCIF        24  1.939 (297)  1.939 (297)  1.391 (188)  1.382 (186)  1.277 (156)  1.077
noise QCIF        30  1.702 (188)  1.702 (188)  1.696 (187)  1.471 (148)  1.445 (143)  0.900
noise QCIF        36  2.142 (187)  2.142 (187)  1.885 (156)  1.621 (117)  0.886        0.886
mandelbrot QCIF   26  2.034 (17)   2.034 (17)   1.753 (13)   1.049 (2)    0.949        0.949
testsrc2 320x240  26  1.648 (23)   1.648 (23)   1.190 (10)   0.916 (1)    0.886        0.886
testsrc2 1080p    26  1.829 (406)  1.829 (406)  1.796 (394)  0.928 (47)   0.830        0.830
testsrc2 1080p    20  1.471 (441)  1.471 (441)  1.398 (406)  1.395 (404)  0.955 (90)   0.847
================  ==  ===========  ===========  ===========  ===========  ===========  =====

Candidates refused by the bound:

================  ==  ====  ====  ====  ====  ====
Clip              QP  base  R1    R2    R3    R4
================  ==  ====  ====  ====  ====  ====
testsrc QCIF      14  159   151   81    69    38
testsrc QCIF      20  76    76    72    12    0
testsrc QCIF      26  68    65    35    0     0
testsrc QCIF      32  15    15    0     0     0
testsrc QCIF      38  0     0     0     0     0
testsrc2 QCIF     14  6510  6427  4707  3045  2557
testsrc2 QCIF     20  4777  4729  3181  2074  1162
testsrc2 QCIF     26  3103  3097  2256  497   0
testsrc2 QCIF     32  1829  1829  982   0     0
testsrc2 QCIF     38  743   743   1     0     0
noise QCIF        24  1482  1482  1156  1150  1062
noise QCIF        30  1156  1156  1152  1045  1021
noise QCIF        36  1152  1152  1059  974   0
mandelbrot QCIF   26  171   171   129   18    0
testsrc2 320x240  26  182   182   94    23    0
testsrc2 1080p    26  1884  1881  1826  316   0
testsrc2 1080p    20  2561  2544  1907  1836  453
================  ==  ====  ====  ====  ====  ====

Mean and worst ``W`` of the chosen macroblocks, P_Skip included:

================  ==  =========  =========  =========  =========  =========  ==========
Clip              QP  base       R1         R2         R3         R4         none
================  ==  =========  =========  =========  =========  =========  ==========
testsrc QCIF      14  76 / 635   75 / 635   65 / 566   56 / 594   53 / 625   53 / 625
testsrc QCIF      20  64 / 534   64 / 532   54 / 442   49 / 570   43 / 489   43 / 489
testsrc QCIF      26  54 / 633   54 / 631   47 / 597   38 / 435   33 / 364   33 / 364
testsrc QCIF      32  47 / 559   47 / 559   38 / 439   31 / 322   27 / 262   27 / 262
testsrc QCIF      38  36 / 436   36 / 436   29 / 333   24 / 242   21 / 186   21 / 186
testsrc2 QCIF     14  87 / 640   87 / 640   75 / 629   66 / 640   61 / 640   71 / 1055
testsrc2 QCIF     20  70 / 639   70 / 637   62 / 637   56 / 638   49 / 637   50 / 778
testsrc2 QCIF     26  58 / 638   58 / 638   52 / 639   44 / 632   35 / 536   35 / 536
testsrc2 QCIF     32  49 / 637   49 / 637   38 / 565   32 / 538   26 / 415   26 / 415
testsrc2 QCIF     38  31 / 633   31 / 633   24 / 562   21 / 407   18 / 305   18 / 305
noise QCIF        24  392 / 393  392 / 393  466 / 635  419 / 627  417 / 611  803 / 1215
noise QCIF        30  467 / 637  467 / 637  426 / 541  389 / 636  359 / 596  538 / 805
noise QCIF        36  432 / 550  432 / 550  410 / 609  360 / 640  377 / 571  377 / 571
mandelbrot QCIF   26  82 / 629   82 / 629   73 / 629   65 / 613   54 / 592   54 / 592
testsrc2 320x240  26  64 / 635   64 / 634   55 / 634   46 / 638   38 / 529   38 / 529
testsrc2 1080p    26  37 / 594   37 / 594   32 / 640   33 / 639   28 / 608   28 / 608
testsrc2 1080p    20  44 / 639   44 / 639   38 / 625   33 / 640   34 / 640   39 / 878
================  ==  =========  =========  =========  =========  =========  ==========

What the runs show:

* No rule of R1 to R4 keeps CABAC at or below the CAVLC bits on every clean
  clip (all but noise) at QP 20 and above without I_PCM that the bound
  forced. R4 comes closest. Its bits stay below CAVLC on all of them, at
  most 0.955 times on the 1080p pair at QP 20, but at QP 20 the bound still
  forces 6 I_PCM macroblocks in the 60 testsrc2 QCIF frames and 90 in the
  1080p pair.
* From QP 26 up, R4 meets the criterion and is the cheapest rule that
  does. It refuses no candidate there, so its streams equal those without
  a bound. R3 misses at QP 26 with 1.049 times the CAVLC bits on
  mandelbrot and with forced I_PCM in the testsrc2 clips of every size.
* R1 codes the same bits as base in every run but one (testsrc2 QCIF at
  QP 14). The bypass rate does not limit the bound. The single bins of the
  significance maps and the two or three entries of each level do.
* Noise does not fit under any rule. At QP 24 and 30, R4 still codes about
  half of the macroblocks as I_PCM, and even without a bound CABAC takes
  1.077 times the CAVLC bits at QP 24.

The remaining cost of R4 is the forced I_PCM at QP 20 and below and on
noise, which the verification note lists (section Known issues).

Binarizer
^^^^^^^^^

gv_bsw_cabac_bins takes one macroblock record and its levels and sends the
coder its entries in syntax order, grouped by rule R4 of the algorithms
note (section Bin bound). It holds its own neighbour data and derives every
ctxIdxInc from it. Single bins go out as quad entries, the first four
prefix bins of a level as a level entry, context runs as context entries of
up to four bins and bypass runs as bypass entries of up to 16 bins, so every
entry takes one cycle of the coder. A slice start entry comes before the
first macroblock of each slice. After the terminate bin of an I_PCM
mb_type the binarizer goes straight to end_of_slice_flag, and the writer
will place pcm_alignment_zero_bit and the samples between the two (the
point is marked in the RTL).

==================  =====  ================================================
Port                Width  Meaning
==================  =====  ================================================
``in_valid``        1      record valid
``in_ready``        1      record taken. High when idle, and in the cycle
                           the binarizer loads the macroblock's last entry
``in_hdr``          808    the record, fields ``GV_R_*``
``in_buf``          1      level buffer of the record
``in_mb_x``         7      macroblock column
``width_mbs``       7      frame width in macroblocks
``p_slice``         1      P slice, taken with the record
``slice_qp``        6      SliceQPY of the slice start entry
``cabac_init_idc``  2      table of the slice start entry in P slices
``lvl_rd_*``        \-     level reads as in gv_bsw, one block of 16 levels
                           a cycle, data one cycle after ``lvl_rd_en``
``in_release``      1      the level buffer is free, one cycle after the
                           last entry is loaded
``m_*``             \-     the coder's entry port (``s_*`` above)
``m_class``         4      signature class of the entry's bins
``m_last``          1      end_of_slice_flag, the macroblock's last entry
``mb_done``         1      ``mb_w`` valid, with the last entry
``mb_w``            12     ``W`` of the macroblock: 4 plus its entries,
                           plus 384 for I_PCM. The slice start is not
                           counted.
``sig_valid``       1      signatures and counts valid, three cycles after
                           the last entry is taken
``sig_flat``        384    CRC-32 of each class, class 0 in bits 31:0
``count_flat``      468    context, bypass and terminate bins of each
                           class, 13 bits each, class 0 lowest
==================  =====  ================================================

The neighbour data of a macroblock take 69 bits. A line buffer of 120
entries (gv_ram_1r1w) holds those of the row above, and registers hold
those of the left neighbour. The values are stored as the terms need them,
so that I_PCM and P_Skip need no case of their own later:

==================  =====  ================================================
Field               Bits   Value
==================  =====  ================================================
class               3      P_Skip, inter, Intra 4x4, Intra 16x16, I_PCM
chroma mode         1      Intra 4x4 or 16x16 with intra_chroma_pred_mode
                           not DC
luma pattern        4      coded_block_pattern bits, 15 for I_PCM, 0 for
                           P_Skip
chroma pattern      2      2 for I_PCM, 0 for P_Skip
luma flags          4      coded_block_flag of the bottom row (line buffer)
                           or right column (left), 1 for I_PCM
DC flags            3      Intra 16x16 DC, Cb DC and Cr DC
chroma AC flags     4      bottom row or right column of each plane
mvd                 48     ``min(|mvd|, 33)`` of both components of the
                           bottom row or right column, 0 for P_Skip and
                           intra
==================  =====  ================================================

Availability follows from the slice: the left neighbour is available when
the macroblock is not in column 0 and does not start a slice, the upper one
when the slice has already coded at least ``width_mbs`` macroblocks (a
count saturated at 255). A bit of the previous macroblock gives ``p`` of
mb_qp_delta. A frame one macroblock wide reads the line entry that the
macroblock before writes in the same cycle, so that write is forwarded.

The binarizer accepts a record in cycle 0 and reads the line buffer. In
cycle 1 it computes the terms of the macroblock and starts to read the
level blocks, and in cycle 2 it loads its first entry, which the coder sees
in cycle 3. The mvd terms settle a cycle later, before the first mvd entry.
Each coded block goes through a read, a stage that forms its significance
map and the list of its levels in reverse scan order, and a queue of four
blocks, so the reads run up to four blocks ahead of the entries. An mvd
component or a level is sent from a descriptor (prefix, bypass bins of its
Exp-Golomb suffix and sign, entry count) that is loaded a cycle before its
first entry can go. Within a macroblock the binarizer
never leaves a cycle empty while the coder is ready, which the bound
checker asserts. Between two macroblocks there is one empty cycle when the
next record is waiting: the last entry is on ``m_valid`` in cycle 1 after
it is loaded, the next record's first entry in cycle 3. This is within
the 4 cycles that ``W`` charges for the gap. A slice start is followed by
the coder's 23 cycles of initialization, which ``W`` does not count.

The binarizer computes the signatures of the algorithms note (section
Bound checker) from the entries the coder takes, on its own copy of the
contexts (a gv_bsw_cabac_ctx initialized by each slice start entry). The
copy reads, steps and writes back the states of an entry's bins in one
cycle, and the fold follows a cycle later. Its initialization runs as long
as the coder's, during which the coder takes no entry.

Synthesis of the binarizer alone at the slow corner (``make synth_units
SYNTH_UNITS=cabacbins``) gives 59,631 cells, 7,414 of them registers, and
an area of 8,173.6 um2, and meets the 2.604 ns clock with 262 ps to spare
by the synthesis estimate of the layout, just above the 260 ps that our
layouts aim for. Its latest path runs from the mvd fields of the record
through the clipped mvd and the neighbour sums to the mvd terms. The
binarizer has not been laid out.

CABAC rate lane
~~~~~~~~~~~~~~~

We have built the CABAC rate of a residual block as gv_rate_cabac, for the
mode decision of CABAC streams. MD does not instantiate it yet. For one
block of any category the lane gives exactly what the estimator of the
algorithms note (section Estimator) gives: ``R8``, the states of the
category's contexts after the block, its context-coded and bypass bins, its
entries under rule R4 and its class signature. States and signature come
in with the block and go back with the result, so that MD can keep a
committed set and a copy per candidate.

=====================  =====  ==============================================
Port                   Width  Meaning
=====================  =====  ==============================================
``s_valid``            1      block valid
``s_ready``            1      block taken
``s_tag``              8      returned with the result (``TAG_W``)
``s_cat``              3      ctxBlockCat, 0 to 4
``s_levels``           256    16 levels of 16 bits in scan order as gv_rate
                              takes them, the AC blocks (1 and 4) at entries
                              1 to 15 and chroma DC at 0 to 3
``s_cbf_a``            1      ``a`` of the coded_block_flag increment
``s_cbf_b``            1      ``b`` of the coded_block_flag increment
``s_coded``            1      the flag is coded. A block with 0 is held (all
                              zero, section Pending coded_block_flag) and
                              codes nothing.
``s_chain``            1      take the states and signature that the lane's
                              previous block left, which must be of the same
                              category, instead of ``s_states`` and ``s_sig``
``s_states``           308    44 slots of ``{pStateIdx, valMPS}``, slot ``s``
                              at ``[7s+6:7s]``
``s_sig``              32     signature of the category's class
``m_valid``            1      result valid, for one cycle
``m_tag``              8      the block's tag
``m_rate``             20     ``R8`` in 1/256 bit
``m_states``           308    the slots after the block
``m_sig``              32     the signature after the block's context-coded
                              bins
``m_ctx_bins``         9      context-coded bins
``m_bypass_bins``      9      bypass bins
``m_entries``          8      entries of the block under rule R4
=====================  =====  ==============================================

Slots 0 to 3 are coded_block_flag by ctxIdxInc, 4 to 18
significant_coeff_flag, 19 to 33 last_significant_coeff_flag and 34 to 43
the coeff_abs_level_minus1 prefix. Slots that the category does not have
(the last significance slot of the AC categories, 3 to 14 of chroma DC and
the last level slot of chroma DC) pass through unchanged.

The lane is a pipeline of an input register and three parts:

==========  ====================  ===========================================
Stage       Module                Work
==========  ====================  ===========================================
scan 1      gv_rate_cabac_scan    magnitudes, the last level, and per level
                                  its prefix bins, bypass bins and entries
scan 2      gv_rate_cabac_scan    the list of the flag and significance map
                                  bins, the levels in reverse scan order with
                                  their two contexts, and the block's totals
state       gv_rate_cabac_seq     one chunk of up to four context-coded bins
                                  a cycle, with the state before each bin
sum 1       gv_rate_cabac_sum     the signature over the chunk's bins and
                                  their COST
sum 2, 3    gv_rate_cabac_sum     the sum of four, then ``R8`` from the
                                  bypass bins and the sums of the chunks
==========  ====================  ===========================================

The state stage takes a chunk of the list (four bins, each on a context of
its own) or a chunk of a level (bin 0 and up to three prefix bins, or four
prefix bins). The prefix bins of a chunk are ones on one context, with a
closing zero after a prefix of under 14 bins. Their states come in one step
from a constant table, gv_rate_cabac_run, that gives the state after one to
four ones with and without the zero. gv_rate_cabac_step gives the state
after one bin and gv_rate_cabac_cost the COST table.
``rtl/md/gen_gv_rate_cabac_tab.py`` writes all three, from Table 9-45 and
from the cost script of the algorithms note. A block takes

``c = ceil((1 + M) / 4) + sum over its levels of ceil(P / 4)``

cycles of the state stage, where ``M`` is the significance map's bins and
``P`` a level's context-coded bins (1 to 14). An all-zero or held block
takes one cycle. ``c`` is at most the block's entries, because an entry
holds at most four context-coded bins and the flag has one of its own. The
longest block (sixteen levels of 15 or more) takes 72 cycles.

=======================================  ======================================
Figure                                   Cycles
=======================================  ======================================
latency, block taken to ``m_valid``      ``c + 7``
next block enters the state stage        ``c`` cycles after the block ahead
                                         entered it, whatever its category,
                                         and no sooner than three cycles after
                                         it was itself taken. Up to three
                                         blocks wait ahead of the state stage,
                                         in the input and scan registers, and
                                         a block is taken at once while fewer
                                         than three wait.
chain of ``n`` blocks with ``s_chain``   sum of their ``c``, plus 7
=======================================  ======================================

A block whose states come from a block in flight can follow at once with
``s_chain``, because the lane then takes the states and signature where
the block ahead in the same lane leaves them. The two blocks must
therefore be of one category and follow each other in the lane. Without
it, MD waits for ``m_valid`` and sends ``m_states`` back, and each block of
such a chain costs ``c + 7``.

The unit test measures one candidate's residual from the first block
offered to the last result, each category chained. For two lanes it sends
the same luma blocks alone and the same chroma DC and AC blocks alone, and
the larger of the two is given (``make build/unit/cabacrate.ok``, seed 1):

==========================================  ========  =========  =========  =======
Levels of every block                       One lane  Two lanes  Entries    Budget
==========================================  ========  =========  =========  =======
all zero                                    35        25         26         640
trailing ones, up to four                   258       172        284        640
sparse, 5 to 60% of positions               323       234        366        640
dense, every level 1 to 4                   589       393        598        640
Intra 16x16 (DC and AC), dense              597       401        591        640
sixteen levels of 15 and more per block     1,741     1,161      2,219      640
==========================================  ========  =========  =========  =======

A candidate that MD keeps under the bin bound has at most 636 entries, so
its residual takes at most 636 cycles of the state stage, plus one per held
block and 7 of latency, on one lane. Only candidates at the very limit of
the bound therefore go past the 640 cycles. The heavy row is a candidate
that the bound refuses, and MD can stop costing it once the entries that
the lane returns pass 636. A third lane does not shorten one candidate, whose sixteen luma
blocks form one chain. It serves another candidate. The budget covers
every candidate of the macroblock (section Schedule of the algorithms note),
so the lane count follows from how many candidates MD costs in parallel.

Synthesis of the lane alone at the slow corner (``make synth_units
SYNTH_UNITS=cabacrate``) gives 25,093 cells, 4,358 of them registers, and an
area of 3,281.9 um2, and meets the 2.604 ns clock with 279 ps to spare by
the synthesis estimate of the layout, above the 260 ps (10% of the period)
that our layouts aim for. Its latest path runs from the category in the
chunk register through the ctxIdx of the chunk's bins and four steps of
the signature to its register. The lane has not been laid out.

Rate control
~~~~~~~~~~~~

* At dispatch the control unit asks gv_rc for the frame QP and the frame's
  plan of the stream and writes them into the descriptor (QP and TARGET).
  When a frame completes DONE the control unit sends its bits to gv_rc,
  which updates that stream's bucket, the complexity of the frame's type and
  the row profile.
* The row profile holds one word per macroblock row of each stream in a
  RAM behind gv_ram_1r1w. A frame reads a row's word from the previous frame
  before it writes its own.
* ``rc_mb_qp`` gives, per slot, the QP for MD's next macroblock of that
  slot. MD reports each macroblock's exact bits on ``mb_bits``, with the
  macroblock's coded QP on ``mb_bits_qp``.
* ``rc_mb_qp`` moves on in the cycle after MD reports a macroblock, which is
  the first cycle in which MD can take the next one. The QP of macroblock
  ``i + 2`` is final 17 cycles after the report of macroblock ``i``, while
  MD decides macroblock ``i + 1``. An MB decision runs at least through the
  25-cycle load and the 28-cycle copy, and a bound checker asserts that the
  result is final when macroblock ``i + 1`` reports.
* One sequencer in gv_rc_mb serves the reports of all slots. It scales the
  bits to the frame QP, reads the row's profile word at the first
  macroblock of a row and writes the row's word at its last, adds the sums
  (the plan ``P`` and the profile's share ``U`` among them), then takes the
  four logarithms of the request through one log unit while
  the weight of the model error is found by five restoring steps. The
  model error is clipped, then its dead zone is taken off in a state of its
  own. Every product is a small one (13 x 9 bits for the scaling, 24 x 7
  bits for the row plan, 5 x 7 bits for the weighted error).
* gv_rc_plan sets up a slot's whole-frame plan after its frame start: ``N *
  RT`` by shift and add, then L(P_N), L(U_N) and L(T'), ready 17 cycles
  after the frame start. With the profile ``P_N = 2 U_N``, so L(U_N) is
  L(P_N) less 16 and needs no log unit of its own. The checker asserts that it is ready before the slot's first
  report.
* gv_rc answers a request in seven states and takes a completion in six,
  through one log unit of its own. A completion reads the slot's sums, so
  it must come after the slot's last report has been added, six cycles
  after that report. The control unit completes a frame much later, once
  the writer and deblocking have finished its last macroblock, and the
  checker asserts the order (``a_sums_final``).

Memories
--------

Every RAM sits behind gv_ram_1p (one port) or gv_ram_1r1w (one read and one
write port). Both read with one cycle of latency and hold their read data
until the next read. A read of the word being written in the same cycle
returns the old word. A write cycle of gv_ram_1p is not a read, and its
read data holds through it. In flops, a depth that is not a power of two
drops writes past its end and reads them as zero. A macro grid keeps the
spare words of its last tile row, and an address past that row reads as
zero.

An array of 4,096 bits or less is built from flops. A larger one becomes a
grid of the platform's memory macros when ``GV_RAM_MACROS`` is defined, which
synthesis and layout do. Simulation leaves the define off and runs the
wrapper's own behavioural array, and the platform's models are not used.

* gv_ram_1r1w takes register-file macros, which have separate read and write
  ports: fakeregfile_32x46 up to 32 words, fakeregfile_64x64 up to 64 words
  and fakeregfile_128x64 above, tiled in width and then in depth. An array
  shallower than its tile uses the tile's low words. The write
  mask of the macro is tied high. The upper address bits pick the tile row
  for a write and, through a register, the row whose output is returned.
* gv_ram_1p takes one-port RAM macros, which have no write mask:
  fakeram_32x46, fakeram7_64x28, fakeram7_128x64 and fakeram_256x64 by
  depth, tiled the same way. No instance uses it yet.

The wrappers never need a write mask or a second write port, so no
read-modify-write is built. The macros only carry timing, and their
simulation models in ``dv/gls`` are written to the wrapper's rules (old data
on a read during a write of the same word, output held between reads). The
ram unit test checks each tile size on both builds of the wrappers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Copies
     - Words x bits
     - Bits each
     - Built as (each copy)
   * - gv_fetch
     - source buffer for IME, FME and MD (``u_src_ime``, ``u_src_fme``,
       ``u_src_md``), 8 slots of 24 rows
     - 3
     - 256 x 128
     - 32,768
     - 2 x 2 fakeregfile_128x64
   * - gv_fetch_win
     - IME window strips (``u_ime_bank``)
     - 16
     - 56 x 128
     - 7,168
     - 1 x 2 fakeregfile_64x64
   * - gv_fetch_win
     - FME and MD window strips, luma and chroma (``u_cpy_bank``)
     - 16
     - 84 x 128
     - 10,752
     - 1 x 2 fakeregfile_128x64
   * - gv_ime
     - row-above vectors from MD (``u_nbr_ram``)
     - 1
     - 256 x 41
     - 10,496
     - 2 x 1 fakeregfile_128x64
   * - gv_fme
     - quarter-step replay rows (``u_replay``)
     - 1
     - 128 x 256
     - 32,768
     - 1 x 4 fakeregfile_128x64
   * - gv_fme
     - interpolation scratch (``u_scratch``)
     - 1
     - 32 x 1152
     - 36,864
     - 1 x 26 fakeregfile_32x46
   * - gv_fme_buf
     - prediction ping-pong, luma (``u_luma``)
     - 4
     - 128 x 32
     - 4,096
     - flops
   * - gv_fme_buf
     - prediction ping-pong, chroma (``u_chroma``)
     - 4
     - 64 x 32
     - 2,048
     - flops
   * - gv_md_ctx
     - row-above pixels (``u_line_pix``)
     - 1
     - 128 x 256
     - 32,768
     - 1 x 4 fakeregfile_128x64
   * - gv_md_ctx
     - row-above neighbour information (``u_line_info``)
     - 1
     - 128 x 137
     - 17,536
     - 1 x 3 fakeregfile_128x64
   * - gv_md_i4
     - 4x4 levels (``u_levels``)
     - 1
     - 16 x 256
     - 4,096
     - flops
   * - gv_md_code
     - level work RAM (``u_work_lvl``)
     - 1
     - 128 x 256
     - 32,768
     - 1 x 4 fakeregfile_128x64
   * - gv_md_out
     - output ping-pong of levels (``u_lvl_ram``)
     - 1
     - 64 x 256
     - 16,384
     - 1 x 4 fakeregfile_64x64
   * - gv_md_out
     - output ping-pong of the reconstruction (``u_rec_ram``)
     - 1
     - 64 x 128
     - 8,192
     - 1 x 2 fakeregfile_64x64
   * - gv_rc_mb
     - row profile of each stream (``u_profile``), 128 rows per stream
     - 1
     - 2,048 x 24
     - 49,152
     - 16 x 1 fakeregfile_128x64
   * - gv_dbf
     - line buffer of the rows that the next MB row still filters
       (``u_line``)
     - 1
     - 720 x 128
     - 92,160
     - 6 x 2 fakeregfile_128x64
   * - gv_dbf
     - top parameters (``u_top``)
     - 1
     - 120 x 106
     - 12,720
     - 1 x 2 fakeregfile_128x64
   * - gv_dbf_wb
     - writeback staging (``u_stage``)
     - 1
     - 256 x 128
     - 32,768
     - 2 x 2 fakeregfile_128x64
   * - gv_ctrl
     - job entries of every stream (``u_job_ram``)
     - 1
     - 64 x 202
     - 12,928
     - 1 x 4 fakeregfile_64x64
   * - gv_ctrl
     - completion records of every stream (``u_rec_ram``)
     - 1
     - 64 x 102
     - 6,528
     - 1 x 2 fakeregfile_64x64
   * - gv_ctrl
     - active configuration of every stream (``u_act_ram``)
     - 1
     - 16 x 246
     - 3,936
     - flops
   * - gv_dbf_work
     - luma working array, one bank a byte lane (``u_bank``)
     - 16
     - 40 x 8
     - 320
     - flops

The grids are given as tile rows by tile columns. The netlist of the default
build holds 95 fakeregfile_128x64, 44 fakeregfile_64x64 and 26
fakeregfile_32x46 (``make synth``).

Deblocking working array
~~~~~~~~~~~~~~~~~~~~~~~~

The luma working array of the deblocking filter (rows -4 to 15 of the
previous and the current macroblock, 5,120 bits) is read eight bytes down a
column or along a row for each filter line, and sixteen bytes along a row for
each output row. It is split into sixteen byte-wide banks of 40 words. Byte
(row, column) is placed in bank (row + column) mod 16 at word {row, column
bit 4}, so any run of up to sixteen bytes along a row or down a column takes
one word of each bank, and lane i of a run starting at bank s is bank
(s + i) mod 16. At the end of a macroblock the two halves swap roles by
inverting column bit 4, where the flops used to copy the current macroblock
into the previous one. The loads, the line-buffer rows and the filtered lines
each write in their own cycles, which the checker asserts. The chroma array
(4,096 bits) stays in flops.

Control unit context table
~~~~~~~~~~~~~~~~~~~~~~~~~~

The job entries, completion records and active configurations of all
streams sit in three RAMs in gv_ctrl, which the engine alone reads and
writes. A job or record word is addressed by the stream index followed by
the two-bit job position, and an active word by the stream index.

.. list-table::
   :header-rows: 1

   * - Instance
     - Words x bits
     - Word
     - Built as
   * - ``u_job_ram``
     - 64 x 202
     - one job: source and reconstruction addresses, source stride, tag,
       generation, the rejected flag and the flag that applies a commit
     - 1 x 4 fakeregfile_64x64
   * - ``u_rec_ram``
     - 64 x 102
     - one completion record
     - 1 x 2 fakeregfile_64x64
   * - ``u_act_ram``
     - 16 x 246
     - the active configuration with its width, height and count in MBs,
       without the ring
     - flops

Every field written into a word is also read, which we checked by reading
gv_ctrl_stream and gv_ctrl_cfg. The job's addresses, stride, tag and
generation go into the descriptor, the reference or the CPL_HEAD register,
and its two flags decide rejection and the commit it applies. Each record
field appears in one of the CPL registers. Each field of the active word
goes into the descriptor, the rate-control request or the IDR period, and
the width, height, level and chroma QP offset are also compared with the
shadow.

Each stream keeps in flops what the scheduler, the interrupt and the
register page read from every stream at once, and what the commit checks
read whole:

* ENABLE, the stop state, the four job pointers and the frame in flight,
  from which the eligibility vector is formed every cycle, and the event
  bits of the interrupt.
* The shadow configuration and its derived sizes. The checks read every
  field of it continuously, so that a COMMIT finds its result ready four
  cycles after the last shadow write. Held in RAM, the checks would have to
  run as a pass over the words at COMMIT time.
* The generation, commit-pending, active-valid and reference-valid state.
* The active ring base and size, because the output DMA reads them for any
  stream at any time. The active word in RAM leaves them out, because a
  copy there would never be read and synthesis would drop the RAM tile
  that holds it.
* The job staging registers, the sequence state, the counters and the ring
  read pointer.
* One CANCELLED mark per job position. When a stop ends, the record of the
  first cancelled job is written to the RAM, since it may release the
  reference, and the other cancelled jobs are only marked. Their records
  hold nothing but the status and the released buffer, and a register read
  forms them from the mark.

The engine makes each access in a state of its own, so no two requests meet
on a port:

* A dispatch reads the head job and the active word in the cycle after the
  stream is picked, and builds the descriptor from them in the next. This
  adds one cycle to a dispatch. The words stay on the read ports until the
  slot is written, because nothing else reads the RAMs in between.
* A completion reads the job in flight in the last cycle of the QP
  division, and its reconstruction becomes the reference when it ends DONE.
* A register read reads the job and the record at the stream's pop
  position in one engine state, and the read pipeline captures the page in
  the next. Register reads used to run beside the engine and now wait for
  it, and an idle read takes two cycles more than before.
* A push writes its job in the cycle the write is carried out. A
  completion, a rejection and the end of a stop write their records in
  different engine cycles. A dispatch that applies a commit writes the
  active word.

Completions, writes, dispatches and reads take turns in that order. A
two-bit pointer (``turn_reg``) names the kind with the first claim, and it
moves to the kind after the one served, so a kind with nothing waiting
passes its turn on and each waiting request sees at most one operation of
every other kind. Finished frames take the completion turns by slot, in
turn from the slot completed last. The write comes straight after the
completion, so that the rate control has finished the completion's update
before the next dispatch asks for a QP. A write ends with one more cycle
(``E_WR_END``), because the scheduler sees eligibility a cycle late, and a
dispatch taken in the cycle after an ENABLE write would see the stream as
it was before it. The bounds are given in the interface note, section
Registers.

The first release took completions first, then writes, then dispatches and
reads last, with one read turn after every completion or dispatch. A host
that wrote back to back, or turned ENABLE off and on between its reads and
pushes, could then hold a dispatch off, and no record bound with register
traffic was found. We had also tried taking writes ahead of completions,
with which a finished frame waited for a write before each completion ahead
of it and the engine proof found flights with no sign of a limit.

No word is read before it is written, without a sweep after reset. A job
word is read only while the pointers hold that job, a record word only while
its record is held and not marked, and an active word only once the
stream's active-valid flop is set. Before the first commit is applied, zeros
stand in for the active word, as the flops did. The unit's ``init_done``
output therefore rises one cycle after reset ends. The bound checker keeps
a written flag per word and asserts it on every read.

The single-stream build holds 4 job words, 4 records and one active word,
all below 4,096 bits, so its context stays in flops through the same
wrappers.

Flops per stream context, counted by reading gv_ctrl_stream and gv_ctrl_cfg:

.. list-table::
   :header-rows: 1

   * - Part of one stream context
     - Flops before
     - Flops now
   * - shadow configuration
     - 290
     - 290
   * - active configuration (ring base and size only, now)
     - 290
     - 72
   * - four job entries
     - 808
     - 0
   * - four completion records
     - 408
     - 0
   * - job staging registers
     - 192
     - 192
   * - sequence state (reference, frame_num, idr_pic_id, GOP count, frame in
       flight)
     - 167
     - 167
   * - counters and ring read pointer
     - 160
     - 160
   * - commit state, derived sizes and check pipeline
     - 93
     - 65
   * - stop state, pointers, CANCELLED marks and event pulses
     - 40
     - 44
   * - total per stream
     - 2,448
     - 990

Sixteen streams now hold 15,840 context flops instead of 39,168. The three
RAMs hold 23,392 bits, the job entries and records in six macros and the
active words in 3,936 flops.

Synthesis of gv_ctrl alone at 16 streams, at the slow corner with the
platform's macros, as its layout synthesizes it
(``make synth_units SYNTH_UNITS=ctrl16``):

.. list-table::
   :header-rows: 1

   * - gv_ctrl, 16 streams
     - Context in flops (before)
     - Context in RAM
   * - cells
     - 176,688
     - 111,768
   * - registers
     - 43,119
     - 24,063
   * - area, um2 (macros included)
     - 25,421
     - 17,340
   * - register-file macros
     - none
     - 6 fakeregfile_64x64 (1,376 um2)
   * - slack at 2.604 ns, by the synthesis estimate
     - 309 ps
     - 261 ps

The first column is the same target run on the RTL before the move, and the
second on the final RTL, whose active words are built from flops. Both runs
give the same worst path, from the completion's byte count
into a stream's byte counter.

The whole default build synthesizes to 221,023 registers and 203,764 um2
(``make synth``), against 236,968 registers and 205,520 um2 with the
context in flops and the earlier rate control.
