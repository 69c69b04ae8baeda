# Guapore-VENC

Guapore-VENC is a multi-stream H.264 Constrained Baseline encoder written in
Verilog-2005. One macroblock pipeline at 384 MHz is shared by up to 16
streams, each with its own configuration, job queue and output ring. The
block ends at a 32-bit AXI4-Lite register slave, a 128-bit AXI4 master and one
interrupt line.

```
            AXI4-Lite                                          irq
               |                                                ^
        +------v------------------------------------------------+---+
        | gv_ctrl: registers, 16 contexts, jobs, scheduler, gv_rc     |
        +------+------------------------------------------------------+
               | MB tokens, frame descriptors, kill
        +------v-----+   +--------+   +--------+   +--------------------+
 AXI R  | gv_fetch   |-->| gv_ime |-->| gv_fme |-->| gv_md              |
 <----->| source buf |   +--------+   +--------+   | gv_intra gv_tq     |
        | window     |<-- window and source reads --| gv_rate            |
        +------------+                             +----+----------+----+
                                                        |          |
                                               +--------v--+  +----v-----+
                                               | gv_bsw    |  | gv_dbf   |
                                               +-----+-----+  +----+-----+
                                                     |             |
                                               +-----v-----+       |
                                               | gv_odma   |       |
                                               +-----+-----+       |
                                                     |  AXI W      |
                                               +-----v-------------v-----+
                                               | gv_axi_wr_arb           |
                                               +-------------------------+
```

## Features

- Constrained Baseline streams (I and P slices, one reference frame, 4:2:0)
  with SPS and PPS before every IDR, frame cropping and a slice byte limit.
- Full search over +/-32 by +/-16 integer positions, half and quarter-pel
  refinement, and exact-rate RDO on CAVLC bit counts over a shortlist of
  three inter candidates, two Intra 16x16 modes, four Intra 4x4 modes per
  block, two chroma modes, P_Skip and I_PCM.
- In-loop deblocking with reference writeback, and rate control in the log
  domain: a frame QP from each stream's learnt complexity under a leaky
  bucket, and macroblock QPs with mb_qp_delta steered by a row plan and the
  model error measured in the frame.
- Sixteen streams with their own configuration, four job slots, completion
  records and output ring. Configuration commits atomically at frame
  boundaries, and a stream can be added, retargeted, forced to IDR, reset or
  aborted while the others keep encoding.
- A reset pulse of any width, with both AXI ports closed until a fixed
  cycle after it, and register accesses with a latency bound under full
  load.
- Build options for an intra-only encoder (`INTER_ENABLE = 0`) and a
  single-stream encoder (`NUM_STREAMS = 1`).

## Documents

- `doc/interface.rst`: ports, registers, jobs, rings, AXI behaviour, reset.
- `doc/architecture.rst`: pipeline, unit boundaries, memories and control.
- `doc/algorithms.rst`: every encoder decision to the bit.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: test plan, cover points and known issues.
- `sw/gv_venc_regs.h`: register header for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Building and testing

The test command, which CI runs through `.ci/run`:

```
make -j$(nproc) ci
```

It runs `make lint` (Verilator -Wall and slang on the default, intra-only
and single-stream builds), `make elab` (synthesis lint of each build, and of
the default build with its RAMs built as macro grids, for latches, loops,
undriven and multiply driven nets), `make unit`, `make model` (the reference
model's self-tests), `make top` (the regression suite of self-checking
top-level tests from random initial state with assertions on) and
`make known` (the known-issue tests, which report and fail only when one
cannot build or start). The steps run side by side within the `-j` slots,
the longest runs first, and `make ci` ends with each step's result, wall and
processor seconds and one `N passed, N failed` line. It needs ffmpeg and
NumPy, which `.ci/run` installs.

`make signoff` runs `make coverage` (the unit tests and the regression suite
again in Verilator, with line, branch and cover-point counts checked against
a 90% floor), `make formal` and `make mutants` in the same way and with the
same report. It runs outside CI, because coverage alone needs about six
times the processor time of `make ci`.

| Run | Cores | Wall | Processor | Machine |
| --- | --- | --- | --- | --- |
| `.ci/run` (`make ci`) from a clean clone, final suite | 8 | 7 min 1 s | 2,784 s | shared, load average 15 to 23 |
| `.ci/run` (`make ci`) from a clean clone, before the last three tests | 2 (taskset) | 19 min 47 s | 1,821 s | shared, load average 27 to 39 on 8 cores |

Both runs fit their limits (ten minutes on eight cores as the aim, 60 on
two) with other simulations, synthesis and layout on the machine. The
per-step figures are in the verification note, section Continuous
integration.

`make throughput`, `make synth` (`make synth_intra` and `make synth_single`
for the reduced builds), `make gls_reset` and `make gls` (`GLS_BUILD=intra`
or `single` for the reduced builds), `make gls_reset_rtl`, `make pnr`,
`make rate` (`make rate-model` on the model alone), `make rate-unseen`
(`make rate-unseen-model` on the model alone), `make rate-bugs`, `make pruning`,
`make reconf_seeds`, `make reset_seeds` and `make top_times` run outside CI.

## Status

The block has every feature of the requirements. Its sign-off is not
complete: the coverage run and part of the netlist runs have not been
repeated on the final RTL (see the last list below).

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Cycles per MB, 1080p P frame at full search range | at most 720 | 619.5 | `make throughput` |
| Cycles per MB in aggregate, sixteen 320x240 streams | at most 720 | 619.5 (about 620,000 MBs a second) | `make throughput` |
| Abort and stream reset drain | 4,000 cycles, no frame of another stream lost | 832 cycles at the longest (a stream reset in reconf_random_2, harsh memory profile), no frame lost | `make top` |
| Frame size against TARGET from the 11th frame | within 10% | 7.6%, 7.0%, 7.6% and 9.6% at the worst frame of the four runs the law was chosen on | `make rate` |
| The same on clips the law was not chosen on | within 10% | met on one clip of four, missed on three (see below) | `make rate-unseen-model` |
| Bits of candidate pruning against exhaustive RDO at equal QP | at most 3% more | +2.40% at worst, 42 clip and QP pairs | `make pruning` |
| Clock, 2.604 ns at the slow corner, whole block | met | +272 ps by the synthesis estimate | `make synth` |
| Unit layouts at WC and BC, every unit from the final RTL | routed, no violation, no negative slack, equal to RTL | all 12 pass; worst setup 196.6 ps (fetch, WC), worst hold 9.8 ps (FME, BC) | `make pnr` |
| Register read and write latency, 16 streams busy | 28 and 73 cycles, as the interface note gives | 24 and 53 (control unit test), 24 and 26 (e2e_reg_latency16) | `make unit`, `make top` |
| Line and branch coverage | 90% | 99.3% and 98.6% (default build), measured before the reset hold and the read turn | `make coverage` |
| Mutants | every one killed or proved equivalent, at most two waived | 69 rows: 61 killed, 4 proved equivalent, 2 waived, 2 gone with their lines | `make mutants` |
| Commit atomicity, ring room, job completion | proved | commit and ring proved by k-induction, records by PDR; job progress bounded at 41 and 61 cycles without register reads, frame flight at 80 cycles with them, the record bound failing with them, its induction not closed | `make formal` |
| CI time | 60 minutes on 2 cores, aim of 10 on 8 | 19 min 47 s on 2 cores, 7 min 1 s on 8, both on a shared machine | `.ci/run` |

What works, each figure with the make target that measured it:

- One stream and up to sixteen encode I and P frames end to end through the
  top level, in the default, intra-only and single-stream builds. Every
  stream of the regression suite is decoded by ffmpeg equal to the
  reconstruction the encoder wrote, ffprobe reports Constrained Baseline,
  and every slice header carries its own job's configuration (`make top`,
  48 tests and the testbench self-test; the list is in
  `doc/verification.rst`). Thirty-one of them compare every frame with the
  bit-exact reference model (bytes, reconstruction, frame QP and the
  macroblock QPs of rate control), among them three random schedules of
  adds, retargets, resizes, forced IDRs, aborts, stream resets and block
  resets over up to sixteen streams.
- A `rst_n` pulse of one cycle or more resets the whole block, and the ports
  open in cycle 5 after it whatever its width (e2e_reset_pulse1 and
  e2e_reset_pulse2 in `make top`; `make gls_reset`, `make gls_reset_intra`
  and `make gls_reset_single` on the netlists of the final RTL from unknown
  values). Block resets passed over seeds 1 to 20 in both simulators
  (`make reset_seeds`, on the RTL before the read turn).
- A register read waits for at most one write and one completion or
  dispatch, so its latency has a bound for any number of busy streams, and
  the control checker asserts both bounds in every simulation.
- The rate-control unit test asserts where content at 0.25 to 4 times the
  model and a hot last row land against their plan, and it fails on a copy
  of the law without its model error term (`make unit`, `make rate-bugs`).
- Synthesis at the slow corner with every array over 4,096 bits built from
  the platform's memory macros: 1,122,272 cells, 221,023 registers, 165
  register-file macros and 203,634 um2 for the default build, 471,954 cells
  and +279 ps for the intra-only build, and 1,034,526 cells and +266 ps for
  the single-stream build (`make synth`, `make synth_intra`,
  `make synth_single`).
- Every unit is laid out on its own from the final RTL at the default
  build's sizes, from one configuration and constraints, with its reset nets
  timed (`make pnr`, table in `doc/verification.rst`). Each routes with no
  violation, passes the final DRC, meets setup and hold at both corners and
  is proved equal to its RTL.
- On the netlist of the final RTL, from unknown values, reg_basic, e2e_qp0,
  e2e_narrow, e2e_bus_error, e2e_badcfg and e2e_resize write the same
  streams, reconstruction and records as the RTL. All seven tests of the
  list, the CBR test e2e_cbr included, passed on the netlist of the RTL one
  change earlier (`make gls`).

Stage cycles per macroblock, measured by the unit tests (`make unit`):

| Stage | Budget | Measured |
| --- | --- | --- |
| Fetch, read bursts per MB | 27 | 27.00 |
| IME | 600 | 559 |
| FME | 560 | 538 |
| MD, first decision, worst and mean | 640 | 610 and 497 |
| Writer, worst macroblock (mixed CAVLC, a slice each) | 640 | 680, missed |
| DBF, between MB starts | 400 | 320 |

Not met or not finished, with the reasons in the known-issues list of
`doc/verification.rst`:

- The rate target is missed on three of the four clips that the law's
  constants were not chosen on (`make rate-unseen-model`): bars at 320x240
  stay below TARGET at QP_MIN and overshoot by 136.8% where the content
  jumps, a zone plate at 480x272 misses on its requested IDR by 127.2% at
  QP_MAX, and a Sierpinski carpet at 1280x720 stays up to 99.5% below
  TARGET at QP_MIN. Life at 640x360 meets it (0.4%). The law was not
  changed for them.
- The writer takes up to 680 cycles on macroblocks that mix blocks of one
  coefficient a cycle with blocks of several bytes a cycle, and 673 on such
  macroblocks that mode decision keeps over I_PCM, against its stage
  budget of 640 (`make unit`, bsw_worst_mix). Its worst I_PCM macroblock
  takes 590. The RTL was not changed for it.
- `make coverage` has not been run through on the final RTL.
- The induction of the job progress proof has not closed after two
  attempts. The bounded proofs of 41 and 61 cycles stand.
- e2e_cbr, the CBR test of `make gls`, has not finished on the netlist of
  the final RTL.

Tools: `tools/README.rst` names the tool that runs each step.
