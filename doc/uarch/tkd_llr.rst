tkd_llr
=======

tkd_llr turns each symbol token from tkd_car into 6-bit log-likelihood ratios
with a max-log demapper for the lane's class, scales them by the inverse of a
running M2M4 noise estimate, and packs them densely, 64 LLRs to three 128-bit
beats, into one beat stream towards tkd_dma. At every burst boundary it
flushes the lane's partial group, closes the burst's SNR and counts and puts
a record token into the same stream. A decision-quality monitor watches the
error level and the use of the constellation points and asks tkd_sch for a
reclassification when the modulation appears to have changed.

Arithmetic follows the conventions of the tkd_tim page. The symbol token, the
beat token, the record token and the request are defined in
``rtl/include/tkd_pipe_defs.vh``. One token is taken per cycle. The demapper
is fully pipelined at one symbol per cycle, so symbols of different lanes may
arrive in consecutive cycles, and the average of half a symbol per cycle
gives up to three LLRs per cycle (64QAM).

Lane contexts
-------------

A token whose epoch differs from ``sch_llr_epoch`` of its lane in the cycle
it is presented is dropped without any effect. The first token of a lane
whose context holds another epoch, or no epoch after reset or a close, starts
the context of the new epoch: the partial group of the old epoch is discarded
without being sent, and the symbol index and the burst number restart at
zero.

A burst starts with the first token of an epoch and with the first token
after a boundary, whatever its kind. That token latches the lane settings
for the whole burst:

=================== ===================================================
Setting             Source
=================== ===================================================
LLR gain g          ``reg_llr_gain`` of the lane, U4.4
decision noise      ``sch_llr_noise`` of the lane, mant in bits 15:0 and
                    exp (unsigned) in bits 21:16, value mant x 2^(exp - 32)
Te                  ``reg_llr_err_th``, U4.4
SNR_LOW threshold   ``reg_llr_snr_low``, signed Q8.8 dB
K16, K32            ``reg_llr_k16``, ``reg_llr_k32``
=================== ===================================================

The ring radii (``reg_llr_r16``, ``reg_llr_r32``) are latched, as in
tkd_car, by the first token of an epoch and by every token with the BLOCK
flag, and apply from that token on.

A symbol is a token without MARK. It advances the lane's symbol index. An
LLR symbol is a symbol without ACQ whose class is BPSK to 64QAM. Only LLR
symbols produce LLRs and enter the windows below. A burst that has no LLR
symbol is an acquisition burst.

Demapper
--------

For every LLR symbol y' (Q2.14) and every bit b of its class, with the point
tables of the tkd_car page:

::

   D(i)    = s_re(i)^2 + s_im(i)^2 - 2 (y'_re s_re(i) + y'_im s_im(i))   exact
   delta   = min of D(i) over labels with bit b set
           - min of D(i) over labels with bit b clear                     exact
   d16     = sat(rnd(delta, 16), 16)                                      Q4.12
   llr     = clamp(rnd(d16 S, 16), -31, 31)                               6 bits

A positive LLR favours a zero bit, and the value -32 is never produced. The
bits of a symbol leave in label order, b0 (the most significant label bit)
first. S is the lane's 16-bit unsigned scale. With S = 16 g / N0, the LLR is
g times the max-log LLR in natural units, where N0 is the complex noise
variance at unit symbol energy.

The APSK points are formed from the latched radii as on the tkd_car page,
with the unit-vector table round(32767 cos) and round(32767 sin).
For 64QAM, D separates into an I and a Q part, and each bit difference is
taken over the eight levels of its own axis, which gives the same delta as
the search over all 64 points.

Scale and M2M4 estimate
-----------------------

The LLR symbols of a burst are cut into windows of 1,024, counted from the
first LLR symbol of the burst. Over each window the unit sums, per symbol:

::

   q     = usat(rnd(y'_re^2 + y'_im^2, 14), 16)           |y'|^2, U2.14
   M2s   = sum of q                                       exact, 26 bits
   M4s   = sum of q^2                                     exact, 42 bits

At the end of a complete window:

::

   Dx    = 2 M2s^2 - 2^10 M4s                             exact, units 2^-48
   S2    = max(0, trn(Dx K, 14))                          K = round(2^14 / (2 - kappa))
   Sg    = isqrt(S2)                                      floor of the square root,
                                                          units 2^-24
   N     = max(1, M2s - Sg)                               units 2^-24

kappa is the mean of ``|s|^4`` over the unit-energy class. K is chosen by the
class of the last LLR symbol of the window:

======================== ===================
Class                    K
======================== ===================
BPSK, QPSK, 8PSK         16384
16QAM                    24824
64QAM                    26469
16APSK                   latched K16
32APSK                   latched K32
======================== ===================

Software computes K16 and K32 from the radii it writes as round(2^14 /
(2 - kappa)) with kappa = sum of n r^4 / M over the rings.

The noise N and the signal Sg become the scale and the SNR:

::

   e     = bitlen(N) - 16, m = N >> e (or N << -e)        16-bit mantissa
   (M, E)= tkd_recip(m)                                   M 2^-E close to 1/m
   S     = usat(trn(g16 M, E + e - 24), 16)               left shift when negative
   snr   = rnd((L(Sg) - L(N)) 771, 6)                     Q8.8 dB, signed

Here g16 is the latched ``reg_llr_gain`` value (16 g), L is the Q.6 log2 of
the tkd_psd page with L(0) = 0, and tkd_recip is the reciprocal of the
tkd_common page. In real terms S = 16 g / N0 with N0 = N 2^-24, saturated to
16 bits.

The scale and SNR of window w take effect at the first LLR symbol of window
w + 2 of the same burst, which is scaled with them. A burst that ends before
that symbol never uses them. From the start of a burst until the first such
switch, the scale and SNR come from the latched decision noise by the same
steps from the reciprocal on, with m = mant and e = exp - 8:

::

   S     = usat(trn(g16 M, E + exp - 32), 16)             65535 when mant = 0
   snr   = rnd((2048 - L(mant) - 64 exp) 771, 6)

The record SNR is the SNR in force at the last symbol of the burst. SHORT is
set when it still comes from the decision noise, that is when no window
result took effect in the burst.

Packing
-------

Each lane has a 384-bit group register. LLR j of a group (j = 0 .. 63, in
stream order) occupies bits 6j+5 to 6j. Beat 0 holds group bits 127 to 0,
beat 1 bits 255 to 128 and beat 2 bits 383 to 256. When the 64th LLR enters,
the three beats are queued in order with BEAT = 0, 1, 2 and KIND = DATA. A
symbol may straddle two groups.

Burst boundaries
----------------

A token with BOUNDARY closes the burst after its own LLRs. The unit then:

1. pads a partial group (n LLRs, 0 < n < 64) with zero LLRs and queues its
   three beats. A group that is empty is not sent.
2. queues one beat with KIND = RECORD, BEAT = 0 and the record token below
   in data bits 109 to 0. Data bits 127 to 110 are zero.
3. restarts the M2M4 windows and the group for the next burst. The windows
   of the quality monitor run on.

================ ======= ======================================================
Field            Width   Value
================ ======= ======================================================
BURST            16      burst number of the lane, zero at the epoch start,
                         plus one per boundary, wrapping
FIRST            32      symbol index of the burst's first symbol in the epoch
COUNT            32      symbols in the burst (MARK tokens not counted)
SNR              16      record SNR above, zero for an acquisition burst
CLS              4       class of the last LLR symbol, NONE for an
                         acquisition burst
PAD              6       zero LLRs added to the last group (0 when none)
FLAG             4       ACQ (acquisition burst), SNR_LOW (SNR below the
                         latched threshold), RECLASS (a request was raised in
                         the burst), SHORT
================ ======= ======================================================

SNR_LOW and SHORT are clear for an acquisition burst. The record token is
joined with the fields from tkd_sch by tkd_dma, by lane and burst number.

Close token
-----------

A close token (``sch_llr_close_valid`` with its lane) acts as a boundary on
the lane whatever the epoch. If the lane has a context, it pads and sends the
partial group, sends a record token with the context epoch and the burst as
it stands (COUNT 0 and ACQ right after a boundary), and then clears the
context, so that the next token of the lane starts a new epoch. A lane
without a context sends nothing. ``sch_llr_epoch`` of the lane shows the new
epoch from the cycle after the close, so a symbol token of the lane in the
cycle of the close is still taken, ahead of the close, and every later token
of the old epoch is dropped.

Tokens and closes pass through an input queue of eight entries in the order
they arrive, a token before a close of the same cycle, and leave it one per
cycle. The queue grows only in a cycle that brings both a token and a close,
and it shrinks in every cycle that brings neither. tkd_car sends at most one
token per cycle, and tkd_sch sends at most one close per cycle and one per
lane reset. Eight closes in consecutive cycles beside a token in each of them
therefore fill the queue to exactly eight entries, and the next close of a
lane needs a new lane reset. Tokens average at most one per two cycles, so
the queue drains again. An overflow is a design error and is checked by an
assertion.

Beat queue
----------

Items (a group of three beats or a record beat) enter a queue of 48 items
in token order and leave as beats, at most one per cycle. Beats of different
lanes therefore follow the order in which their tokens were taken. A token
can queue up to three items (a completed group, a padded group and a
record), so the queue is held in three ``tkd_ram_1r1w`` banks of 16 items,
item n in bank n mod 3. Two items are read ahead of the beat output, so the
groups of a busy queue leave without gaps, and a run of records can leave
gaps of up to two cycles between beats.

A token queues at most three items and seven beats, and the queue leaves
one beat per cycle. It therefore grows only when boundaries or closes crowd
together. Eight lanes that reach a boundary in consecutive cycles, each
completing a group and leaving a partial one, queue 24 items (56 beats)
within eight cycles, and eight closes that follow queue two items each. At
the specified average of three LLRs per cycle, groups complete at most once
per 21 cycles over all lanes, so the queue drains between such crowds. An
overflow is a design error and is checked by an assertion.

The unit test ``llr_queue_worst`` drives both crowds back to back beside a
token in every cycle and reaches 8 of the 8 input entries and 28 of the 48
items (``make -C dv/unit/llr run``).

Quality monitor
---------------

The monitor runs on LLR symbols outside a block and works on windows of 256
monitored symbols. The first token of an epoch restarts it, and so does every
token from a BLOCK flag up to the boundary that closes the block, so the
windows are counted from the first LLR symbol after a class decision. Other
boundaries neither close a window nor restart the count. A window can
therefore hold symbols of several bursts, and it is judged with the latched
settings of the burst in which it ends.

After a restart the first window is not judged, so that the loops can
settle. This holds for every class. The start check of tkd_car corrects the
lock of a 16APSK or 32APSK lane at symbol 256 after the decision (tkd_car
page, APSK start check), before the first judged window.

Over a window it keeps:

::

   E     = sum of rnd((y'_re - d_re)^2 + (y'_im - d_im)^2, 14)   Q.14
   cnt(i)= number of decisions with label i                      9 bits each

where d is the point of the decision label DEC of the token, in the table of
the token's class. The counts are kept for labels 0 to 7 by the value of DEC,
whatever the class. The class of a lane changes only at a decision, which
follows a block and so restarts the monitor. A token stream that changes the
class elsewhere leaves the sums and counts of the window as they are. At the
end of a judged window the monitor raises a request when either holds:

* error: E > 16 N0f Te, which is rnd(256 N0f Te, 4), where
  N0f = max(N0q, 32) and N0q = usat(trn(mant, 18 - exp), 16) is the latched
  decision noise in Q.14 (a left shift when 18 - exp < 0). Te is the latched
  error threshold (U4.4, register default 2.0). The reason is ERROR.
* points, for QPSK and 8PSK only: the number of labels with
  cnt(i) >= 128 / M is at most M / 2. The reason is POINTS. This catches a
  step from 8PSK to QPSK or from QPSK to BPSK, where the transmitted points
  coincide with points of the larger constellation and the error level does
  not change. At Es/N0 = 10 dB an 8PSK slicer on QPSK puts on average about
  6 of the 256 decisions on each unused point, against the threshold of 16,
  and about 58 on each used point. The larger classes have no step down onto
  their own points, so no counts are kept for them.

The floor of 32 (2^-9, an Es/N0 of 27.1 dB) is needed because at high SNR
the error of a steady carrier is set by the implementation, not by the
decision noise. The worst loss in the soft-output accuracy table below
(0.41 dB at 20 dB) corresponds to an implementation noise of about
-29.7 dB, and Q.14 truncates a decision noise below 2^-14 (42.1 dB) to zero.
Without the floor the threshold falls below that error or to zero, and a
steady carrier is reclassified at the end of its first judged window. A
change of class still gives a mean error far above the floor (about 0.29 for
8PSK points on a QPSK slicer), and the steps onto a subset of the points are
caught by the point rule.

For 16APSK and 32APSK the monitor also checks that the symbols sit on their
points. At 16 dB the error rule cannot see a lane whose phase loop turns
through the outer points, because the outer points are so close together
that a symbol at an arbitrary phase lies hardly further from its nearest
point than the noise puts it. For every symbol on the outer ring (labels 0
to 15 of 32APSK, and the labels of 16APSK whose bits 3 and 2 are not both
set) the monitor tests whether it lies within atan(1/8) of its decision
point d:

::

   dot   = y'_re d_re + y'_im d_im                       exact
   cross = y'_im d_re - y'_re d_im                       exact
   near  = (8 cross - dot < 0) and (8 cross + dot > 0)

It counts the outer-ring symbols n_out and those near n_near over blocks of
eight windows (2,048 symbols), counted from the restart like the windows,
and clears both at every block end. At the end of a judged window that ends
a block from the third block on (windows 23, 31 and so on after the
restart), it raises a request when the class of the last symbol is 16APSK or
32APSK and

::

   64 n_near < F n_out                  F = 38 for 16APSK, 45 for 32APSK

The reason is POINTS. The first two blocks are left out so that the start
check and the pull-in of the phase loop are over before the first judgment.
The fractions lie between the
fraction of a turning lane (0.633 of the symbols for 32APSK and 0.475 for
16APSK when the phase is uniform over the spacing) and that of a locked
lane at 15 dB. A lane that goes off its points after symbol 2,048 and stays
off them is requested at the end of the next block at the latest, that is
within 4,096 symbols, and a lane that is off them from the decision on at
symbol 6,144.

When the error rule holds beside a point rule the reason is ERROR. A request
carries the SEQ of the last symbol of the window, the lane, the epoch and the
reason. The window after a request is not judged. This matters only when
tkd_sch places no block for the request, because a block restarts the
monitor.

A change inside a window w after the first is therefore judged at the end
of window w + 1 at the latest, and a change inside the first window at the
end of the second. Every change of class is judged within 512 symbols,
whatever the burst length and the class.

Pipeline
--------

=========== ==================================================================
Cycle       Step
=========== ==================================================================
t           token on the port, epoch check, input queue
t + 1       context step (indices, windows, latches)
t + 2       demapper input, reciprocal request at a burst start
t + 3       ring products, symbol power, decision point index
t + 4       coordinate values of the class, q
t + 5       products of the symbol parts and of each coordinate value with
            the two bytes of each coordinate value, q^2, M2M4 sums, decision
            error per axis
t + 6       whole products, those of every point selected, those of the
            decision point selected, error magnitudes
t + 7       energy and correlation per point, squared errors, dot and cross
t + 8       low half of the distances D, monitor error, near test and window
            step
t + 9       high half of the distances D
t + 10      halves of the first tree compares
t + 11      to t + 14, one tree level per cycle: join and select, halves of
            the next compares
t + 15      last tree select, low half of the bit differences
t + 16      high half of the bit differences, scale read
t + 17      d16, multiply by the scale
t + 18      rounding and clamp, record fields
t + 19      packer, items into the queue
t + 20      queue read, data two cycles later into the read-ahead buffer
=========== ==================================================================

The cycles hold when the input queue is empty. A beat reaches
``llr_dma_beat`` 24 cycles after its token when both queues are empty. The
scale from the decision noise is written at the end of cycle t + 15 of the
first token of a burst, in time for that token and after the last token of
the previous burst has read its scale and SNR.

Each coordinate product is formed as two products with the high (signed)
and the low (unsigned) byte of the coordinate value, 16 x 8 bits each,
because the whole 16 x 16 products left less than a fifth of the period as
slack. The next cycle adds the two halves and then selects the products of every
point, so that no stage has a wide select in front of a 32-bit add. The lane
scale is read one cycle before d16 is ready and is registered, so that its
select and the product with d16 are in different stages. The decision error
of each axis lies within +-65535, so its magnitude is squared in a 16 x 16
multiply. D is exact over the whole input range and needs 35 bits, and the
bit differences need 36. Every add,
subtract and compare of these widths is split at bit 18: the distance and
the bit difference take the low half with its borrow in one cycle and the
high half in the next, and a tree compare takes the high half (less and
equal) and the low half (less) in one cycle, while the next cycle joins them
into the select of the pair and starts the compares of the next level.

The window sequence runs once per window on a sequential engine shared by
the lanes. It forms M2s^2, Dx and Dx K least significant bit first, one bit
per cycle, then the square root at one result bit per cycle, and takes about
105 cycles. The engine serves the waiting lanes lowest first, so a window
result is ready within eight jobs, well before the 1,024 symbols (at least
2,048 cycles) after which it is used. The reciprocal is a ``tkd_recip`` of
the unit's own, because a burst start needs its result at a fixed latency.
A window job uses it in a cycle without a burst start.

Ports
-----

========================= === ============================ =========================================
Port                      Dir Width                        Meaning
========================= === ============================ =========================================
``clk``                   in  1                            clock
``rst_n``                 in  1                            asynchronous reset, active low
``car_sym_valid``         in  1                            symbol token valid
``car_sym_token``         in  TKD_SY_W                     symbol token
``sch_llr_epoch``         in  TKD_LANES x TKD_EPOCH_W      current epoch per lane
``sch_llr_noise``         in  TKD_LANES x 22               class decision noise, mant and exp
``sch_llr_close_valid``   in  1                            close the lane's burst (lane reset)
``sch_llr_close_lane``    in  TKD_LANE_W                   its lane
``reg_llr_gain``          in  TKD_LANES x 8                LLR gain of the active bank
``reg_llr_err_th``        in  8                            Te
``reg_llr_snr_low``       in  16                           SNR_LOW threshold, Q8.8 dB
``reg_llr_k16``           in  16                           K for 16APSK
``reg_llr_k32``           in  16                           K for 32APSK
``reg_llr_r16``           in  TKD_LANES x 2 x 16           16APSK radii r1, r2 of the active bank
``reg_llr_r32``           in  TKD_LANES x 3 x 16           32APSK radii r1, r2, r3 of the active bank
``llr_dma_valid``         out 1                            beat valid
``llr_dma_beat``          out TKD_LB_W                     beat token
``llr_sch_req_valid``     out 1                            reclassification request
``llr_sch_req``           out TKD_RQ_W                     request fields
========================= === ============================ =========================================

The levels are sampled at the latch points above, never in between.
``sch_llr_noise`` must hold the committed value when the first token after
a class decision arrives, which the pause at the decision boundary ensures.

Reset
-----

``rst_n`` clears the lane contexts (no epoch), the input queue, the fill
counts, the beat queue, the window job engine and the monitor states.
Group registers, sums and scales are loaded at the first token of an epoch
or burst and need no reset.

Soft-output accuracy
--------------------

The MER of the pre-slicer symbols that the demapper takes was measured with
the integer rendering of tkd_tim and tkd_car in the prototype
(``make -C dv/model/py mer``). Each run has 12,000 symbols at Es/N0 = 20 dB,
2,500 symbols of CMA (shift 12), a commit with a tap gain of one over the
RMS of the last 1,024 CMA outputs (the tkd_cum gain without its noise
correction), 2,500 symbols
of decision-directed settling (LMS shift 10, KPC 556, KIC 59), the Gardner
gains of the tkd_tim table, a random timing offset and a carrier offset of up
to 0.02 cycles per lane sample, of which all but 1e-5 of the rate is removed
by the front rotator. The ideal receiver filters before it samples, at the
exact instants, and is measured on the same symbols of the same run. These
are prototype figures, not hardware results.

====== ===== ===== ========== ========== =========
Class  sps   alpha ideal (dB) fixed (dB) loss (dB)
====== ===== ===== ========== ========== =========
32APSK 2.40  0.20  20.12      19.77      0.35
32APSK 2.70  0.35  19.94      19.87      0.07
32APSK 3.10  0.25  20.08      20.00      0.08
32APSK 4.00  0.20  19.92      19.84      0.07
32APSK 5.30  0.35  20.02      19.91      0.11
32APSK 2.25  0.20  20.07      19.67      0.41
64QAM  2.40  0.20  19.97      19.72      0.25
64QAM  2.70  0.35  20.07      19.96      0.10
64QAM  3.10  0.25  20.09      19.95      0.14
64QAM  4.00  0.20  19.90      19.82      0.08
64QAM  5.30  0.35  19.98      19.85      0.13
64QAM  2.25  0.20  19.95      19.60      0.35
====== ===== ===== ========== ========== =========

The target of 0.25 dB is met from 2.7 samples per symbol up and missed at
the smallest oversampling the decimation rule allows at roll-off 0.2
(2.4 samples per symbol) and at 2.25 (D = 4 above about 42 Msym/s). The
cause is the cubic Farrow. Its own signal to interpolation error on the lane
signal (``make -C dv/model/py farrow``, floating point) is:

===== ===== =========== ===================
sps   alpha cubic (dB)  six-point (dB)
===== ===== =========== ===================
2.10  0.05  30.5        40.5
2.25  0.20  31.7        42.1
2.40  0.20  33.7        45.1
2.70  0.35  35.8        47.8
3.10  0.25  41.0        56.5
===== ===== =========== ===================

At 20 dB an error 33.7 dB down costs 0.18 dB on its own. A six-point
(quintic Lagrange) Farrow would meet the target at every rate. It needs two
more history samples and two more multiply and add pairs per Horner chain.
The requirement names a cubic resampler, so the change is left open.

Synthesis
---------

The flow of ``make synth TOP=tkd_llr`` (stock synthesis, then timing of the
netlist at the slow corner before placement, ideal clock, no wires) gives:

=========================== =============================================
Result                      Value
=========================== =============================================
cells, cell area            260,493 cells (27 regfile macros), 39,291 um2
worst setup slack           398 ps at 2,222 ps
worst path                  lane scale select and the d16 times S product
=========================== =============================================

Placement, wires and clock skew are not included, so the slack is an upper
bound. The run was made on the RTL before the coordinate products were split
and the scale read was moved a stage ahead. It has two more paths with less
than a fifth of the period as slack: the coordinate products (438 ps) and
the ring products in ``tkd_point_values`` (439 ps), a 16 x 16 product of a
radius and a constant. The RTL as it stands has not been synthesized.

The demapper holds 115 multipliers, 102 of them 16 x 8 in the product
stage, and the scale stage six more (16-bit signed by 16-bit unsigned).

Open numbers
------------

The run above covers six rates per class with one timing and carrier offset
each. It does not cover the roll-off 0.05 and 0.1 banks or lane levels away
from the nominal RMS of 0.25.

The error rule assumes that the error of a steady carrier stays below
Te N0f. A lane whose timing loop runs with the gains of too low a roll-off
bank does not, because the timing jitter adds an in-phase error. The 40 dB
BPSK lane at D = 64 of ``top_eight_auto`` did so with bank 0 and raised
ERROR after every decision, and with the bank floor of tkd_cyc it gets bank
3 and raises none.

The fractions F of the lock rule were set from the block model. Over the
judged blocks of ``demod_apsk_off_points`` (``make -C dv/unit/demod run
TESTS=demod_apsk_off_points``, seeds 1 to 3, measured with the slicer of the
sent constellation), the fraction near their point is:

========================== ============= =============
Lane                       16APSK        32APSK
========================== ============= =============
locked, 16 dB              0.769 - 0.801 0.820 - 0.857
locked, 15 dB              0.708 - 0.741 0.758 - 0.811
turning, 16 dB             0.449 - 0.503 0.610 - 0.656
F / 64                     0.594         0.703
========================== ============= =============

The 32APSK margin is small on both sides (0.047 below the worst turning
block, 0.055 above the worst locked block at 15 dB), because the zone of
atan(1/8) covers 0.633 of the outer spacing. A lane that is held off by
exactly one outer point keeps its outer ring on its points and is not caught
by the lock rule. A lane that is off its points only within the first 4,096
symbols after the decision, as after a wrong sector of the start check, is
not judged.
