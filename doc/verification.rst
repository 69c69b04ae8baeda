Verification
============

The top-level testbench drives gv_venc_top through its two bus ports and
checks everything it can see there: register responses, every AXI
transaction, the completion records, the bitstreams in the rings and the
reconstructions in memory. It is written in plain SystemVerilog classes with a
scoreboard and runs in both simulators. The tests and their expected values
come from the interface and algorithm notes, never from the RTL.

Testbench
---------

``dv/tb/tb_top.sv`` instantiates one build between two interfaces and runs
one named test, selected by ``+test=NAME``. A test runs on the default build
(16 streams, inter path on) unless ``dv/tests/top_tests.json`` names another:
``"build": "intra"`` compiles ``rtl/gv_venc_intra.f`` with ``GV_TB_INTRA``
and ``"build": "single"`` compiles ``rtl/gv_venc.f`` with ``GV_TB_SINGLE``.
Random choices come from two sources, both seeded by ``+seed=N``. Bus
latencies, backpressure, register bus skew and ring drain delays are drawn
cycle by cycle from one generator (``gv_rng.svh``). Stream configurations,
jobs and the actions of the random schedule are classes with rand fields and
constraint blocks, drawn with randomize(), and each object is seeded with
srandom() from that generator when it is made. A run therefore repeats
exactly in one simulator, but not across the two (see Known issues).

========================  ===================================  ==================================================
Component                 File                                 Role
========================  ===================================  ==================================================
Memory model              ``gv_axi_mem.svh``                   AXI slave on ``m_axi_*`` with a sparse byte
                                                               memory, random read and write latency, AR, AW and
                                                               W backpressure, read data of different IDs
                                                               interleaved beat by beat, write responses
                                                               reordered across IDs, and error or EXOKAY
                                                               responses planted on address ranges, for every
                                                               ID or one. At the first edge that samples
                                                               ``rst_n`` low it drops every outstanding read,
                                                               write and write response, so no R or B of an
                                                               earlier transaction follows a reset. A test can
                                                               hold ARREADY or AWREADY low, or WREADY once the
                                                               burst at the head has taken a given number of
                                                               beats. It can also hold back the error
                                                               responses of one stream's buffers, or all their
                                                               responses, and mark every write response of a
                                                               stream to wait until the test releases it. The
                                                               profile sets the order in which it takes a
                                                               write address and its data (see Memory
                                                               profiles)
Register master           ``gv_axil_master.svh``               AXI4-Lite master on ``s_axil_*`` with random
                                                               address skew and random response-ready delays, and
                                                               a monitor of the response channels. An access
                                                               still open at an edge that samples ``rst_n`` low
                                                               is abandoned there, and its caller is told so
Port rules                ``gv_axi_if.sv``, ``gv_axil_if.sv``  concurrent assertions on both ports (see Port
                                                               rules below)
Host agent                ``gv_venc_env.svh``                  configuration, commit, job push with fresh
                                                               buffers, interrupt service, completion pop and
                                                               ring draining at a random rate
Register access           ``gv_regs_dpi.c``                    every offset, field and code taken from the
                                                               software register header through DPI-C, so the
                                                               testbench and the header cannot disagree
Scoreboard                ``gv_venc_env.svh``                  records against pushed jobs, buffer release, ring
                                                               extraction and reconstruction dumps
Model comparison          ``gv_model_check.svh``               each DONE frame against the reference model, for
                                                               tests that ask for it and with ``--model``
Watchdog                  ``tb_top.sv``                        ``$fatal`` when no record arrives for
                                                               ``+stall_cycles`` (1,500,000) or the run passes
                                                               ``+max_cycles``
Stream check              ``dv/scripts/check_streams.py``      ffmpeg decode compared frame by frame with the
                                                               dumped reconstruction, profile from ffprobe, PSNR
                                                               with NumPy
Header check              ``dv/scripts/check_headers.py``      SPS, PPS and every slice header of each DONE frame
                                                               against the configuration of its own job
Reconfiguration schedule  ``gv_reconf_sched.svh``              random streams, jobs and reconfiguration requests,
                                                               with port checks that tie each access to its job
Error bound               ``gv_error_bound.svh``               every error response the encoder takes, and a
                                                               fault for each new read or write address of the
                                                               same frame more than 8 cycles after it, in every
                                                               run (see Bus errors against stops)
========================  ===================================  ==================================================

Memory checks
~~~~~~~~~~~~~

The host agent allocates fresh buffers for every job, each followed by an
unmapped guard of 4 KB, and registers them with the memory model as
regions. A test can instead place the buffers of its next push by hand,
with no guard, and give a source stride above the smallest. The model
raises an error on any of these:

* an access outside every region, or into a region already released by a
  completion record,
* a write into a source plane, or a read of a ring,
* a source byte read at or right of WIDTH rounded up to a multiple of 16,
  or a row at or below HEIGHT (HEIGHT/2 for chroma),
* a read of memory that was never written,
* a ring write into the bytes between the host read pointer and the end of
  the last frame the host has seen,
* a burst that is not INCR with AxSIZE 4, crosses a 4 KB boundary, or has a
  strobe below its start address,
* a read that does not start on a 64-byte boundary or is not four beats
  long, except at a row end, where its length must be exactly
  ``min(4, ceil((width - column) / 16))`` beats (WIDTH for a source plane,
  16 * WMB for a reference plane),
* more than 16 reads outstanding, WLAST on the wrong beat, or AR, AW or W
  changing while valid waits for ready,
* an ID that reaches a buffer of another kind (ARID 0 only source planes,
  ARID 1 and AWID 2 only reconstructions, AWID 3 only the ring),
* a write burst whose addresses do not all lie inside one buffer, even where
  its strobes are clear,
* a reconstruction beat with some strobes clear and some set (a beat with
  none set passes, see Known issues),
* write beats left at the end of a run with no burst to take them,
* any valid or ready of the encoder asserted during reset, from the second
  clock edge that samples reset low.

The self-test plants a violation of each of the last four checks, and of
the burst type and the strobe below the start address, through the burst
master, and requires that check alone to fire. It also shows that a legal
reconstruction and ring write raise nothing.

The host fills each source row from WIDTH to the stride with a pattern
unlike the picture. A sample taken from there instead of the repeated last
column then shows in the comparison with the model.

Memory profiles
~~~~~~~~~~~~~~~

=======================================  ============  ==============  ===========  ==========
Profile                                  Read latency  Write response  AR, AW, W    R and B
                                         (cycles)      latency         not ready    gaps
=======================================  ============  ==============  ===========  ==========
throughput (default, and the self-test)  20 to 120     5 to 60         10%          none
harsh                                    60 to 400     10 to 200       40%          30%
aw_with_w                                20 to 120     5 to 60         10%          none
w_before_aw                              20 to 120     5 to 60         10%          none
write_order_mix                          20 to 120     5 to 60         10%          none
=======================================  ============  ==============  ===========  ==========

The throughput and harsh profiles draw AWREADY and WREADY apart from each
other, so a beat can be taken before its address whenever WREADY is drawn
high. The last three profiles fix the order in which the memory takes a
write address and its data:

* aw_with_w takes an address only together with the first beat of its
  burst. Both readies rise in the cycle after an edge at which AWVALID and
  WVALID both wait, so AWREADY is never high in a cycle with WVALID low.
  The other beats follow with the usual backpressure.
* w_before_aw takes every beat of a burst before its address. The burst
  ends at the beat with WLAST, or once a waiting address has its AWLEN + 1
  beats, so that a wrong WLAST meets the WLAST check and not a hang.
* write_order_mix draws one of these two orders or the free one for each
  address. Under the free one it takes at most one burst of data ahead of
  the address.

In every profile the beats taken while no accepted burst owes any belong to
the next address, in order, and the WLAST and leftover beat checks apply
unchanged. The memory model counts each burst by whether its address came
first, with its first beat, or after data.

Port rules
~~~~~~~~~~

The two interfaces hold concurrent assertions that see only the ports.
``tb_top`` and the self-test turn them on for the whole run. Each failure is
counted under the rule's name, and any failure outside a violation that the
self-test plants is an error. They require:

* no valid or ready of the encoder (AWVALID, WVALID, ARVALID, BREADY and
  RREADY of the master, AWREADY, WREADY, ARREADY, BVALID and RVALID of the
  slave) and no ``irq`` at any edge that samples ``rst_n`` low, the first
  one included,
* none of them after ``rst_n`` rises until the edge at which the interface
  note, section Reset, lets the port open (``ResetOpenCycles`` and
  ``MasterOpenCycles`` in ``tb_top.sv``, counted from 1 at the first edge
  that samples ``rst_n`` high),
* every valid on both ports, from either side, held with its payload until
  its ready, unless the next edge samples reset.

The assertions use sampled values, not ``disable iff``, which reads the
current value of ``rst_n`` and would open an attempt at the edge that
samples a one-cycle pulse.

No rule checks that the master raises WVALID without waiting for AWREADY.
AXI sets no bound on the delay between AWVALID and WVALID, so such a rule
would need the design's own latency. Under aw_with_w and w_before_aw a
master that waits becomes a hang, which the watchdog ends. The memory model
then prints the state of its write channels, with the cycles that AWVALID
has waited and that WVALID has been low. Inside the block the rule is held
at the write arbiter, whose bound checker fires (``a_w_not_held``) and
whose proof fails (``make formal``, ``wrarb prompt``) if WVALID is held
back while a granted client has a beat ready.

The self-test plants a violation of every rule through the behavioural agent
on the side that the rule binds, listed below. Each plant must fire its own
rule and no other. Where the agent at the far end checks the same thing, its
check must fire as well, and no other check of it. The self-test also fails
when the rule failures of the whole run differ from the sum of the planted
ones. A payload change is followed by a drop of the valid, so that rule fires
twice.

.. list-table::
   :header-rows: 1

   * - Rule
     - Port
     - Planted violation
     - Far-end check that also fires
   * - ``a_quiet_in_reset``
     - AXI master
     - the burst master raises BREADY at the second edge in reset
     - none
   * - ``a_quiet_in_reset``
     - AXI-Lite slave
     - the register slave raises ARREADY at the first edge in reset, which
       the register master's monitor does not check
     - none
   * - ``a_quiet_until_open``
     - AXI master
     - the burst master raises RREADY in cycle 2
     - none
   * - ``a_quiet_until_open``
     - AXI-Lite slave
     - the register slave raises ARREADY in cycle 4
     - none
   * - ``a_irq_quiet``
     - AXI-Lite slave
     - ``irq`` high in reset, and again in cycle 2
     - none
   * - ``a_ar_stable``, ``a_aw_stable``, ``a_w_stable``
     - AXI master
     - with the memory model's ready held low, the burst master drops the
       valid, or changes ARADDR, AWLEN or WDATA
     - the memory model's stability check
   * - ``a_r_stable``, ``a_b_stable``
     - AXI slave
     - with the burst master's ready held low, the memory model drops RVALID
       or BVALID, or inverts RDATA or BRESP
     - none
   * - ``a_aw_stable``, ``a_w_stable``, ``a_ar_stable``
     - AXI-Lite master
     - with the register slave stalled, the register master drops the valid,
       or changes AWADDR, WDATA or ARADDR
     - none
   * - ``a_b_stable``, ``a_r_stable``
     - AXI-Lite slave
     - while the register master waits three edges to take it, the register
       slave drops BVALID or RVALID, or inverts BRESP or RDATA
     - the register master's monitor

Like the encoder, the register slave keeps its port closed until cycle 5.

Scoreboard checks
~~~~~~~~~~~~~~~~~

* Every pushed job gets exactly one record, in push order, with its tag and
  the generation read back at push.
* A DONE record releases the previous reference and never its own buffer.
  Every other status releases its own buffer and reports zero bytes.
  CANCELLED and CONFIG_ERROR carry no frame type.
* A DONE frame starts in the ring where the last DONE frame ended, and every
  byte of it was written. It must leave at least one byte of the ring free,
  counted from the host read pointer as last written, which can only give
  it more room than the output DMA saw. The self-test shows this check
  firing on a frame that ends at the read pointer, and quiet on one that
  ends a byte short. The first DONE frame after a dropped IDR, a stop or
  a reset must be an IDR, and tests also state the expected type per job.
* A DONE frame's whole MB-aligned reconstruction was written, and every
  visible byte of its source planes was read at least once.
* When a stream is quiet, RING_WR_PTR, CNT_DONE, CNT_BYTES, STATUS and REF
  agree with the scoreboard.

Each DONE frame appends its ring bytes to ``streamS.264`` and its cropped
reconstruction to ``reconS.yuv`` in the run's output folder. The stream check
then requires that ffprobe reports Constrained Baseline, that ffmpeg decodes
one frame per DONE record without a message, that every decoded sample
equals the reconstruction (which is also the drift check), and that the luma
PSNR is at or above the test's floor. The floors are sanity bounds of the
testbench, not requirements.

The header check requires an SPS and a PPS in front of every IDR and in no
other frame, with the level, size, cropping and chroma QP offset of the
job, slice type 7 for I frames and 5 for P frames, the first slice at MB 0,
frame_num 0 at an IDR and one more than the previous DONE frame otherwise, an
idr_pic_id of 0 or one more than the previous DONE IDR, a
slice QP equal to AVG_QP and to the job's QP (or inside QP_MIN..QP_MAX for
CBR), the job's deblocking fields, and the same type, frame_num,
idr_pic_id, QP and deblocking fields in every slice of a frame.

With the model comparison, the model encodes the same source with the frame
type the encoder chose, and the scoreboard compares the frame QP, AVG_QP,
the bytes and the whole MB-aligned reconstruction. It also checks each
macroblock against the 3,200-bit limit and, from level_idc 31 up, at most 16
vectors in two consecutive macroblocks, from the model's counts. The model
keeps its own rate-control state per stream, updated only by DONE frames and
cleared by a stream reset.

Random reconfiguration schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``gv_reconf_sched`` starts some streams and adds the others at random times
up to the build's count, each with its own size, rate mode, jobs, push gap,
ring and drain rate. Fifty times it draws one request for a random stream:

* a retarget commit,
* a resize to a height that is not a multiple of 16, after which the next
  job must be an IDR,
* FORCE_IDR in the middle of a frame,
* an abort or a stream reset in the middle of a frame with jobs queued, each
  drain measured against 4,000 cycles. A stop that finds the stream's last
  frame already complete writes no record, and REF going to 0 alone releases
  the reference,
* a rejected commit with one job under it that must complete CONFIG_ERROR,
* a block reset (in every run of reconf_reset), after which every stream is
  committed and enabled again.

A request holds the lock of its stream, and pushes and ring pointer writes
of that stream wait for it. At the ports the schedule also checks that
every source read and reconstruction write lies in its own job's buffer and
geometry, that the frames of one stream never overlap, that a reconstruction
is never read as a reference before its last write, and that one of the two
frames that start after a FORCE_IDR is an IDR. The draws are the constrained
classes below, and a test can add constraints of its own with ``randomize()
with {...}``, as e2e_reconfig does. A job's source comes from its clip when
it is pushed, not from randomize(). The schedule's last line counts the stops
whose register write was answered while a ring write of the stream was still
outstanding. Such a write was issued before the kill, so the output DMA held
the killed frame.

=====================================  ============================  ========================================================
Class                                  Rand fields                   Constraints
=====================================  ============================  ========================================================
``gv_stream_cfg``                      every configuration field     ``c_legal``: the register field ranges and every commit
                                       but the ring                  check of the interface note, so a drawn configuration
                                                                     commits with RESULT 0
``gv_cfg_draw``                        extends ``gv_stream_cfg``     start: QCIF with a chance of 15%, otherwise widths of 16
                                       with QCIF or not, and which   and 32 at four times the weight of 48 to 96 and eight
                                       field groups a retarget       heights from 16 to 72, six of them not a multiple of 16,
                                       redraws                       CBR with a chance of 30% (TARGET 2,000 to 20,000, BUCKET
                                                                     eight frames, FULLNESS half of it, QP 20 to 36 inside
                                                                     QP_MIN 16 and QP_MAX 44, I_QP_OFFSET -3 to 0), otherwise
                                                                     constant QP 18 to 40. Retarget: rate, slice limit with
                                                                     reserve (none, or 120 to 400 bytes with 4 to 16 kept
                                                                     back), deblocking and early skip, each redrawn with a
                                                                     chance of 40%. Resize: width 16 to 96, a height that is
                                                                     not a multiple of 16, a new chroma QP offset (-4 to 4)
                                                                     with a chance of 30%
``gv_reconf_action``                   kind, wait, stream,           kind by ``dist``: add 20 (a retarget once every stream
                                       mid-frame timing, field of a  runs), retarget 25, resize 10, FORCE_IDR 12, abort 10,
                                       rejected commit               CMD.RESET 10, rejected commit 8, block reset 5 (ignored
                                                                     beyond the run's allowance), 300 to 6,000 cycles apart,
                                                                     half of the commits in the middle of a frame
``gv_stream_plan``, ``gv_sched_plan``  jobs, drain rate and push     4 to 9 jobs (16 to 24 on the single-stream build), drain
                                       gap of a stream, streams at   delays from 5..100 up to 3,000 more cycles, push gaps up
                                       the start and the block       to 4,000 cycles, two to eight streams at the start, one
                                       reset allowance of a run      block reset in 30% of runs
``gv_job``                             cycles before the stream's    up to the stream's push gap
                                       next push
=====================================  ============================  ========================================================

No per-cycle choice is drawn with randomize(), because Verilator 5.052
solves only about 4 to 15 calls a second on a loaded machine. Verilator
picks a ``dist`` field before it solves the rest and fails the call when
another constraint excludes that value, so no ``dist`` field is
constrained elsewhere. Signed ranges are written as two comparisons,
because a signed ``inside`` under an implication failed or gave no negative
value in small trials.

Running
-------

One script builds, simulates and checks a test, and exits nonzero on any
failure::

   dv/scripts/run_top.py --test e2e_qcif --seed 1

It makes the clips from the recipes in ``dv/tests/cases``, writes a file list
of the build's RTL, every bound checker in ``rtl/chk`` of a module in it and
the testbench, and runs the simulator command template that ``tools/`` sets
(fields ``{filelist}``, ``{top}``, ``{seed}`` and ``{plusargs}``). The
template must start the encoder from a random state with assertions on. A
test with a ``seed`` of its own always runs at that seed. ``--suite
regression`` runs the self-test and every test without a known issue and
fails on any failure. ``--suite known`` runs the known-issue tests and fails
only when one cannot run. ``--jobs N`` runs tests side by side.

Every testbench also runs in Verilator 5.052 through ``dv/scripts/vl_sim.py``,
which builds once per set of sources with ``--binary --timing --assert`` and
``--x-assign unique --x-initial unique`` and runs with
``+verilator+rand+reset+2`` and the test's seed. For ``make coverage`` every
top-level test is compiled with the reference model and a test that does not
ask for the comparison passes ``+no_model``. One build per shipped build
then serves the whole suite.

``make rtl_unknown`` runs the tests named in ``RTL_UNKNOWN_TESTS`` on the RTL
in four states from unknown values, with assertions on, instead of from a
random start. A register without a reset and a RAM word stay unknown until
they are written, so a check that compares such a value before its first
write fails, where a random start would pass it. The default list holds tests
that kill frames (e2e_kill_queued, e2e_error_random, e2e_error_random_2,
e2e_abort, e2e_abort_md and e2e_stream_reset). Each test runs in a folder of its own under
``build/rtl_unknown``, and the target prints a PASS or FAIL line per test
and one count of passes and failures. It fails when a test fails or cannot
start. The target is outside CI. On the current RTL the six tests of the
default list pass, in 33 to 109 s each with two running side by side.

The testbenches hold no code for one simulator or the other. They follow
these rules, each forced by a Verilator 5.052 fault:

* Inputs are driven with nonblocking assignments after the clock edge or at
  the falling edge, and outputs are read at the falling edge or right after
  the edge.
* A driving loop drops a valid at the top of a pass or after the loop, never
  at the end of a pass that the next one raises again, because two
  nonblocking writes in one time step are applied in code order.
* An array index is computed into a variable before the select, because an
  index expression inside the select read the wrong element.
* A string taken from an array by index is copied into a variable before it
  is passed to a task that waits, because the compiled coroutine frees the
  temporary twice. ``vl_sim.py`` fails a build that holds such a call.
* A task whose body forks is called from one thread only, because calls made
  at the same time shared their arguments.
* A process started by ``fork ... join_none`` shares no automatic local
  with its task. State that both use is declared static, because Verilator
  gives the process its own copy of a local that the process only reads,
  and a local that both write does not compile.
* A value that another testbench thread updates at a clock edge is read at
  the falling edge after it. When the last branch of a ``fork ... join``
  ends, Verilator goes on with the parent inside that branch's thread, which
  can run before the other threads have taken the same edge.

The testbench has a self-test (``dv/tb/selftest.f``, top ``tb_selftest``,
``run_top.py --selftest``). It runs the register master against a
behavioural register slave and the memory model against a burst master,
checks each rule check of the memory model and each port rule on a planted
violation, and plays a stream from ffmpeg's own encoder through the
scoreboard and the stream check.

Continuous integration
----------------------

``make ci`` runs lint, elab, unit, model, top, known, mutants and formal,
each with its own pass rule, and ends with each step's result, its wall and
processor seconds, the result lines of top, known, mutants and formal, and
one ``N passed, N failed`` line. The mutants line gives the killed, proved,
waived, gone and surviving counts of the whole table, and the formal line
the tasks passed, failed, known as listed and changed. A step whose make
target does not finish passing fails, whatever the reason, and the
known-issues suite fails only when a test cannot build or start. Every step
can also be run alone by its own target.

``make signoff`` runs ``make coverage`` alone, in the same way and with the
same report. Coverage stays outside CI because its top-level runs take
several times the processor time of the rest of CI. The last ``make
signoff`` took 19,919 processor seconds, nearly all of them in coverage,
against 4,005 for the whole of ``make ci`` with the mutant table and the
proofs in the second timed run on two cores below. Coverage left CI when it took 11,400 of about
16,000 processor seconds in a ``make ci`` that held it (DR-13).

``.ci/run`` installs ffmpeg and NumPy where they are missing, and then
checks that every tool the steps run resolves on PATH to an executable file
by an absolute path: make, Python, the C compiler, ffmpeg and ffprobe,
Verilator, slang, Yosys with yosys-abc and yosys-smtbmc, SymbiYosys, eqy,
the bitwuzla and Yices solvers, and the commands that ``tools/`` names for
simulation and synthesis lint. A missing tool stops the run at once with
its name, before any step starts.

The steps run side by side in the job slots of ``make -jN``. The test
runner, the mutant runner and the proof runner take one slot per run, test
or proof task from make's jobserver, so the steps together keep N runs
going. The top-level suite starts first, then the mutant table and the
proofs, which hold the longest single runs after it. Within a suite the
test runner starts the runs in the order of the processor seconds in
``dv/tests/top_times.txt``, longest first, and a test that the file does
not name starts before all of them. ``make top_times`` runs both suites and
writes the file again. The mutant runner starts the eqy proofs before the
tests, and the proof runner starts the tasks named in its ``LONGEST`` list
first, in that order. The runners print each run's wall and processor
seconds, and ``make unit`` does the same for the unit runs. On eight free
cores the suite cannot end before its longest run, reconf_random_1 (140
processor seconds in ``make top_times``). The regression suite of ``make
coverage`` runs beside its unit runs, and its three top-level Verilator
builds compile with four jobs each, so that they fit in memory when they
start together.

A run that reaches its time limit fails the step. A proof task has 1,200
seconds, a mutant's unit test run or eqy proof an hour, and a mutant's
top-level run an hour of simulation and as long again for its build. In the
timed runs of ``.ci/run`` on two cores below, the longest proof task took
310 seconds (``jobs progress_reads``), about a quarter of its limit, the
longest eqy proof 251 seconds (M20), and no mutant test in the second run
more than 15 seconds, so every run stays far inside its limit on two cores.

Every unit test runs in the simulator under ``make ci`` and again in
Verilator for coverage under ``make signoff``. The simulator's run is kept
because it starts the unit from its two-state random state with the rest of
the testbench in four states. The simulator compiles a top-level test in
about 3 s of processor time, so the regression suite would gain little from
sharing one compile, and nearly all of a run is simulation.

Two tests were shortened where their purpose does not need the length, and
the test table says what each still covers. e2e_qcif encodes four P frames
instead of eight, and e2e_reset encodes an IDR and one P frame after its
resets instead of an IDR and two. Both pass, and their processor time fell
from 77 s to 52 s and from 55 s to 44 s (``make top`` before, ``make
top_times`` after, both on the loaded machine). ``make coverage`` ran
with the shortened tests, and the suite still hits every cover point that
the interface note allows.

CI must finish within 75 minutes on two cores, and aims at 15 minutes on
eight. Before the mutant table and the proofs joined ``make ci``, we
measured both alone on the final RTL, each on two jobs, with the load
average of the machine's eight cores from uptime at the start and the end.
The machine was shared in every run of this section.

=====================================  ======  =========  ==============
Run                                    Wall    Processor  Load average,
                                       (s)     (s)        start and end
=====================================  ======  =========  ==============
``make mutants JOBS=2``                260     590        0.0, 7.4
``make formal`` (``FORMAL_JOBS=2``)    660     1,114      7.0, 18.5
=====================================  ======  =========  ==============

With the last two-core figures of the other steps (2,635 processor
seconds, table below), we estimated ``make ci`` at 4,339 processor seconds,
or 36 minutes on two fully used cores, with the installs and tool checks of
``.ci/run`` on top. The longest single runs, 162 seconds for the proof of
M20 and 159 for ``jobs progress_reads``, are short beside that, so the
estimate leaves about 39 minutes of the 75, more than the margin of 15
minutes that CI must keep. No proof, eqy strategy or mutant run was made
cheaper, and only the scheduling changed. The proof tasks take make's job
slots instead of running two processes of their own beside them, and the
longest proof tasks start first. This is an estimate, not a measurement.

We then timed ``.ci/run`` twice from a clean clone with an empty HOME, held
to two cores with taskset, on the final RTL with the regression suite of 83
runs, the self-test included. In the first run the mutant table started
before the proofs, which waited for a slot until the table had ended and
were the last step to end. The proofs now start before the table, and the
second run timed that order. It took 41 minutes 37 seconds and 4,010
processor seconds, within the 75 minutes allowed with 33 minutes to spare,
and the first run took 39 minutes 51 seconds and 3,939 processor seconds.
The load average of the eight cores was 15.2 at the start of the second run
and 12.5 at its end, and between 3.4 and 24.4 in samples taken each minute.
For the first run it was 17.4, 18.3, and 8.9 to 27.9. Other jobs of the
shared machine ran on the same two cores, so the two runs cannot tell
whether the new order is faster. Both runs passed every step, with the
outcome of the mutant table and the proof results given above.

After these runs, the kill on bus error responses and the CABAC rate lane
changed the control unit and brought the table to 109 rows. On that RTL we
ran both steps alone once more on two jobs. ``make mutants JOBS=2`` took
345 seconds of wall time and 790 processor seconds (load average 4.2 at
the start, 6.2 at the end), and ``make formal`` (``FORMAL_JOBS=2``) 899
seconds and 1,792 processor seconds (3.1 and 5.3). The proof of
``engine latency_read`` (abc pdr) grew from 35 to 579 seconds, nearly half
of its 1,200-second limit on a lightly loaded machine, so it now heads the
``LONGEST`` list.

On the final RTL, with the engine turns, gv_rc on the current law, the
CABAC units and the regression suite of 92 runs (the self-test included),
``.ci/run`` ran from a clean clone with an empty HOME on all eight cores
and passed every step in 20 minutes 35 seconds of wall time and 5,558
processor seconds. Unit layouts, a netlist simulation and a 60-frame rate
run shared the machine, and the load average of its eight cores was about
15 at the start and 21 to 24 while the suite ran. Step by step, in wall and
processor seconds: top 1,142 and 2,372, formal 1,235 and 2,111, mutants 672
and 897, model 131 and 50, lint 121 and 58, unit 105 and 57, elab 14 and 4,
known 9 and 9. The proofs set the wall time, and ``engine latency_read``
took 334 seconds of its limit. The aim of 15 minutes on eight cores was not
met on that shared machine, and a run on eight free cores has not been
made.

With the first-macroblock kill tests, the known-issue runs of the kill
sweep and the mode decision kill variants, ``.ci/run`` ran from two clean
clones with an empty HOME at the same time, one held to two cores and one
to the other six with taskset, beside a netlist run. Both passed every
step. On six cores it took 19 minutes 25 seconds of wall time and 6,838
processor seconds: top 1,164 and 2,987, formal 1,130 and 2,285, mutants
667 and 1,196, known 125 and 155, unit 95 and 88, lint 93 and 57, model 83
and 65, elab 6 and 5. On two cores it took 53 minutes 50 seconds and 6,353
processor seconds, within the 75 minutes with 21 minutes to spare: formal
2,599 and 2,304, top 2,343 and 2,616, mutants 882 and 1,067, known 137 and
166, unit 70 and 74, lint 66 and 65, model 56 and 55, elab 6 and 6. The
regression suite held 112 runs, the self-test included, and the mutant
table gave the line below. The run on eight free cores has not been
repeated on this RTL::

   mutants: 102 killed, 8 proved, 1 waived, 9 gone, 0 surviving, 0 not built, timed out or not run, of 120 rows

The runs below were made on the RTL before that change.

With W offered with its address, the write-order tests, the write
arbiter's proofs and the new mutant rows, ``.ci/run`` ran from a clean
clone with an empty HOME on all eight cores of a machine with nothing else
running (load average 0.5 at the start), and passed every step in 12
minutes 51 seconds of wall time and 5,864 processor seconds, within the aim
of 15 minutes. Step by step, in wall and processor seconds: formal 770 and
2,072, top 746 and 2,581, mutants 491 and 1,043, model 76 and 51, lint 64
and 47, unit 57 and 56, elab 6 and 4, known 5 and 10. The regression suite
held 96 runs, the self-test included, ``engine reads`` took 512 seconds and
``engine latency_read`` 391, and the mutant table gave the line below::

   mutants: 101 killed, 8 proved, 1 waived, 8 gone, 0 surviving, 0 not built, timed out or not run, of 118 rows

On the same RTL ``.ci/run`` ran from a clean clone with an empty HOME,
held to two cores with taskset, and passed every step in 41 minutes 27
seconds of wall time and 4,895 processor seconds, within the 75 minutes
with 33 minutes to spare. The throughput runs and six netlist runs used
the other six cores in its first 25 minutes. Step by step, in wall and
processor seconds: formal 1,909 and 1,760, top 1,839 and 1,984, mutants
641 and 982, lint 57 and 52, model 56 and 55, unit 48 and 50, known 9 and
8, elab 4 and 4.

The runs below were made on the RTL before that change.

On the same RTL ``.ci/run`` then ran from a clean clone with an empty HOME,
held to two cores with taskset, and passed every step in 42 minutes 53
seconds of wall time and 4,999 processor seconds, within the 75 minutes
with 32 minutes to spare. A layout and a rate run shared the machine in its
first 20 minutes, and the load average of the eight cores was about 6 at
the start and 2.5 at the end. Step by step, in wall and processor seconds:
formal 2,222 and 2,048, top 1,892 and 1,998, mutants 658 and 793, lint 51
and 50, model 50 and 47, unit 45 and 46, known 8 and 8, elab 5 and 4.
``engine latency_read`` took 569 seconds, under its limit of 2,400, and
``engine reads`` 367. The regression suite held 92 runs and the mutant
table gave the line below::

   mutants: 96 killed, 7 proved, 1 waived, 8 gone, 0 surviving, 0 not built, timed out or not run, of 112 rows

==================  ============  ============  ============  ============
Step                2 cores,      2 cores,      2 cores,      8 cores,
                    second run    first run     before        before
                    (s)           (s)           (s)           (s)
==================  ============  ============  ============  ============
``make lint``       50, 49        60, 53        79, 60        65, 56
``make elab``       5, 3          6, 4          6, 5          9, 5
``make unit``       37, 34        42, 39        61, 50        77, 60
``make model``      29, 27        49, 30        65, 48        116, 44
``make top``        1,827, 1,722  1,605, 1,661  1,324, 2,421  521, 2,843
``make known``      33, 37        49, 41        50, 51        43, 63
``make mutants``    649, 640      920, 625      not in CI     not in CI
``make formal``     2,209, 1,493  1,470, 1,482  not in CI     not in CI
``make ci``, all    2,497, 4,005  2,390, 3,935  1,324, 2,635  521, 3,071
==================  ============  ============  ============  ============

Each entry gives the wall and processor seconds of the step, as ``make ci``
reports them. The steps overlap, so their wall times do not add up to the
whole.

The runs before the mutant table and the proofs joined CI were on the final
RTL, with the suite of 82 tests and the self-test, both beside the
Verilator builds of ``make signoff``. The whole ``.ci/run`` took 22 minutes
5 seconds on two cores and 8 minutes 41 seconds on eight. With 78 tests it
took 19 minutes 26 seconds and 8 minutes 18 seconds, and on the first
release candidate, with 50 tests, 16 minutes 5 seconds and 5 minutes 15
seconds. The 32 tests added since that candidate have no recorded times in
``dv/tests/top_times.txt``, so the runner starts them first, ahead of the
longest of the older runs. ``.ci/run`` with the mutant table and the proofs
has not been timed on eight cores.

Tests
-----

===================================  ============================================================
Test                                 What it does
===================================  ============================================================
selftest                             the testbench against behavioural agents: register and
                                     memory traffic, every memory model check and every port
                                     rule on a planted violation (see Port rules), the
                                     scoreboard and stream check on a stream from ffmpeg, and
                                     the three write orders with address and data sent apart,
                                     each burst read back and a missing WLAST faulted under
                                     both fixed orders
reg_basic                            reset values of the global page and of streams 0, 3 and 15,
                                     SLVERR on unmapped and read-only addresses, shadow lock
                                     while a commit is pending, pushes to a disabled and a full
                                     stream, pop with no record, RING_RD_PTR at the ring size,
                                     and records collected by polling
reg_nocommit                         from random initial state, a stream enabled and given a job
                                     with no COMMIT after reset. The job must complete
                                     CONFIG_ERROR under generation 0 with no read or write on the
                                     master, and the stream then encodes an IDR and a P frame
                                     after its COMMIT
reg_map_fields                       every storage register of the global page and of all
                                     sixteen stream pages under full writes, each byte lane
                                     alone, pairs of lanes, no lane and the unaligned addresses,
                                     then one image over all pages that unmapped writes and
                                     writes to the offsets between registers must leave as it
                                     is. Writes to every read-only register answer SLVERR and
                                     change nothing, reads of JOB_PUSH and CPL_POP give 0 and
                                     neither push nor pop, and CMD, IRQ_STATUS, JOB_PUSH and
                                     CPL_POP are written through single lanes. The SLVERR cases
                                     of the register map are each followed by a read-back: CFG
                                     writes and COMMIT with a commit pending, misaligned job
                                     addresses and strides, ENABLE and JOB_PUSH during an abort
                                     held open by ARREADY, and RING_RD_PTR at or above the ring
                                     size. An IDR and a P frame are coded at the end. ENABLE
                                     is walked only with strobes that include lane 0 (see
                                     reg_map_enable_strobe)
reg_map_fields_single                the same on the single-stream build, where the pages of
                                     streams 1 to 15 are unmapped
reg_map_handshake                    idle latencies of exactly 6 and 9 cycles, every AWPROT and
                                     ARPROT value, AW and W up to 400 cycles apart in either
                                     order with reads beside them,
                                     BREADY and RREADY held low for 50 and 450 cycles while
                                     three more accesses are presented, a read and a write of
                                     one register 10 cycles apart either way, CPL_HEAD read
                                     against a pop, and accesses presented in cycles 1 to 6
                                     after pulses of one to three cycles
reg_map_one_at_a_time                the held responses of reg_map_handshake, failing when the
                                     slave takes a later access of the same kind while a response
                                     is held
reg_map_enable_strobe                ENABLE written with 0 through strobes without lane 0 on
                                     streams 0 and 15, which must leave it set
e2e_qcif                             one stream at 176x144, an IDR and four P frames of
                                     testsrc2, every frame compared with the model. Longer
                                     chains of P frames compared with the model are in
                                     reconf_random_1 (eight at 176x144) and e2e_abort_md
e2e_mbrc                             CBR with MB_RC and DQP_MAX 2 on a 4,000-bit target, an IDR
                                     and five P frames. It fails unless some record carries an
                                     mb_qp_delta and none exceeds DQP_MAX
e2e_cbr                              frame-level CBR on QCIF, an IDR with I_QP_OFFSET -3 and five
                                     P frames, compared with the model, and the frame QP must
                                     take three or more values
e2e_mbrc_model                       CBR with MB_RC on two QCIF streams (DQP_MAX 2 and 4) and a
                                     retarget commit, compared with the model, and some
                                     macroblock QP must differ from its frame QP
e2e_mbrc_slices                      CBR with MB_RC and DQP_MAX 4 on QCIF with a 250-byte slice
                                     limit, 7 to 14 slices a frame, compared with the model
e2e_prune_clips                      testsrc2, smptebars, mandelbrot and noise at QCIF on four
                                     streams at QP 22, 28, 34 and 22, compared with the model's
                                     pruned decisions
prune_rotation1, prune_rotation2     the same clips with the QPs rotated, in ``make pruning``
                                     only
rate_180k, rate_240k, rate_retarget  60 frames of QCIF testsrc2 with CBR, MB_RC and DQP_MAX 4 at
                                     6,000 and 8,000 bits a frame and a retarget at frame 30,
                                     compared with the model, in ``make rate`` only
rate_cut_noise                       60 frames at 320x240 and 16,000 bits a frame: 30 of
                                     mandelbrot, a cut to testsrc2 without an IDR, 10 of it, 10
                                     with temporal noise and 10 clean again, compared with the
                                     model, in ``make rate`` only
rate_bars_retarget                   60 frames at 320x240 of HD bars under a 96x96 cellular
                                     automaton that moves 4 pixels right and 2 down a frame, at
                                     19,200 bits a frame and 14,400 from frame 30, compared with
                                     the model, in ``make rate-unseen`` only
rate_zoneplate_idr                   60 frames of a moving zone plate at 480x272 and 32,640 bits
                                     a frame, with FORCE_IDR written once frame 29 is done, so
                                     that frame 30 is an IDR, compared with the model, in
                                     ``make rate-unseen`` only
rate_life                            60 frames of Life at 640x360 and 58,880 bits a frame,
                                     compared with the model, in ``make rate-unseen`` only
e2e_crop                             100x60 and 90x50 side by side with the byte by byte source
                                     plane check
e2e_narrow                           P frames 16 and 32 pixels wide on two streams, with a third
                                     stream queued behind them
e2e_reset                            block reset with a frame in flight, a push in the first
                                     cycle after it (SLVERR), reset values, a second reset with
                                     an ID read in its first cycle, then a new IDR and one P
                                     frame compared with the model
e2e_reset_busy                       block reset with reads and writes of two streams outstanding
                                     in the memory model, reset values, then an IDR and a P frame
                                     on each, compared with the model
e2e_reset_drain                      the host's drain takes the ring offset of a copied frame and
                                     waits for the register bus, which the test holds across a
                                     block reset. The drain must give its RING_RD_PTR write up,
                                     and the stream then starts again from an IDR
e2e_reset_pending                    two 64x48 streams and four block resets of three
                                     cycles, each while the memory model holds reads and writes of
                                     the encoder and a register access is open (a write with its
                                     response owed, a write response held by BREADY low, a read
                                     with its data owed, and a held write response while a write
                                     burst of the encoder is cut open). The open access must be
                                     abandoned. An access presented in the first cycle after each
                                     reset must wait until the ports open and then be answered
                                     correctly, and the frames pushed after each reset are
                                     compared with the model. Five more pairs of pulses, 1 to 5
                                     cycles apart, cut an ID read while it waits for ARREADY or
                                     its data
e2e_reset_pulse1, e2e_reset_pulse2   the same four resets and five pairs with pulses of one and
                                     two cycles, after a power-on pulse of the same width. An ID
                                     read in the first cycle after power-on, and the access in
                                     the first cycle after each later pulse, must be taken in
                                     cycle 5 and answered correctly, every register of the
                                     global page and of all sixteen stream pages must read its
                                     reset value after each pulse, and the frames pushed after
                                     each pulse are compared with the model
e2e_reset_cut                        two 64x48 streams and eighteen block resets, each cutting an
                                     access of the encoder that waits for a ready the memory
                                     model holds low: AWREADY, WREADY after one, two or three
                                     beats of a burst, and ARREADY, with pulses of one, two and
                                     three cycles, under the throughput and the harsh profile.
                                     The hold starts at a random point of the frames in flight.
                                     Every valid and ready of both ports and ``irq`` must be low
                                     at each edge of the pulse and in cycles 1 to 4 after it, and
                                     an ID read presented in cycle 1 must be taken in cycle 5 and
                                     answered correctly. The master must drive no valid before
                                     the next push, the memory model must take no W beat before a
                                     new address is presented and offer no response before a new
                                     burst or read, and
                                     the IDR and P frame pushed on each stream after every pulse
                                     are compared with the model. The test fails unless all
                                     eighteen cases are reached
e2e_push_uncommitted                 from the random start state, every stream is enabled and
                                     given a job without any COMMIT, and each job must complete
                                     CONFIG_ERROR under GEN 0 with no memory access. A 64x48
                                     stream then encodes, a block reset of three cycles
                                     lands in its second frame, and the pushes without a COMMIT
                                     are repeated. Two frames after a COMMIT are compared with
                                     the model. e2e_push_uncommitted_single runs the same on the
                                     single-stream build
e2e_axi_harsh                        three QCIF frames under the harsh memory profile
e2e_axi_edges                        buffers packed with no guard from addresses 64 and 192
                                     bytes below 4 KB boundaries, an 88x40 stream with
                                     strides of 128 and 192 bytes and a ring of 1,344 bytes
                                     across a boundary that its six frames wrap, and a 32x32
                                     stream coded one frame at a time, whose ring must hold
                                     nothing past each frame's end and every earlier frame
                                     unchanged, under the harsh profile
e2e_axi_ring_min                     16x16 streams at QP 51 in the smallest ring (64 bytes,
                                     just below a 4 KB boundary) and in a 128-byte ring across
                                     a boundary. Frames pushed into a freed ring must end DONE,
                                     two at QP 10 must overflow, and six more go back to back,
                                     under the harsh profile
e2e_axi_exokay_ring                  two 64x48 streams with every ring write answered EXOKAY,
                                     three frames each compared with the model
e2e_axi_error_ids                    SLVERR on the first reference read of a P frame and DECERR
                                     on the first ring write of a later one, each ending
                                     BUS_ERROR with a stop, an error event and RING_WR_PTR
                                     unchanged, and an IDR after each re-enable
e2e_axi_alignment                    ring commits with the base 32 bytes off and sizes of 0, 32
                                     and 96 bytes (RESULT 8), pushes with one address 1 to 48
                                     bytes off or a stride of 0, 32, 65 or 96 (SLVERR, nothing
                                     held and no memory access), then an IDR and a P frame
e2e_axi_exokay_recon                 as e2e_axi_exokay_ring with every reconstruction write
                                     answered EXOKAY
e2e_axi_exokay_read                  as e2e_axi_exokay_ring with the first read answered EXOKAY
e2e_axi_recon_strobes                a 48x32 stream with every reconstruction beat held to full
                                     strobes, a stricter rule than the interface note's, in the
                                     known-issues suite
e2e_axi_aw_with_w                    an IDR and three P frames at 64x48 under aw_with_w, each
                                     compared with the model, every write address taken with
                                     its first beat, and a watchdog bound of 300,000 cycles
e2e_axi_aw_with_w_streams4           as e2e_axi_aw_with_w on four streams at once
e2e_axi_w_before_aw                  two 64x48 streams of four frames under w_before_aw, every
                                     write address taken after its data
e2e_axi_write_order_mix              four 48x32 streams of three frames under write_order_mix,
                                     with each of the three orders taken at least once
e2e_bus_error                        SLVERR on the last source row and DECERR on a reconstruction
                                     write, each giving BUS_ERROR, the queued job CANCELLED, an
                                     error interrupt, a released reference and an IDR after
                                     re-enabling. A push right after the error response may meet
                                     the stop and answer SLVERR, but only after an error
                                     response, and a push once the stop has drained must answer
                                     SLVERR
e2e_resize                           resize commit with three jobs queued at the old size
e2e_badcfg                           a rejected commit, two jobs under it completing CONFIG_ERROR
                                     with no memory access, then a good commit
e2e_overflow                         a noise IDR in a 4 KB ring dropped as OVERFLOW, the next job
                                     the IDR again
e2e_overflow_slices                  a sliced noise P frame that overflows a 2 KB ring is dropped
                                     with no byte published, and the next two P frames decode
e2e_ringchange                       a ring change refused on a running stream (RESULT 9) and
                                     applied once it is stopped and drained
e2e_abort                            abort with a frame in flight while a second stream runs: the
                                     records, STATUS, REF, the drain within 4,000 cycles, no
                                     frame of the other stream lost, and an IDR after re-enabling
e2e_abort_slices                     two aborts of a QCIF stream, one early in a frame and one in
                                     the last row with a reconstruction write outstanding, beside
                                     a sliced stream
e2e_abort_md                         four aborts of a 16x64 stream 40 to 700 cycles after its
                                     first source read, while a second stream runs sixteen frames
                                     compared with the model
e2e_kill_queued                      a 32x32 stream's P frame dispatched while a QCIF P frame of
                                     another stream is a quarter done, with two jobs queued
                                     behind it and a third stream's frame dispatched after it,
                                     then aborted. The waiting frame must end ABORTED with its P
                                     type and the queued jobs CANCELLED within 4,000 cycles,
                                     with no read or write of any of them, while the QCIF frame
                                     and the third stream's frame end DONE. The aborted stream
                                     then starts again with an IDR, every DONE frame compared
                                     with the model
e2e_kill_first_abort_1               from the random start state at seed 201, streams 0, 1, 11,
                                     8, 7 and 15 committed and enabled, stream 0's first job (a
                                     64x16 IDR) pushed, streams 8 and 7 pushed behind it and
                                     stream 8 disabled, then stream 0's frame aborted 64 cycles
                                     after the last source burst of its first four-MB group is
                                     read in. PROGRESS must read 0 just before, so the abort
                                     meets the first macroblock that mode decision codes after
                                     power-up. With every bound checker on, the frame must end
                                     ABORTED within 4,000 cycles with STATUS, REF and STOP_CAUSE
                                     as after any abort, and every stream then codes an IDR and
                                     a P frame, compared with the model
e2e_kill_first_abort_2               the same at seed 202, aborted 70 cycles after the first
                                     group
e2e_kill_first_abort_3               the same at seed 203, aborted 136 cycles after the first
                                     group
e2e_kill_first_abort_4               the same at seed 204, aborted 148 cycles after the first
                                     group
e2e_kill_first_reset_1               as e2e_kill_first_abort_1 with a CMD.RESET 66 cycles after
                                     the first group, at seed 205
e2e_kill_first_reset_2               as e2e_kill_first_abort_1 with a CMD.RESET 72 cycles after
                                     the first group, at seed 206
e2e_kill_first_reset_3               as e2e_kill_first_abort_1 with a CMD.RESET 132 cycles after
                                     the first group, at seed 207
e2e_kill_first_reset_4               as e2e_kill_first_abort_1 with a CMD.RESET 144 cycles after
                                     the first group, at seed 208
e2e_kill_first_error_1               as e2e_kill_first_abort_1 on a 128x16 frame killed by an
                                     SLVERR on the first luma read of its second four-MB group,
                                     whose response is held and released 72 cycles after the
                                     first group, at seed 209. The frame must end BUS_ERROR with
                                     STOP_CAUSE BUS_ERROR and an error interrupt
e2e_kill_first_error_2               the same with the response released 78 cycles after the
                                     first group, at seed 210
e2e_kill_first_error_3               the same with the response released 138 cycles after the
                                     first group, at seed 211
e2e_kill_first_error_4               the same with the response released 154 cycles after the
                                     first group, at seed 212
e2e_kill_first_intra_1               e2e_kill_first_reset_1 on the intra-only build, 66 cycles
                                     after the first group, at seed 213
e2e_kill_first_intra_2               e2e_kill_first_abort_1 on the intra-only build, 144 cycles
                                     after the first group, at seed 214
e2e_kill_first_single_1              e2e_kill_first_abort_1 on the single-stream build, with
                                     stream 0 alone, 68 cycles after the first group, at seed 215
e2e_kill_first_single_2              the same with a CMD.RESET 148 cycles after the first group,
                                     at seed 216
e2e_slices                           slice limits of 250 bytes on QCIF and 200 bytes on noise at
                                     QP 12, every slice NAL measured against the limit and the
                                     count over it equal to OVERSIZE
e2e_reconfig                         retargets drawn by the configuration class with the
                                     deblocking mode held by an inline constraint, committed
                                     between pushes, each frame compared with the model under its
                                     own job's configuration
e2e_force_idr                        FORCE_IDR while a P frame is in flight, the next job an IDR
e2e_idr_resize_midframe              FORCE_IDR and a resize to 144x90 while a P frame is a third
                                     done, compared with the model
e2e_level31                          three QCIF frames at level_idc 31 with the vector count from
                                     the model
e2e_qp0                              noise at QP 0 with a PSNR of at least 30 dB and at most
                                     3,200 bits a macroblock
e2e_intra16_nc                       mandelbrot at QP 6 with Intra 16x16 AC blocks coded at nC 4
                                     to 7, compared with the model
e2e_stream_reset                     CMD.RESET of a CBR stream with a frame in flight, two jobs
                                     queued and a commit pending: records, drain, STATUS, CMD,
                                     counters, ring pointers, REF and CFG_STATUS, then an IDR at
                                     ring offset 0 compared with the model
e2e_streams16                        sixteen streams from 16x16 to 48x48, an IDR and two P frames
                                     each, compared with the model
e2e_status16                         all sixteen streams through OVERFLOW, a ring change,
                                     BUS_ERROR, CONFIG_ERROR, an abort with a CANCELLED job and
                                     two DONE frames, with STATUS, REF and the counters checked
e2e_reg_latency16                    sixteen 16x16 streams with four jobs held where the host
                                     keeps up, ten frames each, while a poller reads STATUS back
                                     to back beside the pushes, pops, interrupt clears and ring
                                     pointer writes, with reads allowed to overlap writes. The
                                     latency of every access is taken at the port, from ARVALID
                                     to RVALID and from the later of AWVALID and WVALID to
                                     BVALID, and the test fails above the bounds of the
                                     interface note (section Registers)
e2e_reg_burst16                      two 96x64 streams coding with four jobs held, six streams
                                     whose four jobs each complete CONFIG_ERROR under a failing
                                     commit, and eight streams that take four 32x32 jobs a round
                                     and are then aborted or reset together, some of them with a
                                     frame in flight, while a poller and a writer keep both
                                     register channels busy back to back. Every record's status
                                     is checked, every coded frame is compared with the model, and
                                     every read and write is held to the bounds of the interface
                                     note (see Results and Known issues)
e2e_ring_end                         a 32x32 sequence coded one frame at a time until P frames J
                                     to K - 1 sum to a multiple of 64 bytes, which happens within
                                     128 P frames whatever the coded sizes, then a replay on a
                                     second stream with a ring of exactly those bytes, so that
                                     frame K - 1 ends at the ring end and a later one wraps
e2e_intra_status                     the intra-only build: I frames that end DONE, OVERFLOW,
                                     BUS_ERROR and ABORTED with both type bits 0, and a CANCELLED
                                     job
e2e_jobs_queue                       pushes with a stride of 0 or 96 or an address off the
                                     64-byte grid, a push against four unpopped records, a pop
                                     and a push back to back, and on a stream whose jobs are
                                     rejected a push 0 to 23 cycles after the previous push and
                                     a pop 0 to 23 cycles after a push, two records kept through
                                     an ABORT and a RESET, and a rejected job waiting behind a
                                     frame in flight, with a P frame after it
e2e_jobs_irq                         IRQ_STATUS and the ``irq`` line under several IRQ_ENABLE
                                     masks, clears of bits not set and through lanes 0 and 1 or
                                     2 and 3, a record left unpopped after its clear, a pop and
                                     an abort with no job (no event), the bits of DONE, OVERFLOW,
                                     BUS_ERROR and ABORTED records, and clears written back to
                                     back while a frame ends, which must not lose its event
e2e_jobs_states                      running, draining with two jobs that then stay queued and
                                     unread while stopped, aborting with a second ABORT, an
                                     ENABLE and a push during it, STOP_CAUSE kept once running
                                     again, an abort with no job, an abort of a stream stopped
                                     by a bus error, a RESET during an abort (which drops a
                                     pending commit) and a RESET, an ABORT and an ENABLE during
                                     a reset, with the counters, CMD, ENABLE and REF
e2e_jobs_types                       16x16 frames under IDR_PERIOD 3 with a rejected job and a
                                     commit of the same configuration inside a period, two P
                                     frames dropped as OVERFLOW inside a period, FORCE_IDR
                                     restarting the count, periods of 0, 4 and 1 committed
                                     between frames, and changes of LEVEL_IDC, CQP_OFFSET and
                                     fields below the sequence level. Each record's type and
                                     AVG_QP are checked
e2e_jobs_dispatch                    64 trials of a 16x16 frame B queued behind A, with ENABLE
                                     0, ENABLE 0 with a FORCE_IDR written while A is in flight,
                                     ENABLE 0 and 1 back to back, or RESET, written 0 to 15
                                     cycles after A's last write response. B must be dispatched
                                     wholly or stay queued and unread with the request kept, and
                                     after a RESET end ABORTED or CANCELLED without any access
e2e_jobs_records                     a read and a write error in a 64-byte ring, each ending
                                     BUS_ERROR rather than OVERFLOW, then a requested IDR dropped
                                     as OVERFLOW, after which IDR_PENDING and REF stay through a
                                     ring change and the next frame is an IDR, a FORCE_IDR kept
                                     through a rejected job, and a rejected job queued behind a
                                     frame at an abort
e2e_geom_edges                       1920x16, 16x1920 and one macroblock of noise side by side,
                                     an IDR and two P frames each, compared with the model
e2e_geom_crop                        1858x30, 18x18 and 50x34, cropped on both axes, compared
                                     with the model. At 1858 every source and reference row ends
                                     in a burst of one beat, and the other two have chroma planes
                                     of odd size
e2e_geom_slices                      SLICE_MAX_BYTES 64 with EP_RESERVE 0, the smallest limit
                                     allowed, on 1920x16 and on one macroblock of noise, and 319
                                     with EP_RESERVE 255 on 64x48, compared with the model. Every
                                     frame of the row must hold two slices or more and some
                                     macroblock of it must go over the limit alone, the noise
                                     macroblock must go over it in every frame, and the 64x48
                                     stream must be cut somewhere
e2e_geom_ep                          binary noise at 64x48, coded as I_PCM with many emulation
                                     prevention bytes, with SLICE_MAX_BYTES 1600 and EP_RESERVE 0
                                     or 255, compared with the model. Without the reserve, slices
                                     of several macroblocks must go over the limit through
                                     emulation prevention, and the stream check requires each to
                                     be counted in OVERSIZE
e2e_geom_last_skip                   binary noise at 64x48 and 50x34 whose last macroblock stays
                                     still, with SLICE_MAX_BYTES 64, compared with the model.
                                     Every other macroblock is coded alone as I_PCM, and each P
                                     frame must end in a slice that holds only the last
                                     macroblock, skipped
e2e_geom_qp                          constant QP 51 with I_QP_OFFSET 7 and CQP_OFFSET 12,
                                     constant QP 0 with I_QP_OFFSET -8 and CQP_OFFSET -12, and
                                     CBR with MB_RC and QP_MIN equal to QP_MAX at 0 and at 51
                                     against targets that pull the other way, compared with the
                                     model. AVG_QP must keep the one value each stream allows
e2e_geom_resize                      one stream through 1920x16, 18x18, 30x30, 16x16, 1858x30 and
                                     1920x16 at level_idc 10, with four jobs held at the first
                                     resize and a push against the full queue refused. At 18x18 a
                                     change of LEVEL_IDC alone and of CQP_OFFSET alone must give
                                     an IDR, while a change of QP and slice limit and a repeated
                                     commit must not. 30x30 has the macroblocks of 18x18 and must
                                     still start with an IDR. Compared with the model
e2e_geom_reset_resize                CMD.RESET of a 1920x16 stream with a frame in flight, two
                                     jobs queued and a resize to 1858x30 pending. The reset must
                                     drop the commit, so the next IDR and P frame code 1920x16
                                     while CFG_SIZE still reads 1858x30, and the size takes
                                     effect with an IDR when it is committed again. Compared with
                                     the model
e2e_geom_idr_period                  IDR_PERIOD 3 with a FORCE_IDR that starts the count again,
                                     IDR_PERIOD 1, and IDR_PERIOD 3 on a stream whose noise P
                                     frame overflows a 4 KB ring and must not count towards the
                                     period, each frame type stated per job and compared with the
                                     model
e2e_geom_commit                      the commit checks at their limits. On stream 0, sizes of 14,
                                     17, 1919 and 1922, 0x0, 1920x1920 and 8,760 MBs either way
                                     round, LEVEL_IDC 0, 14 and 53, QP or QP_MAX 52, QP_MIN above
                                     QP_MAX, CQP_OFFSET -13, slice limits below EP_RESERVE + 64,
                                     and two sets of faults that must report the smallest code,
                                     are rejected and raise the error interrupt. 1920x1152 and
                                     1152x1920 (8,640 MBs), 1920x16, 16x1920, 1918x18, level_idc
                                     10 and 52, QP 0..0 and 51..51 and slice limits of
                                     EP_RESERVE + 64 and 65,535 are accepted, each on a stream of
                                     its own that raises no error. Stream 0 then codes an IDR and
                                     a P frame at 16x16
e2e_error_random                     four streams of 16x16 to 32x32 take 14 errors each, SLVERR
                                     or DECERR on a source read, a reference read, a
                                     reconstruction write or a ring write, each met by no stop,
                                     an ABORT or a CMD.RESET written before, next to or after the
                                     error response, while two more streams code P frames. Four
                                     block resets follow, before and after an error response.
                                     Records, STOP_CAUSE, error events, CANCELLED jobs, ring
                                     pointers and counters are checked after every stop, and
                                     every DONE frame is compared with the model, the rate
                                     control of the CBR stream included (see Bus errors against
                                     stops)
e2e_error_random_2                   the same at seed 2 under the harsh profile
e2e_error_last_write                 the error on a frame's last write response, a reconstruction
                                     or a ring write, found by holding every write response of
                                     the stream, with no stop, an ABORT or a CMD.RESET after it,
                                     on IDR and P frames, and with the ABORT or CMD.RESET taken 0
                                     to 3 or 20 cycles before it
e2e_error_ring                       SLVERR and DECERR on output DMA writes, in the middle of a
                                     frame and on its first ring write, with no stop, an ABORT
                                     before or after the response and a CMD.RESET, with
                                     RING_WR_PTR unchanged after each
e2e_error_reset                      the error response of a source read, a reference read or a
                                     reconstruction write 0 to 3 cycles after a CMD.RESET is
                                     taken and while it drains, and a CMD.RESET taken 1, 4 and
                                     21 cycles after the error response, each with a job queued
                                     and a commit pending, which the reset must drop
e2e_error_abort_next                 an ABORT taken 1 to 5 cycles after the error response of a
                                     source read or a reconstruction write, with the register
                                     master presenting the write without skew
e2e_reg_worst                        register accesses timed at the ports against the engine's
                                     work: a read from 2 cycles before to 12 after a push, and a
                                     read and a write against a completion made due by releasing
                                     a held write response and the dispatch of the job queued
                                     behind it, over 41 offsets in two orders. Every latency is
                                     held to the bounds of the interface note (see Results and
                                     Known issues)
reconf_random_1                      the random schedule on the default build at seed 1, compared
                                     with the model
reconf_random_2                      the same at seed 2 under the harsh profile
reconf_random_3                      the same at seed 3
reconf_intra, reconf_intra_2         the schedule on the intra-only build at seeds 4 and 6
reconf_single                        the schedule on the single-stream build at seed 5, with
                                     CAPS, SLVERR on the pages of streams 1 and 15 and the
                                     IRQ_ENABLE bits of stream 0
reconf_random, reconf_reset          the schedule at any seed, and the schedule with a block
                                     reset in every run, in ``make reconf_seeds`` and
                                     ``make reset_seeds`` only
tp_1080p, tp_streams16               one 1080p stream, and sixteen 320x240 streams, under the
                                     throughput profile, failing above 720 cycles per MB, in
                                     ``make throughput`` only
===================================  ============================================================

The e2e_jobs tests check the job queue, the records, the stream states and
the interrupt (interface note, sections Jobs, Completion record, Stream
states and Interrupt) at the registers and the ``irq`` line. They take every
record themselves, so besides the scoreboard's checks a record other than
DONE must report CPL_OFFSET, AVG_QP and OVERSIZE of 0, and a DONE frame at
constant QP must report its frame QP as AVG_QP. Jobs under a rejected
generation need no buffers and no coding, so they carry the sweeps of
e2e_jobs_queue.

All six pass at seed 1 in the simulator (the test runner with the
simulator of ``make top``), in 16 to 37 s of processor time each and 152 s
together on the loaded machine, and in Verilator through
``dv/scripts/vl_sim.py`` as ``make coverage`` builds it. We ran each with
one to three of its expected values changed on a copy of the test file,
fifteen changes in all, and every changed check failed. They pass at seeds
2 and 3 in the simulator as well. In e2e_jobs_dispatch, B was in flight
after 26 disables and still queued after 22, and a RESET left it ABORTED 5
times and CANCELLED 11 times, at each of the three seeds.

The e2e_axi tests place every buffer by hand and pack them with no guard,
so that an access that runs past a plane lands in a neighbour that belongs
to another ID, which the memory model faults. Placement starts 64 or 192
bytes below a 4 KB boundary, and in e2e_axi_edges the first
reconstruction crosses the 4 GB line. We ran each test at seed 1 with the
test runner and the simulator of ``make top``. e2e_axi_edges peaked at 16
reads outstanding, and its 88x40 stream wrote 1,921 bytes into a ring of
1,344 while the 32x32 stream kept every earlier frame intact and wrote
nothing past each frame's end. In e2e_axi_ring_min the 64-byte ring took
twelve DONE frames (an IDR of 55 bytes and P frames of 11) and dropped the
two frames at QP 10 as OVERFLOW, and the 128-byte ring took all twelve of
its frames. e2e_axi_exokay_ring, e2e_axi_error_ids and e2e_axi_alignment
pass, the second with error responses on the two IDs that e2e_bus_error
does not plant. e2e_axi_exokay_recon and e2e_axi_exokay_read
failed on the RTL before the fix described below, and pass after it.
e2e_axi_recon_strobes holds the design to a stricter rule than the
interface note's (see Known issues). On the loaded machine the passing
tests took 11 to 26 s of processor time each. Before the fix we also ran
all eight tests once in Verilator through ``dv/scripts/vl_sim.py``, as
``make coverage`` does, with the reference model built in. The five tests
that passed in the simulator passed there, and the other three failed there
in the same way.

We ran the four write-order tests at seed 1 with the test runner and the
simulator of ``make top``. On the current RTL all four pass, every frame
compared with the model. On the RTL before W stopped waiting for AWREADY
each was ended by the watchdog after 300,000 cycles without a record, and
the memory model's last line showed AWVALID of AWID 3 at the ring base
waiting since the first write, with WVALID low the whole run.

With the new memory model and scoreboard checks we also ran the self-test,
e2e_axi_harsh, e2e_bus_error, e2e_ring_end, e2e_narrow, e2e_crop,
e2e_overflow, e2e_overflow_slices, e2e_status16, e2e_reset_busy and
e2e_reset_cut, which pass. The rest of the regression suite has not been
run with them.

The reg_map tests drive the register port pin by pin, so that AW, W and AR
can be presented at any cycle and BREADY and RREADY held, and they take
their expected values from the register map of the interface note through
the software register header. reg_map_fields, reg_map_fields_single and
reg_map_handshake pass in the simulator of ``make top`` at seeds 1, 2 and 3,
each run alone with ``dv/scripts/run_top.py``. At seed 1 they took 140,674,
27,752 and 18,783 cycles and 25, 10 and 17 processor seconds. All three also
pass in Verilator at seed 1, run through ``dv/scripts/vl_sim.py`` with the
model build as ``make coverage`` runs them, in about 38, 6 and 6 s of
simulation after the build.

reg_map_enable_strobe and reg_map_one_at_a_time failed on the RTL of the
first release candidate, in both simulators, and e2e_axi_exokay_read and
e2e_axi_exokay_recon with them. A write to ENABLE without the strobe of lane
0 cleared ENABLE and stopped the stream. The slave took one more write while
an earlier write's response was held by BREADY low, and one more read while
read data was held by RREADY low, against the interface note's rule of one
write and one read at a time. One source read answered EXOKAY stopped the
encoder with no record (the fetch unit dropped the beat's data and raised no
error), and a reconstruction write answered EXOKAY ended its frame
BUS_ERROR. We fixed all four in the RTL. ENABLE is written only when lane 0
is strobed, AWREADY and WREADY stay low while BVALID is high and ARREADY
while RVALID is high, and the fetch and deblocking units take only bit 1 of
a response as an error, as the output DMA already did. After the fix the
four tests pass in the simulator at seed 1, and the unit tests of control
(with ctrl_single), fetch (with fetch_intra) and deblocking pass.

To show that the checks can fail, we changed the expected value of twenty of
them for one run of reg_map_fields and reg_map_handshake, and that of the
AWPROT and ARPROT case for another, and restored the file after each (an
idle read latency of 7, an inverted lane merge, a wrong value after an
unaligned write, OKAY expected for unmapped, read-only, misaligned-push,
pending-commit and abort-time writes, and wrong values for IRQ_STATUS, CMD,
CPL_POP, RING_RD_PTR, CPL_HEAD, the held accesses, the split write, the port
opening and CFG_SKIP under AWPROT). Each change made its own check fail. The
check that a read answered before its write is taken gives the old value did
not fire at first, because no read had been answered that early, so the read
was moved up to 10 cycles ahead of the write instead of 4, after which it
fired 8 times.

The e2e_geom tests take frame size, cropping, slice limits, QP and the IDR
rules to the ends of what the configuration allows (interface note, sections
Configuration and Frame type). Every frame they code is compared with the
model and goes through the stream and header checks, so it is decoded by
ffmpeg and compared sample by sample with the reconstruction, ffprobe must
report Constrained Baseline, and its SPS must carry the size and cropping of
its job. The clips of one macroblock row and one column (testsrc_1920x32 and
testsrc_16x1920) and the two binary noise clips have recipes of their own in
``dv/tests/cases``.

We ran the ten tests at seed 1 with the simulator of ``make top``
(``run_top.py --test``), and each passed in 16 to 71 processor seconds.
e2e_geom_resize, e2e_geom_idr_period and e2e_geom_slices also passed at
seeds 2 and 3. In Verilator, built by ``vl_sim.py`` with coverage and the
model as ``make coverage`` builds it, all ten passed at seed 1 in 4 to 162
processor seconds each, not counting the build.

The checks were shown to fail on a copy of the tests with one expectation
changed at a time: RESULT 0 for width 1922, a P frame after the change of
LEVEL_IDC alone, an OVERSIZE count of 2 for the noise macroblock, an IDR
after the dropped frame of e2e_geom_idr_period, AVG_QP 50 with QP_MIN and
QP_MAX at 51, three P frames ending in a slice of the last macroblock, and
CFG_SIZE at the old size after the stream reset. None of the tests found a
fault in the design. What they leave out is listed under Known issues.

The e2e_edge tests take the completion record through frame slots that are
freed by errors and stops and taken again at once by other streams, and the
macroblock QP to the ends of its range (interface note, sections Completion
record, Abort, Bus error and Requests that meet, and algorithms note,
section Rate control). In the slot tests every record is read by the test
itself, so besides the scoreboard's checks a record other than DONE must
report no offset, QP or oversize count, and stream s numbers its jobs from
1,000 (s + 1), so that a record shown on the wrong stream page cannot match.
e2e_edge_slots_reuse walks five streams through ten endings each (DONE, a
source read error with a job queued behind it, a reconstruction write error,
an abort, and an error followed by an abort), in an order in which every
ending follows every other one on some stream, beside a stream whose every
frame overflows a 64-byte ring and a stream coding P frames, so the slot
table is full most of the time. e2e_edge_handover holds ARREADY low until
four frames hold the four slots and a fifth waits, ends the first frame
OVERFLOW, BUS_ERROR, ABORTED or through a stream reset, and then ends the
frame that takes its slot DONE or in each of those four ways, twenty pairs
in all. It shows the handover at the ports, because the three long frames
still read IN_FLIGHT when the waiting frame is dispatched. e2e_edge_qp codes
eight streams with CBR and MB_RC against budgets of 64 bits and of 2^24 - 1
bits a frame, with QP, QP_MIN and QP_MAX at 0 and 51 or just inside, DQP_MAX
0, 1 and 7, MB_RC without CBR, and I_QP_OFFSET at -32 and 31. Its streams
are decoded again by ``dv/scripts/check_mb_qp.py``, which reads every
macroblock QP from ffmpeg's debug print and requires it to lie in the job's
range, to step at most DQP_MAX from its predictor (the slice QP at the slice
start), to stay at the slice QP without macroblock rate control, and to give
the record's AVG_QP. The runner calls it for tests whose entry sets
``mb_qp``. e2e_edge_qp_commit commits QP fields just past their limits,
alone and with a later check failing too, which must report RESULT 3, and
seven configurations at the limits, each of which must be accepted and code
its IDR at the frame QP of the algorithms note.

All four pass at seeds 1, 2 and 3 with the simulator of ``make top``
(``run_top.py --test``, with the model), each run alone in 13 to 69
processor seconds on the loaded machine. At seed 1 they took 164,484
(e2e_edge_slots_reuse), 387,810 (e2e_edge_handover), 228,784 (e2e_edge_qp)
and 8,094 cycles (e2e_edge_qp_commit). In Verilator the four pass at seed
1 with the model, each run with ``run_top.py --test`` and ``vl_sim.py``
without coverage. e2e_edge_qp_commit ran first and made the build, which
took 68 minutes on the loaded machine, and the other three then took 29 to
65 processor seconds each. They have not run in a coverage build. We
showed the checks failing on a copy of the tests with expectations changed:
RESULT 0 for QP_MIN 52, AVG_QP 0 for constant QP 51 over QP_MAX 0, an error
event expected from an accepted commit, AVG_QP 50 at constant QP 51, ABORTED
for a write error, two error events for one stop and a CNT_ERROR one higher.
The macroblock QP check failed on a copy of a run's output with DQP_MAX 6
for a stream that stepped by 7, QP_MIN 46 for a stream that reached 45, an
AVG_QP one higher, macroblock rate control marked off for a stream whose QP
moved, a stream marked as moving whose QP did not, and the list of streams
missing. On a copy of e2e_edge_handover that dispatched the long frames
first and left ARREADY free, the handover check failed in all of its twelve
pairs, because the short frame then waited behind the long ones in the
pipeline.

e2e_edge_error_abort writes ABORT 0 to 1,500 cycles after the encoder has
taken an error response of its frame, or writes none, and requires the
frame to end BUS_ERROR with one error event and nothing of the frame read
or written from 100 cycles after the response. e2e_edge_slots is
e2e_edge_slots_reuse with the frame of each error followed by an abort held
to BUS_ERROR. Both failed while a reconstruction write error did not kill
its frame and the slot table took no error report of a killed slot. Since
every unit reports its error responses to the slot table (architecture
note, section Kill), both pass at seeds 1, 2 and 3, each run alone with
``run_top.py --test`` in 14 to 28 processor seconds, and they are in the
regression suite. At each seed all 14 frames of e2e_edge_error_abort ended
BUS_ERROR with one error event each, and all 10 error-and-abort frames of
e2e_edge_slots ended BUS_ERROR and raised the error event. STOP_CAUSE read ABORTED where the abort came after the
bus-error stop had ended (see Known issues).

Bus errors against stops
~~~~~~~~~~~~~~~~~~~~~~~~

The e2e_error tests hold the design to the rules of the interface note for
an error response that meets an abort, a stream reset or a block reset
(sections Bus error, Reset, Interrupt and Requests that meet). A job's
buffers tell which stream an access belongs to, and a stream has one frame
in flight, so the testbench knows the frame of every error response that the
encoder takes.

The memory model can keep a planted error response back until it is due and
first of its ID, so that a test can place it against its own register write.
The response is then given a set number of cycles after the ABORT or RESET
write is taken, or the write follows it by a set number of cycles. In the
second case the stream's other responses are held until the write is
answered, so that the bus-error stop is still draining when the write takes
effect. The cycles from the write to the error response are measured at the
ports and printed. Unheld errors meet a stop written at a random time after
the frame's first source read, so the stop can also come before the access
with the error is issued.

After each error the test requires:

* BUS_ERROR for a frame that took an error response, DONE for a frame with
  neither an error response nor a stop, and DONE or ABORTED for one with a
  stop only,
* CANCELLED for every job queued behind a killed frame,
* one error event when the frame ended BUS_ERROR and none otherwise,
  counted by the interrupt service until 300 cycles after the last record,
  and none for a stream without errors,
* STOP_CAUSE BUS_ERROR when the frame ended BUS_ERROR and ABORTED otherwise,
* REF invalid and CMD clear, and after a stream reset the counters and both
  ring pointers at 0 and a pending commit dropped, otherwise RING_WR_PTR
  unchanged and CNT_ERROR counting the BUS_ERROR and ABORTED records since
  the last reset.

A stop write takes effect by its response. An abort or reset taken after a
bus-error stop has ended stops a stopped stream and gives ABORTED. The test
expects BUS_ERROR when the error response came after the write's response or
a transaction of the stream was still outstanding then, and ABORTED when
every record of the error was taken before the write. In between the ports
cannot tell the order, and either cause is accepted and counted. The stream
is then enabled again, and the scoreboard requires its next DONE frame to be
an IDR and compares it with the model.

The error bound (``gv_error_bound.svh``) runs in every top-level run and acts
in every run that takes an error response. From the cycle E of the handshake
of an R beat or B response with SLVERR or DECERR, an ARVALID or AWVALID for a
buffer of the same stream that was not already waiting for its ready is a
fault from cycle E + 9 on. The window closes when the frame's BUS_ERROR or
ABORTED record has been taken, when the stream holds no job, or at a block
reset. The tests enable a stopped stream only after every record of the stop
has been taken, so no later frame falls into a window. The data beats of an
accepted write address are checked by the memory model (WLAST, beats left
over) and by the final check of the e2e_error tests that no write burst
waits for data.

e2e_error_random runs four error streams side by side. Stream 3 uses CBR,
so that the model comparison shows the rate control cleared by each stream
reset and kept by each abort. Two more streams code P frames throughout, and
every one of their frames must end DONE, except those a block reset drops.
Each block reset is checked against the reset values of IRQ_STATUS and of
every stream's STATUS, REF, CPL_HEAD, counters and ring pointers, and no burst
may follow it before the next push.

On the RTL of the release the six tests failed in the ways the known faults
predict, which shows that they can fail (seed 1, ``run_top.py --test`` with
the simulator of ``make top``). Frames that took an error response ended
ABORTED when an abort or reset met them, 23 of the 56 errors of
e2e_error_random and of e2e_error_random_2 each, 11 of the 21 of
e2e_error_reset, 5 of the 10 of e2e_error_abort_next (every reconstruction
write error) and 3 of the 5 of e2e_error_ring. Reconstruction and ring
write errors did not kill their frame, and the error bound reported 51,
53, 115, 3 and 1 new addresses of killed frames in these five tests, up to
5,616 cycles after the response. e2e_error_last_write passed there while its stops followed the
error, and failed 4 times when the stop was taken 20 cycles before the
last write response. To show the remaining checks failing, we changed
eight expected values on a copy of the test file (STOP_CAUSE, the error
event count, CANCELLED, the counters and ring pointers after a stream
reset, RING_WR_PTR, CFG_STATUS, CNT_ERROR and the BUS_ERROR status), and
each changed check failed in e2e_error_last_write and e2e_error_reset.

With the kill on an error response and the engine's fixed rotation merged,
all six pass at their seeds, in 14 to 35 processor seconds each on the
loaded machine. e2e_error_random took 252,827 cycles, with 56 errors, 54
of them taken, 4 block resets and 161 records, and e2e_error_random_2 took
325,236 cycles. The latest new address of a killed frame came 2 cycles
after its error response. e2e_error_abort_next took the ABORT 1 to 5
cycles after the error response, and e2e_error_reset took the error
response 1 to 3 cycles after the CMD.RESET in 6 of its 21 errors. With the
merged RTL e2e_bus_error, e2e_axi_error_ids, e2e_jobs_records,
e2e_jobs_states, e2e_status16, e2e_edge_slots_reuse, e2e_edge_error_abort
and e2e_edge_slots pass with the error bound on.

Unit tests
----------

Each unit testbench in ``dv/unit`` drives one unit from a random start state,
most of them with the unit's bound checkers, and takes its expected values
from a C model in the same folder, from the reference model through DPI-C or
from checks written from the interface and algorithm notes. ``make unit`` runs
every testbench once and the variants below, and a run passes only when the
simulator exits 0 and prints the ``PASS`` line of its testbench.

===========================================  =========  ====================================
Variant                                      Testbench  Change
===========================================  =========  ====================================
fetch_intra, md_intra                        fetch, md  the inter path left out
md_kill_chroma, md_kill_i4, md_kill_inter    md         the first macroblock after reset
                                                        killed in its chroma levels, an
                                                        Intra 4x4 trial or its first FME
                                                        candidate, where md kills it in
                                                        its Intra 16x16 levels
ctrl_single                                  ctrl       one stream
bsw_worst, bsw_worst_cavlc, bsw_worst_dense  bsw        99 worst I_PCM, CAVLC or fully coded
                                                        macroblocks back to back
bsw_worst_mix                                bsw        an IDR frame, then six P frames of
                                                        99 mixed macroblocks back to back
ram_macro                                    ram        the wrappers built as macro grids
===========================================  =========  ====================================

The deblocking, output DMA and fetch testbenches answer reads or writes
with SLVERR or DECERR on a live frame and on a frame already killed with
responses still owed. They require the unit's error report in the cycle
after every such response (after the first of a frame in the fetch unit),
with the response's slot, and no address of a killed slot presented from
the cycle after the kill is seen. In the live cases the testbench kills the
slot one cycle after the report, as the slot table does. The deblocking and
output DMA testbenches also grant the write address late at random, so
that an address of a killed frame is taken back before the arbiter presents
it, and the arbiter testbench takes addresses back at random while the
grant is low and requires that none of them reaches the port. The control
testbench gives each unit's report on a live slot and on a slot that an
abort is draining, and a report before and after a stream reset. Each frame
must end BUS_ERROR with one error event and STOP_CAUSE BUS_ERROR, an abort
written meanwhile must have no effect, and a stream reset must still clear
the counters and ring pointers.

The rate control testbench takes the expected frame QP, plan ``T'`` and
every macroblock QP from the reference model through DPI-C. Each frame is
dispatched as the control unit does it, its macroblocks report bits and the
QP mode decision would code (bounded by DQP_MAX around QP_pred, skips at
QP_pred), and the update follows unless the frame is dropped. The bits
follow a content cost that halves every six QP steps, so the loop closes as
in the encoder. The cases cover constant QP with the clips, the first I and
P frames of a CBR stream, the plan bound, empty and largest updates, 2,000
random dispatches, updates and clears over 16 streams, the QP clamps, a
budget exhausted early and one left half unspent, content at 0.25, 0.4, 2.5
and 4 times the model (DR-9), a nearly free last row that becomes expensive
(DR-10), N of 1 to 8,160 macroblocks, an IDR, a retarget, a resize, a
dropped frame, a stream reset, MB_RC without CBR and the reverse, two and
four interleaved slots, and a block reset in the middle of an update.
For the DR-9 and DR-10 cases the testbench asserts the landing bounds of
the algorithms note (section Rate control, Landing after a content jump) on
the frame's macroblock bits over its plan. It takes ``m`` at the frame QP
and counts the slice starts that its model of mode decision drew.

Two more cases come from misses of the law on the unseen clips, with the
numbers taken from the reference model's per-macroblock log (``-D``) of the
runs under the law of release 1.0:

* Bars. Each row costs what it cost in rate_bars_retarget, scaled to the
  frame QP, with frame 58 (QP 28) as the three frames that teach the
  profile and frame 59 (QP 27) as the frame under test. Rows 0 to 6 are
  skipped in all of them, and the automaton's rows lie below. Nothing is
  spent over the skipped rows, so only the budget term may move the QP
  there, and it takes 139 of 600 ``RT`` of the plan as 2 QP steps, 3 with
  the rounding of ``L``. The first macroblock of row 7 must be requested at
  no less than the frame QP less 3, and the frame's macroblock bits must
  land within 10% of its plan.
* Carpet. A macroblock costs 25 bits at or above the QP it last had and 1.5
  times more for every QP step below it, which is how rate_sierpinski_720p
  spent its bits at frames 12 to 23 (about 45, 62, 95 and 130 bits one to
  four steps below). The stream runs 24 frames of 22x18 macroblocks at 64
  bits a macroblock, and every frame from the eleventh whose frame QP is
  above QP_MIN must land within 10% of its plan.

A case named in the testbench's list of known bounds prints its miss as a
known issue instead of failing. The list holds the carpet's two bounds
(see Known issues).
``make model`` checks the primitives, the frame and macroblock laws worked
by hand and the profile rules, and decodes its streams with ffmpeg. The
top-level tests compare every macroblock's reported bits, coded QP and
rate-control request with the model through a monitor on gv_rc's report
port.

The CABAC coder testbench drives gv_bsw_cabac alone and decodes its
output with an arithmetic decoder of its own, written from section 9.3.3.2
of the standard with its own copy of the state tables. Every bin must
decode as sent, every flush must end where the decoder's terminate bin ends,
and the stream must equal bit for bit that of an encoder model written from
section 9.3.4.2. The testbench reads m and n from the data file that the
RTL table is generated from, and after each slice start it compares all 276
contexts with the initialization formula, for the four tables at QP 0, 1,
17, 26, 38, 51 and 63.

The stimulus holds:

* runs of 16 MPS bins, of 16 LPS bins and of mixed bins on one context,
  alternating contexts, and single bins back to back on one context,
* pairs on one context and on two, back to back on the two contexts that
  the step ahead writes (in the same and in swapped order), after context
  entries on the same contexts, and drawn from a pool of three contexts,
* levels of blocks of every category, with the contexts of clause
  9.3.3.1.3 from the levels coded so far: tails of the sign and up to 15
  more bypass bins, signs in a bypass entry of their own, prefixes longer
  than the entry that go on as a context entry with the suffix and sign
  after them, levels whose two contexts are the same, and levels after
  pairs on their own contexts,
* level entries whose bins are LPS after runs of about 30 outstanding bits,
  so that a transfer cannot take the run and the 16-bin tail together (at
  least 20 such split transfers, 47 at seed 1),
* quads on one context, on four, in each of the 15 patterns of repeated
  contexts among four bins, mixed with context entries, pairs and levels on
  the same three contexts, and drawn from pools of two to five contexts,
* bypass runs, terminate bins of 0, flushes inside a slice, and 24 slices
  at random QPs over the four tables with random entries of every kind,
  gaps and backpressure. The last 12 slices send ctxIdx 276 to 511 with
  their bypass and terminate entries, which do not use them, and every
  read port of the context memory must then read 0.

The encoder model steers bypass bins to keep bits outstanding (over 300 at
seed 1), and a model of the coder's codILow window steers context steps to
the two rare carries into a pending bit, after a run of outstanding ones and
with none, in blocks of 100 steps that each start a slice at a random QP and
table. The run fails when a count of checks, outstanding bits, carries or
split transfers falls below its floor. With no gaps and no backpressure it
measures 150 runs of 13 context bins, 100 of 16, 150 bypass runs of 16 bins,
300 single bins on one and on alternating contexts, 300 pairs on one
context and on two that the step ahead writes, 300 levels with tails of up
to 7 bins, and 300 quads on one context and on three, and each must take
exactly the cycles of the throughput rule (architecture note, section CABAC
coder).

The bound checker ``gv_bsw_cabac_chk`` holds both handshakes, the entry
kinds, the ctxIdx of every bin an entry codes below 276, at most four bins
in a quad and four prefix bins in a level, a level tail of at most 16 bins
and only after a last prefix bin of 0, transfers of 1 to 63 bits, codIRange
in 256 to 510, the outstanding count below 65,472, a carry only into a
pending zero, states up to 62 and no two write ports on one context, no
write during the initialization, a slice start before any other entry and
then only after a flush, ``busy`` (an idle coder sends nothing and stays
idle until it takes an entry), and the count of bins taken against the bins
coded. The testbench also requires the coder to be idle after reset.
In Verilator the test reaches 314 of the coder's 316 lines and 392 of its
395 branches (``make coverage_cabac``, also reported by ``make coverage``).
The points missed are pStateIdx 63 of the two tables and the shift of 7
that only its rLPS of 2 needs. The test passed at seeds 1 to 40 in the
simulator and at seed 1 in Verilator.

The CABAC binarizer testbench (``make build/unit/cabacbins.ok``) feeds
gv_bsw_cabac_bins the records and levels of macroblocks that the reference
model coded with CABAC, and the binarizer drives the CABAC coder, whose
entry port holds it back as the writer will (the coder's output is taken
with random backpressure). Through DPI-C the model gives each macroblock's
record fields, levels, class signatures and counts, ``W`` and the writer's
entries in syntax order. A hook in the model's bin sink reports the entries
of its writer, and it does not change what the model codes. Every entry
must equal the model's in kind, class, contexts, bins, counts and tail,
with a slice start before the first macroblock of each slice, and every
macroblock's twelve signatures, 36 counts and ``W`` must equal the model's.
The clips are thirteen runs of small frames at QPs 0 to 36 with
cabac_init_idc 0 to 2, slice limits of 120 to 300 bytes and widths of 1 to
8 macroblocks, among them noise (for I_PCM), flat tiles of high contrast
(for levels whose bypass run needs two entries) and two runs under
macroblock rate control with DQP_MAX 7 (for mb_qp_delta runs). At seed 1
they give 627 macroblocks of every kind (48 P_Skip, 100 I_PCM), 144
slices and 94,710 entries. The run
fails on a model writer mismatch, when a macroblock kind, a split bypass
run, an mvd suffix, a level context run or an mb_qp_delta run never came, when fewer than 10
slices were coded, when a count of checks is 0, after 20 errors, at a
watchdog of 5,000 cycles without progress and at a limit of one million
cycles. The bound checker ``gv_bsw_cabac_bins_chk`` holds the handshake,
the entry kinds and ranges, one entry a cycle within a macroblock while
the coder takes them, ``W`` at most 640, the signatures three cycles
after the last entry and no entry taken in the 23 cycles after a slice
start, while the binarizer's own contexts are initialized. The test measures 3 to 4 cycles from a record to
its first entry (3 when the coder takes the previous macroblock's last
entry at once) and 1 to 2 cycles from the last entry taken of one
macroblock to the first entry of the next when the record was waiting. It passed at
seeds 1 to 3 in the simulator and at seed 1 in Verilator, where it reaches
630 of the 634 lines and 577 of the 584 branches of the binarizer with the
context memory it holds (``make coverage_cabacbins``, also reported by ``make
coverage``). It does not compare the coder's bits with the model's slice
data, and the binarizer is not yet in gv_bsw (see Known issues).

The CABAC rate lane testbench (``dv/unit/cabacrate``) drives gv_rate_cabac
alone and compares every result with the reference model's estimator,
which a DPI-C entry point runs on the same block from the same states
(``gvm_dpi_cabac_block``, a wrapper of the model's own residual coding in
estimate mode). Each result is checked in full: ``R8``, the 44 slot states,
the signature, the context-coded and bypass bins, the entries and the tag.
The blocks cover every category in eight styles (all zero, held, one level,
sixteen levels of 15 and more whose prefixes reach 14 bins and take a
bypass suffix, trailing ones, large negative levels down to -32768, sparse
and dense), with random values in the entries that the category does not
use. They start from random states (some at 0 and 62) and from the slice
initialization at random QPs and tables, which a second entry point takes
from the model. Runs of 2 to 17 blocks on one category are sent on every
cycle with ``s_chain``, 20 chained blocks follow held blocks and a pause
in which the lane is idle, 80 blocks go back through ``m_states`` as MD will
send them, and each of these takes ``c + 7`` cycles from being taken to its
result (architecture note, section CABAC rate lane). 3,000 random blocks
follow. At seed 1 the test checks 4,282 blocks, and it fails when a style
of a category, the chained, held and returned runs, the latency or the
heavy blocks fall below their counts. It passed at seeds 1 to 20 in the
simulator and at seed 1 in Verilator. Seed 3 first found a fault: a held
block let the count of levels wrap, and a chained block taken into the
idle lane then took a level's state update that was never coded. The
count is now held at zero, and the held-then-chained case was added, which
fails on the old RTL at seed 1. The bound checker ``gv_rate_cabac_chk``
holds the input handshake, the category, input and output states up to
62 on the category's slots, a held block all zero, a chained block of the
category before it, at most four bins a cycle in block order, states up
to 62 in the words of the signature, the counts against each other
(entries at least a quarter of the context-coded bins and at most all
bins, ``R8`` between 7 and 1,469 per context-coded bin plus 256 per bypass
bin), and at most 90 cycles without a result while a block is in the
lane.

CABAC in the reference model
----------------------------

CABAC exists in the reference model and in the algorithms note (section
CABAC entropy coding). ``make model`` builds a second self-test,
gvm_cabac_selftest, and adds 17 CABAC cases to check_streams. The model
switches to CABAC with ``-E`` and takes cabac_init_idc from ``-C``.
``make model`` also requires the model's cost table and the one in the
algorithms note to equal the output of their generator.

The self-test checks:

* the 128 entries of the cost table against the formula, worked again with
  the C library,
* context initialization for the I table and all three P tables at eight
  QPs from 0 to 51 against clause 9.3.1.1 worked in the test, which tables
  have entries, and six (m, n) pairs typed again from the standard,
* the arithmetic encoder against a decoder written from clause 9.3.3.2
  in the test, over 30,000 random context-coded, bypass and terminate bins
  with a flush, raw bytes and a restart in the middle, including the bit
  position after each flush,
* an Intra 4x4 macroblock whose 8x8 blocks are zero, nonzero, zero, zero,
  then all zero, then two mixed ones (DR-26). The bins costed in decision
  order with the pending flags equal the bins of the syntax order in cost,
  signature, count and final states, and the luma bin count equals an
  independent count. Flags coded at once give four more bins and another
  signature.
* a block of sixteen levels of 15 and more, whose context-coded and bypass
  bins equal independent counts and whose writer cycles equal hand counts
  under R4 (89) and rule base, and a P_L0_16x16 macroblock of sixteen
  blocks of levels of 15 with 4,080 luma bins and 1,436 cycles under R4,
  equal to a hand count and over the bin bound (DR-29),
* sub_mb_type and mvd bins, with components from 0 to 2,047 and the
  Exp-Golomb suffix, against independent counts,
* encodes of a moving pattern at QP 14, 29 and 44 with each table, where
  some vector difference takes the suffix and the bin bound refuses some
  candidate, and two slice-limited runs (DR-28): noise at QP 4 and a clip
  of one 4x4 tile repeated at QP 22, whose slices need 838 cabac_zero_words.
  In every frame the writer's bins equal the estimator's in every class of
  every macroblock, every slice meets the bin rule with no word too many,
  no slice of several macroblocks exceeds the limit, and no macroblock
  exceeds the bin bound or 3,200 bits,
* the writer's check itself: the records of a frame written again pass,
  and a record changed after the decision (one Intra 4x4 mode, or one
  level) fails,
* the study rules of the bin bound (DR-31). Four blocks and two
  macroblocks have hand-counted writer cycles under every rule, among
  them a macroblock of sixteen full luma blocks of 1, with 1,025 cycles
  under rule base and 412 under R4. Three frames under each rule,
  two of a pattern and one of noise at QP 22, pass the writer check, which
  also recounts each macroblock's cycles in syntax order and fails on a
  count changed after the decision. Only rule none lets a macroblock past
  the budget, and the bound forces I_PCM on the noise frame under rule
  base but not under rule none,
* the configuration checks, the Constrained Baseline SPS of a CAVLC
  stream that sets cabac_init_idc, and two CABAC frames through the DPI-C
  entry points against the C interface, both under the default rule R4.

check_streams decodes each CABAC case with ffmpeg and requires every
frame to equal the model's reconstruction, ffprobe to report Main, and the
slice headers to carry the configured cabac_init_idc. The cases cover QCIF
at QP 0 to 40, 320x240 at QP 26 and 34, all three tables, slice limits,
noise, I_PCM in every frame at QP 0, I_PCM beside coded intra macroblocks
at QP 30 (DR-27), cabac_zero_words on the tile clip and on noise at QP 24,
the exhaustive mode, cropping with deblocking offsets and chroma QP offset,
intra-only, and CBR with MB_RC. Every case codes under the default rule
R4 except the DR-27 case, cabac_pcm_q30, which codes under rule base
because R4 forces no I_PCM in its clip. In every case the model's own
writer compares each macroblock's class signatures and counts with the
estimator's, and the model fails on a mismatch. The CAVLC cases pass as
before. We also compared the CAVLC streams of nine option sets on the QCIF
testsrc and noise clips with those of the model before CABAC, and they
were equal byte for byte. The 29 CAVLC streams of check_streams under the
default rule R4 were also equal byte for byte to those under rule base.
``make model`` repeats neither comparison.

Real minus estimated slice data bits, from the first bit after
cabac_alignment_one_bit to the stop bit:

.. list-table::
   :header-rows: 1

   * - Run (``make model``)
     - Slices
     - Mean
     - Worst
   * - check_streams, CABAC cases
     - 174
     - -6.79
     - +143
   * - gvm_cabac_selftest
     - 98
     - -0.99
     - +130

A positive difference is a slice that came out longer than its estimate.

With the CABAC tests ``make model`` took 51 to 60 s wall and about 40
processor seconds on one job of a shared machine, against 32 s and 27 s
just before them, so the CI times above are low for this step. The bin
rule cases of gvm_cabac_selftest add about 1.5 s, and ``make model`` took
61 and 66 s wall with them on a machine shared with other builds.

These tests do not show:

* that two derivations agree. In the model the estimator and the writer
  share the binarization and context selection code, and only the Intra
  4x4 modes and luma residual are costed on a separate path. The class
  check there covers the state flow (committed set, candidate copies,
  slice restarts, I_PCM restarts) and decision against syntax order. The
  binarizations, the context selection and the (m, n) values are checked
  by ffmpeg decoding, and only for the contexts and QPs the cases reach.
* that the slice fit's arithmetic coder margin always holds. It rests on
  the measured differences above, not on a bound.
* the writer's cycles. The bin bound is the model's count of R4 entries.
  The coder's rate of one entry a cycle is measured in its unit test, but
  no binarizer exists to code a macroblock against the count.
* a picture larger than 320x240, or a dropped or repeated frame. The
  DPI-C path is run from C only, and tb_gvm_dpi sets no entropy field.


Cover points
------------

The covergroups are sampled in the testbench classes below, and the cover
properties sit in bound checkers in ``rtl/chk``. ``make coverage`` reads
both from the coverage data of the Verilator runs of the regression suite
and prints every bin and property with its hit count.

============================  ====================================================
Covergroup or checker         Points
============================  ====================================================
``gv_axi_mem.cg_read``        ARLEN 0, 3 and other, ARID 0 and 1, reads
                              outstanding 1 to 4, 5 to 12, 13 to 15 and 16, ID
                              crossed with outstanding
``gv_axi_mem.cg_write``       AWLEN 0, 3 and other, AWID 2 and 3, partial strobes,
                              ID crossed with partial
``gv_axi_mem.cg_event``       read data interleaved across IDs, read error, write
                              error, burst next to a 4 KB boundary, reset with
                              transactions pending
``gv_axil_master.cg_access``  read and write crossed with OKAY and SLVERR, global
                              page, stream page, other
``gv_scoreboard.cg_record``   each status crossed with IDR, P and no type, widths
                              crossed with type, each status crossed with each of
                              the 16 streams
``gv_scoreboard.cg_ring``     a DONE frame that ends before the ring end, exactly
                              at it, or wraps
``gv_venc_top_chk``           an abort while the killed slot is busy in fetch,
                              IME, FME, MD, the writer, deblocking or the output
                              DMA
``gv_ctrl_stream_chk``        a commit with no job held, with a job in flight
                              only, and with jobs queued
``gv_bsw_cover_chk``          I_PCM in an I and a P frame, a slice that ends
                              mid-row and one at a row end, a skip run that closes
                              a slice, an Intra 16x16 macroblock with coded AC
                              blocks in each coeff_token table, an escape-coded
                              level
``gv_md_ctx_chk``             left and top neighbours lost at the picture edge and
                              at a slice boundary, and both inside the slice
============================  ====================================================

The regression suite hits 230 of the 235 points at seed 1 (``make
coverage``). The other five cannot be reached under the interface note:

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - ``cg_record.x_status_type``: CANCELLED and CONFIG_ERROR with an IDR
       or a P type (four bins)
     - these records carry no frame type (interface note, section
       Completion record)
   * - ``cg_write.x_id_partial``: a reconstruction write with a partial
       strobe
     - the reconstruction is written with full strobes (interface note,
       section AXI master)

Line and branch coverage
------------------------

``make coverage`` runs the unit tests, their variants and the regression
suite again in Verilator with ``--coverage-line --coverage-user``.
``dv/scripts/coverage.py`` merges the data of each build, writes annotated
sources into ``build/coverage/report`` and fails when a build is below 90% of
lines or of branches, when a data file is missing, or when a file with a
procedural block has no points. The self-test's data is not counted. The
CABAC coder, which no build holds yet, counts as a build of its own with
the data of its unit test alone. The
runner builds the three testbenches before any test starts, each under a
limit of three hours, so that a test's limit of one hour does not count
the wait for the build it shares with the others, which on a loaded
machine once took over an hour and failed eight tests on their limit.

A point counts as hit when any instance of its source line reached it. A
branch is an arm of an ``if``, ``else`` or ``case`` item, the implicit arm of
an ``if`` without ``else``, or an operand of ``?:``. Files made only of
continuous assignments and instances (``gv_intra.v``, ``gv_intra4_avail.v``,
``gv_rate.v`` and ``gv_venc_top.v``) carry no points and are named but not
counted. Testbench and checker sources are left out by
``dv/scripts/coverage.vlt``, which keeps their cover points.

Each top-level test counts toward the build it names and no other. A unit
run counts toward a build where the unit is elaborated with the run's
parameters: the default build takes every unit test but the control unit's,
the intra-only build takes the units it contains with fetch and MD in their
intra variants, and the single-stream build takes the units without a
stream-count parameter and the control unit's single-stream variant.

.. table:: Coverage per build (``make coverage``, seed 1)

   =============  ===============================  ======================  ======================
   Build          Top-level runs                   Lines                   Branches
   =============  ===============================  ======================  ======================
   default        72 tests                         4,952 of 4,983 (99.4%)  4,379 of 4,430 (98.8%)
   intra-only     reconf_intra, reconf_intra_2,    4,071 of 4,152 (98.0%)  3,701 of 3,843 (96.3%)
                  e2e_intra_status
   single-stream  reconf_single,                   4,904 of 4,983 (98.4%)  4,308 of 4,430 (97.2%)
                  e2e_push_uncommitted_single,
                  reg_map_fields_single
   =============  ===============================  ======================  ======================

All three builds were measured on the final RTL by one ``make signoff``
run (``JOBS=6``) from a clean clone, with the suite as it stood before the
e2e_edge tests were added, so those four tests are not counted. ``make
coverage`` first built the three testbenches in Verilator, which took 68
to 71 minutes each beside other jobs, and then ran the unit runs and the
78 top-level runs, all of which passed. The step took 97 minutes and 18,004
processor seconds, and every build passed the 90% floor. Over the three
builds, 230 of the 235 cover points are hit, and the five missed ones are
the unreachable points listed above. On the first candidate, without the
tests added since, the default build had 99.3% of lines and 98.6% of
branches and the single-stream build 98.3% and 97.0%.

Every build passed the 90% floor. In the single-stream build ODMA and rate
control are reached by reconf_single alone, since their unit tests set a
stream count of their own (``gv_rc_mb.v`` 46.8% of lines). In the intra-only
build the inter-path statements of MD that no generate branch removes count
as missed. The annotated sources show each missed line.

.. list-table:: Exclusions
   :header-rows: 1

   * - Code
     - Reason
   * - ``default`` arms of the case tables in ``gv_dbf_tab.v``,
       ``gv_dbf_cqp.v``, ``gv_me_lambda.v`` and ``gv_md_qp.v`` (10 arms)
     - the selector is a QP or an index clipped to 0..51, so 52 to 63 never
       occur. ``tb_tables`` checks every entry from 0 to 51 against the
       algorithm note and ITU-T H.264 Tables 8-15 to 8-17

Requirements
------------

.. list-table::
   :header-rows: 1

   * - Requirement
     - Checked by
   * - Streams that ffmpeg decodes equal to the reconstruction, reported as
       Constrained Baseline
     - stream check of every test
   * - No reference frame drifts from the decoder's output
     - stream check of every test, reconf_random_1 (eight P frames in a
       chain at 176x144), e2e_abort_md (fifteen at 16x64)
   * - No ring write passes the host's read pointer
     - ring check of the memory model and the scoreboard's ring room check
       in every test, e2e_axi_ring_min, ``a_ring_room``
   * - No macroblock mixes old and new configuration
     - e2e_resize, e2e_reconfig, the reconf tests and the header check
   * - Streams added, retargeted, forced to IDR, reset or aborted while
       others run
     - the reconf tests, e2e_idr_resize_midframe, e2e_stream_reset,
       e2e_abort_md
   * - Single-stream and intra-only builds
     - reconf_single, reconf_intra, reconf_intra_2, e2e_intra_status,
       e2e_push_uncommitted_single
   * - Burst rules, random latency and backpressure, error injection
     - memory model in every test, e2e_axi_harsh, e2e_bus_error,
       e2e_axi_edges, e2e_axi_ring_min, e2e_axi_exokay_ring,
       e2e_axi_error_ids, the error bound in every test, e2e_error_random,
       e2e_error_random_2, e2e_error_last_write, e2e_error_ring,
       e2e_error_reset, e2e_error_abort_next, e2e_axi_aw_with_w,
       e2e_axi_aw_with_w_streams4, e2e_axi_w_before_aw,
       e2e_axi_write_order_mix
   * - Reset in mid-traffic and an access in the first cycle after it
     - e2e_reset, e2e_reset_busy, e2e_reset_pending, e2e_reset_pulse1,
       e2e_reset_pulse2, e2e_reset_cut, the port rules in every test, and
       ``tb_gls_reset`` with pulses of one to three cycles
   * - No port accepts a transfer while the logic behind it is in reset
     - port rules in every test, e2e_reset_pending, e2e_reset_pulse1,
       e2e_reset_pulse2, e2e_reset_cut, ``gv_venc_top_chk``
   * - No result of an aborted macroblock reaches the next one
     - MD unit test, ``gv_md_drop_chk`` and ``gv_md_chk`` in every
       simulation
   * - A killed frame waits for no other frame
     - ``gv_ctrl_seq_chk`` in every simulation
   * - Heights not a multiple of 16, frame cropping
     - e2e_crop, e2e_idr_resize_midframe, the reconf tests

Design review cases
-------------------

=====  ===========================================  ========================================
Case   Test                                         State
=====  ===========================================  ========================================
DR-1   e2e_narrow                                   passes
DR-2   tp_1080p (``make throughput``)               passes (see Results)
DR-3   e2e_abort, e2e_abort_slices, e2e_abort_md,   passes (see Results)
       e2e_stream_reset, the reconf tests
DR-4   e2e_overflow, e2e_overflow_slices            passes
DR-5   e2e_resize                                   passes
DR-6   e2e_slices                                   passes, with the per-MB bit invariant
                                                    checked by the writer's checker
DR-7   e2e_slices                                   passes
DR-8   e2e_reconfig, the reconf tests               passes
R2-1   e2e_badcfg                                   passes
R2-2   e2e_ringchange                               passes
R2-3   e2e_qp0                                      passes, per-MB sizes from the model
R2-4   e2e_level31                                  passes, vectors counted by the model
R2-5   e2e_crop, source plane check in every test   passes
DR-9   rate_cut_noise (``make rate``), gv_rc unit   the unit cases match the model and meet
       cases at m of 0.25, 0.4, 2.5 and 4           their landing bounds, and rate_cut_noise
       (``make unit``)                              meets 10% (see Results)
DR-10  gv_rc unit case with a nearly free last row  matches the model and meets its landing
       that becomes expensive (``make unit``)       bound (see Results)
DR-11  reg_nocommit, e2e_push_uncommitted,          passes. Every job without a COMMIT
       e2e_push_uncommitted_single                  completes CONFIG_ERROR with no read or
                                                    write, then the stream encodes after its
                                                    COMMIT
DR-12  e2e_reset_pending, port rules in every test  passes, with the open register access
                                                    abandoned at each reset and no response
                                                    of an earlier transaction given after it
DR-13  ``.ci/run`` on 2 and 8 cores                 fits 75 minutes on 2 cores with the
                                                    mutants and proofs (see Continuous
                                                    integration)
DR-14  ``make rate-unseen-model``, and              runs, and misses 10% on three clips of
       rate_bars_retarget, rate_zoneplate_idr and   four (see Rate runs and Known issues),
       rate_life (``make rate-unseen``),            and the new runs miss on one clip of
       ``make rate-new-model``                      four
DR-15  gv_rc unit test (``make unit``) and the      passes, and the test bug is caught
       deliberate test bug (``make rate-bugs``)
DR-16  the self-test (``make top``)                 passes, each rule fires on its planted
                                                    violation and no other rule fires
DR-17  e2e_kill_queued                              passes in both simulators
DR-18  reconf_random_1                              reaches ``c_abort_odma`` at seed 1 with
                                                    the draws unchanged
DR-19  e2e_reset_pulse1, e2e_reset_pulse2,          pass, ``make gls_reset_rtl`` passes, and
       tb_gls_reset (``make gls_reset_rtl``),       the mutant rows are killed
       M59 to M63 (``make mutants``)
DR-20  control unit test (register latency with     the unit test passes within the bounds
       every stream busy), ``a_read_latency``,      (see Results), and the assertions hold
       ``a_write_latency`` and ``a_engine_order``   in it and in the top-level tests that
       in every simulation, e2e_reg_latency16,      use registers, jobs and rings.
       e2e_reg_worst                                e2e_reg_latency16 passes within them,
                                                    and e2e_reg_worst reaches the read bound
DR-21  ``make formal``                              commit atomicity and ring room proved,
                                                    job progress bounded only (see Known
                                                    issues)
DR-22  e2e_reg_burst16                              passes within the bounds (see Results)
DR-23  e2e_reset_cut                                passes at seeds 1 to 3, all eighteen
                                                    cases reached
DR-24  ``make formal``                              flight and latency bounds with reads
                                                    hold to their depths, both latency
                                                    bounds are reached, and the record
                                                    bound with reads and ENABLE toggles
                                                    is proved for one stream on the
                                                    engine harness (see Known issues)
DR-25  bsw_worst_mix (``make unit``)                misses the writer's stage budget with
                                                    680 cycles (see Known issues)
DR-26  gvm_cabac_selftest, pending flags            passes in the model, no RTL yet
       (``make model``)
DR-27  check_streams cabac_pcm_q30                  passes in the model, decoded equal,
       (``make model``)                             under rule base (see Known issues)
DR-28  gvm_cabac_selftest slice limit runs,         passes in the model, no RTL yet. The
       check_streams cabac_tiles_slices and         noise case cannot arise under the bin
       cabac_noise_q24 (``make model``)             bound (see Known issues)
DR-29  gvm_cabac_selftest heavy levels and          passes in the model, no RTL yet
       encodes (``make model``)
DR-30  writer check of every CABAC encode           passes in the model, no RTL yet
       (``make model``)
DR-31  gvm_cabac_selftest bin rule cases,           settled by R4 in the note and the
       check_streams CABAC cases (``make model``),  model. The cases pass, and forced
       ``make cabac-rules``                         I_PCM at QP 20 and below and on noise
                                                    remains (see Known issues)
DR-32  wrarb, dbf and odma unit tests (``make       pass, with addresses taken back in
       unit``), the error bound in every top-level  each. At the ports no new address of a
       run, e2e_error_random, e2e_error_random_2,   killed frame came later than 2 cycles
       e2e_error_ring and e2e_error_last_write      after its error response (see Bus
                                                    errors against stops)
DR-33  ``make formal`` (jobs progress_reads),       the record bound is proved for one
       control unit record case, e2e_reg_worst,     stream on the engine harness, and the
       e2e_reg_latency16, e2e_reg_burst16           tests pass within the note's bounds
DR-34  gv_rc unit case from the bars' macroblock    passes, and the bars frames 57 and 59
       bits (``make unit``), rate_bars_retarget     land within 10% in the model and the
       (``make rate-unseen``)                       simulator
DR-35  the four e2e_axi write-order tests,          pass, and end on the cycle watchdog on
       wrarb, odma and dbf unit tests (``make       the RTL before the change. The proofs
       unit``), ``make formal`` (wrarb prompt       pass, and e2e_axi_aw_with_w on the
       and progress), the default netlist           default netlist matches the RTL
DR-36  ``make pnr``, the port hold of every         positive in all twelve units (see
       unit at both corners                         Synthesis and layout)
DR-37  the e2e_kill_first tests, the md unit        pass. On the RTL before the change 11
       test and its kill variants, M119             of the 16 top-level tests and every md
                                                    unit run fail on ``a_nc``
DR-38  ``make rtl_unknown``, the ctrl unit test     pass. Before the change
                                                    e2e_error_random, e2e_error_random_2
                                                    and e2e_stream_reset fail from unknown
                                                    values on ``a_cpl_fields``
=====  ===========================================  ========================================

Results
-------

===================  ======================================  =================================  ======
Make target          Figure                                  Result                             Target
===================  ======================================  =================================  ======
``make throughput``  1080p P frame, throughput profile       619.5 cycles per MB (IDR 513.1)    720
``make throughput``  Sixteen 320x240 streams, one P frame    619.5 cycles per MB                720
                     each
``make top``         Longest abort or reset drain in the     832 cycles (reconf_random_2)       4,000
                     regression suite
``make top``         Worst register read and write latency   33 and 24 cycles                   37, 37
                     with sixteen streams busy
                     (e2e_reg_latency16)
``make top``         Worst register read and write latency   33 and 33 cycles                   37, 37
                     under bursts of records that need no
                     coding (e2e_reg_burst16)
``make top``         Longest register read and write         37 and 28 cycles                   37, 37
                     latency built at the ports
                     (e2e_reg_worst)
``make top``         Latest new address of a killed frame    2 cycles                           8
                     after its error response (error bound,
                     e2e_error_random)
``make unit``        Writer, worst I_PCM macroblock          590 cycles                         640
                     (bsw_worst)
``make unit``        Writer, worst CAVLC macroblock          549 cycles                         640
                     (bsw_worst_cavlc)
``make unit``        Writer, all 384 coefficients coded      538 cycles                         640
                     (bsw_worst_dense)
``make unit``        Writer, mixed macroblocks, one slice    661 cycles, missed (known issue)   640
                     (bsw_worst_mix)
``make unit``        Writer, mixed macroblocks, a slice      680 cycles, missed (known issue)   640
                     each (bsw_worst_mix)
``make unit``        Writer, mixed macroblocks at the I_PCM  654 cycles, missed (known issue)   640
                     rate, one slice (bsw_worst_mix)
``make unit``        Writer, mixed macroblocks at the I_PCM  673 cycles, missed (known issue)   640
                     rate, a slice each (bsw_worst_mix)
``make rate``        Frame size from frame 11, worst and     see Rate runs below                10%
                     mean, seen, unseen and new clips
``make pruning``     Pruned against exhaustive RDO, 42 clip  +2.40% (testsrc2, 352x288, QP 34)  3%
                     and QP pairs, worst
``make ci``          ``.ci/run`` from a clean clone on two   41 min 37 s, shared machine        75 min
                     cores, wall time
``make unit``        Register read and write latency with    35 and 33 cycles                   37, 37
                     16 streams busy, worst (ctrl)
===================  ======================================  =================================  ======

The writer variants send their worst macroblocks back to back with the
output never stalled, bsw_worst_mix in P frames after an IDR frame. A mixed
macroblock is P_8x8 at QP 0 with all 384 coefficients coded. Most of its
blocks are light, with the fewest bits that code every coefficient, and the
bits left under its limit go to four mvd pairs of 256 and 128 quarter
samples and to heavy luma blocks, with the most bits that a residual of
-255..255 gives and about eight escape-coded levels each. Every level comes
from the reference model's transform and quantizer, and the frames decode.
The block searches weigh distortion as mode decision does at QP 0, 16 bits
for each unit of SSD, and every block of the frames reconstructs exactly.

The first P frame has light blocks only. The next two hold the heavy blocks
first and last under 3,200 bits, and the fourth puts every macroblock in a
slice of its own. The last two keep macroblock_layer to 3,081 bits, the
least an I_PCM macroblock takes in its place, in one slice and in a slice
each. With no distortion their J is then no higher than that of I_PCM, so
mode decision keeps them over I_PCM. The testbench asserts both and lists
the budget misses as known, and it fails on any other miss.

In the register latency run of the control unit test, sixteen streams keep
their queues full with one-macroblock jobs, every fourth stream's jobs are
rejected, and the units' reports are held back until all four slots have
finished and then given together (18 times at seed 1). The host reads
STATUS and CPL_HEAD and pops records back to back, and writes IRQ_ENABLE
between its pushes and pops. A copy of the control unit with the engine
order from before the read turn gave a read of 536 cycles on the same run.

Every run of ``make rate``, ``make rate-unseen`` and ``make pruning`` on
the RTL of release 1.0 matched the model of release 1.0 on every frame it
compared.
``e2e_prune_clips``, ``prune_rotation1`` and ``prune_rotation2`` compare the
RTL's streams with the model's pruned streams at QCIF. The larger sizes of
the pruning figure are compared on the model alone.

Rate runs
~~~~~~~~~

Every run is 60 frames of CBR with MB_RC, DQP_MAX 4, QP 30 for the first
frame, QP_MIN 10, QP_MAX 48, BUCKET at 10 times TARGET and FULLNESS at 5
times TARGET. Every frame from the eleventh (frame 10, counting from 0) is
compared with 10% of its TARGET, the frames right after a retarget or an IDR
included. The tables give the worst frame and the deviation of the mean.

The runs fall into three groups. The seen runs are the four that the law's
constants were chosen on. The unseen runs were added with the constants
fixed, at 64 bits a macroblock. The new runs were added after them with a
TARGET from the rule below, and were committed with their TARGETs before any
run of a changed law. No constant has been chosen on an unseen or a new run.

The new runs take their TARGET from a rule. A TARGET is the geometric mean
of the sizes of the frames it covers from the eleventh on, coded by the
model at constant QP 30 with the run's IDR request, rounded down to a
multiple of 64 bits. The TARGET after a retarget takes QP 26 over the frames
from the retarget on. The mean is taken in the log domain because frame
sizes spread over octaves. On the cut clip, whose frames cost about 95,000
bits before the cut and 2,600 after it at QP 30, the plain mean would lie
above what the gradients cost at QP_MIN. The rule reads only constant-QP
runs, so it does not depend on the rate law. ``make rate-new-targets``
applies it again with the current model and fails when a TARGET of the run
table differs.

.. list-table::
   :header-rows: 1

   * - Run
     - Clip (recipe)
     - TARGET by the rule
   * - rate_perlin_retarget
     - Perlin clouds, 640x360 (``perlin_nhd_60``)
     - 10,368 bits, then 26,048 from frame 30
   * - rate_hald_idr
     - a rotating Hald CLUT, 320x240, IDR requested at frame 30 (``hald_rotate_qvga_60``)
     - 45,632 bits
   * - rate_checker_cut
     - a scrolling wavy checkerboard, cut at frame 30 to moving gradients without an IDR, 800x448
       (``checker_cut_gradients_800x448_60``)
     - 19,392 bits
   * - rate_spectrum_720p
     - a colour spectrum under a steady zoom, 1280x720, on the model alone (``spectrum_zoom_720p_60``)
     - 10,368 bits

``make rate-reach`` (``RATE_GROUP`` seen, unseen or new) codes each clip of
a group at constant QP_MIN and at constant QP_MAX with the run's IDR request
and lists the frames from the eleventh whose size at QP_MIN is under 90% of
their TARGET or whose size at QP_MAX is over 110% of it. Such a frame is a
first-order sign of a miss that the configuration forces, and no more than
that. A frame of a CBR run also pays for what the frames before it left in
the reference, which a constant-QP run does not have.

Results on the model
^^^^^^^^^^^^^^^^^^^^

The law of release 1.0 measured its model error against the whole row plan.
The current law measures it against the profile's share (algorithms note,
section Rate control, Macroblock QP). Both columns come from the model
alone.

.. list-table::
   :header-rows: 1

   * - Make target
     - Run
     - Group
     - Clip and TARGET
     - Release 1.0 law
     - Current law
   * - ``make rate-model``
     - rate_180k
     - seen
     - testsrc2 176x144, 6,000 bits
     - 7.6% and 2.0%
     - 8.3% and 2.0%
   * - ``make rate-model``
     - rate_240k
     - seen
     - the same at 8,000 bits
     - 7.0% and 2.4%
     - 6.9% and 2.5%
   * - ``make rate-model``
     - rate_retarget
     - seen
     - the same, 6,000 then 8,000 bits from frame 30
     - 7.6% and 1.6%
     - 6.7% and 2.1%
   * - ``make rate-model``
     - rate_cut_noise
     - seen
     - 320x240, mandelbrot, a cut to testsrc2 and a noise section, 16,000 bits
     - 9.6% and 0.1%
     - 8.2% and 0.1%
   * - ``make rate-unseen-model``
     - rate_bars_retarget
     - unseen
     - HD bars under a moving cellular automaton, 320x240, 19,200 then 14,400 bits from frame 30
     - 136.8% and 56.2%
     - 136.8% and 57.6%
   * - ``make rate-unseen-model``
     - rate_zoneplate_idr
     - unseen
     - moving zone plate, 480x272, 32,640 bits, IDR requested at frame 30
     - 127.2% and 0.2%
     - 127.2% and 0.1%
   * - ``make rate-unseen-model``
     - rate_life
     - unseen
     - Life, 640x360, 58,880 bits
     - 0.4% and 0.1%
     - 0.4% and 0.1%
   * - ``make rate-unseen-model``
     - rate_sierpinski_720p
     - unseen
     - Sierpinski carpet, 1280x720, 230,400 bits
     - 99.5% and 69.1%
     - 99.7% and 69.0%
   * - ``make rate-new-model``
     - rate_perlin_retarget
     - new
     - see the rule's table
     - 1.2% and 0.0%
     - 0.5% and 0.0%
   * - ``make rate-new-model``
     - rate_hald_idr
     - new
     - see the rule's table
     - 4.5% and 0.0%
     - 4.5% and 0.0%
   * - ``make rate-new-model``
     - rate_checker_cut
     - new
     - see the rule's table
     - not measured on the clip of the current recipe
     - 12.1% and 2.5%
   * - ``make rate-new-model``
     - rate_spectrum_720p
     - new
     - see the rule's table
     - 3.8% and 2.4%
     - 3.2% and 2.4%

The current law meets the target on the four seen runs, on rate_life and on
three of the four new runs. The release 1.0 figures of the seen and unseen
runs are those of the model in release 1.0, equal to its RTL where the RTL
ran. Those of the new runs were measured with the law of release 1.0 after
the new runs and their TARGETs were committed and before the law changed.

Results in the simulator
^^^^^^^^^^^^^^^^^^^^^^^^

``make -j2 rate`` ran on the RTL of release 1.0 in 23 minutes of wall time
and gave the release 1.0 figures of the seen runs, equal to the model on
every frame, macroblock QP and rate-control request. ``make -j2 -k
rate-unseen`` gave those of rate_bars_retarget and rate_zoneplate_idr, again
equal to the model. Its rate_life run was stopped after 40 minutes with six
of its 60 frames done, so the rate_life figures of release 1.0 are those of
an earlier run. Each run of ``make rate`` and ``make rate-unseen`` decoded in
ffmpeg equal to its reconstruction. In the simulator rate_bars_retarget,
rate_zoneplate_idr and rate_life equalled the model on every frame's size
and QP and on all 18,000, 30,600 and 55,200 macroblock QPs and rate-control
requests. The 1280x720 runs have run on the model alone.

gv_rc now follows the current law. On that RTL the runs below were made
in the simulator, each against the model. The make targets run each run
under a time limit of an hour, and the runs here were started with the
same command and a longer limit, which none of them needed.

.. list-table::
   :header-rows: 1

   * - Make target
     - Run
     - Result
   * - ``make build/rate/rate_hald_idr.ok``
     - rate_hald_idr
     - 4.5% and 0.0%, as on the model. All 60 frames and all 18,000
       macroblock QPs and rate-control requests equal the model, in 380
       seconds of simulation
   * - ``make build/rate/rate_perlin_retarget.ok``
     - rate_perlin_retarget
     - 0.5% and 0.0%, as on the model. All 60 frames and all 55,200
       macroblock QPs and rate-control requests equal the model, in 977
       seconds of simulation
   * - ``make build/rate/rate_bars_retarget.ok``
     - rate_bars_retarget
     - 136.8% and 57.6%, as on the model, with frames 57 and 59 at +5.2%
       and -7.1%. All 60 frames and all 18,000 macroblock QPs and
       rate-control requests equal the model, in 250 seconds of simulation
   * - ``make build/rate/rate_checker_cut.ok``
     - rate_checker_cut
     - 12.1% and 2.5%, as on the model. All 60 frames and all 84,000
       macroblock QPs and rate-control requests equal the model, in 1,965
       seconds of simulation

Each of these runs decoded in ffmpeg equal to its reconstruction. ``make
-j2 rate`` then ran the four seen runs on the current RTL and gave 8.3%,
6.9%, 6.7% and 8.2% at the worst frame, as on the model, each run equal to
the model and decoded equal to its reconstruction. rate_zoneplate_idr,
rate_life and the 1280x720 runs have not run on the current law's RTL.

The cut clip's recipe first drew its gradients with ffmpeg's gradients
source, which gave another clip at every run in spite of its seed, so its
first figures (99.3% on one model run, 84.4% on another and in the
simulator) were not repeatable. The gradients are now drawn by an
expression, the clip is the same at every run, and its TARGET was set
again by the rule (19,392 bits, ``make rate-new-targets``). The figures of
rate_checker_cut in the tables above are those of that clip. No constant
of the law was chosen on it.

Misses of the current law
^^^^^^^^^^^^^^^^^^^^^^^^^

The misses below were read from ``make rate-unseen-model``, ``make
rate-new-model`` and ``make rate-reach``, and their causes from the model's
per-macroblock log (``-D``) of the same runs.

* rate_bars_retarget misses on 46 of 50 frames. Frames 10 to 54 land 33.3%
  to 91.6% under TARGET at frame QP 10. The bars are flat and the automaton
  is predicted well, so the clip cannot spend 64 bits a macroblock at
  QP_MIN. At frame 55 the automaton jumps from the right edge back to the
  left, in rows 6 to 12, after the rows above were coded at QP 10. The frame
  lands 136.8% over, and its automaton rows alone took 16,391 bits at QP 48,
  over 110% of 14,400. At constant QP_MAX the frame costs 19,976 bits, so
  this miss is forced as well. Frames 56 to 59 land within 10% (+5.8%,
  +5.2%, +3.3% and -7.1%). Frames 57 and 59 landed 10.5% and 13.3% over with
  the law of release 1.0, because their skipped top rows, nearly free in the
  previous frame too, read as content far cheaper than the model and lowered
  the QP of the automaton's rows below them.
* rate_zoneplate_idr misses on frame 30 alone, the requested IDR, with
  74,152 bits against 32,640 (+127.2%), with all 510 macroblocks at QP_MAX
  48. An intra frame of this content costs more than TARGET at QP_MAX.
* rate_sierpinski_720p misses on 42 of 50 frames, all under TARGET. From
  frame 24 the frame QP is at QP_MIN and the frames land 51.3% to 99.7%
  under. Frames 16 to 18 and 21 to 23 land 10.4% to 29.2% under at frame
  QPs 22 down to 11. At constant QP_MIN every frame from the eleventh costs
  between 136 and 61,640 bits against 230,400 (``make rate-reach``), so no
  frame of the clip is in reach at a steady QP. The clip is nearly still.
  Its CBR frames come near 200,000 bits only while the QP walks down, each
  frame paying to refine a reference that the frames before it coded at a
  higher QP, and that refinement runs out as the QP nears QP_MIN. The
  misses at frames 16, 18 and 20 to 23, which were counted as the law's own
  under release 1.0, are of this kind. A slower walk left such frames
  further under (the gain below), and a faster walk would reach QP_MIN
  sooner, from where no frame has come within 50% of TARGET. The faster
  walk is reasoned, not run.
* rate_checker_cut misses on frame 22 alone, 12.1% over at frame QP 44
  (21,736 bits against 19,392). Its last macroblock row takes 3,321 bits
  at a mean QP of 47.9, against 700 or so in each row above it and in the
  last rows of the frames around it, and no row is left below it to pay
  the excess back. The frame QP is 44, so QP_MAX 48 is close above it, and
  the macroblock law reaches QP_MAX within the row. No frame of the clip
  is out of reach at constant QP (``make rate-reach``), so this is a miss
  of the law, of the kind DR-10 describes (an expensive last row), here
  with the QP held at QP_MAX. The cut itself (frame 30) and the gradient frames after it land within
  10% on this clip.

The law was changed once for the misses of its own, and two further
changes on top of it were tried on the model and not kept.

* The model error against the profile's share (kept) removed the misses of
  the bars at frames 57 and 59 and kept the seen runs within 10%. It ran
  over every run of the three groups.
* A gain on the frame law's QP step, learnt per stream from the QP moves
  between two DONE frames of one type and the size changes they brought. It
  fell by 4/16 (to 4/16 at least) when the bits followed a move of a QP or
  more by less than half, and rose by 4/16 otherwise. It ran over the seen
  runs, the bars, the carpet and the cut clip. On the carpet it slowed the
  QP's walk down, and frames 9 to 18 landed about 7% to 11% under TARGET
  at frame QPs 36 to 25. On the bars it read the automaton's jump at frame
  55 as bits that do not follow the QP, and frames 57 and 58 landed 17.2%
  and 20.6% over. On the cut clip it missed on as many frames, and at frame
  32 by 56.1% under.
* The complexity taken without the average when two frames of a type in a
  row landed on the same side of their plan by more than 1/16 of an octave.
  It ran over the seen runs, the bars and the cut clip. rate_180k then
  missed at frame 36 (+10.4%) and the bars at frame 59 (-17.1%), and the
  cut clip's misses were unchanged.

The gv_rc unit test asserts the landing bounds of the algorithms note
(section Rate control, Landing after a content jump) on the macroblock bits
of the frame over its plan. The bounds keep their form and constants under
the current law, because their assumptions make the profile's share equal
to the plan's. The test codes each macroblock at the QP the model requests,
so the landed figures are the model's. Those of the current law come from
``make build/unit/rc.ok`` on the current RTL, which passes. The release 1.0
figures of the bars and carpet cases come from the current testbench run
on copies of the release 1.0 RTL and model, where every QP equalled the
model and the bars case failed on its QP alone.

.. list-table::
   :header-rows: 1

   * - Case (seed 1)
     - Bound
     - Release 1.0 law (``make unit``)
     - Current law (``make unit``)
     - Law without the model error term (``make rate-bugs``)
   * - DR-9, content at 0.25 of the model
     - >= 0.918
     - 0.996
     - 0.989
     - 0.710, fails
   * - DR-9, content at 0.4
     - >= 0.918
     - 1.000
     - 0.996
     - 0.880, fails
   * - DR-9, content at 2.5
     - <= 1.196
     - 1.092
     - 1.071
     - 1.114
   * - DR-9, content at 4
     - <= 1.574
     - 1.188
     - 1.130
     - 1.297
   * - DR-10, hot last row at DQP_MAX 2
     - <= 1.092
     - 1.041
     - 1.041
     - 1.041
   * - Bars, QP of the first macroblock below the skipped rows
     - >= frame QP - 3 (24)
     - 10, fails
     - 24
     - 24
   * - Bars, the frame over its plan
     - 0.9 to 1.1
     - 1.000
     - 1.000
     - 0.878, fails
   * - Carpet, lowest and highest frame above QP_MIN
     - 0.9 to 1.1
     - 0.702 and 1.993, 11 of 13 frames miss
     - 0.632 and 2.010, 9 of 14 frames miss
     - 0.668 and 1.893

The bounds above the model count the two and three slice starts that the
test drew in those frames. With the headers the test adds, the four DR-9
frames land at 1.04, 1.01, 1.14 and 1.20 of their plan under the law of
release 1.0 and at 1.04, 1.00, 1.12 and 1.14 under the current law, and the
DR-10 frame at 1.08 under both. The same test in Verilator (``make
coverage``) drew other content and met every bound under the law of release
1.0, and has not run with the bars and carpet cases. ``make rate-bugs`` ran
on the current RTL and model. The test bug removes the model error term
from both, so the run compared without a mismatch and failed on the two
DR-9 bounds below the model and on the bars frame's landing.

The bars case fails on the release 1.0 law through its QP check alone. Its
landing check passes under both laws, because the test's content halves its
bits every six QP steps and the budget term pays back the region's first
macroblocks before the frame ends, so the test's content does not
reproduce the clip's overshoot. The carpet misses under both laws, and its misses
run both ways, because a slice start takes QP_pred back to the frame QP,
below the QP the frame's macroblocks last had, and a drop of several steps
costs several times more.

``make reset_seeds`` runs e2e_reset, e2e_reset_busy and reconf_reset at
each seed in both simulators, three runs at a time (``RESET_JOBS``). On the
final RTL it ran seeds 1 to 20 of all three tests in both simulators in
about an hour, beside other jobs. All 60 runs in the simulator and 58 of 60
in Verilator passed and matched the model. reconf_reset at seeds 3 and 12
failed in Verilator on IME's checker (``a_done_alive``). IME raised its
window done in the first cycle of a kill of its slot, because the done and
the kill are registered at the same edge. The fetch window moves a reader
past its entry in the cycle after a done or a kill, and with both in one
cycle it moves it to the same entry as the kill alone, so the assertion
was stricter than the window needs. It now allows a done in the first
cycle of its slot's kill and no later. With that change both seeds pass in
Verilator and match the model, and the four mutant rows of IME and the
fetch unit are still killed (``make mutants MUTANT_UNITS="ime fetch"``).
The streams, reconstruction and records of e2e_reset and e2e_reset_busy
were equal byte for byte in the two simulators at every seed. These tests
use pulses of three cycles or more.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``, one task
in each job slot, and prints each task's result with its induction length or
depth and its wall seconds, then one line with the counts of tasks passed,
failed, known as listed and changed. Under ``make -jN`` the tasks take their
slots from make's jobserver, and otherwise ``FORMAL_JOBS`` run at once
(``JOBS`` unless set). The tasks of the runner's ``LONGEST`` list start
first, in its order. Apart from the known-issue tasks, a task that ends
undecided, crashes or runs past its limit of 1,200 seconds fails the run, as
a failed proof does. A task stopped at its limit is reported as TIMEOUT,
whatever sby had written by then. A reach task must fail, which shows one
trace within the depth where the listed events happen. A cover task must
reach every cover statement.

The known-issue task ``jobs stall`` is reported apart and listed as
undecided. A known-issue task that ends as listed prints KNOWN, and one
that now passes or fails otherwise prints CHANGED. Any other end (an error,
a time-out, or an undecided end where a failure is listed) fails the run.

``make formal`` runs in ``make ci``. Alone on two jobs (``FORMAL_JOBS=2``)
on the RTL before the engine turns it took 11 minutes of wall time and 1,114 processor
seconds, with the load average of the shared machine rising from 7 to 18.
Its tasks took 1,258 seconds of wall time in all. The longest then were ``jobs
progress_reads`` (159 seconds), ``qp slots`` (140), ``qp request`` (136) and
``jobs progress_reads_enabled`` (114). On the RTL with the kill on bus
errors and the engine turns it took 899 seconds of wall time and 1,792
processor seconds alone on two jobs, and ``engine latency_read`` became
the longest task (579 seconds), so it heads the ``LONGEST`` list.

With every task below, ``make formal`` took 9 minutes of wall time on the
final RTL within one ``make signoff`` run (``JOBS=6``), and its tasks 1,150
seconds in all. ``qp slots`` took 101 seconds, ``jobs progress_reads`` 123
and ``qp request`` 71. Before the ``qp`` tasks were added, the target took
17 minutes 59 seconds beside layouts, synthesis and netlist simulations,
where ``engine reads`` took 413 seconds, and 2,572 seconds within ``make
signoff`` on the first release candidate, where ``jobs progress_reads``
took 1,147 seconds of its 1,200-second limit on a loaded machine. Those
times are from the engine order before the turns. With the turns, each
changed task was run on its own with ``sby -f -d build/formal/<name>``,
two at a time on the shared machine, and ``make formal`` as a whole has not
been run again.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Wall time
   * - ``jobs progress_reads``
     - pass, k-induction of length 56 (depth 58)
     - 141 s
   * - ``jobs progress_reads_reach``
     - fails as required, at cycle 67
     - 38 s
   * - ``engine latency_read``
     - pass, abc pdr
     - 348 s
   * - ``engine latency``
     - pass to 130 cycles
     - 71 s
   * - ``engine latency_reach``
     - fails as required, at cycle 62
     - 32 s
   * - ``engine write_reach``
     - fails as required, at cycle 67
     - 44 s
   * - ``engine progress``
     - pass to 85 cycles
     - 93 s
   * - ``engine progress_reach``
     - fails as required, at cycle 71
     - 17 s
   * - ``engine reads``
     - pass to 105 cycles
     - 321 s
   * - ``engine reads_reach``
     - fails as required, at cycle 91
     - 51 s
   * - ``engine slots``, ``engine slots_reach``
     - pass to 41 cycles, and fails as required
     - 9 s, 8 s
   * - ``jobs progress``, ``jobs progress_reach``
     - pass to 41 cycles, and fails as required
     - 18 s, 16 s
   * - ``jobs progress_reads_enabled``
     - pass to 60 cycles
     - 73 s
   * - ``qp request``, ``qp slots``
     - pass, k-induction and abc pdr as before
     - 112 s, 102 s
   * - ``jobs stall`` (known issue)
     - undecided, as listed
     - 19 s

Commit atomicity and ring room are proved without a bound, by k-induction.
Of the third required property, that every accepted job completes or is
reported aborted, abc pdr proves without a bound that no record is lost,
doubled or taken out of order. That the record comes within the record
bound of the interface note is proved without a bound by k-induction, for
one stream on the engine harness with prompt units (``jobs
progress_reads``). The progress tasks on the whole control unit with its
real stream context remain bounded.

The strengthening invariants that hold in a unit whatever drives it are
assertions of a second module in the unit's bound checker (``gv_odma_inv``
and ``gv_ctrl_stream_inv``), and the simulations check them too. They are
single expressions, which is all that Yosys reads, and the proofs read that
module with ``GV_FORMAL_INVARIANTS`` set, which leaves out the rest of the
checker. The invariants that speak of a harness's own bookkeeping (the
watched commit, the host's read pointer, the frames the bitstream writer has
sent) stay in the harness.

The harnesses hold the unit's reset input low in the first cycle. The gv_ctrl
and gv_odma harnesses follow the unit's registered reset, one cycle behind
it, so each depth counts one cycle more than the unit's run after reset.
Where a task reads the checker invariants, the unit's reset stage also
starts low, because those invariants follow the unit's own reset and would
otherwise see one cycle of the unit running from its power-on state.

The gv_ctrl harnesses drive register writes in every task, and register
reads in the tasks with reads in their name and in the latency tasks
(``engine latency``, ``latency_read``, ``latency_reach`` and
``write_reach``). A read may be presented in any cycle, ARVALID and its
address hold until ARREADY, and RREADY is free, so the host can hold a
response for any time. A read changes no state, so it can only move the
engine's work in time.

The latency tasks keep the host that the interface note's bounds assume
(section Registers). It presents an access only after it has taken the
previous response of its kind, and it takes every response in the cycle it
rises. A read counts from its first ARVALID cycle and a write from the
first cycle in which both AWVALID and WVALID have been seen, up to the rise
of the response, as in the control checker. The units report at any time.
The rate control answers in the cycle gv_rc would, from a model of its
sequencer's timing in the harness. A pending update goes first and takes
six cycles, a request takes seven and is answered from the last, so the
answer comes 9 cycles after the request, or 12 when the update of the
completion just before the dispatch is still running. The latency tasks
have four abstract stream contexts, so that every frame slot can hold a
frame, except ``latency_read``, which has two. The longest write is shown
by a reach task rather than a cover, because with the cover smtbmc reached
61 cycles and btormc 30 cycles in three to four minutes. The longest read
is now shown the same way, because the cover of a 37-cycle read was not
reached within 44 cycles (65 s) and needs 62.

The record proof (``jobs progress_reads``) runs on the engine harness with
one abstract stream context, because abc pdr did not close on the control
harness with the real context (see Known issues). In that task the context
holds an enabled job, or not, from one of its own events to the next, as
the real context does: a register write to the stream, a dispatch or
rejection, and a completion. An abort comes only with a write to the
stream, a stop disables it, and the stop ends as soon as nothing is in
flight. The units answer in the first cycle they may, and frames hold one
or two macroblocks. The harness counts the live cycles (an enabled job, a
frame in flight or a stop) since the stream's last record, and stops the
count while the stream is not live. The real context would clear it for a
stream without jobs, so the count never runs behind that of the control
harness. The induction rests on twelve invariants of the engine, slots and
sequencer and on a bound of 10 on a stopped count (a stream stops being
live only at a write taken ahead of its dispatch), all asserted in the same
task.

.. list-table::
   :header-rows: 1
   :widths: 30 18 26 26

   * - Property
     - Harness
     - Method and reach (task)
     - Assertions
   * - A dispatched job gets exactly the configuration of the commit that
       was its stream's generation at its push, and the active ring
       changes with that configuration
     - gv_ctrl_stream, one stream, with its context RAMs
     - k-induction of length 2 (``commit atomic``). Both covers, a watched
       job dispatched with and without the apply, within 20 cycles
       (``commit atomic_reach``)
     - a_atomic_desc, a_atomic_ring, and the checker's a_commit_atomic in
       simulation
   * - The same on one watched generation
     - as above
     - 20 cycles, and 24 with the registers narrowed (``commit stream``,
       ``commit known``). The reach task shows a job that applies the
       watched commit, then a second job of the same generation that does
       not
     - as above
   * - No ring write reaches the host read pointer
     - gv_odma, one stream, 32-byte ring
     - k-induction of length 2 (``ring prove``). The reach task shows a
       frame written and reported DONE while the host moves its read
       pointer, within 18 cycles
     - a_ring_room in the harness and the checker
   * - The same, with a prompt bus, 16-byte beats and no kills
     - as above
     - 31 cycles (``ring wrap``). The reach task shows a frame across the
       ring end dropped as OVERFLOW
     - as above
   * - Every accepted job gets exactly one record, in push order
     - gv_ctrl_stream, with its context RAMs
     - abc pdr, unbounded (``jobs records``). The cover task shows a
       CANCELLED pair, a CONFIG_ERROR with three records held and a
       completion
     - a_no_lost_or_extra, a_record_order
   * - A job without a record is dispatched, rejected, completed or
       cancelled within 16 live cycles of its last such step under fair
       units
     - gv_ctrl, one stream
     - not closed, listed as a known issue (``jobs stall``)
     - a_stall in the harness, on the stall count of the stream checker
       (a_stall_limit in simulation)
   * - A record follows within 16 live cycles under fair units
     - gv_ctrl, one stream
     - 41 cycles (``jobs progress``). The reach task shows a record of an
       accepted job
     - a_record_progress
   * - A descriptor slot is written only while no frame holds it, and every
       token names a slot in use
     - gv_ctrl, two abstract stream contexts
     - 41 cycles (``engine slots``). The reach task shows a slot reused by
       the other stream after an aborted frame completed
     - a_desc_free, a_tok_slot
   * - A dispatched frame completes within 70 cycles under fair units, with
       an abort allowed in any cycle
     - gv_ctrl, two abstract stream contexts
     - 85 cycles (``engine progress``). The reach task shows a frame in
       flight for 60 cycles within 71 cycles (``engine progress_reach``)
     - a_flight_progress
   * - The same with register reads, within 90 cycles
     - as above, with reads
     - 105 cycles (``engine reads``). The reach task shows a frame
       in flight for 80 cycles within 91 cycles
       (``engine reads_reach``)
     - a_flight_progress
   * - A stream's next record follows its last one within 51 live cycles,
       the record bound of the interface note, with register reads,
       writes and ENABLE toggles free
     - gv_ctrl, one abstract stream context whose enabled job changes only
       at its own events, prompt units, with reads
     - k-induction of length 56 (``jobs progress_reads``). The reach task
       shows a wait of 51 live cycles within 67 cycles (``jobs
       progress_reads_reach``), so the bound is exact
     - a_record_progress, a_inv_pause and the twelve a_inv assertions
   * - The record bound of 16 live cycles of the first release, with
       register reads and the host assumed to hold ENABLE once set
     - gv_ctrl, one stream, with reads
     - 60 cycles (``jobs progress_reads_enabled``)
     - a_progress
   * - A register read is answered within 37 cycles, the bound of the
       interface note
     - gv_ctrl, two abstract stream contexts, with reads, the note's host
       and gv_rc's answer timing
     - abc pdr, unbounded (``engine latency_read``). A read of 37 cycles is
       reached within 62 cycles with four streams (``engine
       latency_reach``), so the bound is exact
     - a_read_latency in the harness, and the control checker's assertion
       of the same name in simulation
   * - The same, and a register write is answered within 37 cycles
     - as above, with four abstract stream contexts
     - 130 cycles (``engine latency``). The reach task shows a write of 37
       cycles within 67 cycles (``engine write_reach``), so the bound is
       exact
     - a_read_latency, a_write_latency, and the control checker's
       assertions of the same names in simulation
   * - QP_pred, the predictor that the macroblock QP bound of mode
       decision takes, never exceeds 51
     - a chain of four: gv_ctrl with sixteen streams (twice), gv_rc with
       sixteen streams, and gv_md
     - The request link assumes nothing and proves by k-induction of
       length 4 that the QP, QP_MIN and QP_MAX sent to rate control are at
       most 51 (``qp request``). Rate control, assuming that of QP_MIN and
       QP_MAX, proves its answer in range by abc pdr (``qp rate``). The slot
       table, assuming the answer in range, proves every descriptor QP in
       range by abc pdr (``qp slots``). Mode decision, assuming every
       descriptor QP in range, proves the bound's QP_pred in range in every
       cycle by abc pdr (``qp md``)
     - a_req_qp_range with five helper invariants, a_rsp_qp_range,
       a_desc_qp_range, a_pred_range, and gv_md_seq_chk's range assertion
       in simulation
   * - The write arbiter passes whole bursts in address order, each beat
       from the client whose address is out, awlen+1 beats with WLAST on
       the last, and never a second address while beats are owed
     - gv_axi_wr_arb alone, free clients and slave
     - abc pdr, unbounded (``wrarb order``)
     - a_aw_source, a_aw_next, a_w_owner, a_w_last, a_w_source and ten
       more in the harness, and the bound checker's a_w_in_burst,
       a_w_client, a_w_whole and a_wlast_last in simulation
   * - W is not held back for AWREADY: while a granted client's burst is
       presented or taken and its beat is ready, WVALID is high
     - as above
     - abc pdr, unbounded (``wrarb prompt``)
     - a_w_prompt, and the checker's a_w_not_held in simulation
   * - A presented address and beat stay until taken, both belong to a
       granted burst, and an address taken back never sent a beat
     - as above
     - abc pdr, unbounded (``wrarb hold``)
     - a_aw_hold, a_w_hold, a_aw_granted, a_w_granted, and the checker's
       a_aw_stable and a_w_stable in simulation
   * - A presented burst sees a handshake at least every 5 cycles, with a
       slave whose AWREADY waits for WVALID (or for the burst's first beat
       taken) and that answers a due handshake within 2 cycles, and clients
       that leave WVALID low for at most 2 cycles
     - as above
     - abc pdr, unbounded (``wrarb progress``). A bound of 4 fails within
       16 cycles (``wrarb progress_reach``), so 5 is exact
     - a_progress in the harness only; the testbenches' cycle watchdogs
       stand for it in simulation
   * - When both clients ask at the arbitration point, the grant alternates
     - as above
     - abc pdr, unbounded (``wrarb rotate``). The cover task reaches an
       address taken with its first beat, a take-back and a burst whose
       beats all go before its address within 12 cycles (``wrarb reach``)
     - a_rotate, and the checker's a_round_robin in simulation

Every harness replaces the rest of the block by free inputs under the rules
that the block's own units keep, written as assumptions in the harness
files. An abstraction adds behaviours and removes none, except where listed
below as a restriction.

* The gv_ctrl_stream harness stands in for the engine. It frees the order
  and timing of register writes, dispatches, rejections and completions,
  and the status of a completion. It keeps the engine's rules that a commit
  comes at least four cycles after the last write and that a dispatch or
  completion follows a cycle without an event, because the stream reads its
  RAM words in that cycle. Register reads are not driven, because a read
  changes no state. The read side of the record RAM is left to the control
  unit test and the checker in simulation.
* The gv_odma harness stands in for the control unit, the bitstream writer
  and the bus. It frees beats, sizes, slot kills, write responses and the
  timing of completions and of the host's read pointer. It keeps the rules
  that a completion follows the DMA's DONE, that a ring changes only on a
  stopped stream, that a stream's next frame starts after the previous one
  completed, and that the host moves its read pointer only forward and
  never past RING_WR_PTR. The ring is 32 bytes, half the smallest legal
  size, at a fixed base. Its write grant is held high, so the proofs do
  not cover an address taken back for a killed frame, which writes
  nothing.
* The write arbiter harness frees both clients and the slave. It keeps the
  clients' rules that an address is held once its grant has been high,
  that beats are offered only for a granted address and are held until
  taken, and that a client takes back only an address whose grant is low.
  The slave answers B only for bursts whose address and last beat it took.
  Reset is held in the first cycle only, so the proofs do not cover a reset
  in mid-burst. The progress task adds the bounds on the slave and the
  clients given in its row.
* The QP harnesses keep the whole unit except some internal outputs,
  which they replace by free values: ``qp request`` and ``qp slots`` the
  engine's read request, the job word and the slot table's outputs, ``qp md``
  the candidate, best-choice, output-buffer and record units. Without these
  cuts abc pdr had not closed the request link after 25 minutes. That the
  four units share the nets of the request, the answer, the descriptors and
  the reset was read from the top's RTL and is not part of the proofs.
* The abstract stream context of the engine harnesses frees eligibility,
  descriptors, register responses and the cycle of an abort. It neither
  writes nor reads the context RAMs, whose words it replaces by free
  choices.
* Restrictions: the engine harnesses hold frames to one or two macroblocks,
  and the gv_ctrl harness holds frames to two by two macroblocks. In the
  progress tasks every unit answers within two cycles of owing a report,
  so those bounds hold only at these rates. The bounded ``commit stream``
  task leaves out commits made while a job pushed under a pending commit is
  queued, and ``commit known`` writes only the registers a commit, an
  enable and a push need. The unbounded ``commit atomic`` task has neither
  restriction. The latency tasks have two or four streams, not sixteen.
  The record proof has one stream and units that answer at once, and its
  stream context is abstract. The rule by which its enabled job changes
  was read from gv_ctrl_stream and is not proved against it.
  The engine's operations take the same time for any number of streams
  and the slots hold four frames at most, so more streams are not
  expected to lengthen an access, but that is argued and not proved. A host that holds
  a response back is left to the control checker in simulation.
* The gv_ctrl harnesses drive the fetch unit's error report freely and tie
  the deblocking and output DMA reports low. The slot table takes the
  three reports alike, so the free report stands for all of them.
* Each unbounded proof has one stream. Frames of two streams interleaved in
  the output DMA's completion FIFO are therefore left to simulation.
* The bound checkers run in simulation with the limits of the real design
  (``FLIGHT_LIMIT``, ``PROGRESS_LIMIT`` and ``STALL_LIMIT`` of 120,000,000
  cycles), not the formal bounds.
* Before the engine turns the flight bound was 35 cycles, because a
  finished frame waited for the current operation alone (see Known issues
  for the bounds of the turns).

Mutants
-------

``dv/mutants/mutants.tsv`` contains 120 deliberate test bugs, one-line faults
drawn with shuf, 89 in control logic and 31 in the data path, each with its
old text, new text and the test that catches it. ``make mutants`` applies
each to a copy of the RTL and runs that test. The rows of the top name a
top-level test, which runs with the design's bound checkers on. For every
row whose verdict names an eqy proof, the same run applies the row to a copy
and runs the proof, and the row counts as equivalent only if the proof
passes there. The run fails on a survivor that is neither proved nor
waived, on a failed, crashed or timed-out proof or test, on a killed row
whose verdict is equivalent, and on more than two waivers. A row that does
not build or whose line is gone does not fail the run, and the summary
names it.

========================================  ==============================================
Outcome                                   Rows
========================================  ==============================================
killed                                    102
proved equivalent by eqy                  M16, M19, M20 and M21 (extra loop passes that
                                          write only outside their vector), M04 (a freed
                                          slot's error flag, read only under a kill flag
                                          that a used slot alone can raise), M41 (a
                                          QP_pred above 51, which the ``qp`` proofs rule
                                          out), M106 (a state read of the CABAC rate
                                          lane that no output takes), M114 (the write
                                          arbiter's last-beat flag reset high, which
                                          idle clears before any burst)
waived                                    M104 (a kill recorded in a flag that no legal
                                          input can tell apart, see below)
gone with the lines they were drawn from  M36, M38, M64 to M69, M120
========================================  ==============================================

How the proofs hold:

* M04 is proved on the slot table alone, with every input free and the
  used, kill and error flags as state of both sides from their reset
  value. The flag partition holds only with an invariant (a kill flag is set
  only in a used slot, and a freed slot is used again only after a dispatch,
  which clears the error flag on both sides), so it goes to abc pdr. A
  variant that sets the error flag at dispatch fails the same proof.
* M19's extra pass writes bit 6 of a vector declared ``[5:1]``, so both
  sides elaborate to the same logic. The first proof split the two
  suffixLength sums into two partitions that did not finish. Both sides now
  give the same names to the unrolled partial sums, so each step is a
  partition of its own, and all of them are proved by SAT. Variants with
  the loop one pass short, a changed suffix threshold and a changed sum
  operand fail the same proof.
* M41's proof maps QP_pred onto 0..51, which is exact only if QP_pred never
  leaves that range. The four ``qp`` tasks of ``make formal`` (see Formal
  proofs) prove that without a bound, from the register interface's commit
  check to the bound in mode decision, and ``gv_md_seq_chk`` asserts it in
  every simulation of mode decision.
* A proof must read the row's file in full on both sides, the original on
  the gold side and the mutated copy on the gate side, which the runner
  checks before it starts eqy. A copy of M16's proof pointed at M20 passed
  eqy on its own, because it compared two unchanged files.

``make mutants`` runs the whole table in ``make ci`` and ends with one line
of counts, which the report of ``make ci`` repeats. The whole table of 118
rows gave this line with ``make mutants JOBS=6`` in about 460 seconds, on a
shared machine whose load average read 19 and 46 during the run::

   mutants: 101 killed, 8 proved, 1 waived, 8 gone, 0 surviving, 0 not built, timed out or not run, of 118 rows

A surviving row is one that is neither proved nor waived, and a proof that
runs past its hour is counted as timed out and fails the run, whatever the
row's test gave. The table of 73 rows, before the kill on bus errors, took
260 seconds of wall time and 590 processor seconds alone on two jobs
(``make mutants JOBS=2``), with the load average of the shared machine
rising from 0 to 7. The table of 109 rows, with the kill on bus errors and
the CABAC rows, took 345 seconds and 790 processor seconds in the same way.

The whole table of 101 rows ran with ``make mutants`` (``JOBS=2``) after
the error report and kill path was added, with the CABAC rows in it, and
gave the outcome above in about 690 seconds. The proofs took 345 seconds
(M20), 225 (M16), 134 (M21), 126 (M19), 43 (M04) and 1 (M41). Before that
path, the table of 73 rows ran with ``make mutants`` (``JOBS=6``) on the
release RTL beside other jobs and gave the outcome of that time in 299
seconds. The proofs set that time: M20 took 299 seconds, M16 207, M21 138,
M19 113, M04 55 and M41
1. Within ``make signoff`` the same outcome came in 227 seconds. Before the runner ran the proofs, they were run by hand, and the moved
lines of M16 and M21 could no longer be applied by the script of that time,
so their proofs had not been run on the final RTL until this table was run.

M36 and M38 left the RTL with the old rate law. Both were killed by the rc
unit test at the last commit that had their lines. The decision M36
inverted (whether the completed frame was intra) is still made in the
completion path of gv_rc, where it now chooses which learnt complexity is
updated, and the step count that M38 changed now ends the row plan's
multiply in gv_rc_plan. M70 to M73 were drawn from that logic
(``draw.py --lines``, one range per draw): M70 from the complexity update,
M71 and M72 from the row plan's multiply, and M73 from the one line of the
step count, which the drawing used to skip because it begins with ``end``.
All four are killed by the rc unit test, M70 by its frame QP checks, M71 by
the checker's ``a_plan_ready`` and ``a_qp_bounds``, and M72 and M73 by the
model comparison and ``a_plan_total``.

M74 to M77 were drawn from the CABAC coder's files (two control rows from
gv_bsw_cabac_bin, gv_bsw_cabac_low and gv_bsw_cabac_ctx, two data rows from
those and gv_bsw_cabac_range) after the table above had run, and ran on
their own with ``make mutants MUTANT_UNITS=cabac JOBS=2``. All four are
killed by the cabac unit test: M74 and M76 by its decoder, M75 by the
checker's range, outstanding and state assertions, and M77, which never
ends the initialization, by the testbench's cycle watchdog.

M78 to M93 were drawn in one draw (``draw.py --since``) from the lines of
the CABAC coder that the pair, level and quad entries changed, about one
row per 15 changed lines, and ran with M74 to M77 in ``make mutants
MUTANT_UNITS=cabac JOBS=2``. All twenty are killed by the cabac unit test.
The checker kills M78, M79, M80, M82, M83, M84, M85 and M86 (bins taken
against bins coded, a write during the initialization, and two write ports
on one context), the decoder kills M87 and M90 to M93, and the testbench
kills M81 by its check of the contexts after a slice start, M88 by its
check of each flush's end and M89 by its check of reads past the memory.

M94 to M97 were drawn from the CABAC binarizer's four files (control rows)
and ran with ``make mutants MUTANT_UNITS=cabacbins JOBS=2``. All four are
killed by the cabacbins unit test: M94 (the signature stage loads its words
in the wrong cycles) by the checker's ``a_sig`` and the signature
comparison, M95 (the upper neighbour's availability inverted for a
coded_block_flag) and M96 (a significance map that never advances) by the
entry comparison, and M97 (Intra 16x16 and I_PCM without their terminate
bin) by the entry comparison and the watchdog.
M98 to M105 were drawn (``draw.py --since 505621f``, one draw per unit)
from the lines of the error report and kill path, about one row for 15
changed lines: M98 from the write arbiter's grant, M99 from the slot
table's kill on a report, M100 and M101 from the deblocking writeback's
report, M102 from the fetch unit's report, and M103 to M105 from the output
DMA's kill branches and report. The table was committed before they ran.
The port and wiring lines of gv_ctrl, gv_dbf and gv_venc_top hold nothing
that the operator list can change, so no row was drawn from them. M98 is
killed by the arbiter test's check that one client at most is granted, M99
by the control test's kill check and the control checker's ``a_err_kill``,
M100 and M105 by the report checks of the deblocking and output DMA tests
(M105 also by ``a_err_report``), M101 by the deblocking test's BUS_ERROR
status check, M102 by the fetch test's report timing check, and M103 by the
output DMA checker's burst shape assertion.

M104 survives. It clears ``killed_reg`` in the branch that ends a killed
frame in the push state. That branch runs only while ``frame_killed`` is
high, and the slot table holds a slot's kill until every unit has been
idle for two cycles, so the frame's marker carries the kill through
``frame_killed`` either way, and the next frame start clears the flag. An
input that drops the kill while the unit is busy would tell the two apart,
but the slot table never gives one, so no test can, and a proof would need
that environment around the whole unit. M104 is the table's only waiver.

M09 was drawn from the ``killed_reg`` assignment at the frame start. Three
port lines added above it left that line and the reset assignment of the
same text at equal distance from the drawn line, and the runner took the
reset line, on which the row survived. The row's line now names the frame
start again, where the output DMA test kills it as before.

M106 to M109 were drawn from the CABAC rate lane (two control rows from
gv_rate_cabac_seq, one data row each from gv_rate_cabac_scan and
gv_rate_cabac_sum) and committed before they ran with ``make mutants
MUTANT_UNITS=cabacrate JOBS=2``. The cabacrate unit test kills M107 (the
list and level chunks swapped), M108 (the entries of the significance map)
and M109 (the first coeff_abs_level_minus1 context given a
last_significant_coeff_flag ctxIdx in the signature) by its comparison
with the model. M106 survived the first run.
It takes the block fields of the state stage (tag, final states, counts) on
every busy or idle cycle instead of at a block's last chunk, and the sum
stages read them only from a chunk that is valid and last, which both sides
take alike. ``eqy/M106.eqy`` proves it equivalent on the state stage through
a wrapper (``eqy/gv_rate_cabac_seq_read.v``) that gives the fields only
under ``c_valid`` and ``c_last``. The last run, on the final RTL, ended
with three rows killed and M106 proved in 112 seconds. That the sum stages read them no other
way rests on reading gv_rate_cabac_sum, not on a proof. A variant that
takes the fields on every busy cycle but the last chunk fails the same
proof (run by hand on an earlier revision of gv_rate_cabac_seq, before the
fix of the held level count).

When gv_rc moved the model error to the profile's share, ``draw.py --since``
drew no row from the lines it changed, because none of them carries an
operator of the drawing's list (most are wire declarations, which it
skips). The rc rows were run again on that RTL (``make mutants
MUTANT_UNITS=rc``, one job beside a top-level run). M07, M35, M37, M53 to
M58 and M70 to M73 are killed, and M36 and M38 are gone as before.

M113 to M118 were drawn (``draw.py --since 6bb7ec2``, one draw of two rows
per file) from the lines that the write channel changed when W beats
stopped waiting for AWREADY: M113 and M114 from the write arbiter, M115 and
M116 from the output DMA, and M117 and M118 from the deblocking writeback.
Every line of that change that the operator list can alter is handshake or
state logic, so all six are control rows. The table was committed before
they ran with ``make mutants MUTANT_UNITS="wrarb odma dbf"``. The results
are:

* M113 (WVALID high outside a burst) is killed by the arbiter test's check
  of beats outside the presented burst and the checker's ``a_w_in_burst``.
* M115 (the last-beat flag set at the end of every burst) is killed by the
  output DMA checker's ``a_inv_beats``.
* M116 (AWVALID outside the send state) is killed by the output DMA test's
  block check and the checker's ``a_aw_block``.
* M117 keeps AWVALID high after the address is taken, so the writeback
  waits in its data state for an AWREADY that never comes. The deblocking
  test's cycle limit for a frame kills it.
* M118 (a granted address dropped before AWREADY) is killed by the
  deblocking test's check of a taken-back grant.
* M114 survived the first run. It resets the arbiter's last-beat flag high,
  but reset also leaves the arbiter idle, where the flag reaches no output
  and is cleared before the next burst. ``eqy/M114.eqy`` proves it
  equivalent on the whole arbiter with the unit reset free at every cycle,
  in 13 seconds in the whole-table run. The flag, the state and the wires
  that read them are unmatched, so the proof goes to PDR. Two variants fail
  the same proof, one that sets the flag in idle and one that resets into a
  burst with the flag high (run by hand).

M119 and M120 were drawn (``draw.py --since 62b7d98 --nets``, data rows)
from the two lines that gave the rate lanes an nC of 0 for the blocks of an
abandoned macroblock. Both lines are nets declared with their value, which
the drawing reaches only with ``--nets``, and on both the operator that
holds a bare select of ``?:`` low removes the drop. They ran with the other
rows of mode decision in ``make mutants MUTANT_UNITS=md JOBS=2``:

* M119 (lane 0 without the drop) is killed by the md unit test through
  ``a_nc`` of the lane 0 checker. It fires when the first macroblock after
  reset is killed, whose counts are unknown from the four-state start of
  the mutant run, and at the later kills, where the testbench sets the
  counts out of range.
* M120 (lane 1 without the drop) survived. Lane 1 takes ``dc_nc`` only for
  the luma DC block, whose nC reads the left and top counts of committed
  macroblocks of the same frame wherever ``avail_a`` or ``avail_b`` is set,
  so no legal input takes it out of range. The gate was therefore removed
  from the RTL, and the row is gone with its line.

How the rows were drawn and first run:

* M45 and M46 were drawn (``draw.py --lines``) from the control unit's
  ``init_done`` flag, the only new unit code of the registered reset with a
  line that the operator list can change. Both were run on their own and
  killed by the control unit test.
* M47 to M52 were drawn (``draw.py --since``) from the lines that moved the
  control unit's context table to RAM. They and M01 to M06, M43 and M44 were
  run on that design, and all were killed but M04. M47, M48 and M51 (a RAM
  read or a record write in every engine state) are killed by the checker's
  written-word and record-write assertions, M49 (the active word written at
  every dispatch) by the commit atomicity assertion, M50 by the test's check
  of a record's IDR flag, and M52 (register reads never captured) by the
  testbench's cycle watchdog.
* M53 to M58 were drawn from the log-domain rate law, three control rows
  from gv_rc and gv_rc_plan and three data rows from gv_rc_mb and
  gv_rc_log2. They and M07, M35 and M37 were run on the new rate control unit
  test and killed. M36 and M38 left the RTL with the old law.
* M59 to M63 are the top's rows, drawn from the reset hold and the port
  gate. Three were drawn from all of ``gv_rst_hold.v`` (M59 to M61), M62
  from the gated port outputs of the top, and M63 from the line of the
  hold flop alone, because the first draw missed it. All five were run
  with ``make mutants MUTANT_UNITS=top`` and killed by e2e_reset_pending:
  M59, M60 and M63 by the top checker's assertions that the ports open in
  cycle 5 and that the units follow the pin two cycles late, M61 and M62
  by the testbench's port rules as well.
* M64 to M69 were drawn (``draw.py --lines``, one range per draw) from the
  engine's read turn: its test inverted, the turn never cleared, or the
  turn not given after a completion, a dispatch, an abandoned dispatch or
  a rejection. The lines
  that form the turn's conditions are wire declarations, which the drawing
  skips. All 22 control rows (M01 to M06, M43 to M52, M64 to M69) were run
  on this design, and all were killed but M04. In the first run M64, M66,
  M67 and M69 survived, because they change only the order of the engine
  and no latency bound was exceeded. The checker's ``a_engine_order``,
  which keeps its own read turn, was written for them, and it now kills all
  six rows first.
* The engine turns replaced the read turn, so the lines of M64 to M69 are
  gone. The rows stay in the table, and ``make mutants`` names them gone,
  as it does M36 and M38. M110 to M112 were drawn with
  ``draw.py --since`` from the lines the turns changed: M110 and M111 from
  ``gv_ctrl.v`` (the scan for the first waiting kind and the idle state's
  choice, the only two lines of the change that the drawing does not skip)
  and M112 from the completion order in ``gv_ctrl_slots.v``. With
  ``make mutants MUTANT_UNITS=ctrl JOBS=2`` all three were killed by the
  control unit test, the other 16 control rows were killed, M04 was proved
  equivalent by its eqy file in 32 s, and M64 to M69 were reported gone
  (33 s in all).

Rate law test bug
-----------------

``dv/rate_bugs/bugs.tsv`` contains a deliberate test bug of the rate law,
chosen by hand and not drawn with shuf. ``make rate-bugs`` applies it to a
copy of the RTL and of the reference model in the build folder and runs the
gv_rc unit test on the copy. The bug is applied to both copies, so that they
still agree and the test can fail only on its landing bounds. The run passes
only when the test fails on a landing bound.

=====  ==========================================  ==========================================
Bug    Change                                      Outcome (``make rate-bugs``)
=====  ==========================================  ==========================================
B1     no model error term in the macroblock law   caught on the current RTL and model. The
       (``model_reg`` held at 0 in gv_rc_mb,       DR-9 cases at 0.25 and 0.4 land at 0.710
       ``D = lr`` in the model)                    and 0.880 against 0.918, and the bars
                                                   frame at 0.878 against 0.9, with no other
                                                   error
=====  ==========================================  ==========================================

Synthesis and layout
--------------------

``make synth`` synthesizes the default build at the slow corner with every
array over 4,096 bits built from the platform's memory macros. Synthesis aims
at 0.9 of the period and reports slack against the full period. ``make
synth_intra`` and ``make synth_single`` do the same for the intra-only and
single-stream builds. Each build has its own folder under ``build/synth``,
where the synthesis also records a checksum of every RTL file of the build.

===========================================================  =======================  =====================
Figure                                                       Result                   Make target
===========================================================  =======================  =====================
Cells, registers, register-file macros                       1,124,457, 221,130, 165  ``make synth``
Area                                                         203,873 um2              ``make synth``
Slack at 2.604 ns, synthesis estimate                        +313 ps                  ``make synth``
Intra-only build: cells, registers, register-file macros     476,169, 99,189, 61      ``make synth_intra``
Intra-only build: area                                       86,071 um2               ``make synth_intra``
Intra-only build: slack at 2.604 ns, synthesis estimate      +275 ps                  ``make synth_intra``
Single-stream build: cells, registers, register-file macros  1,030,942, 203,984, 143  ``make synth_single``
Single-stream build: area                                    185,101 um2              ``make synth_single``
Single-stream build: slack at 2.604 ns, synthesis estimate   +286 ps                  ``make synth_single``
===========================================================  =======================  =====================

All three builds were synthesized from the current RTL, in which rate lane
0 of mode decision takes nC 0 for the blocks of an abandoned macroblock,
one at a time with ``JOBS=2`` beside a layout and simulations on the
machine. The latest path of every build now runs in the DC transform of
the coder in mode decision (``u_md.u_cand.u_code.u_tq.u_dc``), and none
passes through the changed lane input. The same builds of the RTL one
change earlier, which also gated the nC of lane 1, gave +265 ps, +196 ps
and +332 ps. A change of one 6-bit select thus moved the estimates by up
to 79 ps, so the estimate of a build carries that much noise.

The netlist of ``make synth`` contains the ten unit reset stages as ten
flops, so the ``keep`` attribute holds.

``make gls_reset`` runs ``tb_gls_reset`` on the synthesized netlist with the
PDK cell models without timing and the macro models in ``dv/gls``. It
resets the netlist from unknown values with a pulse of one, two or three
cycles, in one run for each width. A read of the ID register and a COMMIT
of stream 0 are presented in the first cycle after the power-on pulse, and
the read must be taken in cycle 5 and no earlier. The COMMIT takes the
configuration check as early as the ports allow, on the shadow as reset left
it, and CFG_STATUS must then read back known, with generation 1 rejected on
the size. Further writes configure stream 0 (48x32, level 3.0, QP 28) back
to back, commit it again and push two
jobs, an IDR and a P frame (an I frame in the intra-only build) of a
synthetic picture that moves by two columns and one row between them. The
testbench answers the master port from a flat memory that keeps its
contents through a reset. Both records must be DONE with the tag, type,
generation, QP, offsets and reference release that the interface note gives,
RING_WR_PTR must follow the last frame, each frame must begin with a start
code and the NAL type of its first unit, and every byte of the streams and
reconstructions must be known.

Each run then resets the netlist in mid-run with pulses of one, two and
three cycles after a read has been taken, and with two one-cycle pulses, the
second landing in the cycle in which the ports would have opened after the
first. In every cycle of each reset every valid, ready and interrupt output
must be low. A read of the ID register presented in the first cycle after
each reset must be taken in cycle 5 after reset and no earlier, and must
return the ID. Every valid, ready and interrupt output must then be known
and idle for 2,000 cycles, and CAPS is read back once after power-on, and
its stream count and inter bit must match the build. Last, a pulse of three
cycles resets the block, the same jobs are pushed again into new buffers,
and both frames' bytes, records and reconstructions must equal those after
the power-on pulse.

Out of reset every valid, ready and interrupt output must be known in every
cycle, and every field of a transfer must be known while its valid is high,
the write data in the bytes that WSTRB marks. Every response on the slave
must answer an access that the testbench saw taken. The address and data
outputs of the master port are unknown while it is idle after a pulse of any
width, which AXI allows. ``make gls_reset_intra`` and ``make
gls_reset_single`` run the testbench on the netlists of the reduced builds,
and ``make gls_reset_rtl`` on the RTL. A netlist whose recorded RTL
checksums no longer match the RTL is refused.

``make gls_reset_rtl`` passes all three runs on the current RTL and took
84 s of wall time, its two dump runs included. Its cycles are those of the
default netlist in the table below. The intra-only RTL, with its parameters
set in a copy of the testbench, passed the one-cycle run with the cycles of
the intra-only netlist. No copy has run the single-stream RTL.
On copies of the testbench, an unknown forced for one cycle after power-on
into the configuration generation of stream 0 failed the run on the
register read data, on CFG_STATUS after the first COMMIT and on both
records, and one unknown byte forced onto the first ring write failed it
on the port check, on the stream's first byte and on the comparison of the
two encodings.

``make gls_reset``, ``make gls_reset_intra`` and ``make gls_reset_single``
pass all three runs on the netlists of the current RTL, the frames
included. Every power-on width gave the same cycles. The wall time is that
of the whole target, beside synthesis, layouts and at most one other netlist
simulation. The cycles are counted from the rise of ``rst_n``.

=====================  ========================  ===================  ============  ==========  =========================
Run                    First push, first read    Both records read    Stream bytes  Wall time   Make target
                       burst (power-on,          (power-on,                         (s)
                       reference reset)          reference reset)
=====================  ========================  ===================  ============  ==========  =========================
Default netlist        166, 187 and 161, 182     9,861 and 9,856      718           682         ``make gls_reset``
Intra-only netlist     166, 187 and 161, 182     7,729 and 7,724      1,389         99          ``make gls_reset_intra``
Single-stream netlist  166, 187 and 161, 182     9,861 and 9,856      718           508         ``make gls_reset_single``
Default RTL            166, 187 and 161, 182     9,861 and 9,856      718           84          ``make gls_reset_rtl``
=====================  ========================  ===================  ============  ==========  =========================

Before a fix of the testbench, the RTL answered the first push eight cycles
after the netlists, in cycle 173 after power-on and 169 after the reference
reset. The cause was in the testbench. The read task returned at the rising
edge after the response, and the write of CFG_SIZE that follows the read of
CFG_STATUS was presented at that edge itself, the one that ends cycle 25.
Up to cycle 25 the register port showed the same values in both runs. The
RTL took the write in that edge (``u_ctrl.u_axil.aw_full_reg`` set), so
AWREADY and WREADY were low in cycles 26 to 33 and BVALID rose in cycle 34.
The testbench saw the handshake only in cycle 34, when the readies rose
again, and the RTL took the same write a second time and answered it in
cycle 43. In the netlist the flop takes its input through cell models that
update after the edge has been sampled, and it took the write once, at the
end of cycle 26, and answered in cycle 35. The repeated write stored the
same size and changed no frame. Each run kept the write latency of the
interface note, counted from the edge at which it took the write. An input
that changes at the sampling edge is a race in any simulation, and the
offset is not a difference between the RTL and the netlist.

The read tasks now return half a nanosecond after the edge, as the write
task does, and the count of slave responses would have caught the repeated
write. On a copy of the testbench with the read task as it was, the count
failed the one-cycle RTL run with 48 write responses to 46 writes taken.
With the fix, a trace in copies of the testbench showed the same valid and
ready outputs, read data and burst addresses in every cycle of the one-cycle
run on the intra-only RTL and netlist, and the unknown report of ``make
gls_reset_rtl`` is unchanged.

The testbench as it stood before the frames were added, run on the RTL
before the reset hold, fails all three runs, with the read taken in cycle 3
after every pulse of one or two cycles in mid-run and after the one-cycle
pulse at power-on.

``make gls`` runs each test of ``GLS_TESTS`` on the netlist of ``GLS_BUILD``
(the default build unless named) and requires the same streams,
reconstruction and records as the RTL run of the same test. The list holds
reg_basic, e2e_qp0, e2e_narrow, e2e_bus_error, e2e_badcfg, e2e_resize and
e2e_cbr, the last with CBR rate control and the comparison with the
reference model. Each test runs in its own folder, so ``make -j2 gls`` runs
two at a time, and the target ends with the count of tests passed and
failed. A netlist run is stopped after ``GLS_TIMEOUT`` seconds (four hours),
because e2e_cbr runs well past the runner's own hour.

On the default netlist of the current RTL, from unknown values at seed 1,
reg_basic and e2e_bus_error of the list and e2e_axi_aw_with_w wrote the same
streams, reconstruction and records as the RTL, each through its own ``make
build/gls/default/TEST.ok``. Every write of these runs passes through the
write arbiter that offers W with the address. The memory of
e2e_axi_aw_with_w takes a write address only together with the first beat of
its burst (the aw_with_w profile). All 311 write bursts of the netlist run
were taken that way and its four frames matched the model, so the netlist
raises WVALID without waiting for AWREADY, from unknown values as well.
e2e_axi_aw_with_w is not in ``GLS_TESTS``, so ``make gls`` does not run it.
The times below are wall seconds of the netlist run and of the RTL run that
it is compared with, beside synthesis, layouts and other netlist
simulations.

===========================  ==========  =======  ======================  ======
Test                         Netlist     Cycles   Netlist and RTL run     Result
                                                  (s wall)
===========================  ==========  =======  ======================  ======
reg_basic                    default     22,371   163 and 4               pass
e2e_qp0                      default     15,547   134 and 5               pass
e2e_narrow                   default     39,720   266 and 6               pass
e2e_bus_error                default     45,313   326 and 10              pass
e2e_badcfg                   default     19,280   158 and 6               pass
e2e_resize                   default     58,157   320 and 6               pass
e2e_axi_aw_with_w            default     37,604   220 and 10              pass
e2e_intra_status             intra-only  27,170   47 and 5                pass
e2e_push_uncommitted_single  single      30,291   187 and 5               pass
===========================  ==========  =======  ======================  ======

e2e_qp0, e2e_narrow, e2e_badcfg, e2e_resize, e2e_intra_status and
e2e_push_uncommitted_single ran after the others, four at a time on six
cores beside a two-core CI run. e2e_cbr, the longest test of the list,
has not run on the current netlist. It last ran on the netlist of release
1.0, where it wrote the same output as the RTL. ``make gls`` has not run as
one command.
Told to expect the default build, the reset check failed on an earlier
intra-only netlist on CAPS (``0x04040010``, no inter path).

``make pnr`` lays out one unit at a time from the configuration and
constraints in ``syn/``: synthesis, placement, clock tree, routing and the
final report at the slow (WC) and fast (BC) corners, then an equivalence
check of the routed netlist against the unit's RTL with the macros compared
at their pins. Before that, ``syn/final_drc.tcl`` deletes the routing
obstructions, which the GDS does not hold, and checks the design rules with
fixed shapes included, opens by metal and antenna rules on the whole layout,
apart from the router's own count. ``syn/check_pnr.py`` fails a unit on an
unrouted net, a router violation, a fault of that final check, negative
worst or total slack at either corner, an equivalence result other than a
pass, a missing or unparsed report, or a missing or negative timed path from
the unit's reset stage, from its data inputs or to its outputs at either
corner. The constraints leave the reset
paths out of synthesis and placement, where the reset nets are still
unbuffered, and ``syn/reset_timing.tcl`` removes that exception before the
clock tree, so they are repaired and reported like data paths.

The clock is 2,604 ps. Ports are timed with a fifth of the cycle at most and
10 ps at least outside the unit. The neighbours are registers on the same
balanced clock tree, whose insertion delay is about 300 ps at the slow
corner and about 130 ps at the fast corner. The virtual clock io_clk
launches the inputs and captures the outputs, with that insertion as source
latency, 130 ps early and 300 ps late. Hold is therefore checked at both
corners against the earlier launch at the inputs and the later capture at
the outputs, and a path from an input straight to an output has to take
both. After the clock tree, hold repair runs again in up to four passes,
each allowed as many buffers as the unit has cells instead of a fifth of
them, and in these passes the outputs are aimed at a hold uncertainty of
100 ps instead of 20 ps (``syn/hold_repair.tcl``), because the estimates
before detailed routing put the unit's own tree at the fast corner up to a
quarter later than the routed tree has it. In control at sixteen streams a
leaf of the tree that the routed design reaches in 196 ps was estimated at
249 ps after global routing, so an output launched from it met hold by
50 ps there and missed by 20 ps after routing, when the repair aimed at the
plain 20 ps. ``syn/macro_pins.tcl`` places an M5
routing obstruction over the pin edge of every register-file macro before
global routing, so that each pin is reached by an M4 wire from outside. The
ram unit left 530 router violations at the macro pins without it.

Every unit is synthesized with the aim of ``make synth`` and laid out from
the one configuration and constraints, with only the core utilization, a
floorplan setting and the sizes of the control unit at four streams and of
the ram unit set per unit in the Makefile. A repeated run reuses a netlist
or layout only while the recorded aim, parameters, utilization and the
checksums of the constraints, the configuration and the unit's own RTL
files (its top module, every module it names, and the include files) are
unchanged. ``make pnr`` ends with ``make pnr_table``, which writes the table
below from the units' reports (``build/pnr/table.rst``, and
``build/pnr/table.md`` for the README). It fails unless every unit passed
its report check with the same aim, constraints and configuration, and from
its RTL as it now stands.

The rows of eleven units were written by ``make pnr_table`` from one run of
each, all from the RTL, constraints and layout settings of commit 14beba4,
and the table script checked each unit's recorded RTL checksums against the
RTL as it stood. Later commits leave the RTL files of those units unchanged
(their checksums, computed as the table script computes them, are equal on
the current RTL). The mode decision row comes from its layout at commit
136cbeb, after rate lane 0 took nC 0 for the blocks of an abandoned
macroblock, and ``make pnr_table`` wrote it from that report alone,
checking it against the current RTL. The two sets of rows were joined by
hand, because no single build folder holds all twelve layouts. Every unit
was laid out with its own make target, several at a time on the shared
machine, and ``make pnr`` did not run as one command.

Mode decision took three layouts of its current RTL. At the 40%
utilization of its earlier layouts the router stopped with 6,181
violations left after nine rounds, its count falling too slowly to reach
zero, and at 35% it routed but missed setup at the slow corner by 32.5 ps
(8.0 ps on input paths). At 32% it passes, and the Makefile now sets 32%.

With the constraints' model of the neighbours every port bit needs hold
buffers, so the cell counts rose against the layouts before that model,
by 56% in control at four streams and by 5% to 13% in FME and IME, and
the write arbiter, whose 128-bit data passes straight from its clients to
the port, went from 976 cells to 3,985 and is laid out at 5% utilization
to leave room for them. The lowest hold slack is that of FME at the fast
corner (11.2 ps), and every unit is under the 20 ps margin that hold
repair aims at. The lowest setup slack is that of mode decision at the
slow corner (12.6 ps), on a path from an input, and then fetch (32.6 ps),
also from an input. Cells are the standard cells without fillers, and the
area is that of the cells and macros. At sixteen streams the active
configuration words (16 by 246 bits) fit within the 4,096 bits kept in
flops, so the control unit holds only the six fakeregfile_64x64 macros of
the job entries and records. The ram wrapper has no reset, so its row has
no reset path. The port column gives the worst hold slack of the paths
from the data inputs and to the outputs at each corner.

.. list-table::
   :header-rows: 1

   * - Unit (top)
     - Cells, macros
     - Area (um2)
     - Utilization set / final (%)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Port hold in / out, WC / BC (ps)
     - Reset setup / hold WC (ps)
     - Router violations
     - Final DRC, opens, antennas
     - Equivalence
     - Make target
   * - Deblocking (gv_dbf)
     - 74,729, 18
     - 13,943
     - 30 / 32.9
     - 374.0 / 999.3
     - 47.9 / 13.1
     - 47.9 / 416.6, 50.3 / 84.0
     - 1,497.8 / 156.2
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/dbf.ok``
   * - Control (gv_ctrl, 4 streams)
     - 97,650, none
     - 11,451
     - 20 / 30.5
     - 557.7 / 1,362.0
     - 39.6 / 18.8
     - 39.6 / 344.4, 59.6 / 32.5
     - 889.8 / 134.8
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/ctrl.ok``
   * - Control (gv_ctrl, 16 streams)
     - 182,785, 6
     - 22,782
     - 20 / 26.2
     - 489.9 / 1,297.6
     - 65.7 / 17.1
     - 89.0 / 325.7, 64.3 / 39.1
     - 867.5 / 135.8
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/ctrl16.ok``
   * - Rate control (gv_rc)
     - 33,574, 16
     - 8,374
     - 40 / 44.1
     - 435.0 / 1,126.5
     - 50.1 / 19.9
     - 50.1 / 451.6, 58.2 / 89.9
     - 1,404.1 / 230.1
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/rc.ok``
   * - Output DMA (gv_odma)
     - 31,942, none
     - 3,500
     - 15 / 26.8
     - 501.4 / 962.8
     - 46.6 / 19.6
     - 46.6 / 304.3, 69.2 / 69.8
     - 1,723.3 / 136.1
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/odma.ok``
   * - Writer (gv_bsw)
     - 21,685, none
     - 2,369
     - 20 / 31.1
     - 556.6 / 976.6
     - 47.4 / 19.8
     - 47.4 / 313.3, 68.9 / 31.8
     - 1,628.0 / 162.1
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/bsw.ok``
   * - Write arbiter (gv_axi_wr_arb)
     - 3,985, none
     - 304
     - 5 / 52.2
     - 720.9 / 1,051.9
     - 36.6 / 19.6
     - 36.6 / 199.4, 19.6 / 19.6
     - 1,330.3 / 120.1
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/wrarb.ok``
   * - IME (gv_ime)
     - 283,414, 2
     - 36,984
     - 40 / 47.1
     - 97.1 / 853.3
     - 36.8 / 18.3
     - 122.2 / 202.1, 21.1 / 21.1
     - 1,255.6 / 130.4
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/ime.ok``
   * - Fetch (gv_fetch)
     - 109,404, 76
     - 30,165
     - 30 / 34.2
     - 32.6 / 736.3
     - 55.4 / 17.6
     - 55.4 / 208.4, 27.2 / 27.2
     - 1,260.0 / 165.1
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/fetch.ok``
   * - FME (gv_fme)
     - 436,050, 30
     - 62,286
     - 35 / 39.1
     - 285.6 / 1,073.4
     - 50.1 / 11.2
     - 120.4 / 193.6, 19.8 / 19.8
     - 898.5 / 88.9
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/fme.ok``
   * - Mode decision (gv_md)
     - 456,608, 17
     - 63,098
     - 32 / 39.2
     - 12.6 / 840.1
     - 49.2 / 16.5
     - 140.6 / 217.6, 39.7 / 39.7
     - 1,020.4 / 213.4
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/md.ok``
   * - One RAM wrapper (gv_ram_1r1w, 128 bits by 256 words)
     - 2,615, 4
     - 1,298
     - 30 / 34.4
     - 1,219.3 / 1,653.5
     - 37.2 / 16.1
     - 37.2 / 216.9, 51.4 / 16.1
     - no reset stage
     - 0
     - 0, 0, 0
     - pass
     - ``make build/pnr/ram.ok``

The table below gives, for the layouts of release 1.0, the reset paths at the fast corner
and the hold buffers that repair inserted after the clock tree and after
global routing. The wall time from synthesis to the equivalence check is
taken from the times of each run's files, to the minute. Fetch, deblocking
and both control layouts ran side by side, then the small units one at a
time and mode decision, IME and FME beside them and beside netlist
simulations, so the times are only a rough guide. The memory of these runs
was not recorded. On the first release candidate mode decision took 103
minutes and 7.3 GiB, FME 35 minutes and 8.8 GiB and IME 53 minutes and
5.0 GiB, two at a time on a busier machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Reset setup / hold BC (ps)
     - Hold buffers
     - Wall time (min)
   * - Deblocking
     - 2,109.4 / 69.2
     - 1,195
     - 10
   * - Fetch
     - 1,601.3 / 50.3
     - 7,427
     - 11
   * - Output DMA
     - 2,032.4 / 39.2
     - 824
     - 1
   * - Writer
     - 2,127.6 / 58.0
     - 1,052
     - 2
   * - Write arbiter
     - 1,818.0 / 44.0
     - 1
     - 1
   * - Mode decision
     - 1,817.4 / 67.8
     - 48,395
     - 24
   * - Rate control
     - 1,998.3 / 48.7
     - 1,581
     - 1
   * - IME
     - 2,215.7 / 31.1
     - 10,095
     - 14
   * - FME
     - 2,038.7 / 44.4
     - 21,634
     - 14
   * - One RAM wrapper
     - no reset stage
     - 1
     - 1
   * - Control, 4 streams
     - 1,570.3 / 61.9
     - 1,853
     - 7
   * - Control, 16 streams
     - 1,351.7 / 58.4
     - 7,491
     - 14

Unknown values after a one-cycle pulse
--------------------------------------

After a one-cycle pulse every unit takes one reset edge, at the end of cycle
2. A register without a reset that sits beside a valid pipeline takes an
unknown value at that edge and a known one only at the next, and the unknown
moves down the pipeline beside valid bits that the reset has cleared. After
a pulse of three cycles the units take three reset edges, so these
registers are known earlier. ``make gls_reset_rtl`` dumps the RTL from
unknown values, arrays included, for 60 cycles after a one-cycle and a
three-cycle power-on pulse, with the testbench's first writes presented from
cycle 1. ``dv/scripts/unknown_report.py`` then lists the late signals, which
are unknown in a cycle after the one-cycle pulse and known in the same cycle
after the three-cycle one (``build/gls_rtl/unknown.txt``). The target fails
if a late signal remains in cycle 20 or later.

=====================  ==============  ==========
Cycle after rst_n      Late registers  Late wires
rises
=====================  ==============  ==========
3                      174             43
4                      100             39
5                      62              31
8                      63              39
10                     52              16
12                     26              14
15                     2               7
16 to 60               0               0
=====================  ==============  ==========

Counted without arrays, 83 signals are late in cycle 3 and 37 in cycle 5.
All 413 late registers (``make gls_reset_rtl``) belong to the groups below,
and we traced each group in the RTL to the bits that qualify it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Late registers (cycles)
     - Qualified by
     - Where they are read
   * - Control, each stream
     - ``sh_nmb_reg`` (3)
     - ``apply`` (a dispatch after a COMMIT)
     - the size check, where it is ORed with a width below 16, which is 1
       while the shadow holds its reset value, and the active word, written
       only with ``apply``
   * - IME
     - row and offset tags of the source rows (3), the SAD stage's row,
       offset and group fields (3 to 8), the minimum trees' partition and
       offset pipelines (5 to 10)
     - ``tag_valid_reg``, ``row_valid_reg``, ``slot_reg``,
       ``valid_pipe_reg``
     - writes of the current rows, the SAD sums and the best-cost table,
       each enabled by its valid
   * - FME
     - row and tag pipelines of the luma and chroma rows and of the lanes
       (3 to 14), the SATD stages' row and first and last flags (9 to 12),
       the picked tag (14 and 15)
     - the valid pipelines of each stage, ``c1_valid_reg``, the pick's
       ``out_valid``
     - the next stage's valid, taken as the AND of the field with its own
       valid, and the release of a busy tag, enabled by the pick
   * - Fetch window
     - ``fme_s1_chroma_reg``, ``fme_chroma_reg`` (3 and 4)
     - ``fme_s1_en_reg``, ``fme_en_reg``
     - the alignment stage, enabled by ``fme_en_reg``
   * - Mode decision
     - the CAVLC length lanes of the rate unit (3 to 15), the transform's
       tag, kind, DC input and rounding-offset pipelines and the DC
       transform (3 to 13), the level RAM's write address (6 and 7), the
       Intra 4x4 cost's mode and slot (13 and 14), the Intra 16x16 band
       chroma flags (4 and 5)
     - ``valid_reg`` of gv_cavlc_len, gv_tq and gv_tq_dc, ``wl_wr_en``,
       ``cost_valid_reg``, ``band_valid_reg``
     - outputs to the next unit with their valids, the level RAM write,
       the best-trial update and the band sums, each enabled by its valid

No late value is used before it is known. A register with a reset takes one
only through an AND with its own valid bit, which is low, or in the control
unit through an OR with a bit that is 1, and every decision and RAM write on
one is enabled by a valid bit or state that the reset has set. The size
check of the control unit is the only such register without a valid bit of
its own. Even where the OR would not hide the unknown, the check's result is
known from cycle 6, and the testbench's COMMIT, taken in cycle 5, reads it
at the end of cycle 12. No output port carries one, and the report finds
none after cycle 15. The first register write is taken in cycle 5, and a job
that reaches the pipeline needs at least six writes (size, level, ring size,
COMMIT, ENABLE and the push). After a one-cycle pulse in mid-run the same
registers hold values from before the reset instead of unknown ones, in the
same cycles and behind the same qualifiers.

The bound checkers were read for the first edge at which each is enabled
after a one-cycle unit reset, where a look-back of one edge returns values
from before the reset. Every property in ``rtl/chk`` and ``dv/`` that uses
``$past``, ``$rose``, ``$fell`` or ``$stable`` falls into one of these
cases:

* The handshake holds and every other property that looks back only after
  ``|=>`` or after a sequence of two edges compares values from after the
  reset, because no attempt starts at the edge that took the reset. So do
  the latency checks, which look back to their own antecedent, and the port
  rules of the testbench interfaces, which follow the pin.
* ``a_desc_frozen``, ``a_kill_no_token``, ``a_total_coeff`` and
  ``a_block_time`` read registers in their antecedent that the reset has
  cleared, so the antecedent is false at that edge, and ``a_ptr_moves``
  requires the reset to have been high at the edge before.
* ``a_abort_ends`` and ``a_drop_ends`` see a fall at that edge after a reset
  during an abort, and then check the reset state (Intra 16x16 idle, no
  search or block outstanding), which holds. They can neither fire falsely
  nor miss the end of an abort there.
* ``a_cause`` (CAVLC length), ``a_lvl_cause`` and ``a_dc_cause`` (transform)
  and ``a_done_cause`` (Intra 4x4) look back 6 or 8 edges, which reaches
  values from before the reset for as many edges after any reset, so an
  output valid that the reset failed to clear was excused by a valid input
  from before it. They now count the edges since the unit's reset in the
  checker, and require the output valid to stay low until the look-back lies
  past the reset. A copy of gv_cavlc_len whose last valid stage keeps its
  value in reset, fed an input in every cycle across a one-cycle reset,
  passed the old ``a_cause`` and fails the new one. The unit tests of the
  transform, rate, Intra and MD units (their ``make unit`` runs) and
  e2e_reset_pulse1, e2e_reset_pulse2, e2e_reset_busy and e2e_reset_pending,
  each run alone with ``dv/scripts/run_top.py``, pass with the change.
* The IME unit test's procedural check of a dropped output valid runs after
  a reset of five cycles only.

Known issues
------------

Five top-level runs are in the known-issues suite: e2e_axi_recon_strobes
(see AXI master), e2e_reset_pulse1_s22, e2e_reset_pulse1_s28 and
e2e_reset_pulse2_s32 (see Reset) and reconf_random_s36 (see Testbench,
proofs and regression). The last four run a regression test at a seed of
a probe (``make kill_seeds``) that the suite does not otherwise use. The
weaknesses we know of are listed by area.

CABAC is not yet in the RTL's writer or mode decision. It exists in the
reference model and the algorithms note, and in the RTL only as the
writer's arithmetic coder and binarizer and mode decision's residual rate
lane (see CABAC below).

AXI master:

* e2e_axi_recon_strobes fails. The reconstruction writer ends a row whose
  MB-aligned width is not a multiple of 64 bytes with a four-beat burst
  whose beats past the row end have WSTRB 0, in the stride padding, and the
  test holds every beat to full strobes. The interface note first said only
  that the reconstruction is written with full strobes, and it now says
  that every byte of the picture is strobed and the beats in the padding
  carry WSTRB 0, which is what the design does. The test stays in the
  known-issues suite with that stricter rule. Every other test lets such an
  empty beat pass and still faults a partial one.
* The interface note does not say whether a dropped frame may write the
  byte just below the read pointer. The ring's free space includes it, but
  a DONE frame must leave it free. The memory model's ring check protects
  only the bytes from the read pointer to the end of the last popped frame,
  so it does not fault that byte, and the scoreboard's ring room check sees
  DONE frames only.
* The ID roles tell a source plane from a reconstruction, but not one job's
  plane from another's. A read of the wrong job's plane of the right kind
  is caught only when that plane is released, never written or read outside
  its bounds.
* Extra write beats after a burst are caught at the end of a run only when
  no later burst takes them. Otherwise they show as a WLAST fault on the
  next burst.
* The e2e_axi tests ran at seed 1 only.
* e2e_axi_aw_with_w, e2e_axi_aw_with_w_streams4, e2e_axi_w_before_aw and
  e2e_axi_write_order_mix ran at seed 1 only. They pass on the current
  RTL, and on the RTL before W stopped waiting for AWREADY each ended on
  the cycle watchdog with the output DMA's AWVALID (AWID 3) high and WVALID
  low.

Rate control:

* Since the log-domain law, the model part of ``make pruning`` has run
  again (worst +2.40%, as before). Its two RTL runs at constant QP ran on
  the final RTL through their own targets (``make -j2
  build/pruning/prune_rotation1.ok build/pruning/prune_rotation2.ok``),
  and each matched the model on all 12 frames of its four streams.
  ``make pruning`` has not run as one command since the law changed.
  ``make throughput`` ran again on the current RTL, with W offered with
  its address, and gave the same 619.5 cycles per macroblock for both runs
  (513.1 for the 1080p IDR frame).
* The rate target is missed on three of the four unseen clips
  (``make rate-unseen-model``) and on one of the four new clips (``make
  rate-new-model``, see Rate runs). Most of the unseen misses measure the
  configuration. Bars and the Sierpinski carpet cost less than 64 bits a
  macroblock at QP_MIN 10 (the carpet at every frame, the bars at every
  frame but the jump at frame 55), and the zone plate's requested IDR and
  the bars' jump frame cost more than TARGET at QP_MAX 48 (``make
  rate-reach``).
* The current law misses on its own on the new cut clip (rate_checker_cut)
  at frame 22, 12.1% over, where an expensive last macroblock row meets
  QP_MAX 48 with no row left to pay it back (see Rate runs). The clip's
  first recipe gave another clip at every run, and the misses measured on
  those clips (up to 99.3%) are not repeatable.
* gv_rc follows the current law. On it the gv_rc unit test passes, and
  e2e_mbrc_slices, e2e_mbrc_model and e2e_edge_qp, which failed against the
  current model on the RTL of release 1.0, pass at seed 1 through the
  regression suite's runner (``dv/scripts/run_top.py --test NAME``), as does
  e2e_cbr (CBR without MB_RC). They equal the model on every frame and on
  396, 792, 384 and 594 macroblock QPs and rate-control requests. The rate task of the QP_pred
  proof chain (``qp.sby rate`` of ``make formal``, run alone) passes on it
  by PDR. ``make ci`` then passed on the merged RTL with gv_rc on the
  current law (see Continuous integration), and ``make rate`` passed on it.
  rate_bars_retarget and three runs of ``make rate-new`` ran one by one (see
  Rate runs).
* The carpet and the zoomed spectrum at 1280x720 run on the model alone.
* The carpet case of the gv_rc unit test misses its bounds under the
  current law and under the law of release 1.0, and is listed as known. Its
  content pays only for QP steps below the QP each macroblock last had, as
  the carpet did at frames 12 to 23. Neither law models that, so the frame
  QP walks down frame after frame while the frames land on both sides of
  their plan. The rate runs' figures of the carpet under the current law
  are in Misses of the current law.
* The bars case's landing check passes under both laws, so only its QP
  check tells the current law from that of release 1.0.
* The lines that moved the model error to the profile's share carry none of
  the mutant drawing's operators (most are wire declarations, which it
  skips), so ``draw.py --since`` drew no row from them. The change is
  covered by the model comparison of the unit and top-level tests, the
  bars case and the checker's ``a_share_total``.
* The rate target is met with little margin on rate_cut_noise (8.2%) and
  rate_180k (8.3%), two of the seen runs.
* ``make rate-reach`` judges a frame at constant QP, which the frames of a
  CBR run are not coded at. On the bars it lists frames 57 and 59 as out of
  reach, and the law meets both.
* The landing bounds of the unit test are first-order. They take the
  content as a constant multiple of the plan and the profile's share as
  equal to the plan's, which the test's rows are not, and the rows before
  DR-10's hot row as landing on their plan.
* The bounds above the model are loose, so a law without the model error
  term meets them (1.114 and 1.297 against 1.196 and 1.574), and DR-10 lands
  at 1.041 with or without the term. Only the bounds below the model and
  the bars frame's landing catch that test bug (``make rate-bugs``).
  ``make rate-bugs`` is not part of CI.
* gv_rc reads a slot's sums a few cycles after its last report, so an update
  within two cycles of it would miss that report (``a_sums_final``).
* gv_rc_mb keeps no queue, so a report inside the previous one's 16-cycle
  sequence is lost (``a_engine_free``). MD reports once in 50 cycles at most.
* The row profile uses 16 macros of 128x64 for 2,048 words of 24 bits, and 40
  bits of each word are unused, because the wrappers have no write mask.
* The gv_rc unit test checks the MB QP in the cycle after each report and
  before the next one, not in every cycle between.
* e2e_mbrc_slices uses one clip (testsrc).
* The schedule sees CBR only through the model comparison and the header QP
  range, and the bucket is not read back.

Throughput and coding:

* tp_1080p measures one clip at one QP with early skip off, per frame from
  its first source read to the host's pop, not in steady state.
* MD's first decision takes up to 610 cycles against 640 in its unit test,
  and heavier FME window traffic than that test draws has not been tried.
* The writer misses its 640-cycle budget on macroblocks that mix
  coefficient-bound and byte-bound blocks, with 661 cycles in one slice and
  680 with a slice per macroblock, and 654 and 673 with the macroblock held
  to the I_PCM rate (bsw_worst_mix, ``make unit``). Its two paths work in
  series (architecture note, section Bitstream and completion), so such a
  macroblock costs the cycles of its light blocks plus the bytes of its
  heavy ones. With every block light (39 bits a luma block), the sequencer
  spends 498 cycles on 1,179 bits and 143 bytes. A heavy block at QP 0
  carries 368 bits, so it puts out 46 bytes in its 19 cycles, and about six
  of them fit in the 2,021 bits left under 3,200, which adds about 160
  cycles. A slice header per macroblock adds another 19 cycles and no
  macroblock bits. The RTL is unchanged.
* 680 cycles is the worst case built, not a proven maximum. The hill climbs
  that pick the light and heavy blocks maximize bits, not emulation
  prevention, and their result moves by a few cycles with the number of
  climbs. The first macroblock of a frame, which also pays the previous
  frame's end and the parameter sets, is not measured. Mode decision keeps
  the macroblocks at the I_PCM rate over I_PCM, but whether another
  candidate of the same content would win is not shown. The figures stay
  below the 720 cycles a macroblock of the throughput requirement, but no
  top-level run has tried such content.
* The model's exhaustive mode decides sub-macroblock vectors by FME's
  refinement and Intra 4x4 blocks one by one, not every combination.
* The per-MB sizes of R2-3 come from the model, because no CAVLC parser is
  built, and stand for the encoder only where the bytes match.
* An intra rounding offset off by one at QP 18 to 23 changes no reachable
  level, so no test can catch it. The transform unit test catches ``f - 6``,
  ``f + 7`` and on the DC path ``f - 2``, ``f + 3``.
* The MD unit test checks the chosen candidate, not the shortlist. Only the
  drop assertions of MD's checkers would catch a missing drain.

CABAC:

* The writer's arithmetic coder, context memory and binarizer are built
  and unit-tested, but gv_bsw does not instantiate them, and MD's
  estimator and bin bound are not in the RTL. The binarizer's unit test
  compares entries, signatures and ``W`` with the model, not the coded
  bits with the model's slice data.
* Under rule R4 the bin bound still forces I_PCM at QP 20 and below
  (``make cabac-rules``). The 60 testsrc2 QCIF frames code 6 macroblocks as
  I_PCM at QP 20, at 0.952 times the CAVLC bits, and 121 at QP 14, at
  1.137 times. The 1080p testsrc2 pair codes 90 at QP 20, at 0.955 times.
  These are dense Intra 4x4 macroblocks whose candidates of lower J need
  more than 640 writer cycles, because a level of magnitude 5 or more takes
  three or more entries and a significance map four bins an entry. The
  four testsrc QCIF frames at QP 14 lose 38 candidates to the bound and no
  macroblock to I_PCM. From QP 26 up no clean clip loses a candidate.
* Noise does not fit under any rule. Under R4 the three noise QCIF frames
  code 156 of 297 macroblocks as I_PCM at QP 24, at 1.277 times the CAVLC
  bits, and 143 at QP 30, at 1.445 times, and none at QP 36. Without a
  bound CABAC takes 1.077 times the CAVLC bits at QP 24
  (``make cabac-rules``).
* R4 forces no I_PCM in the clip of the DR-27 case (mandelbrot QCIF at
  QP 30), so cabac_pcm_q30 codes under rule base, and no case of
  ``make model`` places I_PCM beside coded intra macroblocks at QP 30
  under R4.
* The noise case of DR-28 (about 4,600 bins a macroblock under a slice
  limit at low QP) cannot arise, because such a macroblock exceeds the bin
  bound and is coded as I_PCM (cabac_noise_q0_slices). cabac_zero_words
  are exercised on the tile clip (838 words) and on noise at QP 24 without
  a slice limit (490 words, ``make model``).
* The outstanding count has 16 bits. A slice whose code value leaves more
  than 65,471 bits undecided in one run would wrap it, which the checker's
  ``a_pending`` catches first. The unit test reaches 311 at seed 1.
* The unit test reads m and n from the same file as the generator, so it
  checks the table and the formula but not the values of the file. The
  reference model holds its own copy, typed separately, which ffmpeg's
  decoding checks for the contexts and QPs the model's cases reach. The two
  copies were compared once, value by value, over the 944 pairs both hold
  (the model also holds ctxIdx 70 to 72), and all agree. The file was also
  compared once with the tables of FFmpeg's H.264 decoder. No test repeats
  either comparison.
* The coder runs in its unit test only. It is in no regression test, in
  neither ``make synth`` nor the layout, and in no equivalence check or
  gate-level simulation. Its timing is the synthesis estimate in the
  architecture note.
* The CABAC rate lane (gv_rate_cabac) is built and unit-tested, but mode
  decision does not instantiate it, and the pending flags, the bin bound
  and the other elements' rates are not in the RTL. Like the coder, it runs
  in its unit test only and has no layout, no line and branch figure and no
  gate-level run. Its timing is the synthesis estimate in the architecture
  note.
* The lane takes states of 0 to 62 only, as the slice initialization and
  the state transitions give them. Its tables also give the model's result
  for pStateIdx 63, but no test sends it, and the checker refuses it.
* The lane's latency is ``c + 7`` cycles where gv_rate takes 6, and this
  enters the Intra 4x4 chain, whose next block needs the chosen trial's
  states. A dense block (16 levels of 1 to 4) has ``c = 24``. Its four
  trials start from the same states, so on one lane they follow each other
  ``c`` cycles apart, and one block would take well over the 36 cycles
  that the algorithms note allows it (section Schedule). Four lanes, one
  per trial, keep the trials side by side but still add ``c + 1`` cycles
  to the block. We have not changed the schedule for it.

Frame geometry and slices:

* The largest sizes the commit check accepts (1920x1152 and 1152x1920,
  8,640 MBs) are committed in e2e_geom_commit but never coded. The largest
  coded frame is 1920x1080 (8,160 MBs) in ``make throughput``, and in the
  regression suite the widest frame is 1920x16 and the tallest 16x1920, so
  PROGRESS and the macroblock count of the rate control are not taken near
  8,704.
* The commit check does not hold LEVEL_IDC against the frame size
  (interface note, section Commit and generation). e2e_geom_resize codes
  1920x16 at level_idc 10, whose 120 MBs exceed the 99 that level 1 allows
  for a frame, and ffmpeg decodes it without a message. The host must choose
  a level that fits its frames.
* With EP_RESERVE 0, a slice of several macroblocks can go over
  SLICE_MAX_BYTES through its emulation prevention bytes. In e2e_geom_ep
  every frame of the stream without a reserve held three such NAL units (up
  to 1,683 bytes against 1,600), and each was counted in OVERSIZE. The
  interface note says that SLICE_MAX_BYTES limits every NAL unit and that
  OVERSIZE counts those over it, but not which NAL units may go over. The
  fit rule of the algorithms note (section Slice fit) accounts for them.
* Noise at QP 12 and below is coded as I_PCM in the e2e_geom tests (a PSNR
  of 99 dB), so the stream with QP_MIN and QP_MAX at 0 exercises the bounds
  of the rate control but codes no coefficients at QP 0. The stream at
  constant QP 0 (testsrc2) does.
* e2e_geom_last_skip shows at the ports only that the last slice of each P
  frame holds the last macroblock alone. That the macroblock was skipped
  rests on the model comparison and on the slice's size (7 bytes).

Control and registers:

* Offsets of a page that hold no register are unmapped (interface note,
  section Address map), but reg_map_fields only counts their answers (every
  one was SLVERR, with data 0 on reads) and requires that writes there
  change no register.
* The bits outside a register's fields are not checked, because the
  register map gives no value for them. reg_map_fields compares each
  register under the mask of its fields.
* A write to RING_RD_PTR is judged on the pointer as its strobes leave it,
  against the size of the ring in use (interface note, section Output
  ring). reg_map_fields writes only values for which the word written and
  the merged pointer fall on the same side of the size, on a stream whose
  shadow and active ring are the same, so it tests neither rule.
* A write to JOB_PUSH or CPL_POP through one lane holding 0 pushes and pops,
  as the note says. A write with no strobe at all is not tried, because the
  note does not say whether it counts as a write.
* After the last record is popped, CPL_HEAD has VALID 0, and the note gives
  no value for its other fields, so the CPL_HEAD read against the last pop
  of a round accepts any word with VALID 0.
* e2e_reg_latency16 holds the register latency to the bounds of the
  interface note. Its load is one host that reads beside its writes. Until
  the first stream has pushed its last frame, its STATUS polls find four
  jobs held in 82% of them (3.58 on average), because a slot is refilled
  only after the host has popped the record and pushed again (``make top``).
  Every record of that load follows a coded frame.
* e2e_reg_burst16 loads the register port with completions that need no
  coding (CONFIG_ERROR, CANCELLED). Each round stops eight streams at once
  with 27 to 30 jobs queued and 2 to 4 frames in flight under them. Every
  other round, and the two rounds after the coding streams' last frame,
  first waits up to 60,000 cycles for all four slots to be held (8 or 9 of
  those 9 rounds got them) and fills the rejected queues, so up to 24
  rejected jobs follow the ABORTED and CANCELLED records. The poller saw up
  to 53 records of the rejected and stopped streams in one burst, over 439
  to 765 cycles, but it reads each stream's STATUS only every 282 cycles,
  so how closely the engine wrote them is not measured. With the engine
  turns every read stayed within 33 cycles and every write within 33 at
  seed 1 (the test runner of ``make top``, run alone). Before them the
  figures were 24 and 35 at seed 1 and 28 at seeds 2 and 3, which have not
  been run again. The seeds change the register bus gaps, the
  order of the stops and the delay before some of them, and the record
  counts are the same at each.
* A rejected stream has one turn in each round-robin pass (interface note,
  section Jobs), so a coded frame that ends frees its slot for one
  rejection per rejected stream before the next coding stream takes it.
  Only kills, which leave no coding stream eligible, release whole rejected
  queues. The two coding streams hold two slots while they run, so at most
  three frames are killed at once until their last frame, and four kills
  meet only in the two rounds after it.
* The register latency bounds were worked out by hand from the engine's
  turns and the rate control's answer times. The read bound is proved
  without a bound on two streams (``engine latency_read``), both bounds
  hold to 130 cycles on four streams (``engine latency``), and a read and
  a write of 37 cycles are each reached (``engine latency_reach`` and
  ``engine write_reach``), so both bounds are exact on the engine harness.
  The control unit test reached 35 cycles for a read and 33 for a write at
  seed 1 (``make unit``), and its single-stream build 36 and 25.
  e2e_reg_burst16 builds bursts of records without coding, and
  e2e_reg_worst times the worst cases from the ports (next item). The
  unit test answers QP requests as the rate control would, and only the
  top-level tests use the rate control itself.
* e2e_reg_worst builds the worst cases of the interface note's table at
  the ports (section Registers, fixed rotation). The host can time a
  completion, because a frame completes a fixed time after its last write
  response and the memory model holds that response until the test
  releases it, and the dispatch of the job queued behind the frame
  follows the completion. With a read served just before the trial, so
  that the completion has the first claim, the read reached its bound of
  37 cycles at one offset: it came due as the completion was taken, and a
  write and the dispatch with the 9-cycle answer went ahead of it. The
  write's worst case needs a second completion due while the dispatch
  with the 12-cycle answer runs. The host cannot time that, because it
  would need two frames held at their last write response at once, and a
  held response holds back every later response of its ID, which every
  frame uses for its reconstruction and ring writes. The closest case,
  the write due just after that dispatch with a read ahead of it, reached
  28 cycles against the bound of 37 (``make top``, seed 1, the merged RTL
  of the fixed rotation).
* The single-stream build holds one frame at a time, so its run of the
  latency load has no burst of completions.
* The latency assertions stop counting while a response is held back by
  the host, and an access presented before the previous one of its kind
  has been answered is counted from that answer.
* A finished frame now waits for up to one write, one dispatch and one
  read in the engine's turns, and for up to three completions of other
  slots a round apart, where it used to wait for the current operation and
  one read. The longest drain of the regression suite (832 cycles in
  reconf_random_2 under the harsh memory profile) was measured before the
  turns, and ``make top`` has not been run on the new engine, only
  reg_basic, e2e_reg_latency16 and e2e_reg_burst16.
* With the engine turns a frame can be in flight for at least 60 cycles
  without register reads (``engine progress_reach``), against 35 before,
  and the flight bound of 70 holds to a depth of 85 only. With reads a
  frame is in flight for 80 cycles within 91 (``engine reads_reach``), and
  the bound of 90 holds to a depth of 105 (``engine reads``). No flight of
  90 was found within 111 cycles in a bounded run outside ``make formal``
  (792 s), and none of 70 without reads within 100 cycles (559 s). Both
  bounds are therefore not known to be exact. From the RTL we expect the
  longest flights where a frame waits for the other stream's completion
  in its turn and then for a whole round, or is killed after its reports
  and misses its turn while its slot drains, but no flight trace was read. In the trace of
  a 51-cycle record wait that was read, a frame has all its reports in
  when the host aborts it, so it is killed just before its completion turn,
  its slot drains while the turn passes, and it waits one more round.
* The first release had no record bound with register reads. A host that
  wrote back to back and turned ENABLE off and on could hold a dispatch
  off, because the engine took writes ahead of dispatches and a read
  could take its turn in the first cycle the stream was eligible again.
  With the engine turns a dispatch waits for at most one write, and the
  cycle that ends a write lets the scheduler see the stream as the write
  left it. The record bound of the interface note (51 live cycles, one
  stream, prompt units) is now proved without a bound (``jobs
  progress_reads``), but only on the engine harness with an abstract
  stream context. Two attempts with abc pdr did not close. On the control
  harness with the real stream context, with the job word and the next
  descriptor cut to free values so that the configuration unit dropped
  out, pdr had not closed after 13 to 22 minutes in each of five runs
  (bounds of 56, 64 and 120 live cycles, fair and prompt units, the count
  taken from the OKAY response or from the stream's pointers), reaching
  frames 55 to 102. On the engine harness without invariants it had not
  closed after 9 minutes at frame 79. k-induction with the invariants
  closed in 141 seconds.
* The control unit test's record bound case (ENABLE toggles and pushes
  written back to back while STATUS and CPL_HEAD are read back to back,
  with prompt units) found waits of up to 28 live cycles, within the bound
  of 52. It also passes on the RTL of the first release, where the longest
  wait was 45, so it does not show the stall of the first release, which
  needed a tighter timing than the random host gives.
* ``jobs progress_reads_enabled`` still checks the record bound of 16 live
  cycles of the first release with ENABLE held, to a depth of 60 cycles on
  the real stream context (73 s when the task was run alone). At that depth only jobs without a
  committed configuration reach a record, so it says little about coded
  frames.
* The latency proofs rest on the harness's model of the rate control's
  answer time, which was written from gv_rc's sequencer and is not checked
  against it. Before the engine turns, an answer of up to 12 cycles at any
  dispatch gave a read of 29 cycles against the bound of 28. The read bound
  of 37 likewise relies on the 9-cycle answer of a dispatch that follows a
  write, and with a 12-cycle answer there it would be 40. That case has not
  been run.
* The register read pipeline captures all sixteen stream pages (512 flops)
  before it selects one.
* Each stream keeps its job staging, sequence state, counters, ring read
  pointer and active ring in flops (591 a stream, 9,456 at 16 streams), to
  keep the register page, the output DMA and the completion update off the
  RAM ports. Moving them has not been tried.
* No test shows the counters wrap, because no run comes near 2^32 frames
  or bytes of one stream.
* e2e_jobs_irq cannot show at the ports that a clear met an event in the
  same cycle. Its clears written back to back while a frame ends found the
  bit clear after all eight frames, so each event had raised the line before
  a clear took it. A clear that won over its event would have left the line
  low and failed the test. The line is sampled from the third cycle after
  the response of the write that changed it, because the interface note
  gives no latency from a register write to ``irq``.
* e2e_jobs_dispatch times its writes from the B handshake that leaves frame
  A with its reconstruction and ring bytes written and no write
  outstanding, which the ports give only as an estimate of A's completion.
  The test fails unless some disable finds B in flight and some finds it
  still queued after A's record.
* The interface note does not say whether a rejected job consumes a
  FORCE_IDR request. e2e_jobs_records expects the request kept (a rejected
  job completes without changing the stream's state), and the design
  agrees. An abort of a stream that a bus error has stopped kills no frame,
  so it sets STOP_CAUSE to ABORTED, as e2e_jobs_states expects. A rejected
  job queued behind a frame at an abort completes CANCELLED (interface
  note, section Abort). It ended CANCELLED in e2e_jobs_records, which also
  accepts CONFIG_ERROR.
* The e2e_jobs tests run on the default build only, and
  ``dv/tests/top_times.txt`` does not name them until ``make top_times``
  runs again.

Records after errors and stops:

* The port bound of 8 cycles from an error response to the last new
  ARVALID or AWVALID of its frame (interface note, section Bus error) is
  checked at the ports by the error bound of the testbench in every
  top-level run that takes an error response. The bound checkers of the
  RTL also assert the two internal steps: the deblocking writeback and the
  output DMA report in the cycle after each error response, and the slot
  table kills the slot in the cycle after any report. The fetch unit
  reports only the first error response of a frame, and no checker asserts
  its report's timing, which its unit test checks.
* The error bound tells the frame of an error response by the stream that
  owns the buffer. A later frame of the same stream inside a window would
  be reported as the killed frame's, so a test must enable a stopped
  stream only after the records of the stop have been taken, as every test
  in the suite does.
* On the RTL of the release the error bound fails e2e_bus_error,
  e2e_axi_error_ids, e2e_jobs_records and e2e_edge_slots_reuse, which
  passed before it was added. Their reconstruction and ring write errors
  did not kill the frame, which went on reading and writing, in
  e2e_bus_error for 5,222 cycles after the error response. With the kill
  on an error response all four pass.
* The e2e_error tests place a held error response against the stop write
  to the cycle only where the encoder takes the response at once. The
  measured distance from the write to the response is printed with each
  run. A stop write whose response came before the error response, or
  that left no transaction of the stream outstanding, leaves the order of
  the stop and the end of the bus-error stop to the engine, and then
  either STOP_CAUSE is accepted. This was the case for 2 of 56 errors in
  e2e_error_random, 4 of 56 in e2e_error_random_2, 12 of 20 in
  e2e_error_last_write and 2 of 5 in e2e_error_ring.
* e2e_error_last_write takes as the frame's last write response the one
  left held once the stream has presented no address for 1,500 cycles with
  every other response released. It does not check from the ports that
  the frame had no write left to issue.
* The e2e_error tests and e2e_reg_worst have run in the simulator only.
  Verilator 5.052 accepted the testbench (a build of e2e_error_abort_next
  passed elaboration and was stopped in its compile after about 30 minutes
  on the loaded machine), so they have not run in Verilator or in a
  coverage build.
* The error report and kill path has run in ``make unit``, ``make top``,
  ``make known``, ``make mutants`` and ``make formal``, where every proof
  task ended as required. ``make coverage`` has not run since it was
  added, so its Verilator builds have not run the two e2e_edge tests that
  joined the regression suite.
* An abort answered after a bus-error stop has ended starts a new stop
  that kills no frame, so STOP_CAUSE then reads ABORTED although the frame
  ended BUS_ERROR. In e2e_edge_error_abort at seed 1 this was the case for
  aborts written 100 cycles or more after the error response, and in
  e2e_edge_slots for one of the ten frames. The tests accept either cause.
* The ports do not show which slot a frame takes. Only e2e_edge_handover
  shows that a frame took the slot of one that had just ended, once for each
  of its twenty pairs, with ARREADY held. In e2e_edge_slots_reuse the reuse
  comes from the timing of the run.
* The macroblock QP check reads the QPs from ffmpeg's debug print, in which
  an I_PCM macroblock shows 0, so it takes the predictor as the QP of such a
  macroblock. It follows one frame size per stream, and only e2e_edge_qp
  uses it. DQP_MAX 2 and 4 are run by e2e_mbrc, e2e_mbrc_model,
  e2e_mbrc_slices and the rate runs, and 3, 5 and 6 by no top-level test.
* The e2e_edge tests have run in Verilator only at seed 1 and without
  coverage, so ``make coverage`` has not counted them. A test run alone
  with ``run_top.py --test`` counts its Verilator build against the runner's
  time-out of 3,600 seconds, and on a loaded machine that build takes
  longer, so a first run there needs ``--timeout`` raised (``--prebuild``
  covers the suite runs only).
* The AVG_QP check of the e2e_jobs record reader takes QP plus I_QP_OFFSET
  at constant QP without the clip to 0..51 of the algorithms note (section
  Rate control, Frame QP), so it would fault a correct record of a
  configuration whose sum leaves that range. No e2e_jobs test commits one,
  and the e2e_edge tests that do take their records through the host
  agent. The reader was left as it is.

Reset:

* e2e_reset_pulse1_s22 and e2e_reset_pulse1_s28 fail. From these random
  initial states, after a one-cycle power-on pulse, bound checkers fire at
  the third edge, the one edge at which the units are in reset: at seed 22
  the stream invariants of the control unit (``a_inv_pointers``,
  ``a_inv_pending``, ``a_inv_resetting``, ``a_stall_limit``) for all 16
  streams, at seed 28 the output DMA's (``a_inv_return``,
  ``a_inv_beats``, ``a_inv_fifo``, ``a_inv_empty``). Nothing fires later,
  and every functional check passes. In ``make kill_seeds`` at seeds 21 to
  40, 10 of the 20 e2e_reset_pulse1 runs failed this way, on the RTL before
  rate lane 0's nC gate as well. The checkers have not been changed.
* e2e_reset_pulse2_s32 fails in the testbench. Its rate-control monitor
  (``tb_top.sv``, section RATE-CONTROL REPORTS) samples the rate-control
  unit whenever the ``rst_n`` pin is high, two cycles before the units
  leave reset, so after a short power-on pulse it can take the unit's
  random start values as a macroblock report outside a started frame. The
  design's outputs are right. The monitor has not been changed.
* In e2e_reset, e2e_reset_busy and e2e_reset_pending an access in the first
  cycle after reset must not be accepted before cycle 5, and no later bound
  is asserted but the master's 4,000-cycle time-out. The top checker asserts
  that the ports open in cycle 5, and e2e_reset_pulse1, e2e_reset_pulse2 and
  ``tb_gls_reset`` require the read to be taken in that cycle.
* The self-test shows each port rule firing on one planted violation
  through a behavioural agent, not on the encoder. The quiet rules are shown
  on one signal each (BREADY, RREADY, ARREADY and ``irq``), not on every
  valid and ready they cover.
* A master port that opened late would show only as a slower test, because
  its first transfer follows the first push.
* e2e_reset_pending uses the throughput profile only. e2e_reset_cut cuts
  accesses waiting for AWREADY, WREADY and ARREADY under both profiles, but
  each case cuts the first access that comes to wait once the hold starts,
  in a 64x48 frame. At seeds 1 to 3 all 18 of its W cuts met reconstruction
  writes (AWID 2), and 2 of its 18 AW cuts met an output DMA write, both of
  one beat, so no burst of the output DMA has been cut in the middle.
* Apart from e2e_reset_pulse1, e2e_reset_pulse2 and e2e_reset_cut, the
  top-level tests in the suite use pulses of three cycles or more.
* Each bound checker stays disabled at the edge where its unit took a
  reset, through a copy of the unit's reset registered in the checker,
  because ``disable iff`` reads the reset after the edge. Without that
  copy, e2e_reset_busy run on a copy of the testbench with a one-cycle
  pulse failed twelve assertions in seven checkers, at the edge that ended
  the units' reset or in attempts that had started before it. With the
  copy, the same run passed and matched the model, and so did
  e2e_reset_pending and e2e_push_uncommitted on a copy with every pulse of
  ``ResetMinCycles`` cut to one cycle. In e2e_reset_pending each of the
  nine accesses presented in the first cycle after a pulse was taken in
  cycle 5.
* The simulator takes the else branch of an ``if`` on an unknown, so the RTL
  run of ``tb_gls_reset`` cannot show an unknown valid bit or enable. On a
  copy of the testbench, an unknown forced into the SAD group timing of IME
  (``slot_reg``) for one cycle after power-on left the RTL run passing. The
  netlist runs (``make gls_reset``, ``make gls_reset_intra`` and ``make
  gls_reset_single``) would show such a use, and they pass.
* ``tb_gls_reset`` samples the master port at the rising edge, in its
  memory model and in the count of the first read burst. The language does
  not fix the order of those samples against the updates that the cell
  models make at the same edge. The intra-only RTL and netlist gave the same
  burst addresses in the same cycles and the same frames, but that is shown
  by the runs, not by construction.
* No run can use a late value in IME, FME or mode decision, because the
  first job reaches the pipeline long after the last one is known (first
  read burst in cycle 187, last late signal in cycle 15). The evidence
  there is the trace of each group to its qualifier (see Unknown values
  after a one-cycle pulse), which follows each group to the registers and
  enables it reaches in the RTL, not through the netlist.
* Of the look-back properties, only the four cause checks were changed, and
  the change was shown on one planted copy (gv_cavlc_len). The others were
  judged safe at the first edge after a one-cycle unit reset by reading them.
* IME can raise its window done in the first cycle of a kill of its slot
  (``make reset_seeds``, reconf_reset at seeds 3 and 12 in Verilator). The
  fetch window's comment says that readers never pulse done for a killed
  macroblock, which is true from the second cycle of a kill only. The
  comment was left as it is, because the RTL is frozen for this release, and
  the checker allows the first cycle.
* The bound checkers are held off for the first edge after power-on (two in
  the top-level tests), while the reset stages hold random values.
* The top checker's reset assertions leave out gv_ime and gv_fme, which the
  intra-only build lacks. They leave reset in the same cycle as the others.

Synthesis, netlist and layout:

* The synthesis estimate is not stable to better than about 80 ps. The
  intra-only build (``make synth_intra``) gives +275 ps on the current RTL,
  above the tenth of the period that synthesis aims to leave for layout,
  but +196 ps, 64 ps below it, on the RTL one change earlier, which
  differed by one 6-bit select in mode decision. Its latest path is in the
  DC transform of mode decision in both.
* Synthesis leaves the reset-stage paths out of timing, and only the unit
  layouts time them.
* e2e_intra_status and e2e_push_uncommitted_single are the only top-level
  tests run on the netlists of the reduced builds. e2e_cbr has not run on
  the current default netlist, and the others of ``make gls`` have run
  each through its own target. ``make gls`` has not run as one command.
* On a netlist the model comparison leaves out the macroblock reports of
  rate control, which it takes from inside the RTL. The netlist run of a
  test with the model is compared on frame QP, mean QP, bytes and
  reconstruction, and the reports are checked in the RTL run that ``make
  gls`` compares it with.
* The netlist runs do not use the checked two-state random start, which had
  not started the testbench after 8 minutes, and ``GLS_START=random`` leaves
  the macro models unknown.
* The macro simulation models follow the wrapper's rules, an assumption about
  the macros rather than a fact taken from them.
* The final DRC uses the rule engine of the router and misses the 131 pins
  of fakeregfile_128x64 that lie closer than the wide-metal spacing to a
  stripe.
* The memory macros have no GDS to check, and no independent DRC of the
  merged GDS has been run.
* The platform's KLayout deck had not finished rate control, the smallest
  unit, after 11 minutes on one of its front-end rules.
* At the fast corner, hold slack is positive in every unit but under the
  20 ps margin that hold repair aims at in all twelve layouts, lowest in
  FME (11.2 ps, ``make build/pnr/fme.ok``) and mode decision (16.5 ps,
  ``make build/pnr/md.ok``).
* Hold repair inserts 91,718 buffers in mode decision (20% of its cells),
  47,343 in control at sixteen streams, 43,467 in IME, 42,533 in FME,
  35,778 in control at four streams and 21,611 in fetch (``make pnr``).
  The worst setup path of mode decision, 12.6 ps at the slow corner, runs
  from an input. In the earlier layout of mode decision at 40% its worst
  path (27.8 ps) ran through 13 hold buffers, its logic and 24 more. The
  path of the current layout has not been traced. The skews of
  the clock trees were measured on the layouts of release 1.0 only: 333 ps
  at the slow corner in FME (239 to 573 ps), 324 ps in mode decision (291
  to 615 ps) and 220 ps in IME, against 7 ps or less in deblocking, the
  output DMA, the writer and rate control.
* The port constraints give the neighbours one insertion delay for both
  corners on each side of a check, 130 ps for the launch of an input and
  300 ps for the capture of an output, because one constraints file serves
  both corners. Against neighbours on the same tree that is about 170 ps
  pessimistic for input hold at the slow corner and for output hold at
  the fast corner, and twice that for a path from an input straight to an
  output, and it is paid for in the hold buffers above.
* The write data valid now runs from a flop of the write arbiter through
  the grant into the output DMA, back out as its WVALID, and through the
  arbiter to the port. The unit layouts time each crossing against the
  port budgets alone, so the whole path is timed only in the synthesis of
  the whole block (``make synth``), not in any layout.
* The hold repair hook aims the outputs at 100 ps of hold uncertainty,
  because the estimates before detailed routing put the unit's own clock
  tree late at the fast corner. The 80 ps above the constraints' 20 ps
  was chosen from one traced path in control at sixteen streams, where
  the estimate was 53 ps late, and the final port hold figures in the
  table show that it sufficed in every unit, not that it always will.
* A unit's RTL checksum would miss a module named only through a macro, but
  no module of the design is instantiated that way.
* The pin hook takes one strip per macro, which suits pins on one edge only,
  as every macro of the design has.
* gv_ram_1p has no instance in the design, and its macro grid runs only in
  the ram unit test.

Testbench, proofs and regression:

* The job stall bound does not close by induction. With the stream
  checker's invariants and 14 more in the harness (the engine's dispatch and
  completion states, the slots against the frame in flight, the token
  sequencer, the rate-control request, and the frame sizes in the shadow,
  the active word and the slots), k-induction found a counterexample to
  induction at length 20 with a bound of 16 cycles, at length 28 with a
  bound of 32 (on the harness invariant a_inv_cpl) and at length 36 with a
  bound of 48. The last two counterexamples were not read, because writing
  their traces took longer than the runs. The base case reaches 20 cycles,
  too few for the configuration writes, a push and a frame, so it shows
  nothing on its own. That records are never lost, doubled or reordered is
  proved (``jobs records``), but that each comes within a bound rests on
  the bounded ``jobs progress`` and ``engine progress`` tasks.
* The reach task of ``jobs progress`` shows a record of an accepted job
  within 41 cycles. Register writes take seven cycles each, so that record
  may be a CONFIG_ERROR rather than a completed frame, and which it is has
  not been checked.
* Descriptor slots and frame flight are proved only to 41 and 61 cycles, and
  frame flight with reads to 80 cycles, on abstract stream contexts.
* Before the engine turns, the flight bound with reads and the write
  latency bound were each tried once by abc pdr, and neither closed within
  15 minutes, so both stay bounded. The write attempt had four streams and both latency bounds. The
  read bound alone closed on two streams (``engine latency_read``, about
  five minutes), but not within 6 minutes on four, when that run was
  stopped.
* The commit proofs compare every descriptor field but the MB count,
  because two products taken at different times stall the solver. Its
  factors are compared.
* The ring proof has one stream at one base.
* The memory model takes a profile name it does not know for the throughput
  profile and says nothing, so a misspelled profile in the test list runs
  as throughput. The write-order tests would fail their order checks on
  such a name, and the other tests would not notice it.
* The ring reach task runs without the reset-stage rule, and it finds its
  trace within 18 cycles only when the unit runs the first cycle from its
  power-on state. With the rule it finds none at that depth. Why that cycle
  shortens the trace has not been traced.
* A failing seed reproduces only in its own simulator, because the two solve
  the constraints and order the threads' draws differently.
* reconf_random_1 reaches ``c_abort_odma`` at seed 1 again, 4 times in its
  Verilator run, where it hits the same 138 of the 235 cover points with and
  without the schedule's count of stops at ring writes (the run that ``make
  coverage`` makes of it, started alone). Nothing in the schedule aims at
  the output DMA, so another seed or a change of the draws can lose the
  point again. None of its stops at seed 1 met an outstanding ring write, in
  either simulator, so that count is narrower than the output DMA's busy
  signal. Timing half of the stops at a ring write met one in every schedule
  but changed the draws, and reconf_random_1 then missed 11 of the
  per-stream record bins it hits now (e2e_status16 hits them all), so the
  stops stay in the middle of a frame.
* e2e_ring_end fails after 136 frames with its own message if every later
  frame lands exactly on the ring end or is too large to wrap.
* reconf_random_s36 fails in the stream check. Its stream 3 codes four
  16x32 frames and then an IDR at 16x18, the same coded size with only the
  cropping changed. The decoder returns all five frames at 16x18, and the
  check then stops on a NumPy error (buffer smaller than requested) rather
  than a message of its own. The stream's two parts, decoded apart, equal
  the reconstruction byte for byte.
* ``make kill_seeds`` ran 23 kill, stop and reset tests at seeds 21 to 40
  (450 runs) in the simulator only. The Verilator build of the same runs
  did not finish within its 7,200 s limit on the shared machine, so none
  ran there. The tests with a fixed seed (e2e_error_random and the numbered
  reconf_random runs) cannot be swept that way, and the intra-only and single-stream
  builds were not swept.
* ``make rtl_unknown`` runs top-level tests from unknown values (four
  states), outside CI. The average QP of a killed frame is computed from a
  slot's QP sum that its reports never wrote, so it is unknown from
  power-up. No record or checker takes it then.
* The rate lanes' kind follows mode decision's phase, not the block's tag,
  except for Intra 4x4 trials. By reading, the phase changes only once the
  coder is idle, but no checker compares the kind a block was issued with
  and the kind it enters a lane with. A wrong kind would give a wrong rate
  without any assertion.
* The work-level RAM of mode decision meets its one-writer rule
  (``a_one_writer``) with a one-cycle margin between the last Cr AC levels
  and the Cb DC result, by reading. Nothing in the notes states that
  margin.
* The e2e_kill_first tests kill at fixed delays from the cycle the frame's
  first four-MB group is read in. A kill fires the old fault only in two
  spans of that macroblock, about 64 to 77 and 130 to 156 cycles after it,
  found by a sweep of the kill time on the RTL before the mend. If the
  fetch or mode decision schedule shifts, the tests can leave those spans
  and still pass. Their PROGRESS check only shows that the kill came before
  the first macroblock left mode decision. On the old RTL 5 of the 16
  passed although their kill landed in a span, because the fault needs a
  count above 16 in the random start state. Only lane 0 fired, and from
  the ports the tests cannot tell which of its inputs (an Intra 4x4 trial
  or a main candidate's block) they reached. The error variants hold the
  SLVERR response, and with it every later source read of every stream on
  the same read ID, for up to 156 cycles.
* The e2e_kill_first tests pass from unknown values as well (``make
  rtl_unknown`` with abort_1, reset_1, error_1 and abort_3 named, and all
  16 by hand), where before the control checker's mend each fired
  ``a_cpl_fields`` at the killed frame's record. e2e_kill_first_abort_1,
  e2e_kill_first_intra_1 and e2e_kill_first_single_1 write the RTL's
  output on the current default, intra-only and single-stream netlists
  from unknown values (``make build/gls/BUILD/TEST.ok``).
* Three more points were found by reading and have no test. Fetch numbers
  its window groups with 8 bits, and the request of a killed frame is
  dropped without starting, so an entry passed over 63 times in a row could
  match a sequence number 256 later and hand a macroblock another frame's
  window. That needs some 63 kills each timed to drop one entry's request.
  Rate control's clear on a stream reset lands one cycle after the learn
  step of a DONE completion just before it, which rests on the 5-cycle
  settle of its writes, and no checker guards it. The deblocking writeback
  sends staging words that the frame never wrote on beats of WSTRB 0 in the
  right-hand group of a picture whose width in macroblocks is not a
  multiple of 4, which the interface note allows.
* The ring check uses the host read pointer as written and the end of the
  last popped frame, so it can miss a late overwrite but never reports a
  false one.
* The reconstruction write check bounds a row by the stride, not 16 * WMB,
  because whole 64-byte blocks are written, so stride padding writes pass.
* e2e_abort_slices cannot show at the ports that the aborted macroblocks
  were queued behind the other stream inside the pipeline.
* e2e_kill_queued shows at the ports that the killed frame was dispatched
  (IN_FLIGHT, and a P type in its ABORTED record) while the other stream's
  frame was a quarter done, and that nothing of it was read or written. The
  ports cannot show where in the pipeline it waited, though in its Verilator
  run none of the top checker's abort cover points fired, so the kill found
  the frame busy in no unit. It aborts at one point of the other frame, on
  one seed and one memory profile.
* The FORCE_IDR check accepts an IDR in either of the first two frames,
  because the ports do not show when the frame was dispatched.
* A drain is measured up to the host's pop of the last record, so it
  includes the interrupt service, about 50 cycles a record.
* The sequencer's checker bounds the kill by 4,000 cycles, and the records
  after it are bounded only by the testbench's drain measurement.
* The header check accepts an idr_pic_id of 0 or one more than the last,
  because block resets are not in the frame list. Only the model comparison
  catches one that a block reset fails to clear.
* ``cg_access`` crosses direction with response only, so SLVERR is not
  counted per register page.
* ``make mutants`` does not fail on a row that does not build or whose
  line is gone, as the requirements let such a row leave the table. It
  names them in its summary, which has to be read against the two rows gone
  above.
* When a row's line has moved and its text appears more than once in its
  file, the runner takes the nearest line with that text, which need not be
  the one drawn (the text of M16 appears on 23 lines of gv_tq, and those of
  M01, M09 and M39 on two or three). Only M16 and M21 were checked against
  their drawn context.
* ``.ci/run`` with the mutant table and the proofs was timed on a shared
  machine only, so its wall times are not repeatable. On eight cores it
  took 20 minutes 35 seconds beside layouts and simulations, against the
  aim of 15 minutes, and it has not been run on eight free cores.
* ``engine latency_read`` took 579 seconds alone on two jobs after the
  kill on bus error responses, nearly half of its 1,200-second limit. In
  the second timed run on two cores the proof tasks took up to 2.7 times
  their time alone, so on a loaded two-core machine this task could pass
  its limit. It now has twice the limit of the other tasks (2,400
  seconds). Neither the harness nor its engine was changed for it, and a
  run that passes the doubled limit still fails.
* The start order of the proofs is set by hand. The proof runner's
  ``LONGEST`` list comes from one run on a loaded machine, and the mutant
  runner starts its proofs in table order, so both grow stale as the proofs
  change, and nothing checks them.
* ``make coverage`` prints the hit count of each cover point but fails on
  none of them. A point that a later change of the tests stops hitting
  shows only in the printed list, which has to be read against the 230 of
  235 above.
* ``make signoff`` ran as one command on the final RTL (``JOBS=6``, from
  a clean clone, beside CI runs and Verilator builds), when it still held
  the mutant table and the proofs, and passed in 1 hour 50 minutes and
  19,919 processor seconds, with coverage 5,845 seconds of wall time,
  mutants 227 and formal 540. It ran before the e2e_edge tests were added, so
  their coverage is not counted.
* Processor times measured on a loaded machine vary by up to a third from
  run to run (e2e_status16 took 43 s and 61 s), so the order in
  ``dv/tests/top_times.txt`` is approximate, and it grows stale as tests
  change until ``make top_times`` is run again.
* A top-level run pays a start that shorter tests do not remove. In
  e2e_badcfg the simulator took about 3 s to build and start the testbench,
  and the first 1,000 cycles (reset, configuration, the first push and the
  start of the IDR) took 4.3 s. Later thousands of cycles took 1.0 to 2.8 s
  while the IDR was coded, about 0.6 s for the P frame and about 0.1 s when
  the encoder was idle.
