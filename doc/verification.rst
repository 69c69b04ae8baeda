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
* a source byte read at or right of WIDTH, or at or below HEIGHT (HEIGHT/2
  for chroma), checked byte by byte against the plane and its stride,
* a read of memory that was never written (a reference read of a buffer no
  frame wrote),
* a ring write into the bytes between the host read pointer and the end of
  the last frame the host has seen,
* a burst that is not INCR with AxSIZE 4, crosses a 4 KB boundary, or has a
  strobe below its start address, and a read that is not a 64-byte burst
  on a 64-byte address,
* more than 16 reads outstanding, WLAST on the wrong beat, or AR, AW or W
  changing while valid waits for ready,
* any AXI valid or ready of the encoder asserted during reset, from the
  second clock edge that samples reset low (at the first, the registers
  have not seen reset yet).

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
     - one stream at 176x144, an IDR and eight P frames of testsrc2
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
   * - e2e_slices
     - slice limits of 250 bytes on QCIF (slices end in mid-row and after
       skip runs) and 200 bytes on noise at QP 12. The stream check
       measures every slice NAL unit, header byte included, against the
       limit and requires the count over it to equal OVERSIZE in the record
   * - e2e_reconfig
     - commits of the early-skip threshold and the deblocking offsets at
       random between pushes of 64x48 frames, each frame compared with the
       reference model under the configuration of its own job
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
     - runs to completion without deadlock; fails on other faults
   * - DR-2
     - 1080p throughput run
     - not built in this testbench
   * - DR-3
     - e2e_abort
     - drain of 170 cycles measured, records as required; fails on other
       faults. The abort behind a small-slice stream and during reference
       writeback is not built
   * - DR-4
     - e2e_overflow (IDR part)
     - OVERFLOW, the repeated IDR and the decode hold; fails on the
       writer's checkers. Multi-slice P part not built
   * - DR-5
     - e2e_resize
     - bounds, generations and the decode hold; fails on other faults
   * - DR-6
     - e2e_slices
     - NAL sizes hold (4 to 20 slices a QCIF frame, none over 250 bytes).
       The per-MB bit invariant is checked by the writer's own checker
       only
   * - DR-7
     - e2e_slices
     - nine one-MB slices of 393 bytes over a 200-byte limit, all counted
       in OVERSIZE
   * - DR-8
     - e2e_reconfig
     - fails, the encoder and the model differ from the first frame on
   * - R2-1
     - e2e_badcfg
     - CONFIG_ERROR without memory access holds; fails on other faults
   * - R2-2
     - e2e_ringchange
     - refusal and zeroed pointers hold; fails on other faults
   * - R2-3
     - e2e_qp0
     - fails (all P_Skip at 7.8 dB); per-MB sizes only through the model
   * - R2-4
     - e2e_level31, vector count from the model
     - fails, the encoder and the model differ
   * - R2-5
     - e2e_crop, source plane check in every test
     - fails (column WIDTH read at 100x60)

Results
-------

All tests below were run in the simulator with seed 1, from random initial
state with assertions on (every bound checker in ``rtl/chk``), against the
RTL tree as it stood when this note was written, with a file list of every
unit. The self-test was also run in Verilator, and e2e_narrow with the RTL
as well. No top-level test passes yet, so all of them are in the
known-issues list and none is in the regression group of
``dv/tests/top_tests.json``. "Decodes" means that ffmpeg decoded every frame
without a message, equal to the reconstruction, as Constrained Baseline.

.. list-table::
   :header-rows: 1

   * - Test
     - Records
     - Cycles
     - Result
   * - self-test
     - 3 (fixture)
     - not counted
     - pass in both simulators
   * - reg_basic
     - 4
     - 21,884
     - fail
   * - e2e_qcif
     - 9
     - 593,729
     - fail, stream decodes
   * - e2e_crop
     - 6
     - 95,664
     - fail, streams decode
   * - e2e_narrow
     - 10
     - 38,954
     - fail, streams decode
   * - e2e_reset
     - 4
     - 245,153
     - fail, stream decodes
   * - e2e_axi_harsh
     - 3
     - 222,848
     - fail, stream decodes
   * - e2e_bus_error
     - 7
     - 46,626
     - fail, stream decodes
   * - e2e_resize
     - 5
     - 58,317
     - fail, stream decodes
   * - e2e_badcfg
     - 4
     - 19,112
     - fail, stream decodes
   * - e2e_overflow
     - 4
     - 43,548
     - fail, stream decodes
   * - e2e_ringchange
     - 5
     - 48,777
     - fail, stream decodes
   * - e2e_qp0
     - 2
     - 15,459
     - fail, P frame at 7.8 dB
   * - e2e_abort
     - 9
     - 362,281
     - fail, streams decode
   * - e2e_slices
     - 6
     - 276,648
     - fail, noise P frame at 7.8 dB
   * - e2e_reconfig (model)
     - 8
     - 71,135
     - fail, differs from the model
   * - e2e_force_idr
     - 4
     - 34,159
     - fail, stream decodes
   * - e2e_level31 (model)
     - 3
     - 186,526
     - fail, differs from the model

Known issues
------------

Each failing test is listed in ``dv/tests/top_tests.json`` with its
reason. The faults behind them:

* Every test: ``m_axi_bready`` and ``m_axi_rready`` are high during reset,
  where the interface note requires them low.
* Every test but reg_basic and e2e_narrow: the mode decision checker
  ``a_budget`` fires. e2e_overflow also fires the writer's checkers
  ``a_total_coeff`` and ``a_mb_bits``.
* Every test at a width that is not a multiple of 64: the fetch unit reads
  the right edge of a source row with a shorter burst (ARLEN 2 at 176
  pixels, 1 at 32, 0 at 16). The interface note requires source reads of
  ARLEN 3 on 64-byte addresses and also forbids reading a source byte at or
  right of WIDTH. Both cannot hold at such widths. The testbench checks
  both as written until the note settles which rule gives way.
* e2e_crop: at 100x60 the fetch unit reads the source byte at column 100
  (WIDTH), which R2-5 forbids.
* e2e_bus_error: the frame after a BUS_ERROR caused by a write error starts
  in the ring after the failed frame's bytes. The interface note keeps the
  write position at a BUS_ERROR.
* e2e_qp0 and e2e_slices: a P frame on new noise (QP 0 and QP 12) is coded
  all P_Skip, 11 bytes at 7.8 dB. Every coded candidate exceeds 3,200 bits,
  so P_Skip is the only valid one, and the algorithms note falls back to
  I_PCM only when every candidate is invalid. This follows the note as
  written, and the tests' PSNR floors fail on it. R2-3 needs that rule
  revisited for P frames.
* e2e_reconfig and e2e_level31 (with the model): the encoder and the
  reference model differ in bytes and reconstruction, so e2e_reconfig
  cannot yet show that a commit leaves frames in flight untouched (DR-8),
  and the model's vector count (at most 16 in two macroblocks at level 3.1)
  does not stand for the encoder (R2-4). An earlier run of e2e_narrow with
  the model matched on IDR frames and differed on every P frame.
* R2-3 needs the size of every macroblock in the stream. A CAVLC parser is
  not built. With ``--model`` the testbench reads each macroblock's size
  from the model, which stands for the encoder only where the frame's bytes
  match.
* The abort behind a small-slice stream and during reference writeback
  (DR-3), the overflow of a multi-slice P frame (DR-4) and the random
  schedules of reconfiguration, force-IDR, reset and abort are not built.
* The throughput, rate-control and pruning targets are not measured by
  this testbench.
* Covergroup results have not been collected, and line and branch coverage
  has not been run.
* The testbench instantiates the default build only. The single-stream and
  no-inter builds have no top-level test.
