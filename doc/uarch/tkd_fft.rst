FFT core
========

``tkd_fft_sdf`` is a radix-2^2 single-path delay feedback FFT of N = 2^LOG2N
points. It takes one complex sample per ``in_valid`` cycle in natural order and
delivers one bin per cycle in bit-reversed order. ``tkd_psd`` uses it at 4,096
points. ``tkd_fft_sdf2`` takes two samples per cycle. It runs two half-size
``tkd_fft_sdf`` cores on the even and the odd samples and joins them in a final
radix-2 stage, so that bins k and k + N/2 leave together. ``tkd_cyc`` uses two
of them at 8,192 points. Block floating point is handled by the cyclic unit
around the core, not inside it.

The core is a chain of LOG2N radix-2 butterfly stages. Stage s has a feedback
delay of D = 2^(LOG2N-1-s) samples. Stages are taken in pairs. The even stage
of a pair is a plain butterfly, the odd stage applies the trivial -j rotation,
and a complex twiddle multiplier follows the pair. The multiplier after the last
pair is omitted when LOG2N is even, because all its twiddles are 1. When LOG2N
is odd, the chain ends with one plain radix-2 stage after the last multiplier.

Every register of the datapath moves only on cycles in which a sample was
accepted. A cycle without ``in_valid`` changes nothing inside the core, so a
frame leaves the core while later input arrives. A user that needs the last
frame out must push further samples (zeros, for example) behind it.

Parameters
----------

============== ======= ==========================================================
Parameter      Default Meaning
============== ======= ==========================================================
``LOG2N``      12      log2 of the number of points, 2 to 13 (3 to 13 for
                       ``tkd_fft_sdf2``)
``IN_W``       16      width of each input component, two's complement
``OUT_W``      28      width of each output component, which must equal
                       IN_W + LOG2N minus the number of set bits of SHIFT_MASK
``TW_W``       16      twiddle width. The ROM is generated for 16 bits, and
                       another width needs the ROM regenerated
                       (``scripts/gen_fft_twiddle.py --width``)
``SHIFT_MASK`` 0       bit s set makes stage s halve its output
============== ======= ==========================================================

The defaults are those of ``tkd_fft_sdf``. ``tkd_fft_sdf2`` defaults to
LOG2N = 13 and OUT_W = 29.

Ports
-----

``tkd_fft_sdf``:

============== ========= ========== ===============================================
Port           Direction Width      Description
============== ========= ========== ===============================================
``clk``        in        1          clock
``rst_n``      in        1          asynchronous reset, active low
``in_valid``   in        1          a sample is present
``in_first``   in        1          the sample is position 0 of a frame
``in_re``      in        IN_W       real part
``in_im``      in        IN_W       imaginary part
``out_valid``  out       1          a bin is present
``out_first``  out       1          first bin of a frame (output position 0)
``out_last``   out       1          last bin of a frame (output position N-1)
``out_bin``    out       LOG2N      natural index of the bin
``out_re``     out       OUT_W      real part
``out_im``     out       OUT_W      imaginary part
============== ========= ========== ===============================================

``in_first`` is read only together with ``in_valid``. ``out_first``,
``out_last``, ``out_bin`` and the data are meaningful only while ``out_valid``
is high.

``tkd_fft_sdf2`` has the same parameters and control ports. Its data ports
differ:

============== ========= ========== ===============================================
Port           Direction Width      Description
============== ========= ========== ===============================================
``in0_re``     in        IN_W       real part of the even sample 2n
``in0_im``     in        IN_W       imaginary part of the even sample 2n
``in1_re``     in        IN_W       real part of the odd sample 2n + 1
``in1_im``     in        IN_W       imaginary part of the odd sample 2n + 1
``out_bin``    out       LOG2N-1    bin index k of ``out0``
``out0_re``    out       OUT_W      real part of bin k
``out0_im``    out       OUT_W      imaginary part of bin k
``out1_re``    out       OUT_W      real part of bin k + N/2
``out1_im``    out       OUT_W      imaginary part of bin k + N/2
============== ========= ========== ===============================================

A frame of ``tkd_fft_sdf2`` is N/2 input pairs and N/2 output pairs.
``in_first`` marks the pair holding samples 0 and 1, ``out_first`` the pair of
bins 0 and N/2, and ``out_last`` the pair of bins N/2-1 and N-1.

Arithmetic
----------

The core is bit-exact to the following frame model. All values are integers,
``L`` is LOG2N and ``b(s)`` is bit s of SHIFT_MASK. Complex values are pairs
(re, im). Bit i of an integer q is ``(q >> i) & 1``.

::

   z[q] = (in_re, in_im) of frame sample q, q = 0 .. N-1

   for s = 0 .. L-1
       D = 2^(L-1-s)
       for every q in 0 .. N-1 with bit (L-1-s) of q clear
           a = z[q]
           c = z[q + D]
           if s is odd and bit (L-s) of q is set
               c = (c.im, -c.re)                     -j rotation
           u = a + c
           v = a - c
           if b(s) is set
               u = half(u)
               v = half(v)
           z[q] = u
           z[q + D] = v

       if s is odd and s <= L-2                      twiddle after the pair
           M = 2^(L-s+1)                             block size of the pair
           for q = 0 .. N-1
               k1 = bit (L-s) of q
               k2 = bit (L-s-1) of q
               n3 = q mod (M/4)
               z[q] = cmul(z[q], w(n3 * (k1 + 2*k2), M), W(s))

   output position q carries bin bitrev_L(q) with value z[q]

The butterfly sums are formed at full width, so neither the rotation nor the
addition can overflow. ``half(v)`` is v/2 truncated toward zero (C integer
division), which is the same as rounding half toward zero. It cannot overflow
the output width.

Twiddles are ``w(e, M) = (round(S cos(2 pi e/M)), -round(S sin(2 pi e/M)))``
with S = 2^(TW_W-2), so +1 is represented exactly as 2^(TW_W-2) (16384 for
TW_W = 16) and the table leaves one bit of headroom. Rounding is to the nearest
integer. No table entry lies within 10^-6 of a tie, which the generator checks,
so any double-precision evaluation gives the same table. The twiddles of all
stages come from one octant table of the 8,192-point circle, and the symmetry
is exact.

The complex multiply ``cmul(x, w, W)`` works as follows:

::

   p_re = x.re * w.re - x.im * w.im                  exact
   p_im = x.re * w.im + x.im * w.re                  exact
   y    = (p + 2^(TW_W-3)) >> (TW_W-2)               arithmetic shift, per part
   y    = clamp(y, -2^(W-1), 2^(W-1) - 1)            per part

The rounding is half up. The multiplier does not grow the word, and the
component growth of a rotation (up to sqrt(2) at 45 degrees) is not covered by
the one bit per stage. A value saturates only when a complex intermediate
exceeds the component range in magnitude, which needs nearly full-scale input
in both parts. Users that must never saturate keep one bit of input headroom.

Widths
------

The width W(s) of the output of stage s is given by W(-1) = IN_W and
W(s) = W(s-1) + 1 - b(s). The butterfly of stage s forms its sums in
W(s-1) + 1 bits. A twiddle multiplier after stage s works on W(s)-bit data
with TW_W-bit twiddles and returns W(s) bits. OUT_W is W(L-1).

Output order
------------

Bins leave in bit-reversed order. Output position q of a frame carries bin
``bitrev_L(q)``, and ``out_bin`` gives that natural index. ``out_first`` is set
at position 0 (bin 0) and ``out_last`` at position N-1 (bin N-1).

Two-sample core
---------------

``tkd_fft_sdf2`` with LOG2N = L computes the following. Both half cores use
bits 0 to L-2 of SHIFT_MASK, and the final stage uses bit L-1.

::

   E = core model above, L-1 points, on x[0], x[2], .. x[N-2]
   O = core model above, L-1 points, on x[1], x[3], .. x[N-1]
   for k = 0 .. N/2-1
       t = cmul(O[k], w(k, N), W(L-2))
       u = E[k] + t
       v = E[k] - t
       if b(L-1) is set
           u = half(u)
           v = half(v)
       bin k = u
       bin k + N/2 = v

Output pair q (q = 0 .. N/2-1) carries k = ``bitrev_(L-1)(q)``.

Latency
-------

Latency is counted in accepted samples, not in clock cycles. Number the
accepted samples from 0 at the last resync (defined below). Output position q of frame f (the frame whose samples are
fN to fN + N - 1) is presented with ``out_valid`` high exactly two clock cycles
after the ``in_valid`` cycle of sample fN + q + LAT. For ``tkd_fft_sdf2``
the same holds with pairs in place of samples and N/2 in place of N.

========================== ================================== ======
Core                       LAT                                L = 12
========================== ================================== ======
``tkd_fft_sdf``            N + 2L + 3 floor((L-1)/2) - 2       4,133
``tkd_fft_sdf2``           N/2 + 2L + 3 floor((L-2)/2) + 1     2,088
========================== ================================== ======

At L = 13 LAT is 8,234 for ``tkd_fft_sdf`` and 4,138 for ``tkd_fft_sdf2``.
The last bin of a frame therefore needs LAT further samples after the frame's
own last sample. While ``in_valid`` is high every cycle, ``out_valid`` is high
every cycle too once the first frame has come out.

Frame synchronization
---------------------

The core counts accepted samples modulo N, and ``in_first`` sets the count to 0
for its sample. Frames then follow back to back without further ``in_first``.
An ``in_first`` on a sample that is position 0 anyway has no effect.

Any other ``in_first`` (the first one after reset, or one in mid-frame) is a
resync. An output is due at the sample whose ``in_valid`` cycle it follows by
two cycles. The frame in progress is abandoned, and every output due from the
resync sample up to the first bin of the new frame is dropped with
``out_valid`` low. The resync sample is sample 0, and the first output after it
is position 0 of frame 0, due at sample LAT. An
output frame that was being presented at the resync stops without
``out_last``, so a user must treat ``out_first`` as the start of a new frame
whether or not the previous frame ended. Before the first ``in_first`` after
reset, no output is valid.

Reset
-----

``rst_n`` clears the control state: the accepted-sample pipeline, the frame
count, the resync state and the pointers of the delay lines. Datapath registers
and delay-line contents are not reset and may hold any value. After reset the
core behaves as if it had never seen ``in_first``, and ``out_valid`` stays low
until LAT samples after the next ``in_first``. A reset in mid-traffic drops
every frame in flight.

Delay lines and timing
----------------------

Stage s holds D = 2^(L-1-s) words of 2(W(s-1) + 1) bits in its feedback delay.
A delay of more than 4,096 bits is held in a ``tkd_ram_1r1w`` with as many
words as the delay, and shorter delays are flip-flops. Because the RAM has a
read latency of two clock cycles and samples may arrive in consecutive
cycles, each RAM delay line reads three samples ahead into a four-entry
register queue, and the butterfly reads only that queue.

Each complex multiply takes three register stages. For W(s) up to 16 bits
the first stage forms the four real products. The second adds them in two
parts split at the rounding point: a TW_W-bit low part that yields only a
carry of -1 to 2, and a W(s) + 2 bit high part. The third adds the carry and
saturates.

Wider data is split so that every multiplier is at most 16 by 16 bits, which
assumes TW_W = 16 as in every instance. Each data part becomes a signed
upper part of W(s) - 15 bits and an unsigned lower part of 15 bits, and the
first stage forms the eight partial products of the upper and lower parts
with the twiddle. The second stage adds the upper
products and the lower products separately. The lower sums fit 32 bits
because their data part is positive and below 2^15. The third stage adds the
upper sum, shifted left by one bit, to the lower sum shifted right by 14
bits, with bit 13 of the lower sum as carry in for the rounding, and
saturates. The result is the same as that of the full product. The split
requires W(s) <= 31. In ``tkd_psd`` (IN_W = 16, stages 8 to 11 halving) the
five multipliers take 18, 20, 22, 24 and 24-bit data, and in ``tkd_cyc`` the
widest data word is 24 bits.

No adder in the core is wider than 32 bits. The twiddle ROM lookup runs four
samples ahead of the data.

Assertions
----------

``dv/checkers/tkd_fft_sdf_chk.sv`` and ``dv/checkers/tkd_fft_sdf2_chk.sv`` are
bound into every instance. They rebuild the frame count and the resyncs from
the input ports and check the following:

* OUT_W matches the stage growth, and LOG2N is in range.
* ``out_valid`` is high exactly two cycles after each accepted sample whose
  output is due, as defined under Latency and Frame synchronization.
* ``out_first``, ``out_last`` and ``out_bin`` match the output position of
  that sample.
* No output is unknown while ``out_valid`` is high. Verilator has no unknown
  values, so this check is effective only on a four-state simulator.
