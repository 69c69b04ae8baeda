Design review
=============

The plan was reviewed twice by engineers who had no part in it and who were
given only the requirements and the plan. They worked concrete cases through
it and reported faults they could show. The first review found DR-1 to DR-8,
all fixed in the plan before design work began. The second review found
R2-1 to R2-5, which were settled in the specification as the units were
built. A later review of the changed plan, with the control unit's context
table in RAM and a registered reset, found DR-11 and DR-12 among its cases.

DR-9 and DR-10 concern the rate-control law and were found when the plan's
rate control was reviewed again after the first law missed the rate
target. They are settled by the log-domain law of the algorithms note,
section Rate control.

DR-13 to DR-21 were found in a code review of the landed design before
release. DR-13 concerns the time of CI, DR-14 and DR-15 what was measured
and asserted of the rate law, not the law itself, DR-16 to DR-18 tests that
could not fail, DR-19 and DR-20 the RTL of the top and the control unit,
and DR-21 the proofs. DR-22 came from the known issues of the verification
note, on a load that register latency had not been measured under, DR-23
is a gap in the reset tests that those known issues listed, DR-24 the
control proofs that drove no register reads, and DR-25 a writer budget that
a directed worst case showed to be short.

DR-26 to DR-30 were found in a review of the plan for CABAC entropy coding.
The RTL has no CABAC yet, so each is settled in the algorithms note,
section CABAC entropy coding, and covered by the reference model's tests.
DR-31 came from the compression that the model's CABAC streams lost to
the bin bound once the coder's rates were known, and it is settled by the
bound's rule R4.

DR-32 was found while the kill on an error response was built, in the
plan for it. DR-33 came from the known issues of the verification note on
the record bound, and it changed the engine's order. DR-34 came from the
rate runs on clips the law was not chosen on, and it changed the law's
model error term. DR-35 and DR-36 came from a reading of the write channel
against AXI and of the unit constraints against their own model of the
neighbours. DR-37 came from a run in which a frame was killed during the
first macroblock after power-up, and DR-38 from a reading of every unit
for the same kind of fault that followed it. The changed write channel was then worked through case by case
(slave orders, kills in every phase of a burst, contention, take-backs and
resets) by a reviewer who found no fault.

The last column names the test or run that covers each case. Its state is
given in the verification note, section Design review cases, and a case
whose test does not pass yet is in its Known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 30 22

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - DR-1
     - high
     - A P frame one MB wide held IME(n) until MD finished MB n itself, so
       the shared pipeline deadlocked. At width 2 the right column waited
       on its left neighbour for nothing.
     - IME holds on n - WMB + 1 when mb_x < WMB - 1, on n - WMB in the last
       column, and not at all in row 0.
     - Top-level P-frame tests 16 and 32 pixels wide with a second stream
       queued (e2e_narrow). IME unit test with frames one and two MBs wide.
   * - DR-2
     - high
     - With ten window strips and four source slots a four-column group
       could land only after MD went idle, about 900 cycles per MB.
     - Window copies of 16 strips, source buffer of eight slots, fetch one
       group ahead, 27 bursts per MB.
     - 1080p P-frame throughput run (tp_1080p, make throughput). Fetch unit
       test reports bursts per MB and lead cycles.
   * - DR-3
     - high
     - An abort behind another stream's small-slice MBs waited about 4,200
       cycles in MD before any AXI drain.
     - Stages drop killed MBs from their inputs at once and abandon a
       killed MB at the next 4x4 block boundary.
     - Abort tests measuring the drain against 4,000 cycles, one behind a
       small-slice stream and one during reference writeback (e2e_abort,
       e2e_abort_slices), an abort with the stream's macroblock in mode
       decision (e2e_abort_md), and the random schedules of aborts and
       stream resets (reconf_random_1 to _3, reconf_intra, reconf_intra_2,
       reconf_single). MD unit test with kills while blocks are in flight.
   * - DR-4
     - high
     - A dropped IDR left the next frame a P frame without a valid
       reference, and partial slices of a dropped frame were published.
     - The write position returns to the frame start, the record reports
       zero bytes, and stream state updates only on DONE.
     - Ring overflow on an IDR and on a multi-slice P frame, each followed
       by a decode of the ring (e2e_overflow, e2e_overflow_slices). Output
       DMA unit test.
   * - DR-5
     - high
     - A resize commit with three jobs queued made those jobs run at the new
       size, and deblocking wrote past their buffers.
     - The generation is latched at push, the commit applies at the
       dispatch of the first job pushed after it, and the shadow is locked
       until then.
     - Resize with three queued jobs and bounds checks in the memory model
       (e2e_resize). Control unit test.
   * - DR-6
     - medium
     - A slice closing on skipped MBs charged its mb_skip_run to no MB, so
       slices overran and the per-MB bit check had a hole.
     - A slice-end entry carries the closing run, counted by the writer,
       the bit checker and rate control.
     - Slice limit with long skip runs in mid-row, checking NAL sizes and
       the bit invariant (e2e_slices). Writer unit test.
   * - DR-7
     - medium
     - The NAL header byte and emulation prevention bytes came on top of
       the slice limit, so RTP packets overflowed.
     - The NAL header counts, a per-stream reserve is kept, and the writer
       reports oversize NAL units.
     - Noise frame at low QP with a slice limit, reporting oversize units
       (e2e_slices). Writer unit test with emulation prevention patterns.
   * - DR-8
     - medium
     - A global early-skip threshold written mid-frame changed four frames
       in flight at an MB set by bus timing.
     - Every field that affects encoding is per-stream configuration
       committed at frame boundaries.
     - Reconfiguration test changing the threshold and the deblocking
       offsets between pushes, compared against the model (e2e_reconfig),
       and the random schedules, which commit retargets at random times,
       mid-frame included, with every frame compared against the model and
       every slice header checked against its own job's generation.
   * - DR-9
     - high
     - A P frame after a scene cut with no IDR, QCIF at 6,000 bits, whose
       content costs 0.4 times what the frame QP assumed. A law that steers
       only by the budget left reacts to error already spent, and the frame
       landed at 0.84 of its plan (0.66 at 0.25 times, 1.13 at 2.5 times,
       with the QP pinned at 51 for the last quarter). A resize or an IDR in
       mid-clip does the same.
     - The macroblock law multiplies the plan of the macroblocks not yet
       reported by the model error m measured so far (bits reported over
       the plan's bits for the same macroblocks, both carried to the frame
       QP), with a weight that ramps in over the first part of the plan and
       a dead zone around m = 1. The plan is counted from the first
       macroblock not yet reported.
     - gv_rc unit cases at m of 0.25, 0.4, 2.5 and 4 against the model
       (``make unit``). The rate run on the 320x240 clip with a cut
       without an IDR and a noise section (rate_cut_noise, ``make rate``).
   * - DR-10
     - medium
     - The previous frame's last row was static and cost 8 bits. In this
       frame an object enters that row at 100 bits per MB. The plan left for
       the row was near zero, the ratio jumped to the QP limit, DQP_MAX let
       the QP climb slowly, and the frame landed at 1.11 of its plan (1.15
       with DQP_MAX 1).
     - The row profile is blended half and half with a uniform plan, so no
       row's plan is below half of a uniform row's.
     - gv_rc unit case with a nearly free last row in the profile that
       becomes expensive, DQP_MAX 2, against the model (``make unit``).
   * - R2-1
     - high
     - A rejected configuration let jobs pushed after it run at the old
       size and write past their buffers.
     - Jobs that carry a rejected generation complete CONFIG_ERROR without
       any memory access, and the shadow unlocks.
     - Control unit test. Top-level rejected-commit test (e2e_badcfg).
   * - R2-2
     - high
     - Ring base and size could change on a running stream with no rule for
       the pointers, so a write could pass the read pointer.
     - A ring change is refused unless the stream is stopped and all its
       records are popped, and both pointers are zeroed when it applies.
     - Control unit test. Top-level ring change test (e2e_ringchange).
   * - R2-3
     - high
     - At QP 0 on noise every candidate exceeded the 3,200-bit macroblock
       limit, and an Intra 16x16 DC level exceeded what level_prefix 15
       codes.
     - Such candidates are invalid, and I_PCM is the fallback.
     - Noise frame at QP 0 checking every MB's size and level range
       (e2e_qp0). Rate estimator unit test for uncodable levels.
   * - R2-4
     - medium
     - From level 3.1 two consecutive MBs could carry 17 motion vectors.
     - From level_idc 31 IME chooses sub-types with at most eight vectors
       per MB.
     - IME unit test at level 31. Vector count check in the top-level tests.
   * - R2-5
     - medium
     - The last MB row of a 1080-line source read past the luma plane and
       past the end of the chroma buffer.
     - Source rows and columns are clamped to the configured size.
     - Fetch unit test and e2e_crop with bounds checks on every source read.
   * - DR-11
     - high
     - Power-on, ENABLE and a push without a COMMIT. With the active
       configuration in RAM, a dispatch could read words nothing had
       written, and the frame would take a random size and ring base.
     - No context word is read before it is written. The job pointers, the
       record pointers with the CANCELLED marks and a per-stream
       active-valid flop stand in for unwritten words, and generation,
       commit-pending and reference-valid stay in flops. A job pushed
       without a COMMIT completes CONFIG_ERROR.
     - Control unit test (push without a commit after reset, from random
       initial state, with the checker asserting that every RAM read is of
       a written word). Top-level tests from random initial state:
       reg_nocommit, and e2e_push_uncommitted, which pushes on every
       stream without a COMMIT after power-on and after a block reset in
       mid-frame. Netlist reset check from unknown values (make gls_reset).
   * - DR-12
     - high
     - A one-cycle rst_n pulse in mid-traffic with a registered reset
       pipeline kept AWVALID high for two more cycles. The memory accepted
       an AW that the block then forgot, and the next burst's data went to
       the old address. R and B responses of old transactions arrived
       after reset and were taken as new ones.
     - rst_n is the reset of both AXI ports, with a stated minimum width.
       Every port valid and ready is gated by the raw pin and a ports-open
       flop. The testbench resets its memory model and register master
       with rst_n.
     - Resets of the minimum width with reads and writes outstanding and a
       register access open, and an access in the first cycle after each
       (e2e_reset_pending). Port rules on both interfaces in every test.
   * - DR-13
     - high
     - CI took 43 minutes on 8 cores and about 16,000 processor seconds, of
       which coverage took 11,400. On a 2-core machine it would take over
       two hours, far past the 60 minutes allowed there.
     - Coverage, formal and mutants moved to make signoff, outside CI.
       Mutants and formal have since come back into make ci, and only
       coverage stays in make signoff.
       make ci keeps lint, elab, unit, model, top and known with the same
       tests, seeds and checks. The runner starts the longest runs first
       from their recorded processor times. e2e_qcif encodes four P frames
       instead of eight, and e2e_reset one P frame after its resets instead
       of two.
     - .ci/run from a clean clone on 2 cores (taskset) took 22 minutes 5
       seconds and 2,635 processor seconds in make ci on the final suite of
       82 tests, with the Verilator builds of make signoff on the other
       cores.
   * - DR-14
     - medium
     - The five constants of the rate law were chosen on the four runs of
       make rate, on testsrc2 at 176x144 and one mandelbrot clip at
       320x240. Content of other kinds and sizes was unmeasured, and the
       10% target holds for every clip.
     - None to the law. Four clips that no constant was chosen on were
       added with the constants fixed: bars under a moving cellular
       automaton at 320x240 with a retarget, a moving zone plate at
       480x272 with a requested IDR, Life at 640x360, and a Sierpinski
       carpet at 1280x720.
     - All four on the model (make rate-unseen-model), and all but the
       1280x720 run in the simulator against the model on every frame and
       macroblock QP (rate_bars_retarget, rate_zoneplate_idr and rate_life,
       make rate-unseen).
   * - DR-15
     - medium
     - The gv_rc unit test printed where the content jumps of DR-9 and
       DR-10 landed against their plan and asserted nothing about it.
     - The algorithm note gives first-order landing bounds for both cases,
       and the unit test asserts them on the macroblock bits. A law without
       the model error term, applied to a copy of the RTL and the model as
       a deliberate test bug, fails them.
     - gv_rc unit test (make unit), and the deliberate test bug
       (make rate-bugs).
   * - DR-16
     - medium
     - The port rules' stability and in-reset rules had never been shown to
       fire, so a broken rule would have passed every test.
     - The self-test plants a violation of every port rule through a
       behavioural master or slave, and fails unless exactly that rule
       fires.
     - The testbench self-test (make top).
   * - DR-17
     - medium
     - A kill of a frame waiting behind another stream's frame in the
       dispatch order was reached only by chance in the random schedules.
     - A directed test.
     - e2e_kill_queued.
   * - DR-18
     - low
     - reconf_random_1 no longer reached an abort during output DMA
       (``c_abort_odma``) once its draws moved into classes.
     - No change of the draws. The schedule as it stands reaches the point
       at seed 1 again, by chance, and a draw that timed stops at ring
       writes lost other points of the run (see the known issues). The
       schedule now counts the stops that meet an outstanding ring write.
     - reconf_random_1 in Verilator with coverage, run alone as make
       coverage runs it. make coverage on the final RTL hits every
       reachable cover point, this one included.
   * - DR-19
     - high
     - A rst_n pulse of one or two cycles. The ports opened from the
       control unit's ``init_done``, which the units' reset had not yet
       cleared when the pin rose, so a register access was taken in cycle 3
       while the units were still in reset. Bound checkers fired at the
       edge that ended a one-cycle unit reset, because ``disable iff`` read
       the reset after that edge.
     - The top counts the cycles since the pin rose. The reset it sends to
       the units and the port gate are both decoded from that count, so any
       width of one cycle or more resets the whole block and the ports open
       in cycle 5. Each bound checker also stays disabled at the edge where
       its unit took a reset, from a copy of the unit's reset registered in
       the checker, and the cause checks that look back several edges wait
       until their look-back lies past the reset.
     - Pulses of one and two cycles at power-on and in mid-traffic with an
       access in the first cycle after each (e2e_reset_pulse1 and
       e2e_reset_pulse2, and tb_gls_reset in make gls_reset_rtl and make
       gls_reset, which also pushes two frames from the first cycle after
       the power-on pulse). The registers left unknown longer after a
       one-cycle pulse, traced to their valid bits (make gls_reset_rtl).
       Mutant rows M59 to M63 in the reset hold and the port gate.
   * - DR-20
     - medium
     - Interrupt service reads STATUS and pops records while sixteen
       streams keep the engine busy. A register read was taken only when
       no completion, write or dispatch was due, so it could wait behind
       any number of them, with no bound on its latency.
     - A read gets one turn after every completion or dispatch, in which
       it goes ahead of all engine work. A read then waits for at most one
       write and one completion or dispatch, and a write for at most one
       completion per frame slot with a read after each, for any number of
       streams. The bounds are given in the interface note, section
       Registers. The fixed rotation of DR-33 has since replaced the read
       turn.
     - Control unit test (register latency with every stream busy, worst
       read and write measured and printed). ``a_read_latency``,
       ``a_write_latency`` and ``a_engine_order`` in the control checker,
       in every simulation.
       Top-level test with 16 streams at full load and back-to-back STATUS
       reads and pops (e2e_reg_latency16).
   * - DR-21
     - medium
     - The three required properties were checked only to a bound and
       partly on abstract stream contexts, so no run showed that the rings
       never overrun or that a commit is never seen half-applied.
     - Commit atomicity and ring room are proved by k-induction on the
       stream context and the output DMA, with the strengthening
       invariants as assertions of the bound checkers. The commit proof
       watches a freely chosen commit, because the generation wraps. An
       undecided task fails make formal, and each task prints its
       induction length or depth. The bound on a job's progress did not
       close after two attempts and is listed in the known issues.
     - make formal (commit atomic, commit atomic_reach, ring prove, jobs
       records, and jobs stall as a known issue).
   * - DR-22
     - medium
     - Register latency was never measured under back-to-back completions
       that need no coding. Records of jobs that are never coded
       (CONFIG_ERROR, CANCELLED) can come one after another, while the
       write bound allows one completion for each of the four frame slots,
       and no load produced them together.
     - None needed in the RTL. The directed test builds the bursts and
       holds every access to the bounds of the interface note.
     - Top-level test with sixteen streams, rejected jobs released
       together by killed frames, and eight streams aborted or reset at
       once (e2e_reg_burst16).
   * - DR-23
     - medium
     - A block reset had never cut an access of the master that waits for
       AWREADY or WREADY, nor one that waits for ARREADY with a pulse
       shorter than three cycles, so no test showed that such an access
       is forgotten and that the encoder works on afterwards.
     - No change of the RTL. The memory model can hold AR, AW or W ready
       low on demand, W from a given beat of a burst, and a directed test
       cuts each of the three with pulses of one to three cycles under
       both memory profiles.
     - e2e_reset_cut
   * - DR-24
     - medium
     - The control proofs drove no register reads, so the flight bound of
       35 cycles and the record bound of 16 live cycles held only for a
       host that never reads, and the register latency bounds were worked
       out by hand and asserted only in simulation.
     - The gv_ctrl harnesses drive reads in any cycle with RREADY free.
       With reads a frame completes within 55 cycles, to a bound. With
       reads and ENABLE held the record bound of 16 live cycles holds to
       60 cycles. When the host also turns ENABLE off and on it fails, and
       no bound has been found (settled by DR-33). The latency
       bounds are checked on the engine with the host of the interface
       note and the rate control's answer timing. The read bound is proved
       without a bound and a read of 28 cycles is reached, and the write
       bound holds to a bound.
     - make formal (engine reads, engine reads_reach, engine latency_read,
       engine latency, engine latency_reach, engine write_reach, jobs
       progress_reads_enabled, and jobs progress_reads as a known issue).
   * - DR-25
     - medium
     - The writer's budget took a macroblock to cost the larger of its
       element cycles and its output bytes. The sequencer and the packer
       run in series with about 20 bytes between them, so a macroblock
       that mixes light blocks, one coefficient a cycle, with escape-coded
       heavy blocks, one byte a cycle, costs their sum, which reached 680
       cycles against the stage budget of 640.
     - None in this release. The worst case stays under the 720 cycles a
       macroblock of the throughput target, and a packer of two bytes a
       cycle or a deeper element buffer would need the writer laid out and
       signed off again. Listed in the known issues.
     - Writer unit test variant bsw_worst_mix (make unit), a known issue.
   * - DR-26
     - high
     - An Intra 4x4 macroblock whose 8x8 block 0 has block 0 all zero. The
       writer codes that block's coded_block_flag 0 only if block 1, 2 or
       3 turns out nonzero, which MD learns later.
     - MD holds the flag-0 bins of zero blocks within each 8x8 (and within
       the Intra 16x16 AC and chroma groups). The first nonzero block
       applies and pays for them in block order, and an all-zero 8x8 drops
       them.
     - gvm_cabac_selftest, pending flags case (make model)
   * - DR-27
     - high
     - An I_PCM macroblock mid-slice at QP_pred 30 beside an intra
       neighbour at QP 30.
     - The deblocking filter uses qP 0 on the I_PCM side of every edge,
       and QP_pred carries on unchanged.
     - check_streams case cabac_pcm_q30, decoded by ffmpeg (make model)
   * - DR-28
     - medium
     - Noise in a P frame at low QP with slice_max_bytes 1,400, about
       4,600 bins for 269 bytes a macroblock. No fixed reserve covers a
       bin-rule shortfall that grows with the bins.
     - MD sums the bins of each slice, and its closing cost is the larger
       of the estimated bytes and the bytes the bin rule requires, applied
       per slice with the slice's share of the picture term. The writer
       stuffs by the same rule.
     - gvm_cabac_selftest slice limit runs, check_streams case
       cabac_tiles_slices (make model)
   * - DR-29
     - medium
     - A macroblock of sixteen 4x4 blocks with sixteen levels of 15 each
       has about 4,080 context-coded bins for about 720 bits.
     - MD bounds a candidate's bins to what the writer codes in 640 cycles
       and falls back to the next candidate or I_PCM. The writer codes
       runs on one context and bypass runs several bins a cycle.
     - gvm_cabac_selftest, heavy levels case and the encodes (make model)
   * - DR-30
     - medium
     - MD costs in decision order and the writer codes in syntax order,
       so one running signature differs.
     - One signature and count per syntax class, whose contexts are
       disjoint, compared per macroblock.
     - the model's writer check in every CABAC encode of make model
   * - DR-31
     - high
     - QCIF testsrc at QP 26 takes 1.32 times the CAVLC bits, with 5 I_PCM
       macroblocks in the IDR frame, and noise at QP 24 is I_PCM throughout
       at 1.94 times. The bound charges a cycle for each single
       context-coded bin and two or three for each level, so a dense
       macroblock of sixteen luma blocks of sixteen levels of 1 needs 1,025
       cycles for 764 context-coded and 256 bypass bins.
     - MD counts the writer's cycles by rule R4 (algorithms note, section
       Bin bound), which puts up to four single bins of one element, the
       first four prefix bins of a level with the sign of a short level,
       or up to 16 bypass bins into one coder entry. The coder takes pair,
       level and quad entries in one cycle each and meets the clock with
       314 ps to spare by the synthesis estimate (make synth_units
       SYNTH_UNITS=cabac). No clean clip from QP 26 up loses a candidate
       to the bound, and every clean clip from QP 20 up stays below the
       CAVLC bits. What remains is listed in the known issues: at QP 20
       the bound still forces I_PCM on dense Intra 4x4 macroblocks (6 in
       60 testsrc2 QCIF frames, 90 in the 1080p pair), more at QP 14, and
       noise at QP 24 and 30 stays about half I_PCM.
     - make cabac-rules (outside CI), gvm_cabac_selftest bin rule and
       heavy levels cases and the CABAC cases of check_streams under R4
       (make model)
   * - DR-32
     - medium
     - The plan bounded the time from an error response to the last new
       address of its frame at the ports by killing the slot within three
       cycles. A write address raised just before the kill can wait in
       the write arbiter behind the other client's burst, which lasts as
       long as the memory stalls WREADY, and then reach the port at any
       later time.
     - A client takes back an address of a killed slot while the arbiter
       does not present it (its grant low), and the arbiter's AWVALID
       follows the granted client's request. The output DMA also sends no
       further burst of a killed frame.
     - Arbiter, deblocking and output DMA unit tests (make unit), which
       take addresses back and require none of a killed slot after the
       kill.
   * - DR-33
     - medium
     - A host that writes back to back, or turns ENABLE off and on between
       reads and pushes, makes the dispatch already picked abandon, and
       the next write goes ahead of the dispatch again. A record waited 18
       live cycles within 59 and longer with more depth, so no record
       bound held with register traffic.
     - Completions, writes, dispatches and reads take turns in a fixed
       rotation, and a kind with nothing waiting passes its turn. A write
       holds the engine one cycle longer, so that the scheduler sees the
       stream's eligibility before the next turn, and finished frames take
       completion turns slot after slot. Every request waits for at most
       one operation of each other kind, and the interface note restates
       the bounds (section Registers).
     - make formal (jobs progress_reads by k-induction, engine
       latency_read, latency_reach, write_reach), the control unit test's
       record case with ENABLE toggles, e2e_reg_worst, e2e_reg_latency16
       and e2e_reg_burst16.
   * - DR-34
     - medium
     - The bars run at frames 57 and 59: the top rows are skipped and
       spend nearly nothing of the plan that gives every row its share,
       and the model error term read that as content far cheaper than the
       model, so the automaton's rows below were coded at QP 17.9 and
       11.6 against a frame QP of 27, and the frames landed 10.5% and
       13.3% over TARGET.
     - The model error is measured against the row profile's share of the
       reported macroblocks, so a row that was free in the previous frame
       no longer reads as cheap content. The budget term still plans with
       the full plan, and no constant changed.
     - gv_rc unit case built from the bars' macroblock bits (make unit),
       make rate-unseen-model and rate_bars_retarget in the simulator
       (frames 57 and 59 at +5.2% and -7.1%).
   * - DR-35
     - high
     - A memory that raises AWREADY only with WVALID, as AXI allows. The
       output DMA raises AWVALID for its first ring write and waits for
       AWREADY before WVALID, the deblocking writeback does the same, and
       the write arbiter passes W only after the address is taken, so the
       block completes no frame.
     - The arbiter offers the beats of the granted burst with its address
       or after it, and both clients offer their beats once their address
       is granted, when it can no longer be taken back. The interface note
       says so (section AXI master).
     - e2e_axi_aw_with_w, e2e_axi_aw_with_w_streams4, e2e_axi_w_before_aw
       and e2e_axi_write_order_mix (make top), the arbiter, output DMA and
       deblocking unit tests under the same slave orders (make unit), make
       formal (wrarb prompt and progress), and e2e_axi_aw_with_w on the
       default netlist.
   * - DR-36
     - medium
     - The unit constraints referenced the output delays to the ideal
       clock, so after the clock tree an output's hold reduced to an
       arrival of 10 ps, and inputs were launched with the slow corner's
       300 ps at the fast corner too. A flop reached at 240 ps that drives
       a port through 40 ps misses the neighbour's capture at about 310 ps
       and was reported with hundreds of ps of slack.
     - io_clk launches the inputs and captures the outputs, with the
       neighbours' insertion as source latency, 130 ps early and 300 ps
       late, so hold at every port is checked against the less favourable
       side at both corners. Hold repair runs past its default buffer cap
       and aims the outputs past the estimate's late clock tree.
     - make pnr: every unit's worst port hold at both corners, reported and
       checked (the port column of the layout table).
   * - DR-37
     - low
     - A frame killed while mode decision codes the first macroblock after
       power-up. The blocks of the abandoned macroblock still leave the
       transform for rate lane 0, whose nC reads the counts of neighbours
       in the macroblock that the drop no longer writes and that are not
       reset, so nC reached 31 and the lane's own range check fired. The
       rates are discarded, so no output was wrong.
     - Lane 0 takes nC 0 for every block that enters it while an abandoned
       macroblock drains. Lane 1 needs no gate, because its luma DC nC
       reads only the context of committed neighbours.
     - The 16 e2e_kill_first tests (make top), the md unit test and the
       md_kill_chroma, md_kill_i4 and md_kill_inter variants (make unit),
       mutant M119 (make mutants).
   * - DR-38
     - low
     - The same kill, from unknown values. The byte count, offset and
       oversize of a slot are written only by the writer's and output
       DMA's reports of a live frame, so a killed first frame in a slot
       leaves them unknown, and the control checker compared unknown with
       unknown at its completion. No record or rate-control update takes
       them for such a frame.
     - The checker compares those fields only for a DONE or OVERFLOW
       completion, and the stream of every completion in a check of its
       own.
     - make rtl_unknown (outside CI) with the kill tests of the regression
       suite and e2e_kill_first tests named, and the ctrl unit test.
