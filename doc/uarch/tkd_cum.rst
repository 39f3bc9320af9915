tkd_cum
=======

tkd_cum classifies a lane's carrier from the higher-order cumulants of its
pre-slicer symbols. Each lane has moment accumulators that sum the powers of
y, and the products of each power with the same power of the four symbols
before it, over a block of N = 1024 << NCODE symbols, from the symbol token
with the BLOCK flag to the boundary that ends the block. When the block is complete the
unit reports it to tkd_sch, which queues a cumulant job. One shared job
engine converts the sums to block floating point, subtracts the noise at the
symbol input from the second-order cumulant, normalizes the cumulants of
orders two to eight through one reciprocal and walks the programmable
decision tree that the job names. The result is the class or a reject, the
noise-to-signal ratio that tkd_llr uses for its first LLR scale and the tap
gain that tkd_car applies at the commit.

Arithmetic follows the conventions of the tkd_tim page. The result and node
formats are in ``rtl/include/tkd_pipe_defs.vh``.

Moment accumulation
-------------------

Symbols come from the tkd_car symbol stream (``car_sym_*``), Q2.14. The lane
latches NCODE at the BLOCK token and counts the first N symbols from it (the
symbol of that token, or the next symbol when it is a MARK token). For each
counted symbol it forms these terms, each complex product from 16 x 16
products and each result rounded with rnd( , 15) and saturated to 16 bits
(the lag terms l2 and l4 as given below the table):

======= ======================= ======== ============
Term    Definition              Format   Accumulator
======= ======================= ======== ============
p2      y y                     Q3.13    complex
q       y_re^2 + y_im^2         Q3.13    real
p4      p2 p2                   Q5.11    complex
m41     p2 q                    Q5.11    complex
q2      q q                     Q5.11    real
p6      p4 p2                   Q7.9     complex
q3      q2 q                    Q7.9     real
p8      p4 p4                   Q9.7     complex
l2      lag term of p2          Q6.13    real
l4      lag term of p4          Q9.10    real
======= ======================= ======== ============

The lag terms compare each counted symbol j of the block with the four
counted symbols before it in the same block. With p2(j) and p4(j) the terms
of the table and a term of an index below the first symbol of the block
taken as zero:

::

   h2(j) = p2(j-1) + p2(j-2) + p2(j-3) + p2(j-4)          exact, per part
   h4(j) = p4(j-1) + p4(j-2) + p4(j-3) + p4(j-4)          exact, per part
   l2(j) = sat(rnd(p2_re(j) h2_re(j) + p2_im(j) h2_im(j), 13), 19)
   l4(j) = sat(rnd(p4_re(j) h4_re(j) + p4_im(j) h4_im(j), 12), 19)

The products and their sum are exact before the rounding. MARK tokens and the
symbols after the first N are not counted and do not enter h2 or h4. The lag
terms are 19 bits wide. The terms of a constant-modulus block are nearly
equal, so rounding does not average out, and l4 must resolve a QPSK block at
the bottom of the shifted range (a mean of 2^-6) as well as hold one at the
top (64). With 16 bits either the small terms lose up to a third of their
value or the large ones saturate. A lag term first saturates for a run of five equal
symbols at a scaled ``|y|`` of about 1.7.

The powers are formed from the symbol scaled by the block shift s, y 2^s
saturated to 16 bits, so that their fixed formats keep their precision when
the equalizer output is small. Each lane keeps the OR of |re| and |im| over
its symbols, where |x| is x for x >= 0 and -x - 1 otherwise (15 bits). The OR
is kept in two registers, the recent one and the older one. Every symbol
token of the lane (MARK tokens excluded, taken or not into a block) is ORed
into the recent register, and at every 256th such token since the epoch
start the recent register, with that token, moves to the older one and the
recent one is cleared. At the BLOCK token the lane takes P = recent | older,
as it stands before that token, and latches

::

   s = 0                            if P = 0
   s = min(7, max(0, 13 - t))       otherwise, t the index of the top set bit of P

so that the largest component of the last 256 to 511 symbols lands in
[0.5, 1) and ``|y|`` stays below 2 with a margin of about 1.4 against a
larger block peak. The shift holds for the whole block. A term saturates
only when the scaled ``|y|`` exceeds 2.

The fifteen sums are exact in 32 bits (at most 8,192 terms of 16 bits, or 19
bits for the lag terms). When the lane's BOUNDARY token arrives the block is closed and
``cum_sch_block_done`` pulses for the lane. The symbol of the BOUNDARY token
is counted first, while fewer than N are counted. A BOUNDARY token of a lane
without an open block is ignored and gives no pulse. A block that closed with
fewer than N symbols is marked short. The accumulators of a lane are cleared
at its BLOCK token and at the start of an epoch.

A token is taken only if its epoch equals ``sch_cum_epoch`` of its lane both
in the cycle in which it is at the port and in the next cycle, when it is in
the input register. A token whose lane starts a new epoch in that next cycle
is dropped, so a BLOCK token of the old epoch never opens a block in the new
one.

With NCODE the lane also latches ``sch_cum_floor``, ``sch_cum_fcode``,
``sch_cum_gain``, ``sch_cum_dcode`` and ``sch_cum_rate`` at the BLOCK token,
because the boundary that ends the block can take a commit before the job
runs. ``car_cum_eqg_*`` is taken when its epoch equals ``sch_cum_epoch`` of
its lane in that cycle, and the lane keeps the last one. A lane's epoch starts
in the cycle in which its ``sch_cum_epoch`` changes, and after reset. The
start abandons an open or closed block and clears the equalizer gain to zero
(so s2 = 0 until a gain arrives), and a gain of the new epoch taken in that
same cycle is kept.

``cum_sch_block_done`` follows the BOUNDARY token at the port by 13 cycles,
when the last symbol has been added, and is suppressed if the lane's epoch
changed in between. The sums are held as two 16-bit halves with the carry
of the low half added to the high half at the next symbol of the lane, so
each accumulator takes one 16-bit add per cycle and a lane can take a symbol
in every cycle.

Block floating point
--------------------

The job engine works on values m x 2^e with a 16-bit signed mantissa m in
[2^14, 2^15) or [-2^15, -2^14), or m = 0 with e = 0, and an 8-bit signed
exponent. With nb(x) the least n >= 0 such that -2^n <= x < 2^n:

::

   norm(x, e)  = (0, 0) if x = 0, else (x >> s, e + s) with s = nb(x) - 15
                 (a left shift by -s when s < 0)
   mul(a, b)   = norm(ma mb, ea + eb)
   kmul(a, k)  = norm(ma k, ea)                         k a small integer
   add(a, b)   = norm((ma 2^16 >> (E - ea)) + (mb 2^16 >> (E - eb)), E - 16)
                 with E = max(ea, eb), a zero operand giving the other one
   sub(a, b)   = add(a, (-mb, eb)), a zero a giving norm(-mb, eb)
   rec(a)      = norm(M, -ea - E)                       a > 0, (M, E) = tkd_recip(ma)
   abs2(c)     = add(mul(c_re, c_re), mul(c_im, c_im))
   cmul(a, b)  = (sub(mul(a_re, b_re), mul(a_im, b_im)),
                  add(mul(a_re, b_im), mul(a_im, b_re)))

An exponent below -128 makes the value zero, and one above 127 is held at
127 with the mantissa saturated to 32767 or -32768. Complex values are pairs
of such numbers, and a real times a complex value multiplies both parts. A
sum becomes a moment by norm(sum, -f - 10 - NCODE - k s), where f is the
fraction width of its term, k its order in y (2, 4, 6 or 8) and s the block
shift, so that M21 is the mean of q and so on. The lag sums L2 (k = 4, f = 13)
and L4 (k = 8, f = 10) take a further -2, because each symbol adds four
products, so L2 is the sum over the block divided by 4N.

Noise at the symbol input
-------------------------

The noise at the tkd_cum input is the floor that tkd_sch latched at tuning,
carried through the lane's chain. tkd_cum forms it in the log2 domain in
Q.10 and converts it once per job:

::

   Ls   = 16 FL + K0 + B(fcode) + 32 (Lg - 512) + LD(dcode) - 1024 (dcode + 32)
   e    = Ls >> 10,  i = (Ls mod 1024) >> 2
   nl   = norm(X(i), e - 15)                            noise density per lane sample
   W    = norm(rnd(rate, 16), -14)                      Farrow step
   G    = norm(mant of car_cum_eqg, exp - 40)           equalizer and filter gain
   s2   = mul(mul(nl, W), G)

FL is the latched floor (Q6.6 log2 of the per-frame bin power of tkd_psd),
Lg the Q.6 log2 of the lane gain register value by the L function of the
tkd_psd page, X(i) = round(2^15 x 2^(i/256)) for i = 0 .. 255, and the other
constants are:

======== ==================================================================
Constant Value
======== ==================================================================
K0       round(1024 log2(1 / 0.09375)) = 3497. The Hann window and the four
         halving stages of tkd_psd give a mean bin power of 0.09375 times
         the complex ADC noise variance.
B(f)     round(-1024 log2(q(F))), with q(F) the 25th percentile of a
         Gamma(F, 1/F) variable and F = 2 << f the frames per period. This
         undoes the percentile that the floor tracker takes. For f = 0 to 7:
         1082, 674, 436, 290, 196, 134, 93, 65.
LD(d)    round(1024 log2(g(d)^2)), with g(d) = 32767/4096 x sum(b)/16384 the
         DC gain from the ADC to the gain stage of tkd_ddc for dcode d. It is
         6144 for every dcode with the droop banks of the tkd_ddc page.
======== ==================================================================

The term -1024 (dcode + 2) converts the ADC noise to a density per lane
sample at D = 4 << dcode, and -30 x 1024 converts lane sample units to full
scale. The tables are printed by ``make -C dv/model/py tables``, which must be
run again if the droop banks change. The floor is quantized to 1/16 octave
(0.19 dB) by the histogram of tkd_psd, and the rounding of its log2 table
is not corrected.

Cumulants and features
----------------------

The job evaluates, in this order:

::

   c21s = sub(M21, s2)                  reject if c21s <= 0
   r    = rec(c21s), r2 = mul(r, r), r3 = mul(r2, r), r4 = mul(r2, r2),
   r6   = mul(r4, r2), r8 = mul(r4, r4)
   A    = cmul(M20, M20)
   C40  = M40 - kmul(A, 3)                              per part, sub
   C41  = M41 - kmul(M20 M21, 3)
   C42  = sub(sub(M42, abs2(M20)), kmul(mul(M21, M21), 2))
   C60  = add(sub(M60, kmul(cmul(M20, M40), 15)), kmul(cmul(A, M20), 30))
   C63  = add(sub(M63, kmul(mul(M21, M42), 9)), kmul(mul(mul(M21, M21), M21), 12))
   C80  = sub(M80, kmul(cmul(M40, M40), 35))
   N42  = sub(kmul(mul(M21, M21), 2), sub(M42, abs2(M20)))        -C42
   Q    = mul(kmul(mul(mul(N42, N42), N42), 12), rec(mul(C63, C63)))
   L20  = mul(L2, r2)
   L40  = mul(L4, r4)

C63 and C80 are taken without their terms in M20, which vanish for every
class except BPSK. The tree separates BPSK first. The noise affects only C21,
because every higher cumulant of Gaussian noise is zero, so only the
normalizer is corrected. The features are:

====== ======================== ==================================================
Code   Feature                  Expected value without noise
====== ======================== ==================================================
0 C20  abs2(M20) r2             BPSK 1, others 0
1 C40  abs2(C40) r4             BPSK 4, QPSK 1, 16QAM 0.462, 64QAM 0.383, others 0
2 C41  abs2(C41) r4             BPSK 4, others 0
3 C42  C42 r2                   BPSK -2, QPSK and 8PSK -1, 16APSK -0.764,
                                32APSK -0.587, 16QAM -0.680, 64QAM -0.619
4 C60  abs2(C60) r6             BPSK 256, others 0
5 C63  C63 r3                   BPSK and QPSK and 8PSK 4, 16APSK 2.448,
                                32APSK 1.486, 16QAM 2.080, 64QAM 1.797
6 C80  abs2(C80) r8             QPSK 1156, 16QAM 195, 64QAM 132, 8PSK 1, APSK 0
7 NSR  mul(s2, r)               noise-to-signal ratio, 0
8 RAT  Q, 12 (-C42)^3 / C63^2   BPSK 6, QPSK and 8PSK 0.750, 16APSK 0.893,
                                32APSK 1.099, 16QAM 0.872, 64QAM 0.881
9 L20  L20                      BPSK 1, others 0
10 L40 L40                      BPSK and QPSK 1, 16QAM 0.462, 64QAM 0.383,
                                others 0
====== ======================== ==================================================

The APSK values are for the ring ratios of the default radii (2.85, and 2.84
with 5.27). Each feature is converted to Q4.12 as sat(m << (e + 12), 16), a
right shift when e + 12 < 0. Squared magnitudes keep the unit free of a square
root, and the thresholds are set in the same squared units. Feature 7 is
labelled C84 in the register map and is the noise-to-signal ratio here.

L20 and L40 estimate ``|M20|^2`` and ``|M40|^2`` from pairs of different
symbols, so they equal C20 and C40 for every class except BPSK (whose C40
is 4), and noise adds nothing to their expected values. Unlike C20 and C40
they hardly move with the carrier offset left in the block. The acquisition
block is held at theta = 0 in tkd_car, so it turns at the residual offset r
(cycles per symbol) that the front rotator leaves. Over a block, y^M turns
by M r N cycles, and C20 and C40 average out: ``|C40|^2`` falls by 8.5% over
4,096 symbols at r = 1e-5, the line error of tkd_cyc for 16QAM at 15 dB. A
lag term turns only by M r m over the lag m, so a residual r scales the
expected L20 and L40 by g(2r) and g(4r), independent of N, with

::

   g(x) = (cos(2 pi x) + cos(4 pi x) + cos(6 pi x) + cos(8 pi x)) / 4

L40 keeps 0.92 of its value at r = 6e-3 and 0.69 at r = 1.2e-2, and L20
0.98 and 0.92. 1.2e-2 is the largest 95th percentile of the centroid error
of tkd_cyc at 15 dB over the six classes (tkd_cyc page, Offset accuracy),
and a carrier gets the centroid offset when no line reaches the hint
threshold. That is the case for the APSK classes,
and often for 16QAM and 64QAM at C = 2,048, whose x^4 line is weak in a short
capture. The spread of the lag sum falls with the number of lags while the
turn grows with it. Of two, three and four lags, tried on acquisition blocks
of the bit-true models, four kept 64QAM and the APSK classes furthest apart.

Two other ways were weighed. Derotating the block needs a frequency within
about 1e-5 of the rate before the block starts, from an estimate that starts
at the centroid error. The APSK offset estimate of tkd_car, a lag estimator
of that kind, ends at 7.8e-5 or more at its 95th percentile (tkd_car page,
APSK offset estimate). Features built from
``|y|`` alone (C42, C63 and their ratios) do not turn at all, but the QAM
and APSK classes differ there only in the absolute scale, which the
interference of the acquiring equalizer moves: Q is 0.872 for 16QAM and
0.893 for 16APSK.

The ratio Q does not depend on the normalizer. Interference that the floor
does not hold, such as the residual intersymbol interference of the blind
equalizer during acquisition, adds a nearly Gaussian term that scales C42 by
rho^2 and C63 by rho^3 for the same rho < 1, so every normalized feature moves
towards zero while Q stays where the class puts it. rec(0) is taken as zero,
and so is Q when C63 is zero.

Decision tree
-------------

The job names the tree bank that the lane latched at its block start. The
walk starts at node 0. A node whose feature is at or above its threshold goes
to its TRUE target, otherwise to its FALSE target. A target with bit 5 set is
a leaf whose bits 3:0 give the class (15 for reject). The walk is limited to
32 nodes, after which the result is a reject. A leaf with a class code other
than BPSK to 64QAM (1 to 7) is a reject as well. Feature codes 11 to 15
compare the value 0. The node format is the register
format of the TREE_NODE registers. Each step reads one node through
``cum_reg_node_addr`` and ``reg_cum_node`` and takes two cycles, so a walk
takes at most 64 cycles.

The default tree below is written by software (the register reset value
rejects every carrier). Normalized features of a carrier that the equalizer
has not yet fully cleaned move only towards zero, so the tree splits the PSK,
APSK and QAM families on Q and on L40 and keeps C42 for the one split that
needs the absolute scale, 16QAM against 64QAM. No node uses C20 or C40,
because they depend on the residual offset of the block.

==== ======= ========= ================= =================
Node Feature Threshold FALSE (below)     TRUE (at or above)
==== ======= ========= ================= =================
0    NSR     4.0       node 1            reject
1    L20     0.5       node 2            BPSK
2    RAT     0.81      node 3            node 4
3    L40     0.30      8PSK              QPSK
4    L40     0.15      node 5            node 6
5    RAT     0.98      16APSK            node 7
6    C42     -0.6512   16QAM             node 8
7    RAT     1.6       32APSK            reject
8    C42     -0.40     64QAM             reject
==== ======= ========= ================= =================

The threshold of node 4 keeps the split rule with the line error and leaves
what margin it can to 64QAM with the centroid error. On a selection set at
15 dB drawn with other seeds than the tests, 300 acquisition blocks per
class (``make -C dv/unit/cum split SPLIT_ARGS="+acq_seed=901 +count=300
+residual=1e-5"``, and ``+residual=1.2e-2``), the largest L40 of the APSK
classes is 0.090 with the line error and 0.085 with the centroid error, and
the smallest of 64QAM is 0.276 and 0.156. The turn at the largest residuals
(g(4r) is 0.69 at 1.2e-2) takes the rest of the margin, so 64QAM blocks with
the centroid error come within 0.02 of the node gap of the threshold. They
are still classified right, but no threshold gives both sets the margin of
the split rule at 4,096 symbols.

Split rule
~~~~~~~~~~

A class must not rest on a threshold that an ordinary carrier of it reaches.
The margin of a class at a node on its path is the smallest distance of its
feature from the threshold, on the side the class must take, over 100
equalized bursts and 100 acquisition blocks of the class at Es/N0 15 dB with
the line error. The
gap of a node is the distance between the nearest class means on its two
sides. Where one side ends in a reject leaf and no class takes it, the gap is
twice the distance of the nearest class mean from the threshold. Every margin
must be at least 0.1 of the gap of its node.

The acquisition blocks come from the bit-true tkd_tim and tkd_car models:
4,096 symbols after SCH_SETTLE symbols, the constellation turning over the
block, CMA still adapting and the phase loop off, lane levels of 0.1 to 0.35
rms (equalizer output 0.4 to 1.1 rms). The residual offset is drawn
uniformly within 1e-5 of the rate, the line error of a hint. A second set of
100 acquisition blocks per class is drawn within 1.2e-2, the centroid error
of a carrier without a hint. At least 95% of each class of that set must be
classified right at 15 dB like the other sets, and its margins are reported,
but the rule is not met there (Decision tree). The bursts are equalized symbols at the CMA scale with the floor known
to within 0.25 dB rms.

16QAM against 64QAM
~~~~~~~~~~~~~~~~~~~

Both are square constellations, so every ratio of cumulants that is free of
the normalizer (Q, C40 against C42, C80 against C42 squared) takes nearly the
same value for both. They differ only in the normalized cumulants, and there
the spread of a 4,096-symbol block is mostly the spread of its own power
estimate, which moves C42, C63 and C40 together. The candidates were measured
on a selection set drawn with other seeds than the test, 200 bursts and 200
acquisition blocks per class (``make -C dv/unit/cum split SPLIT_ARGS="+burst_seed=7331
+acq_seed=5001 +count=200"``). The table gives the gap between the class means
over the sum of the two spreads (standard deviations), bursts and blocks
together.

================= ====== ====== =====
Feature           15 dB  11 dB  8 dB
================= ====== ====== =====
C42               3.19   2.38   1.49
C63               2.76   2.18   1.50
C40               1.39   1.13   0.77
Q                 0.48   0.38   0.18
C63 / C42         2.15   1.74   1.24
C42 + C63 / 6     4.40   2.14   0.97
C42 - C40 / 4     4.27   3.09   2.00
================= ====== ====== =====

C42 separates the classes best of the existing features at 15 dB and 11 dB
and as well as C63 at 8 dB. C42 + C63 / 6 cancels part of the power estimate
and gains at 15 dB, but loses at the lower levels. C42 - C40 / 4 gains at
every level, but it takes its gain from C40, which the residual offset
lowers. Over a block, |C40|^2 falls by 8.5% at a residual of 1e-5 of the
rate, by 18% at 1.5e-5 and by 31% at 2.2e-5, the 95th percentiles of the
tkd_cyc prototype for 16QAM at 10 dB and 6 dB. That moves 16QAM by 25% and
43% of the gap towards 64QAM. Neither combination is therefore provided as
a feature. The split stays on C42, with its threshold at the
point of the selection set that lies the same number of spreads from both
class means at 15 dB. That point is -0.6512 at 15 dB, and -0.6517 and -0.6539
at 11 and 8 dB, so the threshold does not depend on the noise level.

The spread of C42 is too large for the split rule. At 15 dB the two classes
lie 3.2 spreads from the threshold, and the selection set puts 2 of 400
16QAM carriers above it. The split is the limit of the tree, and the figures
of ``cum_classify`` and ``cum_split_margin`` are on the test plan page.

Blocks of 8,192 symbols (NCODE 3) give node 6 the margin of the rule. On
the selection set at 15 dB the gap between the class means grows from 3.19
to 4.42 spreads, and the balanced point moves only from -0.6512 to -0.6516
(``make -C dv/unit/cum split SPLIT_ARGS="+burst_seed=7331 +acq_seed=5001
+count=200 +ncode=3"``). The test ``cum_split_margin_ncode3`` checks the
rule at every node with the sets of ``cum_classify`` drawn at NCODE 3. L40
does not depend on the block length, so the longer block, which turns the
constellation twice as far, leaves node 4 as it is. At 8 dB the spread is
mostly noise, and the separation rises only from 1.49 to 1.79 spreads. A
lane that must tell 16QAM from 64QAM within the split rule therefore needs
NCODE 3, and at NCODE 2 that split stays below the rule.

Block length
~~~~~~~~~~~~

The figures of ``cum_classify`` hold for blocks of 4,096 symbols
(NCODE 2). At NCODE 0, the reset value of BLOCK.NCODE, a block holds 1,024
symbols and the spread of C42 doubles, while its mean stays where the class
puts it. The table gives C42 of acquisition blocks from two top-level
scenarios through the bit-true block model, with the lane chain started
again at 48 anchors of one stream and the rate and offset of the first
analysis held. The lane starts at the T0 of the top-level run
(``make -C dv/unit/cum top-acq TOP_ACQ_CASE=top_blind_lock_16qam
TOP_ACQ_ARGS=+t0=139418``, and ``TOP_ACQ_CASE=top_blind_lock_64qam
TOP_ACQ_ARGS=+t0=139424``). Es/N0 is about 40 dB and the lane level 0.25
to 0.28 rms.

==================== ===== ======== ====== =============
Scenario             NCODE C42 mean sd     decided right
==================== ===== ======== ====== =============
top_blind_lock_16qam 0     -0.677   0.016  43 of 48
top_blind_lock_16qam 2     -0.678   0.008  48 of 48
top_blind_lock_64qam 0     -0.622   0.016  48 of 48
top_blind_lock_64qam 2     -0.621   0.007  48 of 48
==================== ===== ======== ====== =============

The five 16QAM errors are taken for 64QAM, and the lowest 64QAM block at
NCODE 0 lies 0.0001 above the threshold. Neither the CMA step shift (10
to 16), SCH_SETTLE (1,024 to 8,192) nor the noise correction moves a mean by
more than 0.003. The acquisition decision of the top-level run of each
scenario (C42 -0.692 for 16QAM and -0.648 for 64QAM) is one such block of
1,024 symbols, 0.9 and 1.7 standard deviations from the mean. A lane whose
carrier can be 16QAM or 64QAM therefore needs NCODE 2 or more.

The lane level moves C42 where the equalizer output clips. At twice the
level of the top-level run, 737 of the 98,304 symbol components of the
64QAM blocks saturate, C42 moves to -0.646 and 19 of 48 blocks are taken
for 16QAM. At a quarter of that level the interference that the floor does
not hold moves C42 towards zero (-0.579), as at the low levels of the next
section.

Other splits
~~~~~~~~~~~~

The other thresholds were set from acquisition blocks of the same models. At
lane levels of 0.05 to 0.1 rms the acquisition blocks of tkd_car carry
interference of about -12 dB that the floor does not hold. The PSK and APSK
classes still reach 97% or more there, while about 40% of the 16QAM blocks
are taken for 64QAM.

The split of QAM from APSK at node 4 does not need a line hint. A QAM
capture whose x^4 line stays below the hint threshold of tkd_cyc gets hint
NONE and the centroid offset, which leaves the acquisition block turning. In
``top_blind_lock_64qam`` with the lane started at ADC beat 131,232
(``make -C dv/unit/cum top-acq TOP_ACQ_ARGS=+t0=131232``) the x^4 line
quality is 255 against the hint threshold of 298, and the centroid offset
is about 1.1e-2 of the rate away from the line offset of the top-level run,
so C40 averages 0.003. The tree decides 64QAM in 47 of the 48 blocks of
1,024 symbols (one 16APSK) and in 48 of 48 at NCODE 2. At a quarter of the
lane level, where the interference of the acquiring equalizer lowers every
normalized feature, 9 of 48 are taken for 16APSK.
Of 12 lane starts 2,048 beats apart from there (the same target with
``+blocks=1``), 4 gave hint NONE with x^4 qualities of 255 to 284 at
C = 2,048.

The floating-point prototype (``make -C dv/model/py cum``, ideal symbols at
the CMA scale, floor known to within 0.25 dB rms, residual offset up to 1e-5
of the rate for PSK and QAM and 3e-3 for APSK, 100 bursts of 4,096 symbols
per class) does not form the lag features. It walks the tree with C20 and
C40 in place of L20 and L40 and 0.15 at node 4, and with that tree it
classifies every burst of every class right at 15 dB. At 11 dB one 16QAM burst is taken for 64QAM and two 64QAM bursts for
16QAM, and at 8 dB three 16QAM bursts are taken for 64QAM and eight 64QAM
bursts for 16QAM. The other classes are right at every level, and 100 bursts
of pure noise are all rejected. These are prototype figures, not hardware
results.

Result
------

========== =====================================================================
Field      Value
========== =====================================================================
CLS        class of the leaf, REJECT for a reject
NOISE      mul(s2, r) as unsigned mantissa 2 m and exponent e + 31, value
           mant x 2^(exp - 32), the N0 at unit signal energy for tkd_llr
GAIN       1 / sqrt(c21s) in U2.14 for tkd_car, see below
LEAF       last node visited
STATUS     OK, REJECT, SHORT (block closed early, CLS is REJECT) or ABORT
========== =====================================================================

STATUS is OK exactly when CLS is a class. A tree reject (reject leaf, other
leaf code or walk limit) carries NOISE, GAIN and LEAF. A reject because
c21s <= 0 and the results SHORT and ABORT have CLS REJECT and zero NOISE, GAIN
and LEAF. NOISE is zero when e + 31 < 0 and saturates to mantissa 65535 with
exponent 63 when e + 31 > 63.

The gain uses a table RS(i) = round(2^18 / sqrt(i + 0.5)) for i = 64 .. 255.
With c21s = (m, e), the mantissa is doubled and e lowered by one when e is
odd, giving (m', e') with m' in [2^14, 2^16). Then i = m' >> 8 and
GAIN = usat(RS(i) >> (8 + e'/2), 16), a left shift when 8 + e'/2 < 0.

Job timing
----------

A job starts at the handshake ``sch_cum_job_valid`` and ``cum_sch_job_ready``
and returns its result at most 480 cycles later, inside the cumulant budget of
512 cycles. The engine has one 16 x 16 multiplier with normalization (two
stages) and one aligner and adder (three stages), and issues one operation
per cycle when its operands are ready.

The evaluation order above is a fixed program of 115 operations in a
generated ROM (``rtl/cum/tkd_cum_program.v``). Values are held in a register
file of 57 flip-flop words of 24 bits, and the constants 2, 3, 9, 12, 15, 30
and 35 are wired. An operation is issued in order when none of its operands
and its destination has a result pending, and its operands are registered at
issue, so a dependent operation can follow a product after three cycles and a
sum after four. The moments and the noise terms nl, W and G enter through the
normalization of the adder. The reciprocal of c21s is requested as soon as
c21s is known, and the higher cumulants are formed while it is computed.
The reciprocal of C63^2 for Q is requested after the first one has been
taken, so one request at most is in flight.
After the program the features are converted in one cycle, the gain is
looked up in the next, and the walk follows. The two tables X(i) and RS(i)
and the program are written by ``scripts/gen_cum_tables.py``, which checks the
table entries for ties.

The job is aborted by ``sch_cum_abort``, and then returns STATUS ABORT in the
next cycle. A job runs from the cycle after its handshake to the cycle before its result
is valid, and an abort outside that window is ignored. Every job returns
exactly one result. A job whose lane holds no closed block of the job's epoch
returns STATUS ABORT, and a short block returns STATUS SHORT, each two cycles
after the handshake. ``cum_sch_job_ready`` stays low after a result until the
engine has emptied its pipelines and any reciprocal request of the job has
been answered, which after an abort can take 15 cycles when the shared
reciprocal is busy.

Ports
-----

========================= === ========================== ==========================================
Port                      Dir Width                      Meaning
========================= === ========================== ==========================================
``clk``                   in  1                          clock
``rst_n``                 in  1                          asynchronous reset, active low
``car_sym_valid``         in  1                          symbol token valid
``car_sym_token``         in  TKD_SY_W                   symbol token
``car_cum_eqg_valid``     in  1                          noise gain of the held taps valid
``car_cum_eqg_lane``      in  TKD_LANE_W                 its lane
``car_cum_eqg_epoch``     in  TKD_EPOCH_W                its epoch
``car_cum_eqg_mant``      in  TKD_EQG_MANT_W             gain mantissa
``car_cum_eqg_exp``       in  TKD_EQG_EXP_W              gain exponent
``sch_cum_epoch``         in  TKD_LANES x TKD_EPOCH_W    current epoch per lane
``sch_cum_floor``         in  TKD_LANES x 12             floor latched at tuning, Q6.6 log2
``sch_cum_fcode``         in  TKD_LANES x 3              tkd_psd period code latched with the floor
``sch_cum_gain``          in  TKD_LANES x 16             lane gain in force
``sch_cum_dcode``         in  TKD_LANES x TKD_DCODE_W    decimation code in force
``sch_cum_rate``          in  TKD_LANES x 32             rate word in force
``sch_cum_ncode``         in  TKD_LANES x 2              NCODE of the active bank
``cum_sch_block_done``    out TKD_LANES                  block closed, one-cycle pulse per lane
``sch_cum_job_valid``     in  1                          job request
``cum_sch_job_ready``     out 1                          engine idle
``sch_cum_job``           in  TKD_CUJ_W (8)              job word, see below
``sch_cum_abort``         in  1                          abort the running job
``cum_sch_valid``         out 1                          result valid
``cum_sch_result``        out TKD_CMR_W                  result token
``cum_reg_node_addr``     out 6                          tree node to read, bank in bit 5, node in bits 4:0
``reg_cum_node``          in  TKD_NODE_W                 the node, valid in the cycle after its address
``cum_recip_req``         out 1                          reciprocal request, held until acknowledged
``cum_recip_x``           out 24                         reciprocal input x
``recip_cum_ack``         in  1                          ``ack`` of this port of ``tkd_recip_share``
``recip_cum_valid``       in  1                          ``out_valid`` with ``out_port`` naming this port
``recip_cum_mant``        in  16                         ``out_mant``
``recip_cum_exp``         in  6                          ``out_exp``
========================= === ========================== ==========================================

The job word holds the lane in bits 2:0, the epoch in bits 6:3 and the tree
bank in bit 7 (``TKD_CUJ_*``). The reciprocal port uses no tag, because the
unit has at most one request in flight. The top level ties its tag input of
``tkd_recip_share`` to zero and decodes ``recip_cum_valid`` from
``out_valid`` and ``out_port``.

Storage
-------

The sums take 8 x 15 x 33 bits, the block states with their latched
settings and peak registers 8 x 157 bits and the lag history (p2 and p4 of
the last four symbols) 8 x 256 bits. All are flip-flops, because each is
below the 4,096 bits from which the RAM wrappers map to macros.

Reset
-----

``rst_n`` clears the lane epochs (to an invalid value), the block states and
the job engine. Sums are cleared at each block start.

Open numbers
------------

Synthesis of the unit (``make synth TOP=tkd_cum``, slow corner, before
placement, ideal clock) meets 2.222 ns with a worst slack of +303 ps, on the
tree step from ``reg_cum_node`` with the input delay of the constraints. It
gives 113,323 cells and 13,510 um2. The block shift adds the lane's peak
select, the priority encoder and the shift select to the token path of
``tkd_cum_block``. That path arrives at 1,067 ps at the shift registers, of
which about 640 ps are the fanout buffers of the lane index. That is less
than one 32-bit add at this corner, so the shift needs no pipeline stage. No
layout has been run. These figures are of the unit before the lag terms,
whose history select, products and rounding (three stages beside the power
pipeline) have not been synthesized.

The noise path from the tkd_psd floor (K0, B, LD, the floor quantization)
has not been run in any prototype. The acquisition blocks of the tests come
from the tkd_tim and tkd_car models fed by an ideal lane, without tkd_ddc
and without a tkd_cyc estimate of the offset.
