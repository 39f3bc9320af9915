tkd_car
=======

tkd_car turns the T/2 samples of every lane into symbols with a 12-tap
fractionally spaced equalizer, a phase derotator driven by a second-order
decision-directed loop, and a slicer for the lane's class. It sends every
pre-slicer symbol with its decision to tkd_llr and tkd_cum on one token
stream. While a lane acquires, the equalizer adapts blind with CMA and the
phase loop is off. After the first class commit the equalizer adapts with
decision-directed LMS and the phase loop runs. During a cumulant block both
hold, and at the block start the unit computes the noise gain of the held taps
for tkd_cum. For the APSK classes it also measures the residual carrier
offset over the block, because the cyclic unit gives no usable offset for
them.

Arithmetic follows the conventions of the tkd_tim page. The symbol token is
defined in ``rtl/include/tkd_pipe_defs.vh`` (fields ``TKD_SY_*``). One
T/2 token is accepted per cycle, and at most one symbol token leaves per
cycle. Each lane has a context of under 4,096 bits in flip-flops, and two
tokens of one lane may arrive in consecutive cycles.

Lane modes
----------

============ ============================ ===================== ==============
Mode         Equalizer                    Phase loop            Symbol flag
============ ============================ ===================== ==============
ACQ          CMA                          off, theta = 0        ACQ set
RUN          decision-directed LMS        running               ACQ clear
HOLD         held                         omega only            as before
============ ============================ ===================== ==============

A lane enters ACQ with the start state at the first token of a new epoch
(``sch_car_epoch``, tokens of other epochs are dropped). A token with the
BLOCK flag moves ACQ or RUN into HOLD. A token with the BOUNDARY flag makes
the lane latch ``sch_car_cls``, the step shifts and the loop gains for the
next token on. The boundary that ends a block (the lane is in HOLD) is the
class decision, and there the lane also:

* scales the taps by ``sch_car_gain``, the signal gain that tkd_cum returns
  with the class, as f(n) = sat(rnd(f(n) gain, 14), 16) and F(n) = f(n) 2^16;
* clears phi and the phi history, and sets omega to zero, or to the offset
  estimate of the block (below) for an APSK class;
* enters RUN for a class of BPSK to 64QAM, or ACQ for NONE and REJECT.

Any other boundary (maximum burst length, a software commit) changes nothing
but the latched settings, so timing, taps and phase stay locked.

The start state is: all taps zero except f5 = 4.0, phase and omega zero,
class NONE, symbol count zero, T/2 history zero.

Equalizer
---------

T/2 samples z(t) are numbered per epoch from zero, as in tkd_tim, and
z(t) of negative index is zero. The output for symbol k is formed when z(2k+5)
arrives, so that with the start taps y(k) = 4 z(2k):

::

   y(k) = sat(rnd(sum over n = 0 .. 11 of f(n) z(2k+5-n), 13), 16)   Q2.14

The taps are held as 32-bit Q4.28 values F(n) per part, and the filter uses
f(n) = trn(F(n), 16) in Q4.12. Complex products are formed exactly (Q5.27)
and the twelve are summed exactly before the rounding.

Tap updates take effect 16 symbols late. The taps used for y(k) are the start
taps plus every update from the errors of symbols 0 to k-16, applied in
symbol order. An update from the error err(j) of symbol j is:

::

   p(n)  = err(j) conj(z(2j+5-n))                         Q3.29, exact
   F(n)  = sat(F(n) + rnd(p(n), s + 1), 32)               per part

where s is ``cma_shift`` in ACQ and ``lms_shift`` in RUN, both latched at the
boundary (register defaults 12 and 10). The errors are:

::

   CMA:  q     = rnd(y_re(j)^2 + y_im(j)^2, 14)
         w     = sat(16384 - q, 16)
         err   = sat(rnd(y(j) w, 14), 16)                 per part
   LMS:  d     = constellation point of the decision, Q2.14
         err   = rot(d - y'(j), +theta(j))                rotation as in tkd_tim,
                                                          with the sign of s negated

Here y'(j) is the derotated symbol and theta(j) the phase used for it. The
difference d - y' is saturated to 16 bits before the rotation.

Noise gain of the held taps
---------------------------

The noise at the filter output of tkd_tim is correlated at T/2 spacing with
the coefficients a(l) = sum over i of g(i) g(i + 2l), taken over the integer
taps of the lane's bank. The constant table holds ``A(l) = rnd(a(l), 14)``
for l = 0 .. 11 and every bank. At the first symbol of a block, tkd_car
forms from the held taps:

::

   S(l)  = sum over m = 0 .. 11-l of
           (f_re(m) f_re(m+l) + f_im(m) f_im(m+l))        exact
   G     = A(0) S(0) + 2 sum over l = 1 .. 11 of A(l) S(l) exact
   e     = max(0, bitlen(G) - 16)
   mant  = G >> e,  exp = e                               G x 2^-40 is the gain

G times 2^-40 is the factor by which the equalizer and the filter bank raise
white noise of unit density per lane sample, not counting the factor W that
the Farrow adds, which tkd_cum applies. The result goes to tkd_cum on the
``car_cum_eqg`` port with the lane and epoch. It is computed sequentially in
at most 64 cycles, well before the block ends.

Derotation and phase loop
-------------------------

The phase loop holds a 32-bit phase phi (cycles times 2^32) and a 32-bit
signed frequency omega (cycles per symbol times 2^36). Symbol k is derotated
by theta(k) = phi(k - 15), which is zero in ACQ and for the first 15
symbols after a class decision:

::

   y'(k)  = y(k) exp(-j 2 pi theta(k) / 2^32)             table and rounding as
                                                          the tkd_tim rotator
   e(k)   = sat(rnd(y'_im(k) d_re(k) - y'_re(k) d_im(k), 14), 16)
   phi(k+1)   = phi(k) + rnd(omega(k), 4) + KPC e(k)      mod 2^32
   omega(k+1) = sat(omega(k) + KIC e(k), 32)

Both errors of symbol j are discarded (no tap update, and e(j) = 0) when j
is one of the 16 symbols before the first symbol of a block, or lies between
the first symbol of a block and the boundary that ends it. The updates of the
16 symbols before the block are still pending when the BLOCK token arrives
and are dropped then. The phase error is also zero in ACQ and for the first
symbol after a class decision. With this rule the taps and omega are
constant over a block, and phi only advances by omega, and the error of symbol j first acts on symbol j + 16
for both the taps and the phase. The pipeline from the arrival of z(2j+5) to
an update that the equalizer and the derotator can use must fit within 31
cycles, because z(2j+37) arrives at least 32 cycles later.

KPC and KIC are 16-bit unsigned registers latched at the boundary. The phase
detector gain is one per radian for a unit-energy constellation. The delay of
16 symbols costs about 12 degrees of phase margin at the crossover of about
0.013 rad per symbol. The defaults
give BnT = 0.005 at damping 0.707 from the loop equations
Kp = 4 zeta theta_n and Ki = 4 theta_n^2 with theta_n = BnT / (zeta + 1/(4 zeta)):

======= ======== ===================================================
Gain    Default  Meaning
======= ======== ===================================================
KPC     556      Kp = 0.0133 rad per rad, KPC = Kp 2^18 / (2 pi)
KIC     59       Ki = 8.9e-5 rad per rad, KIC = Ki 2^22 / (2 pi)
======= ======== ===================================================

The residual offset left by the cyclic estimate for the PSK and QAM classes
is given on the tkd_cyc page. It must lie inside the pull-in range of this
loop.

Slicers
-------

Each class has a table of M points s(i) in Q2.14 at unit mean energy,
indexed by the bit label i (b0 is the most significant bit). The decision is
the index of the least

::

   D(i) = s_re(i)^2 + s_im(i)^2 - 2 (y'_re s_re(i) + y'_im s_im(i))

with ties going to the lowest index. Any structure (regions, separable
per-axis search for QAM) is allowed if it gives the same index for every
input. tkd_llr uses the same tables.

======== ====================================================================
Class    Points and labels
======== ====================================================================
BPSK     label 0 at +1, label 1 at -1
QPSK     (+-1 +- j)/sqrt(2), b0 set for negative I, b1 set for negative Q
8PSK     point at angle 2 pi m/8 carries label m XOR (m >> 1)
16QAM    I and Q levels (2i - 3)/sqrt(10) for i = 0..3, two bits per axis,
         I bits first, level i carries Gray code i XOR (i >> 1)
64QAM    levels (2i - 7)/sqrt(42) for i = 0..7, three bits per axis, as 16QAM
16APSK   4 inner points at 45 + 90 m degrees with labels 1100, 1101, 1111,
         1110; 12 outer points at 15 + 30 m degrees with labels 0000, 0001,
         0101, 0111, 0011, 1011, 1001, 1000, 1010, 0010, 0110, 0100
32APSK   4 inner points at 45 + 90 m degrees with labels 11100, 11101,
         11111, 11110; 12 middle points at 15 + 30 m degrees with labels 1
         followed by the 16APSK outer sequence; 16 outer points at
         22.5 m degrees with labels m XOR (m >> 1) (b0 clear)
======== ====================================================================

The fixed coordinates are round(16384 x) of the values above, with
1/sqrt(2) as 11585. The labelling is this project's own, Gray within each
ring. APSK points are r U(angle), where r is the ring radius and U a unit
vector from a constant table of round(32767 cos) and round(32767 sin) for
the multiples of 15 and 22.5 degrees:

::

   s_re = sat(rnd(r Ucos, 15), 16),  s_im = sat(rnd(r Usin, 15), 16)

Ring radii are Q2.14 values of the lane's active bank at unit mean energy,
two for 16APSK (r1, r2) and three for 32APSK (r1, r2, r3). Each lane latches
them at the first symbol of every block and at the start of the epoch.
Software must write radii that give unit mean energy.

APSK offset estimate
--------------------

For 16APSK and 32APSK the cyclic unit finds no line: the 12-point ring
cancels in x^2, x^4 and x^8 and the remaining x^4 line is about 44 dB down,
below the gain of an 8,192-point transform. The front rotator then uses the
coarse offset from the spectral centroid of the capture (tkd_cyc), which is
still too coarse for a decision-directed loop on 32APSK. tkd_car refines it
over every cumulant block from outer-ring symbols raised to the 12th
(16APSK) or 16th (32APSK) power. A single lag-one difference is too noisy at
these orders, so differences at lags 1, 2, 4, 8 and 16 are accumulated, and
each lag resolves the ambiguity of the next. Both ring orders are
accumulated, because the class is not known until the block ends.

::

   q(k)  = rnd(y_re(k)^2 + y_im(k)^2, 14)                 equalizer output y
   P     = (sum of q over the last complete 256-symbol window before the
           block) >> 8, windows counted from symbol 0 of the epoch
   T12   = rnd(P rnd((r1 + r2)^2, 16), 14)                16APSK gate, M = 12
   T16   = rnd(P rnd((r2 + r3)^2, 16), 14)                32APSK gate, M = 16
   a(k)  = cordic angle of y(k), 16 bits, 2^16 = one turn
   g(k)  = q(k) >= T                                      per gate
   for every block symbol k, every M and every lag L in 1, 2, 4, 8, 16
   with k - L also in the block:
       if g(k) and g(k - L):
           b = (M (a(k) - a(k - L))) mod 2^16
           A(M, L) += (c >> 4, s >> 4), (c, s) from the rotator table at
                      the phase b << 16

   at the boundary, for the committed APSK class and its M:
       w = 0
       for L = 1, 2, 4, 8, 16:
           shift both parts of A(M, L) right by the same amount until they
           fit 16 bits, and take its cordic angle v (16 bits)
           p = (M L w) >> 20, taken mod 2^16                  predicted angle
           d = v - p as a signed 16-bit value
           w = w + (d << (16 - log2 L))                       M = 16
           w = w + rnd(d 87381, log2 L), or d 87381 for L = 1 M = 12
       omega = w

The accumulators are 28 bits per
part, 20 of them per lane, held with the lagged angles and gates in a
tkd_ram_1r1w because they would take the lane context past 4,096 bits. The
CORDIC takes the vector to the right half plane (adding half a turn when I
is negative), then runs 14 iterations i = 0 .. 13, rotating by
+-atan(2^-i) toward the positive axis with the angle table
round(2^16 atan(2^-i) / (2 pi)), with 18-bit I and Q and arithmetic shifts.
87381 is round(2^20 / 12). The residual after the coarse offset must be
below 1/(2M) of the symbol rate (0.042 for 16APSK, 0.031 for 32APSK) and
below the omega range of 0.031.

Error of the estimate in cycles per symbol, from the symbol-level prototype
(``make -C dv/model/py apsk``, 200 blocks per row, residual offset uniform
within +-0.015, blind CMA scaling, no equalizer misadjustment). These are
prototype figures, not hardware results:

====== ======= ======= =============== =========
Class  Es/N0   N       95th percentile max
====== ======= ======= =============== =========
16APSK 13 dB   1,024   2.1e-2          4.2e-2
16APSK 13 dB   4,096   4.0e-4          5.2e-4
16APSK 16 dB   4,096   7.8e-5          1.4e-4
32APSK 16 dB   1,024   4.0e-4          7.7e-3
32APSK 16 dB   4,096   1.9e-4          3.4e-4
32APSK 16 dB   8,192   1.3e-4          1.8e-4
32APSK 14 dB   8,192   6.0e-4          3.2e-2
====== ======= ======= =============== =========

With N = 4,096 or more at the Es/N0 where the class is usable (16 dB for
32APSK, 13 dB for 16APSK) the error stays below 6e-4 cycles per symbol
(3.8e-3 rad), inside the lock-in range of the phase loop (about
2 zeta omega_n = 0.013 rad per symbol). Shorter blocks and 32APSK below
16 dB fail on some blocks, and the lane then relies on the monitor of
tkd_llr to ask for a new decision. The residual of +-0.015 covers the 95th
percentile of the centroid error that the tkd_cyc prototype gives with white
noise at the lane (up to 1.8e-2 of the rate at 6 dB, below 1.3e-2 from
10 dB).

Pipeline
--------

The equalizer takes eight stages (history select, products, five adder
levels, rounding), the derotator five, the slicer nine (products, two adds,
six comparison levels for up to 64 points), the phase error two and the loop
update two. The latency from a T/2 token to its symbol token is fixed at 27
cycles. The CORDIC has 16 stages and serves one symbol per cycle for the
APSK estimate.

Ports
-----

========================= === ======================== ============================================
Port                      Dir Width                    Meaning
========================= === ======================== ============================================
``clk``                   in  1                        clock
``rst_n``                 in  1                        asynchronous reset, active low
``tim_car_valid``         in  1                        T/2 token valid
``tim_car_token``         in  TKD_HS_W                 T/2 sample token
``sch_car_epoch``         in  TKD_LANES x TKD_EPOCH_W  current epoch per lane
``sch_car_cls``           in  TKD_LANES x TKD_CLS_W    class for the next burst
``sch_car_gain``          in  TKD_LANES x 16           tap gain U2.14 from the class decision
``sch_car_bank``          in  TKD_LANES x TKD_BANK_W   roll-off bank (for A(l))
``reg_car_cma_shift``     in  5                        CMA step shift
``reg_car_lms_shift``     in  5                        LMS step shift
``reg_car_kpc``           in  16                       phase loop KPC
``reg_car_kic``           in  16                       phase loop KIC
``reg_car_r16``           in  TKD_LANES x 2 x 16       16APSK radii r1, r2 of the active bank
``reg_car_r32``           in  TKD_LANES x 3 x 16       32APSK radii r1, r2, r3 of the active bank
``car_sym_valid``         out 1                        symbol token valid
``car_sym_token``         out TKD_SY_W                 symbol token
``car_cum_eqg_valid``     out 1                        noise gain valid
``car_cum_eqg_lane``      out TKD_LANE_W               its lane
``car_cum_eqg_epoch``     out TKD_EPOCH_W              its epoch
``car_cum_eqg_mant``      out TKD_EQG_MANT_W           gain mantissa
``car_cum_eqg_exp``       out TKD_EQG_EXP_W            gain exponent
========================= === ======================== ============================================

``sch_car_cls`` and ``sch_car_gain`` must hold the committed values when
the boundary token of the lane reaches tkd_car. The lane is paused at that
boundary until the decision is known, so this is met by tkd_sch.

Symbol tokens
-------------

Each T/2 token gives at most one symbol token: a symbol when it completes one,
or a MARK token when it carries BOUNDARY or BLOCK without one. BOUNDARY and
BLOCK move to the symbol token produced from the same T/2 token. The symbol
token carries y'(k), the decision label (zero in ACQ), the class in force,
and the SEQ of the T/2 token.

Reset
-----

``rst_n`` clears the context epochs (to an invalid value), the modes and the
pipeline valid bits. Taps and history are loaded at the first token of an
epoch and need no reset.

Open numbers
------------

The APSK estimate has been run only at symbol level. 8PSK below about 13 dB
and 16QAM at 6 dB get no line from tkd_cyc and start from the centroid
offset, whose error (about 1e-2 of the rate) is beyond the lock-in range of
the phase loop. Extending the estimate above to M = 8 on all symbols and
M = 4 on the QAM corner points would cover them, and is not specified yet.
