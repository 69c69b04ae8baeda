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

``dv/tb/tb_top.sv`` instantiates one build between two interfaces and runs
one named test, selected by ``+test=NAME``. The default build (16 streams,
inter path on) is used unless the test names another in
``dv/tests/top_tests.json``: ``"build": "intra"`` compiles
``rtl/gv_venc_intra.f`` with ``GV_TB_INTRA`` (INTER_ENABLE 0) and
``"build": "single"`` compiles ``rtl/gv_venc.f`` with ``GV_TB_SINGLE``
(NUM_STREAMS 1). Every random choice comes from one generator seeded by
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
   * - Header check
     - ``dv/scripts/check_headers.py``
     - parses the SPS, PPS and every slice header of each DONE frame and
       compares them with the configuration of its own job
   * - Reconfiguration schedule
     - ``gv_reconf_sched.svh``
     - random streams, jobs and reconfiguration requests, with port checks
       that tie each access to its job (see below)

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
reconstruction (I420) to ``reconS.yuv`` in the run's output folder, a line
to ``frames.txt`` and its job's configuration to ``configs.txt``. The
stream check then requires:

* ffprobe reports h264 with profile Constrained Baseline,
* ffmpeg decodes without a message and gives exactly one frame per DONE
  record,
* every decoded sample equals the reconstruction (this is also the drift
  check, because each P frame is predicted from the previous one),
* the luma PSNR against the source is at or above the test's floor. The
  floors are sanity bounds of this testbench, not requirements.

The header check then requires, for every DONE frame of every test:

* an SPS and a PPS in front of every IDR slice and in no other frame, with
  the fields of the encoder algorithms note (section Bitstream), the level,
  WMB, HMB and cropping of the job's size and the job's chroma QP offset,
* slice type 7 for IDR and I frames and 5 for P frames, the first slice at
  MB 0 and each later one further on, frame_num 0 at an IDR and otherwise
  one more than in the previous DONE frame,
* in every slice, a slice QP equal to the record's AVG_QP and to
  QP (plus I_QP_OFFSET on I frames) for a constant-QP job, or inside
  QP_MIN..QP_MAX for a CBR job, and disable_deblocking_filter_idc and the
  two offsets of the job,
* the same type, frame_num, idr_pic_id, QP and deblocking fields in every
  slice of the frame, so a frame never shows two configurations.

Random reconfiguration schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gv_reconf_sched`` starts two to eight streams and adds the others at
random times up to the build's count. Each stream gets its own size (one to
six macroblocks wide, heights from 16 to 72 lines, most not a multiple of
16, and QCIF with a chance of 15%), constant QP or CBR, its own number of
jobs (4 to 9), its own gap between pushes and its own ring, drained at a
rate drawn per stream. Fifty times, at 300 to 6,000 cycles apart, it draws
one request for a random stream:

* a retarget commit (QP or TARGET, slice limit, deblocking, early-skip
  threshold), half of them written in the middle of a frame,
* a resize to a height that is not a multiple of 16, sometimes with a new
  chroma QP offset, after which the next job pushed must be an IDR,
* FORCE_IDR in the middle of a frame,
* an abort or a stream reset in the middle of a frame, with jobs queued,
  each drain measured against 4,000 cycles, then STATUS, REF and CMD, and
  after a reset the counters, both ring pointers and CFG_STATUS (a pending
  commit is dropped),
* a rejected commit (sizes, QP limits, deblocking offsets or slice limit),
  one job under it that must complete CONFIG_ERROR, then the good
  configuration again,
* with a chance of 30% per run, one block reset, after which every stream
  is committed and enabled again.

Every request on a stream holds that stream's lock, so pushes and ring
pointer writes never interleave with it, while the other streams go on.
Besides the scoreboard, the model comparison and the stream and header
checks, the schedule checks at the ports:

* every source read and reconstruction write is tied to the job whose
  buffer it touches, and a reconstruction write must lie inside that job's
  16 * HMB rows and its stride (the writeback writes whole 64-byte blocks,
  so a row may run from 16 * WMB up to the stride),
* the frames of one stream never overlap: each job's first access comes
  after the last reconstruction write of the job before it,
* a reconstruction is never read as a reference before its last write,
* of the first two frames that start after a FORCE_IDR, one is an IDR.

``reconf_random_1`` to ``_3`` run it on the default build at fixed seeds,
``reconf_intra`` and ``reconf_single`` on the reduced builds, and ``make
reconf_seeds`` on 20 more seeds (``RECONF_SEEDS`` to change them), outside
CI.

Running
-------

One script builds, simulates and checks a test, and exits nonzero on any
failure::

   dv/scripts/run_top.py --test e2e_qcif --seed 1

It reads the test from ``dv/tests/top_tests.json``, makes the clips from the
recipes in ``dv/tests/cases`` (lavfi sources through ffmpeg, noise and ramps
through NumPy) into ``build/top/clips``, writes a file list that joins the
build's RTL file list, every bound checker of a module in it from
``rtl/chk`` and ``dv/tb/tb_top.f``, and runs the simulator. A test with a
``seed`` of its own runs with that seed. The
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

The model keeps its own rate-control state for each stream, started from
the same configuration as the encoder and updated only by the frames that
complete DONE, so it chooses the frame QP and every macroblock QP by itself.
The scoreboard compares the frame QP (the slice QP of the frame's first
slice) and the record's AVG_QP with the model's before the bytes. A stream
reset clears the model's state, and a frame that does not complete DONE
never reaches it.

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
the same expression written inside the select. A string taken from an
array by index is copied into a variable before it is passed to a task
that waits. Verilator wraps the indexed read in a bound check, and the
C++ compiler's coroutine code (g++ 12) frees that temporary twice, which
crashed the random schedule and e2e_stream_reset after their first stream
reset. ``vl_sim.py`` fails a build whose generated code holds such a
call. Verilator 5.052 also shared the arguments of a task whose body forks
(``start_stream``) between calls made at the same time from forked
threads, so that every call wrote the stream page of the last one. Such
tasks are called from one thread only.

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
   * - e2e_mbrc
     - one stream at 176x144 with CBR, MB_RC and DQP_MAX 2 on a target of
       4,000 bits, an IDR and five P frames. It fails unless some record
       carries an mb_qp_delta and none exceeds DQP_MAX, and the writer's
       per-macroblock bit check runs on every macroblock
   * - e2e_cbr
     - CBR at frame level (MB_RC 0) on 176x144 testsrc2, an IDR with
       I_QP_OFFSET -3 and five P frames on a 4,000-bit target, every frame
       compared with the model. It fails unless the frame QP takes three or
       more values
   * - e2e_mbrc_model
     - CBR with MB_RC on two QCIF streams side by side (DQP_MAX 2 on
       testsrc2, DQP_MAX 4 on smptebars), four frames each, and a commit of
       a new target on the first stream after its second push. Every frame
       is compared with the model, and the test fails unless some
       macroblock QP differs from its frame QP
   * - e2e_mbrc_slices
     - CBR with MB_RC and DQP_MAX 4 on QCIF with a 250-byte slice limit, an
       IDR and three P frames of 7 to 14 slices, so that macroblocks are
       decided again at a new slice with the frame QP as QP_pred. Every
       frame is compared with the model
   * - e2e_prune_clips
     - testsrc2, smptebars, mandelbrot and noise at QCIF on four streams at
       QP 22, 28, 34 and 22, three frames each, every frame compared with
       the model's pruned decisions
   * - prune_rotation1, prune_rotation2
     - the same four clips with the QPs rotated by one and two streams, so
       that each clip runs at 22, 28 and 34 over the three tests. They run
       in ``make pruning``, outside the regression suite
   * - rate_180k, rate_240k, rate_retarget
     - 60 frames of 176x144 testsrc2 at 30 frames per second with CBR,
       MB_RC and DQP_MAX 4, a bucket of ten targets and half of it as
       initial fullness. TARGET is 6,000 and 8,000 bits (180 and 240 kbit/s),
       and the third run moves from 6,000 to 8,000 at frame 30. Every frame
       is compared with the model. They run in ``make rate``, outside the
       regression suite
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
   * - reconf_random_1, reconf_random_2, reconf_random_3
     - the random reconfiguration schedule on the default build at seeds 1,
       2 and 3, the second under the harsh memory profile, every frame
       compared with the model
   * - reconf_intra, reconf_intra_2
     - the schedule on the intra-only build (seeds 4 and 6): CAPS, every
       frame an IDR or I frame compared with the model as such
   * - reconf_single
     - the schedule on the single-stream build (seed 5) with 16 to 24 jobs:
       CAPS, SLVERR on the pages of streams 1 and 15, IRQ_ENABLE bits of
       stream 0 only
   * - e2e_streams16
     - sixteen streams from 16x16 to 48x48 at QP 22 to 33, each with its
       own ring, an IDR and two P frames each, compared with the model
   * - e2e_idr_resize_midframe
     - FORCE_IDR and a resize to 144x90 written while a QCIF P frame is a
       third done. The queued job must be an IDR, the first job at the new
       size too, and both requests must be consumed
   * - e2e_stream_reset
     - CMD.RESET of a CBR QCIF stream with a frame in flight, two jobs
       queued and a commit pending, while a second stream runs: one ABORTED
       and two CANCELLED records, the drain within 4,000 cycles, STATUS,
       CMD, counters, both ring pointers, REF and CFG_STATUS (commit
       dropped), then an IDR at ring offset 0 with the rate control started
       again, compared with the model
   * - e2e_abort_md
     - four aborts of a 16x64 stream, 40 to 700 cycles after the first
       source read of its frame, while a second 16x64 stream runs sixteen
       frames that must all be DONE and equal to the model
   * - tp_streams16
     - sixteen 320x240 streams, an IDR each, then one P frame each timed
       over all streams from the first source read to the pop of the last
       record. It fails over 720 cycles per MB. It runs in ``make
       throughput``, outside the regression suite
   * - e2e_status16
     - all sixteen streams, four at a time, at 16x16, 32x32, 48x32 and
       40x24. Each stream has an IDR dropped as OVERFLOW in a ring of 64
       bytes, a ring change, the IDR again ended BUS_ERROR by an error on
       its last source row, a CONFIG_ERROR job under a rejected commit, an
       IDR aborted after its first source read with the job behind it
       CANCELLED, and two DONE frames compared with the model. STATUS, REF,
       CNT_OVERFLOW and CNT_ERROR are checked after each step or at the end
   * - e2e_ring_end
     - a 32x32 sequence of twelve frames at QP 20, 26 and 32 on large
       rings, then a replay on a fourth stream with a ring change after
       frame J to a ring of exactly the bytes of frames J to K - 1 (a
       multiple of 64 found in the first pass). Frame K - 1 must end at the
       ring end with RING_WR_PTR 0, a later frame must wrap, the frame after
       the ring change must be a P frame, and every replayed frame must have
       the size it had in the first pass
   * - e2e_reset_busy
     - block reset while reads and writes of two streams are outstanding in
       the memory model, then reset values of both streams and an IDR and a
       P frame on each, compared with the model
   * - e2e_intra16_nc
     - the top left 96x48 of mandelbrot at QP 6, an IDR and two P frames
       compared with the model. The IDR holds Intra 16x16 macroblocks with
       coded AC blocks at nC 4 to 7
   * - e2e_intra_status
     - the intra-only build: I frames (neither IDR nor P) that end DONE,
       OVERFLOW in a ring of 64 bytes, BUS_ERROR and ABORTED, each record
       with both type bits 0, and a job behind the abort CANCELLED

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

Each top-level test counts toward the build it names in
``dv/tests/top_tests.json`` and toward no other. A unit run counts toward a
build when the unit is elaborated there with the parameters of the run:

* the default build takes every unit test except the control unit's, and
  the default-build tests of the regression suite,
* the intra-only build takes the unit tests of the units it contains, with
  fetch and MD in their intra variants, and reconf_intra,
  reconf_intra_2 and e2e_intra_status,
* the single-stream build takes the unit tests of the units without a
  stream-count parameter (all but ODMA, RC and the control unit, whose
  testbenches set their own count), the control unit's single-stream
  variant, and reconf_single.

Every build is gated at 90% of lines and of branches. ``make coverage
COV_BUILDS="intra single"`` measures the two reduced builds alone, with
the unit runs and the top-level tests that count toward them.

.. list-table:: Coverage per build (``make coverage``, seed 1)
   :header-rows: 1

   * - Build
     - Runs
     - Lines
     - Branches
     - Result
   * - default (``rtl/gv_venc.f``, 16 streams, inter path)
     - every unit test and the 35 default-build tests of the regression
       suite
     - 4,784 of 4,819 (99.3%)
     - 4,213 of 4,273 (98.6%)
     - passes the 90% floor
   * - intra-only (``rtl/gv_venc_intra.f``, ``INTER_ENABLE`` 0)
     - unit runs of the units it contains, fetch and MD in their intra
       variants, reconf_intra, reconf_intra_2 and e2e_intra_status
     - 3,898 of 3,988 (97.7%)
     - 3,533 of 3,686 (95.8%)
     - passes the 90% floor
   * - single-stream (``NUM_STREAMS`` 1)
     - unit runs without a stream count, the control unit's single-stream
       variant and reconf_single
     - 4,726 of 4,819 (98.1%)
     - 4,154 of 4,273 (97.2%)
     - passes the 90% floor

These figures and 230 of the 235 cover points hit come from the
``make coverage`` step of the last ``.ci/run`` from a clean clone, which
took 50 minutes in all on 8 cores, with 39 regression tests and the
self-test.

In the single-stream build ODMA (80.0% of lines, 75.5% of branches) and
rate control (``gv_rc.v`` 74.6% and 74.5%, ``gv_rc_mb.v`` 46.8% and
58.3%) are reached by reconf_single alone, since their unit tests set a
stream count of their own. In the intra-only build the inter-path
statements of MD that no generate branch removes count as missed
(``gv_md_mvd.v`` 54.2% and ``gv_md_seq.v`` 73.5% of branches, for
example).

In the default build the files below 95% are ``gv_axi_wr_arb.v`` (4 of 6
lines), ``gv_ctrl_stream.v`` (93.5% of branches), ``gv_odma.v`` (92.6% and
86.4%), ``gv_dbf_filter.v`` (22 of 24 branches) and ``gv_fme_table.v`` (8
of 9 branches). The annotated sources in
``build/coverage/report`` show each missed line.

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

The figures below come from a run of the regression suite in Verilator at
seed 1, with the runner called as ``make coverage`` calls it but without
the unit runs, and e2e_status16 and e2e_intra_status run again by name in
the same way after their last changes. The cover data of the top-level
tests was merged by ``dv/scripts/coverage.py``, without the self-test's.
The 27 tests that were in the suite before e2e_status16, e2e_ring_end,
e2e_reset_busy, e2e_intra16_nc and e2e_intra_status hit 144 of the 235
covergroup bins and cover properties, and all 32 tests hit 230 of them.
Every cover property was hit, the abort in each of the seven stages
included. The last ``.ci/run``, whose coverage step also runs the random
schedules and e2e_stream_reset, hit the same 230.

Points that only the five newer tests hit:

.. list-table::
   :header-rows: 1

   * - Point
     - Hit by
   * - ``cg_record.x_status_stream``: OVERFLOW, BUS_ERROR, ABORTED, CANCELLED
       and CONFIG_ERROR on streams 1 to 15 (75 bins)
     - e2e_status16
   * - ``cg_record.x_status_type``: ABORTED and BUS_ERROR with an IDR
     - e2e_status16
   * - ``cg_record.x_width_type``: two MBs and cropped widths without a
       frame type
     - e2e_status16
   * - ``cg_record.x_status_type``: DONE, OVERFLOW, BUS_ERROR and ABORTED
       without a frame type
     - e2e_intra_status. Only the intra-only build codes frames that are
       neither IDR nor P
   * - ``cg_ring``: a DONE frame ending exactly at the ring end, and one
       wrapping to its start
     - e2e_ring_end
   * - ``cg_event.reset_busy``
     - e2e_reset_busy

``c_i16_ac_nc_4`` was hit once by e2e_prune_clips and twice by
e2e_intra16_nc. The points never hit cannot be reached under the
interface note:

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - ``cg_record.x_status_type``: CANCELLED and CONFIG_ERROR with an IDR
       or a P type (four bins)
     - P_FRAME and IDR are 0 for CANCELLED and CONFIG_ERROR (interface
       note, section Completion record)
   * - ``cg_write.x_id_partial``: a reconstruction write (AWID 2) with a
       partial strobe
     - the reconstruction is written with full strobes (interface note,
       section AXI master)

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
     - e2e_resize, e2e_reconfig and the reconf tests: per frame, accesses
       inside the job's buffers and geometry and one set of header values
       equal to the job's generation
   * - Streams added, retargeted, forced to IDR, reset or aborted while
       others run
     - reconf_random_1 to _3, reconf_intra, reconf_intra_2, reconf_single,
       e2e_idr_resize_midframe, e2e_stream_reset, e2e_abort_md
   * - Single-stream and intra-only builds
     - reconf_single, reconf_intra, reconf_intra_2
   * - At most 16 reads outstanding, 4 KB rule, burst shape
     - memory model, every test
   * - Random latency and backpressure, interleaved IDs, error injection
     - throughput profile in every test, e2e_axi_harsh, e2e_bus_error
   * - Reset in mid-traffic and an access in the first cycle after it
     - e2e_reset
   * - No result of an aborted macroblock reaches the next one
     - MD unit test (six kills with blocks in flight and another slot's
       macroblock waiting), the drop assertions of gv_md_drop_chk and
       gv_md_chk in every simulation
   * - A killed frame waits for no other frame
     - gv_ctrl_seq_chk in every simulation (a killed frame leaves the
       dispatch order unless its own token is held on a stall, and no kill
       lasts 4,000 cycles), reached in reconf_random_1, reconf_random_3,
       reconf_intra and reconf_intra_2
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
     - passes: 625.6 cycles per MB on a 1080p P frame under the throughput
       profile, against 720
   * - DR-3
     - e2e_abort, e2e_abort_slices, e2e_abort_md, e2e_stream_reset, the
       reconf tests
     - passes: the longest drain in these tests was 561 cycles
       (reconf_random_2), against 4,000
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
     - e2e_reconfig, the reconf tests
     - passes on the default and single-stream builds: commits at random
       times, half of them in the middle of a frame, every DONE frame equal
       to the model under its own job's configuration and its slice
       headers carrying exactly that generation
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
RTL tree as it stood when each row was measured. The last whole
``make top``, run by ``.ci/run`` from a clean clone, passed the self-test
and all 34 tests of the regression suite. The per-test rows below come
from the runs named in this paragraph, not from that one. A pass means that the simulation
ended without an error and that the stream check passed, so ffmpeg decoded
every frame without a message, equal to the reconstruction, and ffprobe
reported Constrained Baseline. PSNR is luma against the source over the
DONE frames, and 99.00 stands for a frame equal to the source. The
known-issue suite holds no test. e2e_qcif and e2e_reconfig also compare every
frame with the reference model, and their rows are from runs with that
comparison. The rows from e2e_streams16 on come from single runs of
``run_top.py`` at each test's own seed, two at a time on a shared machine,
not from a whole ``make top``, and every one of them ran with the model
comparison and the header check. The rows of e2e_qcif, e2e_slices,
e2e_prune_clips, tp_1080p and e2e_abort_md were run again in the same way
once the inter shortlist had grown to three candidates and the Intra 4x4
shortlist to four modes. The other rows with P frames predate those changes.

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
     - 563,240
     - 42.04 / 42.38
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
     - 15,036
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
     - 268,526
     - 42.09 / 61.30 (noise stream 99.00)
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
     - 168,009
     - 42.38 / 42.85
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
   * - e2e_cbr (model)
     - top
     - 6
     - 339,994
     - 32.66 / 37.82
     - pass, frame QP 27 to 43, 6 frames equal to the model
   * - e2e_mbrc_model (model)
     - top
     - 8
     - 432,088
     - 33.46 / 48.22
     - pass, 8 frames equal to the model
   * - e2e_mbrc_slices (model)
     - top
     - 4
     - 235,532
     - 38.58 / 42.88
     - pass, 4 frames of 7 to 14 slices equal to the model
   * - e2e_prune_clips (model)
     - top
     - 12
     - 696,610
     - 35.16 / 44.14
     - pass, 12 frames equal to the model
   * - tp_1080p
     - throughput
     - 2
     - 9,242,247
     - 46.99 / 47.48
     - pass, P frame 619.5 cycles per MB against 720, IDR 513.1
   * - e2e_streams16 (model)
     - top
     - 48
     - 116,952
     - 32.81 / 49.10
     - pass, 48 frames equal to the model
   * - e2e_idr_resize_midframe (model)
     - top
     - 6
     - 252,898
     - 41.67 / 42.53
     - pass
   * - e2e_stream_reset (model)
     - top
     - 15
     - 374,006
     - 39.09 / 48.72
     - pass, drain of 207 cycles
   * - e2e_abort_md (model)
     - top
     - 34
     - 138,407
     - 39.57 / 76.53
     - pass, drains of 225 to 240 cycles
   * - reconf_random_1 (model)
     - top
     - 90
     - 1,185,783
     - 29.76 / 47.55
     - pass, 65 frames equal to the model, 30 requests, drains up to 423
       cycles
   * - reconf_random_2 (model, harsh)
     - top
     - 104
     - 1,659,129
     - 27.56 / 52.39
     - pass, 77 frames equal to the model, 31 requests, drains up to 561
       cycles
   * - reconf_random_3 (model)
     - top
     - 93
     - 554,259
     - 29.09 / 59.37
     - pass, 75 frames equal to the model, 34 requests, drains up to 511
       cycles
   * - reconf_single (model)
     - top
     - 21
     - 166,766
     - 31.32 / 37.38
     - pass, 8 requests, reset drain of 178 cycles
   * - reconf_intra_2 (model)
     - top
     - 97
     - 677,732
     - 29.53 / 42.73
     - pass, 67 frames equal to the model, 28 requests, drains up to 280
       cycles
   * - reconf_intra (model)
     - top
     - 99
     - 1,421,390
     - 29.04 / 47.86
     - pass, 76 frames equal to the model, 33 requests, drains up to 228
       cycles
   * - tp_streams16
     - throughput
     - 32
     - 5,440,773
     - 44.87 / 45.59
     - pass, 4,800 P macroblocks over 16 streams in 2,973,768 cycles, 619.5
       cycles per MB against 720

The bitstream writer's worst case is measured by three unit test variants
(``make unit``), each an I frame of 99 worst macroblocks sent back to back
with the output never stalled. The time from one macroblock's release to
the next is the writer's own cost of a macroblock, and every variant fails
above the entropy stage's budget of 640 cycles per MB.

.. list-table::
   :header-rows: 1

   * - Test
     - Macroblocks
     - Emulation prevention bytes per MB
     - Bytes out per MB
     - Cycles per MB, most / mean
   * - bsw_worst
     - I_PCM of zero samples, about 3,090 bits
     - 192
     - 579
     - 590 / 579
   * - bsw_worst_cavlc
     - I_NxN at 3,184 to 3,200 bits of luma levels
     - 103
     - 502
     - 549 / 541
   * - bsw_worst_dense
     - I_NxN of 2,894 to 2,939 bits, all 384 coefficients coded
     - 0
     - 363
     - 538 / 536

Zero samples give one emulation prevention byte for every two payload
bytes, the densest case. The CAVLC macroblocks of bsw_worst_cavlc are built
by the unit model, which picks every level code by a search from the
macroblock's real bit position for the most emulation prevention at the bit
limit. Every level code ends its prefix with a one bit, so its zero runs
are at most 27 bits long (level_prefix 15 and a 12-bit suffix of zeros),
and CAVLC cannot reach the density of zero I_PCM samples. In bsw_worst_dense
the writer's time is set by the coefficients, one a cycle, and by the three
cycles of every block, rather than by the bytes. The decoder check and the
byte comparison with the unit model pass on all three streams.

Rate control
~~~~~~~~~~~~

The unit test of gv_rc (``make unit``) drives its ports and takes every
expected QP from the reference model through DPI-C, the same code that the
encoder model runs. Frame-level requests and updates run at random over 16
streams, with hand-worked bucket cases, clears and a reset in the middle of
an update. The macroblock law runs over whole frames of random
``mb_bits`` (skips, sizes around the share, overspending and underspending
frames) with N of 1, 2, 3, 35, 99, 396 and 8,160 macroblocks, the QP_MIN,
QP_MAX, 0 and 51 clamps, an IDR with I_QP_OFFSET, a retarget between
frames, a frame without its update, MB_RC without CBR and CBR without
MB_RC, and two and four slots whose reports interleave. Any two reports are
at least 53 cycles apart (32 on the 1080p frame), as from the one mode
decision pipeline, and the QP is checked in the cycle after each report and
again before the next one. A last case checks the same law against a model
in the testbench, written from the algorithms note and independent of the
reference model, over 30 frames of random size, QP range and spending in
all four slots at once.

``make model`` checks the law on its own at the step boundaries (32E equal
to kD on both sides), the clamps, the lag, the largest frame and target,
and every macroblock of encodes with DQP_MAX 1, 2 and 4 against the law
recomputed from the reported bits, a dropped frame, a retarget and frames of
one and two macroblocks. Four MB_RC streams (DQP_MAX 2 and 4, slices, noise
and a retarget) decode with ffmpeg equal to the model's reconstruction.

``make rate`` runs the three 60-frame tests and compares each frame's size
(bytes in the ring times 8) with its TARGET, leaving out the first 10
frames and the 10 frames after a retarget. Each run matched the model on
every frame, and ffmpeg decoded it equal to the reconstruction.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst frame deviation
     - Mean deviation
     - Result
   * - rate_180k (TARGET 6,000)
     - 13.6%
     - 1.4%
     - misses 10%
   * - rate_240k (TARGET 8,000)
     - 17.4%
     - 0.5%
     - misses 10%
   * - rate_retarget (6,000, then 8,000 from frame 30)
     - 12.8%
     - 1.5%
     - misses 10%

These figures are from the design with three inter candidates and four
Intra 4x4 modes in the shortlists. With two and three the same runs gave
10.7%, 12.0% and 17.4% at the worst frame.

``make rate-model`` gives the same figures from the model alone in under a
minute. We tried bucket sizes of 4 to 80 targets, DQP_MAX 2, 4 and 7,
initial QPs of 24 to 36 and targets of 5,000 to 20,000 bits on the model.
The best worst-frame figure was 10.5%, so the runs above keep a bucket of
ten targets, half full, at QP 30.

A second frame law was built and measured in the RTL and the model, and
is not kept. After a DONE frame under MB_RC it restarted the base QP from
the frame's AVG_QP (less I_QP_OFFSET for an I frame) plus the bucket step.
The RTL matched the model on every frame, but the worst frames came out
21.1%, 25.6% and 18.4% off, with means of 7.5%, 10.0% and 10.3%. On
testsrc2 most of a P frame's bits fall in its second half, so the
macroblock law lowers the QP early and AVG_QP ends below the QP the frame
needed, and the restart carries that offset into the next frame. The
first law is the better of the two and is the one in the design.

Pruning
~~~~~~~

``make pruning`` encodes testsrc2, smptebars and mandelbrot at 176x144,
352x288 (three frames), 640x360 and 1280x720 (two frames), and panning
noise at 176x144 and 352x288, at QP 22, 28 and 34, once with the pruned
decisions and once in the model's exhaustive mode. The exhaustive mode
codes both inter shortlists in full (all four partition shapes), every
sub-macroblock type of each 8x8 (within the vector limit of level_idc 31
and up, each partition refined as FME refines it), every Intra 16x16,
Intra 4x4 and chroma mode, and every chroma mode with every intra luma
candidate. With the shortlists of three inter candidates and four Intra
4x4 modes every one of the 42 pairs stays within 3% (worst +2.40%, testsrc2 at 352x288 and QP 34).
With two inter candidates and three Intra 4x4 modes smptebars at 352x288
and QP 22 took 6.05% more bits (7,576 against 7,144 over three frames).
Either longer shortlist alone left a pair over 3% (testsrc2 at 352x288,
+3.65% at QP 34 with four Intra 4x4 modes, +3.03% at QP 28 with three
inter candidates). e2e_prune_clips (``make top``) and
prune_rotation1 and prune_rotation2 (``make pruning``) show that the RTL's
streams equal the model's pruned streams on testsrc2, smptebars, mandelbrot
and noise at QCIF, each at QP 22, 28 and 34, three frames each. The larger
sizes are compared on the model alone.

Formal proofs
-------------

``make formal`` runs SymbiYosys on harnesses in ``dv/formal``, two tasks at
a time. Its fifteen tasks took 720 s of processor time in all on the last
run, so about six minutes on two free cores, of which the narrowed commit
task takes 195 s. Every property is also a concurrent assertion of a bound checker, so
it runs in every simulation as well. A bounded task states its depth in
cycles from reset, and its reach task must fail, which shows one trace
within that depth where the listed events happen. An undecided or crashed
task fails the run.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness
     - Depth
     - Reach task shows
     - Checker assertion
   * - A dispatched job gets exactly the configuration committed as its
       generation
     - gv_ctrl_stream, one stream
     - 20 cycles
     - a job that applies the watched commit, then a second job of the
       same generation that does not (cycle 16)
     - a_commit_atomic
   * - A descriptor slot is written only while no frame holds it, and every
       token names a slot in use
     - gv_ctrl, two abstract stream contexts
     - 40 cycles
     - a slot used by a frame that completed DONE and then by a frame of
       the other stream, after an aborted frame completed (cycle 36)
     - a_desc_free, a_tok_slot
   * - No ring write reaches the host read pointer
     - gv_odma, one stream, 32-byte ring
     - 17 cycles
     - a frame written and reported DONE while the host moves its read
       pointer (cycle 15)
     - a_ring_room
   * - The same, with a prompt bus, 16-byte beats and no kills
     - gv_odma, one stream, 32-byte ring
     - 30 cycles
     - a DONE frame, then a frame that writes across the ring end and is
       dropped as OVERFLOW while the host moves its read pointer in two
       cycles running (cycle 27)
     - a_ring_room
   * - Every accepted job gets exactly one record, in push order
     - gv_ctrl_stream
     - unbounded
     - a CANCELLED pair, a CONFIG_ERROR with three records held, a
       completion
     - a_no_lost_or_extra, a_record_order
   * - A record follows within 16 live cycles under fair units
     - gv_ctrl, one stream
     - 40 cycles
     - a record of an accepted job (CONFIG_ERROR and CANCELLED records
       only, no dispatch happens within the depth)
     - a_record_progress (as a bound on waiting)
   * - A dispatched frame completes within 36 cycles under fair units, with
       an abort allowed in any cycle
     - gv_ctrl, two abstract stream contexts
     - 60 cycles
     - a frame in flight for 35 cycles (cycle 50), so the bound is exact
     - a_flight_progress (as a bound)

The harnesses leave out the following, and their assumptions are written in
their files:

* The two gv_ctrl harnesses marked abstract replace gv_ctrl_stream by a
  model with free eligibility, descriptors and register responses. It keeps
  what the engine relies on: one frame in flight per stream, from its
  dispatch to its completion, and a stop that an abort raises in any cycle
  (or a BUS_ERROR completion) and that holds until nothing is in flight.
  Frames have one or two macroblocks, in rows of one or two. The real
  context is covered by the gv_ctrl_stream proofs.
* Units report a frame once, and only after its last token was taken. In
  the progress task every unit answers within two cycles of owing a
  report, the rate control and the token consumer within two cycles, and a
  killed slot drops busy within two cycles. The bound holds only under
  these rates.
* The ring harness has one stream, a ring at one fixed base near the top
  of the address space, and a host that moves its read pointer only
  forward and never past RING_WR_PTR, in any cycle. The ring is 32 bytes,
  half the smallest legal size, so that a wrap fits in the depth. The DMA's
  logic does not depend on the size being a multiple of 64. The general
  task stops at 17 cycles, which holds one frame and no wrap, because each
  further cycle added half or more to its run time. The 30-cycle task narrows the bus and
  the beats so that the wrap and the overflow are reached.
* Bounded tasks cover only what happens within their depth from reset, so
  the progress bound covers frames dispatched up to 36 cycles before the
  end of the depth.
* The bound checkers run in every simulation with the limits of the real
  design (``FLIGHT_LIMIT`` and ``PROGRESS_LIMIT`` of 120,000,000 cycles),
  not the formal bounds.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 44 deliberate test bugs, one-line faults
drawn with shuf, 23 in control logic and 21 in the data path. The first 30
were drawn from the units whose own tests passed when the table was made.
Mode decision was being rewritten then, and its four rows were drawn once
its rewrite passed its tests. Ten rows (M35 to M44) were drawn later from
the new code:

* rate control (gv_rc and gv_rc_mb), two control and two data rows,
* the mode decision sequencer, two control rows, and the QP bound, one
  data row,
* the writer's NAL stage, one data row,
* the control unit's configuration and register files (gv_ctrl_cfg and
  gv_ctrl_regs), two control rows.

``make mutants`` applies each to a copy of the RTL and runs its unit test.
On the last full run 29 of the first 34 were killed by their tests, 3 were
proved equivalent by eqy (M16, M20 and M21, extra loop passes that only
write outside their vector), and 2 are waived with their reasons in the
table (M04 and M19). After the new draws the rows of the control unit, rate
control, mode decision and the writer (M01 to M07, M15 and M29 to M44)
were run again. All were killed but M04 (waived) and M41 (proved
equivalent), and the other units' rows were not run again. Of the new rows:

* M35, M36, M39, M40, M42 and M43 were killed by the existing unit tests.
* M37 and M38, in the macroblock QP engine, survived the rate control unit
  test as it stood when they were drawn, which checked only that the QP
  holds at the frame QP. Each of its two macroblock law cases (see Rate
  control above) now kills both on its own.
* M44 lets a QP above 51 through the commit check when QP_MIN is legal.
  The control unit test now commits QP fields that fail the check (QP 52 or
  63 alone, QP_MAX 52 or 63 alone, QP_MIN and QP_MAX 52, QP_MIN above
  QP_MAX) and expects RESULT 3 with GEN_REJECTED, then a legal commit whose QP lies outside
  QP_MIN..QP_MAX. It kills M44.
* M41 changes the lower clip of the QP bound from ``<`` to ``<=``, which
  changes the result only when QP_pred is above 51 + DQP_MAX. QP_pred is
  never above 51, because the commit check rejects a QP, QP_MIN or QP_MAX
  above 51 and every later QP_pred is a bounded QP. ``eqy/M41.eqy``
  compares both sides with QP_pred mapped onto 0..51 and proves them equal.
  That QP_pred stays in range is argued from the RTL and not proved.
  gv_md_seq_chk asserts it in every simulation of mode decision.

Synthesis and layout
--------------------

``make synth`` synthesizes the default build at the slow corner with the RAM
wrappers built as macro grids, under the default memory limit of the
synthesis tool. ``make synth_intra`` and ``make synth_single`` do the same
for the intra-only and single-stream builds. Each build has its own folder
under ``build/synth``, and the synthesis records a checksum of every RTL
file of the build beside its netlist.

``make gls_reset`` runs the synthesized netlist of the default build in the
simulator with the kit's cell models, without their timing, and simulation
models of the memory macros (``dv/gls``). ``make gls_reset_intra`` and
``make gls_reset_single`` run the netlists of the reduced builds. Each
resets the netlist from unknown values with every input idle, requires every
valid, ready and interrupt output to be known and idle for 2,000 cycles
after reset, and then reads the ID register and the CAPS register, whose
stream count and inter bit must match the build (``tb_gls_reset``). A
netlist whose recorded RTL checksums no longer match the RTL is refused, and
the build must be synthesized again.

``make gls`` then runs the top-level tests of ``GLS_TESTS`` on the netlist
of ``GLS_BUILD`` (the default build unless named), each with the testbench,
stream check and header check of the RTL runs. The list holds reg_basic,
e2e_qp0, e2e_narrow, e2e_bus_error, e2e_badcfg, e2e_resize and e2e_cbr, the
last with CBR rate control and the comparison with the reference model. The
netlist starts from unknown values, or, with ``GLS_START=random``, with every
flop of the cell models drawn from the seed (the macro models still start
unknown). The same test then runs on the RTL, and the netlist must have
written the same streams, reconstruction and frame records. Each test runs
in its own folder, so ``make -j2 gls`` runs two at a time, and the target
ends with the count of tests passed and failed. For a netlist the testbench
is built with ``GV_NETLIST``, which drops the parameter override, and
e2e_mbrc stops with an error there because it watches the mode decision unit
from inside.

.. list-table:: Synthesis at the slow corner, slack by the synthesis estimate
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Slack (ps)
     - Make target
   * - Default
     - 1,176,240
     - 236,968
     - 143
     - 205,520
     - 216
     - ``make synth``
   * - Intra-only
     - 525,606
     - 115,359
     - 39
     - 87,685
     - 214
     - ``make synth_intra``
   * - Single-stream
     - not run
     -
     -
     -
     -
     - ``make synth_single``

The intra-only synthesis took 5 minutes with ``JOBS=4`` and 2.0 GB of
memory. Its latest path runs inside the macroblock law of rate control.
Its netlist passes ``make gls_reset_intra`` (30 s, 1.3 GB), and
e2e_intra_status, the intra-only build's status test with the comparison
with the reference model, passes on it from unknown values with the same
output as the RTL (27,171 cycles in 176 s of simulation, ``make gls
GLS_BUILD=intra GLS_TESTS=e2e_intra_status``). The same reset check fails
on that netlist when it is told to expect the default build, on the CAPS
register (``0x04040010``, no inter path). The single-stream build has not
been synthesized, so ``make gls_reset_single`` has not run.

The netlist of the last ``make synth`` (1,176,240 cells) passed reg_basic
in 175 s and e2e_qp0 in 138 s of simulation, both from unknown values. The
other rows of the table below ran on the netlist of the synthesis before
it (1,170,369 cells), made before the array reads were bounded, the FME
steps and the control slot table were split out, the writer's tables were
split by user and the write arbiter's BREADY was held high without BVALID.
They have not been run on the last netlist.

.. list-table:: Top-level tests on the synthesized default build (``make gls``)
   :header-rows: 1

   * - Test
     - Start
     - Cycles
     - Simulation
     - Result
   * - reg_basic
     - unknown
     - 22,311
     - 240 s and 264 s
     - pass, output equal to the RTL's
   * - reg_basic
     - random (``GLS_START=random``)
     - 22,311
     - 172 s
     - pass, output equal to the RTL's
   * - e2e_qp0
     - unknown
     - 15,484
     - 205 s
     - pass, output equal to the RTL's
   * - e2e_narrow (three streams)
     - unknown
     - 39,641
     - 569 s
     - pass, output equal to the RTL's
   * - e2e_bus_error
     - unknown
     - 47,401
     - 704 s
     - pass, output equal to the RTL's
   * - e2e_badcfg
     - unknown
     - 19,134
     - 238 s
     - pass, output equal to the RTL's
   * - e2e_resize
     - unknown
     - 58,020
     - 647 s
     - pass, output equal to the RTL's

Compiling the netlist takes about 20 s. The netlist then runs at 70
to 100 cycles a second from unknown values (about 150 for reg_basic from a
random start) on one core with 2.4 GB of memory, on a machine shared with
other jobs. ``make gls`` with reg_basic took 5 to 6 minutes, the reset check
and the RTL run included. The netlist is not rebuilt when the RTL changes,
so ``make synth`` must be run again before ``make gls`` after a change to
the RTL.

``make pnr`` lays out one unit at a time from the same configuration and
constraints in ``syn/``: synthesis, placement, clock tree, routing and the
final report at the slow (WC) and fast (BC) corners, then an equivalence
check of the routed netlist against the unit's RTL, with the macros
compared at their pins. Before the equivalence check the final database
is checked again, apart from the router's own count: its routing
obstructions are deleted, since the GDS does not hold them, and the design
rules (fixed shapes included), opens by metal and antenna rules are checked
on the whole layout. ``syn/check_pnr.py`` then fails the unit on any
unrouted net, any violation left by the router, any violation, open or
antenna fault of the final check, negative worst or total slack, setup or
hold, at either corner, negative slack on a path from ``rst_n``, an
equivalence result other than a pass, or a report that is missing or holds
a line it cannot parse. The clock is 2,604 ps.

Every unit is synthesized with the aim of ``make synth`` and laid out from
the one configuration (``syn/config.mk``) and constraints
(``syn/constraints.sdc``). The unit settings in the Makefile are the core
utilization, a floorplan setting, and the size parameters of the control
unit at four streams and of the ram unit. Each unit records its aim,
parameters, utilization and checksums of the constraints, configuration
and its own RTL files (its top module, every module it names, and the
include files), and a repeated run reuses a netlist or layout only while
these are unchanged. ``make pnr`` ends with ``make pnr_table``, which writes
the table below from the units' reports (``build/pnr/table.rst``, and
``build/pnr/table.md`` for the README). It fails unless every unit passed
its report check with the same aim, constraints and configuration, and from
its RTL as it now stands. Ports are timed with a fifth of the cycle at most and
10 ps at least outside the unit, and inputs are launched from a virtual clock
with 300 ps of source latency, which stands for the clock tree of the
launching register.

Cells are the standard cells of the routed layout without fillers, and the
area is that of the cells and macros. Each unit is laid out alone, so the
writer and the output DMA, and the control unit and rate control, are
separate layouts. The control unit is laid out at the default 16 streams
and also at four streams (``NUM_STREAMS=4``). The utilization is 40% of the
core, and less for units whose ports need a longer die edge (15% for the
output DMA and the write arbiter, 20% for the writer and the control unit,
30% for deblocking).
Fetch is laid out at 30%, chosen to leave room for the halos of its 76
register-file macros, and 40% was not tried. IME and FME are laid out at
full size, since neither has a parameter that shrinks it. FME is placed at
35% to leave the router room around its 30 macros. That figure was set
before its only run, and 40% was not tried. Mode decision is laid out
whole in the default build, with its transform, rate estimator, intra
search and 17 register-file macros.

Each register-file macro has its signal pins on M4 at one edge, 0.024 um
square, and its own M4 power stripes start 0.024 um (128x64) or 0.072 um
(64x64 and 32x46) beyond that edge. The stripes are 0.096 um wide, so the
wide-metal spacing of 0.072 um applies to them. Left to itself, the router
drops a via onto such a pin and adds an M4 patch for the minimum area, and
both come too close to the stripe or to the macro's M4 obstruction. To avoid
this, ``syn/macro_pins.tcl`` runs before global routing and places an M5
routing obstruction over the pin edge of every macro, 0.024 um wider than
the pins on each side, so that each pin is reached by an M4 wire from
outside the macro. The flow's final report deletes routing obstructions, so
they are not part of the finished layout. The macros' power pins are joined
by the platform's default power grid, which places its macro grid (M4 to
M5) on every macro. The unit ``ram`` (one gv_ram_1r1w of 128 bits by 256
words, four fakeregfile_128x64 macros) is kept for trying such settings in a
few minutes. Without the obstruction it left 530 violations at the macro
pins, and with it none (``make build/pnr/ram.ok`` before and after the hook).

.. list-table::
   :header-rows: 1

   * - Unit (top)
     - Cells, macros
     - Area (um2)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Router violations
     - Equivalence
     - Make target
   * - Deblocking (gv_dbf)
     - 69,259, 18
     - 13,511
     - 452.5 / 1,074.8
     - 66.3 / 14.8
     - 0
     - pass
     - ``make build/pnr/dbf.ok``
   * - Fetch (gv_fetch)
     - 89,192, 76
     - 28,285
     - 236.7 / 753.8
     - 63.4 / 15.7
     - 0
     - pass
     - ``make build/pnr/fetch.ok``
   * - Rate control (gv_rc)
     - 9,202, none
     - 1,210
     - 351.5 / 1,275.5
     - 36.6 / 20.0
     - 0
     - pass
     - ``make build/pnr/rc.ok``
   * - Output DMA (gv_odma)
     - 18,908, none
     - 2,331
     - 543.1 / 1,015.4
     - 53.6 / 20.1
     - 0
     - pass
     - ``make build/pnr/odma.ok``
   * - Writer (gv_bsw)
     - 15,140, none
     - 1,765
     - 560.4 / 977.6
     - 45.5 / 19.9
     - 0
     - pass
     - ``make build/pnr/bsw.ok``
   * - Control (gv_ctrl, 4 streams)
     - 62,882, none
     - 8,243
     - 569.7 / 1,314.2
     - 56.8 / 19.6
     - 0
     - pass
     - ``make build/pnr/ctrl.ok``
   * - Control (gv_ctrl, 16 streams)
     - 215,199, none
     - 28,002
     - 518.3 / 1,327.5
     - 60.5 / 18.5
     - 0
     - pass
     - ``make build/pnr/ctrl16.ok``
   * - IME (gv_ime)
     - 251,312, 2
     - 34,015
     - 426.9 / 1,072.4
     - 53.0 / 19.2
     - 0
     - pass
     - ``make build/pnr/ime.ok``
   * - FME (gv_fme)
     - 407,360, 30
     - 59,754
     - 191.0 / 1,045.4
     - 36.1 / 11.7
     - 0
     - pass
     - ``make build/pnr/fme.ok``
   * - One RAM wrapper (gv_ram_1r1w, 128 bits by 256 words)
     - 1,328, 4
     - 1,195
     - 1,433.3 / 1,674.2
     - 123.4 / 119.6
     - 0
     - pass
     - ``make build/pnr/ram.ok``
   * - Mode decision (gv_md)
     - 388,859, 17
     - 56,602
     - 293.4 / 836.4
     - 44.0 / 13.4
     - 0
     - pass
     - ``make build/pnr/md.ok``
   * - Write arbiter (gv_axi_wr_arb)
     - 959, none
     - 75
     - 984.1 / 1,102.2
     - 87.8 / 29.0
     - 0
     - pass
     - ``make build/pnr/wrarb.ok``

Rate control, the output DMA and the write arbiter have been laid out with
the check of the final database, which found no violation, open or
antenna fault in any of them. Rate control and the output DMA gave the same
figures as before, from the same RTL. The write arbiter is set to 15% of the
core, since its 600 port bits need die edge, and the buffers that layout
puts on its ports bring it to 42.3%. The other rows were laid out before the
final check was part of ``make pnr``.

Known issues
------------

No top-level test is in the known-issues suite.

The items below are targets not yet measured or not met, features not
built, and weaknesses found by probes, reviews or reasoning.

* The 60-frame rate target is missed (``make rate``): the worst frame is
  13.6% off its target at 180 kbit/s, 17.4% at 240 kbit/s and 12.8% after a
  retarget, while the mean stays within 1.5%. The frame QP swings with the
  bucket zones, and the macroblock law moves the QP by one step per 1/32 of
  the target only, so a frame QP 5 steps off leaves the frame about 15%
  off. After the retarget the frame QP stays at 33 for 15 frames while the
  macroblocks average 28. This is the better of two laws measured (see
  Rate control above), and the miss stands as the result of both attempts.
* The first decision of mode decision takes up to 610 cycles in the
  unit test against its budget of 640, with the FME window traffic of that
  testbench. Heavier window traffic than the test draws has not been tried.
* The exhaustive mode still decides each 8x8's sub-macroblock vectors by
  FME's refinement, and the Intra 4x4 blocks one by one, so it is not a
  search over every vector or every combination of 4x4 modes.
* The unit test of gv_rc checks the MB QP only in the cycle after a report
  and before the next one, not in every cycle between.
* The rate runs and e2e_mbrc_slices use one clip (testsrc2). The rate
  target is measured on that clip alone.
* The writer's CAVLC worst cases are the best the unit model finds, not a
  proven maximum. A macroblock that mixes coefficient-bound blocks with
  byte-bound ones is not built as a test. By reasoning it costs no more per
  bit than the worse of the two, about 0.19 cycles per bit or 610 cycles at
  3,200 bits.
* The host's ring drain checks the reset count before it takes a ring
  offset, not after its register write waits for the bus. A drain that
  takes an offset just before a block reset writes RING_RD_PTR after it,
  which answers SLVERR (ring size 0) and fails the test as a host fault.
  e2e_reset leaves that window open for a few cycles. e2e_reset_busy holds
  the bus for up to thousands of cycles before its reset, so its streams
  are never drained.
* A push behind a frame that a bus error will stop can meet the stop and
  answer SLVERR, which the host takes as a fault. e2e_bus_error pushes its
  CANCELLED job that way and passes on its timing. e2e_status16 and
  e2e_intra_status take their CANCELLED records from the abort, where the
  jobs are pushed before the abort write.
* e2e_ring_end looks for a run of frames whose bytes sum to a multiple of
  64 in its first pass, and fails if it finds none. A change in the coded
  sizes can therefore fail it without a fault in the design.
* ``cg_access`` crosses the direction with the response only, so SLVERR
  is not counted per register page.
* tp_1080p measures one clip at one QP with early skip off, and times each
  frame from its first source read to the host's pop, so the figure is per
  frame, not steady state.
* Synthesis of the default build at the slow corner (``make synth``) gives
  1,176,240 cells, 236,968 of them registers, and an area of 205,520 um2,
  and meets the 2.604 ns clock with 216 ps to spare by the synthesis
  estimate, 44 ps short of the 260 ps (a tenth of the period) we aim at for
  layout. Synthesis aims at 0.9 of the period, because without an aim it
  spends any time a path has to spare on area and left 48 ps at best. The
  latest path runs from the completion's byte count in the control unit
  into a stream's byte counter. The figures move by some 50 ps from one
  synthesis to the next when unrelated text changes. Timed without the
  buffers that layout adds to nets of high fan-out, the fetch unit's
  reader-pointer search (from ``ptr_reg`` to the window fill start in
  ``u_rd``) is the worst path of the design. In the routed fetch layout
  (``make build/pnr/fetch.ok``) it is not: its worst path, from
  ``ptr_reg`` to ``u_rd.win_go_reg`` through 39 cells, has 632 ps of slack
  at the slow corner with the extracted wires, read by a timing query on
  the final layout. The worst path of that unit runs from the port
  ``tok_data`` to the port ``tok_ready``, with 237 ps. Every unit layout in
  the table above is synthesized with the same aim, except FME and the
  control unit at 16 streams, which were laid out before the aim was set
  and not again. Every unit layout but deblocking and mode decision was
  synthesized from the RTL before the array reads were bounded and before
  the writer's tables, the FME steps and the control slot table were split
  out, and has not been redone since.
* The list of ``make gls`` has not run as a whole on any netlist of the
  default build. Only the tests in the table above have run on a
  synthesized netlist of it, each with seed 1, and e2e_cbr, the list's CBR
  test, has not run on a netlist at all. Of the reduced builds only the
  intra-only netlist has been simulated (the reset check and
  e2e_intra_status). The single-stream build has not been synthesized.
  e2e_cbr takes 371,367 cycles on the RTL, so at the rate measured on the
  netlists it will take an hour or more there.
* A unit's RTL checksum follows the module names written in its files. A
  module reached only through a name built by a macro would be left out, so
  a change to it would not start the unit afresh. No module of the design
  is instantiated that way today.
* The netlist runs do not use the simulator's checked two-state random
  start of the RTL tests, which had not started the testbench after 8
  minutes on the netlist. The random start of ``GLS_START=random`` sets the
  flops alone and leaves the memory macro models unknown.
* The control unit's context table (39,168 flops by reading) is in flops,
  against the rule that arrays over 4,096 bits are macros. The
  architecture note gives the reasons and the cost.
* The deblocking layout passes on its fourth run (``make
  build/pnr/dbf.ok``), made from the RTL with the array reads bounded. The run before it, from the earlier RTL, routed
  clean and met timing, but its equivalence check ended without an answer
  after 40 minutes, with 328 registers of the RTL left without a partner.
  The read of a RAM wrapper's macro grid past its last row, arbitrary in
  the netlist and zero in the RTL, is the likely cause, but that was not
  shown. The two runs before the pin obstruction left 2,993 and 2,173
  router violations at the macro pins.
* The macro pin fault is avoided by keeping M5 off the pin edges, not by
  changing the macros' abstracts, which stay as the platform gives them. On
  fakeregfile_128x64 the 0.096 um power stripes start 0.024 um beyond the
  pin edge, and 131 of the pins lie level with a stripe or within 0.072 um
  of one, closer than the wide-metal spacing. The router's check does not
  count that against the pin, nor against a wire that ends on the pin's
  edge. The check of the final database in ``make pnr`` uses the same rule
  engine, so it would miss such a fault too. No independent deck has
  checked the merged GDS: the platform's KLayout deck had not finished rate
  control, the smallest unit, after 11 minutes, and the memory macros have
  no GDS for it to check. The hook takes one strip per macro over the
  span of its signal pins, which suits macros with pins on one edge, as
  every macro of the design has. A macro with pins on two opposite edges
  would lose M5 over its whole width.
* Mode decision passes on its second layout (``make build/pnr/md.ok``),
  made from the RTL with the array reads bounded, and its equivalence
  check closed in a few minutes. The first layout, from the earlier RTL,
  routed clean and met timing, but its equivalence check ended without an
  answer when its one-hour budget ran out, and a second check by hand
  with two threads and 30 minutes did too.
* The M5 keep-outs that the layout places over the macro pin edges stay in
  the final database, though not in the DEF that the GDS is made from. In
  the first mode decision layout a VDD stripe of one macro's power grid
  runs 16 nm into one of them, which the router reports as a short among fixed shapes and
  leaves out of its count (``make build/pnr/md.ok``). The router's DRC
  check of the final database with the keep-outs deleted and fixed shapes
  included found no violation there, by hand. ``make pnr`` now runs that
  check on every unit, but the mode decision layout has not been made again
  since.
* Hold repair inserts many buffers: 9,005 in the IME layout and 17,267 in
  the FME layout, about 4% of their cells. In FME the worst setup path at
  the slow corner starts at an input (``in_res``) and passes a chain of
  them before reaching ``job_part_reg``. It still meets with 191 ps to
  spare, but it was 3.9 ps after clock tree synthesis, before the repair
  after global routing (``make build/pnr/fme.ok``).
* The memory macros of the platform carry timing only. Their simulation
  models in ``dv/gls`` follow the wrapper's rules (old data on a read of
  the word being written, output held between reads), which is an
  assumption about the macros, not a fact taken from them.
* No layout times the paths from ``rst_n``, because the constraints set
  them false. The report check lists each unit's reset paths as timed,
  untimed or without a reset, and the results table shows it, but it fails
  a unit only on negative slack from ``rst_n``, not on untimed paths. With
  that false path taken out of a copy of the constraints, rate control met
  setup and hold from ``rst_n`` at both corners (1,342.5 ps setup and
  69.4 ps hold at WC), but no other unit has been tried so.
* The port constraints assume that every input is launched by a register
  whose clock arrives 300 ps late at the slow corner, as a tree like the
  unit's own would give. A neighbour with a shorter tree would see less
  hold margin than the layout reports.
* gv_ram_1p has no instance in the design. Its macro grid is exercised only
  by the ram unit test.
* The formal proofs of descriptor slots, ring room and frame progress are
  bounded (40, 17 or 30, and 60 cycles) and run on abstractions, which Formal
  proofs lists. No unbounded proof closed on them: abc pdr ran for two to
  five minutes on each of the three without converging, and no
  strengthening invariants were written.
* In the control unit's testbench, ``frame_busy`` is set and cleared by
  blocking writes at the clock edge, and ``slot_busy`` follows it
  combinationally. Whether the control unit samples a slot as busy in the
  dispatch cycle or one cycle later therefore depends on the order in which
  the simulator runs the processes, and the two simulators can exercise
  different timings. The test passes in both.
* e2e_reset once differed from the model in Verilator in byte 29 of the
  IDR after the block reset, which lies in the slice header. With the
  current sources it matches the model in Verilator at seeds 1 to 3 and in
  the simulator at seed 1, with the same bytes in both, so the test now asks
  for the comparison. The change that removed the difference was not
  identified.
* The MD unit test checks every record and reconstruction, P_Skip and
  I_PCM against the chosen candidate, but not the whole shortlist. The
  top-level comparison with the model covers the decisions of the tests
  that use it.
* The MD unit test kills a macroblock with blocks in the transform, rate
  and intra units while another slot's macroblock waits, and checks that
  slot's frame against the model. That comparison alone would not catch a
  missing drain, because late results of the abandoned macroblock land
  before the next one first reads those registers. The drop assertions of
  MD's bound checkers catch it.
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
  DC path.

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
* The schedule's FORCE_IDR check accepts an IDR in either of the first
  two frames that start after the write, because the ports do not show
  whether the frame whose first read follows the write was dispatched
  before it. The same holds for the first job pushed after a resize only
  through the scoreboard's expected type.
* The reconstruction write check bounds each row by the stride, not by
  16 * WMB, because the writeback writes whole 64-byte blocks. A write
  into the stride padding is not reported.
* The drain of an abort or reset is measured up to the host's pop of the
  last record, so it includes the interrupt service (about 50 cycles a
  record).
* A kill of a frame that waits behind another frame in the token
  sequencer's dispatch order is reached only when the random schedule
  happens to stop such a stream. In the runs of reconf_random_1,
  reconf_random_3, reconf_intra and reconf_intra_2 it was reached 3, 2, 4
  and 1 times. No directed test aims at it. With the former dispatch queue put back in a
  copy, the sequencer's bound checker failed in reconf_random_3.
* The sequencer's checker bounds the kill itself by 4,000 cycles. The
  completion records that follow are bounded only by the testbench's
  measurement of each drain.
* The schedule sees CBR rate control only through the model comparison
  and the QP range in the headers. The bucket is not read back.
* idr_pic_id is compared with the model only. The header check requires
  it to be the same in every slice of a frame, not its value.
* Covergroup results have not been collected.
