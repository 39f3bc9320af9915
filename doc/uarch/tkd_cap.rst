tkd_cap
=======

tkd_cap holds the capture memory of the eight lanes. Every lane owns a ring in
one shared single-port SRAM of 4,096 words of eight samples (32K samples of
16-bit I and Q, 256 bits a word). Lane samples from tkd_ddc are collected in a
per-lane staging register and written a word at a time. Two readers take
samples back out: the analysis port streams one lane's capture to tkd_cyc, and
the demod reader fills a 16-sample prefetch FIFO per lane from which tkd_tim
pops one sample a cycle over all lanes. tkd_sch controls each lane through a
command port and follows it through status pulses. The SRAM sits behind
``tkd_ram_sp`` and does one access per cycle.

Ring layout
-----------

A ring starts at a base and has a quota, both in units of ``TKD_RING_UNIT``
(1,024 samples, 128 words). The quota is at least ``TKD_RING_MIN_UNITS`` and
base plus quota is at most 32. Ring words are numbered from 0 at the base.

A lane's capture is its C samples from the capture start c (C is 2,048 << clen).
It is stored from ring word 0 on and fills words 0 to C/8 - 1. The samples
after the capture and before the anchor c + A are not stored. The anchor
sample is stored at ring word C/8, word offset 0, and every later sample
follows it in order, wrapping from the last ring word to word 0. The staging
register restarts at c and at the anchor, so both are word aligned in the ring.
The epoch and sequence number of a sample are not stored. The reader
rebuilds them from its pointer and the lane epoch. Ring word w of a lane is
SRAM address base x 128 + w, and sample k of a word is held in bits 32k + 31
to 32k as ``{q, i}``.

Lane pointers
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Register
     - Width
     - Use
   * - ``epoch``
     - 4
     - Demodulator epoch of the lane, set by RESTART and RESET. Delivered samples and lane pulses carry it.
   * - ``tune_epoch``
     - 4
     - Epoch of the lane's tuning in tkd_ddc, set by RESTART. Samples from tkd_ddc with another epoch are dropped.
   * - ``wr_seq``
     - 32
     - Index of the next sample expected from tkd_ddc.
   * - ``stage``, ``stage_count``
     - 256, 3
     - Staging register and the number of samples in it.
   * - ``wbuf``, ``wbuf_valid``, ``wbuf_seq``
     - 256, 1, 32
     - Write buffer holding a full word, and the index of its first sample.
   * - ``wr_top``
     - 32
     - One past the last sample written to the SRAM.
   * - ``anchor``
     - 32
     - Anchor index c + A.
   * - ``cap_held``, ``cap_in_ring``
     - 1, 1
     - The capture is unread, and the capture words have not yet been reused by the ring.
   * - ``ana_word``
     - 10
     - Next capture word for the analysis port.
   * - ``rd_en``
     - 1
     - Demod reader enabled (DEMOD command).
   * - ``rd_seq``
     - 32
     - Index of the next sample the demod reader requests. It starts at the anchor.
   * - ``inflight``
     - 5
     - Prefetch credit taken by reads in flight, 8 per read.
   * - ``bnd``, ``bnd_kind``, ``bnd_valid``
     - 32, 2, 1
     - Pending boundary index and kind (commit, pause, end).
   * - ``blk``, ``blk_valid``
     - 32, 1
     - Pending block start index.
   * - ``paused``, ``ended``
     - 1, 1
     - The reader waits at ``bnd``, or has stopped at the end of the burst.
   * - ``base``, ``quota``, ``pend_*``, ``old_*``
     - 5, 6 each
     - Active ring, ring reserved by a granted change, and ring held until its reads have returned.

A lane is in one of six phases: idle, capture, skip, run, stop and reset.
Capture stores the first C samples, skip drops samples until the anchor, run
stores from the anchor on, stop stores nothing and lets the reader drain to
the end of the burst, and reset holds the lane for one cycle after RESET.

Normal operation
----------------

tkd_sch starts a lane with RESTART, which carries the new demodulator epoch,
the tuning epoch, the capture start, the anchor and clen. A retry without a
retune keeps tkd_ddc running in its old epoch, so the two epochs differ. The
lane takes the first sample with the tuning epoch and an index at or after the
capture start as c, reports ``cap_sch_capture_done`` once C samples are
stored, and skips to the anchor. RESTART sets ``wr_seq`` to the capture start,
and every later sample with the tuning epoch sets it to its own index plus
one, in any phase. Samples from the anchor on are stored whether or not the
demod reader has started, so the ring fills while the lane waits for its
analysis result and for slots.

The analysis port serves one capture at a time. ``sch_cap_ana_start`` names
the lane, and the port reads the capture words in order twice, because tkd_cyc
makes two passes over the capture, and streams two samples a cycle to tkd_cyc.
``cap_cyc_first`` marks the first pair and ``cap_cyc_last`` the last pair of
each pass. Gaps can occur within and between the passes when the SRAM is busy,
and tkd_cyc skips invalid cycles. tkd_cyc must push zeros into its FFT cores
between the passes, so the first read of the second pass waits for
``cyc_cap_next``. The pulse is latched, because it can come while the first
pass is still streaming. A pulse in the cycle of ``sch_cap_ana_start`` belongs
to the new job, and a pulse while no job is running is ignored. The capture
stays protected until the read of its last word in the second pass has been
issued (``cap_held``). An abort leaves the capture protected.
``sch_cap_ana_abort`` stops the stream, and a RESET or RESTART of the lane
stops it too. A stop or a new start in cycle t clears the output buffer and
the reads in flight, so ``cap_cyc_valid`` is low from cycle t + 1 until the
new stream delivers. A start for a lane whose capture is not complete is
ignored. ``cap_sch_ana_busy`` is high from the cycle after the start while
words remain to be read, are in flight or buffered, or a pair is on the
output.

DEMOD enables the demod reader at the anchor. The reader requests the word
holding ``rd_seq`` when the lane has samples in the SRAM beyond ``rd_seq``, is
not paused or ended, and has 8 samples of prefetch credit. A read delivers the
samples from ``rd_seq`` to the end of the word, to ``wr_top``, or to the
pending boundary, whichever comes first. ``rd_seq`` and the credit are updated
at the request. The samples enter the prefetch FIFO when the data returns, and
the credit is given back then. Note that samples still in the staging register
cannot be read, so a live lane lags its writer by up to one word. The prefetch
FIFO is a register file of 16 samples per lane that takes up to 8 samples of a
returning read in one cycle, which ``tkd_fifo`` cannot, and it stores each
sample with its two flags.

Sample k of a returned word is written to FIFO slot k or k + 8, without a
rotation. The anchor is word aligned, and the read offset in the word and the
FIFO write pointer are both cleared by RESTART and RESET and both advance by
the length of every read, so a read of the lane's epoch always starts at the
word offset that equals the write pointer modulo 8. A read still in flight at
RESET returns with the old epoch and is dropped, because tkd_sch sends a new
epoch with every RESET. RESTART is taken only in idle or once the lane has
drained, when the only reads that can still be in flight are those from before
a RESET, so a RESTART may keep the epoch that the RESET set.

tkd_tim pops at most one sample a cycle over all lanes (``tim_cap_pop`` with
``tim_cap_lane``), and the sample arrives on ``cap_tim_sample`` in the next
cycle. ``cap_tim_ready`` is a registered level. It is high in cycle t when the
lane's FIFO, after the pops up to cycle t - 1 and the returns up to cycle t -
1, holds a sample, so a pop in cycle t - 1 is already accounted for. A pop of
a lane that is not ready is ignored. Replay and live only change which
calendar slots pop a lane, because the lane has one read pointer and one FIFO.
The handover is decided in tkd_sch from ``cap_sch_backlog``, the number of
samples the lane has accepted and tkd_tim has not yet popped. Accepted samples
are those from the anchor on that have entered the staging register, up to
``wr_top`` after an overflow and up to b after an end boundary. The backlog is
zero before the anchor. It is computed in two register stages from the lane
pointers, so the value in cycle t counts the samples with ``ddc_cap_valid`` up
to cycle t - 3 and the pops up to cycle t - 3.

Boundaries and pauses
---------------------

BND gives the boundary index b and its kind. It is accepted when no boundary
is pending and sample b - 1 has not been requested yet, compared with the
value of ``rd_seq`` after the request made in the same cycle. Otherwise it is
refused, and tkd_sch picks a later index. The read that reaches b - 1 stops
there and sets ``TKD_DS_FLAG_BOUNDARY`` on b - 1. For a commit the reader goes
on, for a pause it waits at b until RESUME, and for an end it stops for good.
``cap_sch_boundary`` is asserted when tkd_tim pops a flagged sample, and
tkd_sch sends the next BND only after that. The ring absorbs a pause. A pause
that lasts too long ends in an overflow. A lane with an accepted end boundary
stays in run and stores samples until the read that flags b - 1 is issued,
because that sample may still be in the staging register. It then enters
stop and drops its staging register and write buffer.

BLOCK gives the index s of the first sample of a cumulant block, and the
reader sets ``TKD_DS_FLAG_BLOCK`` on it. It is checked and answered like BND,
with its own register, so a block start and a boundary can be pending
together. It is accepted when no block start is pending and sample s has not
been requested yet. A block start does not stop a read. Both checks use the
phase after the demod read and the SRAM write of the same cycle and before its
samples, so BND and BLOCK are refused in the cycle of an overflowing write, in
the cycle of the read that ends the lane at an end boundary, and in the cycle
in which the anchor sample arrives.

``cap_sch_boundary`` is asserted together with ``cap_tim_valid`` of the
flagged sample, one cycle after the pop, also for a pop in the cycle of a
RESET. The models do not contain the block flag.

Ends of a burst
---------------

An attempt ends in one of four ways: an end boundary (retune, ring change or a
failed reclassification), END before the demod reader has started (unknown
rate or failed analysis), an overflow, or a lane reset. In the first three the
lane enters stop and the flagged last sample travels through the demod
pipeline. tkd_cap asserts ``cap_sch_drained`` when the reader has stopped and
the lane's prefetch FIFO is empty and no pop of it is in flight. tkd_sch then
waits until every flagged word popped by tkd_tim (``cap_sch_boundary``) has
been closed by tkd_llr, and only then advances the epoch and sends RESTART.
The flagged sample therefore still carries the current epoch when it passes
every unit. A retune is applied to tkd_ddc after the drained pulse, so tkd_cap
sees the old lane sequence until the lane has stopped.

A write of a word that would overwrite a sample still needed is an overflow.
A word is still needed if it is a capture word while ``cap_held`` is set and
``cap_in_ring`` is set, or if it holds a sample at or after ``rd_seq``. The
second test is made on words: the write overflows when the number of words
from the word holding ``rd_seq`` to the word being written reaches the ring
size. An overflowing write uses its SRAM cycle without an access. The word
in the write buffer and the samples in staging are dropped, and the burst ends
at its last intact sample, ``wr_top`` - 1. A boundary pending at or before
``wr_top`` stays and becomes the end. Otherwise the end boundary is set at
``wr_top``. If the reader was paused the end is the pause point, whose flag has
already been read. If the reader was not enabled nothing is flagged and the
lane drains at once. ``cap_sch_overflow`` is asserted, and can come in the
same cycle as ``cap_sch_drained``, in which case tkd_sch handles the overflow
first. Other lanes are not touched.

The lane pulses are registered. ``cap_sch_capture_done`` comes in the cycle
after the write of the last capture word and ``cap_sch_overflow`` in the cycle
after the overflowing write. ``cap_sch_drained`` comes once per attempt: in
the cycle after END, with the overflow pulse when the reader was not enabled,
in the cycle after RESET, and otherwise in the cycle after the first cycle in
which the reader has stopped, its FIFO is empty and no read of it is in
flight. A RESTART or RESET suppresses the pulses of the old epoch computed in
its cycle, so every pulse belongs to the epoch shown with it.

RESET ends the lane at once and sets the new epoch. The prefetch FIFO and
any pending boundary and block start are cleared, and the lane's credit is
returned. Reads in flight for the lane are dropped when they return, because
their epoch is stale. The analysis stream of the lane is stopped. A sample
popped in the cycle of RESET is still delivered with the old epoch in the next
cycle. The lane asserts ``cap_sch_drained`` with the new epoch in the cycle
after RESET. tkd_cap sends no close token. The burst that the reset cuts
short is closed by tkd_sch, which sends tkd_llr a close token of its own
(``sch_llr_close_valid``) in the first cycle of the reset, as described on the
tkd_sch page.

Downstream units drop every word whose epoch is stale. Outside a reset no
flagged word is ever stale, because tkd_sch advances the epoch only after the
flagged word has been closed.

Ring changes
------------

RING asks for a new ring of a lane. tkd_cap compares it with the active,
pending and held rings of every lane, the requesting lane included. It grants
the request and reserves the region as the lane's pending ring, or refuses it
on any overlap. One RING command is taken a cycle, and the check and the
reservation are made in the same cycle, so two requests never pass the check
against the same state. The pending ring becomes active at the lane's next
RESTART. The previous ring is held until every read of the lane has returned
and the analysis port is not on the lane, then released.

After ``rst_n`` no lane has a ring, and a lane must be granted one before its
first RESTART. A request is also refused when its quota is below
``TKD_RING_MIN_UNITS``, when base plus quota exceeds 32, or while the lane's
held ring has not been released, so a lane holds at most one old ring. A
granted request replaces a pending ring of the lane. RESET drops the pending
ring and turns the active ring into a held ring, which is released as below,
so after a lane reset the lane has no ring, as in tkd_reg, and needs a granted
RING before its next RESTART. The held ring is released in the
first cycle in which no read of the lane is in the read pipeline and the
analysis port is not busy on the lane, and ``cap_reg_release`` is pulsed in
the next cycle. A RESTART that does not change the ring, or the first ring of
a lane, gives no pulse. The lane reset level ``reg_cap_lane_reset`` of tkd_reg
is not a tkd_cap input, because tkd_sch sends RESET for a lane reset.

Commands in each phase
----------------------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Command
     - Effect
   * - RESTART
     - Taken in idle, or in stop or reset once drained. Sets the epoch, capture start, anchor and clen, switches to a pending ring, and enters capture.
   * - DEMOD
     - Taken in skip or run after the capture has been read. Ignored in stop.
   * - BND, BLOCK
     - Answered on ``cap_sch_cmd_done`` one cycle later, accepted or refused as above. Refused in idle, capture, skip, stop and reset, and while one of the same kind is pending.
   * - RESUME
     - Taken while paused. Ignored in stop.
   * - END
     - Taken in capture, skip or run before DEMOD. Ignored in stop.
   * - RESET
     - Taken in every phase, a lane in reset included.
   * - RING
     - Taken in every phase, answered one cycle later.

A command in a phase not listed is a protocol error of tkd_sch, flagged by the
checker, and tkd_cap ignores it. DEMOD also needs the capture to be complete
and released by the analysis port. tkd_sch issues at most one command a cycle.

The encodings are localparams in ``rtl/include/tkd_cap_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Values
   * - ``sch_cap_cmd_op``
     - RESTART 0, DEMOD 1, BND 2, BLOCK 3, RESUME 4, END 5, RESET 6, RING 7
   * - ``sch_cap_cmd_kind``
     - commit 0, pause 1, end 2

SRAM schedule
-------------

One access is made a cycle, chosen in this order:

1. A write from a full write buffer, round robin over lanes.
2. A demod prefetch read, round robin over eligible lanes.
3. An analysis read, when the analysis output buffer (two words) has room.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Latency in cycles
   * - ``ddc_cap_valid`` to staging register
     - 1
   * - Read request to ``tkd_ram_sp`` data
     - 2
   * - Read request to ``cap_tim_ready``
     - 3
   * - ``tim_cap_pop`` to ``cap_tim_valid``
     - 1
   * - Read request to first ``cap_cyc_valid``
     - 3
   * - Command to ``cap_sch_cmd_done``
     - 1

Writes from eight lanes at decimation 4 load the SRAM by at most 0.25, demod
reads match the lane rates, and the analysis port needs 0.25 at two samples a
cycle. A staging register fills in at least 32 cycles and a full write buffer
waits at most 7 cycles, so no sample is lost.

The design has exactly these stalls and bypasses:

- The write buffer takes the next word in the cycle its word is written.
- ``rd_seq`` and the prefetch credit move at the read request, so the next
  request in the next cycle uses the updated pointer.
- The BND check uses ``rd_seq`` after the request of the same cycle.
- A read stops at the boundary, and the rest of the word is read again after
  RESUME.
- The capture is released when the read of its last word is issued. The macro
  has sampled the word by then, so a write in the next cycle is safe.
- The overflow check uses the registered ``rd_seq``. A read requested in an
  earlier cycle has already sampled its word.
- A read that returns with a stale epoch is dropped, and its credit is cleared
  with the lane at RESET.

The arbiter drives the SRAM from registered state in the cycle of the request,
so a stop of the analysis stream in that cycle does not cancel its read. The
read is dropped in the read pipeline instead. Each lane keeps its boundary and
block distances from ``rd_seq`` and subtracts the length of a read one cycle
late, so that no path holds more than one 32-bit add or compare. The ring
check compares 32-bit unit masks.

Ports
-----

Lane vectors are packed with lane 0 in the low bits. Commands and answers to
tkd_sch are registered. A formal harness can build a smaller unit with these
parameters.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Parameter
     - Default
     - Meaning
   * - ``LANES``, ``LANE_W``
     - 8, 3
     - Number of lanes and width of a lane number
   * - ``UNIT_LOG2``
     - ``TKD_RING_UNIT_LOG2``
     - Words of a ring unit, as a power of two (7 when shipped). The SRAM holds 32 units.
   * - ``CAP_WORDS_LOG2``
     - ``UNIT_LOG2`` + 1
     - Words of a capture with clen 0, as a power of two (8 when shipped)

.. list-table::
   :header-rows: 1
   :widths: 24 6 28 42

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and active-low asynchronous reset.
   * - ``ddc_cap_valid``
     - in
     - ``TKD_LANES``
     - Lane sample valid, at most one every 4 cycles per lane.
   * - ``ddc_cap_data``
     - in
     - ``TKD_LANES * TKD_LS_W``
     - Lane samples in the ``TKD_LS`` format.
   * - ``cap_tim_ready``
     - out
     - ``TKD_LANES``
     - The lane has a sample not yet popped, pops in flight accounted for.
   * - ``tim_cap_pop``, ``tim_cap_lane``
     - in
     - 1, ``TKD_LANE_W``
     - Pop one sample of the lane, only where ready.
   * - ``cap_tim_valid``, ``cap_tim_lane``
     - out
     - 1, ``TKD_LANE_W``
     - Popped sample valid, one cycle after the pop.
   * - ``cap_tim_sample``
     - out
     - ``TKD_DS_W``
     - Popped sample in the ``TKD_DS`` format with the boundary and block flags.
   * - ``cap_cyc_valid``
     - out
     - 1
     - Two capture samples valid.
   * - ``cap_cyc_data``
     - out
     - ``2 * TKD_CPX_W``
     - Even sample in the low half.
   * - ``cap_cyc_first``, ``cap_cyc_last``
     - out
     - 1
     - First and last pair of each of the two passes.
   * - ``cap_cyc_lane``, ``cap_cyc_epoch``
     - out
     - ``TKD_LANE_W``, ``TKD_EPOCH_W``
     - Lane and epoch of the capture.
   * - ``sch_cap_ana_start``, ``sch_cap_ana_lane``
     - in
     - 1, ``TKD_LANE_W``
     - Start streaming the lane's capture. Only after ``cap_sch_capture_done``.
   * - ``cyc_cap_next``
     - in
     - 1
     - Pulse, the second pass of the current capture may start.
   * - ``sch_cap_ana_abort``
     - in
     - 1
     - Stop the current capture stream.
   * - ``cap_sch_ana_busy``
     - out
     - 1
     - The analysis port is streaming.
   * - ``sch_cap_cmd_valid``
     - in
     - 1
     - Command valid.
   * - ``sch_cap_cmd_op``
     - in
     - 3
     - RESTART, DEMOD, BND, BLOCK, RESUME, END, RESET or RING.
   * - ``sch_cap_cmd_lane``
     - in
     - ``TKD_LANE_W``
     - Lane of the command.
   * - ``sch_cap_cmd_epoch``
     - in
     - ``TKD_EPOCH_W``
     - New demodulator epoch (RESTART, RESET).
   * - ``sch_cap_cmd_tune_epoch``
     - in
     - ``TKD_EPOCH_W``
     - Epoch of the lane's tuning in tkd_ddc (RESTART).
   * - ``sch_cap_cmd_index``
     - in
     - ``TKD_SEQ_W``
     - Capture start (RESTART), boundary index (BND) or block start (BLOCK).
   * - ``sch_cap_cmd_anchor``
     - in
     - ``TKD_SEQ_W``
     - Anchor index c + A (RESTART).
   * - ``sch_cap_cmd_clen``
     - in
     - ``TKD_CLEN_W``
     - Capture length code (RESTART).
   * - ``sch_cap_cmd_kind``
     - in
     - 2
     - Boundary kind: commit, pause or end (BND).
   * - ``sch_cap_cmd_base``, ``sch_cap_cmd_quota``
     - in
     - 5, 6
     - Ring base and quota in 1K units (RING).
   * - ``cap_sch_cmd_done``, ``cap_sch_cmd_accept``
     - out
     - 1
     - Answer to BND, BLOCK or RING, one cycle after the command.
   * - ``cap_sch_epoch``
     - out
     - ``TKD_LANES * TKD_EPOCH_W``
     - Current epoch of each lane in tkd_cap. Every lane pulse below belongs to it.
   * - ``cap_sch_capture_done``
     - out
     - ``TKD_LANES``
     - The capture is complete.
   * - ``cap_sch_boundary``
     - out
     - ``TKD_LANES``
     - tkd_tim popped a sample with the boundary flag.
   * - ``cap_sch_overflow``
     - out
     - ``TKD_LANES``
     - Overflow.
   * - ``cap_sch_wr_seq``
     - out
     - ``TKD_LANES * TKD_SEQ_W``
     - Index of the next sample expected from tkd_ddc.
   * - ``cap_sch_drained``
     - out
     - ``TKD_LANES``
     - The lane has stopped and its prefetch FIFO is empty.
   * - ``cap_sch_backlog``
     - out
     - ``TKD_LANES * 16``
     - Samples accepted and not yet popped, saturating.
   * - ``cap_reg_overflow``
     - out
     - ``TKD_LANES``
     - Overflow pulse for the lane's counter.
   * - ``cap_reg_release``
     - out
     - ``TKD_LANES``
     - The lane's held ring has been released.

Bound checker
-------------

``dv/checkers/tkd_cap_chk.sv`` binds three checkers, to ``tkd_cap``, to each
lane and to the ring table. Every property is a concurrent assertion with
the reset as disable condition.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Assertion
     - Fails when
   * - ``a_restart``, ``a_demod``, ``a_resume``, ``a_end``
     - a command arrives in a phase in which the table above does not take it
   * - ``a_restart_ring``
     - RESTART comes for a lane with neither an active nor a pending ring
   * - ``a_pop_ready``
     - tkd_tim pops a lane whose ``cap_tim_ready`` is low
   * - ``a_ana_start``
     - the analysis port is started for a lane without a complete capture, or while busy
   * - ``a_answer``, ``a_answer_only``
     - BND, BLOCK or RING is not answered in the next cycle, or an answer comes without one
   * - ``a_one_access``
     - more than one of write, demod read and analysis read reaches the SRAM in a cycle
   * - ``a_write_in_ring``, ``a_read_in_ring``
     - a lane writes or reads outside its active ring
   * - ``a_ana_in_capture``
     - an analysis read falls outside the capture words of its lane
   * - ``a_read_written``
     - a demod read asks for a word that has not been written
   * - ``a_write_lost``
     - a staging word is complete while the write buffer is still full
   * - ``a_credit``, ``a_return_credit``
     - a read is issued without 8 samples of credit, or returns without credit taken
   * - ``a_fifo_overflow``, ``a_fifo_underflow``
     - the prefetch FIFO would hold more than 16 samples, or is popped empty
   * - ``a_return_slot``
     - a returning read is pushed at a FIFO write pointer whose low three bits differ from the word offset at which it was requested
   * - ``a_new_epoch``
     - RESET is taken with the lane's current epoch
   * - ``a_disjoint``
     - the active, pending and held rings of two lanes overlap

Model checking
--------------

The protocol was checked with two Murphi models in ``dv/murphi``, run by
``make -C dv/murphi run`` with rumur, each check limited to 300 seconds.
``tkd_cap_ring.m`` is the message model: tkd_ddc, the lane side of tkd_cap with
its rings and both readers, tkd_sch, tkd_tim and tkd_llr exchange messages
with queues in between, and a message that a state does not expect is an
error. ``tkd_cap_pipe.m`` is the cycle model of the SRAM schedule above, with
the staging registers, write buffers, arbitration, the two-cycle read,
prefetch credit and FIFOs.

Both check ownership (a lane writes and reads only its own ring, and two
lanes' active, pending and held rings never overlap), data (every read returns
the word it asked for, and tkd_tim or tkd_llr gets the lane samples from the
anchor in order with none lost or repeated across pauses, replay and the
handover). The message model also checks that a burst ends at its last intact
sample and is closed, and that at most two epochs of a lane are in flight. The
cycle model also checks that no write is lost, that no write replaces a word
that still has a sample to be read, and that a flagged boundary sample is
never passed without its flag. The message model checks that each lane can
always return to a new capture. The cycle model bounds the wait of a demod
read to 4 cycles and of an analysis read to 8 cycles at the model's rates.

A state space of two full lanes did not finish in 300 seconds, so each model
is run in cut configurations:

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Check
     - Size
     - What it leaves out
   * - ``ring_lane``
     - One lane, ring of 4 samples, capture 2, anchor c + 3
     - Ring changes and the second lane.
   * - ``ring_move``
     - As ``ring_lane`` with ring changes in a memory of six 2-sample units
     - The second lane and the liveness check.
   * - ``ring_pair``
     - Two lanes, one command in flight per lane
     - The demod reader, boundaries, lane resets and the liveness check.
   * - ``pipe_lane``
     - One lane, 2-sample words, ring of 4 words, FIFO of 4 samples
     - The second lane.
   * - ``pipe_pair``
     - Two lanes, 1-sample words, ring of 3 words, FIFO of 2
     - Boundaries, lane resets, partial-word reads and the wait bounds.

Requests between lanes meet in ``ring_pair`` (ring changes, analysis port,
ownership) and ``pipe_pair`` (arbitration, overflow and ownership). The
sequence numbers, the epochs and the generation are kept relative in the
models, and ring requests take only three bases, to fold equivalent states.
In the message model a ring request is checked and reserved in one step, and
the release of a held ring is immediate once the lane has restarted, because
the cycle model has no ring changes. ``make -C dv/murphi mutants`` plants four
faults in copies of the models (the epoch rule, the late boundary check, a
short generation tag and a lax overflow check), and each must be caught.

Results of ``make -C dv/murphi run`` on the current models:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Check
     - States
     - Result
   * - ``ring_lane``
     - 668,925
     - no error, liveness holds
   * - ``ring_move``
     - 12,020,061
     - no error
   * - ``ring_pair``
     - 14,096,460
     - no error
   * - ``pipe_lane``
     - 77,949
     - no error
   * - ``pipe_pair``
     - 11,412,823
     - no error

``ring_pair`` took 128 to 268 seconds and ``pipe_pair`` 158 to 218 seconds on
a loaded eight-core machine, so both are near the limit and will fail by
time on a slower one. ``make -C dv/murphi mutants`` caught all four planted
faults.

The models led to these decisions. Each counterexample is listed as a trace
in ``dv/tests/cases/cap_counterexamples.txt`` for a directed tkd_cap test.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - Case
     - Decision
   * - 1
     - ``cap_sch_overflow`` and ``cap_sch_drained`` can come in the same cycle, and tkd_sch takes the overflow first.
   * - 2
     - Lane pulses belong to ``cap_sch_epoch``, and tkd_sch ignores a pulse of a stale epoch.
   * - 3
     - Drained means the reader has stopped and the prefetch FIFO is empty. The epoch advances after tkd_llr has closed every popped flag.
   * - 4, 5
     - A stopped lane ignores DEMOD, RESUME and END and refuses BND.
   * - 6
     - Results are compared at arrival and the lane's analysis job is aborted at every epoch advance, because the epoch wraps.
   * - 7
     - Reads in flight carry the lane epoch, because a one-bit generation aliases over two resets within the read latency.

Other decisions had to be made to write the models: the epoch rule and the
close token above, one boundary register per lane, a boundary check against
the updated read pointer, the capture protected as a whole until its last
read is issued, no read from the staging register, no partial-word write, and
the retune of tkd_ddc after the drained pulse. Two details of this page are
stricter than the models: the message model lets tkd_sch send the next BND
once the flagged sample has been read, where this page waits for its pop, and
the cycle model hands a popped sample to tkd_tim in the cycle of the pop
instead of one cycle later.

The built design differs from the models in two places. A lane reset is
closed by a token that tkd_sch sends straight to tkd_llr, where the message
model carries a close token through the prefetch FIFO. Both keep at most two
epochs of a lane in the demod pipeline and close the cut burst exactly once.
The analysis port reads the capture twice, where the models read it once, and
the capture stays protected through the second read.
