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
``rtl/include/tkd_pipe_defs.vh``. Symbols arrive at up to one token per cycle
and at most one symbol per two cycles summed over all lanes, so the demapper
delivers up to three LLRs per cycle (64QAM).

Demapper
--------

Symbols with the ACQ flag, MARK tokens and symbols of class NONE or REJECT
produce no LLRs. For every other symbol y' (Q2.14) and every bit b of its
class, with the point tables of the tkd_car page:

::

   D(i)    = s_re(i)^2 + s_im(i)^2 - 2 (y'_re s_re(i) + y'_im s_im(i))   exact
   delta   = min of D(i) over labels with bit b set
           - min of D(i) over labels with bit b clear                     exact
   d16     = sat(rnd(delta, 16), 16)                                      Q4.12
   llr     = clamp(rnd(d16 S, 16), -31, 31)                               6 bits

A positive LLR favours a zero bit. The value -32 is never produced. The bits
of a symbol leave in label order, b0 (the most significant label bit) first.
S is the lane's 16-bit unsigned scale. With S = 16 g / N0, the LLR is g times
the max-log LLR in natural units, where N0 is the complex noise variance at
unit symbol energy and g = ``llr_gain`` / 16.

Scale and M2M4 estimate
-----------------------

The symbols of a burst that produce LLRs are cut into windows of 1,024,
counted from the first symbol of the burst. Over each window the unit sums,
per symbol:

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

kappa is the mean of ``|s|^4`` over the unit-energy class: 1 for BPSK, QPSK and 8PSK, 1.32 for
16QAM and 1.381 for 64QAM (K = 16384, 24824 and 26469). For the APSK classes
K is ``reg_llr_k16`` and ``reg_llr_k32``, which software computes from the
radii it writes as round(2^14 / (2 - kappa)) with kappa = sum of n r^4 / M
over the rings.

The noise N and the signal Sg become the scale and the SNR:

::

   e     = bitlen(N) - 16, m = N >> e (or N << -e)        16-bit mantissa
   (M, E)= tkd_recip(m)                                   M 2^-E close to 1/m
   S     = usat(trn(llr_gain M, E + e - 24), 16)          left shift when negative

In real terms S = 16 g / N0 with N0 = N 2^-24, saturated to 16 bits. For a
normalized m, tkd_recip returns M = floor(2^31 / m) with E = 31, except
M = 2^15 with E = 30 for m = 2^15.

The new scale applies from the 32nd symbol after the last symbol of the
window, which leaves at least 64 cycles for the sequence above. Before the
first window of a burst has closed, the scale comes from the noise estimate
that tkd_cum returned with the class (``sch_llr_noise``, block floating
point, value = mant x 2^(exp - 32)) by the same steps from the reciprocal
on, with m = mant and e = exp - 8.

The record SNR is the SNR of the last complete window of the burst:

::

   snr   = rnd((L(Sg) - L(N)) 771, 6)                     Q8.8 dB, signed

where L is the Q.6 log2 of the tkd_psd page. A burst with no complete window
takes the SNR from the class decision noise, snr = rnd((2048 - L(mant) -
64 exp) 771, 6), and sets the SHORT flag.

Packing
-------

Each lane has a 384-bit group register. LLR j of a group (j = 0 .. 63, in
stream order) occupies bits 6j+5 to 6j. Beat 0 holds group bits 127 to 0,
beat 1 bits 255 to 128, beat 2 bits 383 to 256. When the 64th LLR enters,
the three beats are queued in order with BEAT = 0, 1, 2 and KIND = DATA.

Burst boundaries
----------------

A symbol token with BOUNDARY closes the burst after its own LLRs. The unit
then:

1. pads a partial group (n LLRs, 0 < n < 64) with zero LLRs and queues its
   three beats. A group that is empty is not sent.
2. queues one beat with KIND = RECORD and the record token below.
3. restarts the window, the monitor and the group for the next burst.

================ ======= ======================================================
Field            Width   Value
================ ======= ======================================================
BURST            16      burst number of the lane, zero at the epoch start,
                         plus one per boundary, wrapping
FIRST            32      symbol index of the burst's first symbol in the epoch
COUNT            32      symbols in the burst (MARK tokens not counted)
SNR              16      record SNR above, zero for an acquisition burst
CLS              4       class of the burst (NONE for acquisition)
PAD              6       zero LLRs added to the last group (0 when none)
FLAG             4       ACQ, SNR_LOW (SNR below ``reg_llr_snr_low``),
                         RECLASS (a request was raised), SHORT
================ ======= ======================================================

The record token is joined with the fields from tkd_sch by tkd_dma, by lane
and burst number. A token of a new epoch discards a partial group of the old
epoch without sending it.

A close token (``sch_llr_close_valid`` with its lane) acts as a BOUNDARY on
the lane whatever the epoch. It pads and sends the partial group, sends a
record token with the lane's current (old) epoch and restarts the window, the
monitor and the group. tkd_sch advances ``sch_llr_epoch`` of the lane in the
same cycle. A close token and a symbol token of the same lane in one cycle
are taken symbol first.

Beat queue
----------

Beats leave at most one per cycle, in the order they were queued, through a
32-beat FIFO. Average traffic is below 0.15 beats per cycle. A full FIFO is a
design error and is checked by an assertion, because three beats per group
and one record per boundary cannot fill it at the specified symbol rate.

Quality monitor
---------------

The monitor runs on symbols of class BPSK to 64QAM without the ACQ flag,
outside a block (from a BLOCK token up to the boundary it does nothing). It
works on windows of 256 symbols counted from the first symbol of the burst,
and the first window of a burst is not judged, so the loops can settle.

Over a window it keeps:

::

   E     = sum of rnd((y'_re - d_re)^2 + (y'_im - d_im)^2, 14)   Q.14
   cnt(i)= number of decisions with label i                      9 bits each

At the end of a window it raises a request when either holds:

* error: E > rnd(256 N0q Te, 4), where N0q = usat(trn(mant, 18 - exp), 16)
  is the class decision noise in Q.14 (a left shift when 18 - exp < 0) and
  Te is ``reg_llr_err_th`` (U4.4, default 2.0). The reason is ERROR.
* points: the number of labels with cnt(i) >= 128 / M is at most M / 2.
  The reason is POINTS. This catches a step from 8PSK to QPSK or from QPSK to
  BPSK, where the transmitted points coincide with points of the larger
  constellation and the error level does not change. At Es/N0 = 10 dB an
  8PSK slicer on QPSK puts on average about 6 of the 256 decisions on each
  unused point (Gaussian tail across the 22.5 degree boundary), against the
  threshold of 16, and about 58 on each used point.

A request carries the SEQ of the last symbol of the window, the lane, the
epoch and the reason. After a request the monitor is silent until the next
boundary. A change that happens inside window w is judged at the end of
window w + 1 at the latest, which is within 512 symbols.

Pipeline
--------

The demapper evaluates D for up to 32 points per symbol (64QAM is separable
into 8 levels per axis) at up to half a symbol per cycle, then a minimum tree
per bit, the difference, the scaling multiply and the clamp: 12 stages. The M2M4 and scale sequence runs once per
window per lane on a shared sequential datapath with ``isqrt`` at one result
bit per cycle. The latency from a symbol token to its last beat in the FIFO
is fixed at 16 cycles plus the FIFO wait.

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
``reg_llr_gain``          in  TKD_LANES x 8                llr_gain of the active bank, latched at the boundary
``sch_llr_close_valid``   in  1                            close the lane's burst (lane reset)
``sch_llr_close_lane``    in  TKD_LANE_W                   its lane
``reg_llr_err_th``        in  8                            Te, latched at the boundary
``reg_llr_snr_low``       in  16                           SNR_LOW threshold, Q8.8 dB
``reg_llr_k16``           in  16                           K for 16APSK
``reg_llr_k32``           in  16                           K for 32APSK
``llr_dma_valid``         out 1                            beat valid
``llr_dma_beat``          out TKD_LB_W                     beat token
``llr_sch_req_valid``     out 1                            reclassification request
``llr_sch_req``           out TKD_RQ_W                     request fields
``llr_recip_*``           out                              request port of the shared reciprocal
========================= === ============================ =========================================

Reset
-----

``rst_n`` clears the context epochs (to an invalid value), the beat FIFO, the
monitor states and the sequence state. Group registers and sums are loaded
at the first token of an epoch.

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

Open numbers
------------

The run above covers six rates per class with one timing and carrier offset
each. It does not cover the roll-off 0.05 and 0.1 banks or lane levels away
from the nominal RMS of 0.25.
