Common modules
==============

The units share a small set of common modules: the RAM wrappers, a flip-flop
FIFO, the reset synchronizer, the pipelined reciprocal and the deficit round
robin arbiter. Their file list is ``rtl/common.f``. Every module takes its sizes as parameters and has ANSI
ports. Bound checkers for the FIFO, the RAM wrappers and the arbiter are in
``dv/checkers``.

RAM wrappers
------------

``tkd_ram_sp`` is a single-port RAM and ``tkd_ram_1r1w`` has one read port and
one write port. Both are ``WIDTH`` bits wide and ``DEPTH`` words deep, with an
address of ``$clog2(DEPTH)`` bits. Neither has a reset, and a word reads as
undefined until it has been written.

================ ===== ============================================================
Port             Dir   Meaning
================ ===== ============================================================
``clk``          in    clock
``en``           in    ``tkd_ram_sp`` only, access in this cycle
``we``           in    write (``tkd_ram_sp``: with ``en``)
``addr``         in    ``tkd_ram_sp`` only, address of the access
``waddr``        in    ``tkd_ram_1r1w`` only, write address
``wdata``        in    write data
``re``           in    ``tkd_ram_1r1w`` only, read in this cycle
``raddr``        in    ``tkd_ram_1r1w`` only, read address
``rdata``        out   read data, registered
================ ===== ============================================================

A read in cycle t (``en`` and not ``we``, or ``re``) delivers its word on
``rdata`` in cycle t + 2. The two cycles are the macro's own read and the
wrapper's output register, so ``rdata`` can be used directly by the next stage.
``rdata`` holds its value until the data of the next read arrives. A write in
cycle t is seen by every read from cycle t + 1 on.

In ``tkd_ram_1r1w`` a read of the address written in the same cycle returns
the old word. A read in the next cycle returns the new word.
Every address must be below ``DEPTH`` when it is used, which the checkers
assert.

Macro mapping
~~~~~~~~~~~~~

The wrappers hold a behavioural array by default. When ``TKD_ASAP7_MACROS``
is defined, as in the synthesis flow, an array of more than 4,096 bits is
built from ASAP7 fakeram macros. Arrays of 4,096 bits or fewer stay in flip-flops
in both builds. The macros come from ``$FLOW_HOME/platforms/asap7`` and are not
part of the repository.

``tkd_ram_sp`` uses the single-port ``fakeram`` macros, which have no write
mask. ``tkd_ram_1r1w`` uses the 1R1W ``fakeregfile`` macros with the write mask
tied high. For each array the wrapper takes the macro kind with the smallest
total footprint over all the tiles it needs, and the kind with fewer tiles on
a tie. The footprint of a macro is its LEF outline grown by the 2 um
placement halo on every side, because the halo keeps standard cells out as
well.

=================== ===== ===== ================ ============
Macro               Depth Width Footprint (um2)  Used by
=================== ===== ===== ================ ============
fakeram7_256x256    256   256   3,278            tkd_ram_sp
fakeram7_64x256     64    256   1,892            tkd_ram_sp
fakeram_256x128     256   128   1,823            tkd_ram_sp
fakeram_256x64      256   64    953              tkd_ram_sp
fakeram7_256x32     256   32    569              tkd_ram_sp
fakeram7_2048x39    2,048 39    4,151            tkd_ram_sp
fakeram7_128x64     128   64    530              tkd_ram_sp
fakeram_512x8       512   8     376              tkd_ram_sp
fakeregfile_128x64  128   64    465              tkd_ram_1r1w
fakeregfile_64x64   64    64    396              tkd_ram_1r1w
fakeregfile_32x46   32    46    210              tkd_ram_1r1w
=================== ===== ===== ================ ============

The array is cut into columns of the macro width, with the unused top bits of
the last column written as zero, and into rows of the macro depth. The low
address bits address the macro and the high bits select the row. Only the
selected row is enabled, and the row of a read is registered so that the
wrapper's output register takes the word from that row. The 4,096 x 256
capture memory, for example, becomes sixteen rows of one fakeram7_256x256,
a 4,096 x 36 array two rows of one fakeram7_2048x39 and a 64 x 128 output
FIFO two columns of one fakeregfile_64x64.

The macros do not define what a read of the word being written returns. In the
macro build ``tkd_ram_1r1w`` therefore registers each write and applies it to
the macro one cycle later. A read whose address matches that pending write
takes the pending word in place of the macro output. The macro then never
sees a read and a write of one address in the same cycle, and the rule above
holds exactly.

A 1R1W array deeper than 128 words tiles regfile macros in depth, for example
32 macros for 4,096 x 36. Single-port macros would serve any read and write
address pair only as two full banks and a table of the bank that holds each
word, which is larger. A user whose addresses follow a fixed pattern, such as
a delay line, can save area with ``tkd_ram_sp`` and a word of two entries
that is read and written in alternate cycles (4,096 x 36 as 2,048 x 72 needs
two fakeram7_2048x39).

``dv/macros`` holds simulation models of these macros with the pin names of the
PDK's LEF and liberty files. A model drives noise on its output after a cycle
without a read and after a regfile read of the word being written, so that a
wrapper that relies on either fails its test.

FIFO
----

``tkd_fifo`` is a flip-flop FIFO of ``1 << DEPTH_LOG2`` words of ``WIDTH`` bits
with first-word fall-through. ``DEPTH_LOG2`` must be at least 1, and the
storage should stay within 4,096 bits, above which a RAM wrapper is required.

================ ===== ============================================================
Port             Dir   Meaning
================ ===== ============================================================
``clk``          in    clock
``rst_n``        in    asynchronous reset, empties the FIFO
``clr``          in    synchronous clear, empties the FIFO and overrides push and pop
``push``         in    write ``push_data``
``push_data``    in    ``WIDTH`` bits
``pop``          in    remove the head word
``pop_data``     out   head word, valid while ``empty`` is low
``empty``        out   no word stored
``full``         out   ``1 << DEPTH_LOG2`` words stored
``count``        out   number of words, ``DEPTH_LOG2 + 1`` bits
================ ===== ============================================================

A pushed word is at the head in the next cycle if the FIFO was empty. ``full``,
``empty`` and ``count`` change in the cycle after the push or pop. A push while
full is accepted only together with a pop in the same cycle. A push while full
without a pop is lost and a pop while empty is ignored. Both are usage errors
that the checker reports.

Reset synchronizer
------------------

``tkd_rst_sync`` drives ``rst_n_sync`` low as soon as ``rst_n_async`` falls,
without a clock. After ``rst_n_async`` rises, ``rst_n_sync`` rises at the second
rising edge of ``clk``. The two flip-flops are the only ones that see the
asynchronous input.

Reciprocal
----------

``tkd_recip`` computes the reciprocal of an unsigned integer as a 16-bit
normalized mantissa and an exponent. It takes one input per cycle and has a
fixed latency of 10 cycles: an input with ``in_valid`` in cycle t gives
``out_valid`` with its result in cycle t + 10. The tag travels with the value.

============== ======= ==========================================================
Parameter      Default Meaning
============== ======= ==========================================================
``IN_W``       24      input width, 2 to 24
``TAG_W``      8       width of the tag carried with each input
============== ======= ==========================================================

================ ===== ============================================================
Port             Dir   Meaning
================ ===== ============================================================
``clk``          in    clock
``rst_n``        in    asynchronous reset, clears the valid pipeline
``in_valid``     in    ``in_x`` and ``in_tag`` hold an input
``in_x``         in    x, ``IN_W`` bits, unsigned
``in_tag``       in    ``TAG_W`` bits, returned with the result
``out_valid``    out   result of the input of ten cycles before
``out_tag``      out   tag of that input
``out_zero``     out   x was zero
``out_mant``     out   M, 16 bits
``out_exp``      out   E, 6 bits
================ ===== ============================================================

For x > 0 the result is the truncated reciprocal

.. code-block:: none

   M = floor(2^E / x), with E the exponent that puts M in [2^15, 2^16)
   M 2^-E <= 1/x < (M + 1) 2^-E

so the error is below one unit in the last place of M and the relative
error is below 2^-15. The result is exact when x is a power of two. For
x = 0 ``out_zero`` is high and M and E are zero. E is 15 + IN_W - z - p,
where z is the number of leading zeros of x in ``IN_W`` bits and p is 1 when x
is a power of two. Read with a 16-bit normalized input m in [2^15, 2^16), the
unit returns M = floor(2^31 / m) with E = 31, except for m = 2^15, which
gives M = 2^15 with E = 30.

The pipeline normalizes x and finds M with one Newton-Raphson step from a
table seed, followed by a remainder test. Each stage holds one product of at
most 12 x 17 bits or one 32-bit sum.

===== =================================================================================
Stage Operation
===== =================================================================================
1     z, the leading zeros of x, from a priority encoder over four 8-bit groups
2     a = x << z, aligned to 24 bits (so a is in [2^23, 2^24)), E before the power-of-two test
3     seed Y = T[a[22:14]], p = (a[22:0] = 0)
4     a[23:12] Y and a[11:0] Y
5     P = a Y - 2^35 modulo 2^32, which is small because Y is close to 2^35 / a
6     Q = Y e, with e the signed value of P[26:11]
7     estimate S = floor((2^8 Y + 8 - floor(Q / 2^16)) / 2^4)
8     a[23:12] S and a[11:0] S
9     R = a S modulo 2^32
10    M = S - 1 if 2^39 - a S < 0 (R not zero and R[31] low), else M = S; p and zero override
===== =================================================================================

The seed table T has 512 entries of 12 bits, T[i] = round(2^22 / (1025 + 2i)),
the reciprocal at the harmonic centre of the interval of a. It is generated,
with the table module ``tkd_recip_seed``, by ``scripts/gen_recip_seed.py``.
The script writes the table only after it has run the arithmetic above for
every one of the 2^23 values of a and found S equal to floor(2^39 / a) or one
above it, which the last stage corrects.

Shared reciprocal
~~~~~~~~~~~~~~~~~

``tkd_recip_share`` puts ``PORTS`` request ports (default 3) in front of one
``tkd_recip``. In tkd_top port 0 serves tkd_sch, port 1 tkd_cyc and port 2
tkd_cum, and tkd_llr has a reciprocal of its own. A port raises ``req`` with
its ``x`` and tag and holds all three until ``ack`` is high for it. At most
one port is acknowledged per cycle, in round robin order from the port after
the last one served, so a requesting port is acknowledged after at most
``PORTS - 1`` acknowledgements of other ports. The result of a request
acknowledged in cycle a leaves in cycle a + 11 with ``out_port`` naming the
port. ``ack`` is low while ``rst_n`` is low and in the first cycle after it
rises, and a reset drops the requests in flight.

================ ===== ============================================================
Port             Dir   Meaning
================ ===== ============================================================
``req``          in    ``PORTS`` bits, port p has a request
``req_x``        in    ``PORTS x IN_W``, x of port p in bits ``p*IN_W`` and up
``req_tag``      in    ``PORTS x TAG_W``, tag of port p
``ack``          out   ``PORTS`` bits, combinational, the request of port p is taken
``out_valid``    out   as ``tkd_recip``
``out_port``     out   port of the request
``out_tag``      out   tag of the request
``out_zero``     out   as ``tkd_recip``
``out_mant``     out   as ``tkd_recip``
``out_exp``      out   as ``tkd_recip``
================ ===== ============================================================

Constellation coordinates
~~~~~~~~~~~~~~~~~~~~~~~~~

``tkd_point_values`` gives the coordinate values of a class two cycles after
the class and the APSK radii, registered at both stages. tkd_llr's demapper
and tkd_car's slicer share it, so both use the values and rounding of the
tkd_llr page.

Deficit round robin arbiter
---------------------------

``tkd_drr`` shares one engine among ``LANES`` requesters by deficit round robin.
The scheduler of each analysis unit in tkd_sch instantiates one. Deficits and
costs are counted in engine cycles. A lane's quantum is its weight times the
programmed base. A lane's turn is a job, which runs work items while the
lane's deficit covers the cost of its next item. The arbiter hands out one
item at a time and waits for the engine to report it done.

============== ======= ==========================================================
Parameter      Default Meaning
============== ======= ==========================================================
``LANES``      8       number of requesters, at least 2
``COST_W``     16      width of an item cost
``WEIGHT_W``   4       width of a lane weight
``BASE_W``     24      width of the base quantum
============== ======= ==========================================================

================ ===== ============================================================
Port             Dir   Meaning
================ ===== ============================================================
``clk``          in    clock
``rst_n``        in    asynchronous reset
``req``          in    ``LANES`` bits, lane l has an item ready
``cost``         in    ``LANES x COST_W``, cost of lane l's next item in bits
                       ``l*COST_W`` and up
``weight``       in    ``LANES x WEIGHT_W``, lane weights, 0 takes a lane out
``base``         in    base quantum
``grant``        out   one-cycle pulse, the engine takes an item of ``grant_lane``
``grant_lane``   out   lane of the item
``grant_first``  out   the item is the first of its job
``done``         in    one-cycle pulse, the granted item has finished
================ ===== ============================================================

A lane is eligible while ``req`` is high and its weight is not zero. The
deficit of a lane that is not eligible is zero in every cycle, whatever else
happens to it. After reset every deficit is zero, the pointer is lane 0 and
the arbiter is in the pick step. The arbiter moves through these steps, one
clock edge each except where stated:

1. Pick. The first eligible lane at or after the pointer, in cyclic order,
   becomes the lane in turn. The step repeats until a lane is eligible.
2. Quantum. The quantum is weight times base of the lane in turn, with the
   values of this cycle.
3. Add. The quantum is added to the lane's deficit.
4. Check. If the lane is eligible and its deficit is at least its ``cost`` of
   this cycle, the cost is subtracted and ``grant`` is high in the next cycle
   with ``grant_first`` set for the first item of the turn. The arbiter then
   waits. Otherwise the pointer moves to the lane after the lane in turn and
   the arbiter returns to pick, the unused deficit staying with the lane.
5. Wait. The step repeats until ``done`` is high and then goes back to check.

An item is thus granted at least four cycles after its lane is picked and at
least two cycles after the ``done`` of the previous item. ``grant`` is raised
only for a lane that was eligible in the cycle before it, and the engine must
accept every grant. Costs and weights can change at any time and are used as
sampled in the steps above. ``done`` outside the wait step is ignored.

The deficit left at the end of a job is less than the cost of the lane's next
item, so over k turns of a busy lane the work served lies in
(k W B - c, k W B], with W its weight, B the base and c its item cost. With
fixed item costs and B a whole multiple of the cost every turn serves exactly
W B / c items, and every round of turns divides the engine in the ratio of
the weights.

Start bound. With B at least the cost of any item and a weight of 1 or more,
every turn of an eligible lane starts a job. The pointer then passes every
other lane at most once before it reaches an eligible lane l, so l starts a
job after at most ``LANES - 1`` jobs of other lanes, seven for eight lanes.
Each of those jobs serves less than W B + c cycles of items. The arbiter
adds four cycles per turn, and a grant follows the ``done`` of the item before
it by two cycles. With B below the item cost a turn
can end without a job and the bound does not hold.
