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
for tkd_cum. Over every block it also measures the phase and the residual
carrier offset of the constellation, which start the phase loop at the
decision. For the APSK classes the offset comes from a separate estimate,
because the cyclic unit gives no usable offset for them, and the phase from
the fourth power of the inner ring.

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
HOLD         held                         mean frequency only   as before
============ ============================ ===================== ==============

A token whose epoch differs from ``sch_car_epoch`` of its lane in the cycle
it is on the port is dropped without any effect. A lane enters ACQ with the
start state at the first token of a new epoch. A token with the BLOCK flag
moves ACQ or RUN into HOLD from its own symbol on, and a BLOCK token that
finds the lane already in HOLD changes nothing. The lane settings are latched
by the first token of an epoch and by the first token after a token with the
BOUNDARY flag, sampled in the cycle that token is on the port:

=================== ===========================================================
Setting             Source
=================== ===========================================================
class               ``sch_car_cls`` (NONE at the first token of an epoch)
tap gain            ``sch_car_gain``, used only at a class decision
bank                ``sch_car_bank``
step shifts         ``reg_car_cma_shift``, ``reg_car_lms_shift``
loop gains          ``reg_car_kpc``, ``reg_car_kic``
=================== ===========================================================

A boundary token that finds the lane in HOLD (after its own BLOCK flag, if
it has one) ends the block, and the first token of the lane after it is the
class decision. That token latches the settings above and, before its own
symbol is formed, the lane also:

* scales the taps by ``sch_car_gain``, the signal gain that tkd_cum returns
  with the class, as f(n) = sat(rnd(f(n) gain, 14), 16) and F(n) = f(n) 2^16;
* adds the phase and the frequency of the block to the held loop for BPSK,
  QPSK, 8PSK, 16QAM and 64QAM and loads phi and the phi history with the
  sum, adds the phase of the inner ring to the held loop and loads omega
  with the APSK offset estimate for an APSK class, or clears both for any
  other class code (all below);
* enters RUN for a class of BPSK to 64QAM, or ACQ for any other class code.

Any other boundary (maximum burst length, a software commit) changes nothing
but the latched settings, so timing, taps and phase stay locked. The symbol
of the boundary token itself belongs to the old burst and uses the old
settings.

The start state is: all taps zero except F5 = 3 x 2^28 (f5 = 3.0) in the real
part, phase and omega zero, class NONE, symbol and sample counts zero, T/2
history zero, no pending update.

Equalizer
---------

T/2 samples z(t) are numbered per epoch from zero, as in tkd_tim, counting
every token without MARK, and z(t) of negative index is zero. The STROBE flag
is not used. The output for symbol k is formed when z(2k+5)
arrives, so that with the start taps y(k) = 3 z(2k):

::

   y(k) = sat(rnd(sum over n = 0 .. 11 of f(n) z(2k+5-n), 13), 16)   Q2.14

The taps are held as 32-bit Q4.28 values F(n) per part, and the filter uses
f(n) = trn(F(n), 16) in Q4.12. Complex products are formed exactly (Q5.27)
and the twelve are summed exactly before the rounding.

The samples arrive at the level that the level shift of tkd_tim sets, an RMS
of 0.177 to 0.354 for every lane of 0.0014 to 0.71 RMS at the filter output
(tkd_tim page, Level shift). With the start taps y then has an RMS of 0.53
to 1.06. The start tap is below 4.0 because at the top of that band a centre
tap of 4.0 gives 1.41 RMS, where the corner points of 64QAM leave the Q2.14
range at about half of the carrier phases before CMA has moved the taps, and
C42 moves towards 16QAM. The decision gain asks for a centre tap of about 2.8
to 5.7, inside the range of f.
``top_lane_levels`` holds fixed lanes on steady carriers from far below the
design level (narrow carriers at unity GAIN and D = 256) to about 4 dB above
it.

Tap updates take effect 16 symbols late. The taps used for y(k) are the start
taps plus every update from the errors of symbols 0 to k-16, applied in
symbol order. An update from the error err(j) of symbol j is:

::

   p(n)  = err(j) conj(z(2j+5-n))                         Q3.29, exact
   F(n)  = sat(F(n) + rnd(p(n), s + 1), 32)               per part

where s is ``cma_shift`` in ACQ and ``lms_shift`` in RUN (register defaults
12 and 10). The mode, s and the loop gains are those in force when the update
is applied at symbol j + 16, which always has the mode of symbol j when the
update is not discarded. The errors are:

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
   x     = e + 2 s                                        s = SHIFT of the BLOCK token
   mant  = (G >> e) >> max(0, -x),  exp = max(0, x)       mant x 2^(exp - 40) is the gain

G times 2^-40 is the factor by which the equalizer and the filter bank raise
white noise of unit density per lane sample, not counting the factor W that
the Farrow adds, which tkd_cum applies. The level shift s of tkd_tim raises
the noise by 4^s, so the reported gain is G 4^s. x is negative only for
s = -1 and G below 2^17. A negative G (possible only for taps near zero)
gives mant = 0 and exp = 0. The result goes to tkd_cum on the ``car_cum_eqg``
port with the lane and epoch of the BLOCK token, using the bank latched for
the lane and the SHIFT field of the BLOCK token.

The BLOCK token that moves a lane into HOLD requests the computation once it
has passed the tap write, and its bank and shift are held with the request.
One sequential engine serves the requests, lowest lane first, and takes 55
cycles per job, so a result leaves at most about 450 cycles after its
request. The engine reads the taps of the lane when its
job starts, so the block must not end before that, which every block of
1,024 symbols or more meets.

Derotation and phase loop
-------------------------

The phase loop holds a 32-bit phase phi (cycles times 2^32), a 32-bit
signed frequency omega (cycles per symbol times 2^36) and its mean
omegam in the same units. Symbol k is derotated by theta(k) = phi(k - 15).
The decision loads phi and its history with phi0 (see the phase of the
block), so with k0 the first symbol after the decision, phi(k0) = phi0,
omega(k0) = omegam(k0) is the loaded omega, and theta(k0 + i) = phi0 for
i = 0 .. 15. theta is zero in ACQ and in a HOLD entered from ACQ, where
the loop state does not move. In RUN the loop steps as follows:

::

   y'(k)  = y(k) exp(-j 2 pi theta(k) / 2^32)             table and rounding as
                                                          the tkd_tim rotator
   e(k)   = sat(rnd(y'_im(k) d_re(k) - y'_re(k) d_im(k), 14), 16)
   phi(k+1)    = phi(k) + rnd(omega(k), 4) + KPC e(k)     mod 2^32
   omegam(k+1) = omegam(k) + ((omega(k) - omegam(k)) >> 11)
   omega(k+1)  = sat(omega(k) + KIC e(k), 32)

For an APSK class one step of the loop after the decision carries the
start correction c of the start check (below) in place of its proportional
term, as phi(k+1) = phi(k) + rnd(omega(k), 4) + c, while omega and omegam
step as usual. A lane whose decision loaded a far lag frequency takes its
start correction in the same way, and the errors of its first 256 symbols
after the decision are discarded (see the start phase of a far lane).

In a HOLD entered from RUN, phi advances at the mean alone, as
phi(k+1) = phi(k) + rnd(omegam(k), 4), and omega and omegam do not change.
The mean follows omega over about 2,048 symbols. It is used in the block
because a step to a new class pulls the loop away from the carrier for a few
hundred symbols. A step from QPSK to BPSK, for example, starts with the BPSK
points on the QPSK decision boundaries. The 45 degree pull-in that follows
moves omega by (Ki / Kp) times the phase step, about 8e-4 cycles per symbol
with the default gains, and this error decays over a few hundred symbols.
Held at omega, a block that starts inside that time turns far enough to
average C20 and C40 out, while the mean moves by the phase step over 2,048
symbols (6e-5 cycles per symbol).

Both errors of symbol j are discarded (no tap update, and e(j) = 0) when j
is one of the 16 symbols before the first symbol of a block, or lies between
the first symbol of a block and the boundary that ends it. The first symbol
of a block is the symbol of the BLOCK token, or the next symbol when the
BLOCK token completes none. The updates of the 16 symbols before the block
are still pending when the BLOCK token arrives and are dropped then. In
exact terms, the update of symbol j is applied at the token that completes
symbol j + 16 when symbol j was not in HOLD and no token with a BLOCK flag
that moved the lane into HOLD was taken after the token of symbol j, up to
and including the token of symbol j + 16. The phase error is also zero in
ACQ and for the first symbol after a class decision, which is the first
symbol completed at or after the decision token. With this rule the taps
and omega are constant over a block, phi only advances by omega, and the
error of symbol j first acts on symbol j + 16 for both the taps and the
phase. The pipeline from the arrival of z(2j+5) to
an update that the equalizer and the derotator can use must fit within 31
cycles, because z(2j+37) arrives at least 32 cycles later.

KPC and KIC are 16-bit unsigned registers, latched with the other lane
settings. The phase detector gain is one per radian for a unit-energy
constellation. The delay of 16 symbols costs about 12 degrees of phase
margin at the crossover of about 0.013 rad per symbol. The defaults give
BnT = 0.005 at damping 0.707 from the loop equations Kp = 4 zeta theta_n and
Ki = 4 theta_n^2 with theta_n = BnT / (zeta + 1/(4 zeta)):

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
two for 16APSK (r1, r2) and three for 32APSK (r1, r2, r3), read as unsigned
16-bit values as in tkd_llr. Each lane latches them from the BLOCK token
that moves it into HOLD, for that token's symbol on, and from the first
token of the epoch. Software must write radii that give unit mean energy.

Phase and frequency of the block
--------------------------------

After CMA the constellation sits at an arbitrary phase, and a square QAM
pulled in by its decision-directed detector alone can take thousands of
symbols from near 45 degrees. The residual offset that tkd_cyc leaves also
turns the constellation, and a loop that starts from zero frequency has to
pull it in after the decision. The unit therefore measures the phase and the
frequency of every block from the M-th power of the derotated symbols y' and
starts the phase loop with both. Over the block symbols (as defined for the
APSK estimate below), with j the index of a symbol within the block from
zero, it forms:

::

   p2(k) = y'(k) y'(k),  p4(k) = p2(k) p2(k),  p8(k) = p4(k) p4(k)
   each part of each product: sat(rnd(re or im of the exact product, 15), 16)
   S2, S4, S8 = recent sums of p2, p4, p8, for each part:
                S = p at j = 0,  S = S - (S >> 8) + p at j > 0
   A2, A4, A8 = sums over the symbols with j < 512, exact in 25 bits per part
   B2, B4, B8 = sums over the symbols with 512 <= j < 1024, likewise
   n          = number of block symbols, held at 16,383

The shift of the recent sum is arithmetic, and every part of S stays in the
signed 24-bit range. After the boundary that ends the block, v, a and b are
the CORDIC angles of S, A and B for each M, each vector shifted first by the
least amount, zero or more, that puts both parts in the signed 16-bit
range. A block without symbols gives zero sums. For each M:

::

   h = (b - a) as a signed 16-bit value          turn of y'^M in 512 symbols
   u = (v + rnd(271 h, 9)) mod 2^16              phase of y'^M at symbol k0 + 15

where k0 is the first symbol after the decision. The block is held at the
phase theta of the loop, so u and h are measured against the held loop,
and the decision adds them to it. With k1 the last symbol before the
decision, the held loop reaches symbol k0 + 15 at

::

   phic   = theta(k1) + (rnd(omegam, 4) << 4)   mod 2^32
   omegac = omegam

which is zero for a lane that held from ACQ. The decision loads, in units of
2^-32 cycles for phi0 and 2^-36 cycles per symbol for omega:

======================== ======================================== ========================
Class                    phi0                                     omega
======================== ======================================== ========================
BPSK                     phic + (u2 << 15)                        sat(omegac + (h2 << 10)),
                                                                  or sat(omegac + f4) when
                                                                  far with T = 2^24
QPSK, 16QAM, 64QAM       phic + (((u4 - 2^15) mod 2^16) << 14)    sat(omegac + (h4 << 9)),
                                                                  or sat(omegac + f4) when
                                                                  far with T = 2^23
8PSK                     phic + (u8 << 13)                        sat(omegac + (h8 << 8)),
                                                                  or sat(omegac + f8) when
                                                                  far with T = 2^22
16APSK                   phic + (((u16 - 2^15) mod 2^16) << 14)   w12
32APSK                   phic + (((u32 - 2^15) mod 2^16) << 14)   w16
any other                0                                        0
======================== ======================================== ========================

phi0 is taken mod 2^32 and omega is saturated to 32 bits. h is sign-extended
before the shift. The APSK estimate is taken from y, before the derotator,
and is loaded as it is, because it covers offsets far beyond the range of
the M-th power. The half turn for the M = 4 classes is
the phase of the mean of s^4, which is negative and real for QPSK and the
square QAMs. Both u and h are correct only up to the M-fold symmetry of the
constellation, which the decision-directed loop has as well.

The recent sum weights the symbol i places before the last one by
(1 - 2^-8)^i, so for a block of 2,048 symbols or more its angle v is the
phase at 255 symbols before the last symbol of the block, and u carries it
forward by 271 symbols at the measured frequency, to the symbol k0 + 15 from which
theta follows phi. The error of u is the phase noise of S, about that of a
plain sum over 512 symbols, and 271 times the error of h, which is below
3.9 degrees of y' at the bound of 4e-5 cycles per symbol given below. The
start phase does not depend on the block length, so a block of 4,096 or
8,192 symbols starts as well as one of 2,048. In a shorter block the phase
of v lies fewer symbols before the end (about 236 at 1,024 symbols and 175
at 512), and u is carried 19 or 80 symbols too far at the offset of the
held loop. With the residual offset of 6e-5 that tkd_cyc can leave for
QPSK, that is 0.4 degrees at 1,024 symbols. For 16QAM and 64QAM at an Es/N0 of 20 dB or more, with a residual offset within the
line error of tkd_cyc, phi0 must lie within 6 degrees of the carrier phase
at symbol k0 + 15, up to the four-fold symmetry. The unit test
``car_start_phase_long`` (``make -C dv/unit/car run``) checks this on blocks
of 4,096 and 8,192 symbols at 20 to 30 dB. At SEED=1 to 8 its 64 lanes
started within 5.2 degrees, the largest error on a 64QAM lane at 30 dB.

The frequency h is unambiguous while the offset left by the held loop stays
below 1/(1,024 M) of the symbol rate, which is 4.9e-4 for BPSK, 2.4e-4 for the
M = 4 classes and 1.2e-4 for 8PSK, so it covers the line offsets of
tkd_cyc. It uses the first 1,024 symbols of a block of any length. With a
residual offset within the line error of tkd_cyc, the error of omega must
stay below 6e-5 cycles per symbol at an Es/N0 of 10 dB and below 4e-5 at
20 dB for every class from BPSK to 64QAM.

A lane whose x^M line stays below the hint threshold of tkd_cyc has its
front rotator set from the spectral centroid, up to about 1.2e-2 of the rate
off. The M-th power then turns many times within 512 symbols, the half sums
average out, and h is noise. Every block therefore also measures the
frequency from lag products of the fourth power, whose mean does not depend
on how far the constellation turns, and the decision takes this lag
frequency f in place of h when it lies beyond half the range of h:

::

   r2(k)    = y'(k) y'(k)            each part sat(rnd(exact, 16), 16), units 2^-12
   r4(k)    = r2(k) r2(k)            each part sat(rnd(exact, 14), 16), units 2^-10
   D4(k, L) = r4(k) conj(r4(k - L))  each part sat(rnd(exact, 12), 16), units 2^-8
   D8(k, L) = D4(k, L) D4(k, L)      each part sat(rnd(exact, 8), 16),  units 2^-8
   for L = 1, 4, 16, 64, 256, 512, over the block symbols k with L <= j < 16,383:
       E4(L) = sum of D4(k, L),  E8(L) = sum of D8(k, L)       exact, 30 bits per part

   after the boundary that ends the block, for M = 4 and 8, m = log2 M:
       w = 0
       for L = 1, 4, 16, 64, 256, 512, with s = 20 - m - log2 L:
           v = cordic angle of E_M(L), normalized as the other sums
           p = (w >> s) mod 2^16                               predicted angle
           d = (v - p) as a signed 16-bit value
           w = w + (d << s)
       fM = sat(w, 32)                                         units 2^-36 cycles per symbol

Here j and the block symbols are as for the phase of the block, D8 is the
lag product of the eighth power, and w is exact (36 bits are enough, and
w is always a multiple of 2^s, so the shift that forms p is exact). The lag
frequency is far when the block count n (held at 16,383) is at least 4,096
and fM >= T or fM <= -T, with fM and T of the class in the table above: f4
for BPSK, QPSK, 16QAM and 64QAM, f8 for 8PSK. T is half the range of h. A
far lag frequency replaces h << s in omega, and phi0 is formed from u as
before. A lane whose front rotator was set from a line normally has fM well
below T and keeps the start values of h. A slip of the chain (8PSK below
about 13 dB, or a block whose equalizer has not converged) can make such a
lane far, and it then starts far off the frequency of h. Shorter blocks (a
reclassification after RUN, whose held loop carries no more than the loop
error) always use h, because the lag chain of 16QAM and 64QAM slips more
often over 1,024 symbols.

Lag 1 of the fourth power is unambiguous below 1/8 of the rate and that of
the eighth power below 1/16, far beyond the centroid error. Each longer lag
must be predicted by the one before it to within half a turn, so the chain
is limited by noise, and the eighth power of 8PSK needs an Es/N0 of about
13 dB. With a residual offset of up to 1.2e-2 of the rate and a block of
4,096 symbols, the error of a far lag frequency must stay below 4e-5 cycles
per symbol at 20 dB for every class from BPSK to 64QAM, and below 6e-5 at
10 dB for BPSK, QPSK and 16QAM and at 13 dB for 8PSK. The unit tests
``car_frequency_centroid_10db`` and ``car_frequency_centroid_20db``
(``make -C dv/unit/car run``) check these bounds on eight lanes each. At
SEED=1 to 4 the largest error was 1.7e-5 cycles per symbol (16QAM at
10 dB) and 1.1e-5 at 20 dB (64QAM).

v and u of a far lane come from sums that the offset has averaged out, so
phi0 is an arbitrary phase. Such a lane takes its phase after the decision
(see the start phase of a far lane below).

The lag frequency is formed in ``tkd_car_lag`` from y'(k) at t + 18, with
one add or product per stage: r2 at t + 21, r4 at t + 24, D4 at t + 27 and
D8 at t + 30. The lagged r4 comes from flip-flops for lags 1 and 4 and from
one ``tkd_ram_1r1w`` per longer lag (8 lanes x L words of 32 bits),
addressed by lane and j mod L, read from t + 22 and written with r4(k) at
t + 24. E4 is added at t + 28 and E8 at t + 31, and a token with the BLOCK flag that moves the lane into HOLD
clears both in the same stages. The sums (720 bits per lane), the lag
histories of lags 1 and 4 and the block count are held in flip-flops
outside the lane context. From t + 32 of the boundary token that ends the
block, ``tkd_car_lag_est`` serves the lanes lowest first in 32 cycles each,
with one CORDIC for the twelve vectors of a lane and both chains stepping
together, so the last of eight lanes is ready about 290 cycles after its
boundary token, within the 512 cycles before the decision. The bound
checker reports a lag frequency that is not ready at the decision.

Start phase of a far lane
-------------------------

A lane whose decision loads a far lag frequency starts at the right
frequency, within the 4e-5 cycles per symbol given above, but from an
arbitrary phase. Left to the decision-directed detector, a square QAM
started that way is pulled toward false lock points and its taps adapt to
wrong decisions, so the lane still carries the pull-in when tkd_llr judges
its first window. The phase is therefore measured after the decision, in
the frame of the loop running at the lag frequency, where y' turns by only
a few degrees over a window of 200 symbols.

With n the symbol count since the decision (as for the APSK start check),
the lane runs its loop open up to symbol 256. Both errors of every symbol
with n < 256 are discarded, so phi advances at omega alone and the taps stay
at their scaled decision values. Over the symbols with 16 <= n <= 223 in RUN
the lane sums the M-th power of y':

::

   r2, r4  as for the lag frequency (units 2^-12 and 2^-10)
   r8(k)   = r4(k) r4(k)       each part sat(rnd(exact, 10), 16), units 2^-10
   x(k)    = r2 for BPSK, r4 for QPSK, 16QAM and 64QAM, r8 for 8PSK
   X       = sum of x(k) over 16 <= n <= 223, exact in 24 bits per part
   v       = cordic angle of X, normalized as the other sums

   c = v << 15                           BPSK
       ((v - 2^15) mod 2^16) << 14       QPSK, 16QAM, 64QAM
       v << 13                           8PSK

where v and v - 2^15 are taken as signed 16-bit values before the shift,
so c is the smallest correction in 2^-32 cycles. The loop step at the token
of the symbol with n = 256 carries c in place of its proportional term, so
theta(k) includes c from that symbol on, the first symbol of the first
window that the quality monitor of tkd_llr judges. The errors of the
symbols from n = 256 on are kept, and they act from n = 272 on.

The window starts at n = 16 because theta(k0 + i) = phi0 for i = 0 .. 15,
which for a far lane lags the carrier by up to 15 omega. It ends at
n = 223 so that the angle is written to the lane before the correction
symbol reads it (below). The frequency error of the lag frequency turns y'
between the centre of the window and symbol 256, by 2 degrees at 4e-5
cycles per symbol.

The rule holds for a decision of BPSK, QPSK, 8PSK, 16QAM or 64QAM whose
far flag (the flag of the class in the table of the phase of the block) is
set. A lane acquired on a line of tkd_cyc is not far and keeps the start
values of the block and the running loop from its decision. A BLOCK token,
a new epoch or a decision before symbol 256 cancels the correction, as for
the APSK start check.

The window and the open loop were chosen with a symbol-level prototype
(``make -C dv/model/py start``: start phase error of 1,000 lanes per row,
white noise, uniform carrier phase, frequency error uniform within
+-4e-5 cycles per symbol). These are prototype figures, not hardware
results:

====== ======= ============================ =========
Class  Es/N0   Error at symbol 256, 95th    max
               percentile
====== ======= ============================ =========
BPSK   10 dB   2.8 degrees                  4.6
QPSK   10 dB   3.0 degrees                  4.8
8PSK   13 dB   3.1 degrees                  5.0
QPSK   20 dB   2.0 degrees                  2.6
16QAM  20 dB   3.2 degrees                  4.7
64QAM  20 dB   4.2 degrees                  7.9
====== ======= ============================ =========

Unit vectors of the M-th power instead of x(k) give 8.9 degrees at the 95th
percentile for 64QAM at 20 dB, because they weight the inner points of a
square QAM as heavily as the corners. The same prototype counts the lanes
whose mean decision error over symbols 256 to 511 exceeds twice the noise,
which is the ERROR rule of tkd_llr at its default threshold, 100 lanes per
row:

====== ======= ================ ================= =================
Class  Es/N0   Loop running,    Loop running,     Loop open,
               no correction    correction        correction
====== ======= ================ ================= =================
QPSK   20 dB   11               10                0
16QAM  20 dB   44               12                0
64QAM  20 dB   42               0                 0
8PSK   20 dB   2                11                0
BPSK   10 dB   8                18                0
QPSK   10 dB   1                11                0
====== ======= ================ ================= =================

A correction taken while the loop runs is measured on a phase that is still
moving, which is why the loop stays open up to the correction.

For QPSK, 8PSK, 16QAM and 64QAM at an Es/N0 of 20 dB, with a residual offset
of 2e-3 to 1.2e-2 of the rate left by the front rotator, theta at symbol 256
must lie within 8 degrees of the carrier phase, up to the symmetry of the
class, and the MER over symbols 256 to 511 must lie within 3 dB of Es/N0.
The unit test ``car_start_phase_far`` (``make -C dv/unit/car run``) checks
this on eight lanes against the transmitted symbols. At SEED=1 to 4 its 32
lanes started within 3.9 degrees, and the lowest MER was 19.41 dB (8PSK).
``car_lock_centroid`` and ``demod_start_lock_20db``
(``make -C dv/unit/demod run``) cover the same lanes over longer runs.

The window sum is formed in ``tkd_car_lag_phase`` from r2 of ``tkd_car_lag``
at t + 21 and r4 at t + 24. r8 is formed in three stages to t + 27, the
power of the class is selected at t + 28, and the window sum of the lane
(48 bits in flip-flops, outside the lane context) is updated in the same
stage. The last symbol of the window passes the sum on: its normalizing
shift is found at t + 29 and applied at t + 30, the CORDIC runs from t + 31,
and the angle (v, or v - 2^15 for the M = 4 classes) is written to the lane
at t + 46. The correction symbol lies 33 symbols later, at least 66 cycles,
and selects c at t + 2.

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
part, 20 of them per lane, held in a tkd_ram_1r1w with one 1,632-bit word
per lane together with the half sums A and B of the block (12 parts of 25
bits) and the inner ring sums R and C of both classes (8 parts of 27 and
26 bits), because they would take the lane context past 4,096 bits. The
lagged angles and gates (288 bits per lane) stay in flip-flops. The
CORDIC takes the vector to the right half plane (adding half a turn when I
is negative), then runs 14 iterations i = 0 .. 13, rotating by
+-atan(2^-i) toward the positive axis with the angle table
round(2^16 atan(2^-i) / (2 pi)), with 18-bit I and Q and arithmetic shifts.
87381 is round(2^20 / 12). The residual after the coarse offset must be
below 1/(2M) of the symbol rate (0.042 for 16APSK, 0.031 for 32APSK) and
below the omega range of 0.031.

The following rules complete the description above.

* The block symbols are the symbols formed in HOLD, from the first symbol of
  the block to the last symbol at or before the boundary token. q(k) and the
  windows use every symbol of the epoch, and P is zero when no window has
  completed before the block. The window of symbol k is k >> 8.
* T12 uses r1 and r2 of ``reg_car_r16`` and T16 uses r2 and r3 of
  ``reg_car_r32``, both as latched by the BLOCK token. A gate g(k) compares
  q(k) with T as unsigned values.
* The CORDIC negates I and Q and starts from 2^15 when I is negative,
  otherwise from 0. In iteration i, when Q is zero or positive it forms
  I + (Q >> i), Q - (I >> i) and adds the table angle, otherwise
  I - (Q >> i), Q + (I >> i) and subtracts it. The angle is taken mod 2^16.
* The normalizing shift is the least shift, zero or more, after which both
  parts lie in the signed 16-bit range. An accumulator of a block without
  symbols is zero.
* w is kept exact, d is the 16-bit two's complement value of (v - p) mod
  2^16, and the loaded omega is sat(w, 32).

w12, w16, u2, u4, u8, h2, h4, h8, u16 and u32 are formed after the boundary token that
ends the block, by one sequential engine that serves the lanes lowest first
in 69 cycles each. It takes the angles of 21 vectors through one CORDIC,
with the vector selected, its shift found and the shift applied in three
stages ahead of it, and forms the three products 271 h in the cycles
of the lag chain, which takes five cycles per lag. The
decision token therefore must not reach tkd_car earlier than 512 cycles
after the boundary token of its lane when it commits a class from BPSK to
64QAM. With the jobs of all eight lanes queued together the last estimate
is ready about 590 cycles after its boundary token (8 x 69 cycles and the
36-cycle path to the engine), which the 512 cycles do not cover. The pause
for the cumulant job is expected to cover both, and the bound checker
reports estimates that are not ready one cycle before the loop step of
their decision, where the start values are selected.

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
32APSK, 13 dB for 16APSK) the error stays below 6e-4 cycles per symbol.
The decision-directed loop pulls in only within about 2e-4 cycles per symbol
for 32APSK at 16 dB, far less than 2 zeta omega_n would suggest, because the
outer ring repeats its phase error every 22.5 degrees. In the block model a
32APSK lane that started 3e-4 or more off slipped through its outer points
for thousands of symbols, so errors above 2e-4 are not good enough for
32APSK (see Open numbers). Shorter blocks and 32APSK below 16 dB fail on
some blocks. The residual of +-0.015 covers the 95th
percentile of the centroid error that the tkd_cyc prototype gives with white
noise at the lane (up to 1.8e-2 of the rate at 6 dB, below 1.3e-2 from
10 dB).

APSK start phase
----------------

The rings of 16APSK and 32APSK together are symmetric only under a quarter
turn, but the decision-directed loop is held by the outer rings, whose
points lie 30 and 22.5 degrees apart. Started from an arbitrary phase it
can settle one or more outer points away from its place, where the inner
ring, with a quarter or an eighth of the symbols at a small radius, cannot
pull it back. The 12th or 16th power of the outer rings has the same
ambiguity. The start phase is therefore taken from the fourth power of the
inner ring, which gives the phase modulo 90 degrees, in the same units as
for QPSK: the inner points lie at 45 + 90 m degrees, so the mean of their
fourth power is negative and real.

Every block symbol (as defined for the APSK offset estimate) adds p4(k),
the fourth power of y'(k) formed for the phase of the block, to the sums of
the ring whose gate it lies below:

::

   T4    = rnd(P rnd((r1 + r2)^2, 16), 14)                32APSK inner gate,
                                                          r1, r2 of reg_car_r32
   16APSK ring: q(k) < T12,  32APSK ring: q(k) < T4
   at a symbol with j a multiple of 1,024 and j > 0:
       R = C + p4,  C = p4
   at any other symbol:
       R = R + p4,  C = C + p4
   (p4 is taken as zero for a symbol above the ring's gate)

C is the sum over the current window and R over the current and the
previous window, both restarted at the first symbol of a block. R is kept
modulo 2^27 and C modulo 2^26 per part, both signed. j is the saturating
block count of the phase of the block, so a block longer than 16,383
symbols keeps adding to its last window. After the boundary that ends the
block, u16 and u32 are the CORDIC angles of R of each ring, normalized as
the other sums, and the decision loads phi0 from them as the table of the
phase of the block gives. T4 is latched with T12 and T16.

R holds between 1,024 and 2,048 symbols at the end of a block that long,
and its angle is used as the phase at symbol k0 + 15 without being carried
forward, so a residual offset r of the held loop (cycles per symbol) turns
the start phase by up to 1,040 r cycles. With r up to 1e-5, as a front
rotator set from a tkd_cyc line leaves it or a loop held from RUN, that is
below 4 degrees, against half the outer point spacing of 15 degrees
(16APSK) and 11.25 degrees (32APSK). The APSK offset estimate is not used to carry the
phase, because its error (up to 4e-4 cycles per symbol at the 95th
percentile of the prototype table above) would turn it by far more.

APSK start check
----------------

The start phase is only as good as the inner ring sum of the block. A lane
acquired with the front rotator set from the spectral centroid of tkd_cyc
holds its block at theta = 0 with a residual offset of up to about 1e-2
cycles per symbol, so the fourth power of the inner ring turns many times
over each window and its sum is noise. The decision then starts the loop
from an arbitrary phase, and the loop settles on whichever outer point is
nearest, which is a multiple of 30 degrees (16APSK) or 22.5 degrees
(32APSK) away from a quarter turn in most cases. A lane locked that way
raises ERROR requests at high SNR, and at low SNR it can keep wrong labels
without any request.

Every lane therefore checks its lock after an APSK decision, in the
rotating frame of the running loop, where the offset is tracked, and it
repeats the check as long as it stays in RUN. With n the symbol count of the
lane since its decision (n = 0 for the first symbol after it), n runs from 0
to 1,791 and then continues from 768, so n = 768 recurs every 1,024 symbols.
Both classes use the same windows:

============== ============= ============= ============== ==========
Window         First n       Last n        Correction n   Sector
============== ============= ============= ============== ==========
first          64            215           256            narrow
second         288           727           768            narrow
repeated       800           1,751         768            wide
============== ============= ============= ============== ==========

The repeated windows cover symbols 800 + 1,024 m to 1,751 + 1,024 m for
m = 0, 1, and so on, and each correction takes the sector of the window that
ends just before it. The first correction comes before the first window that
the quality monitor of tkd_llr judges (symbols 256 to 511 after the
decision), so a lane at high SNR that started one or more outer points away
is on its quarter turn for every judged window. The second window corrects a
lane whose first window was too short at low SNR, and the repeated windows
bring a lane back when the loop has slipped by an outer point later.

The loop is held by the outer points, so a lane that settled on the wrong
one keeps them on their places and is off only by the fine phase delta that
the other rings pull it by (up to about 4 degrees). The check therefore
measures delta on the ring that has no ambiguity under an outer step and
removes it before the rings that carry the step are judged. Every symbol of
a window in RUN adds a unit vector of the M-th power of y'(k) to the sum of
its ring:

::

   a'(k) = (a(k) - rnd(theta(k), 16)) mod 2^16      a(k) of the offset estimate
   G1    = rnd((r1 + r2)^2, 16),  G2 = rnd((r2 + r3)^2, 16)
   16APSK (r16):  inner when q(k) < G1 (M = 4), otherwise outer (M = 12)
   32APSK (r32):  inner when q(k) < G1 (M = 4), middle when q(k) < G2
                  (M = 12), otherwise outer (M = 16)
   b = (M a'(k)) mod 2^16
   (c, s) from the rotator table at the phase b << 16
   ring sum  = (c >> 4, s >> 4) at the first n of the window,
               ring sum + (c >> 4, s >> 4) after it,  24 bits per part

a'(k) is the angle of y'(k) taken from the angle of y(k) and the phase of
the derotator, so no second CORDIC is needed. The ring sums are I (inner), J
(middle, 32APSK only) and O (outer), and a symbol adds to exactly one of
them. The gates are those of the block with P = 2^14, because the taps
carry the signal gain of the decision, and they compare q(k) as unsigned
values. After the last symbol of the window the
unit forms, with Rot(v, p) = v exp(-j 2 pi p / 2^16) formed with the table
and rounding of the tkd_tim rotator at the phase p << 16:

::

   shift I, J and O as the other sums (the least shift, zero or more, that
   puts both parts of the vector in the signed 16-bit range), each on its
   own for O and with one common shift for I and J
   phi = cordic angle of O
   16APSK: e  = (phi - 2^15) as a signed 16-bit value          12 delta
           t4 = rnd(e 21845, 16)                               4 delta
           (X, Y) = Rot(I, (2^15 + t4) mod 2^16)
   32APSK: e  = phi as a signed 16-bit value                   16 delta
           t4 = rnd(e, 2),  t12 = rnd(3 e, 2)                  4 and 12 delta
           (U, W) = Rot(J, (2^15 + t12) mod 2^16)
           (X, Y) = Rot(I, (2^15 + t4) mod 2^16) + (U, -W)     17 bits per part

The fourth power of the inner ring turns by 120 degrees (16APSK) or 90
degrees (32APSK) for each outer step, and the twelfth power of the middle
ring of 32APSK by 270 degrees, so its conjugate adds to the inner vector.
With delta removed the unit takes the sector of (X, Y) as the number s of
outer point spacings by which the lock is off. The narrow sectors, used
after the first and the second window, are:

::

   16APSK: s = 0 when 4 |Y| < 7 X, otherwise s = +1 for Y >= 0 and -1 for Y < 0
           c = s x round(2^32 / 12)
   32APSK: s = 0 when X > |Y|, else +1 when Y > |X|, else -1 when -Y > |X|,
           otherwise s = 2
           c = s x 2^28

After a repeated window the lane is on its quarter turn in most cases, so
the sector of s = 0 is widened to three quarters of the outer point spacing
(22.5 degrees for 16APSK, 17.0 degrees for 32APSK) to avoid correcting a
locked lane on the noise of the sums:

::

   16APSK: s = 0 when X > 0, otherwise s = +1 for Y >= 0 and -1 for Y < 0
   32APSK: s = 0 when 2 |Y| < 5 X, else +1 when Y > |X|, else -1 when -Y > |X|,
           otherwise s = 2

The correction is a whole number of outer point spacings because the outer
rings stay on their points under such a step, so the loop carries on without
a transient, and a lane whose rings show a small error keeps its lock
untouched (s = 0). The boundary 4 |Y| = 7 X lies at 60.3 degrees instead of
60 degrees. The symbol with the correction n takes c into its loop step, so
theta(k) includes c from that symbol on. A BLOCK token, a new epoch or a
decision before that symbol cancels the correction, and a symbol outside RUN
adds nothing to the sums. The sector is written to the lane within 64 cycles
of the T/2 token of the last window symbol, and the symbol of the correction
lies at least 40 symbols, that is at least 80 cycles, later. The bound
checker reports a correction without the sector of the window just before
it.

The sector rule was chosen with a symbol-level prototype
(``make -C dv/model/py check``, 4,000 windows per case, white noise, fine
phase delta of -1 to 3.5 degrees). The table gives the largest rate of a
wrong sector over the cases of a locked lane (s = 0) and of a lane off by one
or two outer steps. These are prototype figures, not hardware results:

====== ======= ========== ======= ============ ==========
Class  Es/N0   Window     Sector  Locked lane  Off lane
====== ======= ========== ======= ============ ==========
32APSK 16 dB   152        narrow  17%          18%
32APSK 16 dB   440        narrow  2.4%         2.3%
32APSK 16 dB   952        wide    0 of 8,000   4.1%
32APSK 17 dB   152        narrow  5.2%         5.4%
32APSK 17 dB   440        narrow  0.1%         0.1%
32APSK 17 dB   952        wide    0 of 8,000   0.7%
32APSK 20 dB   any        any     0 of 8,000   0 of 16,000
16APSK 16 dB   any        any     0 of 8,000   0 of 12,000
====== ======= ========== ======= ============ ==========

At 16 dB a 32APSK lane is therefore on its quarter turn from symbol 768 in
about 98% of cases and from symbol 256 in about 83%, and the prototype never
moved a locked lane after a repeated window.

Pipeline
--------

The token pipeline is a single path of fixed length, and every piece of lane
state is read and written in one stage, so two tokens of one lane in
consecutive cycles see each other's updates in token order without
forwarding. Cycle t is the cycle in which the T/2 token is on the port.

The one exception is the set of loop sums formed at t + 2 from the lane
state, so that each sum at t + 3 takes one add: phi + rnd(omega, 4) (with
omegam in HOLD), phic and omega - omegam. They miss the write of the token
one cycle ahead. That token changes the loop state only when it is the
first token of an epoch, a decision or a symbol that steps the loop, and
the token after it in the same lane then never steps the loop, because it
is in ACQ, within the settle count or completes no symbol. A decision token
uses phic, and it follows the previous token of its lane by at least 512
cycles. The bound checker compares the early sum with the state at every
step.

=========== ===================================================================
Cycle       Step
=========== ===================================================================
t           epoch check, settings of the lane sampled
t + 1       context step: flags, mode, latches, history shift, queue read
t + 2       update products err(k - 16) conj(z), loop filter products,
            early loop sums of the lane, start values of a decision
t + 3       update sums with the rounding constant 2^s, phase loop step
            or decision (phi, omega, omegam, theta)
t + 4       update shift by s + 1, tap gain products at a decision
t + 5       tap write (start taps, gain scaling or update), history select
t + 6       equalizer products
t + 7       to t + 11, five adder levels
t + 12      equalizer rounding, y(k)
t + 13      derotator table address, CMA error and slicer points beside it
t + 14      table output
t + 15      rotation products
t + 16      rotation sums
t + 17      rotation rounding, y'(k)
t + 18      slicer products with every coordinate value
t + 19      energy and correlation per point
t + 20      distances D
t + 21      to t + 25, minimum tree, five levels
t + 26      label and decision point
t + 27      symbol token on ``car_sym_token``
t + 28      d - y', phase detector products
t + 29      LMS rotation products, phase error sum
t + 30      rounding, errors written to the queue entry k mod 16
=========== ===================================================================

The APSK estimate takes y(k) at t + 13 into a 15-stage CORDIC and the
power q(k) beside it, and the powers p2, p4 and p8 are formed in six stages
from y'(k) at t + 18, added to the recent sums at t + 31 and to the half sums
and the inner ring sums in the accumulator word at t + 33. At t + 29 the window power is updated and P latched,
at t + 30 the gate products are formed, and at t + 31 the thresholds, the
gates (T12, T16 and T4), the window change of R and C, the lag history (16 angles and gate pairs per lane, in flip-flops)
and the ten angle differences are formed and the lane's accumulator word is
read. The unit vectors follow at t + 32 and the accumulation and write-back
at t + 33. The direct and the mirrored index of a quarter-wave lookup lie
in opposite halves of the rotator table, so each of the ten vectors reads
one copy of the lower half and one of the upper half. The derotator does
the same. The read at t + 31 does not see the write of a token of the same
lane two cycles earlier, so that word is bypassed from a register.

A symbol of the start check window takes the same path with the half sums
and the inner ring sums switched off. Its ring, found from the gates at unit
energy, selects one of the first three accumulators, whose angle is M a'(k)
with a'(k) formed at t + 31 from a(k) and the rounded theta carried from
t + 13. The last symbol of the window passes the three ring sums to
``tkd_car_apsk_check``, which finds the shifts at t + 35, shifts at t + 36,
takes the CORDIC angle of O over 15 stages, forms t4 and t12 at t + 52 and
t + 53, rotates I and J in the five stages of two rotators, adds them at
t + 59, forms the magnitudes and 7X at t + 60 and the sector at t + 61, and
writes it to the lane at t + 62. The symbol that takes the correction
selects c from the sector at t + 2 in place of the proportional product.

The latency from a T/2 token to its symbol token is 27 cycles. The errors
of symbol j are written in cycle t + 30 and read by the token of symbol
j + 16, which is on the port at least 32 cycles after the token of
symbol j. The equalizer has 48 multipliers, the update another 48.

Structure
---------

Each module below is in its own file under ``rtl/car``, and ``rtl/tkd_car.f``
lists them in build order.

====================== ========================================================
Module                 Contents
====================== ========================================================
``tkd_car``            port stage, lane contexts, correction queue, side data
                       pipeline, symbol token, start values of a decision
``tkd_car_update``     update products err conj(z) and their rounding
``tkd_car_taps``       tap store, gain scaling at a decision, tap write, held
                       taps for the noise gain engine
``tkd_car_phase``      phase loop state and step
``tkd_car_fir``        equalizer products and adder tree
``tkd_car_rotate``     derotator
``tkd_car_cma``        CMA error
``tkd_car_points``     coordinate values of the lane's class
``tkd_car_slicer``     distances, minimum tree, label and decision point
``tkd_car_error``      LMS error and phase detector
``tkd_car_noise``      noise gain engine
``tkd_car_apsk``       APSK power, window power, gates, lag history, recent sums
``tkd_car_apsk_acc``   unit vectors, half and inner ring sums, accumulator RAM
``tkd_car_apsk_check`` fine phase, turned ring sums and sector of the start
                       check
``tkd_car_apsk_est``   estimate engine for w12, w16, u and h
``tkd_car_cordic``     CORDIC angle, used by the APSK front and the engine
``tkd_car_lag``        fourth power, lag histories, lag products and sums E
``tkd_car_lag_est``    lag chains for f4 and f8
``tkd_car_lag_phase``  M-th power sum and angle of the start phase of a far
                       lane
====================== ========================================================

The constant tables ``tkd_car_point_rom`` and ``tkd_car_noise_rom`` are
generated by ``scripts/gen_car_tables.py``. The rotator table
(``tkd_cos_rom``) and the point values (``tkd_point_values``) are shared with
other units through ``rtl/common``.

Lane contexts
-------------

Every context is held in flip-flops, and only the APSK accumulators are in
a RAM.

=============================== ======= ==========================================
Field                           Bits    Contents
=============================== ======= ==========================================
T/2 history                     1,376   z(t - 1) to z(t - 43)
taps                            768     F(n), 12 complex, 32 bits per part
correction queue                832     16 entries of err, e, generation, valid
phase loop                      101     phi, omega, omegam, settle count
settings                        129     class, shifts, gains, bank, radii
control                         38      epoch, mode, flags, counts, generation
block estimates                 754     APSK lag history, thresholds, window
                                        power, block count, recent sums S2 to
                                        S8, results, start check sector and
                                        flags
total                           3,998
=============================== ======= ==========================================

The generation counts the entries into HOLD. An update is applied only when
its entry carries the generation in force, which implements the discard
rule above.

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
the first token after the decision boundary reaches tkd_car, which must be
at least 512 cycles after the boundary token (see the APSK offset estimate). The boundary
token itself passes tkd_car before the decision exists, because tkd_cum
closes the block on it. tkd_cap resumes the lane only after the commit, so
this is met by tkd_sch.

Symbol tokens
-------------

Each T/2 token gives at most one symbol token: a symbol when it completes one,
or a MARK token when it carries BOUNDARY or BLOCK without one. BOUNDARY and
BLOCK move to the symbol token produced from the same T/2 token. The symbol
token carries y'(k), the decision label, the class in force, and the SEQ,
EPOCH and LANE of the T/2 token. The ACQ flag is set in ACQ and in a HOLD
entered from ACQ, and the label is zero whenever ACQ is set. A MARK token
has zero data and label, and the class and ACQ flag as a symbol would.

Reset
-----

``rst_n`` clears the context epochs (to an invalid value), the modes, the
valid bits of the correction queue, the noise gain and APSK engines and the
pipeline valid bits. Taps, history and accumulators are loaded at the first
token of an epoch or block and need no reset.

Open numbers
------------

The APSK estimate has been run only at symbol level. The start phase of a
far lane has no check in the bound checker that its angle is written
before the correction symbol reads it, and it has been run on the RTL only
at 20 dB (``car_lock_centroid``, SEED=1 to 4, where every lane ended at an
MER of 19.73 dB or more). At lower Es/N0 it has been run only in the block
model (``demod_start_lock_low``). A lane that a slip of the lag chain makes
far also runs open for 256 symbols, at the wrong frequency, before its loop
pulls in. 8PSK below about 13 dB gets neither a line nor a reliable
lag frequency.

The APSK start phase needs a block that turns by well under a quarter of a
cycle of the fourth power over the last 2,048 symbols, that is a residual
offset below about 3e-5 cycles per symbol, which an acquisition block with
the front rotator set from the spectral centroid does not meet. The start
check brings those lanes to their quarter turn at symbol 256 after the
decision. At 16 dB the 152 symbols of the first window give the wrong sector
for about one 32APSK lane in six, and such a lane runs on the wrong outer
point until the correction at symbol 768. The quality monitor of tkd_llr
does not see such a lane at 16 dB. In ``demod_apsk_hold_16db`` (``make -C
dv/unit/demod run``) 12 of 72 32APSK lanes with NCODE 2 at seeds 1 to 24
failed, nearly all of them with the symbols 256 to 767 after the decision
more than half wrong. A longer first window would not end before symbol
256, and the window sums are close to the best statistic for it, because
the phase noise of one middle ring symbol at 16 dB (9 degrees) is already a
large part of the ring's own point spacing (30 degrees). Scaled from the
prototype figures, a window that gives the wrong sector in 1% of lanes needs
about 550 symbols at 16 dB. A first window judged with the wide sector and a
second window that continues the sums of the first were tried in the block
model. They left 10 and 16 of 72 such lanes failing, against 12 without
them, and were not adopted.

After a block of 1,024 symbols the APSK offset estimate of a 32APSK lane at
16 dB often lies beyond the 2e-4 cycles per symbol that its loop pulls in
from. In ``demod_apsk_offset_short_block`` (``make -C dv/unit/demod run``,
seeds 1 to 4) 31 of 80 32APSK lanes and 5 of 80 16APSK lanes started 2e-4
or more off, the worst 3.1e-2, where one lag of the chain resolved the
ambiguity of the next one wrong. In ``demod_apsk_hold_16db`` at seeds 1 to
24, 24 of 72 32APSK lanes with NCODE 0 started 3e-4 or more off, and every
one of them failed. Such a lane turns through its points for thousands of
symbols or the whole run, the start check cannot hold it, and the quality
monitor of tkd_llr raises no request for it at 16 dB. A sixth lag of 32 in
the chain was tried. It brought that test to 10 of 80 and 0 of 80 lanes in
the block model and the 95th percentile of the prototype at N = 1,024 for
32APSK to 1.9e-4, but the top-level APSK tests then no longer matched the
block model, so it was not adopted.

The block itself is not derotated. With the residual offset that tkd_cyc
leaves without interpolated peaks (6e-5 of the rate for QPSK and the QAMs,
1.3e-4 for BPSK) a 4,096-symbol block turns far enough to average C20 and
C40 out, and BPSK, QPSK and the QAMs are then misclassified. A fourth-power
phase loop during acquisition was tried in the model. It corrected those
blocks but broke 16QAM and 64QAM at 15 dB with the residual of 1e-5, because
the phase of the fourth power of a square QAM is mostly self-noise, so it
was not adopted.

The frequency of the block uses only its first 1,024 symbols. Its error
for 16QAM and 64QAM, whose fourth power is mostly self-noise, stays near
2e-5 cycles per symbol at 20 dB. It reaches the start phase only over the
271 symbols of the recent sum, and it is not refined over the length of the
block.

The decision gain saturates the taps when the samples reach tkd_car below
about 0.125 RMS, which after the level shift of tkd_tim happens only for a
lane below about 0.001 RMS at the filter output. CMA has then hardly moved
the centre tap from 3.0, so the gain asks for a tap above 8.0, which
saturates. The output stays below the unit level, LMS cannot raise it, and
the quality monitor of tkd_llr reports ERROR on a steady carrier.

One part of the token pipeline still goes beyond one 32-bit add or one
16 x 16 multiply in a stage. The slicer selects one of 17 products before
its add and compares 35-bit distances in every level of the minimum tree. Another slicer stage
would fit the 31-cycle budget of the corrections but would move the symbol
token to t + 28, and it has not been added. The phase step, the noise gain
engine and the APSK lag chain have one add or one product per stage, but
several of these adds are wider than 32 bits: the pair sums, S(l) and the
upper half of A(l) S(l) take 35 or 36 bits, 3w of the lag chain is formed
in 36 bits, and w12 and w16 are accumulated in 40 bits. The noise gain
engine selects the taps of its pairs a stage ahead of their products, and
the accumulator word of the APSK sums takes its base with select flags
registered a stage earlier.
