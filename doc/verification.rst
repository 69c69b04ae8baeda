Verification
============

The top-level testbench drives gv_venc_top through its two bus ports and
checks everything it can see there: register responses, every AXI
transaction, the completion records, the bitstreams in the rings and the
reconstructions in memory. It is written in plain SystemVerilog classes with a
scoreboard and builds in both simulators. The tests and their expected values
come from the interface and algorithm notes, never from the RTL.

Testbench
---------

``dv/tb/tb_top.sv`` instantiates the default build (16 streams, inter path
on) between two interfaces and runs one named test, selected by
``+test=NAME``. Every random choice comes from one generator seeded by
``+seed=N``, so a run repeats exactly.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Role
   * - Memory model
     - ``gv_axi_mem.svh``
     - AXI slave on ``m_axi_*`` with a sparse byte memory, random read and
       write latency, AR, AW and W backpressure, read data of different IDs
       interleaved beat by beat, write responses reordered across IDs, and
       error responses planted on address ranges
   * - Register master
     - ``gv_axil_master.svh``
     - AXI4-Lite master on ``s_axil_*`` with random address skew and random
       response-ready delays, plus a monitor of the response channels
   * - Host agent
     - ``gv_venc_env.svh``
     - configuration, commit, job push with fresh buffers, interrupt
       service and completion pop, ring draining at a random rate
   * - Register access
     - ``gv_regs_dpi.c``
     - every offset, field and code comes from the software register header
       through DPI-C, so the testbench and the header cannot disagree
   * - Scoreboard
     - ``gv_venc_env.svh``
     - records against pushed jobs, buffer release, ring extraction and
       reconstruction dumps
   * - Model comparison
     - ``gv_model_check.svh``
     - with ``--model``, each DONE frame against the reference model
   * - Watchdog
     - ``tb_top.sv``
     - ``$fatal`` when no record arrives for ``+stall_cycles`` (1,500,000)
       or the run passes ``+max_cycles``
   * - Stream check
     - ``dv/scripts/check_streams.py``
     - decodes each stream with ffmpeg, compares frame by frame with the
       dumped reconstruction, checks the profile with ffprobe and computes
       PSNR with NumPy

Memory checks
~~~~~~~~~~~~~

The host agent allocates fresh buffers for every job, each followed by an
unmapped guard of 4 KB, and registers them with the memory model as
regions. The model raises an error on any of these:

* an access outside every region, or into a region already released by a
  completion record,
* a write into a source plane, or a read of a ring,
* a source byte read at or right of WIDTH rounded up to a multiple of 16,
  or a row at or below HEIGHT (HEIGHT/2 for chroma), checked byte by byte
  against the plane and its stride,
* a read of memory that was never written (a reference read of a buffer no
  frame wrote),
* a ring write into the bytes between the host read pointer and the end of
  the last frame the host has seen,
* a burst that is not INCR with AxSIZE 4, crosses a 4 KB boundary, or has a
  strobe below its start address,
* a read that does not start on a 64-byte boundary, or whose length is not
  four beats, except where the row ends inside the 64-byte block. There the
  burst must end with the last beat that starts left of the row width
  (WIDTH for a source plane, 16 * WMB for a reference plane), so its length
  is exactly ``min(4, ceil((width - column) / 16))`` beats,
* more than 16 reads outstanding, WLAST on the wrong beat, or AR, AW or W
  changing while valid waits for ready,
* any AXI valid or ready of the encoder asserted during reset, from the
  second clock edge that samples reset low (at the first, the registers
  have not seen reset yet).

The host fills the bytes of each source row from WIDTH to the stride with
a pattern unlike the picture. Memory there exists and may be read as part
of the last beat. A sample taken from it instead of the repeated last
column shows in the comparison with the model, and in the PSNR only where
it spreads into the visible picture.

The ring check uses the host read pointer as written, updated when the
write is issued, and the end of the last popped DONE frame. Both lag the
encoder's own view, so the check can miss a late overwrite but never
reports a false one.

Memory profiles
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Profile
     - Read latency (cycles)
     - Write response latency
     - AR, AW, W not ready
     - R and B gaps
   * - throughput (default, and the self-test)
     - 20 to 120
     - 5 to 60
     - 10%
     - none
   * - harsh
     - 60 to 400
     - 10 to 200
     - 40%
     - 30%

Scoreboard checks
~~~~~~~~~~~~~~~~~

* Every pushed job gets exactly one record, in push order, with its tag and
  the generation read back at push. A record with no job, or a job left
  without a record at the end, fails the test.
* A DONE record releases the previous reference (REF_RELEASED with its tag)
  and never its own buffer. Every other status releases its own buffer and
  reports zero bytes. CANCELLED and CONFIG_ERROR carry no frame type.
* A DONE frame starts in the ring where the last DONE frame ended, and every
  byte of it was written. The first DONE frame after a dropped IDR, a stop or
  a reset must be an IDR. Tests also state the expected type per job.
* A DONE frame's whole MB-aligned reconstruction was written, and every
  visible byte of its source planes (WIDTH x HEIGHT luma, WIDTH x HEIGHT/2
  chroma) was covered by at least one read. The memory model keeps one bit
  per visible byte of each source plane, and the scoreboard names the first
  unread byte at the DONE record.
* When a stream is quiet, RING_WR_PTR, CNT_DONE, CNT_BYTES, STATUS and REF
  agree with the scoreboard.

Each DONE frame appends its ring bytes to ``streamS.264`` and its cropped
reconstruction (I420) to ``reconS.yuv`` in the run's output folder, and a
line to ``frames.txt``. The stream check then requires:

* ffprobe reports h264 with profile Constrained Baseline,
* ffmpeg decodes without a message and gives exactly one frame per DONE
  record,
* every decoded sample equals the reconstruction (this is also the drift
  check, because each P frame is predicted from the previous one),
* the luma PSNR against the source is at or above the test's floor. The
  floors are sanity bounds of this testbench, not requirements.

Running
-------

One script builds, simulates and checks a test, and exits nonzero on any
failure::

   dv/scripts/run_top.py --test e2e_qcif --seed 1

It reads the test from ``dv/tests/top_tests.json``, makes the clips from the
recipes in ``dv/tests/cases`` (lavfi sources through ffmpeg, noise and ramps
through NumPy) into ``build/top/clips``, writes a file list that joins
``rtl/gv_venc.f``, every bound checker in ``rtl/chk`` and
``dv/tb/tb_top.f``, and runs the simulator. The
simulator command comes from ``--sim-cmd`` or ``SIM_RUN``, which the make
include in ``tools/`` sets. It is a template with the fields ``{filelist}``,
``{top}``, ``{seed}`` and ``{plusargs}``, and it must start the encoder from
a random state with assertions on. ``--list regression`` and ``--list known``
print the two groups of tests, and ``--model`` adds the comparison with the
reference model for tests that do not ask for it themselves.

``--suite regression`` runs the self-test and every test without a known
issue, ends with the line ``N passed, N failed`` and fails on any failure.
``--suite known`` runs the tests of the known-issues list, prints each
result with its listed reason, names any test that now passes, and fails
only when it cannot run. ``--jobs N`` runs tests side by side.

With ``--model`` the file list ``dv/tb/tb_top_model.f`` compiles the
reference model in through DPI-C. For every DONE frame the model encodes the
same source with the frame type the encoder chose, and the scoreboard
compares the bytes and the whole MB-aligned reconstruction. It then reads
each macroblock's size and vector count from the model and checks the
3,200-bit limit and, from level_idc 31 upwards, at most 16 vectors in two
consecutive macroblocks. The model's own frame-type decision is not
compared.

Every testbench, unit and top level, also runs in Verilator 5.052 (``make
coverage``). ``dv/scripts/vl_sim.py`` takes the same file list and fields
as the command template, builds the testbench once per set of sources with
``--binary --timing --assert`` and ``--x-assign unique --x-initial unique``,
and runs it with ``+verilator+rand+reset+2`` and the test's seed, so the
design starts from a random state there as well. The testbenches hold no
code for one simulator or the other. They drive inputs with nonblocking
assignments after the clock edge or at the falling edge, and read outputs
at the falling edge or right after the edge, before the design's own
updates. Verilator 5.052 applies two nonblocking writes of one variable
that a loop body makes in the same time step in the order of the code, not
of execution. A driving loop therefore drops a valid at the top of a pass
or after the loop, never at the end of a pass that the next one raises
again. The deblocking testbench computes an array index into a variable
first, because Verilator 5.052 read the chroma plane at a wrong index from
the same expression written inside the select.

For ``make coverage`` the runner gets ``--model-build``: every top-level
test is compiled with the reference model, and a test that does not ask
for the comparison passes ``+no_model``, so one Verilator build serves the
whole suite and each test checks exactly what it checks in ``make top``.

The testbench infrastructure has a self-test of its own,
``dv/tb/selftest.f`` with top ``tb_selftest``. It runs the register master
against a behavioural register slave written only for this purpose
(``gv_tb_axil_regs``) and the memory model against a burst master
(``gv_tb_axi_driver``). It checks write and read data through random skew,
delays and interleaving, 16 outstanding reads, planted error responses, an
access in the first cycle after a reset, and that each rule check of the
memory model fires on a planted violation. It then plays a stream from
ffmpeg's own encoder, with its decoded frames as the reconstruction, through
the scoreboard (the first frame wraps around the ring), and the stream check
must pass on the output. ``run_top.py --selftest`` makes the fixture and runs
all of it.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - reg_basic
     - reset values of the global page and of streams 0, 3 and 15 (STATUS
       reads IDR_PENDING alone), SLVERR on unmapped and read-only
       addresses, shadow lock while a commit is pending, push to a disabled stream, push after ENABLE is cleared,
       push to a full stream, pop with no record, RING_RD_PTR at the ring
       size, and four records collected by polling
   * - e2e_qcif
     - one stream at 176x144, an IDR and eight P frames of testsrc2, every
       frame compared with the reference model
   * - e2e_crop
     - 100x60 and 90x50 side by side, three frames each, with the byte by
       byte source plane check
   * - e2e_narrow
     - P frames 16 and 32 pixels wide on two streams, with a third stream
       queued behind them
   * - e2e_reset
     - block reset while a frame is in flight, a push in the first cycle
       after it (answered SLVERR, the stream being disabled), reset values,
       a second reset with an ID read in its first cycle, then a new IDR
   * - e2e_axi_harsh
     - three QCIF frames under the harsh memory profile
   * - e2e_bus_error
     - SLVERR on the last source row gives BUS_ERROR, the queued job
       CANCELLED, STOP_CAUSE BUS_ERROR, an error interrupt and a released
       reference. A DECERR on a reconstruction write does the same. Each
       stop is followed by an IDR
   * - e2e_resize
     - resize commit with three jobs queued at the old size. The memory
       model bounds every access by the buffers each job was given, and the
       generation in every record is checked
   * - e2e_badcfg
     - a rejected commit (odd width), two jobs under it completing
       CONFIG_ERROR with no memory access at all, then a good commit
   * - e2e_overflow
     - a noise IDR in a 4 KB ring is dropped as OVERFLOW, the next job is
       the IDR again, and the stream decodes
   * - e2e_ringchange
     - a ring change on a running stream is refused with RESULT 9, and
       applies once the stream is stopped and drained, with the next frame
       at ring offset 0
   * - e2e_abort
     - abort of a stream with a frame in flight while a second stream runs:
       one ABORTED record, the queued jobs CANCELLED, STOP_CAUSE ABORTED, the
       reference released, the drain from the abort write to the last
       record (as the host pops it) within 4,000 cycles, no frame of the
       other stream lost, and an IDR after re-enabling
   * - e2e_abort_slices
     - two aborts of a QCIF stream while a second stream runs at QP 16 with
       a 100-byte slice limit. The first lands early in a frame with the
       second stream in flight, the second in the last macroblock row with a
       reconstruction write outstanding. Each drain is measured against
       4,000 cycles, with the records, STATUS and REF checked as in
       e2e_abort, and the sliced stream must lose no frame
   * - e2e_overflow_slices
     - a P frame of noise at QP 24 with a 300-byte slice limit overflows a
       2 KB ring (so it needs at least seven slices). It must be dropped as
       OVERFLOW with no byte published, and the next two P frames, predicted
       from the last DONE frame, must decode
   * - e2e_slices
     - slice limits of 250 bytes on QCIF (slices end in mid-row and after
       skip runs) and 200 bytes on noise at QP 12. The stream check
       measures every slice NAL unit, header byte included, against the
       limit and requires the count over it to equal OVERSIZE in the record
   * - e2e_reconfig
     - commits of the early-skip threshold and the deblocking offsets at
       random between pushes of 64x48 frames, each frame compared with the
       reference model under the configuration of its own job
   * - tp_1080p
     - one 1920x1080 stream, an IDR and a P frame under the throughput
       profile. It fails if the P frame takes over 720 cycles per MB, timed
       from its first source read to the pop of its record. It runs in
       ``make throughput``, outside the regression suite
   * - e2e_force_idr
     - FORCE_IDR written while a P frame is in flight. The next job must be
       an IDR, and the request must be consumed
   * - e2e_level31
     - three QCIF frames at level_idc 31, compared with the model, which
       also counts the vectors of every two consecutive macroblocks
   * - e2e_qp0
     - noise frames at QP 0 must decode with a luma PSNR of at least 30 dB,
       and no frame may carry more than 3,200 bits a macroblock plus 2,048
       bits of headers

Cover points
------------

The covergroups are sampled in the classes named below, and the cover
properties sit in bound checkers in ``rtl/chk``, so they see what the ports
do not. ``make coverage`` reads both from the coverage data of the Verilator
runs of the regression suite and prints every bin and property with its hit
count. Verilator's own ``get_coverage()`` returns 0, so the figures come
from the data files only.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Points
   * - ``gv_axi_mem.cg_read``
     - ARLEN 0, 3 and other; ARID 0 and 1; reads outstanding 1 to 4, 5 to
       12, 13 to 15 and 16; ID crossed with outstanding
   * - ``gv_axi_mem.cg_write``
     - AWLEN 0, 3 and other; AWID 2 and 3; partial strobes; ID crossed with
       partial
   * - ``gv_axi_mem.cg_event``
     - read data interleaved across IDs, read error, write error, burst
       next to a 4 KB boundary, reset with transactions pending
   * - ``gv_axil_master.cg_access``
     - read and write crossed with OKAY and SLVERR; global page, stream
       page, other
   * - ``gv_scoreboard.cg_record``
     - each status crossed with IDR, P and no type; width one MB, two MBs,
       up to 64, wider and cropped, crossed with type; stream 0 and others;
       each status crossed with each of the 16 streams
   * - ``gv_scoreboard.cg_ring``
     - a DONE frame that ends before the ring's end, exactly at it, or
       wraps to its start

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover properties
   * - ``gv_venc_top_chk``
     - an abort that starts while the killed slot is busy in fetch, IME,
       FME, MD, the writer, deblocking or the output DMA, one property each
   * - ``gv_ctrl_stream_chk``
     - a commit with no job held, with a job in flight only, and with jobs
       queued
   * - ``gv_bsw_cover_chk``
     - I_PCM in an I and in a P frame; a slice that ends in the middle of a
       macroblock row and one at a row end; a skip run that closes a slice,
       at the frame end and before it; an Intra 16x16 macroblock with coded
       AC blocks whose nC falls in each coeff_token table (0 to 1, 2 to 3,
       4 to 7, 8 and up); an escape-coded level (level_prefix 15)
   * - ``gv_md_ctx_chk``
     - the left neighbour lost at the picture edge and at a slice boundary,
       the top neighbour lost at the picture edge and at a slice boundary,
       and both inside the slice, as nC and the predictors see them

Line and branch coverage
------------------------

``make coverage`` runs the unit tests, the unit-test variants and the
regression suite (the self-test, then every top-level test without a known
issue) again in Verilator with ``--coverage-line --coverage-user``. The
self-test's data is not counted, since it drives no encoder.
``dv/scripts/coverage.py`` merges the data of each build with
``verilator_coverage``, writes annotated sources into
``build/coverage/report``, prints a table per file and every cover point
with its hit count, and fails when a build is below 90% of lines or of
branches, when a data file is missing, or when a file with a procedural
block has no points at all.

A point counts as hit when any instance of its source location reached it,
so the figures are per line of source, not per instance. A line is a
statement line of a block that Verilator counts. A branch is an arm of an
``if``, ``else`` or ``case`` item, the implicit arm of an ``if`` without
``else``, or an operand of ``?:``. Continuous assignments carry no point in
Verilator, so files made only of assignments and instances
(``gv_intra.v``, ``gv_intra4_avail.v``, ``gv_rate.v`` and
``gv_venc_top.v``) are named in the report and not counted. Code in a
generate branch that a build does not elaborate has no points in that
build. Testbench and checker sources are left out by
``dv/scripts/coverage.vlt``, which keeps their covergroups and cover
properties.

.. list-table:: Coverage per build (``make coverage``, seed 1)
   :header-rows: 1

   * - Build
     - Runs
     - Lines
     - Branches
     - Result
   * - default (``rtl/gv_venc.f``, 16 streams, inter path)
     - 14 unit tests (all but the control unit's) and the 19 top-level
       tests of the regression suite
     - 4,684 of 4,739 (98.8%)
     - 4,102 of 4,175 (98.3%)
     - passes the 90% floor
   * - intra-only (``rtl/gv_venc_intra.f``, ``INTER_ENABLE`` 0)
     - 11 unit runs, fetch and MD in their intra variants. No top-level
       test of this build exists yet
     - 3,411 of 3,517 (97.0%)
     - 3,004 of 3,155 (95.2%)
     - printed, not gated: the four control-unit files have no data, and
       the figures cover the other files only
   * - single-stream (``NUM_STREAMS`` 1)
     - none
     - not measured
     - not measured
     - its only own run, the control unit's single-stream variant, hangs
       in Verilator, and no top-level test of this build exists yet

In the default build the files below 95% are ``gv_axi_wr_arb.v`` (4 of 6
lines), ``gv_ctrl_stream.v`` (90.6% of lines, 87.8% of branches, with no
unit data), ``gv_odma.v`` (89.5% and 89.0%), ``gv_md_isrch.v`` (17 of 19
branches) and ``gv_dbf_filter.v`` (22 of 24 branches). The annotated
sources in ``build/coverage/report`` show each missed line.

``make coverage SEED=1 JOBS=2`` gave these figures and passed in 453
seconds with every Verilator build already made, on a machine shared with
other jobs. The builds themselves were made step by step beforehand: the
top-level build took 5 to 16 minutes at three compile jobs, depending on
the load, and each unit build 1 to 4 minutes. A whole run from a clean
tree on 8 free cores was not timed.

.. list-table:: Exclusions
   :header-rows: 1

   * - Code
     - Reason
   * - ``default`` arms of the case tables in ``gv_dbf_tab.v``,
       ``gv_dbf_cqp.v``, ``gv_me_lambda.v`` and ``gv_md_qp.v`` (10 arms)
     - the selector is a QP or an index clipped to 0..51, so 52 to 63 never
       occur. ``tb_tables`` checks every entry from 0 to 51 against the
       algorithm note and ITU-T H.264 Tables 8-15 to 8-17

Cover-point results
~~~~~~~~~~~~~~~~~~~

From ``make coverage`` at seed 1, summed over the 19 top-level tests of the
regression suite, 115 of the 234 covergroup bins and cover properties were
hit. Every cover property but one was hit: I_PCM in I and P frames (18 and
18), slice ends in mid-row (114) and at a row end (16), skip runs closing a
slice before (11) and at (30) the frame end, Intra 16x16 AC nC of 0 to 1,
2 to 3 and 8 and up (11, 3 and 2), escape-coded levels (628), commits with
no job held (30), with a job in flight (5) and with jobs queued (3), every
lost-neighbour case, and an abort in each of the seven stages (4 each).
The bins and properties never hit, with the test that should hit them:

.. list-table::
   :header-rows: 1

   * - Point
     - Should be hit by
   * - ``c_i16_ac_nc_4`` (Intra 16x16 AC blocks with nC 4 to 7)
     - e2e_qp0, or a smooth clip at a low QP, where Intra 16x16 keeps many
       AC coefficients. No test does yet
   * - ``cg_ring``: a DONE frame ending exactly at the ring's end, and one
       wrapping to its start
     - a long stream on a small ring. No regression test has one. Only
       the self-test's fixture wraps, and the self-test is not in the
       cover data
   * - ``cg_record.cp_stream_each`` streams 3 to 15, and 85 of the 96 bins
       of status crossed with stream
     - a test with all 16 streams. The suite uses streams 0 to 2, and
       every status other than DONE occurs on stream 0 only
   * - ``cg_event.reset_busy``
     - e2e_reset, whose resets find no transaction pending in the memory
       model
   * - ``cg_record.x_width_type``: one MB, two MBs and cropped widths
       without a frame type
     - e2e_narrow or e2e_crop with a cancelled job. None has one
   * - ``cg_record.x_status_type``: ABORTED and BUS_ERROR with an IDR
     - e2e_abort and e2e_bus_error, whose stops land on P frames only
   * - ``cg_record.x_status_type``: DONE, OVERFLOW, BUS_ERROR and ABORTED
       without a type, CANCELLED and CONFIG_ERROR with one
     - none: the record rules give the first four a type and the last two
       none
   * - ``cg_write.x_id_partial``, reconstruction writes with a partial
       strobe
     - none: reconstruction rows are whole multiples of 16 bytes

Requirements
------------

.. list-table::
   :header-rows: 1

   * - Requirement
     - Covered by
   * - Constrained Baseline streams that ffmpeg decodes, equal to the
       reconstruction, and reported as Constrained Baseline by ffprobe
     - every e2e test, through the stream check
   * - No reference frame drifts from the decoder's output
     - e2e_qcif (eight P frames in a chain), every e2e test
   * - No ring write passes the host's read pointer
     - ring check of the memory model, every test
   * - No macroblock mixes old and new configuration
     - e2e_resize and e2e_reconfig, at frame level only
   * - At most 16 reads outstanding, 4 KB rule, burst shape
     - memory model, every test
   * - Random latency and backpressure, interleaved IDs, error injection
     - throughput profile in every test, e2e_axi_harsh, e2e_bus_error
   * - Reset in mid-traffic and an access in the first cycle after it
     - e2e_reset
   * - Unmapped addresses answer SLVERR
     - reg_basic
   * - Heights not a multiple of 16, frame cropping
     - e2e_crop

Design review cases
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Top-level test
     - State
   * - DR-1
     - e2e_narrow
     - passes
   * - DR-2
     - tp_1080p (``make throughput``)
     - passes: 559.3 cycles per MB on a 1080p P frame under the throughput
       profile, against 720
   * - DR-3
     - e2e_abort, e2e_abort_slices
     - passes, with drains of 287, 314 and 234 cycles against
       4,000, the abort behind a small-slice stream and the abort during
       reconstruction writeback included. The random abort schedule is not
       built
   * - DR-4
     - e2e_overflow (IDR), e2e_overflow_slices (multi-slice P)
     - passes, on the IDR and on the multi-slice P frame
   * - DR-5
     - e2e_resize
     - passes
   * - DR-6
     - e2e_slices
     - passes (NAL sizes). The per-MB bit invariant is checked by the
       writer's own checker only
   * - DR-7
     - e2e_slices
     - passes, every NAL unit over the limit counted in OVERSIZE
   * - DR-8
     - e2e_reconfig
     - passes, every DONE frame compared with the model
   * - R2-1
     - e2e_badcfg
     - passes
   * - R2-2
     - e2e_ringchange
     - passes
   * - R2-3
     - e2e_qp0
     - passes. Per-MB sizes only through the model
   * - R2-4
     - e2e_level31, vector count from the model
     - passes, at most 16 vectors in two macroblocks counted by the model
   * - R2-5
     - e2e_crop, source plane check in every test
     - passes

Results
-------

The figures below come from ``make top`` (regression suite) and ``make
throughput`` at seed 1, in the simulator from random initial
state with assertions on (every bound checker in ``rtl/chk``), against the
RTL tree as it stood when this note was written. ``make top`` ran the
self-test and 19 tests on 8 jobs in about 5 minutes of wall-clock time,
while other jobs shared the same 8 cores. A pass means that the simulation
ended without an error and that the stream check passed, so ffmpeg decoded
every frame without a message, equal to the reconstruction, and ffprobe
reported Constrained Baseline. PSNR is luma against the source over the
DONE frames, and 99.00 stands for a frame equal to the source. The
known-issue suite is empty. e2e_qcif and e2e_reconfig also compare every
frame with the reference model, and their rows are from runs with that
comparison.

.. list-table::
   :header-rows: 1

   * - Test
     - Make target
     - Records
     - Cycles
     - Luma PSNR, min / mean (dB)
     - Result
   * - self-test
     - top
     - 3 (fixture)
     - not counted
     - 36.46 / 36.90
     - pass
   * - reg_basic
     - top
     - 4
     - 21,466
     - 37.18 / 38.08
     - pass
   * - e2e_qcif
     - top
     - 9
     - 513,513
     - 42.19 / 42.47
     - pass
   * - e2e_crop
     - top
     - 6
     - 85,637
     - 39.57 / 40.05
     - pass
   * - e2e_narrow
     - top
     - 10
     - 37,872
     - 39.22 / 45.70
     - pass
   * - e2e_reset
     - top
     - 4
     - 224,752
     - 42.16 / 42.82
     - pass
   * - e2e_axi_harsh
     - top
     - 3
     - 218,349
     - 42.28 / 42.83
     - pass
   * - e2e_bus_error
     - top
     - 7
     - 45,459
     - 39.29 / 40.03
     - pass
   * - e2e_resize
     - top
     - 5
     - 54,771
     - 39.62 / 40.26
     - pass
   * - e2e_badcfg
     - top
     - 4
     - 18,199
     - 39.37 / 40.11
     - pass
   * - e2e_overflow
     - top
     - 4
     - 41,673
     - 47.83 / 50.03
     - pass
   * - e2e_ringchange
     - top
     - 5
     - 45,591
     - 39.22 / 39.81
     - pass
   * - e2e_qp0
     - top
     - 2
     - 14,860
     - 99.00 / 99.00
     - pass
   * - e2e_abort
     - top
     - 9
     - 330,562
     - 43.10 / 49.22
     - pass, drain of 287 cycles
   * - e2e_slices
     - top
     - 6
     - 246,328
     - 42.09 / 61.31 (noise stream 99.00)
     - pass
   * - e2e_force_idr
     - top
     - 4
     - 32,934
     - 39.40 / 39.99
     - pass
   * - e2e_level31 (model)
     - top
     - 3
     - 166,503
     - 42.30 / 42.84
     - pass, matches the model
   * - e2e_abort_slices
     - top
     - 12
     - 449,393
     - 43.10 / 54.63
     - pass, drains of 314 and 234 cycles
   * - e2e_overflow_slices
     - top
     - 4
     - 51,125
     - 48.30 / 50.13
     - pass
   * - e2e_reconfig (model)
     - top
     - 8
     - 69,719
     - 35.42 / 36.09
     - pass, 8 frames equal to the model
   * - tp_1080p
     - throughput
     - 2
     - 8,620,502
     - 47.05 / 47.48
     - pass, P frame 559.3 cycles per MB against 720, IDR 497.1

Formal proofs
-------------

``make formal`` runs SymbiYosys on harnesses in ``dv/formal`` at small
sizes. Every property is also a concurrent assertion of a bound checker, so
it runs in every simulation as well.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness
     - Depth
     - Checker assertion
   * - A dispatched job gets exactly the configuration committed as its
       generation
     - gv_ctrl_stream, one stream
     - 20 cycles
     - a_commit_atomic
   * - A descriptor slot is written only while its frame is not in flight
     - gv_ctrl, one stream
     - 40 cycles, which reach no dispatch
     - a_desc_free
   * - No ring write reaches the host read pointer
     - gv_odma, one stream, 64-byte ring
     - 15 cycles, one short frame
     - a_ring_room
   * - Every accepted job gets exactly one record, in push order
     - gv_ctrl_stream
     - unbounded
     - a_no_lost_or_extra, a_record_order
   * - A record follows within 16 live cycles under fair units
     - gv_ctrl, one stream
     - 40 cycles, CONFIG_ERROR and CANCELLED records only
     - a_record_progress (as a bound on waiting)

Reachability tasks check that each harness reaches a dispatch, a DONE
frame and every record type, so that the assumptions do not hide the
property. The environment of each harness is written as assumptions in its
file.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 34 deliberate test bugs, one-line faults
drawn with shuf, half in control logic. The first 30 were drawn from the
units whose own tests passed when the table was made. Mode decision was
being rewritten then, and its four rows were drawn once its rewrite passed
its tests. ``make mutants`` applies each to a copy of the RTL and runs its
unit test. On the last run 29 were killed by their tests, 3 were proved
equivalent by eqy (M16, M20 and M21, extra loop passes that only write
outside their vector), and 2 are waived with their reasons in the table
(M04 and M19).

Known issues
------------

No top-level test fails. The items below are targets not yet measured or
not met, features not built, and weaknesses found by probes, reviews or
reasoning.

* MB-level rate control is not built. ``rc_mb_qp`` gives the frame QP, and
  the 60-frame rate target has no test.
* The pruning target (3% more bits than exhaustive RDO) is measured only
  by hand with the reference model (1.3% at most on three QCIF clips). It
  has no make target.
* tp_1080p measures one clip at one QP with early skip off, and times each
  frame from its first source read to the host's pop, so the figure is per
  frame, not steady state.
* Synthesis of the default build misses the clock by 94 ps by the
  synthesis estimate (``make synth``), on a path from FME's window request
  to the fetch unit's bank address. Place and route (``make pnr``) is not
  built.
* The control unit's context table and the deblocking working array
  (5,120 bits) are in flops, against the rule that arrays over 4,096 bits
  are macros. ``make synth`` raises the memory limit for the latter.
* The RAM wrappers are not mapped to the PDK's macros yet.
* The control unit's testbench (``tb_ctrl`` and its single-stream variant)
  hangs in Verilator. Its watchdog fires at cycle 400,001, in the section
  with several streams at once, after the tokens of a stream-0 frame stop.
  The cause was not found. Its rate-control responder forks one process per
  request, and all of them drive ``rc_rsp_valid``, which races when two
  requests are outstanding. ``make coverage`` leaves both runs out, so the
  single-stream build, whose only own run this variant is, has no coverage
  figure until its top-level tests exist.
* e2e_reset, run in Verilator with the model comparison (``--model``),
  fails it: byte 29 of the IDR after the block reset differs from the
  model. The test does not ask for the comparison, so ``make top`` and
  ``make coverage`` leave it out. It was not run with the comparison in the
  simulator, and whether the model or the encoder is at fault was not
  examined.
* The formal slot task reaches no dispatch, the ring proof covers one
  short frame, and progress is proved only for records that need no
  frame.
* The single-stream and intra-only builds are linted, elaborated and unit
  tested, but have no top-level test.
* The MD unit test checks every record and reconstruction, P_Skip and
  I_PCM against the chosen candidate, but not the whole shortlist. The
  top-level comparison with the model covers the decisions of the tests
  that use it.
* A fault of one in the intra rounding offset at QP 18 to 23 (qbits 18,
  ``f = 87381``) cannot be caught by any test, because no reachable
  coefficient changes its level. A level moves with ``f - k`` only when
  ``(|c| * MF + f) mod 2^18 < k``, and with ``f + k`` only when it is at
  least ``2^18 - k``. Over every MF of QP%6 0 to 5 and class, with ``|c|``
  up to the largest transform output of a residual in -255..255 (4,080 for
  class 0, 9,180 for class 1 and 6,120 for class 2), the smallest remainder
  is 5 (class 1, QP 22, ``|c| = 6928``) and the largest is ``2^18 - 7``
  (class 1, QP 19, ``|c| = 3469``). On the Intra 16x16 DC path (offset
  ``2f``, qbits 19, ``|T|`` up to 32,640) the nearest remainders are 3
  (QP 18, ``|T| = 21827``) and ``2^19 - 5`` (QP 18, ``|T| = 21867``), so
  ``2f - 2`` and ``2f + 2`` change no level either. Chroma uses the same
  offsets at QPc 18 to 23. The transform unit's test therefore places
  directed blocks on these nearest boundaries, which catch an offset of
  ``f - 6`` or ``f + 7`` in the 4x4 path and ``f - 2`` or ``f + 3`` on the
  DC path. Planted on a copy of the RTL (deliberate test bugs, seed 1),
  ``f - 1`` passed the unit test, ``f - 2`` failed it on one DC set only
  and ``f - 6`` failed it on random blocks as well.
* After an abort, up to about 30 cycles of MD blocks in flight land in
  candidate registers before the next macroblock clears them. No assertion
  covers it.
* The writer moves one byte a cycle. A 3,200-bit macroblock with the worst
  emulation prevention takes about 600 cycles by count, not by test.
* gv_md.v (1,361 lines), gv_ctrl_stream.v and gv_fme.v are over the
  600-line split guideline. Synthesis lint still warns of 16 reads that can
  pass the end of arrays whose size is not a power of two in IME and FME.

Gaps and weaknesses that no test reports as a failure:

* The ring check can miss a late overwrite, as described under Memory
  checks.
* R2-3 needs the size of every macroblock in the stream. A CAVLC parser is
  not built. With ``--model`` the testbench reads each macroblock's size
  from the model, which stands for the encoder only where the frame's bytes
  match.
* e2e_abort_slices shows that the second stream was in flight at the first
  abort, but not that the aborted stream's macroblocks were queued behind
  it inside the pipeline, which the ports do not show.
* The random schedules of abort, reconfiguration, force-IDR and reset are
  not built.
* No top-level test of the regression suite has a DONE frame that wraps
  around its ring or ends at its end (cover point ``cg_ring``).
* Every abort of the suite found the killed slot busy in all seven stages
  at once, so the per-stage abort cover points do not show that an abort
  met a frame held by one stage alone.
* The ring-wrap, status-per-stream and other never-hit cover points are
  listed under Cover-point results.
