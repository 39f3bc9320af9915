tkd_sch
=======

tkd_sch runs the life cycle of every lane. It holds one state machine per
lane, a deficit round robin (DRR) scheduler in front of each analysis unit
(tkd_cyc and tkd_cum), the slot allocator of the demodulator calendar, the
replay and handover decision, and the placement of every burst boundary. It
also claims detections for lanes in auto mode and sends the fields of every
burst record to tkd_dma.

Every decision that shapes a lane's output is tied to a lane sample index
(the sequence number of tkd_ddc), never to a cycle: the capture start, the
anchor, the block start and end, each boundary and each retry. Settings are
taken at lane-defined points, so a lane's LLRs do not depend on its
neighbours or on how busy the engines are.

Lane states
-----------

The state codes are those of STATUS.STATE on the interface page.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - State
     - Leaves when
     - To
   * - OFF
     - a commit with ENABLE is taken
     - TUNE (auto, or fixed while the floor is not ready) or CAPTURE
       after tuning (fixed)
   * - TUNE
     - a published table has an unclaimed entry (auto), or the floor is
       ready (fixed)
     - CAPTURE after tuning
   * - CAPTURE
     - tkd_cap reports sample c + C - 1 written
     - ANALYSE, the cyclic item is queued
   * - ANALYSE
     - the cyclic result arrives with the lane's epoch
     - CAPTURE of the confirming capture for a first rate below the
       confirm level, ADMIT for a rate taken, otherwise BACKOFF
   * - ADMIT
     - the anchor has been written after the grant, or the ring overflows
     - ACQUIRE, or BACKOFF
   * - ACQUIRE
     - the block end boundary is locked
     - DECIDE
   * - DECIDE
     - the cumulant result arrives with the lane's epoch
     - RUN for a class, BACKOFF for a reject
   * - RUN
     - tkd_llr requests reclassification
     - RECLASS
   * - RECLASS
     - the block end boundary is locked
     - DECIDE
   * - BACKOFF
     - sample c' is about to be written
     - CAPTURE
   * - DRAIN
     - the record token of the closing burst has left tkd_llr, or the wait
       expires
     - CAPTURE after tuning (retune), BACKOFF (failure), OFF (disable)
   * - RESET
     - tkd_dma reports the lane idle and no job of the lane runs
     - OFF

An overflow in ACQUIRE, DECIDE, RUN or RECLASS, an AXI error in those states
and a retuning commit move the lane to DRAIN. A job abort or a result that
arrives after the anchor counts as a failure like an unknown rate. An AXI
error in another state is handled as the section AXI errors gives.

Tuning
------

Tuning computes the lane's NCO word, decimation and gain and commits them to
tkd_ddc with a new epoch (``sch_ddc_commit``). In fixed mode the NCO word is
CENTRE and the bandwidth W is BANDWIDTH in bins. In auto mode the lane claims
the valid entry of the published table with the highest power that no other
lane claims (ties to the lowest entry), and uses NCO word = centre << 20 and
W = the entry's width. Lanes that claim in the same cycle are served in
increasing lane order, each seeing the claims before it.

The decimation code is the largest dcode from 0 to 6 with W <= 512 >> dcode,
and 0 when W exceeds 512 bins. This is the largest D = 4 << dcode with
fs/D at least twice the occupied bandwidth. At the commit tkd_sch latches
``psd_floor`` and PSD_CTRL.FCODE, which hold to the end of the tuning, and
T0 = ``ddc_sch_adc_count`` of the following cycle. An auto lane tunes only
from a published table, so its floor is always valid. For a fixed lane the
floor is ready while ``psd_floor_valid`` is high or ``reg_psd_enable``
(PSD_CTRL.ENABLE) is low. A fixed lane whose bank is taken while the floor
is not ready stays in TUNE until it is, so that no decision runs on the
floor 0 of reset (which gave an SNR of 96.38 dB). It takes pending commits
there as an auto lane does in TUNE, and a retune to auto mode or a disable
leaves the wait. A fixed lane of a block that runs without tkd_psd
therefore tunes at once on the floor in force. The lane sample
sequence restarts at zero, so the capture of a new tuning starts at c = 0.

Lane gain
---------

The lane gain G sent to tkd_ddc and to tkd_cum (``sch_ddc_gain``,
``sch_cum_gain``) is GAIN in fixed mode. In auto mode it brings the
claimed carrier to the design level of the lane, an RMS of 0.25 of full
scale (lane power 2^26 LSB squared), at which tkd_tim, tkd_car and tkd_llr
set their gains and which the block exponent of tkd_cyc assumes. The band
sum of tkd_psd is 384 s2 for a carrier of complex variance s2 at the ADC
(4,096 bins of 0.09375 s2, tkd_psd page), and the fixed gain of tkd_ddc is 8
at every dcode, so the lane power at gain G is 64 s2 (G / 256)^2. With
P = DET_POWER of the claimed entry (Q6.6 log2 of the band sum) the register
value of the gain that gives the design level is 2^(22.29 - P / 128), which
is 0x0100 at P = 1829. tkd_sch rounds the exponent to whole octaves and
applies it to GAIN as a shift, by the rule of the interface page (Lane
gain). k is the arithmetic shift of the 14-bit difference 1893 - P by seven
bits, -18 to 14 for P of 0 to 4095, and the left shift saturates at 0xFFFF.
The lane then sits within 3 dB of GAIN / 256 times the design level. The
band power includes the noise inside the entry. The lane also carries the
noise of its passband outside the entry, at most as much again as inside
it, so at Es/N0 6 dB the lane lies up to about 0.8 dB above the band level.
The claim latches P with the centre and width (``claim_power``), and k is
registered at the claim, so the shift is the only logic in the tuning
cycle. G holds to the end of the tuning.

Capture and analysis jobs
-------------------------

At the capture start tkd_sch latches SCH_CYC_BUDGET, SCH_CUM_BUDGET,
SCH_ANCHOR.SPACING and SCH_SETTLE.COUNT for the attempt,
computes the anchor a = c + A of the section Anchor and quota, and sends
tkd_cap a RESTART with the lane's new epoch, c, a and CLEN. RESTART also
carries the epoch of the lane's tuning, the value last committed to tkd_ddc,
against which tkd_cap checks the incoming samples, because a retry without a
retune keeps tkd_ddc running. When tkd_cap reports the capture written, the
cyclic item is queued in the DRR scheduler of tkd_cyc. When the job starts,
tkd_sch sends the job to tkd_cyc and starts the capture stream of tkd_cap
(``sch_cap_ana_start``), and an abort stops both. A failure before admission
ends the lane in tkd_cap with END. The schedulers follow the section
Analysis scheduling, each built from one tkd_drr with the item cost as a
constant cost input, WEIGHT.LANE as weight and the base quantum register as
base.

A running job is timed from its start. At its budget it is aborted
(``sch_cyc_abort`` or ``sch_cum_abort``). A lane reset, a retune and an
acquisition restart of the lane also abort its running job and clear its
queued item. A result whose epoch is not the lane's current epoch of the
matching view (below) is discarded.

Retry timing
------------

After the f-th consecutive failed attempt (f >= 1, cleared at a class
commit) of a lane whose last capture started at c, the next capture starts
at

.. code-block:: none

   R  = (SCH_RETRY.PERIOD x RW[WEIGHT.LANE]) >> (18 + dcode)
   G  = (SCH_BACKOFF.BASE << min(f - 1, SCH_BACKOFF.CAP)) >> (2 + dcode)
   c' = max(c + R, x) + G

RW[w] = floor(65536 / w) for w = 1 to 15 is a constant table. R is the lane's
retry spacing, the common period in cycles divided by the weight and
expressed in lane samples. x is the lane sample index at which the failure
is known:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Failure
     - x
   * - unknown rate, rate mismatch, job abort, discarded result
     - c + A, the anchor
   * - reject
     - e + ceil((512 + 8 x SCH_CUM_BUDGET) / D), where e is the block end
   * - result after the anchor, AXI error
     - the next sample to be written when the failure is seen
   * - overflow
     - the first sample that could not be written

The first two rows depend only on settings. The last two depend on traffic
and occur only when a lane's own limits are broken. After an overflow the
lane drains first, and if it is still in DRAIN when sample c' is written, the
capture starts at the first sample written after the drain ends.

Because every searching lane asks for analysis once per R lane samples
(the confirming capture included), that
is once per PERIOD / WEIGHT.LANE cycles, the analysis shares follow the
weights whatever the traffic, provided R >= A for every searching lane and
the cyclic unit is not saturated (the sum over searching lanes of
WEIGHT.LANE x item cost / PERIOD stays below one). DRR alone cannot do
this, because a lane never has a second item queued. With weights 3 and 1 it
would split 64 jobs 32 to 32, and lanes with different D would skew equal
weights.

AXI errors
----------

tkd_dma reports every error response of a lane (``dma_sch_error``) with the
epoch of the transaction (``dma_sch_error_epoch``), which is the epoch of the
burst that a write carries, and the demodulator epoch of the lane for a
descriptor read (tkd_dma page, Errors and lane reset). An error whose epoch
differs from the lane's demodulator view belongs to a stream that has already
ended, and tkd_sch ignores it. tkd_dma does not stop for it either, so the
lane and its current stream go on unchanged. This covers the last writes of
a stream that a retune or an error ended, which can be answered after the
lane has been tuned again or after its next stream has reached tkd_dma, and
a descriptor read that is answered while tkd_dma stops for an earlier error,
which carries the epoch of that stop.

An error of the demodulator view keeps tkd_dma in its stopping state until
tkd_sch has advanced the demodulator epoch. tkd_sch therefore answers every
such error with an epoch step, by the lane's state when the error is seen:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - State
     - Outcome
   * - ACQUIRE, DECIDE, RUN, RECLASS
     - The stream ends as for a retune (section Blocks, boundaries and
       commits), its record has ERROR set, and the lane goes on from
       BACKOFF as after a failed attempt.
   * - CAPTURE (first or confirming capture), ANALYSE, ADMIT up to the
       anchor
     - The attempt fails as for an unknown rate, with END and the slots of
       a granted lane released, but without a failure record and with x the
       next sample to be written.
   * - ADMIT after the grant with a retune waiting, and from BLOCK to DEMOD
     - The error is kept and the stream ends in ACQUIRE as in the first row.
       With a retune waiting it ends as for the retune.
   * - BACKOFF, also while a confirming capture is due
     - The wait ends as a failed attempt without a record of its own. Both
       views advance, the failure count is raised, a candidate rate is
       dropped, and c' is formed again from the start c of the last capture
       and x the next sample to be written. Before the first capture of a
       tuning, x = c.
   * - From the tuning to RESTART
     - The error is held, and the capture that follows fails as in CAPTURE.
   * - The END of a failed attempt, up to its epoch step
     - The failure goes on unchanged, except that its failure record is not
       sent.
   * - The END of a first capture kept for confirmation, up to its epoch
       step
     - The candidate rate is dropped and the attempt fails as in CAPTURE,
       with the failure count raised, no record and x the next sample to
       be written when the END is drained.
   * - OFF, TUNE, DRAIN, OFF after a disable, RESET
     - Nothing more is done, because the epoch step that ends the state
       (tuning, end of the drain, lane reset) releases tkd_dma.

An attempt in which an AXI error of the lane is seen has no record in memory.
The fields of a stream that the error ends are sent before the epoch step
that releases tkd_dma, so tkd_dma discards them. A failure record goes out
only with that epoch step and would reach tkd_dma after the lane has left its
stopping state, so tkd_sch sends none when an error of the lane was seen
after the previous epoch step. Every error pulse of the demodulator view
counts. A second error response of the same stopping state that comes after
the epoch step, on a burst or a descriptor read that was already issued,
carries the epoch of the ended stream and is ignored, so it fails no second
attempt.

Rate confirmation
-----------------

A single cyclic result can carry a wrong rate from a spurious line at
roll-off 0.05 (tkd_cyc page), and such lines have a low line quality. The
first result with status OK of an acquisition attempt is therefore used at
once only when its line quality Q (the QUAL field of the result, signed)
reaches the confirm level. The level is CYC_THRESHOLD.RATE + 54
(``SCH_CONFIRM_STEP``, 0.84 octave or about 2.5 dB), with the RATE value
that tkd_cyc latched for the job. tkd_sch latches it in the cycle of the
cyclic job handshake, in which tkd_cyc latches RATE, so a change of the
register takes effect from the next job, as the rate threshold does. At the
reset threshold of 234 the level is 288 (4.5 in Q.6 log2, about 13.5 dB).
The lane then takes its rate word, offset, roll-off
bank and hint and goes on as the section Rate, bank and slot allocation
says, with no added time.

A first result with status OK below the confirm level is a candidate r1.
The lane keeps it internally, ends the capture like a failure (END, then
both epoch views advance when tkd_cap reports the lane drained) and starts a
confirming capture at

.. code-block:: none

   c2 = max(c + R, a)

where c is the capture start of the first capture, a its anchor and R the
retry spacing of the section Retry timing. The backoff G is not added, the
failure count is unchanged, and no record, RESTART event or CNT_RETRY count
is produced. STATUS.STATE shows CAPTURE from the first result until the
confirming capture is written. The confirming capture has its own anchor
c2 + A, epoch and cyclic job, and queues one item like any capture.

The result r2 of the confirming job confirms the rate when its status is OK,
it arrives before its anchor, and

.. code-block:: none

   r1 - (r1 >> 11) <= r2 <= r1 + (r1 >> 11)

a relative tolerance of 4.9e-4, twice the accuracy target of one capture.
The quality of r2 is not compared with the confirm level. The lane then
takes the rate word, offset, roll-off bank and hint of r2. Any other
outcome of the confirming job (another status, a mismatch, an abort or a
result after the anchor) is a failure with x = c2 + A, or the next sample to
be written for a late result, and the next attempt starts with a new first
capture. An overflow, a retune, a RING expiry, an AXI error of the lane and a lane
reset drop the candidate.

The confirmation adds time only to an attempt whose first rate lies below
the confirm level. Such an attempt costs two cyclic jobs, and its
acquisition starts c2 - c lane samples later, which is R when R exceeds A.
With the reset value of SCH_RETRY.PERIOD and weight 1, R is 2^18 >> dcode
lane samples, about 2.3 ms at any D (about 1,050,000 cycles). Software that
wants a faster confirmation sets a smaller PERIOD, down to the one that
makes R equal to A. Because a searching lane still asks for one cyclic item
per capture and the confirming capture keeps the spacing R, the share and
wait rules of the section Analysis scheduling of the microarchitecture page
hold unchanged.

The level was chosen on the selection pairs of ``make -C dv/unit/sch
level`` and is shown on the held-out pairs of the same target and of
``sch_rate_confirm`` in ``make -C dv/unit/sch run``. All
use the bit-true tkd_cyc model at C = 8,192 and the reset rate threshold of
234. A rate counts as wrong when its error exceeds 2.5e-3, and the share
within 2.5e-4 is taken over all attempts, so an unknown rate counts as
outside.

On the selection pairs the wrong rates that pass the rate threshold (14 of
3,000 roll-off 0.05 pairs) have a line quality below 272, the lowest level
at which none is taken. The level is set 16 steps (0.75 dB)
higher, at 288, which is the reset threshold plus 54. The step, not the
level, is kept when the threshold changes, because the spurious lines that
pass a threshold lie just above it:

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Pairs (make target)
     - Count
     - Wrong
     - Within 2.5e-4
     - Unknown or mismatch
     - Confirming captures
   * - selection, roll-off 0.05, 15 dB (``level``)
     - 3,000
     - 0
     - 580
     - 2,420
     - 84
   * - selection, roll-off 0.2 to 0.35, 6 dB (``level``)
     - 1,000
     - 0
     - 96.1%
     - 39
     - 119
   * - held out, roll-off 0.05, 15 dB (``level``)
     - 3,000
     - 0
     - 601
     - 2,399
     - 72
   * - held out, roll-off 0.2 to 0.35, 6 dB (``level``)
     - 1,000
     - 0
     - 95.7%
     - 43
     - 139
   * - held out, roll-off 0.2 to 0.35, 15 dB (``level``)
     - 300
     - 0
     - 100%
     - 0
     - 0
   * - held out, roll-off 0.05, 15 dB (``run``, ``sch_rate_confirm``)
     - 300
     - 0
     - 67
     - 233
     - 13
   * - held out, roll-off 0.2 to 0.35, 6 dB (``run``, ``sch_rate_confirm``)
     - 300
     - 0
     - 97.0%
     - 9
     - 35

The ``level`` rows apply the rule to the model results. The two
``sch_rate_confirm`` rows were run on the RTL, and every outcome, RATE,
OFFSET and HINT equals the rule applied to the model results. The one wrong
single capture of that roll-off 0.05 set (QUAL 240) takes the confirming
capture, which gives no rate, so the attempt fails. A confirming capture is
needed for 12% to 14% of the 6 dB first rates, for none of the 300 first
rates at 15 dB and roll-off 0.2 to 0.35, and for 11% to 17% of the first
rates at roll-off 0.05. Those first rates are mostly right since the tilt
of the tkd_cyc rate search (tkd_cyc page, section Search windows), which
finds the weak line at roll-off 0.05 in a fifth to a quarter of the
captures. The
table gives the figures with the tilt. Before it, the roll-off 0.05 rows
had 16, 11 and 0 rates within 2.5e-4, and the 6 dB selection row 96.2%.

STATUS.ANALYSIS (interface page) shows the outcome of the lane's last cyclic
result:

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - Name
     - Set when
   * - 0
     - NONE
     - the lane tunes or leaves a lane reset
   * - 1, 2, 3
     - LOW_QUALITY, BANDWIDTH, LOW_SPS
     - a result of the lane's epoch arrives with that status
   * - 4
     - CANDIDATE
     - a first rate below the confirm level is found, the confirming
       capture follows
   * - 5
     - CONFIRMED
     - a first rate at or above the confirm level, or a confirming result
       that agrees, is taken and RATE holds it
   * - 6
     - MISMATCH
     - the confirming result has status OK and another rate
   * - 7
     - ABORT
     - a result with status ABORT, or a result after the anchor, arrives

Rate, bank and slot allocation
------------------------------

A rate taken gives the rate word (Rs/(fs/D) x 2^32, which is also the
Farrow step W in U2.30), the offset and the roll-off bank. tkd_sch sets the
front rotator step to the offset, computes 1/W and asks for slots. RATE,
OFFSET and HINT are written only here, and they read zero from every tuning
and lane reset until the lane takes its next rate. 1/W in U1.15 comes from tkd_recip
(IN_W = 24) with the input x = rate >> 8, which gives M and E, as

.. code-block:: none

   recip = min(65535, floor(M x 2^(37 - E)))

The decimation rule keeps W between about 0.74 and 2, so recip stays below
1.4 in U1.15.

A lane at decimation D needs n = max(1, 64 / D) slots (16, 8, 4, 2 and 1 for
dcode 0 to 4, and 1 above), a residue class modulo m = 64 / n. The 64 slots
form a tree of classes. Class (r, m) holds the slots s with s mod m = r, and
its children are (r, 2m) and (r + m, 2m). A class is free if none of its
slots is reserved. A request of n slots is granted when

* the reserved total plus n is at most 56, and
* a free class of modulus m or less exists.

The class granted is found like a buddy allocator. Among the maximal free
classes (r', m') with m' <= m, those whose parent is not free (the root
(0, 1) has no parent and counts as maximal when free), the one with the
largest m' is taken, ties going to the lowest r', and the lane receives
class (r', m).
The allocator needs a few cycles per request, pipelined over the 64-bit slot
map, and serves one request at a time in lane order.

A refused lane stays in ADMIT, counts the refusal (CNT_REFUSE) and asks again
after the next change of the calendar. Its ring fills from the anchor, and
an overflow ends the attempt. Slots are released when the drain ends, when
the lane stops before DEMOD and when it is reset. A lane keeps its slots
through DRAIN because after an overflow tkd_tim must still read the ring up
to the end boundary, and it reads only lanes that hold slots.

When the total fits but no class of modulus m is free, tkd_sch moves the
live reservations instead of refusing. It reassigns every reservation and
the new one into an empty map with the rule above, largest first (ties by
lane number), which always succeeds when the total is at most 64. The new map
is written at a calendar wrap. Slot s is written in the cycle in which the
slot counter is s, for s = 0 to 63, so every entry takes effect from the
next period at once. A lane keeps n slots in every period, and its LLRs do
not change, because they do not depend on slot times. Without this, seven
lanes at D = 8 in residues 0 to 6 modulo 8 of which three end leave four
lanes in residues 0 to 3 (32 slots). A D = 4 carrier needs 16 slots in one
class modulo 4. The total of 48 fits, but every class modulo 4 holds a live
lane, so the carrier would be refused forever.

Calendar entries of a new reservation are written in the same lockstep, and
a release clears its entries the same way.

Replay
------

``sch_tim_replay`` of a lane is set while the lane is admitted and
``cap_sch_backlog`` exceeds SCH_HANDOVER.THRESHOLD, and is registered once
per cycle.

Blocks, boundaries and commits
------------------------------

tkd_sch sends each block start (BLOCK) and boundary (BND) to tkd_cap before
the sample is read, and tkd_cap flags the first sample of the block and the
last sample before the boundary. tkd_cap holds one pending boundary and one
pending block start per lane, and tkd_sch sends the next BND only after
``cap_sch_boundary`` of the previous one. A boundary has a kind: pause at a
block end, commit at the maximum burst length, and end for a retune, a ring
change or an AXI error. After the grant tkd_sch waits until the anchor has
been written, so that tkd_cap has the lane in run, and then sends the
acquisition block start (BLOCK) and DEMOD. The reader is not enabled before
DEMOD, so BLOCK is accepted, and a refusal is a failure with x the next
sample to be written.

Every block end b is sent when ``cap_sch_wr_seq`` reaches b - 64
(``SCH_BURST_LEAD``), or at once when the writer is already past that point.
tkd_cap accepts it, because its reader never passes the writer. A refused
block end ends the burst like an AXI error. A maximum burst boundary b is
sent when the read position of the lane, ``cap_sch_wr_seq`` minus
``cap_sch_backlog``, reaches b - 64. The read position is used because a
reclassification request must find every maximum boundary at or after its
guard still unsent (below). A boundary of the lane is thus never pending
more than 64 lane samples ahead of the writer, and a retune does not wait for
a block end or a maximum burst boundary placed far ahead.

With ``recip`` the 1/W value in U1.15 (so that 4 x recip / 2^15 is the number
of lane samples per symbol), the acquisition block starts at
s = a + ((SCH_SETTLE.COUNT x recip) >> 13) and ends at the boundary
e = s + L + (L >> 9) + 8, with L = (N x recip) >> 13, a the anchor and
N = 1024 << NCODE. A reclassification block for a request of tkd_llr that
carries the sample index q starts at

.. code-block:: none

   s = max(q + 512, m + 1)   when m < q + 576
   s = q + 512               otherwise, or without a maximum boundary

where m is the next maximum burst boundary of the lane, whether it has been
sent to tkd_cap or not. It ends at the same e = s + L + (L >> 9) + 8. A
boundary m below q + 576 is placed and closes a burst before the block, and
a later one is dropped, because the block end serves instead. The choice
depends only on q and m. When the request arrives, the reader of tkd_cap is
less than 512 samples past q (the guard below), so a maximum boundary at or
after q + 576 has not been sent yet, and a boundary that has been sent lies
below q + 576.

L alone can hold one symbol less than N, because recip and the shift both
truncate, and the symbol clock of the lane runs off the nominal rate by the
residual rate error. The margin of L/512 plus 8 lane samples covers a rate
error of 1.9e-3 and both truncations, so that every block holds at least N
symbols. tkd_cum takes the first N symbols of the block and ignores the rest,
which belong to the burst that the block closes and carry no LLRs.
The guard of 512 lane samples lies beyond every sample already in flight
between tkd_cap and tkd_llr. During a reclassification block the equalizer
and phase loop hold and the LLRs keep the old class. When tkd_sch places a
block start it latches TREE_CTRL.SELECT for the lane, names that bank in the
block's cumulant job, and reports the bank as held (``sch_reg_tree_busy``)
until the decision.

At a block end the lane pauses. tkd_cap stops feeding it after the flagged
sample, and the ring absorbs the pause. tkd_sch queues the cumulant item when
tkd_cum reports the block's moments complete. The decision commits the class
at e (``sch_car_cls``, ``sch_car_gain``, ``sch_llr_noise``), and tkd_cap
resumes. For 16APSK and 32APSK tkd_car loads the fine offset of the block into
its phase loop at this boundary, so LLRs start with a usable offset. A
change between 8PSK, QPSK and BPSK is caught by the point count of the
tkd_llr monitor within 512 symbols.

Other boundaries are:

* max burst: in RUN the next boundary is b = the previous boundary plus
  SCH_MAX_BURST.LENGTH x 1,024. LENGTH is latched at the previous boundary,
  so a new value takes effect at the next boundary of any kind. In RECLASS
  the boundary is still sent when it lies before the block start. None is
  placed inside an open block (the block end serves instead);
* retune: a commit that retunes a lane in ACQUIRE, RUN or RECLASS gets an end
  boundary at b = w + 1, where w is ``cap_sch_wr_seq`` in the first cycle in
  which the commit is seen. It is sent as soon as no boundary of the lane is
  pending and no command of the lane is open. If a boundary pending at or
  after w + 1 locks first, or tkd_cap refuses w + 1, the end is sent at the
  ``cap_sch_wr_seq`` + 1 of the send. A lane in RUN that still waits to
  RESUME after a decision sends RESUME first, and its end still lies at
  w + 1, because the writer has passed the block end. A lane in DECIDE is
  paused and stops there (Decisions of the built design);
* overflow: tkd_cap places the boundary after the last intact sample;
* AXI error: as a retune, followed by a failure restart (section AXI
  errors).

A boundary is locked in the cycle in which tkd_cap reports its flagged
sample popped from the ring (``cap_sch_boundary``). A commit that is
pending in that cycle (``reg_sch_pending`` high) is taken (``sch_reg_take``),
and tkd_sch switches the lane's settings outputs so that they are stable
before the flagged sample reaches tkd_tim. tkd_reg raises
``reg_sch_pending`` in the cycle after it accepts a commit, so a commit
accepted in the lock cycle is not yet seen and waits for the next boundary.
A lane without a demodulated stream (OFF, TUNE, CAPTURE, ANALYSE, ADMIT,
BACKOFF) raises ``sch_reg_take`` in the cycle after ``reg_sch_pending``
rises, two cycles after the commit was accepted.

Epochs and draining
-------------------

Each lane has an epoch that tkd_sch advances at every tuning, acquisition
restart and lane reset. It is driven in two views. The current epoch goes to
tkd_ddc with each tuning commit and to every cyclic job, and cyclic results
are compared with it. The demodulator view goes to tkd_cap with RESTART and
RESET (tkd_cap tags the samples it delivers with it and reports it on
``cap_sch_epoch``, and tkd_sch ignores lane pulses of a stale epoch), and to
tkd_tim, tkd_car, tkd_cum, tkd_llr and tkd_dma, each of which drops tokens of
another epoch. Cumulant
results are compared with the demodulator view. The two views differ only
while a lane drains.

When a retune, an overflow or an AXI error ends a burst, the flagged last
sample is still on its way through tkd_tim and tkd_car. The demodulator
view therefore advances only after tkd_cap has reported the lane drained
(``cap_sch_drained``) and the record token of that burst has left tkd_llr,
which tkd_sch sees on the beat stream to tkd_dma (KIND = RECORD with the
lane's old epoch). Until then the lane is in DRAIN, its packer is
flushed by the in-band boundary, and the record is complete. A failure found
before admission or at a block end (reject) has no samples in flight, so
both views advance at once.

A lane reset cannot wait for in-band flags. In the cycle the reset starts
(the first cycle with ``reg_sch_lane_reset`` high), tkd_sch sends tkd_llr a
close token for the lane (``sch_llr_close_valid``) that is exempt from the
epoch check, and both epoch views show the new epoch from the next cycle. A
symbol of the old epoch at tkd_llr in the cycle of the close token is
therefore still taken. tkd_llr treats it
like a boundary. It pads and sends the partial group and sends a record
token, which tkd_dma discards for a lane in reset.

Records
-------

For every burst tkd_sch sends tkd_dma one set of record fields
(``sch_dma_rec``): lane, epoch, burst number, timestamp T0 + D x FIRST_SEQ,
FIRST_SEQ, SAMPLE_COUNT, rate, offset, class, dcode and the flags
ACQUISITION, REJECT and ERROR. A flag TOKEN tells tkd_dma whether a record
token from tkd_llr will follow for the same lane, epoch and burst. Bursts
that never reached the demodulator (a failure before admission) have no
token, and tkd_dma writes their record with zero symbols. The fields of a
burst are sent when its end is known, at the lock of its boundary or at the
decision for a block end. An end burst may wait for the token of the burst
before it (section Bounded waits).

The acquisition burst starts at the capture start c of the capture whose
rate is taken (the confirming capture when there was one) and ends at the
block end e, so its record has FIRST_SEQ = c, SAMPLE_COUNT = e - c and
the timestamp T0 + D x c. The samples from the end of the capture to the
anchor are counted although they were never stored. Every later burst of the
epoch starts where the previous one ended.

A burst cut by an overflow in ACQUIRE, RECLASS or RUN ends where tkd_cap ends
it, so SAMPLE_COUNT covers only the samples delivered to tkd_tim. tkd_cap
drops the overflowing word and ends the burst at a boundary that is pending
at or before ``wr_top``, and otherwise at ``wr_top``. tkd_sch has no
``wr_top`` port, so it forms the value from ``cap_sch_wr_seq`` w of the
cycle before the overflow pulse, which is the cycle of the overflowing
write:

.. code-block:: none

   wr_top = a + ((w - a) & ~7) - 8

Here a is the anchor, from which tkd_cap fills its words of eight samples.
The record is sent at the lock of that end in DRAIN, so the fields still come
before the token.

A commit boundary b that tkd_sch still holds unlocked at the overflow, with
b at or before ``wr_top``, is either the end that tkd_cap kept or a boundary
that tkd_cap had already read, in which case the end is ``wr_top``. tkd_sch
cannot tell the two apart at the lock of b, so it holds the record of the
burst that ends at b. A second lock shows that b had been read. The held
record then goes out with ERROR clear, and the record of the samples from b
to ``wr_top`` follows with ERROR set. When the lane drains without a second
lock, b was the end, and the held record goes out with ERROR set. The held
fields reach tkd_dma after their token, which its join allows for one token
of a lane.

Bounded waits
-------------

Two waits depend on other units and are bounded by constants of
``tkd_sch_defs.vh``:

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Wait
     - Bound
     - Reason for the value
   * - DRAIN, including the token wait of a paused lane before its RESET
     - 2^22 cycles from entry (``SCH_DRAIN_LIMIT_W``)
     - a full ring of 32,768 samples read at one slot per 64 cycles takes
       2^21 cycles
   * - refused RING
     - 1,024 refusals in a row (``SCH_RING_TRIES_W``), about 36,000 cycles
     - the old ring of another lane can be held while its capture stream
       feeds a cyclic job, which lasts up to SCH_CYC_BUDGET cycles (16,384
       by default)

When the DRAIN bound expires with a record token still owed after the cycle
of the expiry, tkd_sch first sends tkd_llr a close token for the lane
(``sch_llr_close_valid``), in a cycle without the close token of a lane
reset. A record token that leaves tkd_llr in the cycle of the expiry is
counted, so no close follows the last owed token. Such a close would make
tkd_llr send the record token of an empty burst, for which tkd_dma holds no
fields. tkd_llr closes the burst it
holds and sends its record token, which tkd_dma joins with the fields it
holds, so no fields of the old epoch are left in the join FIFO. tkd_sch waits
for that token for up to 512 cycles (``SCH_CLOSE_WAIT_W``). It then sends
tkd_cap a RESET with the current epoch, both epoch views become equal, the
slots are released and the lane reports a failed attempt and an expiry
(``sch_reg_event`` bits 4 and 6, CNT_RETRY and CNT_EXPIRE). It goes on as at
the end of a drain, so a retune tunes, a disable turns the lane off and a
failure restarts from BACKOFF with the failure count raised.

A close completes only the burst that tkd_llr holds. So that a second open
burst does not leave fields without a token in tkd_dma, the fields of a
burst that ends at an end boundary are held in tkd_sch while a record token
of an earlier burst of the lane is owed, and they go out once that token has
left tkd_llr. When the drain expires with fields held, they go out with
TOKEN clear and ERROR set after the wait for the close's record token and
before the RESET, and tkd_dma writes that record with zero symbols. Commit
boundaries lie at least 1,024 lane samples apart, so in operation only an
end boundary placed right after a commit boundary finds a token owed. The
fields of commit bursts whose tokens stop coming while the lane is still in
RUN are not covered, because they are sent at their locks.

When the RING bound expires, the attempt fails without a record. Both views
advance, the failure count is raised, bits 4 and 6 of ``sch_reg_event`` pulse
and the lane waits in BACKOFF with x = c, where it takes a pending bank. Right
after a tuning ``cap_sch_wr_seq`` still counts the old lane sequence, so
BACKOFF then sends RING again as soon as c' is formed instead of checking for
a late restart. A longer refusal, from a ring that overlaps another lane's
ring or from a larger cyclic budget, costs a failed attempt each time the
bound expires.

Ports
-----

Per-lane buses are packed with lane 0 in the least significant field.

.. list-table::
   :header-rows: 1
   :widths: 28 6 22 44

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - clock and asynchronous reset
   * - ``reg_sch_lane_reset``
     - in
     - TKD_LANES
     - lane soft reset, level, held by tkd_reg until ``sch_reg_reset_done``
   * - ``reg_sch_pending``
     - in
     - TKD_LANES
     - a pending bank exists
   * - ``reg_sch_retune``
     - in
     - TKD_LANES
     - the pending bank changes a retuning field
   * - ``reg_sch_pend_enable``, ``_auto``, ``_clen``, ``_centre``,
       ``_bandwidth``, ``_ring_base``, ``_ring_quota``, ``_weight``,
       ``_ncode``, ``_gain``
     - in
     - TKD_LANES x field
     - pending bank fields MODE, CENTRE, BANDWIDTH, RING, WEIGHT.LANE,
       BLOCK.NCODE, GAIN
   * - ``reg_sch_cfg_cyc_quantum``, ``_cum_quantum``, ``_cyc_budget``,
       ``_cum_budget``, ``_backoff_base``, ``_backoff_cap``,
       ``_anchor_spacing``, ``_retry_period``, ``_handover``,
       ``_max_burst``, ``_settle``, ``_tree_select``
     - in
     - field
     - SCH_* registers and TREE_CTRL.SELECT
   * - ``reg_sch_cfg_rate_threshold``
     - in
     - 16
     - CYC_THRESHOLD.RATE, latched at the cyclic job handshake for the
       confirm level
   * - ``reg_psd_fcode``
     - in
     - 3
     - PSD_CTRL.FCODE, latched with the floor at tuning for ``sch_cum_fcode``
   * - ``reg_psd_enable``
     - in
     - 1
     - PSD_CTRL.ENABLE, while low a fixed lane does not wait for
       ``psd_floor_valid``
   * - ``sch_reg_take``
     - out
     - TKD_LANES
     - one-cycle pulse, the pending bank is taken
   * - ``sch_reg_status``
     - out
     - TKD_LANES x 32
     - STATUS fields at their register positions, REFUSE bits zero, with
       ANALYSIS in bits 30:28
   * - ``sch_reg_rate``, ``sch_reg_offset``
     - out
     - TKD_LANES x 32
     - RATE and OFFSET
   * - ``sch_reg_snr``
     - out
     - TKD_LANES x 16
     - SNR of the last record token of the lane
   * - ``sch_reg_event``
     - out
     - TKD_LANES x 7
     - pulses, bit 0 LOCK, 1 RESTART, 2 CLASS, 3 RECLASS, 4 failed attempt
       (CNT_RETRY), 5 admission refusal (CNT_REFUSE, EVENT.ADMISSION), 6
       expired wait (CNT_EXPIRE, EVENT.EXPIRED)
   * - ``sch_reg_claim``
     - out
     - TKD_DET_MAX x 4
     - per detection entry, bit 0 claimed and bits 3:1 the lane
   * - ``sch_reg_reset_done``
     - out
     - TKD_LANES
     - one-cycle pulse, the lane has left reset
   * - ``sch_reg_tree_busy``
     - out
     - 2
     - decision tree banks held by a lane
   * - ``psd_det_*``, ``psd_floor*``
     - in
     - as tkd_psd
     - published detection table, floor, and ``psd_floor_valid``, for which
       a fixed lane waits before it tunes while ``reg_psd_enable`` is high
   * - ``sch_ddc_*``
     - out
     - as tkd_ddc
     - commit, enable, NCO word, dcode, gain, front epoch
   * - ``ddc_sch_adc_count``
     - in
     - TKD_TS_W
     - ADC beat count for T0
   * - ``sch_cap_cmd_valid``, ``sch_cap_cmd_*``
     - out
     - as tkd_cap
     - one lane command per cycle (RESTART, DEMOD, BND, BLOCK, RESUME, END,
       RESET, RING) with lane, epoch, index, anchor, CLEN, kind, base and
       quota, and the tuning epoch with RESTART
   * - ``cap_sch_cmd_done``, ``cap_sch_cmd_accept``
     - in
     - 1, 1
     - answer to BND, BLOCK and RING one cycle after the command
   * - ``sch_cap_ana_start``, ``sch_cap_ana_lane``, ``sch_cap_ana_abort``,
       ``cap_sch_ana_busy``
     - out, out, out, in
     - 1, TKD_LANE_W, 1, 1
     - capture stream to tkd_cyc. The start is high in the cycle of the
       cyclic job handshake and the abort with ``sch_cyc_abort``.
       ``sch_cyc_job_valid`` is held low while ``cap_sch_ana_busy`` is high
   * - ``cap_sch_epoch``, ``cap_sch_drained``
     - in
     - TKD_LANES x TKD_EPOCH_W, TKD_LANES
     - lane epoch in tkd_cap, lane stopped with its prefetch FIFO empty
   * - ``cap_sch_wr_seq``
     - in
     - TKD_LANES x TKD_SEQ_W
     - next lane sample index to be written
   * - ``cap_sch_backlog``
     - in
     - TKD_LANES x 16
     - samples written and not yet popped
   * - ``cap_sch_capture_done``, ``cap_sch_boundary``, ``cap_sch_overflow``
     - in
     - TKD_LANES each
     - one-cycle pulses per lane
   * - ``sch_cyc_job_valid``, ``cyc_sch_job_ready``
     - out, in
     - 1, 1
     - cyclic job handshake
   * - ``sch_cyc_job``
     - out
     - lane, epoch, clen, dcode, bandwidth
     - cyclic job parameters
   * - ``sch_cyc_abort``
     - out
     - 1
     - abort the running cyclic job
   * - ``cyc_sch_valid``, ``cyc_sch_result``
     - in
     - 1, TKD_CYR_W
     - cyclic result
   * - ``sch_cum_job_valid``, ``cum_sch_job_ready``
     - out, in
     - 1, 1
     - cumulant job handshake
   * - ``sch_cum_job``
     - out
     - lane, epoch, tree bank
     - cumulant job parameters
   * - ``sch_cum_abort``
     - out
     - 1
     - abort the running cumulant job
   * - ``sch_cum_epoch``, ``sch_cum_floor``, ``sch_cum_fcode``
     - out
     - TKD_LANES x (TKD_EPOCH_W, 12, 3)
     - demodulator epoch, floor (Q6.6 log2) and its period code, latched at
       tuning
   * - ``sch_cum_gain``, ``sch_cum_dcode``, ``sch_cum_rate``,
       ``sch_cum_ncode``
     - out
     - TKD_LANES x (16, TKD_DCODE_W, 32, 2)
     - lane gain G, decimation, rate word and NCODE in force
   * - ``cum_sch_block_done``
     - in
     - TKD_LANES
     - the block's moments are complete
   * - ``cum_sch_valid``, ``cum_sch_result``
     - in
     - 1, TKD_CMR_W
     - cumulant result
   * - ``sch_tim_*``
     - out
     - as tkd_tim
     - calendar writes, replay, demodulator epoch, rot, rate, recip, bank
   * - ``sch_car_*``
     - out
     - as tkd_car
     - demodulator epoch, class, gain, bank
   * - ``sch_llr_epoch``, ``sch_llr_noise``
     - out
     - TKD_LANES x (TKD_EPOCH_W, 22)
     - demodulator epoch, and the NOISE of the committed decision with the
       mantissa in bits 15:0 and the unsigned exponent in bits 21:16
       (``TKD_CMR_NOISE_*``), changed when the decision is committed, before
       tkd_cap resumes the lane
   * - ``sch_llr_close_valid``, ``sch_llr_close_lane``
     - out
     - 1, TKD_LANE_W
     - close token of a lane reset or of an expired drain
   * - ``llr_sch_req_valid``, ``llr_sch_req``
     - in
     - 1, TKD_RQ_W
     - reclassification request
   * - ``llr_dma_valid``, ``llr_dma_beat``
     - in
     - 1, TKD_LB_W
     - beat stream, observed for record tokens
   * - ``sch_dma_rec_valid``, ``sch_dma_rec``
     - out
     - 1, TKD_DR_W
     - record fields of one burst, ``TKD_DR_*`` of ``tkd_dma_defs.vh``
   * - ``sch_dma_epoch``
     - out
     - TKD_LANES x TKD_EPOCH_W
     - demodulator epoch
   * - ``dma_sch_idle``, ``dma_sch_error``
     - in
     - TKD_LANES each
     - nothing of the lane outstanding, AXI error pulse
   * - ``dma_sch_error_epoch``
     - in
     - TKD_LANES x TKD_EPOCH_W
     - epoch of the transaction of the error pulse
   * - ``sch_recip_req``, ``sch_recip_x``, ``sch_recip_tag``
     - out
     - 1, 24, TKD_LANE_W
     - request port of tkd_recip_share, the tag is the lane
   * - ``recip_sch_ack``, ``recip_sch_valid``, ``recip_sch_tag``,
       ``recip_sch_zero``, ``recip_sch_mant``, ``recip_sch_exp``
     - in
     - 1, 1, TKD_LANE_W, 1, 16, 6
     - acknowledge and result of tkd_recip_share, valid already decoded for
       the tkd_sch port

Timing and structure
--------------------

The per-lane state machines (``tkd_sch_lane``) are eight instances. The
two step machines, ``tkd_sch_lane_ctl`` and ``tkd_sch_lane_run``, hand the
lane to each other at the grant and at the end of the drain, and each
drives a few register groups that are kept in modules of their own:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``tkd_sch_lane_ctl``
     - the steps from OFF to the grant and after the stream (TUNE, CAPTURE,
       ANALYSE, ADMIT, BACKOFF, OFF and RESET), the epochs, the failure
       count and the index operands
   * - ``tkd_sch_lane_bank``
     - the bank in force, taken at the steps and boundary locks that take a
       commit, the claimed entry and the centre of the next tuning
   * - ``tkd_sch_lane_outcome``
     - the rate word, offset, roll-off bank and hint of the rate taken,
       STATUS.ANALYSIS and 1/rate
   * - ``tkd_sch_lane_tune``
     - the lane gain of an auto lane, the tkd_ddc tuning word, decimation
       and gain, the floor and FCODE latched at the tuning, and T0
   * - ``tkd_sch_lane_confirm``
     - the cyclic results of the lane, the confirm level compare, the
       bounds of the first rate and the result of the confirming capture
   * - ``tkd_sch_lane_ring``
     - the ring known to tkd_cap and the refused RING count
   * - ``tkd_sch_lane_run``
     - the steps from the grant to the end of the drain (the acquisition
       block, DECIDE, RUN, RECLASS, DRAIN and the bounded waits), the
       boundaries and blocks sent to tkd_cap and the record tokens owed
   * - ``tkd_sch_lane_class``
     - the class, carrier gain and noise level in force and the SNR of the
       last record token
   * - ``tkd_sch_lane_burst``
     - the first sample of the open burst and its boundary at the maximum
       burst length
   * - ``tkd_sch_lane_stop``
     - the stop point of a retune or an AXI error, the end index, the
       boundary in flight and the RESUME delay after a block end
   * - ``tkd_sch_lane_record``
     - the record fields of every burst and the burst number
   * - ``tkd_sch_lane_ovf``
     - the end of a burst cut by an overflow and its held record
   * - ``tkd_sch_lane_wait``
     - the DRAIN bound, the close token of an expired wait and the wait for
       its record token
   * - ``tkd_sch_lane_calc``
     - the decimation code of the bandwidth, 1/W from M and E, the readiness
       of the shared index results, the placement compares of
       ``tkd_sch_place`` and the word arithmetic of ``wr_top``

``tkd_sch_lane_run`` owns the command port to tkd_cap from the grant until
its drain ends, and reports in the same cycle each event that changes a
register of the attempt control (an epoch step, a bank take, a failure
index, the slot release and the step that follows the stream). The
sample index arithmetic (A, R, G, c', the acquisition block start, the
block length and the reject distance) is one shared pipeline
(``tkd_sch_idx``) that visits one lane per cycle, so every lane's results
are refreshed once per eight cycles. A lane operand bit marks the confirming
capture, for which the pipeline forms G = 0. The products PERIOD x RW[w] and
SETTLE.COUNT x recip are formed in one pipeline stage of two 16 x 17 and one
16 x 16 multipliers instead of a shift-and-add, and N x recip is a shift. A
lane uses the results only after 20 cycles without a change of its operands,
which covers one sweep and the six pipeline stages.

Each scheduler (``tkd_sch_job``) is a tkd_drr with a job register. The job
word is latched at the grant and held until the handshake. A job whose lane
is restarted before the handshake is still handed over and aborted in the
next cycle, so the handshake is never withdrawn. The budget timer starts at
the handshake.

The allocator (``tkd_sch_alloc``) derives the 127 class flags from the
registered slot map, registers the maximal free classes, picks the level and
the lowest residue, and grants in the third cycle. It serves one request at
a time, lowest lane first. A repack runs the same search over a scratch
map, the largest classes first and lanes in increasing order within a size,
in three cycles per lane. The scratch map and the new classes are taken
over in the cycle in which the slot counter is 62, and the whole calendar is
rewritten from slot 0 in the following period. A release of a lane that
takes part, or the requesting lane leaving ADMIT, abandons the repack, and
the request is searched again. Commands to tkd_cap, record fields and reciprocal
requests are picked by lowest lane number among the lanes that hold one, one
a cycle, instead of leaving through FIFOs. A lane holds at most one of each.
``sch_recip_req`` is driven by a flip-flop of its own, loaded with the OR
of the next request state of every lane, because its output delay of 0.85
of the period leaves no time for a gate after the clock tree. In the layout
the flip-flops that launch ``sch_tim_replay``, ``sch_recip_req`` and
``sch_cyc_job_valid`` take their clock near the root of the tree
(``syn/port_clock.tcl``).
Calendar entries are kept in a shadow with a dirty bit per slot, and slot s
is written when the slot counter is s.

``make synth TOP=tkd_sch`` gave a worst slack of +145 ps at 2.222 ns in
the slow corner before placement, with a cell area of 16,069 um2, on the RTL
before the bounded waits, the overflow end and the lane split. The critical
path then ran from ``psd_det_count`` through the claim search.

Bound checker
-------------

``dv/checkers/tkd_sch_chk.sv`` binds ``tkd_sch_chk`` and
``tkd_sch_error_record_chk`` to ``tkd_sch``, ``tkd_sch_alloc_chk`` to
``tkd_sch_alloc`` and ``tkd_sch_rate_chk`` to every ``tkd_sch_lane``. Every property is a concurrent
assertion with the reset as disable condition. The phase of each lane is
rebuilt from the commands and the lane pulses of tkd_cap.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Assertion
     - Fails when
   * - ``a_restart``
     - RESTART comes for a lane that was started and has not drained since
       END, RESET, an accepted end boundary or an overflow. A drain reported
       in the cycle of the overflow counts, as does a drain in the cycle of
       another lane's command.
   * - ``a_demod``, ``a_end``
     - DEMOD or END comes for a lane without a capture, after DEMOD, or
       while the lane is stopping
   * - ``a_resume``
     - RESUME comes for a lane that is not paused at a boundary
   * - ``a_bnd_one``
     - BND comes while an accepted boundary of the lane has not popped
   * - ``a_cyc_hold``, ``a_cum_hold``
     - a job is withdrawn or its word changes before the handshake
   * - ``a_cyc_one``, ``a_cum_one``
     - a job is offered while one runs
   * - ``a_cyc_abort``, ``a_cum_abort``
     - an abort comes without a running job
   * - ``a_ana_start``, ``a_ana_abort``
     - the capture stream starts outside the cyclic handshake, or its abort
       differs from ``sch_cyc_abort``
   * - ``a_ana_restart``, ``a_ana_epoch``
     - the capture stream of a lane starts in the cycle of its RESTART or
       RESET, or for a job whose epoch is not the lane's epoch in tkd_cap
   * - ``a_close``
     - a close token comes outside the first cycle of a lane reset, and not
       for a lane whose drain expired
   * - ``a_slots_max``, ``a_slots_total``
     - more than 56 slots are reserved, or the map and the total differ
   * - ``a_slots_disjoint``, ``a_slots_map``
     - two granted lanes hold the same slot, or the map is not the union of
       the granted classes
   * - ``a_slots_count``, ``a_slots_keep``
     - a lane's class does not hold its slot count, or a granted lane loses
       or changes its count without a release
   * - ``a_error_fields``
     - record fields of a lane leave tkd_sch after the epoch step that
       follows an AXI error of the lane, with the epoch of that error,
       outside a lane reset
   * - ``a_rate_confirmed``
     - a lane's rate or offset changes to a value other than zero without
       STATUS.ANALYSIS CONFIRMED, or to a rate outside the tolerance of the
       first rate
   * - ``a_rate_certain``
     - a rate is taken without a confirming capture, and the cyclic result
       two cycles before is not the lane's or its QUAL is below the confirm
       level of its job

Decisions of the built design
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Rule
   * - Turning a lane off
     - A commit that clears ENABLE stops the lane as the state table says,
       and then tkd_sch sends tkd_cap a RESET with the next epoch before the
       lane enters OFF. tkd_cap frees an active ring only at RESET or at a
       RESTART onto a pending ring, so without it the region of a disabled
       lane would stay held in tkd_cap and its release would never reach
       tkd_reg.
   * - Stopping a paused lane
     - A reject, a short or aborted decision, and a retune or AXI error seen
       in DECIDE end the attempt at the pause. tkd_sch waits until the
       record token of the burst has left tkd_llr and then sends RESET with
       the new epoch, because tkd_cap takes no END after DEMOD and a paused
       lane never drains by itself. Both views advance with the RESET.
   * - Ring after a RESET
     - tkd_cap drops the active ring at RESET, so tkd_sch sends RING again
       before the next RESTART. A refused RING is sent again after 32 cycles,
       up to the bound of the section Bounded waits.
   * - Overflow before DEMOD
     - No END is sent, because tkd_cap has already stopped the lane and
       reports it drained with the overflow.
   * - Retune before DEMOD
     - In CAPTURE, ANALYSE and ADMIT up to the grant the retuning commit is
       taken at once and the lane is stopped with END. Between the cyclic
       result and ADMIT only commits that do not retune are taken, and a
       retune waits a few cycles and is handled as in ADMIT. From the grant
       to DEMOD (ADMIT with ADMITTED set until the anchor has been written,
       then BLOCK and DEMOD) a commit without a retune is taken at once and a
       retune waits. After DEMOD it ends the acquisition stream as a retune
       in ACQUIRE.
   * - Retune in ACQUIRE, RUN or RECLASS
     - The end boundary of the section Blocks, boundaries and commits is
       sent, the commit is taken at its lock, and the lane drains. A retune
       in ACQUIRE gives the acquisition record ACQUISITION set and ERROR
       clear. A retune in RECLASS abandons the open block, which tkd_cum drops
       at the epoch change.
   * - Retune in DRAIN
     - A retuning commit is not taken at the lock of an overflow end in
       DRAIN. It stays pending until the drain ends, and BACKOFF takes it and
       tunes the lane. The stop flags of the ended attempt are cleared when
       the next attempt starts.
   * - Retune in DECIDE
     - The lane is paused at the block end. The commit is taken one cycle
       after it is seen, the record of the burst that ends at the block end
       is sent with ERROR clear, and the lane stops as in the first row.
   * - Retune and AXI error together
     - When an AXI error and a retuning commit end the same stream, in
       either order, the lane goes on as for the retune. The record fields
       that tkd_sch sends for the burst keep ERROR. It tunes to the new
       bank after the drain, or turns off for a disable, and no failed
       attempt is counted, because the tuning clears the failure count in
       any case. An error on a write of that stream that is answered after
       the drain carries the old epoch and is ignored (section AXI errors).
   * - Item cancelled at its grant
     - A cancel of a lane's cyclic or cumulant item in the cycle of its DRR
       grant dooms the job like a cancel after the grant, so the job is
       handed over and aborted and ``sch_cap_ana_start`` stays low for it.
       Every way out of ANALYSE cancels the item, and RESTART and RESET come
       later, so no capture stream starts for a ring that a RESTART has
       replaced (``a_ana_restart``, ``a_ana_epoch``).
   * - Failure index x
     - For an overflow x is ``cap_sch_wr_seq`` in the cycle of the overflow
       pulse. For a late result and an AXI error it is ``cap_sch_wr_seq`` in
       the cycle the failure is seen. A cumulant ABORT uses the anchor, a
       SHORT block counts as a reject.
   * - Stale results
     - A result of another epoch is ignored and is not a failure. Every
       epoch advance aborts the lane's job, so only aborted jobs return
       stale results.
   * - Late restart
     - RESTART is sent when ``cap_sch_wr_seq`` is at most 64 samples before
       c'. If c' has already been written the capture starts at
       ``cap_sch_wr_seq`` + 64.
   * - Epochs at a drain
     - The current view advances when the drain starts and the demodulator
       view follows when it ends. A retune then advances both once more.
   * - Claims
     - An entry is claimed while an enabled auto lane past TUNE is tuned
       within half the entry's width (rounded down) of its centre,
       recomputed every cycle from the published table.
       Requests are served one at a time, lowest lane first, about eight
       cycles each.
   * - Reclassification refused
     - A refused BLOCK drops the request and the lane stays in RUN. A
       refused block end BND ends the burst like an AXI error.
   * - Records
     - A failure before admission without an AXI error (section AXI
       errors) gives FIRST_SEQ = c, SAMPLE_COUNT = 0,
       RATE = 0, OFFSET = 0, ACQUISITION and ERROR set and TOKEN clear,
       with c the start of the last capture of the attempt (the confirming
       capture when there was one). The first capture of a confirmed or
       refused pair has no record of its own. CLASS is the class in force
       during the burst. The class in force is cleared when a drain ends or
       expires, so the failure and acquisition records of the attempts
       after an overflow carry CLASS 0, and STATUS.CLASS reads 0 until the
       next decision. Burst numbers restart at zero with every demodulator
       epoch, as in tkd_llr.
   * - Resume after a decision
     - RESUME is sent no earlier than 512 cycles after the lock of the block
       end, so that tkd_car has the fine offset of an APSK block ready
       before the next sample of the lane. The decision itself is committed
       when the result arrives.
   * - Overflow while paused
     - A lane that overflows while still paused after a decision sends the
       new burst with zero samples and TOKEN clear.
   * - Reset held across its end
     - A lane reset starts on the rising edge of ``reg_sch_lane_reset``, and
       again when the level is still high in the cycle after
       ``sch_reg_reset_done`` (a new CTRL.RESET write in the cycle the last
       reset ended).
   * - Events
     - RESTART pulses at every RESTART except the first capture after a
       tuning and a confirming capture. LOCK pulses at the first class of every acquisition.
       The expiry bit pulses with the failed attempt at the end of an
       expired DRAIN or RING wait.
   * - T0
     - ``ddc_sch_adc_count`` in the cycle after the ``sch_ddc_commit``
       pulse.
   * - Status
     - STATUS.EPOCH shows the current view. ``sch_cum_gain`` is the lane
       gain G in force (section Lane gain).
   * - Rate agreement
     - The bounds r1 - (r1 >> 11) and r1 + (r1 >> 11) are registered at the
       first result, and r2 is compared with them in the cycle after its
       result. A first rate at the confirm level registers the bounds 0
       and 2^32 - 1 and takes the same path, so it also reaches RATE two
       cycles after its result. An overflow in that cycle fails the attempt as in ANALYSE.
       STATUS is registered once more than RATE, so ANALYSIS shows CONFIRMED
       one cycle after RATE changes.
   * - Merged carriers
     - A lane tuned to a detection that covers two adjacent carriers
       normally gets status BANDWIDTH or LOW_QUALITY, or a first rate that
       the confirming capture does not repeat. Each attempt is then a
       failure before admission. Software sees STATUS.ANALYSIS at 2, 1 or 6
       and STATE BACKOFF, one record with ACQUISITION and ERROR set and
       RATE zero per attempt, CNT_RETRY counting, and EVENT.RESTART at
       every retry (an interrupt when enabled). The lane keeps its claim
       and retries with the growing backoff until software retunes it. The
       record flag MERGED is unrelated, it marks records joined by tkd_dma.

Reset
-----

``rst_n`` puts every lane in OFF with epoch 0, clears the deficits, pointers,
slot map and calendar shadow, and the slot counter, which must run in step
with the slot counter of tkd_tim. A lane reset (``reg_sch_lane_reset``)
moves the lane to RESET as described under epochs, releases its slots,
capture ring and claim, clears its failure count and deficit, and keeps its
epoch counting. The lane leaves RESET when ``dma_sch_idle`` is high and no
job of it runs, with a one-cycle ``sch_reg_reset_done``.
