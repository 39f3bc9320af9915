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
taken from the occupied bandwidth. The rate peak and the x^n peaks are
interpolated from their complex neighbours through the shared reciprocal.
One analysis takes at most 12,520 cycles.

Arithmetic follows the conventions of the tkd_tim page and the block
floating-point operations of the tkd_cum page. The FFT arithmetic is defined
on the FFT core page. The result token is ``TKD_CYR_*`` in
``rtl/include/tkd_pipe_defs.vh``.

Job and passes
--------------

A job carries the lane, its epoch, CLEN, the decimation code and the occupied
bandwidth B in bins of fs/4096 from tkd_psd. The job word is ``TKD_CYJ_*``
in ``rtl/include/tkd_pipe_defs.vh``:

========= ====== ===================================================
Field     Bits   Meaning
========= ====== ===================================================
LANE      2:0    lane
EPOCH     6:3    epoch of the job, returned with the result
CLEN      8:7    capture length code, C = 2,048 << CLEN (0 to 2)
DCODE     11:9   decimation code, D = 4 << DCODE
B         24:12  occupied bandwidth in bins of fs/4096 (13 bits)
========= ====== ===================================================

The job is taken in a cycle with ``sch_cyc_job_valid`` and
``cyc_sch_job_ready`` both high. tkd_sch starts the capture stream of tkd_cap
in the same cycle (``sch_cap_ana_start``), and tkd_cap reads the capture twice.
Each pass presents 4,096 sample pairs to the prefilter: the C capture samples
x(0) to x(C-1) in order, two per cycle, then zeros generated inside the unit.
After the second pass the unit generates 4,162 zero pairs, of which the first
six complete the prefilter window of the last pairs of pass 2, the next 18
push them through the level line of the power generator and the other 4,138
push the last frame out of the cores.

Capture stream
--------------

A pair on ``cap_cyc_data`` is taken when ``cap_cyc_valid`` is high, a job
runs, and ``cap_cyc_lane`` and ``cap_cyc_epoch`` equal those of the job.
Other pairs are ignored. A pass starts with a pair marked ``cap_cyc_first``
and holds C/2 pairs. A pair that arrives when the unit expects the start of a
pass and is not marked first is dropped. ``cap_cyc_last`` marks the last pair
of each pass and is checked by the bound checker only. Gaps within and
between the passes only delay the job. Taken pairs pass through an input
FIFO of eight pairs.

tkd_cap has no backpressure, and the unit cannot take pass 2 while it still
feeds the zero pairs that complete pass 1 (4,096 - C/2 of them for
C < 8,192). The unit therefore paces the second pass with
``cyc_cap_next``. It is a one-cycle pulse, sent once per job in the cycle
after the first cycle in which at most four zero pairs of pass 1 remain to
be fed. For C = 8,192 there are none, and the pulse comes three cycles after
the cycle in which the job was taken. tkd_cap latches
the pulse, and issues the first read of pass 2 only after it has issued the
last read of pass 1 and seen the pulse. The first pair of pass 2 must arrive
at least three cycles after the pulse, which the read latency of tkd_cap
guarantees. tkd_cap releases the capture when the last read of pass 2 has
been issued, so the unit has no release output.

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

Pass 1 scales the filtered samples by a block exponent k1 taken from their
first 32 samples, and feeds core A with the squared magnitude and core B
with the square:

::

   m      = max over n = 0 .. 31 of nb(v_re(n)) and nb(v_im(n))
   k1     = clamp(13 - m, 0, 7)
   u(n)   = sat(v(n) << k1, 16)                       per part
   a(n)   = sat(rnd(u_re^2 + u_im^2, 15), 16),  imaginary part 0
   b(n)   = (sat(rnd(u_re^2 - u_im^2, 15), 16), sat(rnd(2 u_re u_im, 15), 16))

with nb as on the tkd_cum page. The largest part of the first samples then
lies between 2^12 and 2^13, which leaves about 20 dB between the mean of
a(n) and its saturation for a carrier of steady level, and puts the mean of
a(n) some hundreds of LSBs above the rounding whatever the lane level
(GAIN in particular). Without k1 a lane at unity GAIN and D = 128 (about 61
LSB rms) gave a(n) of mostly 0 and 1, so the ``|x|^2`` spectrum was that of
the rounding and narrow carriers were reported with wrong rates. A level
that grows by more than about 12 dB after the first 32 samples saturates
a(n), and the line is then weaker. To find k1 before the first power, every
pair passes a level line of 18 pairs at the input of the generator.

The generator sums P = a(0) + ... + a(C-1) exactly. Before pass 2 the block
exponent k is chosen from P and k1 so that the scaled samples have a mean
power near 2^-4:

::

   L      = bitlen(P) - log2(C)
   k      = clamp(((13 - L) >> 1) + k1, 0, 7)
   w(n)   = sat(v(n) << k, 16)                        per part
   c2(n)  = w(n)^2, each part sat(rnd( , 15), 16)
   c4(n)  = c2(n)^2, each part sat(rnd( , 9), 16)      core A in pass 2
   c8(n)  = c4(n)^2, each part sat(rnd( , 13), 16)     core B in pass 2

The squarings round with shifts of 15, 9 and 13, gains of one, 64 and four,
so a constant envelope at RMS 0.25 gives c2 at 0.0625 and c4 and c8 at 0.25.
A part of c2 saturates only where ``|w|^2`` is at least 2^30, on or outside
the unit circle: where w_re is -32,768 and ``|w_im|`` at most 128, or where
``|w_re w_im|`` is at least 2^29 - 2^13, which needs both parts at half of
full scale or more. Peaks above about 1.4 times the RMS saturate in c4
and above about 1.2 times in c8. Saturation acts on each part separately,
which is not invariant under rotation. In c4 and c8 it keeps the line, at the
cost of some distortion of the background. In c2 it would form a line of its
own, because the error of a saturated c2 times c2^3 falls at zero lane
frequency in c8 whatever the carrier offset and the constellation. For that
reason c2 has a gain of one. A gain of four would saturate c2 from ``|w|`` of
0.5, which 32APSK carriers reach, and their zero-frequency line would then
pass the hint threshold.

Centroid
--------

The centroid comes from the lag-one sum of each filtered sample against the
raw sample before it, formed over pass 1:

::

   R1 = sum over n = 1 .. C-1 of v(n) conj(x(n-1))    exact, 46 bits per part

Its expected value is the spectrum of the capture weighted by the prefilter
response and by exp(j 2 pi f). The tap h(12) joins x(n-1) to v(n), so white
noise at the lane adds a real term of 0.318 of its power (h(12) / 2^15) to
R1, which pulls the angle toward zero in proportion to the noise. A carrier
at the lane centre is not moved by it. A centroid taken from the raw capture
alone would also weigh whatever lies in the outer half of the lane band.
At D = 4 that can be a neighbouring carrier of similar power, which moved
the centroid of a BPSK carrier at 0.23 of the lane rate by 0.08 of the lane
rate and put its x^2 line outside its window.

The scatter of the angle comes mostly from the symbols of the capture, not
from the noise, because the spectrum of C random symbols is uneven across
the band, so it falls only with C (Offset accuracy).

FFT cores
---------

Both cores are tkd_fft_sdf2 with LOG2N = 13, IN_W = 16, TW_W = 16 and
SHIFT_MASK = 13'h1F00 (stages 8 to 12 halve), so OUT_W = 24. The power of
bin k is P(k) = re^2 + im^2, exact in 48 bits from 12 x 12 partial products.

Search windows
--------------

With the occupied bandwidth as a rate word, BW = B << (dcode + 22) (the
bandwidth in cycles per lane sample times 2^32), its bin count
bw = B << (dcode + 3), the bin counts widened by the margin M = 4,
bw_lo = max(0, B - M) << (dcode + 3) and bw_hi = (B + M) << (dcode + 3),
and the bin of the lowest rate of the block, kr = (RATE_MIN << dcode) >> 19
with RATE_MIN = 19,088,744 (500 ksym/s at D = 4), the windows are:

============== ============================================================
Spectrum       Window
============== ============================================================
``|x|^2``      k from max(kr - 1, (bw_lo 43691) >> 16) to
               min(4094, (bw_hi 68985) >> 16), rate between bw_lo/1.5 and
               bw_hi/0.95 and not below 500 ksym/s
x^n, n = 2,4,8 signed bins c - h .. c + h, taken modulo 8,192, with the
               centre c = (n a) >> 3 and the half-width
               h = clamp((bw 21845) >> 16, 1, 4095)
============== ============================================================

a is the centroid angle (below), so c is n times the centroid offset in bins.
The x^n spectra also carry lines at n f0 plus and minus the symbol rate, and
a window centred at zero and wide enough for the tuning error of a lane at
large D can let those win. Centring on the centroid and keeping the half-width to a third of the
occupied bandwidth (less than half the rate) keeps them out. The centroid
is complete when the last pair of pass 1 leaves the prefilter, before the
first bin of pass 1.
For each spectrum the search keeps the largest P(k) in its window (the lowest
signed index on ties), the sum S of P over the window and the window size
n_w. Bins stream in bit-reversed order, which the search does not need.

The ``|x|^2`` search compares the score P(k) << t(k) instead of P(k). The
tilt t(k) is the number of the bins 2,028, 2,952, 3,416, 3,664, 3,828 and
3,964 that k reaches, which is floor(log2(B(0) / B(k))) for B the
autocorrelation of the prefilter power response on the 8,192-point grid
(``python3 tkd_float_cyc.py tilt``). B is the shape of the ``|x|^2``
background of white noise at the lane, and it falls by 6.6 octaves from
k = 0 to half the lane rate, so the scores see that background flat within
an octave. Without the tilt, a background peak at low k beat lines near
half the lane rate whose quality against their local background was well
above the threshold (310 and 453 for the two misses of roll-off 0.2 and
0.35 at D = 256 with B = 8, up to 466 at roll-off 0.1). The line quality and
the window sums use P(k) itself.

The floor kr - 1 keeps the window off the rates below the block's range.
When the margin M makes bw_lo zero (B of 4 bins or fewer), the window would
otherwise start at bin 2, and a background peak far below the rate of the
carrier could pass the threshold (one was reported at 0.03 Msym/s). A
carrier below 500 ksym/s has its line below the window and is reported
BANDWIDTH or LOW_QUALITY. The peak of a rate reported OK lies at bin kr or
above, so the rate is at most 1.5 bins below 500 ksym/s.

The margin M, in bins of fs/4096, covers the error of B that tkd_psd leaves
on a carrier a few bins wide, which reached four bins at 16 frames per
period and Es/N0 of 6 dB in ``cyc_narrow_rate``. At D = 128 and 256 a
carrier spans at most 16 bins, and without the margin its rate can lie
outside bw/1.5 to bw/0.95. For a wide carrier the margin is small against
the range of roll-offs that the window allows.

The window of ``|x|^2`` is empty when (bw_lo 43691) >> 16 exceeds 4,094
(see LOW_SPS below) or when (bw_hi 68985) >> 16 is below kr - 1, which
happens only for B = 0. k_n, the peak of x^n, is the signed index s in c - h .. c + h of the
bin s modulo 8,192 that holds the peak. It is not reduced to -4,096 .. 4,095,
so the offset is the n-th root nearest the centroid. The window size is
n_w = 2h + 1.

The complex bins 0 to 4,095 of the ``|x|^2`` spectrum are written into the
spectrum store, a tkd_ram_1r1w of 4,096 words of 48 bits addressed by k,
as they leave core A in its first frame. Once the rate peak is known, the
unit reads bins k - 64 to k + 64 (within 1 to 4,095) back, one a cycle, for
X(k-1), X(k) and X(k+1) of the interpolation and for the local background
of the line quality. This happens during the flush, long before the last
bin of pass 2.

The x^n spectra have line stores of their own, each a tkd_ram_1r1w of 4,096
words of 49 bits addressed by the pair index j (bins j and j + 4,096 leave
the core together). For every pair with a bin in the window, the store keeps
the better bin of the two by the order of the peak search (higher power, then
lower key) as its complex value and a bit that tells which of the pair it
is. One store takes x^4 from core A. The other takes x^2 from the first frame
of core B and then x^8 from the second. The x^8 writes pass a delay of
CYC_NEAR_DELAY = 12 cycles before the store, so the x^2 reads, which start
right after the x^2 peak is known, finish before the first of them lands.
Pairs without a bin in the window are not written, and their words are never
read as neighbours.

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
below 0.002 bin. The value of delta in Q.19 is m shifted left by e + 19, or
right by -(e + 19) with trn, before the clamp. The products of num and den
are exact (the unit forms them from 15 x 15 partial products), and rec uses
the shared reciprocal with x = m of den. When den is zero, f is zero and the
reciprocal is not asked.

Line interpolation
------------------

The peak k_n of each x^n spectrum is interpolated with the estimator and the
G of the rate. The unit reads bins k_n - 1, k_n and k_n + 1, modulo 8,192,
from the line store. The key of a bin is its place s - (c - h) in the
window, 0 to 2h. A neighbour is held when its key lies in the window (the key
of the peak at least 1 for k_n - 1, at most 2h - 1 for k_n + 1) and the store
word at its pair index holds that bin, not the other bin of its pair.
With both neighbours held, the fraction f_n in Q.19 is formed from X(k_n - 1),
X(k_n) and X(k_n + 1) exactly as f of the rate, clamped to half a bin, and f_n
is zero when den is zero. When a neighbour is not held, f_n is zero and the
offset falls back to the bin centre. A neighbour is missing only at the edge
of the window, or in a window wider than 4,096 bins where the other bin of
its pair is larger.

The three lines are interpolated whatever the hint, one after the other on
the engine of the rate interpolation, which serves the rate first. x^2 is
done during the flush, x^4 and x^8 after the last bin.

Quality, hint and offset
------------------------

The line quality of a spectrum is the peak over the mean of a background, in
Q.6 log2, with L the function of the tkd_psd page applied to the unsigned
integer. Q is 0 when the peak power is 0, so that a spectrum without power
(an all-zero capture) shows no line. Otherwise Q is given by the formulas
below. Q is a 16-bit two's complement value and can be negative. It is
compared as a signed number with the unsigned threshold register, and Q
reaches a threshold when Q >= threshold. For ``|x|^2`` the background is
local: the n_b bins j with 4 <= ``|j - k|`` <= 64 and 1 <= j <= 4095, read
back from the spectrum store, with the sum S_b of their P(j), and
Q = L(P(k)) - L(S_b) + L(n_b). The spectrum of
``|x|^2`` is not flat across the window, and a mean over the whole window
let spurious peaks at roll-off 0.05 through. For x^n the background is the
window, Q = L(Pmax) - L(S) + L(n_w). The hint is PSK2 when Q of x^2
reaches the hint threshold, else PSK4 for x^4, else PSK8 for x^8, else NONE.
QPSK and both QAM classes give PSK4, and the APSK classes give NONE.

============ ================================== ========
Hint         Offset, cycles per sample x 2^32   SRC
============ ================================== ========
PSK2         (k2 << 18) + (f2 >>> 1)            LINE
PSK4         (k4 << 17) + (f4 >>> 2)            LINE
PSK8         (k8 << 16) + (f8 >>> 3)            LINE
NONE         a << 16                            CENTROID
============ ================================== ========

k_n is the signed peak bin of x^n defined under Search windows and f_n its
fraction under Line interpolation, so the offset is ((k_n << 19) + f_n) / n
rounded toward minus infinity, taken modulo 2^32. a is the CORDIC angle of
tkd_car applied to R1, as a signed 16-bit fraction of a turn. For a spectrum
symmetric about its centre and inside the prefilter passband, the angle of
R1 is exactly 2 pi times the centre frequency. The angle is computed as follows, with t(i) = round(2^16
atan(2^-i) / (2 pi)) = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20,
10, 5, 3, 1:

::

   a = 0                                       if R1 = 0
   s = max(0, max(nb(R1_re), nb(R1_im)) - 15)  nb as on the tkd_cum page
   I = R1_re >> s,  Q = R1_im >> s             arithmetic shifts, 18-bit I and Q
   z = 0, or z = 2^15 with I = -I, Q = -Q      when I < 0
   for i = 0 .. 13
       if Q >= 0:  I, Q, z = I + (Q >> i), Q - (I >> i), z + t(i)
       else:       I, Q, z = I - (Q >> i), Q + (I >> i), z - t(i)
   a = z modulo 2^16, as a signed value

Result and unknown rate
-----------------------

The rate is reported as unknown, with the first status that applies:

============= ===================================================================
Status        Condition
============= ===================================================================
LOW_SPS       the window is empty because (bw_lo 43691) >> 16 exceeds 4094, or the
              peak lies on bin 4094 of a window that the clamp cut short: the
              line is at or beyond half the lane rate, fewer than 2 samples
              per symbol
BANDWIDTH     the ``|x|^2`` peak lies on the first or the (unclamped) last bin
              of its window, so the line is outside the range the occupied
              bandwidth and the block's rates allow (two merged carriers and
              carriers below 500 ksym/s give this or LOW_QUALITY)
LOW_QUALITY   Q of ``|x|^2`` below the rate threshold (weak line, roll-off 0.05)
OK            otherwise
============= ===================================================================

An empty window for B = 0 gives BANDWIDTH.

With status OK the roll-off bank comes from the ratio of the occupied
bandwidth to the rate, with the bandwidth taken one bin wider than B:

::

   BW1  = (B + 1) << (dcode + 22)
   n    = number of b in 0 .. 5 for which 40 BW1 >= rate (43 + 2b)
   bank = max(n, 3) for B <= 32, otherwise n

n is alpha rounded to the nearest bank from that ratio. The extra bin and
the floor keep the bank from being read low, which is the harmful error,
because the gains of tkd_tim fall with the bank (those of bank 0 are 4.6
times those of bank 3). The width that tkd_psd reports is quantised to one
bin and its edge correction takes off whole bins, so a carrier of a few
tens of bins is reported one to three bins narrower than Rs (1 + alpha). At
B of 32 bins or fewer one bin is worth about 0.75 of a bank or more, and the
width cannot tell roll-off 0.05 from 0.2. Such a carrier gets bank 3 (alpha
0.2) unless its width gives a higher bank. A carrier of roll-off 0.05 or
0.1 at B of 32 or fewer therefore gets bank 3 or above, which lowers the
loop bandwidth of its timing loop but keeps the loop stable. The result
fields are:

====== ===================================================================
Field  Value
====== ===================================================================
RATE   rate word, also with a status other than OK. 0 for an empty window
OFFSET offset of the hint table, for every status
QUAL   Q of ``|x|^2``, 0 for an empty window
HINT   hint, for every status
BANK   roll-off bank with status OK, otherwise 0
STATUS OK, LOW_QUALITY, BANDWIDTH, LOW_SPS or ABORT
SRC    LINE or CENTROID, with the hint
EPOCH  epoch of the job
LANE   lane of the job
====== ===================================================================

``sch_cyc_abort`` is taken while a job runs, that is while
``cyc_sch_job_ready`` is low. The unit then returns a result with status
ABORT, the lane and epoch of the job and all other fields zero in the next
cycle, and is ready again in that cycle. An abort while the unit is idle, or
in the cycle of a normal result, is ignored. A normal result is valid for one
cycle, and ``cyc_sch_job_ready`` is high from that cycle on.

The thresholds are registers in Q.6 log2. The rate threshold should be
11 dB (234), the lowest value tried at which no roll-off 0.05 capture of the
prototype run was reported with a wrong rate. The hint threshold should be 14 dB
(298): in the prototype (``make -C dv/model/py hint``, 60 captures per
class and Es/N0, offset within one tkd_psd bin, all decimation codes) no
spectrum without a line reached 12 dB, while the line that sets the hint
was above 14 dB in at least 95% of the captures for BPSK from 6 dB, QPSK
from 6 dB, 16QAM from 10 dB and 8PSK at 15 dB. 8PSK at 10 dB and 16QAM at
6 dB mostly give NONE and fall back to the centroid. These figures are for
C = 8,192. At C = 2,048 the x^4 line of a QAM carrier is about 6 dB weaker,
and a 64QAM carrier at about 40 dB gave NONE in 4 of 12 captures, with x^4
qualities of 255 to 284 (tkd_cum page, Other splits). The classifier does
not depend on the offset of the line, because its default tree uses the lag
features of tkd_cum, which hold at the centroid error of 15 dB given
below.

The unit test ``cyc_apsk_hint`` (``make -C dv/unit/cyc run``) analyses 80
captures of 32APSK carriers from the tkd_ddc model at D = 4, 60 at
C = 4,096 and 20 at 2,048, at 23 to 28 Msym/s, roll-off 0.2 to 0.35, Es/N0
20 to 30 dB and tuned 0.4% to 1.5% of the rate off the carrier. It requires
HINT NONE and the centroid offset in every capture and every result equal to
the bit-true model. At seed 1 every capture gave NONE, and the highest x^8
line quality was 236 (11.1 dB).

Offset accuracy
---------------

The offset error of the line that sets the hint, in units of the symbol rate,
is given below as the 95th percentile of the floating-point prototype
(``make -C dv/model/py hint``, 60 captures per class and Es/N0, C = 8,192,
the rest as for the hint threshold). The bin centre column is the same run
without the interpolation. These are prototype figures, not hardware results.

====== ====== ===== ============ ==========
Class  Line   Es/N0 interpolated bin centre
====== ====== ===== ============ ==========
BPSK   x^2    6 dB  8.1e-6       1.3e-4
BPSK   x^2    10 dB 3.4e-6       1.3e-4
BPSK   x^2    15 dB 2.2e-6       1.2e-4
QPSK   x^4    6 dB  1.3e-5       6.3e-5
QPSK   x^4    10 dB 7.3e-6       6.2e-5
QPSK   x^4    15 dB 4.4e-6       6.3e-5
16QAM  x^4    6 dB  2.2e-5       4.4e-5
16QAM  x^4    10 dB 1.5e-5       5.1e-5
16QAM  x^4    15 dB 1.0e-5       6.2e-5
8PSK   x^8    15 dB 8.0e-6       3.2e-5
====== ====== ===== ============ ==========

16QAM at 6 dB had a line in 20 of its 60 captures, 8PSK at 10 dB in 2, so
those rows are thin or left out. Every capture with a line hint had both
neighbours held. The error left is
noise on the neighbours, so it falls with the line quality. The goal of a
turn of the x^n phase below about 0.5 rad over 8,192 symbols (1e-5 of the
rate for x^4, 5e-6 for x^8) is met for QPSK from 10 dB and for BPSK, but not
for 16QAM below 15 dB, QPSK at 6 dB or 8PSK at 15 dB.

The bit-true unit test ``cyc_offset_interp`` (``make -C dv/unit/cyc run``)
measures the RTL against the channel's offset over 60 captures at C = 8,192
for each of BPSK, QPSK and 8PSK at 15 dB and QPSK at 10 dB. It requires the
95th percentile to stay within twice the prototype figure of the row
(4.4e-6, 8.8e-6, 1.6e-5 and 1.46e-5) and every result to equal the bit-true
model. It gave 2.6e-6, 4.8e-6, 5.7e-6 and 6.7e-6, with both neighbours held
in every capture.

The centroid error is 5.8e-3 to 2.8e-2 of the rate (95th percentile, 6 to
15 dB, all six classes), and 5.8e-3 to 1.2e-2 at 15 dB, with white noise at
the lane (``make -C dv/model/py hint``). The raw factor of R1
keeps the noise of the outer half of the band, so this is up to about 1.5
times the figure of a centroid from the raw capture alone (3.5e-3 to
1.8e-2), still well inside the x^8 window (a 24th of the occupied
bandwidth). The offsets in the table above are the same with either
centroid.

For 16APSK and 32APSK the centroid sets the offset, and the residual it
leaves must stay below 1/32 of the rate (tkd_car page, APSK offset
estimate). The bit-true unit test ``cyc_centroid_range`` (``make -C
dv/unit/cyc run``) analyses such carriers at D = 4, 4.0 samples per symbol,
roll-off 0.2 and Es/N0 16 to 17 dB, half of them tuned exactly to the
carrier and half up to half a tkd_psd bin off it. It requires every offset
within 1/32 of the rate and every result equal to the bit-true model. At
seed 1 the RTL gave these errors in units of the rate, every result equal
to the model:

====== ======== ================ ======= ==================
C      captures 95th percentile  largest 1/32 or beyond
====== ======== ================ ======= ==================
2,048  400      2.25e-2          3.84e-2 3
4,096  200      1.65e-2          2.22e-2 0
8,192  200      1.06e-2          1.46e-2 0
====== ======== ================ ======= ==================

The range is not met at C = 2,048 (Open numbers).

Rate accuracy
-------------

Figures of the floating-point prototype (``make -C dv/model/py cyc``, QPSK,
300 captures per row, normalized rate inside the decimation rule, roll-off
0.2 to 0.35, random timing and offset, occupied bandwidth known to 3% rms).
A capture reported as unknown counts as outside. The prototype searches
bw/1.5 to bw/0.95 without the margin M, the floor kr - 1 and the tilt.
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

The bit-true unit test (``make -C dv/unit/cyc run``, test
``cyc_rate_accuracy``, rate threshold 234, 300 captures per row) gave these
figures on the RTL, every result equal to the bit-true model:

====== ====== ============ ========== =======
C      Es/N0  within       95th pct   unknown
====== ====== ============ ========== =======
8,192  6 dB   0.980        9.7e-5     6
4,096  6 dB   0.873        unknown    30
2,048  6 dB   0.513        unknown    113
8,192  10 dB  1.000        5.2e-5     0
====== ====== ============ ========== =======

Without a threshold the line search and the interpolation meet the target
at C = 8,192, so the quality statistic is the weak point. At C = 2,048 the
line is often too weak at 6 dB, and the residual rate error left to the
Gardner loop is up to about 5e-4 at 10 dB.

Narrow carriers are covered by ``cyc_narrow_rate``. QPSK carriers of 2 to 40
bins of fs/4096 (roll-off 0.1, 0.2 and 0.35, two of each) are measured by
the tkd_psd model from two periods of ADC samples at 4 and 16 frames. At 16
frames every carrier whose entry is 16 bins or less then passes the tkd_ddc
model, tuned to the entry at D = 256 (up to 8 bins) or 128, and a capture
of C = 8,192 lane samples is analysed with B from the entry, at unity
GAIN. Their rates run from 0.16 to 1.6 Msym/s, so about 40% of them lie
below the range of the block. A first OK result below the confirm level of
tkd_sch (tkd_sch page, section Rate confirmation) is followed by a second
capture of the same carrier, and the rate that tkd_sch would take is
counted as well. The RTL gave these figures, every result equal to the
bit-true model (``cyc_narrow_rate`` at seed 1, ``cyc_narrow_accuracy`` the
same sweep at seed 2):

========= ====== ======== ======= ============ ============ ======= ============
Test      Es/N0  analyses below   in range     in range     wrong   width error
                          500 k   0.2 to 0.35  roll-off 0.1
========= ====== ======== ======= ============ ============ ======= ============
rate      6 dB   46       16      18 of 18     9 of 10      0       -4 to +2
rate      15 dB  52       22      18 of 18     10 of 10     0       -2 to +1
accuracy  6 dB   48       18      18 of 18     7 of 10      0
accuracy  15 dB  54       24      18 of 18     8 of 10      0
========= ====== ======== ======= ============ ============ ======= ============

"below 500 k" counts the carriers below 495 ksym/s, none of which was
reported OK, and the "in range" columns give the analyses of carriers from
500 ksym/s within 2.5e-4 from tkd_cyc alone. "wrong" counts OK results more
than 2.5e-3 off, from tkd_cyc alone and in the rate that tkd_sch takes. The
width error is that of the entry against Rs (1 + alpha) in bins, and every
rate lay inside its window. Of the 40 in-range roll-off 0.1 analyses, 34
were within 2.5e-4 from tkd_cyc alone and 29 in the rate that tkd_sch
takes, because their first rates often lie below the confirm level and the
second capture (11 in all) did not always repeat them.

Before the floor kr - 1 and the tilt, the same sweeps gave two wrong rates
from tkd_cyc alone (roll-off 0.1, line qualities 234 and 242, rates low by
55% and 89%), 55 of the 80 carriers below 500 ksym/s were reported OK, and
the in-range carriers of roll-off 0.2 and 0.35 at 6 dB were within 2.5e-4 in
34 of 36. With the floor alone, 35 of 36 were. The misses were D = 256
carriers with B = 8, whose line near half the lane rate was clear against
its local background but lower in power than the background at low k.

The bit-true model on captures of seeds 3 and 4 of the same sweep (held
out, not part of a make target) gave 35 of 36 in-range carriers of
roll-off 0.2 and 0.35 at 6 dB within 2.5e-4, no wrong rate and no carrier
below 495 ksym/s reported OK. The miss was a D = 256 carrier with B = 8 and
its line at quality 240. Both tests also run the bit-true model on every
capture scaled by 16, as a lane at GAIN 0x1000 would be, and its counts
within 2.5e-4 and wrong were those of the RTL in all four rows.

Roll-off bank accuracy
----------------------

``cyc_bank_rolloff`` of ``make -C dv/unit/cyc run`` measures the entry width
with the tkd_psd model at 16 frames per period for QPSK carriers of 5 to 320
bins of fs/4096 (the entries of D = 4 to 256), roll-off 0.05 to 0.35, two
carriers per setting. Each carrier is taken at 25 dB and at the highest
Es/N0 up to 40 dB that keeps it below clipping at the ADC (29 to 40 dB),
with the edge settings after reset and with those of the eight-lane tests
(off threshold 0x100). The pulse spans 64 symbols, because a roll-off 0.05
pulse cut at 24 symbols has sidelobes that widened its entry by up to 19
bins at 35 dB. At seed 1 the results were:

=========================== ================== ============== ==============
Carriers                    B - Rs (1 + alpha) bank, former   bank, present
=========================== ================== ============== ==============
5 to 28 bins, alpha 0.2     -3 to 0, mean -1.5 0 to 3         3 to 6
5 to 28 bins, alpha 0.05    -2 to 0, mean -0.6 0              3 or 4
40 bins, alpha 0.05 to 0.35 -4 to -1           0 to 4         0 to 5
80 to 320 bins, alpha 0.05  -6 to 1            0              0 or 1
80 to 320 bins, alpha 0.2   -15 to -2          1 to 3         2 or 3
80 to 320 bins, alpha 0.35  -24 to -3          4 or 5         4 to 6
=========================== ================== ============== ==============

The banks are those of the rule with the true rate. Over all entries of 28
bins or fewer the width was 4 bins narrower to 1 bin wider than
Rs (1 + alpha), and 1.4 bins narrower on average. The test also analyses 20
roll-off 0.2 carriers of 6 to 30 bins through the tkd_ddc model at the
decimation of tkd_sch (D = 64 to 256). Every rate was within 2.5e-3, and
the banks were 3 (18 analyses) and 6 (2), equal to the bit-true model.
The former rule gave the same carriers banks 0 (6), 1 (8), 2 (4) and 3 (2).
Of 48 roll-off 0.05 carriers of 100 to 380 bins (D = 4 to 16), analysed
with a rate threshold of 0, four gave a rate within 2.5e-3, all on bank 0. The others gave the rate of a background
peak, as most roll-off 0.05 lines are too weak at C = 8,192.

Cycles
------

The prefilter takes six stages per pair (pre-add, multiply, three adder
levels, rounding) after a lookahead of six pairs. In the generator every
pair first passes the level line, which advances with each pair taken. The
OR of the magnitude bits of the first 16 pairs of pass 1 is registered as
the pairs arrive, k1 a cycle later, and the shift by k1 is the last slot of
the line, so the first pair is scaled when the 18th arrives. Pass 1 then
takes three stages. k is known seven cycles after the last pair of pass 1
has left the level line, so pass 2 passes an eight-cycle delay before the
shift and then takes ten stages (the shift and three squarings of multiply,
sum and rounding). x^4 is delayed to leave
with x^8, so both cores take their input in the same cycles. The bin power
takes five stages (magnitudes, 12 x 12 partial products, two sums and a
carry), the search eight. The centroid angle is ready about 25 cycles after
the last pair of pass 1 leaves the prefilter, while the cores still wait for
their first bin, which follows that pair by the 18 pairs of the level line
and 4,138 - 4,096 = 42 pairs of core input, plus the stages of the
generator, the core and the bin power. The rate interpolation, the
background sum, the x^2 interpolation and the line qualities run sequentially during the flush. After the last bin
remain the x^4 and x^8 qualities, the reads of the x^4 and x^8 neighbours
(eight cycles each, the x^8 reads 14 cycles after its peak), the two
fractions (about 40 cycles each, of which 12 wait for the reciprocal) and
the result.

The prefilter input sees 12,354 pairs (two passes of 4,096 and the flush of
4,162). With a capture pair in every cycle from the first cycle of the job,
the pipeline and the final steps add less than 164 cycles, also when the
shared reciprocal serves its other ports first, so a job ends at most 12,520
cycles after its start, below the required 13,000 and the default budget of
16,384. Every cycle in which the unit waits for a capture pair delays the
result by one cycle. The bound checker asserts the 12,520 cycles plus the
waiting cycles.

Every stage holds at most one product of 16 x 16 bits or less (the
prefilter products are 17 bits by a constant tap) and one sum of at most 32
bits. Powers and window sums are split at bit 24 or 31 and their carries are
added a cycle later. The lag-one products stay split into a signed upper part
and an unsigned lower 16 bits until the accumulator, whose lower 16 bits pass
a signed carry to the upper sum a cycle later.

The search compares a 54-bit score (the 48-bit power shifted by its tilt,
which is taken from the bin in the window stage and applied in the next)
with its bin key as two 27-bit halves and the key, each giving greater and
equal. The tilt travels with the running peaks, and the power of the peak is
the chosen score shifted back. For the better bin of a pair the
partial results are registered and joined in the next stage. The better
bins of the pairs go in turn to two running peaks, so the bins of one running
peak are at least two cycles apart, and the compare against it is also
registered and joined in the next stage. Three cycles after the last bin of
a frame the better of the two running peaks is chosen the same way.
The 64-bit interpolation sums are folded by their sign in one stage, their
leading ones are counted per 16-bit part in the next and the counts are
joined in a third. Leading-one counts of the log2 inputs are taken per
16-bit part in one stage and joined in the next. The products of the interpolation
multiplier fit 32 bits and are counted in one stage. The offset words of
the three lines are formed in a register stage of their own (one 32-bit
add), ahead of the hint choice.

Structure
---------

``tkd_cyc`` holds the job and result registers, the capture of the search
results, the start of the interpolation, the line offsets and the status and
hint decision. The steps of the analysis are placed in these modules:

======================== ===================================================
Module                   Contents
======================== ===================================================
``tkd_cyc_input``        capture match, input FIFO, pass tags, zero pairs and
                         ``cyc_cap_next``
``tkd_cyc_lag``          lag-one sum R1
``tkd_cyc_cordic``       centroid angle a
``tkd_cyc_window``       search windows from B, the decimation code and a
``tkd_cyc_prefilter``    half-band prefilter
``tkd_cyc_gen``          power generator, block exponent k (with
                         ``tkd_cyc_square``)
``tkd_cyc_spectra``      the two FFT cores, the bin powers
                         (``tkd_cyc_bin_power``) and the spectrum store
``tkd_cyc_search``       window test, peak and window sum of one core and
                         the better bin of each pair for the line store, two
                         instances
``tkd_cyc_near``         line stores of x^2, x^4 and x^8, reads of the
                         neighbours of the x^n peaks
``tkd_cyc_interp``       read-back of the spectrum store, local background,
                         rate interpolation and the fractions of the x^n
                         peaks
``tkd_cyc_lines``        issue of the four line qualities to
                         ``tkd_cyc_quality`` (with ``tkd_cyc_log2``) and
                         their results
``tkd_cyc_bank``         roll-off bank
======================== ===================================================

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
``cap_cyc_valid``         in  1                               a sample pair is present
``cap_cyc_data``          in  2 x TKD_CPX_W                   samples 2n (low half) and 2n + 1
``cap_cyc_first``         in  1                               first pair of a pass
``cap_cyc_last``          in  1                               last pair of a pass
``cap_cyc_lane``          in  TKD_LANE_W                      lane of the pair
``cap_cyc_epoch``         in  TKD_EPOCH_W                     epoch of the pair
``cyc_cap_next``          out 1                               pulse, tkd_cap may start pass 2
``reg_cyc_rate_th``       in  16                              rate quality threshold, Q.6 log2, latched at job start
``reg_cyc_hint_th``       in  16                              hint quality threshold, Q.6 log2, latched at job start
``cyc_recip_req``         out 1                               reciprocal request, held until acknowledged
``cyc_recip_x``           out 24                              x of the request (m of den)
``cyc_recip_tag``         out 8                               tag, bit 0 tells the job from the previous one
``recip_cyc_ack``         in  1                               ``ack`` of this port of tkd_recip_share
``recip_cyc_valid``       in  1                               ``out_valid`` of tkd_recip_share for this port
``recip_cyc_tag``         in  8                               ``out_tag``
``recip_cyc_zero``        in  1                               ``out_zero``
``recip_cyc_mant``        in  16                              ``out_mant``
``recip_cyc_exp``         in  6                               ``out_exp``
========================= === =============================== ===========================================

A reciprocal request is held until it is acknowledged, also across an abort,
and a result whose tag is not that of the running job is ignored.

Reset
-----

``rst_n`` clears the job state, the pass counters and the pipeline valid
bits. The FFT cores are reset with the unit. The start of a job and an abort
clear the same state synchronously. The cores are not cleared by an abort,
because the first pair of the next job carries ``in_first`` and resyncs
them, and bins of an earlier job are ignored until the next job has fed its
first pair.

Open numbers
------------

The width of a wide carrier is measured where its raised-cosine skirt
crosses the off level, so it falls short of Rs (1 + alpha) in proportion to
alpha, the more the lower the level of the carrier above the off level. In
``cyc_bank_rolloff`` roll-off 0.2 carriers of 80 to 320 bins got bank 2 in
most settings, one below their roll-off, and roll-off 0.35 ones with the
raised edges at 25 dB got bank 4. The gains of bank 2 are 1.3 times those of
bank 3. A correction in proportion to the width would move roll-off 0.05
carriers above bank 1 where the entry is a few bins too wide, and has not
been made.

At C = 2,048 the centroid of an APSK carrier lies 1/32 of the rate or more
from the carrier in about one capture in 130 (3 of 400 in
``cyc_centroid_range``, 32APSK at 3.18e-2 and 3.84e-2, 16APSK at 3.38e-2).
tkd_car cannot take such a residual, so the lane turns by one outer point
per symbol after its decision while its records look normal. The scatter
comes from the symbols, so a higher Es/N0 does not help, and a lane whose
quota allows only C = 2,048 (four blocks) cannot avoid it. A centroid that
weighs the band edges more than the flat top would scatter less, but none
is in the design.

The pull of the noise on the centroid of a carrier away from the lane
centre (section Centroid) has not been measured by a make target. It grows
with the noise and with the offset in lane samples, which is largest at
large D. The quality
statistic does not fully separate weak 6 dB lines from the spurious peaks at
roll-off 0.05. In the prototype the rate target at 6 dB is missed by 1%,
while the bit-true test (see Rate accuracy) meets it. In ``cyc_unknown_rate``
of ``make -C dv/unit/cyc run``, one roll-off 0.05 capture of 300 at 15 dB
passed the rate threshold of 234 with a rate error above 2.5e-3 (line
quality 240), 222 were reported unknown and 77 within 2.5e-4, the RTL being
equal to the bit-true model, where the prototype run had none at 11 dB.
Before the tilt, 299 were unknown and the wrong one had quality 243. The threshold has not been changed, because
a higher one costs accuracy at 6 dB.

Narrow carriers below 500 ksym/s are never reported with a rate, which
follows the range of the block. Narrow carriers of roll-off 0.1 inside the
range are within 2.5e-4 in 34 of 40 analyses (see Rate accuracy), and the
95% target is not claimed for roll-off 0.1. The tilt assumes that the
``|x|^2`` background is that of white noise through the prefilter. Apart
from the BPSK lane of ``cyc_bpsk_hint``, whose neighbours lie in the outer
half of its band and which was within 2.5e-4 in 12 of 12 captures, lanes
with a background of another shape have not been measured.

The 8PSK carrier of ``top_eight_rolloff01`` at 0.62 Msym/s and roll-off 0.1
(D = 256, C = 2,048) was reported LOW_QUALITY in every capture of a block
model run (line quality 139 to 209) before the floor and the tilt. Before
k1, pass 1 reduced ``|x|^2`` of this lane at unity GAIN to values of 0 to 2,
a threshold on the envelope, which gave its line at quality 482. The same
lane at GAIN 0x400 or 0x1000 gave LOW_QUALITY also before k1. A detector
with a stronger line at small roll-off is not in the design.

The two line stores map to 32 regfile macros of 128 x 64 each by the tiling
rule of ``tkd_ram_1r1w``, about 29,800 um2 with their halos. The unit has
not been synthesized with them yet.
