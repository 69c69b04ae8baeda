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
and single-stream builds), `make elab` (synthesis lint of each build for
latches, loops, undriven and multiply driven nets), `make unit`,
`make model` (the reference model's self-tests), `make top` and
`make known` (self-checking top-level tests from random initial state with
assertions on), `make mutants`, `make formal` and `make coverage` (the
unit tests and the regression suite again in Verilator, with line, branch
and cover-point counts checked against a 90% floor), and ends with one
`N passed, N failed` line. It needs ffmpeg and NumPy, which `.ci/run`
installs. `make throughput`, `make synth`, `make gls`, `make pnr`,
`make rate` (`make rate-model` on the model alone) and `make pruning` run
outside CI.

## Status

What works, each figure with the make target that measured it:

- Synthesis of the default build at the slow corner builds every array over
  4,096 bits from the platform's memory macros (`make synth`). The
  synthesized netlist leaves reset from unknown values with every control
  output known and reads its ID and CAPS registers back (`make gls_reset`).
- One stream and several streams encode I and P frames end to end through
  the top level. Every stream that the top-level tests produce is decoded by
  ffmpeg equal to the reconstruction the encoder wrote, and ffprobe reports
  Constrained Baseline (`make top`, 19 tests and the testbench self-test;
  list and PSNR figures in `doc/verification.rst`).
- The top-level tests e2e_qcif (an IDR and eight P frames), e2e_reconfig,
  e2e_level31, e2e_cbr, e2e_mbrc_model, e2e_mbrc_slices and
  e2e_prune_clips compare every
  frame with the bit-exact reference model, bytes, reconstruction and frame
  QP, and find no difference (`make top`). The model runs its own frame and
  macroblock rate control alongside.
- Reconfiguration with queued jobs, rejected configurations, ring changes,
  ring overflow, bus errors, abort and reset under traffic at the top level
  (`make top`). Abort drains took 234 to 314 cycles against the 4,000-cycle
  target (`make top`, e2e_abort and e2e_abort_slices).
- Unit testbenches of every unit (`make unit`), the reference model's own
  self-tests with ffmpeg decodes (`make model`), Verilator -Wall and slang on
  the three shipped builds (`make lint`), synthesis lint (`make elab`), and
  the mutant table (`make mutants`).

Line and branch coverage is gated at 90% for each of the three builds, every
top-level test counting toward the build it names (`make coverage`). The
default build reached 98.8% of lines and 98.3% of branches with the 19
top-level tests of the suite at the time. The reduced builds have no figure yet, because their top-level tests crash in
Verilator.

A 1080p P frame takes 625.6 cycles per macroblock under the throughput
memory profile (read latency 20 to 120 cycles, 10% ready backpressure),
against the target of 720 (`make throughput`, one clip at QP 28, timed from
the frame's first source read to the host's pop of its record).

Sixteen streams of 320x240 P frames take 619.5 cycles per macroblock in
aggregate, timed from the first source read of their P frames to the last
record, against 720 (`make throughput`, tp_streams16). At 384 MHz that is
about 620,000 macroblocks a second against the 489,600 required.

Stage cycles per macroblock, measured by the unit tests (`make unit`):

| Stage | Budget | Measured |
| --- | --- | --- |
| Fetch, read bursts per MB | 27 | 27.00 |
| IME | 600 | 559 |
| FME | 560 | 538 |
| MD, first decision, worst and mean | 640 | 610 and 497 |
| DBF, between MB starts | 400 | 320 |

Not yet measured or not met, with the reasons in the known-issues list of
`doc/verification.rst`:

- The 60-frame rate target is missed after two control laws were built and
  measured: worst frame 13.6% off its target at 180 kbit/s, 17.4% at
  240 kbit/s and 12.8% after a retarget, mean within 1.5%, every frame
  equal to the reference model (`make rate`).
- The pruning target is met on 40 of 42 clip and QP pairs from QCIF to
  720p (worst +2.08%) and missed on smptebars at 352x288 and QP 22
  (+6.05% over exhaustive RDO) and testsrc2 at 352x288 and QP 28 (+3.03%,
  `make pruning`). The RTL's streams equal the
  model's pruned streams on the four QCIF clips at the three QPs.
- Synthesis of the default build at the slow corner with the RAMs as
  macros (`make synth`): 1,161,833 cells, 236,968 of them registers, 143
  register-file macros, area 204,194 um2, and the 2.604 ns clock missed by
  55 ps by the synthesis estimate, against the 260 ps of margin aimed at for
  layout. The worst path runs through the lower half of the suffixLength
  chain in MD's CAVLC length estimate.
- The context table of the control unit is in flops, not RAM macros.
- Layout: rate control, output DMA, writer and control (at 16 and at four
  streams) route clean and meet setup and hold at both corners, and their
  routed netlists are proved equal to the RTL. Deblocking does not close at
  the register-file macro pins, and fetch, IME, FME and MD have not been
  laid out. The table is in the synthesis and layout section of
  `doc/verification.rst` (`make pnr`).
- A run of reg_basic on the synthesized netlist did not finish (`make gls`).
- The random reconfiguration tests crash Verilator, so the reduced builds
  get coverage figures from their unit runs only, printed without gating.

Tools: `tools/README.rst` names the tool that runs each step.
