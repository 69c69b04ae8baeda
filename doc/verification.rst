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
* A DONE frame's whole MB-aligned reconstruction was written, and its source
  planes were read at least once in full.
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

The covergroups are sampled in the classes named below. Their results are
read from the coverage database of the Verilator build, which has not been
collected yet.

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
       up to 64, wider and cropped, crossed with type; stream 0 and others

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

Synthesis and layout
--------------------

``make synth`` synthesizes the default build at the slow corner with the RAM
wrappers built as macro grids, under the default memory limit of the
synthesis tool. ``make gls_reset`` runs the synthesized netlist in the
simulator with the kit's cell models, without their timing, and simulation
models of the memory macros (``dv/gls``). It resets the netlist from unknown
values with every input idle, requires every valid, ready and interrupt
output to be known and idle for 2,000 cycles after reset, and then reads the
ID and CAPS registers back (``tb_gls_reset``). ``make gls`` adds one
top-level test on the netlist from a random initial state, reg_basic unless
``GLS_TEST`` names another.

``make pnr`` lays out one unit at a time from the same configuration and
constraints in ``syn/``: synthesis, placement, clock tree, routing and the
final report at the slow (WC) and fast (BC) corners, then an equivalence
check of the routed netlist against the unit's RTL, with the macros
compared at their pins. ``syn/check_pnr.py`` then fails the unit on any
unrouted net, any violation left by the router, negative worst or total
slack, setup or hold, at either corner, an equivalence result other than a
pass, or a report that is missing or holds a line it cannot parse. The
clock is 2,604 ps. Ports are timed with a fifth of the cycle at most and
10 ps at least outside the unit, and inputs are launched from a virtual clock
with 300 ps of source latency, which stands for the clock tree of the
launching register.

Cells are the standard cells of the routed layout without fillers, and the
area is that of the cells and macros. Each unit is laid out alone, so the
writer and the output DMA, and the control unit and rate control, are
separate layouts. The control unit is laid out at the default 16 streams
and also at four streams (``NUM_STREAMS=4``). The utilization is 40% of the
core, and less for units whose ports need a longer die edge (15% for the
output DMA, 20% for the writer and the control unit, 30% for deblocking).
Fetch, IME, FME and MD have not been laid out, see Known issues.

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
     - 57,148 by synthesis, 18
     - not reached
     - not reached
     - not reached
     - 2,993, with unrouted nets
     - not run
     - ``make build/pnr/dbf.ok``
   * - Rate control (gv_rc)
     - 9,439, none
     - 1,291
     - 301.7 / 1,459.6
     - 30.9 / 19.4
     - 0
     - pass
     - ``make build/pnr/rc.ok``
   * - Output DMA (gv_odma)
     - 19,090, none
     - 2,318
     - 511.5 / 1,042.8
     - 51.3 / 19.7
     - 0
     - pass
     - ``make build/pnr/odma.ok``
   * - Writer (gv_bsw)
     - 14,950, none
     - 1,747
     - 490.9 / 980.4
     - 50.6 / 18.5
     - 0
     - pass
     - ``make build/pnr/bsw.ok``
   * - Control (gv_ctrl, 4 streams)
     - 62,903, none
     - 8,235
     - 549.8 / 1,339.6
     - 64.3 / 18.6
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
* reg_basic on the synthesized netlist (``make gls``) did not finish. The
  run was stopped by hand after 52 minutes, 33 of them on the processor,
  at 10 GB of memory, on a machine shared with other jobs. A second run
  with the simulator's fast forms of the random start was stopped after
  45 minutes, also without a result. Only the reset check and the two
  register reads have passed on the netlist (``make gls_reset``).
* The control unit's context table is in flops, against the rule that
  arrays over 4,096 bits are macros.
* The deblocking unit does not close in layout (``make
  build/pnr/dbf.ok``). The router leaves violations at the pins of the
  register-file macros, nearly all spacing faults on M4 where a pin at the
  macro's left edge lies next to the end of one of its power stripes. At
  40% utilization and a 2 um macro halo, 2,993 violations and unrouted
  nets remained after six rounds. At 30% and a 10 um halo the count was
  2,173 after five rounds, when the run was stopped by hand. Both runs met
  setup and hold after global routing (worst 274 ps setup and 20 ps hold
  on the first). Timing after routing and equivalence were not reached.
* Fetch, IME, FME and MD have not been laid out, and no run was tried.
  Each holds register-file macros, which show the pin fault above, so the
  fault comes first.
* The memory macros of the platform carry timing only. Their simulation
  models in ``dv/gls`` follow the wrapper's rules (old data on a read of
  the word being written, output held between reads), which is an
  assumption about the macros, not a fact taken from them.
* The port constraints assume that every input is launched by a register
  whose clock arrives 300 ps late at the slow corner, as a tree like the
  unit's own would give. A neighbour with a shorter tree would see less
  hold margin than the layout reports.
* gv_ram_1p has no instance in the design. Its macro grid is exercised only
  by the ram unit test.
* Line and branch coverage has not been collected. The unit testbenches
  of fetch, deblocking, IME and the interpolators fail under Verilator,
  probably from sampling right after the clock edge.
* The formal slot task reaches no dispatch, the ring proof covers one
  short frame, and progress is proved only for records that need no
  frame.
* The single-stream and intra-only builds are linted, elaborated and unit
  tested, but have no top-level test.
* The MD unit test checks every record and reconstruction, P_Skip and
  I_PCM against the chosen candidate, but not the whole shortlist. The
  top-level comparison with the model covers the decisions of the tests
  that use it.
* A fault in the intra rounding offset at QP 18 to 23 was not caught by the
  transform unit's test: no reachable coefficient lands on that boundary.
* After an abort, up to about 30 cycles of MD blocks in flight land in
  candidate registers before the next macroblock clears them. No assertion
  covers it.
* The writer moves one byte a cycle. A 3,200-bit macroblock with the worst
  emulation prevention takes about 600 cycles by count, not by test.
* gv_md.v (1,361 lines), gv_ctrl_stream.v and gv_fme.v are over the
  600-line split guideline. Synthesis lint still warns of 16 reads that can
  pass the end of arrays whose size is not a power of two in IME and FME.

Gaps and weaknesses that no test reports as a failure:

* The source plane check of "read in full" compares the number of bytes
  read with the plane size. It does not prove that every byte was read.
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
* Covergroup results have not been collected.
