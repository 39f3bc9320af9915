tkd_cyc
=======

tkd_cyc measures the symbol rate, the carrier offset and the PSK order of a
lane's carrier from its capture. The capture of C lane samples (C = 2,048,
4,096 or 8,192) is read twice at two samples per cycle and zero-padded to
8,192 points. A half-band prefilter removes the noise in the outer half of
the lane band, and a power generator feeds two tkd_fft_sdf2 cores with
LOG2N = 13: the first pass gives the spectra of ``|x|^2`` and x^2, the
second those of x^4 and x^8. The rate line of ``|x|^2`` near Rs and the lines of x^n
near n times the offset are searched while the bins stream out, in windows
taken from the occupied bandwidth. The rate peak is interpolated from its
complex neighbours through the shared reciprocal. One analysis takes at most
12,400 cycles.

Arithmetic follows the conventions of the tkd_tim page and the block
floating-point operations of the tkd_cum page. The FFT arithmetic is defined
on the FFT core page. The result token is ``TKD_CYR_*`` in
``rtl/include/tkd_pipe_defs.vh``.

Job and passes
--------------

A job carries the lane, its epoch, CLEN, the decimation code and the occupied
bandwidth B in bins of fs/4096 from tkd_psd. The unit asks tkd_cap for the
capture twice. Each pass presents 4,096 sample pairs to the prefilter: the C
capture samples x(0) to x(C-1) in order, two per cycle, then zeros generated
inside the unit. tkd_cap must keep the capture protected until the second
read has ended. The second pass follows the first without a gap, and 4,138
zero pairs follow the second pass to push its last frame out of the cores.

Prefilter
---------

::

   v(n) = sat(rnd(sum over i = 0 .. 22 of h(i) x(n + 11 - i), 15), 16)   Q1.15

for n = 0 .. C-1, with x outside 0 .. C-1 taken as zero, and v(n) = 0 for
n >= C. The taps are symmetric, every second tap is zero, the centre is 16384
and the taps sum to 32768:

============ ===== ===== ===== ===== ====== ===== =====
i (and 22-i) 0     2     4     6     8      10    11
h(i)         -238  451   -871  1610  -3195  10435 16384
============ ===== ===== ===== ===== ====== ===== =====

The taps come from a 23-tap equiripple design (passband to 0.2, stopband
from 0.3 of the lane rate) in ``dv/model/py/tkd_float_cyc.py``
(``python3 tkd_float_cyc.py halfband``). The decimation rule keeps the
carrier inside a quarter of the lane rate, so the filter halves the noise
power ahead of the squaring.

Power generator
---------------

Pass 1 feeds core A with the squared magnitude and core B with the square:

::

   a(n)   = sat(rnd(v_re^2 + v_im^2, 15), 16),  imaginary part 0
   b(n)   = (sat(rnd(v_re^2 - v_im^2, 15), 16), sat(rnd(2 v_re v_im, 15), 16))

and sums P = a(0) + ... + a(C-1) exactly. Before pass 2 the block exponent k
is chosen from P so that the scaled samples have a mean power near 2^-4:

::

   L      = bitlen(P) - log2(C)
   k      = clamp((13 - L) >> 1, 0, 7)
   w(n)   = sat(v(n) << k, 16)                        per part
   c2(n)  = w(n)^2, each part sat(rnd( , 13), 16)
   c4(n)  = c2(n)^2, each part sat(rnd( , 13), 16)     core A in pass 2
   c8(n)  = c4(n)^2, each part sat(rnd( , 13), 16)     core B in pass 2

Each squaring rounds with a shift of 13, a gain of four, so a constant
envelope at RMS 0.25 stays at 0.25 through every power. Peaks above about
1.4 times the RMS saturate in c8. Saturation acts on each part separately
and keeps the line, at the cost of some distortion of the background. The
generator also forms the lag-one sum of the raw capture for the centroid:

::

   R1 = sum over n = 1 .. C-1 of x(n) conj(x(n-1))    exact, 46 bits per part

The raw capture is used because white noise adds nothing to R1.

FFT cores
---------

Both cores are tkd_fft_sdf2 with LOG2N = 13, IN_W = 16, TW_W = 16 and
SHIFT_MASK = 13'h1F00 (stages 8 to 12 halve), so OUT_W = 24. The power of
bin k is P(k) = re^2 + im^2, exact in 48 bits from 12 x 12 partial products.

Search windows
--------------

With the occupied bandwidth as a rate word, BW = B << (dcode + 22) (the
bandwidth in cycles per lane sample times 2^32), and its bin count
bw = B << (dcode + 3), the windows are:

============== ============================================================
Spectrum       Window
============== ============================================================
``|x|^2``      k from max(2, (bw 43691) >> 16) to min(4094, (bw 68985) >> 16),
               rate between bw/1.5 and bw/0.95
x^n, n = 2,4,8 signed bins c - h .. c + h, taken modulo 8,192, with the
               centre c = (n a) >> 3 and the half-width
               h = clamp((bw 21845) >> 16, 1, 4095)
============== ============================================================

a is the centroid angle (below), so c is n times the centroid offset in bins.
The x^n spectra also carry lines at n f0 plus and minus the symbol rate, and
a window centred at zero and wide enough for the tuning error of a lane at
large D can let those win. Centring on the centroid and keeping the half-width to a third of the
occupied bandwidth (less than half the rate) keeps them out. The centroid
is complete at the end of the first read, before the first bin of pass 1.
For each spectrum the search keeps the largest P(k) in its window (the lowest
signed index on ties), the sum S of P over the window and the window size
n_w. Bins stream in bit-reversed order, which the search does not need.

The complex bins 0 to 4,095 of the ``|x|^2`` spectrum are written into the
spectrum store, a tkd_ram_1r1w of 4,096 words of 48 bits addressed by k,
during pass 1. During pass 2 the unit reads X(k-1), X(k) and X(k+1) for the
interpolation and the local background for the line quality from it.

Rate interpolation
------------------

::

   d     = 2 X(k) - X(k-1) - X(k+1)                   exact
   u     = X(k-1) - X(k+1)                            exact
   num   = norm(u_re d_re + u_im d_im, 0)             block floating point
   den   = norm(d_re^2 + d_im^2, 0)
   delta = mul(mul(num, rec(den)), G(clen))
   f     = clamp(delta in Q.19, -2^18, 2^18)          +-0.5 bin
   rate  = (k << 19) + f                              rate word, Rs/(fs/D) x 2^32

G corrects the estimator for the zero padding and holds 1.0, 2.4849 and
3.5500 for C = 8,192, 4,096 and 2,048 (BFP (16384, -14), (20356, -13) and
(29082, -13)). The factors are fitted on a tone by
``python3 tkd_float_cyc.py corr``, and the residual bias after the fit is
below 0.002 bin. The value of delta in Q.19 is m shifted by e + 19 and
truncated.

The x^n peaks are not interpolated. The offset they give is accurate to half
a bin over n, at most 3e-5 cycles per lane sample for x^2, which is below
1.7e-4 of the symbol rate and well inside the pull-in of the phase loop in
tkd_car. This keeps the spectrum store to the ``|x|^2`` window alone.

Quality, hint and offset
------------------------

The line quality of a spectrum is the peak over the mean of a background, in
Q.6 log2, with L the function of the tkd_psd page applied to the unsigned
integer. For ``|x|^2`` the background is local: the n_b bins j with
4 <= ``|j - k|`` <= 64 and 1 <= j <= 4095, read back from the spectrum store, with
the sum S_b of their P(j), and Q = L(P(k)) - L(S_b) + L(n_b). The spectrum of
``|x|^2`` is not flat across the window, and a mean over the whole window
let spurious peaks at roll-off 0.05 through. For x^n the background is the
window, Q = L(Pmax) - L(S) + L(n_w). The hint is PSK2 when Q of x^2
reaches the hint threshold, else PSK4 for x^4, else PSK8 for x^8, else NONE.
QPSK and both QAM classes give PSK4, and the APSK classes give NONE.

============ ================================== ========
Hint         Offset, cycles per sample x 2^32   SRC
============ ================================== ========
PSK2         k2 << 18                           LINE
PSK4         k4 << 17                           LINE
PSK8         k8 << 16                           LINE
NONE         a << 16                            CENTROID
============ ================================== ========

k_n is the signed peak bin of x^n. a is the CORDIC angle of tkd_car applied
to R1, with both parts shifted right by the same amount until they fit 16
bits, as a signed 16-bit fraction of a turn. For a spectrum symmetric about
its centre, the angle of R1 is exactly 2 pi times the centre frequency.

Result and unknown rate
-----------------------

The rate is reported as unknown, with the first status that applies:

============= ===================================================================
Status        Condition
============= ===================================================================
LOW_SPS       the window is empty because (bw 43691) >> 16 exceeds 4094, or the
              peak lies on bin 4094 of a window that the clamp cut short: the
              line is at or beyond half the lane rate, fewer than 2 samples
              per symbol
BANDWIDTH     the ``|x|^2`` peak lies on the first or the (unclamped) last bin
              of its window, so the line is outside the range the occupied
              bandwidth allows (two merged carriers give this or LOW_QUALITY)
LOW_QUALITY   Q of ``|x|^2`` below the rate threshold (weak line, roll-off 0.05)
OK            otherwise
============= ===================================================================

With status OK the roll-off bank is the number of b in 0 .. 5 for which
40 BW >= rate (43 + 2b), that is alpha rounded to the nearest bank from the
ratio of the occupied bandwidth to the rate. The QUAL field carries Q of
``|x|^2``. An aborted job (``sch_cyc_abort``) returns ABORT in the next cycle.

The thresholds are registers in Q.6 log2. The rate threshold should be
11 dB (234), the lowest value tried at which no roll-off 0.05 capture of the
prototype run was reported with a wrong rate. The hint threshold should be 14 dB
(298): in the prototype (``make -C dv/model/py hint``, 60 captures per
class and Es/N0, offset within one tkd_psd bin, all decimation codes) no
spectrum without a line reached 12 dB, while the line that sets the hint
was above 14 dB in at least 95% of the captures for BPSK from 6 dB, QPSK
from 6 dB, 16QAM from 10 dB and 8PSK at 15 dB. 8PSK at 10 dB and 16QAM at
6 dB mostly give NONE and fall back to the centroid.

Offset accuracy
---------------

From the same prototype run, the 95th percentile of the offset error in
units of the symbol rate is about 1.3e-4 from the x^2 line, 6e-5 from x^4
and 3e-5 from x^8 when the line sets the hint. The centroid error is 3.5e-3
to 1.8e-2 of the rate (95th percentile, 6 to 15 dB) with white noise at the
lane. The lane filter of tkd_ddc colours the noise and adds a bias toward
zero offset that the prototype does not model.

Rate accuracy
-------------

Figures of the floating-point prototype (``make -C dv/model/py cyc``, QPSK,
300 captures per row, normalized rate inside the decimation rule, roll-off
0.2 to 0.35, random timing and offset, occupied bandwidth known to 3% rms).
A capture reported as unknown counts as outside.
These are prototype figures, not hardware results.

====== ====== ============ ========== ============ ========== =======
C      Es/N0  no threshold            rate threshold 11 dB
------ ------ ----------------------- -------------------------------
\             within       95th pct   within       95th pct   unknown
====== ====== ============ ========== ============ ========== =======
8,192  6 dB   0.990        1.1e-4     0.940        unknown    18
8,192  10 dB  1.000        5.5e-5     1.000        5.5e-5     0
4,096  6 dB   0.943        2.5e-4     0.843        unknown    43
4,096  10 dB  1.000        1.3e-4     1.000        1.3e-4     0
2,048  6 dB   0.627        1.3e-1     0.483        unknown    132
2,048  10 dB  0.853        3.7e-4     0.830        5.1e-4     11
====== ====== ============ ========== ============ ========== =======

"within" is the share within 2.5e-4 relative and "95th pct" the 95th
percentile of the relative error, and "unknown" counts captures of 300.
Nearly every capture that passes the threshold is within 2.5e-4, so the
misses are captures reported as unknown. The target of 95% within 2.5e-4 at
Es/N0 of 6 dB and C = 8,192 is missed by three captures with the threshold.
The threshold trades it against the roll-off 0.05 rule, on the same runs:

========= ==================== =================================
Threshold C = 8,192, 6 dB,     roll-off 0.05, 15 dB, reported
          within 2.5e-4        with a wrong rate (of 300)
========= ==================== =================================
10.5 dB   0.960                2
11 dB     0.940                0
11.5 dB   0.937                0
========= ==================== =================================

Without a threshold the line search and the interpolation meet the target
at C = 8,192, so the quality statistic is the weak point. At C = 2,048 the
line is often too weak at 6 dB, and the residual rate error left to the
Gardner loop is up to about 5e-4 at 10 dB.

Cycles
------

The prefilter takes six stages per sample (pre-add, multiply, three adder
levels, rounding), pass 2 of the generator nine (three squarings of multiply,
sum and rounding), the bin power two and the search two. The interpolation
and the centroid angle run sequentially on one BFP multiplier and the
CORDIC of the unit while pass 2 streams.


Pass 1 and pass 2 take 4,096 cycles each and the flush 4,138. The prefilter,
generator, FFT output, search and interpolation add at most 70 cycles, so a
job ends at most 12,400 cycles after its start, below the 13,000 of the
plan and the default budget of 16,384.

Ports
-----

========================= === =============================== ===========================================
Port                      Dir Width                           Meaning
========================= === =============================== ===========================================
``clk``                   in  1                               clock
``rst_n``                 in  1                               asynchronous reset, active low
``sch_cyc_job_valid``     in  1                               job request
``cyc_sch_job_ready``     out 1                               unit idle
``sch_cyc_job``           in  lane, epoch, clen, dcode, B     job parameters
``sch_cyc_abort``         in  1                               abort the running job
``cyc_sch_valid``         out 1                               result valid
``cyc_sch_result``        out TKD_CYR_W                       result token
``cyc_cap_req``           out 1                               start a capture read (one per pass)
``cyc_cap_lane``          out TKD_LANE_W                      lane to read
``cap_cyc_valid``         in  1                               a sample pair is present
``cap_cyc_data``          in  2 x TKD_CPX_W                   samples 2n and 2n + 1
``cyc_cap_done``          out 1                               second read ended, capture may be released
``reg_cyc_rate_th``       in  16                              rate quality threshold, Q.6 log2, latched at job start
``reg_cyc_hint_th``       in  16                              hint quality threshold, Q.6 log2, latched at job start
``cyc_recip_*``           out                                 request port of the shared reciprocal
========================= === =============================== ===========================================

The capture read interface is to be agreed with tkd_cap. Gaps in
``cap_cyc_valid`` only delay the job.

Reset
-----

``rst_n`` clears the job state, the pass counters and the pipeline valid
bits. The FFT cores are reset with the unit.

Open numbers
------------

The centroid bias from the coloured lane noise has not been run. The quality
statistic does not fully separate weak 6 dB lines from the spurious peaks at
roll-off 0.05, and the rate target at 6 dB is missed by 1% (see Rate
accuracy).
