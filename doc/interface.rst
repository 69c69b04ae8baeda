Interface
=========

Guapore-VENC is seen from outside through four things: a 32-bit AXI4-Lite
slave that holds the registers and the per-stream job queues, a 128-bit AXI4
master that reads source and reference frames and writes reconstructions and
bitstreams, one interrupt line, and the memory layouts that the host and the
encoder share. This note specifies all of them, to the level a testbench and
a host driver can be written from. The register header for software
(``sw/gv_venc_regs.h``) carries the same names and offsets.

Ports
-----

Everything runs on ``clk``. All inputs are sampled and all outputs change on
its rising edge.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 384 MHz, also for both AXI ports
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, also ARESETn of both AXI ports
   * - ``s_axil_aw*``
     - in/out
     - valid, ready, addr 16, prot 3
     - register write address
   * - ``s_axil_w*``
     - in/out
     - valid, ready, data 32, strb 4
     - register write data
   * - ``s_axil_b*``
     - out/in
     - valid, ready, resp 2
     - register write response
   * - ``s_axil_ar*``
     - in/out
     - valid, ready, addr 16, prot 3
     - register read address
   * - ``s_axil_r*``
     - out/in
     - valid, ready, data 32, resp 2
     - register read data
   * - ``m_axi_aw*``
     - out/in
     - valid, ready, id 4, addr 40, len 8, size 3, burst 2
     - memory write address
   * - ``m_axi_w*``
     - out/in
     - valid, ready, data 128, strb 16, last
     - memory write data
   * - ``m_axi_b*``
     - in/out
     - valid, ready, id 4, resp 2
     - memory write response
   * - ``m_axi_ar*``
     - out/in
     - valid, ready, id 4, addr 40, len 8, size 3, burst 2
     - memory read address
   * - ``m_axi_r*``
     - in/out
     - valid, ready, id 4, data 128, resp 2, last
     - memory read data
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

``s_axil_awprot`` and ``s_axil_arprot`` are ignored. The build parameters
``NUM_STREAMS`` (16 or 1) and ``INTER_ENABLE`` (1 or 0) are readable in the
CAPS register.

Reset
-----

``rst_n`` is the only reset, and it is the ARESETn of both AXI ports, so the
interconnect, the memory and the host must reset with it. It is sampled on
the rising edge of ``clk``, and a pulse of one cycle or longer resets the
whole block. The block registers it twice before it reaches the logic of a
unit, so every unit enters reset two cycles after the pin falls, stays in
reset for as many cycles as the pin was low, and leaves reset two cycles
after the pin rises.

The ports do not wait for those registers. In every cycle in which
``rst_n`` is low, and from then until the ports open, every VALID and READY
of both ports is low and ``irq`` is low:

* ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, so
  no register access is accepted. ``s_axil_bvalid`` and ``s_axil_rvalid``
  are low, and a response still owed when reset came is never given.
* ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_arvalid`` are low, and
  ``m_axi_bready`` and ``m_axi_rready`` are low. A burst cut by the reset
  is forgotten by the block, and a response to a transaction issued before
  the reset is not expected afterwards.
* VALID and READY inputs are ignored, so no unit sees a transfer.

After reset every register holds the reset value given in the register map.
Every stream is disabled, holds no job and no completion record, has no
reference and no pending commit, and its configuration generation is 0
(marked rejected, see Configuration). Ring pointers and counters are 0. The
rate-control state of every stream is cleared.

The ports open in the same cycle after every pulse, whatever its width. The
block counts the cycles from the rise of ``rst_n``, and the ports open once
the units have left reset and the control unit has finished its
initialization. Counting the first cycle with ``rst_n`` high as cycle 1, the
sequence is as follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Block
     - Ports
   * - 1 and 2
     - units in reset (after a one-cycle pulse, in cycle 2 only)
     - closed
   * - 3
     - units out of reset, control initialization runs
     - closed
   * - 4
     - initialization done
     - closed
   * - 5
     - running
     - open

An access presented on the AXI4-Lite slave in cycle 1 or later is accepted
in cycle 5 at the earliest, and then carried out as in any later cycle. The
master issues no address and takes no response before cycle 5, and in
practice its first transfer follows the first job the host pushes.

A pulse in mid-traffic closes both ports in its first cycle. The units go
on with their work in that cycle and the next, behind the closed ports,
and are then reset, so nothing they did in those cycles reaches the host or the
memory. A further pulse before cycle 5 starts the count again, and the
ports open in cycle 5 after the last pulse.

The job entries, records and active configurations are held in RAMs that
reset does not clear, and nothing reads a word of them before it has been
written. A stream that is enabled after reset and given a job without any
COMMIT completes that job CONFIG_ERROR with generation 0, OWN_RELEASED set
and no reference released, and nothing is fetched or written for it (see
Commit and generation).

Registers
---------

The slave accepts one write and one read at a time. A write is accepted when
both its address and its data have arrived (in either order, or together),
and its response comes once the write has taken effect. A read returns the
register contents at a cycle between acceptance of its address and its
response. The response latency is not fixed, but it is bounded as given
below. Address bits 1 and 0 are ignored.

Reads and writes are carried out by the control unit's engine, one at a
time and between its own work. With the engine idle, RVALID rises in the
sixth cycle after the cycle of the AR handshake, and BVALID in the ninth
after the later of the AW and W handshakes.

The engine serves four kinds of request: completions of finished frames,
register writes, dispatches of queued jobs and register reads. They take
turns in that order, and after the read the order starts again with the
completion. After the engine has served one kind, the next kind in the
order has the first claim on the engine. A kind with nothing waiting passes
its turn on at once, so the engine never stands idle while a request waits.
A waiting request therefore sees at most one operation of each other kind
ahead of its own, whatever the host does and however many streams are busy.
Finished frames take the completion turns by frame slot in turn, starting
after the slot that completed last, and streams take the dispatch turns
round robin (see Jobs). The engine sees a change of a stream's eligibility
one cycle after it.

From the cycle it is taken to the cycle the engine can take the next
request, a read holds the engine for 3 cycles, a write for 8, a completion
for 8, and a dispatch for 6 plus the time the rate control takes to answer
the QP request. A dispatch that finds its stream no longer eligible gives
up after 3 cycles, and one that rejects its job ends after 4. The rate
control answers in 9 cycles, or in 12 when the completion just before the
dispatch is still updating it. A write taken between the two covers the
update, so only a dispatch that directly follows a completion waits 12
cycles for its answer.

A request is due from the first cycle in which the engine could take it:
the cycle after the AR handshake for a read, the cycle after the later of
the AW and W handshakes for a write, the first cycle in which all three
unit reports of a frame are in (or a killed frame has drained) for a
completion, and for a dispatch the first cycle in which the engine sees an
eligible stream and a free frame slot. The worst waits from that cycle to
the cycle the engine takes the request follow. They do not depend on the
number of streams.

.. list-table::
   :header-rows: 1

   * - Request
     - Operations ahead of it, at most
     - Worst wait
     - Worst case
   * - completion
     - one write, one dispatch, one read
     - 26 cycles
     - due as a write is taken after a completion, then a dispatch with
       the 9-cycle answer and a read
   * - write
     - one dispatch, one read, one completion
     - 28 cycles
     - due a cycle after a dispatch with the 12-cycle answer is taken,
       then a read and a completion
   * - dispatch
     - one read, one completion, one write
     - 19 cycles
     - due as a read is taken, then a completion and a write
   * - read
     - one completion, one write, one dispatch
     - 31 cycles
     - due as a completion is taken, then a write and a dispatch with the
       9-cycle answer

A completion turn takes one finished frame, so a frame that finishes while
frames of up to three other slots wait can be passed by each of them once.
One round of the four kinds takes at most 34 cycles, so a finished frame is
completed at most 128 cycles after it finished. Likewise a dispatch turn
serves one stream, and a stream can be passed once by each other eligible
stream.

A record follows from these waits and the units' own time. A live cycle of
a stream is one in which it is enabled, stopping or has a frame in flight.
With one stream, frames of one or two macroblocks, and units that answer at
once (every token taken as offered, each report in the cycle after the
frame's last token, the QP answer in the cycle after the request), at most
51 live cycles pass between a record of a stream that still holds an
accepted job without a record and its next record, or between the push of
a job into a stream that held none and the job's record. This holds
whatever register reads and writes the host makes and however often it
turns ENABLE off and on. Slower units add their own time to the bound.

The worst response latencies at the ports follow from the waits of a read
and a write.

.. list-table::
   :header-rows: 1

   * - Access
     - Worst latency
     - Worst case
   * - read, from the first cycle of ARVALID to RVALID
     - 37 cycles
     - the read becomes due as a completion is taken while a write and a
       dispatch wait, so it waits 31 cycles
   * - write, from the first cycle in which both AWVALID and WVALID have
       been asserted to BVALID
     - 37 cycles
     - AWVALID and WVALID are taken in the cycle a dispatch with the
       12-cycle answer is taken, and a read and a completion wait, so the
       write waits 28 cycles

The bounds assume a host that asserts ARVALID only after it has taken the
previous read's response, likewise AWVALID and WVALID for writes, and that
takes every response in the cycle it rises. A response held back by the
host delays the next access of the same kind by that time. An access
presented before the ports open counts from cycle 5 (see Reset).

Writes honour ``s_axil_wstrb`` byte by byte for storage registers. For
command registers (CMD, JOB_PUSH, CPL_POP, IRQ_STATUS) only the bits in
lanes with a strobe set are taken as written, and the others as 0.

A write is answered SLVERR, and has no effect, in these cases: the address
is unmapped, the register is read-only, or the write breaks a rule given
with the register. A read of an unmapped address answers SLVERR with data 0.
Reads of write-only registers return 0 with OKAY.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Range
     - Contents
   * - 0x0000 to 0x00FF
     - global page
   * - 0x1000 + 0x100 * s
     - page of stream s, for s from 0 to NUM_STREAMS - 1
   * - anything else
     - unmapped (SLVERR)

Offsets of a page that hold no register are unmapped.

Global page
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x47560100
     - block identifier and version 1.0
   * - 0x004
     - CAPS
     - RO
     - see fields
     - [4:0] NUM_STREAMS, [8] INTER_ENABLE, [18:16] job slots per stream
       (4), [26:24] frame slots (4)
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [15:0] completion event of stream 0..15, [31:16] error event of
       stream 0..15
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - same layout as IRQ_STATUS

Bits of streams at or above NUM_STREAMS read 0 and ignore writes.

Stream page
~~~~~~~~~~~

Offsets are from the stream's page base. Signed fields are two's complement.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ENABLE
     - RW
     - 0
     - [0] ENABLE
   * - 0x04
     - CMD
     - W1, reads flags
     - 0
     - [0] COMMIT (reads: commit pending), [1] FORCE_IDR (reads: request
       not yet consumed), [2] ABORT (reads: abort or reset in progress),
       [3] RESET (reads: reset in progress). A write that sets ABORT or
       RESET ignores COMMIT and FORCE_IDR. COMMIT and FORCE_IDR written
       together both take effect.
   * - 0x08
     - STATUS
     - RO
     - 0x00000008
     - [1:0] STATE (0 stopped, 1 running, 2 draining, 3 aborting), [2]
       IN_FLIGHT, [3] IDR_PENDING (IDR pending, or a FORCE_IDR request not
       yet consumed), [6:4] JOBS_HELD, [10:8] JOBS_QUEUED,
       [14:12] RECORDS, [19:16] STOP_CAUSE
   * - 0x0C
     - PROGRESS
     - RO
     - 0
     - [13:0] macroblocks of the frame in flight finished by mode decision
   * - 0x10
     - CFG_STATUS
     - RO
     - 0x00200000
     - [7:0] GEN, [15:8] ACTIVE_GEN, [19:16] RESULT of the last COMMIT,
       [20] COMMIT_PENDING, [21] GEN_REJECTED
   * - 0x20
     - CFG_SIZE
     - RW, shadow
     - 0
     - [10:0] WIDTH, [26:16] HEIGHT (luma samples)
   * - 0x24
     - CFG_SEQ
     - RW, shadow
     - 0
     - [7:0] LEVEL_IDC, [12:8] CQP_OFFSET (chroma_qp_index_offset, signed)
   * - 0x28
     - CFG_DBF
     - RW, shadow
     - 0
     - [1:0] IDC (disable_deblocking_filter_idc), [7:4] ALPHA_DIV2
       (slice_alpha_c0_offset_div2, signed), [11:8] BETA_DIV2
       (slice_beta_offset_div2, signed)
   * - 0x2C
     - CFG_RC
     - RW, shadow
     - 0
     - [0] CBR (0 constant QP), [1] MB_RC, [13:8] QP, [21:16] QP_MIN,
       [29:24] QP_MAX
   * - 0x30
     - CFG_RC_LIMIT
     - RW, shadow
     - 0
     - [5:0] I_QP_OFFSET (signed), [10:8] DQP_MAX (largest
       abs(mb_qp_delta))
   * - 0x34
     - CFG_TARGET
     - RW, shadow
     - 0
     - [23:0] target bits per frame
   * - 0x38
     - CFG_BUCKET
     - RW, shadow
     - 0
     - [31:0] bucket size in bits
   * - 0x3C
     - CFG_FULLNESS
     - RW, shadow
     - 0
     - [31:0] initial bucket fullness in bits
   * - 0x40
     - CFG_SLICE
     - RW, shadow
     - 0
     - [15:0] SLICE_MAX_BYTES (0 = one slice per frame), [23:16]
       EP_RESERVE (bytes kept back for emulation prevention)
   * - 0x44
     - CFG_SKIP
     - RW, shadow
     - 0
     - [15:0] early-skip threshold (0 = off)
   * - 0x48
     - CFG_IDR_PERIOD
     - RW, shadow
     - 0
     - [15:0] frames from one IDR to the next (0 = only on request)
   * - 0x4C
     - CFG_RING_BASE_LO
     - RW, shadow
     - 0
     - [31:0] ring base address bits 31..0
   * - 0x50
     - CFG_RING_BASE_HI
     - RW, shadow
     - 0
     - [7:0] ring base address bits 39..32
   * - 0x54
     - CFG_RING_SIZE
     - RW, shadow
     - 0
     - [31:0] ring size in bytes
   * - 0x60
     - JOB_SRC_Y_LO
     - RW
     - 0
     - [31:0] source luma address bits 31..0
   * - 0x64
     - JOB_SRC_Y_HI
     - RW
     - 0
     - [7:0] source luma address bits 39..32
   * - 0x68
     - JOB_SRC_UV_LO
     - RW
     - 0
     - source chroma address bits 31..0
   * - 0x6C
     - JOB_SRC_UV_HI
     - RW
     - 0
     - [7:0] source chroma address bits 39..32
   * - 0x70
     - JOB_SRC_STRIDE
     - RW
     - 0
     - [15:0] source stride in bytes, both planes
   * - 0x74
     - JOB_REC_Y_LO
     - RW
     - 0
     - reconstruction luma address bits 31..0
   * - 0x78
     - JOB_REC_Y_HI
     - RW
     - 0
     - [7:0] reconstruction luma address bits 39..32
   * - 0x7C
     - JOB_REC_UV_LO
     - RW
     - 0
     - reconstruction chroma address bits 31..0
   * - 0x80
     - JOB_REC_UV_HI
     - RW
     - 0
     - [7:0] reconstruction chroma address bits 39..32
   * - 0x84
     - JOB_TAG
     - RW
     - 0
     - [15:0] tag returned in the completion record
   * - 0x88
     - JOB_PUSH
     - WO
     - 
     - any value pushes the staged job
   * - 0x90
     - CPL_HEAD
     - RO
     - 0
     - [15:0] TAG, [19:16] STATUS, [20] P_FRAME, [21] IDR, [22] VALID,
       [31:24] GEN
   * - 0x94
     - CPL_BYTES
     - RO
     - 0
     - [31:0] bytes written to the ring
   * - 0x98
     - CPL_OFFSET
     - RO
     - 0
     - [31:0] ring offset of the first byte
   * - 0x9C
     - CPL_INFO
     - RO
     - 0
     - [5:0] AVG_QP, [15:8] OVERSIZE (NAL units over SLICE_MAX_BYTES),
       [16] OWN_RELEASED, [17] REF_RELEASED
   * - 0xA0
     - CPL_REF_TAG
     - RO
     - 0
     - [15:0] tag of the job whose reconstruction was released as reference
   * - 0xA4
     - CPL_POP
     - WO
     - 
     - any value pops the head record
   * - 0xB0
     - RING_RD_PTR
     - RW
     - 0
     - [31:0] host read pointer, byte offset into the ring
   * - 0xB4
     - RING_WR_PTR
     - RO
     - 0
     - [31:0] published write pointer, byte offset into the ring
   * - 0xC0
     - CNT_DONE
     - RO
     - 0
     - frames completed DONE
   * - 0xC4
     - CNT_OVERFLOW
     - RO
     - 0
     - frames completed OVERFLOW
   * - 0xC8
     - CNT_ERROR
     - RO
     - 0
     - frames completed BUS_ERROR or ABORTED
   * - 0xCC
     - CNT_BYTES
     - RO
     - 0
     - sum of CPL_BYTES of DONE frames, modulo 2^32
   * - 0xD0
     - REF
     - RO
     - 0
     - [15:0] TAG of the job whose reconstruction is the reference, [16]
       VALID

The counters wrap and are cleared only by reset and stream reset. REF
reads 0 while the stream has no reference.

Stream states
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - STATE
     - Meaning
   * - 0 stopped
     - ENABLE is 0, no frame in flight, no abort in progress
   * - 1 running
     - ENABLE is 1
   * - 2 draining
     - ENABLE is 0 and a frame is still in flight
   * - 3 aborting
     - an abort, reset or bus-error stop is in progress

STOP_CAUSE holds the outcome of the last stop, and 0 before any stop. It is
BUS_ERROR when the frame that the stop killed completed BUS_ERROR, whether
the stop began with the error response or with an abort or reset. A stop
that killed no frame, or whose frame ended ABORTED, leaves ABORTED.

Jobs
----

A job is one frame. The host fills the staging registers, which keep their
values across pushes, and writes JOB_PUSH. The push is answered OKAY and the
job is queued when all of these hold:

* ENABLE is 1 and no abort or reset is in progress,
* the stream holds fewer than four jobs (queued, in flight, or completed
  with the record not yet popped),
* the four addresses are multiples of 64 and the source stride is a
  nonzero multiple of 64.

Otherwise the push answers SLVERR and nothing is queued. A job carries the
staging values, the configuration generation current at its push, and
whether that generation was rejected.

Jobs of one stream are dispatched, completed and popped in push order. A
stream is eligible for dispatch when it is enabled, has a queued job, has no
frame in flight and no abort in progress, and a frame slot is free. Streams
are served round robin. A stream's frame stays in flight until its last
write response has arrived, so its next frame (which uses it as reference)
waits, and other streams fill the gap.

A dispatch is carried out by the control unit's engine. In the cycle after
it picks the stream it reads the head job and the active configuration, in
the next it builds the descriptor, in the next it requests the frame QP
from the rate control, and it writes the descriptor into the slot in the
cycle after the answer arrives. With the engine idle and a slot
free, the stream of a job pushed while it was eligible in all else is
picked in the cycle BVALID of the push rises, and the QP request leaves
four cycles later. Requests of other kinds with an earlier turn delay the
pick (see Registers).

Frame type
~~~~~~~~~~

A dispatched frame is an IDR when any of these holds, and otherwise a P
frame (an I frame that is not an IDR when INTER_ENABLE is 0):

* FORCE_IDR was written since the last dispatch,
* an earlier IDR frame of the stream has not yet completed DONE (IDR
  pending),
* the stream has no reference (first frame, after a stop or reset),
* the configuration applied at this dispatch changes a sequence-level field
  (WIDTH, HEIGHT, LEVEL_IDC, CQP_OFFSET),
* IDR_PERIOD is nonzero and at least IDR_PERIOD frames have completed DONE
  since the last IDR completed DONE (the IDR counts as one).

frame_num is 0 for an IDR and otherwise one more than the frame_num of the
last DONE frame, modulo 65,536. idr_pic_id starts at 0 and increases by one
with every IDR that completes DONE. Only a DONE completion changes
frame_num, idr_pic_id, the reference, the IDR period count and IDR pending,
so a frame that is dropped is encoded again in the same way by the next
job.

Completion record
~~~~~~~~~~~~~~~~~

A frame completes when the bitstream writer, the output DMA and the
deblocking writeback have all reported it, or when it has been killed and
has drained (see Abort). The completion record then becomes readable at
CPL_HEAD when it is the stream's oldest record, and it stays there until
the host writes CPL_POP. A pop with no record (VALID 0) answers SLVERR.

.. list-table::
   :header-rows: 1

   * - STATUS
     - Code
     - Meaning
   * - DONE
     - 0
     - frame written completely
   * - OVERFLOW
     - 1
     - the ring lacked room, frame dropped, CPL_BYTES 0
   * - BUS_ERROR
     - 2
     - an AXI read or write of the frame got SLVERR or DECERR
   * - ABORTED
     - 3
     - the frame was in flight at an abort or reset and took no error
       response
   * - CANCELLED
     - 4
     - the job was queued at an abort, reset or bus-error stop
   * - CONFIG_ERROR
     - 5
     - the job carries a rejected configuration generation

When several units report, BUS_ERROR wins over OVERFLOW, which wins over
DONE. P_FRAME and IDR give the type the frame was dispatched with, and are 0
for CANCELLED and CONFIG_ERROR. CPL_BYTES, CPL_OFFSET, AVG_QP and OVERSIZE
are 0 unless the status is DONE. AVG_QP is the sum of the QPs of the
frame's macroblocks divided by their number, rounded down.

A DONE frame's reconstruction becomes the stream's reference, and the
previous reference is released: REF_RELEASED is 1 and CPL_REF_TAG names the
job that produced it. Every other status releases the job's own
reconstruction (OWN_RELEASED 1). A stop (abort, reset or bus error) also
releases the reference. That release is reported with REF_RELEASED in the
first record written after the stop began, and when the stop writes no
record at all the host sees it as REF.VALID going to 0. CPL_REF_TAG is
meaningful only when REF_RELEASED is 1.

Output ring
-----------

Each stream has one ring in memory, given by CFG_RING_BASE (a multiple of
64) and CFG_RING_SIZE (a nonzero multiple of 64). The write position
``wr`` and the host read pointer ``rd`` are byte offsets into the ring.
Bytes from ``rd`` up to, not including, ``wr`` (modulo the size) hold
finished frames. The ring is full when ``wr + 1 == rd`` modulo the size, so
it holds at most size minus one bytes.

* The output DMA writes the frame's NAL units in order from the stream's
  write position, with AWID 3. It writes only the bytes of the frame, with
  WSTRB marking them, and splits bursts at the end of the ring and at every
  4 KB boundary.
* It never issues a write that would reach ``rd``. RING_RD_PTR is sampled
  when the room is checked, so a read pointer written meanwhile can only
  give more room.
* RING_WR_PTR changes once per frame, after every B response of that frame
  has arrived, to the offset after the frame's last byte. CPL_OFFSET is the
  frame's start offset and CPL_BYTES its length.
* When a frame does not fit, the frame is dropped with status OVERFLOW. The
  write position returns to the frame's start, RING_WR_PTR does not change
  and the record reports 0 bytes. Bytes of the dropped frame may have been
  written into the free space of the ring.
* A frame ending ABORTED or BUS_ERROR is treated the same way, and the
  write pointer does not move.

The host writes RING_RD_PTR as it consumes data. A value at or above the
size of the ring in use (0 until a configuration is applied) answers
SLVERR, judged on the pointer as the write's strobes leave it. The host
must only move ``rd`` forward, up to RING_WR_PTR.

Configuration
-------------

Every field that affects encoding is per-stream configuration. The host
writes the shadow registers (CFG_*) and then writes CMD.COMMIT. The
configuration in use by a frame (the active configuration) never changes
while that frame is in flight.

Commit and generation
~~~~~~~~~~~~~~~~~~~~~

COMMIT first checks the shadow configuration. Either way it raises GEN by
one (modulo 256) and writes the check's result to CFG_STATUS.RESULT.

* When the checks pass, COMMIT_PENDING is set and the shadow registers are
  locked. The first job pushed after the COMMIT copies the shadow into the
  active configuration when it is dispatched, and from then on ACTIVE_GEN
  equals its generation, COMMIT_PENDING is 0 and the shadow is unlocked.
  Jobs pushed before the COMMIT keep the configuration their buffers were
  sized for.
* When a check fails, nothing is applied, GEN_REJECTED is set, the error
  event of the stream is raised and the shadow stays unlocked, so the host
  can correct it and commit again. Every job pushed while GEN_REJECTED is 1
  completes CONFIG_ERROR at its turn, without fetching or writing anything
  and without changing the stream's state.

A write to any CFG_* register while COMMIT_PENDING is 1 answers SLVERR, and
so does a second COMMIT. After reset GEN is 0 with GEN_REJECTED set, so
jobs pushed before the first successful COMMIT complete CONFIG_ERROR.

.. list-table::
   :header-rows: 1

   * - RESULT
     - Check that failed
   * - 0
     - none, committed
   * - 1
     - WIDTH or HEIGHT outside 16..1920 or odd, or more than 8,704 MBs
   * - 2
     - LEVEL_IDC not one of 10, 11, 12, 13, 20, 21, 22, 30, 31, 32, 40,
       41, 42, 50, 51, 52
   * - 3
     - QP, QP_MIN or QP_MAX above 51, or QP_MIN above QP_MAX
   * - 4
     - CBR with TARGET 0, BUCKET 0 or FULLNESS above BUCKET
   * - 5
     - IDC above 2, or ALPHA_DIV2 or BETA_DIV2 outside -6..6
   * - 6
     - CQP_OFFSET outside -12..12
   * - 7
     - SLICE_MAX_BYTES nonzero and below EP_RESERVE + 64
   * - 8
     - ring base not a multiple of 64, or ring size zero or not a multiple
       of 64
   * - 9
     - ring base or size changed while the stream holds a job, is enabled
       or has a frame in flight

The smallest failing code is reported. A ring change is accepted only on a
stopped stream that holds no job, so no record of the old ring is still
unread. Until a configuration is applied, the active ring has base 0 and
size 0. When the new ring is applied, both ring pointers become 0.

Configuration fields
~~~~~~~~~~~~~~~~~~~~

* WIDTH and HEIGHT give the picture in luma samples. The coded picture is
  ``WMB = ceil(WIDTH/16)`` by ``HMB = ceil(HEIGHT/16)`` macroblocks, with
  frame cropping when a size is not a multiple of 16.
* CBR selects the leaky-bucket rate control, and QP is then the initial
  frame QP. With CBR 0 every frame uses QP (plus I_QP_OFFSET for I frames).
  TARGET, BUCKET, FULLNESS, QP_MIN, QP_MAX and I_QP_OFFSET are used as in
  the encoder algorithms note, section Rate control.
* MB_RC, together with CBR, lets the QP move from macroblock to macroblock
  toward the frame target. DQP_MAX bounds the step between a macroblock's
  QP and its predictor (mb_qp_delta). The law is in the algorithms note,
  section Rate control.
* SLICE_MAX_BYTES limits the size of every NAL unit including its header
  byte. EP_RESERVE is subtracted from it to leave room for emulation
  prevention bytes.
* The early-skip threshold, the deblocking control and CQP_OFFSET go into
  the bitstream and decisions as the algorithms note describes.

Stream control
--------------

Enable
~~~~~~

Writing ENABLE to 1 lets the stream dispatch and accept pushes. Writing it
to 0 stops dispatch and pushes, and a frame in flight completes normally
(STATE draining). Queued jobs stay queued. Writing 1 while an abort or reset
is in progress answers SLVERR.

Force IDR
~~~~~~~~~

CMD.FORCE_IDR sets a sticky request, which the next dispatch of the stream
consumes. A request written while a frame is in flight therefore takes
effect at the next frame.

Abort
~~~~~

CMD.ABORT stops the stream:

1. ENABLE is cleared and dispatch stops.
2. The frame in flight, if any, is killed. Every unit drops its work for
   that frame, and the fetch unit issues no new request for it.
3. Once no unit has held anything of the frame for two cycles (no
   macroblock in any stage and no AXI transaction outstanding), the frame
   completes ABORTED.
4. Every queued job completes CANCELLED, in push order, those of a
   rejected generation included.
5. The reference is released, IDR pending is set and the stream is stopped
   (STOP_CAUSE ABORTED, or BUS_ERROR if the frame completed BUS_ERROR).

Completed records are not touched, and the host pops them as usual.
Re-enabling the stream starts with an IDR. An abort of a stream with no
frame in flight completes at once. Other streams are not affected.

Reset
~~~~~

CMD.RESET is an abort, after which the stream's rate-control state, its
counters and both ring pointers are cleared, and a pending commit is
dropped. Whether or not a commit was pending, GEN returns to ACTIVE_GEN,
and COMMIT_PENDING and GEN_REJECTED are cleared, unless no configuration
was ever applied, in which case GEN_REJECTED is set. The shadow and active
configurations keep their values.

Bus error
~~~~~~~~~

An SLVERR or DECERR response on any read or write of a frame kills the frame
in the same way as an abort. The frame completes BUS_ERROR after draining,
queued jobs complete CANCELLED, the stream stops with STOP_CAUSE BUS_ERROR,
and the stream's error event is raised once. The stop begins only when the
frame completes BUS_ERROR, and until then STATE shows the stream as
before, pushes are accepted as usual and a write of ENABLE 1 answers OKAY.
The stop then clears ENABLE and completes every queued job CANCELLED,
those pushed meanwhile included.

Every such response makes the frame's record BUS_ERROR, whatever else is
stopping the frame. This holds also for a response that arrives while an
abort or a stream reset drains the frame. A response always arrives before
the record, because a frame completes only after its transactions have
drained. A stop whose killed frame completes BUS_ERROR ends with STOP_CAUSE
BUS_ERROR and raises the error event, however the stop began.

From the cycle of the handshake of the R beat or B response that carries
SLVERR or DECERR, the block raises no new ARVALID or AWVALID for that frame
after 8 cycles. An address already presented completes, and the data beats
of a write address already accepted are sent.

Interrupt
---------

Every completion record written for stream s sets IRQ_STATUS bit s. A
rejected COMMIT or a bus-error stop of stream s sets bit 16 + s. Writing 1
to a bit clears it. ``irq`` is high while any bit of
``IRQ_STATUS & IRQ_ENABLE`` is 1.

Requests that meet
------------------

Register writes are carried out one at a time, in the order the slave
accepts them. The engine that dispatches and completes frames shares the
stream state with them, and the outcome of each meeting is as follows.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - push against a full queue
     - SLVERR, nothing queued
   * - push against an abort or reset in progress
     - SLVERR, nothing queued
   * - push after the write that clears ENABLE
     - SLVERR
   * - pop against a completion of the same stream
     - the pop removes the head record as seen before it, and the new
       record is added behind it (it may become the head at once)
   * - pop with no record
     - SLVERR
   * - COMMIT against a dispatch
     - order free: the job's configuration is fixed by whether it was
       pushed before or after the COMMIT
   * - shadow write while a commit is pending
     - SLVERR, shadow unchanged
   * - COMMIT while a commit is pending
     - SLVERR, no effect
   * - RING_RD_PTR write against a ring write
     - order free: the DMA uses the old or the new value, and both are safe
       because the host only frees space
   * - IRQ_STATUS write-1-to-clear against a new event of the same bit
     - the event wins, the bit stays 1
   * - ABORT during an abort, reset or bus-error stop
     - no effect, OKAY, and STOP_CAUSE is left to the stop in progress
   * - RESET during an abort or bus-error stop
     - the stop goes on and ends as a reset, which clears the rate-control
       state, the counters, the ring pointers and a pending commit.
       STOP_CAUSE is BUS_ERROR if the killed frame completed BUS_ERROR
   * - RESET during a reset
     - no effect, OKAY
   * - FORCE_IDR against a dispatch
     - order free: the request is consumed by this dispatch or the next
   * - a frame completing against an abort write
     - order free: a completion taken before the abort write ends DONE and
       its reconstruction is then released as the reference, otherwise the
       frame ends ABORTED
   * - an error response of a frame against an abort or reset of its stream
     - BUS_ERROR record, STOP_CAUSE BUS_ERROR and one error event, also
       when the response arrives while the stop drains the frame
   * - a read and a write in flight at the same time
     - order free: the host must wait for the write response before reading
       its effect
   * - a register access in the first cycle after reset
     - held until the ports open in cycle 5 (see Reset), then carried out
       as in any later cycle
   * - a completion, a register write, a dispatch and a register read due
       in the same cycle
     - the engine takes them one at a time in the order completion, write,
       dispatch, read, starting from the kind after the one it served last
       (see Registers). Each sees the state the ones before it left, so a
       push, pop, commit, abort or stream reset is either wholly before a
       dispatch or completion or wholly after it
   * - a register read against a push, pop, completion, dispatch, commit,
       abort or stream reset
     - the read sees the state before or after each of them, never a mix
   * - two accesses to one context RAM port in a cycle
     - cannot happen: the engine reads the RAMs in states of their own, a
       push writes the job in its own write cycle, and a completion, a
       rejection and the end of a stop write their records in different
       cycles

AXI master
----------

* Read IDs: ARID 0 for source reads, ARID 1 for reference reads. Responses
  of the two IDs may interleave and are routed by RID.
* Write IDs: AWID 2 for the deblocked reconstruction (reference writeback),
  AWID 3 for the output DMA. A write burst is granted whole, so data beats
  of two bursts never interleave, and W follows AW order.
* W does not wait for AWREADY. The data beats of a burst are offered with
  its address or after it and are never held back until the address is
  taken, so a slave may take the address before, with or after the beats.
* Every burst is INCR with AxSIZE 4 (16 bytes a beat). Source and reference
  reads start on a 64-byte boundary and stay inside that 64-byte block, so no
  burst crosses a 4 KB boundary. They are four beats long (ARLEN 3) except at
  the right edge of a row: a source burst ends with the last beat that
  starts left of WIDTH, and a reference burst with the last beat of the
  MB-aligned row (16 * WMB bytes), so ARLEN is 0 to 3 there.
* At most 16 reads are outstanding at any time.
* The reconstruction is written in four-beat bursts with every byte of the
  MB-aligned picture strobed. Where a row ends inside a 64-byte block, the
  beats of the burst that lie in the stride padding carry WSTRB 0. The
  output DMA writes with WSTRB set only on the bytes of the frame.
* An SLVERR or DECERR response (read or write) ends the frame it belongs to
  as BUS_ERROR. EXOKAY is treated as OKAY.

Memory layouts
--------------

All frame buffers start on a 64-byte boundary, and every stride is a
multiple of 64 bytes.

* Source: NV12. The luma plane has HEIGHT rows of WIDTH bytes at JOB_SRC_Y
  plus row times JOB_SRC_STRIDE. The chroma plane has HEIGHT/2 rows of
  WIDTH/2 interleaved Cb and Cr pairs (Cb in the lower byte) at JOB_SRC_UV
  with the same stride. The stride must be at least WIDTH rounded up to 64.
* The encoder never reads a source row at or below HEIGHT (HEIGHT/2 for
  chroma) or a source byte at or right of WIDTH rounded up to a multiple of
  16. Bytes from WIDTH up to that bound lie inside the stride, are read as
  part of the last beat and are never used. The encoder repeats the last real
  row and column instead, as the encoder algorithms note describes in
  section Picture and source. The host does not have to pad its frames.
* Reconstruction and reference: the MB-aligned picture, 16 * WMB by
  16 * HMB luma samples and 8 * HMB rows of 16 * WMB interleaved chroma
  bytes, with stride ``align64(16 * WMB)`` for both planes at JOB_REC_Y and
  JOB_REC_UV. A luma buffer takes ``align64(16 * WMB) * 16 * HMB`` bytes and
  a chroma buffer half of that.
* The reference of a P frame is the reconstruction of the stream's last
  DONE frame (REF). The host must not reuse a reconstruction buffer before
  a record has released it.
* Ring: see Output ring.
