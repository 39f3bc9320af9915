Test plan
=========

Every test is self-checking and takes its expected values from the reference
models (the bit-true C++ transaction model and the NumPy channel model) or
from an independent implementation, never from the RTL. Tests run from a
random initial state with assertions on, on fixed seeds, with random
backpressure on the AXI ports, and where a unit carries traffic, with a reset
in mid-traffic and an access in the first cycle after each reset. A unit test
area is a folder ``dv/unit/<area>`` whose ``run`` target prints one
``PASS <test>`` or ``FAIL <test>`` line per test.

The status column says whether the test exists in the repository. "planned"
means it does not exist yet. The tests of the design review table are named
in the Design review column by row number (D1 to D18).

Common modules
--------------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``ram_sp_*``, ``ram_1r1w_*``
     - RAM wrappers in array and macro builds against a memory model, read
       latency two, read of the address written in the same cycle
     - 
     - exists
   * - ``fifo_*``
     - first-word fall-through, push on full with pop, clear, count
     - 
     - exists
   * - ``rst_sync``
     - asynchronous assert, release on the second edge
     - 
     - exists
   * - ``recip_*``, ``recip_share_3``
     - every mantissa against the arithmetic of the tkd_common page, three
       requesters on the shared front end
     - 
     - exists
   * - ``drr_8_*``, ``drr_5_*``
     - grants against a DRR reference model cycle by cycle with random
       requests and weights, shares within 3% of the weights over 64 jobs,
       at most seven other jobs before a requesting lane starts
     - 
     - exists
   * - ``fft_*``
     - tkd_fft_sdf and tkd_fft_sdf2 against a bit-true FFT model: impulse,
       tone, full scale, random, resynchronization, reset
     - 
     - exists

Cover points: every RAM size of the macro table, FIFO full and empty in one
cycle with push and pop, every SHIFT_MASK stage halving. Their cover properties
are ``c_ram_macro_write`` and ``c_ram_macro_read`` under a block named after the
macro, ``c_fifo_full_push_pop``, ``c_fifo_empty_push_pop`` and
``c_fft_halving_stage_<stage>``.

tkd_psd
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``psd_single``, ``psd_multi``, ``psd_wide``, ``psd_adjacent``,
       ``psd_many``, ``psd_noise``
     - published tables against the tkd_psd model for the scenario streams,
       the dip split, more carriers than entries, noise only
     - 
     - exists
   * - ``psd_hysteresis``, ``psd_exact``, ``psd_exact_next``, ``psd_long``,
       ``psd_reset``
     - on and off levels, bit-exact frames with gaps, enable drops and fcode
       change (two random streams), the longest period, reset in
       mid-accumulation and mid-pass
     - 
     - exists
   * - ``psd_reset_period_end``
     - a one-cycle reset in each of 25 cycles around the end of a period,
       every later pass against the model
     - 
     - exists
   * - ``psd_reset_values``, ``psd_wide_4``, ``psd_wide_16``
     - every table against the model and one entry per carrier within the
       tolerances of ``psd_single``: the two carriers of 180 and 260 bins
       of ``top_detect_reset_values`` at the reset values of PSD_CTRL.FCODE,
       PSD_THRESHOLD and PSD_SHAPE, and the carrier of 874 bins of
       ``top_detect_wide_4`` at 4 and 16 frames per period
     - 
     - exists

Cover points: dip split, run at the spectrum edge, run below the minimum
width, every fcode. Their cover properties are ``c_psd_dip_split``,
``c_psd_edge_run``, ``c_psd_narrow_run`` and ``c_psd_fcode_0`` to
``c_psd_fcode_7``.

tkd_ddc
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``ddc``
     - every lane and dcode against the bit-true chain, sequence and epoch
       tags, commit discard, lane reset isolation, global reset, ADC count
     - 
     - exists
   * - ``ddc_decimation_boundary``
     - bandwidth exactly on a decimation boundary selects the dcode of the
       tkd_sch rule
     - D5
     - planned

Cover points: commit with a gap in ``adc_tvalid``, lane reset under traffic,
gain saturation. Their cover properties are ``c_ddc_commit_gap``,
``c_ddc_lane_reset_traffic`` and ``c_ddc_gain_saturation``.

tkd_cap
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``cap_ring_order``, ``cap_clen``, ``cap_capture_anchor``
     - every lane sample from the anchor is popped exactly once and in order,
       eight lanes at D of 4 to 256, capture lengths 2K, 4K and 8K (the 8K
       job with ``cyc_cap_next`` in its first cycle), the capture streamed
       twice and nothing stored between its end and the anchor, every SRAM
       word written at its ring address
     - D1
     - exists
   * - ``cap_capture_held``
     - the capture protected while the second pass waits for
       ``cyc_cap_next`` and after an abort, and reused by the ring once read
     - D1
     - exists
   * - ``cap_latency``
     - read to ``cap_tim_ready``, pop to ``cap_tim_valid``, read to the first
       capture pair, command to answer, RESET to drained
     - 
     - exists
   * - ``cap_boundary_commit``, ``cap_block``, ``cap_pause_resume``,
       ``cap_boundary_end``
     - boundary and block flags at their index, refusal of a late or second
       request, nothing past a pause before RESUME, no drained pulse while
       the flagged sample waits in the prefetch FIFO
     - 
     - exists
   * - ``cap_ring_release``
     - RING refused on overlap with any active, pending or held ring, on a
       bad quota and while the lane's own ring is held, two requests in
       consecutive cycles, held ring released after RESTART and RESET
     - D12
     - exists
   * - ``cap_overflow``, ``cap_overflow_demod``, ``cap_overflow_pause``,
       ``cap_overflow_boundary``
     - overflow onto an unread capture with drained in the same cycle, burst
       ending at the last intact sample, at the pause point or at a pending
       boundary, other lanes untouched
     - D14
     - exists
   * - ``cap_end_reset``, ``cap_demod_after_overflow``,
       ``cap_end_after_overflow``, ``cap_reset_analysis``,
       ``cap_reset_in_flight``
     - Murphi counterexamples 2 and 4 to 7 scaled to the real ring (1 is in
       ``cap_overflow``, 3 in ``cap_boundary_end``): pulses of the shown
       epoch, commands ignored after an overflow, capture stream stopped by
       repeated resets, resets in the cycle of an analysis read and of a
       prefetch read and in the next cycle
     - 
     - exists
   * - ``cap_lane_reset``, ``cap_reset_backlog``, ``cap_global_reset``,
       ``cap_stale_epoch``, ``cap_analysis_abort``
     - lane resets in mid-traffic with a pop in the cycle of the reset and a
       command in the first cycle after it, backlog through a reset, global
       reset in mid-traffic with a command and samples in the first cycle
       after it,
       samples of a stale tuning epoch or before the capture start dropped,
       abort of a capture stream
     - 
     - exists
   * - ``cap_random_*``
     - eight lanes with random boundaries, pauses, block starts, ends,
       aborts, retunes, ring moves, lane resets and pop backpressure
     - 
     - exists
   * - ``cap_macro_ring_order``, ``cap_macro_overflow_demod``,
       ``cap_macro_random_0``
     - the same tests with the capture SRAM built from the ASAP7 fakeram
       models
     - 
     - exists
   * - ``model_cap_ring``
     - Murphi model of ring ownership, capture protection, pause and replay
     - 
     - exists

Cover points: a write, a demod read and an analysis read wanted in one cycle,
prefetch FIFO full, capture read of a lane while its ring wraps. They are not
measured yet. Their cover properties are ``c_cap_three_wanted``,
``c_cap_prefetch_full`` and ``c_cap_wrap_while_held``.

tkd_cyc
-------

The testbench (``dv/unit/cyc``) acts as the analysis port of tkd_cap and
shares a ``tkd_recip_share`` with two requesters of random traffic. Every
result is compared with the bit-true model ``dv/model/cpp/tkd_cyc_model.cpp``.
The statistical tests run the RTL and the model on every capture, so their
figures are RTL figures, and a capture whose result differs from the model
fails the test. Captures come from a seeded C++ channel generator in the
testbench (QPSK unless stated, RRC pulse at the exact instants, AWGN, random
rate inside the decimation rule, timing, offset and dcode 0 to 2, occupied
bandwidth known to 3% rms). The second pass starts three cycles after
``cyc_cap_next`` at the earliest, as tkd_cap issues it.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``cyc_bitexact``
     - ten captures (BPSK, QPSK, 8PSK at C = 2,048 and 8,192, 16QAM,
       roll-off 0.05, bandwidth beyond the window, bandwidth far too small,
       an all-zero capture, a tone near full scale, C = 8,192, 4,096 and
       2,048), every result field against the model
     - 
     - exists
   * - ``cyc_gaps``
     - three captures (C = 8,192, 4,096 and 2,048) with 30% gaps in
       ``cap_cyc_valid``
     - 
     - exists
   * - ``cyc_cycles_per_analysis``
     - cycles from the job handshake to the result without gaps, at most
       13,000, at C = 8,192, 4,096 and 2,048
     - D2
     - exists
   * - ``cyc_rate_accuracy``
     - rate within 2.5e-4 relative on at least 95% of 300 captures at
       C = 8,192, Es/N0 6 dB and 10 dB, roll-off 0.2 to 0.35, rate threshold
       234 and hint threshold 298. Reports 300 captures at C = 4,096 and
       2,048 at 6 dB, without a target
     - D3
     - exists
   * - ``cyc_unknown_rate``
     - 300 captures at roll-off 0.05, 15 dB, C = 8,192: none reported OK with
       a relative error above 2.5e-3
     - 
     - exists
   * - ``cyc_narrow_rate``, ``cyc_narrow_accuracy``
     - QPSK carriers 2 to 16 bins wide at D = 128 and 256 through the tkd_ddc
       model at unity GAIN and tkd_psd's width, Es/N0 6 and 15 dB, the same
       sweep at seeds 1 and 2. Both check that no result is OK with a wrong
       rate (error above 2.5e-3), neither from tkd_cyc alone nor in the rate
       that tkd_sch takes, and that no carrier below 495 ksym/s is reported
       OK. The rate that tkd_sch takes follows the rule of its page (section
       Rate confirmation): a first OK result below CYC_THRESHOLD.RATE + 54
       is followed by a capture of the same carrier with new symbols and
       noise, run on the RTL, and the rate is taken only when that result is
       OK and within r1 >> 11 of the first. The rate test also checks every
       rate inside the tkd_cyc window of its measured width. The accuracy
       test checks 95% within 2.5e-4 at 6 dB from tkd_cyc alone, over the
       carriers of roll-off 0.2 and 0.35 from 500 ksym/s (the range of the
       requirement). Roll-off 0.1 and the carriers below 500 ksym/s stay in
       the sweep for the other checks only. Counts per roll-off, for the
       rate taken, and of the bit-true model on the captures scaled by 16
       are printed
     - 
     - exist
   * - ``cyc_merged_carriers``
     - 50 captures of two adjacent QPSK carriers of equal power inside one
       occupied bandwidth, 15 dB, C = 8,192: none reported OK with a rate
       further than 2.5e-3 from both carriers
     - 
     - exists
   * - ``cyc_abort``
     - abort at eight points from the first cycle to the flush gives ABORT with
       the job's lane and epoch and other fields zero in the next cycle, an
       abort while idle or in the cycle of a normal result is ignored, and the
       following job matches the model
     - 
     - exists
   * - ``cyc_job_clear``
     - every job is offered in the cycle after the previous result, an 8PSK
       capture is followed by an all-zero capture, and twelve aborts in the
       last twelve cycles before the result are each followed at once by a
       new job, every result against the model
     - 
     - exists
   * - ``cyc_stale_epoch``
     - pairs of an aborted stream (old epoch, or another lane) ahead of the
       next job's stream are ignored, epoch wrap from 15 to 0
     - 
     - exists
   * - ``cyc_offset_interp``
     - 60 captures each of BPSK, QPSK and 8PSK at 15 dB and QPSK at 10 dB,
       C = 8,192: the 95th percentile of the offset error against the
       channel, relative to the rate, within twice the prototype's figure
       (4.4e-6, 8.8e-6, 1.6e-5, 1.46e-5). A capture without the hint of its
       class counts as outside
     - 
     - exists
   * - ``cyc_bpsk_hint``
     - 12 captures at C = 2,048, 4,096 and 8,192 of the BPSK carrier of
       ``top_eight_auto`` (25.4 Msym/s, roll-off 0.21, within half a tkd_psd
       bin of its lane centre) with its neighbours at -160, -60 and -30 MHz,
       through the tkd_ddc model at D = 4 and unity GAIN: hint PSK2, status
       OK with the rate within 2.5e-4, and the offset within 1.62e-5 of the
       rate (twice the prototype's BPSK figure at 6 dB)
     - D28
     - exists
   * - ``cyc_apsk_hint``
     - 80 captures of 32APSK carriers at D = 4, C = 4,096 and 2,048, 23 to 28
       Msym/s, roll-off 0.2 to 0.35, 20 to 30 dB, tuned 0.4% to 1.5% of the
       rate off: hint NONE and the centroid offset, every result equal to the
       model
     - 
     - exists
   * - ``cyc_centroid_range``
     - 400 captures at C = 2,048 and 200 each at 4,096 and 8,192 of 16APSK
       and 32APSK carriers at D = 4, 4.0 samples per symbol, roll-off 0.2,
       16 to 17 dB, half exactly on the lane centre and half up to half a
       tkd_psd bin off: the centroid offset within 1/32 of the rate of the
       carrier, every result equal to the model
     - 
     - exists, fails at C = 2,048 (known issue)
   * - ``cyc_bank_rolloff``
     - tkd_psd entry widths against Rs (1 + alpha) over D = 4 to 256, roll-off
       0.05 to 0.35, default and raised edge thresholds: roll-off 0.2
       carriers with narrow entries get bank 3 or above, wide roll-off 0.05
       carriers bank 0 or 1, every result equal to the model
     - 
     - exists

Cover points: every result status, every hint, every roll-off bank. Their
cover properties are ``c_cyc_status_<status>``, ``c_cyc_hint_<hint>`` and
``c_cyc_bank_0`` to ``c_cyc_bank_6``.

Figures of ``make -C dv/unit/cyc run`` (seed 1, RTL, every result equal to
the model). A capture reported as unknown counts as outside.

====== ====== ============== ========== ======= ========
C      Es/N0  within 2.5e-4  95th pct   unknown target
====== ====== ============== ========== ======= ========
8,192  6 dB   0.980          9.7e-5     6       met
8,192  10 dB  1.000          5.2e-5     0       met
4,096  6 dB   0.873          unknown    30      none
2,048  6 dB   0.513          unknown    114     none
====== ====== ============== ========== ======= ========

At roll-off 0.05 (15 dB, C = 8,192) 296 of 300 captures are unknown, 3 are
within 2.5e-4 and 1 is reported OK with a relative error above 2.5e-3, so
``cyc_unknown_rate`` fails. All 50 captures of two merged carriers are
reported unknown. An analysis takes 12,493 cycles at C = 8,192
and 12,494 at 4,096 and 2,048 without gaps (``cyc_cycles_per_analysis``).
The offset error of ``cyc_offset_interp`` is 2.6e-6 (BPSK), 4.8e-6 (QPSK)
and 5.7e-6 (8PSK) at 15 dB and 6.7e-6 (QPSK) at 10 dB, 95th percentile in
units of the rate, every capture with the hint of its class and both
neighbours held.

tkd_sch
-------

The testbench (``dv/unit/sch``) drives tkd_sch alone. Behavioural stand-ins
answer its handshakes as the pages of tkd_cap, tkd_cyc, tkd_cum, tkd_llr,
tkd_dma, tkd_reg, tkd_psd and the shared reciprocal describe them, with one
lane sample per D cycles and a calendar read-back from the writes to tkd_tim.
Expected indices, slot classes and record fields come from
``dv/model/cpp/tkd_sch_model.cpp``.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``sch_model``
     - model arithmetic against hand-worked values: dcode rule, RW table,
       A, R, G, c', reject distance, recip, block placement, buddy order of
       seven D = 8 lanes, the repack of the fragmentation case, claim order,
       record packing
     - 
     - exists
   * - ``sch_lifecycle``
     - one fixed lane from the commit to RUN, with a first rate below the
       confirm level: dcode and NCO word, RESTART with c = 0 and a = c + A,
       the confirming RESTART at max(c + R, a) in the next epoch, both cyclic jobs' fields, reciprocal input, BLOCK,
       BND (pause) and DEMOD in order at the model indices, RESUME, tkd_tim
       rate and recip, class and noise, calendar class, acquisition record
     - 
     - exists
   * - ``sch_anchor``
     - anchor of the first RESTART for every C and dcode 0 to 6 at budget and
       spacing extremes, and the dcode of each bandwidth
     - D1
     - exists
   * - ``sch_drr``
     - job order and deficits with saturated requests and random weights
     - 
     - planned
   * - ``sch_drr_wait``
     - eight searching lanes with weights 1 to 15 and jobs near the budget,
       every queued item starts within seven job budgets
     - 
     - exists
   * - ``sch_budget_abort``
     - a cyclic job is aborted SCH_CYC_BUDGET cycles after its handshake and
       the retry follows c' with x = a
     - 
     - exists
   * - ``sch_cum_abort``
     - a cumulant job is aborted SCH_CUM_BUDGET cycles after its handshake,
       the paused lane is stopped and the retry follows c' with x = a
     - 
     - exists
   * - ``sch_stale_result``
     - a cyclic result of another epoch leaves the lane in ANALYSE with no
       reciprocal request, the next result of the lane's epoch is taken
     - D12
     - exists
   * - ``sch_retry_backoff``
     - c' after unknown rates with backoff doubling and cap, retry anchor,
       records of failures before admission (FIRST_SEQ = c, no token)
     - D6
     - exists
   * - ``sch_retry_period_bits``
     - c' after aborted jobs with SCH_RETRY.PERIOD 0x6EC00 and weight 3, so
       that the product of the low 16 bits of the period and RW exceeds
       30 bits
     - D6
     - exists
   * - ``sch_retry_reject``
     - rejects with backoff: RESET of the paused lane, c' with
       x = e + ceil((512 + 8 x SCH_CUM_BUDGET) / D), reject records
     - D6
     - exists
   * - ``sch_axi_error``
     - an AXI error in RUN: end boundary, record with ERROR, restart without
       a retune at c' with x the next sample to be written, new epoch
     - D6
     - exists
   * - ``sch_overflow_refused``
     - eight lanes at D = 8, the refused lane overflows its ring before DEMOD,
       retry at c' with x the first sample not written, failure record
     - D6
     - exists
   * - ``sch_retry_timing``
     - c' for a late result and for an overflow after DEMOD
     - D6
     - planned
   * - ``sch_retry_weight_share``
     - two searching lanes with weights 3 and 1 share 64 jobs 48 to 16 within
       two jobs, and every retry capture is at the model c'
     - D17
     - exists
   * - ``sch_retry_share_dcode``
     - two searching lanes of equal weight at D = 4 and D = 8 share 32 jobs
       16 to 16 within two jobs
     - D17
     - exists
   * - ``sch_admission_limit``
     - eight lanes at D = 8, seven admitted in the model classes, the eighth
       refused with a refusal event and left in ADMIT, 56 slots written
     - 
     - exists
   * - ``sch_admission_buddy``
     - random commits at D = 4 to 32 and lane resets, the calendar equals the
       buddy model after every step, a lane left in ADMIT is refused by the
       model
     - 
     - exists
   * - ``sch_admission_repack``
     - seven lanes at D = 8, the three in residues 4 to 6 are reset, a D = 4
       lane is admitted and the calendar equals the model repack
     - D18
     - exists
   * - ``sch_handover``
     - replay of two admitted lanes follows a backlog above the threshold
       within two cycles, and both replay and live are seen
     - 
     - exists
   * - ``sch_commit_lock``
     - a commit pending before a lock is taken in the lock cycle and switches
       NCODE, a commit arriving in the lock cycle waits for the next lock
     - 
     - exists
   * - ``sch_max_burst``
     - commit boundaries every SCH_MAX_BURST.LENGTH x 1,024 samples in RUN,
       sent no earlier than b - 64, and their records. Blocks are not
       overlapped in this test. The acquisition checks of ``sch_lifecycle``
       also check that a block end is sent no earlier than e - 64
     - D16
     - exists
   * - ``sch_reclass``
     - a request of tkd_llr in RUN gives a block at max(q + 512, b + 1) and
       its end, RECLASS, the new class, and the record of the burst before it
     - 
     - exists
   * - ``sch_reclass_max_lead``
     - with SCH_MAX_BURST.LENGTH 1, a request with q 200 samples below the
       next maximum burst boundary m arrives with the writer 64 samples
       before m - 64, at m - 64 cycle by cycle, and a few samples after it.
       Every placement sends m as a commit boundary, starts the block at
       q + 512 and gives the same records
     - 
     - exists
   * - ``sch_drain_epoch``
     - a retune in RUN: end boundary at ``cap_sch_wr_seq`` + 1, DRAIN, the
       demodulator epoch advances only after the record token has left
       tkd_llr, record of the burst, back to RUN. Overflow and AXI error are
       not covered
     - D14
     - exists
   * - ``sch_lane_reset_close``
     - lane reset with two lanes in RUN: close token in the first cycle, every
       demodulator view with the new epoch in the next, RESET to tkd_cap,
       slots released, the other lane untouched, a commit in the first cycle
       after the reset is taken and the lane reaches RUN again
     - D14
     - exists
   * - ``sch_global_reset``
     - ``rst_n`` with three lanes active: no command, job, record or calendar
       write in reset, every lane OFF with epoch 0, then a full acquisition
       checked as in ``sch_lifecycle``
     - 
     - exists
   * - ``sch_auto_claim``
     - three auto lanes claim the strongest unclaimed entries in lane order,
       ties to the lowest entry, NCO word and dcode of the entry, claim field
     - 
     - exists
   * - ``sch_claim_near``
     - an entry whose centre moves to exactly half its width (rounded down)
       from the tuned centre of its lane stays claimed by that lane, and one
       bin further it is free
     - 
     - exists
   * - ``sch_max_burst_zero``
     - SCH_MAX_BURST.LENGTH 0 places no maximum burst boundary, and a new
       LENGTH takes effect at the next lock
     - 
     - exists
   * - ``sch_overflow_count``
     - the record of a burst ended by an overflow counts SAMPLE_COUNT to the
       last delivered sample, with and without a pending boundary
     - 
     - exists
   * - ``sch_overflow_class``
     - after an overflow in RECLASS the cut burst keeps its class, while
       STATUS.CLASS reads 0 from the end of the drain to the next decision
       and the failure and acquisition records of the next attempts carry
       CLASS 0
     - 
     - exists
   * - ``sch_drain_expire``, ``sch_halt_expire``
     - a lane in DRAIN, or paused for its block end, whose record token never
       comes gives a close token to tkd_llr before the RESET to tkd_cap, a
       failed attempt with the expiry event, a new epoch and a RESTART at the
       drain bound
     - 
     - exists
   * - ``sch_drain_expire_token``
     - the record token that an expiring DRAIN waits for leaves tkd_llr in
       the cycle of the expiry: no close token, one expiry, RESET and a new
       epoch
     - 
     - exists
   * - ``sch_drain_expire_two_owed``
     - tokens of a commit burst and of the end burst right after it are owed
       when the drain expires: one close token, the commit burst's record
       with TOKEN set and the end burst's record without a token and with
       ERROR, so that every record with TOKEN set gets a token
     - 
     - exists
   * - ``sch_ring_expire``
     - a RING refused at the bound count gives a failed attempt with the
       expiry event and no close token, a new epoch, and a new bank is taken
       in BACKOFF
     - 
     - exists
   * - ``sch_retune_run``
     - RUN with SCH_MAX_BURST.LENGTH 2: a retune with no boundary pending
       ends the stream after the writer's sample (END at w + 1 or w + 2), the
       commit is taken at the lock of the end and the closing record ends
       there without ERROR. A retune with a commit boundary pending ends the
       stream after the writer's sample at that boundary's lock, and the
       boundary's burst is recorded first
     - 
     - exists
   * - ``sch_retune_axi_error``
     - an AXI error and a retune in the same stream of a lane in RUN, in
       both orders: the closing record has ERROR, the lane tunes to the new
       bank after the drain and counts no failed attempt
     - 
     - exists
   * - ``sch_retune_reclass``, ``sch_retune_acquire``
     - a retune in RECLASS before the block end, and in ACQUIRE after DEMOD,
       ends the stream at w + 1, the block end is never sent, and the closing
       record (ACQUISITION set in ACQUIRE) ends there without ERROR
     - 
     - exists
   * - ``sch_retune_decide``
     - a retune in DECIDE, with the cumulant unit starved, is taken within
       four cycles, no end boundary is sent, tkd_cap is reset after the
       token, and the closing record ends at the block end
     - 
     - exists
   * - ``sch_cancel_grant``
     - sixteen retunes in ANALYSE, 0 to 15 cycles after the capture is
       written, so that one cancel falls in the cycle of the DRR grant. No
       capture stream starts for the epoch of a cancelled item
     - 
     - exists
   * - ``sch_overflow_retune``
     - a retune written in DRAIN after an overflow, before the end is locked,
       is not taken at that lock, and after the drain it is taken and tunes
       the lane (new NCO word, capture from lane sample 0)
     - 
     - exists
   * - ``sch_overflow_read_boundary``
     - an overflow after the stand-in tkd_cap has read a commit boundary
       that it pops 20,000 cycles later: the burst up to the boundary has
       ERROR clear, the burst from it to the overflow end has ERROR set, and
       the burst numbers follow each other
     - 
     - exists
   * - ``sch_rate_confirm``
     - the rate confirmation on the RTL with pairs of bit-true tkd_cyc model
       results: the 300 roll-off 0.05 captures of ``cyc_unknown_rate`` and
       the 300 captures at 6 dB of ``cyc_rate_accuracy``, each paired with an
       independent capture of the same carrier. Both sets are held out from
       the choice of the confirm level. Every outcome, the number of cyclic
       jobs, RATE, OFFSET and HINT follow the rule, no wrong rate is taken,
       no rate shows before it is taken, and at least 95% of the 6 dB pairs
       are within 2.5e-4
     - 
     - exists
   * - ``sch_rate_mismatch``
     - a first rate below the confirm level, its confirming capture at
       max(c + R, a) without backoff or RESTART event, a mismatch just
       outside the tolerance as a failure with a record of RATE 0, the retry
       with backoff, a match at the edge of the tolerance, RATE, OFFSET and
       HINT of the second result, and RATE, OFFSET and ANALYSIS cleared by a
       retune
     - 
     - exists
   * - ``sch_rate_certain``
     - a first rate with QUAL at the confirm level (288) is taken with one
       cyclic job and its acquisition record starts at the first capture,
       while QUAL 287 and a negative QUAL take the confirming capture
     - 
     - exists
   * - ``sch_confirm_threshold``
     - with CYC_THRESHOLD.RATE at 250 a first rate at QUAL 304 is taken with
       one cyclic job, while 303 and 288 take the confirming capture, and
       after a change to 200 a lane at QUAL 254 needs one job
     - 
     - exists
   * - ``sch_confirm_latch``
     - CYC_THRESHOLD.RATE changed in the cycle after a cyclic job handshake:
       a job latched at 234 and answered at QUAL 288 is taken with one job
       although the register reads 300 by then, and a job latched at 300 and
       answered at QUAL 353 takes the confirming capture although the
       register is back at 234
     - 
     - exists
   * - ``sch_confirm_level``
     - run by ``make -C dv/unit/sch level``, not by ``run``. The confirm rule
       on the bit-true tkd_cyc model for levels 234 to 320 on the selection
       pairs (3,000 roll-off 0.05 pairs at 15 dB, 1,000 roll-off 0.2 to 0.35
       pairs at 6 dB), then the chosen level on held-out pairs (3,000 and
       1,000 of the same kinds, 300 roll-off 0.2 to 0.35 pairs at 15 dB).
       At the chosen level no wrong rate is taken in any set and at least
       95% of the 6 dB attempts are within 2.5e-4
     - 
     - exists
   * - ``sch_fixed_floor_late``
     - a fixed lane committed before ``psd_floor_valid`` stays in TUNE with
       no tuning, RING or capture, takes a retune while it waits, tunes with
       the bank of the retune in the first cycle with a valid floor, latches
       that floor and holds it to RUN, and a retune latches the floor of its
       own tuning and ignores later floors
     - 
     - exists
   * - ``sch_fixed_floor_psd_off``
     - with ``reg_psd_enable`` low a fixed lane committed before
       ``psd_floor_valid`` tunes at once on the floor in force, and a second
       lane that waits while tkd_psd runs tunes when ``reg_psd_enable`` falls
       and latches the floor of that cycle
     - 
     - exists
   * - ``sch_auto_gain``
     - six auto lanes claim entries of band power 2,700 to 100 with GAIN
       0x0100 to 0x1234: ``sch_ddc_gain`` and ``sch_cum_gain`` equal the
       rule of the tkd_sch page, Lane gain, across both rounding edges of
       k, right and left shifts and saturation, and a fixed lane keeps GAIN
     - 
     - exists
   * - ``sch_merged_carriers``
     - an auto lane on a detection of two carriers: BANDWIDTH, LOW_QUALITY
       and a mismatch each give STATUS.ANALYSIS, BACKOFF, a record with
       ACQUISITION and ERROR and no rate, and a RESTART event, while the lane
       keeps its claim and tuning
     - 
     - exists
   * - ``sch_retune_anchor``
     - a retune committed in ADMIT after the slot grant and before the anchor
       waits, then ends the acquisition stream: new epoch, T0 and NCO word in
       STATUS and in the records
     - 
     - exists
   * - ``sch_retune_anchor_error``
     - an AXI error while a retune waits for the anchor: the retune is taken
       and no failed attempt is counted
     - 
     - exists
   * - ``sch_error_capture``, ``sch_error_before_capture``, ``sch_error_analyse``, ``sch_error_admit``, ``sch_error_refused``
     - an AXI error in the first or confirming capture, between the tuning
       and RESTART, while the cyclic job runs, in ADMIT after the grant and
       in ADMIT after a refusal: a failed attempt with END at the next sample
       to be written, a new epoch, no record sent for the ended attempt, and
       the next attempt runs
     - 
     - exists
   * - ``sch_error_backoff``
     - an AXI error on the failure record in BACKOFF: a failed attempt
       without a record, a new epoch, and the next capture formed from the
       new failure index
     - 
     - exists
   * - ``sch_error_fail_end``
     - an AXI error in the END of a failed attempt before its epoch step: the
       failure record is not sent
     - 
     - exists
   * - ``sch_refuse_again``
     - a lane refused, failed and asking again on an unchanged calendar is
       refused and reported a second time (EVENT.ADMISSION, CNT_REFUSE)
     - 
     - exists
   * - ``sch_drain_restart``
     - a drain of one lane in the same cycle as a RESTART of another: the
       checker keeps the drain and ``a_restart`` stays quiet
     - 
     - exists
   * - ``sch_commit_capture_done``
     - a commit in CAPTURE in the same cycle as the capture-done or overflow
       pulse: the pulse is kept and the cyclic job starts
     - 
     - exists
   * - ``sch_ana_restart_cycle``
     - a granted analysis job held waiting and ended by an AXI error, a
       retune or a lane reset one cycle before, in and after the RESTART or
       RESET: the job is aborted and no stream starts (``a_ana_restart``)
     - 
     - exists

Cover points: every state and every transition of the state table, refusal
followed by admission, repack with a lane in replay, a reclassification
request during a pending commit. Their cover properties are
``c_sch_state_<state>``, ``c_sch_<from>_<to>``, ``c_sch_refused_admitted``,
``c_sch_repack_replay`` and ``c_sch_reclass_pending``.

tkd_tim
-------

The testbench (``dv/unit/tim``) plays tkd_cap and tkd_sch: per-lane sample
queues behind ``cap_tim_ready`` with random readiness, the sample one cycle
after its pop, calendar writes and lane settings. Every pop is checked
against the calendar rules, and every token against the bit-true model
``dv/model/cpp/tkd_tim_model.cpp`` in data, flags and a latency of 26 cycles.
Samples come from an RRC channel generator that evaluates the pulse at the
exact instants.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``tim_rates``
     - W from 0.5 to 2, the rate 2^31 on the decimation boundary clamped by
       the NCO, at most 17 corrections waiting
     - 
     - exists
   * - ``tim_steps``
     - rotator steps 0, 1, 2^31, 2^32 - 1 and random, full-scale inputs
     - 
     - exists
   * - ``tim_banks``
     - every roll-off bank
     - 
     - exists
   * - ``tim_farrow_instant``
     - mu within 6 LSBs of 32768 (1 - r/W) over the rate range
     - D9
     - exists
   * - ``tim_mu_clamp``
     - mu clamped only to 32767 at the top and by less than
       2^15 (weff - W) / W at the bottom
     - 
     - exists
   * - ``tim_gardner_lock``
     - timing offset up to half a symbol and drift up to 2e-4 at
       Es/N0 = 20 dB, on-time MER within 1 dB of Es/N0 from symbol 3,000
     - 
     - exists
   * - ``tim_gardner_wrap``
     - 32APSK at exactly 4.0 samples per symbol, roll-off 0.2 and Es/N0 =
       20 dB, six lanes with the instant at or near the NCO wrap and two off
       it. From symbol 3,000, the lock bound of ``tim_gardner_lock``, every
       on-time instant lies within 0.05 symbols of the symbol instant of the
       channel
     - 
     - exists
   * - ``tim_back_to_back``, ``tim_one_lane``, ``tim_one_lane_rotated``
     - samples of one lane in consecutive cycles give the tokens of spread
       samples
     - 
     - exists
   * - ``tim_replay``, ``tim_calendar_writes``
     - spare round robin, slot owner in replay, writes in the cycle of their
       slot
     - 
     - exists
   * - ``tim_epoch``, ``tim_epoch_back_to_back``
     - stale samples dropped, a new epoch right behind the old one, an epoch
       that returns to its old number
     - D14
     - exists
   * - ``tim_boundary``
     - BOUNDARY, BLOCK and MARK tokens, settings taken after a boundary
     - 
     - exists
   * - ``tim_settings_scrambled``
     - settings inputs carry noise except in the arrival cycle of a sample
       that loads them (also in ``tim_random_2``)
     - 
     - exists
   * - ``tim_reset_mid_traffic``, ``tim_reset_first_cycle``
     - global reset in traffic, pop and calendar write in the first cycle
     - 
     - exists
   * - ``tim_random``, ``tim_random_2``
     - random settings, readiness, replay and calendar over eight lanes
     - 
     - exists

Cover points: every roll-off bank, k = 0, 1 and 2 instants per sample, a
calendar write in the cycle its slot is used. Their cover properties are
``c_tim_bank_0`` to ``c_tim_bank_6``, ``c_tim_instants_0`` to ``c_tim_instants_2`` and
``c_tim_cal_write_in_use``.

tkd_car
-------

The testbench (``dv/unit/car``) feeds T/2 tokens that the tkd_tim model makes
from RRC channel samples, and plays tkd_sch at each class decision: the lane
waits 512 cycles after the boundary token, and the class and a tap gain of
one over the RMS of the last 1,024 symbols are driven before its next token.
Every symbol token is compared with ``dv/model/cpp/tkd_car_model.cpp`` in
data, label, class, flags and a latency of 27 cycles, and every noise gain per
lane within 421 cycles of its BLOCK token. The lock tests use Es/N0 = 20 dB
and residual offsets of the tkd_cyc line error for PSK and QAM, and of up to
0.011 cycles per symbol for APSK, and a timing drift of 5e-5. Their
threshold, a MER within 1 dB of Es/N0 from 2,500 symbols after the decision
with one complex gain fitted over that range as in the prototype, rests on
the loss of at most 0.41 dB of the prototype (tkd_llr page, soft-output
accuracy). Lock time is the first 250-symbol window after the decision that
meets the threshold with that gain.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``car_lock_<class>``
     - one test per class, four lanes with timing offset and drift, MER and
       lock time printed
     - 
     - exists
   * - ``car_apsk_offset``
     - 16APSK at 13 dB and 32APSK at 16 dB over 4,096-symbol blocks,
       residual within +-0.015, estimate within 6e-4 cycles per symbol
     - D13
     - exists
   * - ``car_apsk_start_phase``
     - 16APSK and 32APSK at 20 dB, carrier phases spread over a quarter
       turn, residual 1e-5 cycles per symbol over 4,096-symbol blocks, the
       rotation of the last 2,000 run symbols against the sent ones within
       5 degrees of a quarter turn
     - 
     - exists
   * - ``car_apsk_start_centroid``
     - as ``car_apsk_start_phase`` with the residual of a front rotator set
       from the spectral centroid, 2e-3 to 1.1e-2 cycles per symbol, so that
       the start phase of the block is arbitrary and the start check must
       bring every lane to within 5 degrees of a quarter turn
     - 
     - exists
   * - ``car_apsk_step_request``
     - eight 32APSK lanes at 39 dB after 1,024-symbol blocks, centroid
       residuals, carrier stepping to 8PSK or QPSK 300 to 1,200 symbols after
       the decision. The error rule of the tkd_llr quality monitor, applied
       to the symbols, gives no request before the step and one within 512
       symbols of it
     - 
     - exists
   * - ``car_apsk_steady_request``
     - eight steady 32APSK lanes at 20, 24, 30 and 39 dB after 1,024-symbol
       blocks, centroid residuals, 20,000 symbols after the decision: no
       request by the same error rule, lock within 5 degrees of a quarter
       turn at the end
     - 
     - exists
   * - ``car_block_cut``
     - 64QAM, 16QAM, QPSK and 8PSK lanes in RUN whose second block starts on
       the token after a boundary and is cut by a boundary eight lane samples
       later, many tokens of one lane in consecutive cycles, every symbol
       token against the model
     - 
     - exists
   * - ``car_frequency_10db``, ``car_frequency_20db``
     - frequency of the block for BPSK, QPSK, 8PSK, 16QAM and 64QAM over
       1,024-symbol blocks, residual within the tkd_cyc line error, omega
       within 6e-5 cycles per symbol at 10 dB and 4e-5 at 20 dB
     - 
     - exists
   * - ``car_frequency_centroid_10db``, ``car_frequency_centroid_20db``
     - lag frequency over 4,096-symbol blocks with the residual of a front
       rotator set from the spectral centroid, uniform within +-1.2e-2 of
       the rate, omega within 6e-5 cycles per symbol for BPSK, QPSK and
       16QAM at 10 dB and 8PSK at 13 dB, and within 4e-5 for every class
       from BPSK to 64QAM at 20 dB
     - 
     - exists
   * - ``car_lock_centroid``
     - BPSK to 64QAM lanes at 20 dB started from the lag frequency and an
       arbitrary carrier phase, residual 2e-3 to 1.2e-2 cycles per symbol,
       MER and lock time as ``car_lock_<class>``
     - 
     - exists
   * - ``car_start_phase_long``
     - 16QAM and 64QAM lanes at 20 to 30 dB decided from blocks of 4,096 and
       8,192 symbols, residual 3e-5 and 6e-5 cycles per symbol and a random
       carrier phase. The start phase must lie within 6 degrees of a quarter
       turn, every 250-symbol window from symbol 300 after the decision
       within 3 degrees of it, and the sliced symbols from symbol 300 must
       equal the sent ones under that turn at an error rate of at most 1e-2
     - 
     - exists
   * - ``car_start_phase_far``
     - QPSK, 8PSK, 16QAM and 64QAM lanes at 20 dB loaded with the lag
       frequency, residual 2e-3 to 1.2e-2 cycles per symbol and a random
       carrier phase. Over the 16 symbols from symbol 256 after the
       decision the derotated symbols must lie within 8 degrees of the sent
       ones up to the symmetry of the class, and the MER of symbols 256 to
       511 against the sent symbols must lie within 3 dB of Es/N0
     - 
     - exists
   * - ``car_cma_to_dd``
     - ACQ flag, label and class across decisions to a class, NONE and REJECT
     - 
     - exists
   * - ``car_hold``
     - taps and omega constant over every block
     - 
     - exists
   * - ``car_noise_gain``
     - noise gain of the held taps against the model and within 0.2 % of a
       floating-point evaluation, banks changed at decisions
     - D8
     - exists
   * - ``car_back_to_back``
     - tokens of one lane in consecutive cycles give the symbols of spread
       tokens
     - 
     - exists
   * - ``car_epoch_change``, ``car_epoch_back_to_back``
     - stale tokens dropped, the first token of a new epoch (data or a MARK)
       right behind a burst of old-epoch tokens in RUN
     - 
     - exists
   * - ``car_reset_mid_traffic``
     - global reset in traffic, a token in the first cycle after it
     - 
     - exists
   * - ``car_commit_boundary``
     - boundaries in RUN with the step shifts and loop gains changed between
       the boundary token and the next token
     - 
     - exists
   * - ``car_settings_scrambled``
     - lane settings, radii and registers carry noise except in the cycle of
       a token that latches them
     - 
     - exists
   * - ``car_flag_corners``
     - BLOCK in HOLD, BLOCK on a MARK, BLOCK and BOUNDARY on one token, a
       boundary in ACQ and on the decision token
     - 
     - exists
   * - ``car_random``
     - random classes, decisions, block lengths, gaps and bursts
     - 
     - exists

Cover points: ACQ, RUN and HOLD, boundary with NONE and REJECT, accumulator
shift in the APSK estimate. Their cover properties are ``c_car_mode_acq``,
``c_car_mode_run``, ``c_car_mode_hold``, ``c_car_boundary_none``,
``c_car_boundary_reject`` and ``c_car_apsk_shift``.

tkd_cum
-------

The testbench (``dv/unit/cum``) drives symbol tokens, the equalizer gain and
the lane settings of tkd_sch, holds the two tree banks in a register model
and shares a ``tkd_recip_share`` with two requesters of random traffic. Every
result is compared with the bit-true model ``dv/model/cpp/tkd_cum_model.cpp``,
also in the statistical tests, whose figures are RTL figures. Bursts come
from a seeded symbol-level generator in the testbench, as the equalized
output of tkd_car would give them (CMA scale, AWGN, residual offset up to
1e-5 of the rate, 3e-3 for APSK). The floor word is fitted to the true noise
with a random error of 0.25 dB rms, through the noise path of the tkd_cum
page. The model latches the lane settings at the BLOCK token and takes the
last equalizer gain of the lane's epoch, as the unit does. Acquisition
blocks (``tb_cum_acq.h``) are the symbol tokens of the bit-true tkd_tim and
tkd_car models fed by an RRC-shaped lane at 2.4 to 4.6 samples per symbol,
roll-off 0.2 to 0.35, timing drift within 20 ppm and a residual offset drawn
uniformly within 1e-5 of the rate or, in a second set, within 1.2e-2, with
SCH_SETTLE 3072 and NCODE 2. The floor word comes from
the true lane noise, and the unit gets the block, the 600 tokens before it
and the last equalizer gain that tkd_car sent.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``cum_bitexact``
     - one block per class, random lane, epoch, NCODE 0 to 2, dcode, fcode,
       gain and rate, 20% gaps, marked and unmarked BLOCK and BOUNDARY, plus
       pure noise, result and job time (at most 480 cycles) against the model
     - 
     - exists
   * - ``cum_moments_exact``
     - the noise made negligible, every feature checked through a probe tree
     - 
     - exists
   * - ``cum_stale_block_token``
     - on every lane a BLOCK token of the old epoch sits in the input register
       when the epoch changes: no block opens and no ``block_done`` follows,
       and a BLOCK token of the new epoch right behind it gives the model's
       result
     - 
     - exists
   * - ``cum_noise_path``
     - one input of the noise path changed per block (every fcode and dcode,
       gain words, floor steps, rate words, equalizer gains)
     - 
     - exists
   * - ``cum_features_exact``
     - a probe tree built from the model's features compares every feature
       against its own value and its value plus one
     - 
     - exists
   * - ``cum_tree_banks``
     - reset value of the nodes, bank selection per job, a one-node tree,
       walk limit in a loop of 32 nodes, six random trees
     - 
     - exists
   * - ``cum_short_block``
     - block closed after 700 of 1,024 symbols gives SHORT and REJECT,
       symbols beyond N are not counted
     - 
     - exists
   * - ``cum_abort``
     - abort at six points of a job gives ABORT in the next cycle, an abort
       while idle is ignored, and the block then gives its full result
     - 
     - exists
   * - ``cum_stale_epoch``
     - tokens and an equalizer gain of a stale epoch interleaved with a block,
       an epoch change in mid-block or after the close drops the block, and
       jobs of a stale epoch or without a closed block give ABORT two cycles
       after the handshake
     - 
     - exists
   * - ``cum_lane_isolation``
     - four and then eight lanes with tokens interleaved at random, blocks
       closing together, both banks
     - 
     - exists
   * - ``cum_block_shift``
     - one burst per class at 25 dB scaled by 2^-k (k = 0 to 7, and 0.7 x
       2^-7) after 600 symbols of the same level: result equal to the model,
       and C42, C40 within 0.01 and C63 within 0.05 of the unscaled burst
     - 
     - exists
   * - ``cum_classify``
     - at least 95% of 100 bursts per class of 4,096 symbols at Es/N0 15 dB
       with the default tree, confusion matrices printed at 8, 11 and 15 dB,
       100 bursts of pure noise all rejected, first for equalized symbols
       and then for the two sets of acquisition blocks of the tkd_tim and
       tkd_car models of the split rule (lane level 0.1 to 0.35 rms,
       residual offset within 1e-5 and within 1.2e-2 of the rate, 600
       symbols before the block), whose distances from every threshold on
       the path of their class are printed at 15 dB
     - 
     - exists
   * - ``cum_split_margin``
     - the bursts and acquisition blocks of ``cum_classify``, drawn from the
       same seeds and compared with the model in the same way. At 15 dB every
       class meets the split rule of the tkd_cum page at every node on its
       path, over its bursts and blocks with the line error together, and the
       split margins are printed at 8, 11 and 15 dB and for the blocks with
       the centroid error at 15 dB
     - 
     - exists
   * - ``cum_classify_low_level``
     - 100 acquisition blocks per class at 15 dB at lane levels of 0.05 to
       0.1 rms (equalizer output 0.2 to 0.4 rms), at least 95% for BPSK,
       QPSK, 8PSK, 16APSK and 32APSK, margins printed. The 16QAM and 64QAM
       rows are printed and not checked, because their split needs the
       absolute scale, which the interference left by the blind equalizer at
       these levels takes away
     - 
     - exists
   * - ``cum_noise_step_reclass``
     - 20 trials of a QPSK block at 6 dB and then a 32APSK block at 16 dB on
       one lane, the floor kept from the 6 dB state and the equalizer gain
       following the CMA scale, both classified right
     - D8
     - exists
   * - ``cum_split_margin_ncode3``
     - the split rule of the default tree over the draws of ``cum_classify``
       with bursts and acquisition blocks of 8,192 symbols (NCODE 3) at 15
       dB, on the RTL against the model
     - 
     - exists
   * - ``cum_classify_cyc_offset``
     - 100 acquisition blocks of the tkd_tim and tkd_car models per carrier
       at 8, 11 and 15 dB, each turned by the offset that tkd_cyc leaves. The
       offset is drawn from a normal law whose 95th percentile of the
       magnitude is the figure of the line of its hint in the offset table
       of the tkd_cyc page (x^2 for BPSK, x^4 for QPSK and both QAM classes,
       the 16QAM figures serving for 64QAM, x^8 for 8PSK at 15 dB), or 1.2e-2
       of the rate, the largest centroid error at 15 dB, for a carrier
       without a line at every level (the APSK classes, 8PSK
       below 15 dB, and the rows 16QAM/c and 64QAM/c of QAM carriers whose
       x^4 line stays below the hint threshold). At least 95% per row at 15
       dB, confusion matrices printed at every level
     - 
     - exists
   * - ``cum_class_margin``
     - every node of the default tree at 15 dB: the smallest distance of
       each carrier from the threshold, on the side its class must take, as a
       share of the gap of the node, at least 0.1 for every carrier with the
       line error. The gaps come from the class means of the bursts and
       blocks of the split rule, and the carriers are those and the blocks
       of ``cum_classify_cyc_offset``. The carriers with the centroid offset
       and the blocks drawn within 1.2e-2 of the rate are reported only
     - 
     - exists

Cover points: every feature selector, every leaf class, walk limit reached,
block shifts 0 to 7. The cover properties are ``c_cum_feature_0`` to
``c_cum_feature_8``, ``c_cum_feature_zero`` (codes 9 to 15),
``c_cum_leaf_1`` to ``c_cum_leaf_7``, ``c_cum_leaf_reject``,
``c_cum_walk_limit`` and ``c_cum_shift_0`` to ``c_cum_shift_7`` (the shift
latched at a block start).

Figures of ``make -C dv/unit/cum run`` (seed 1, RTL, every result equal to
the model), default tree, 100 bursts or blocks of 4,096 symbols per class,
number decided right:

================================== ===== ===== ===== ====== ====== ===== =====
Symbols, Es/N0                     BPSK  QPSK  8PSK  16APSK 32APSK 16QAM 64QAM
================================== ===== ===== ===== ====== ====== ===== =====
equalized, 15 dB                   100   100   100   100    100    100   100
equalized, 11 dB                   100   100   100   100    100    100   98
equalized, 8 dB                    100   100   100   100    98     93    97
acquisition 1e-5, 15 dB            100   100   100   100    100    100   100
acquisition 1e-5, 11 dB            100   100   100   100    100    99    98
acquisition 1e-5, 8 dB             100   100   100   100    99     93    91
acquisition 1.2e-2, 15 dB          100   100   100   100    100    100   100
acquisition 1.2e-2, 11 dB          100   100   100   100    100    99    98
acquisition 1.2e-2, 8 dB           100   100   100   100    99     99    75
acquisition 1e-5, 15 dB, level     100   99    99    97     99     61    100
0.05-0.1
================================== ===== ===== ===== ====== ====== ===== =====

The 32APSK errors at 8 dB are blocks taken for 64QAM, and at 8 dB 24 of the
64QAM blocks with the centroid error are taken for 16QAM and one for
16APSK. Every other error is 16QAM taken for 64QAM or the reverse. At the
low level one QPSK block is taken for 16QAM, one 8PSK block for 16APSK,
three 16APSK blocks for 32APSK and one 32APSK block is rejected by node 7.
All 100 bursts of pure noise were rejected in both symbol sets.

Smallest distances from a threshold at 15 dB (``cum_split_margin``) over the
bursts and the acquisition blocks with the line error of each class, as a
share of the gap of the node (split rule of the tkd_cum page, at least
0.1): 16QAM 0.004 at node 6 (C42, 0.0002 in feature units), which misses the
rule, so ``cum_split_margin`` fails and is listed as a known issue. Then
follow 32APSK 0.163 and 64QAM 0.276 at node 4 (L40), 64QAM 0.179 at node 6,
16APSK 0.243 at node 5 and 8PSK 0.278 at node 3, and every other node
leaves its classes more. The blocks with the centroid error, reported
against the gaps of their own means, keep 0.111 for 64QAM at node 4 and
0.078 for 64QAM at node 6. The threshold of node 6 was set on a selection
set with other seeds before this run. In ``cum_block_shift`` the features
of every class moved by at most 0.0007 in C42, 0.0012 in C40 and 0.038 in
C63 between the unscaled burst and levels down to 0.7 x 2^-7, where the
unit without the block shift moved them by up to 7.3. In
``cum_noise_step_reclass`` all 20 QPSK blocks at 6 dB and all 20 32APSK
blocks at 16 dB after the step were classified right. With the equalizer
gain of the 6 dB state the model also classifies all 20 32APSK blocks
right, because the APSK split uses Q, which does not depend on the noise
correction.

With the offset that tkd_cyc leaves (``cum_classify_cyc_offset``, seed 1)
every row keeps 99 or more of 100 blocks at 15 dB (16QAM with the x^4
offset 99, one taken for 64QAM, and 100 for both QAM rows with the centroid
offset). At 11 dB 16QAM/c keeps 97 and at 8 dB 64QAM/c 82 and 64QAM with
the x^4 offset 89. In ``cum_class_margin`` the carriers with a line offset
miss the rule only at node 6 (C42): a 16QAM block with the x^4 offset lies
0.135 of the gap on the 64QAM side, and the 16QAM carriers of the split
rule keep 0.004. 64QAM with the x^4 offset keeps 0.151 there and every
other share is at least 0.163 (32APSK at node 4). Of the carriers with the
centroid offset, which are reported only, 16QAM/c keeps 0.015 and 64QAM/c
0.032 of the gap at node 4 and the 64QAM blocks drawn within 1.2e-2 0.098.
The test fails and is listed as a known issue.

tkd_llr
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``llr_class_*``, ``llr_points_exact``, ``llr_random_*``
     - demapper, scale and SNR against the model for every class, on noisy
       symbols and on exact constellation points
     - 
     - exists
   * - ``llr_saturation``, ``llr_packing``
     - LLR clamp at both ends, bit position of LLR k for 1 to 6 bits per
       symbol, straddling groups
     - D7
     - exists
   * - ``llr_scale_clamp``
     - window scale clamped at 0xFFFF after exact points of QPSK, BPSK and
       8PSK over three windows
     - 
     - exists
   * - ``llr_boundary``, ``llr_boundary_crowd``
     - flush and padding at a boundary, record token with SNR, counts and
       flags, eight lanes closing within a few cycles
     - D7
     - exists
   * - ``llr_queue_worst``
     - a token in every cycle, boundaries on all eight lanes in a row, then
       eight closes in a row, the input queue and the beat queue never
       overflow (peaks printed)
     - 
     - exists
   * - ``llr_monitor_qpsk_8psk``, ``llr_monitor_8psk_qpsk``,
       ``llr_monitor_qpsk_bpsk``, ``llr_monitor_steady``
     - reclassification requested within 512 symbols of a step up or down,
       no request on a steady carrier of any class
     - D15
     - exists
   * - ``llr_close``, ``llr_close_crowd``
     - close token flushes the packer whatever the epoch, after the lane's
       symbols already in the pipeline
     - D14
     - exists
   * - ``llr_isolation_*``, ``llr_back_to_back``
     - a lane's stream is bit-identical alone and among busy neighbours, and
       with its symbols back to back or spread
     - 
     - exists
   * - ``llr_thresholds``, ``llr_block``, ``llr_latch_points``,
       ``llr_global_reset``
     - monitor settings, hold during a reclassification block, settings
       latched at the burst start, reset in mid-traffic and the first cycle
       after it
     - 
     - exists
   * - ``llr_monitor_short_bursts``
     - modulation steps 300 symbols after the decision with bursts of 262 to
       291 symbols, on eight lanes over the QPSK, 8PSK, BPSK and 32APSK
       pairs: each is requested within 512 symbols
     - D15
     - exists
   * - ``llr_monitor_late_step``
     - steps in the last 100 symbols of bursts of 790 and 1,100 symbols and a
       32APSK step 300 symbols after its decision, each requested within 512
       symbols
     - D15
     - exists
   * - ``llr_monitor_apsk_lock``
     - the APSK lock rule against the model: 16APSK and 32APSK lanes on their
       points at 15 and 16 dB raise no request, lanes whose carrier turns by
       1e-2 cycles per symbol raise POINTS at symbol 6,143 after the decision,
       or within 4,096 symbols of a turn that starts later
     - 
     - exists

Cover points: every class, a symbol straddling two groups, a burst shorter
than one window, both request reasons. Their cover properties are
``c_llr_class_1`` to ``c_llr_class_7``, ``c_llr_straddle``, ``c_llr_short_burst``,
``c_llr_request_error`` and ``c_llr_request_points``.

tkd_dma
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``dma_multi_lane``, ``dma_ring_wrap``, ``dma_random``
     - several lanes, small and wrapping rings, random buffer sizes, page
       crossings, weights, stalls and bus delays
     - 
     - exists
   * - ``dma_records``, ``dma_completion_order``, ``dma_head_timing``
     - record join with and without token, completion after the responses,
       RING_HEAD latency
     - 
     - exists
   * - ``dma_join_crowd``
     - rings stalled so that every record merges, three records of every
       lane back to back on all eight lanes, no join FIFO overrun
     - 
     - exists
   * - ``dma_weights``, ``dma_outstanding``
     - write shares follow WEIGHT.DMA, outstanding limit
     - 
     - exists
   * - ``dma_stall_class_change``
     - stalled ring across a class change, released later, other lanes
       unaffected
     - D11
     - exists
   * - ``dma_error_response``, ``dma_lane_reset``, ``dma_global_reset``
     - error responses, lane reset with writes in flight, global reset in
       mid-traffic and an access in the first cycle after it
     - D10
     - exists
   * - ``dma_drop_groups``
     - whole groups dropped to the boundary, FIRST_DROP, DROP_COUNT,
       TRUNCATED on the LAST data and the record descriptor
     - D11
     - planned
   * - ``dma_record_merge``
     - ring stalled over many maximum-length bursts, merged record sums and
       flags, no record lost, the open entry closed as soon as an entry frees
     - D16
     - planned
   * - ``dma_record_page_split``
     - record buffer across a 4 KB boundary written as two bursts
     - 
     - planned
   * - ``dma_response_order``
     - responses out of order across IDs, in order per ID
     - 
     - planned
   * - ``dma_error_closed_buffer``
     - a DECERR on the B response of a record write and a SLVERR on the burst
       that fills a data buffer: the closed buffer completes with ERROR,
       BYTES as issued, LAST and TRUNCATED clear
     - 
     - exists
   * - ``dma_closing_burst``
     - the last data of a burst that an epoch change closes, with 48-byte and
       64-byte buffers: every data completion carries the burst number of its
       record
     - 
     - exists
   * - ``dma_stop_full_buffer``
     - a lane reset while a full buffer waits for the end of its burst: the
       buffer completes without ERROR and with LAST clear, as a closed buffer
     - 
     - exists

Cover points: eight bursts outstanding, a completion waiting for a response,
a record without data, a record descriptor shorter than 48 bytes. Their cover
properties are ``c_dma_outstanding_full``, ``c_dma_completion_wait``,
``c_dma_record_no_data`` and ``c_dma_record_desc_short``.

tkd_reg
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``reg_reset_values``, ``reg_rw_fields``
     - reset value and access type of every field of the map
     - 
     - exists
   * - ``reg_axi_ordering``, ``reg_w1c_race``
     - channel ordering, read and write in one cycle, W1C against a hardware
       set for every EVENT bit with a source (EXPIRED and ADMISSION included),
       and every counter, CNT_EXPIRE included
     - 
     - exists
   * - ``reg_commit_boundary``, ``reg_commit_refuse``
     - commit taken at a boundary, every refusal code and their priority,
       quota rule at each CLEN, a refusal over a pending commit
     - D1
     - exists
   * - ``reg_ring_race``
     - a ring overlapping another lane's pending or releasing ring refused,
       one release per lane
     - D12
     - exists
   * - ``reg_irq``
     - irq from events and enables
     - 
     - exists
   * - ``reg_global_reset``, ``reg_lane_reset``, ``reg_random``
     - resets and the first access after each, random traffic
     - D10
     - exists
   * - ``reg_unmapped``
     - SLVERR and zero data on unmapped addresses, WSTRB not all ones, read
       latency
     - 
     - planned
   * - ``reg_reset_races``
     - take against a reset write, event pulse and a new reset write at the
       end of a lane reset
     - 
     - planned

Cover points: every register page, every EVENT bit, a commit replacing a
pending commit. Their cover properties are ``c_reg_page_0`` to ``c_reg_page_8``,
``c_reg_event_<bit>`` and ``c_reg_commit_replace``.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``regmap_parse``, ``regmap_build``
     - ``tkd_regmap.vh`` and ``tkd_regs.h`` parse fully and build under
       Verilator, gcc (C99) and g++
     - 
     - exists
   * - ``regmap_names``, ``regmap_values``
     - every name is in both files, and every offset, field position, width
       and reset value evaluates equal
     - 
     - exists
   * - ``regmap_layout``
     - offsets aligned and unique including active copies and arrays, fields
       inside 32 bits without overlap, reset values inside their fields,
       record and descriptor fields inside their words
     - 
     - exists
   * - ``regmap_doc``
     - every offset, field position, width and reset value of the register,
       descriptor and record tables of the interface page equal to the RTL
       values, and every RTL register and field present in those tables
     - 
     - exists
   * - ``regmap_helpers``
     - address and field macros of the header against the page rule
     - 
     - exists

Demodulation back end
---------------------

The back end of the whole-block model (``dv/model/cpp/tkd_demod_model.cpp``)
takes one lane's samples from the anchor on and composes the tkd_tim,
tkd_car, tkd_cum and tkd_llr models. It places the block start, the block
end and the maximum burst boundaries in lane sample indices as the tkd_sch
page does, decides at each block end and returns the records and LLR bytes
of every burst. The tests in ``dv/unit/demod`` drive it with lane samples
from the RRC channel generator of ``dv/unit/tim`` (pulse at the exact
instants, AWGN, a carrier offset that the front rotator removes down to
1e-5 cycles per symbol). The floor word is derived from the channel noise by
the noise formula of the tkd_cum page, with GAIN 256 and fcode 0. Blocks are
4,096 symbols long, with 1,500 symbols from the anchor, as in the chain run
of the tkd_cum page. A rejected attempt is followed by a new capture 1,024
samples after its block end, with the next epoch. No RTL is involved, so
these are model figures.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``demod_classify_15db``
     - the first complete acquisition block of every class at 15 dB decides
       the class sent
     - 
     - exists
   * - ``demod_classify_residual``
     - BPSK, QPSK, 8PSK, 16QAM and 64QAM at 15 dB decide the class sent with
       the residual offset that the tkd_cyc page gives as the 95th percentile
       of its interpolated line at 15 dB (2.2e-6 for BPSK, 4.4e-6 for QPSK,
       8e-6 for 8PSK, 1e-5 for the QAMs)
     - 
     - exists
   * - ``demod_acq_block_length``
     - every acquisition block holds N symbols, 28 blocks over seven classes
       and four rates
     - 
     - exists, fails (see below)
   * - ``demod_ber_20db``
     - bit errors of the LLR signs at 20 dB from 3,000 symbols after each
       commit, against the sent symbols with the lag fitted once and the
       rotation per burst, at most the ideal slicer rate at 19 dB plus three
       errors
     - 
     - exists
   * - ``demod_burst_rules``
     - acquisition burst from c to e, burst lengths of SCH_MAX_BURST.LENGTH x
       1,024 samples or to a reclassification block end, FIRST_SEQ,
       FIRST_SYMBOL and burst number tiling, symbol counts against the rate,
       LLR bytes, PAD and zero padding, REJECT only on the last burst
     - 
     - exists
   * - ``demod_reject_noise``
     - noise alone is rejected at e, with one record that has ACQUISITION,
       REJECT and no LLRs
     - 
     - exists
   * - ``demod_snr_20db``
     - record SNR of BPSK, QPSK and 8PSK bursts whose window result took
       effect lies between 18.5 and 21 dB at 20 dB
     - 
     - exists
   * - ``demod_reclass_step``
     - a step from 8PSK to QPSK is requested with reason POINTS within 512
       symbols, the block starts at max(q + 512, b + 1) with a maximum burst
       length of 4 and 16 and decides QPSK (or is short and the retry decides
       QPSK), the burst ending at the block keeps 8PSK with RECLASS
     - D15
     - exists
   * - ``demod_reclass_down``
     - steps from 32APSK to 8PSK, QPSK to BPSK and 8PSK to QPSK at 20 dB: a
       request within 512 symbols, the new class decided and no further
       request
     - D15
     - exists
   * - ``demod_steady_no_reclass``
     - no reclassification request for any class at 20 dB with the carrier
       phase at the anchor at 0, 15, 30 and 45 degrees
     - 
     - exists
   * - ``demod_apsk_start_residual``
     - 16APSK and 32APSK at 20 dB with a residual of 1e-3 and 1e-2 cycles per
       symbol in the acquisition block and carrier phases of 0 to 40 degrees:
       no request and the inner ring of run symbols 2,500 to 8,000 within 5
       degrees of a quarter turn
     - 
     - exists, fails at SEED=7 (a 16APSK lane 24 degrees off)
   * - ``demod_apsk_start_16db``
     - the same at 16 dB with a residual of 3e-3: every lane within 5 degrees
       of a quarter turn, requests printed only
     - 
     - exists, fails (32APSK lanes locked off a quarter turn, listed)
   * - ``demod_apsk_hold_16db``
     - the lanes of ``top_apsk_hold_ncode0`` and ``top_apsk_hold_ncode2`` in
       the block model: 16APSK and 32APSK at 16 dB, 4.0 samples per symbol,
       roll-off 0.2, NCODE 0 and 2 with SCH_SETTLE.COUNT 800 and 3,072,
       carrier phases of 0, 20 and 40 degrees, 20,000 symbols after the
       decision. From symbol 256 after the decision the hard decisions of the
       LLRs may have at most the symbol errors of an ideal slicer on the sent
       symbols 1.5 dB below Es/N0, no 256-symbol chunk may be more than half
       wrong, the quarter turn may not change, and no request is raised
     - 
     - exists, fails at most seeds (32APSK lanes off their points from
       symbol 256 to 767, and at NCODE 0 lanes whose start frequency is far
       off, listed)
   * - ``demod_apsk_off_points``
     - 16APSK and 32APSK at 16 dB, NCODE 2, carrier phases of 0 and 20
       degrees, whose carrier steps by 1e-2 cycles per symbol 4,000 symbols
       after the decision: a request within 4,096 symbols of the step. The
       same lanes without the step at 15 and 16 dB raise none while they are
       on their points, and one by symbol 6,144 when they are off them from
       the decision. Prints the fraction of outer-ring symbols near their
       point per judged block of the lock rule
     - 
     - exists
   * - ``demod_lane_levels``
     - QPSK, 32APSK and 64QAM at 20 dB with lane levels of 0.021 to 0.3 RMS:
       the class decided right, no request, the QPSK record SNR within 1.5 dB
     - 
     - exists
   * - ``demod_commit_end``
     - a commit taken at the next boundary doubles the mean LLR magnitude of
       the following bursts, an end boundary closes the lane with ERROR at b
     - 
     - exists
   * - ``demod_start_frequency_20db``
     - QPSK, 8PSK, 16QAM and 64QAM at 20 dB, decided by a tree that holds
       only their class, with residual offsets of 1e-5, -2e-3, 5e-3, -8e-3,
       1.2e-2 and -1.2e-2 cycles per symbol in the 4,096-symbol acquisition
       block: the loaded omega within 4e-5 of the residual, the lag
       frequency taken beyond 1.5 times half the range of h and not below
       half of it
     - 
     - exists
   * - ``demod_start_frequency_low``
     - the same for QPSK and 16QAM at 10 dB and 8PSK at 13 dB with residuals
       of -1.2e-2, 7e-3 and 1.2e-2, omega within 6e-5
     - 
     - exists
   * - ``demod_start_lock_20db``, ``demod_start_lock_low``
     - the lanes of the two tests above after their decision: no request,
       MER against the sent symbols within 1 dB of Es/N0 from 3,000 symbols
       after the decision, and at 20 dB the bit errors of
       ``demod_ber_20db``
     - 
     - exist
   * - ``demod_qam_start_block``
     - 16QAM and 64QAM at 20, 26, 32 and 37 dB with acquisition blocks of
       4,096 and 8,192 symbols and residual offsets of 1e-5 and -1e-5
       cycles per symbol, decided by a tree that holds only their class.
       The derotated symbols of the 16 symbols after the decision lie within
       6 degrees of the sent ones, up to a quarter turn. From symbol 300
       after the decision the LLR signs match the sent symbols under one
       rotation for every burst, with no more bit errors than the ideal
       slicer 1 dB below the Es/N0, and no request is raised
     -
     - exists
   * - ``demod_end_before_block``
     - an end boundary that becomes known after a reclassification request
       and before its block starts leaves no block: the request is not
       placed, no BLOCK flag follows it, and the lane stops at the boundary.
       A retune places its own boundary (Interface, Commits) and a block
       starts after every pending boundary (tkd_sch page), so no block is
       ever cut by a retune
     - 
     - exists

Three tests fail on the specification as it stands. In
``demod_acq_block_length`` 2 of 28 blocks hold 4,095 symbols. The block end
e = s + ((N x recip) >> 13) lies up to 0.4 symbol periods short of N symbols,
because recip and the shift both truncate, so tkd_cum marks the block SHORT
and the attempt is rejected. ``demod_steady_no_reclass`` failed for 16APSK at
3.1 samples per symbol, where ERROR requests came 512 to 11,347 symbols after
a commit from lanes locked one outer point away, until the APSK start phase
of the tkd_car page was added. ``demod_ber_20db`` failed for the same 16APSK
lanes at SEED=7 with a bit error rate of 5.5e-2 until the APSK start check
was added, and now gives 9.6e-6 (``make -C dv/unit/demod run SEED=7``). Before the x^n peaks of tkd_cyc were
interpolated, ``demod_classify_residual`` ran at 1.3e-4, 6e-5 and 3e-5 of the
symbol rate, and BPSK and QPSK were decided 8PSK and 16QAM and 64QAM 32APSK.
The phase loop is off during the acquisition block, so the constellation
turns by the residual times N over the block, and C20 and C40 average out.
The tkd_cum figures assume a residual of at most 1e-5.

The model takes a maximum burst boundary b as pending in tkd_cap for a
request at q when b - 2,048 <= q. tkd_sch decides this from the writer
position, which can lie ahead of q by the samples in flight and the backlog,
so a request within that distance of b - 2,048 can place its block
differently in the RTL.

Soft-output accuracy
--------------------

The MER area (``dv/unit/mer``) measures the MER of the symbols that enter
tkd_llr, in the bit-true back end and in a floating-point rendering of the
same chain (``FloatLane`` in ``dv/model/py/tkd_float_demod.py``: matched
filter before the cubic Farrow, Gardner loop, equalizer and phase loop, with
no rounding, saturation or table). Both take the same 16-bit lane samples,
which the NumPy channel model generates at Es/N0 = 20 dB with a lane RMS of
0.25, and the same block start and end. The bit-true run uses the
``tkd_demod`` lane with a one-node tree that decides the class sent and the
error threshold at its maximum, so that no reclassification block is
placed. The floating-point chain takes its decision gain from the block
power less the chain noise. Each run has 2,500 symbols of CMA before a
1,024-symbol block, and the MER is data-aided, with one complex gain, over
4,000 symbols from 2,500 symbols after the decision. A point passes when
the two MERs differ by at most 0.25 dB.

Each test has five points at 2.25, 2.7, 3.1, 4.0 and 5.3 samples per
symbol (roll-off 0.2, 0.35, 0.25, 0.2 and 0.35) and a coarse carrier offset
that the front rotator removes. The sweeps are timing phase 0 to 0.8 symbol,
timing drift -2e-4 to 2e-4, and a residual carrier offset of up to 6e-5
cycles per symbol for 64QAM (the tkd_cyc line error at its 95th percentile)
and up to 0.011 for 32APSK.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``mer_32apsk_timing_phase``, ``mer_32apsk_timing_drift``,
       ``mer_32apsk_carrier_offset``, ``mer_64qam_timing_phase``,
       ``mer_64qam_timing_drift``, ``mer_64qam_carrier_offset``
     - fixed-point and floating-point MER within 0.25 dB on every point, one
       OK decision of the class sent, no reclassification request, table of
       both MERs and their difference printed
     - D4, D9
     - exists

The floating-point chain follows the current tkd_car page, which loads the
phase loop frequency from the block estimate for APSK only. A change of
that rule must be made in both models.

Top level
---------

The scenario truth of every top-level case lists the modulation of each
carrier. The tests that run several lanes against the block model also check
the class of every data record against the modulation of the carrier the
lane is tuned to, because the model and the RTL can share a wrong decision.
On a carrier with modulation steps a record may also carry a modulation that
the carrier sent before the record's last sample.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``top_reg_access``
     - reset value of every register of the global page and of all eight
       lane pages, identification, SLVERR and zero data on unmapped offsets
       and pages 9 to 15, read-back of every RW field with random channel
       delays, partial strobes, RO and WO writes, node writes to the busy
       and the free tree bank, TIME_LO against the valid ADC beats since
       reset, write and read response timing on every access
     - 
     - exists
   * - ``top_global_reset``
     - ``rst_n`` asserted with ADC beats, register accesses and a
       descriptor fetch in flight, every ready, valid and ``irq`` output low
       up to cycle 0, a read and a write presented in cycle 0 and taken in
       cycle 1, the read returning the reset value, TIME_LO counting beats
       from cycle 0, reset values afterwards and no master transaction
       until a ring is enabled
     - 
     - exists
   * - ``top_lane_reset_idle``
     - soft reset of an idle lane with an accepted and a refused commit
       behind it, STATUS, EVENT, counters and active bank at reset values
       in the first reads after CTRL.RESET reads 0, EPOCH advanced by one,
       shadow bank, EVENT_ENABLE and ring registers kept, ``irq`` cleared,
       the next commit checked by the ordinary rules
     - 
     - exists
   * - ``top_psd_detect``
     - two-carrier scenario stream with valid gaps, published table read
       over the register port with a consistent PUBLISH, one entry per
       carrier with the centre within 2 + 0.02 W bins and the width within
       4 + 0.03 W bins of the occupied bandwidth W, entries above COUNT
       zero, power difference within 1 dB, ``irq`` on INT_STATUS.PSD and
       its W1C
     - 
     - exists
   * - ``top_one_lane_smoke``
     - one lane in auto mode on one QPSK carrier with the tkd_cum default
       tree leaves OFF and reaches CAPTURE and ANALYSE, the claim flags and
       DCODE of the claimed entry, ANALYSE left within the anchor distance,
       a known RATE within 1%, RUN with QPSK and LOCK, two demodulated
       records, AXI4 attributes, fetch window and every completion, record
       and LLR group checked by format
     - 
     - exists
   * - ``top_blind_lock_<class>`` (seven classes), ``top_blind_lock_one_qpsk``,
       ``top_blind_lock_low_qpsk``, ``top_blind_lock_low_8psk``
     - one lane in auto mode on one seeded carrier per class and two
       low-rate carriers, at 3.3 to 31 Msym/s (D = 4 to 32) with roll-off
       0.2 to 0.35 and random timing phase, drift and offset, with the tkd_cum default tree in bank 1 and maximum bursts of
       1,024 lane samples. The published table equals the tkd_psd model, T0
       lies between the commit write and the first CAPTURE, and RATE, OFFSET,
       every record field and every LLR up to the third data burst equal the
       block model. The data bursts carry the class of the scenario.
     - 
     - exists
   * - ``top_eight_auto``
     - eight lanes in auto mode committed before the first table, one carrier
       each at D = 4 to 256 with roll-off 0.2 to 0.29 and mixed classes and
       weights, and 4K quotas that fill the 32K pool. A commit one QUOTA unit
       below the quota rule is refused with code QUOTA for every CLEN. The
       table and its claim flags equal the block model, T0 of each lane lies
       between the end of the first period and the first poll past TUNE,
       every ANALYSE seen in STATUS is the next cyclic job of the block model
       (the first capture of a confirming pair included), lies between its
       capture end and its anchor and leaves the model's code in ANALYSIS at
       the first poll after it, and every record field and LLR of every
       lane equals the block model. Every lane reaches RUN with a data burst,
       RATE within 2e-3 of its carrier, the carrier's class and no overflow
     - D1
     - exists
   * - ``top_eight_rolloff01``
     - the lanes of ``top_eight_auto`` with the 8PSK carrier of lane 7 at
       roll-off 0.1, run until lane 7 has three records and every lane has
       written a record. Lane 7 claims that carrier at D = 256, and the
       first STATUS poll after each analysis shows the model's code in
       ANALYSIS. Where the block model gives an unknown rate for every
       capture, STATE shows BACKOFF or CAPTURE with no hint, class or lock,
       lane 7 never goes past BACKOFF, RATE reads 0 at the end and CNT_RETRY
       counts every failure record. Where the model finds the rate, RATE
       lies within 2.5e-4 of the carrier's and every data record carries the
       carrier's class. Every record and LLR of every lane equals the block
       model
     - D28
     - exists
   * - ``top_eight_isolation``
     - six carriers in auto mode, once alone and once beside a seventh auto
       lane whose descriptors stop for 14 maximum bursts and an eighth lane
       in fixed mode over pure noise. The ADC stream has no valid gaps, so
       the six lanes tune at the same beat in both runs. The noise lane only
       retries and writes no data. The stalled lane stays in RUN, its dropped
       groups are counted, its records merge in the last free store entry
       and none is lost, and its bursts after the stall are whole. Every
       completion and buffer byte of the six lanes is the same in both runs,
       and every lane of both runs equals the block model. The analyses of
       every lane are counted and their ANALYSIS codes checked as in
       ``top_eight_auto``, so the first capture of a confirming pair of the
       noise lane counts as one analysis. Every carrier lane of both runs
       shows RUN with its carrier's class at its last poll, and its last
       data record carries that class
     - 
     - exists
   * - ``top_isolation_retry``
     - as ``top_eight_isolation`` with one lane made to retry
     - D6
     - planned
   * - ``top_share_weights``
     - eight fixed lanes with weights 3, 1, 2, 2, 1, 1, 4 and 2 at D = 4, 8
       and 16, three carriers that the reset tree rejects and five lanes on
       noise only, SCH_RETRY.PERIOD 2^19 and no backoff. The cyclic engine
       cycles of the first 64 jobs are within 3% of the weights, every job
       starts within seven job budgets of its capture, every capture lies at
       c' = max(c + R, x) with its anchor at c + A, and in a second run with
       lane 6 at weight 1 and lane 5 off the other six lanes have the same
       captures and records. Every lane's records equal the one-lane block
       model
     - D6, D17
     - exists
   * - ``top_share_busy``
     - the eight lanes of ``top_share_weights`` with SCH_RETRY.PERIOD
       453,632, the shortest with R >= A for every lane, all starting
       together so that requests queue. Cyclic engine shares within 3% of
       the weights over 64 jobs per lane, every job started within seven job
       budgets, every capture at c' = max(c + R, x). The run stops at 4
       million cycles (``+share_cycles=N`` changes it), which gives 9 to 33
       jobs per lane, so the 64-job check fails
     - D6
     - exists, fails
   * - ``top_admission``
     - three lanes at D = 4 and one at D = 8 reserve 56 slots. A fifth lane
       at D = 8 waits in ADMIT without slots, counts CNT_REFUSE, overflows
       and fails with a record, and is admitted at a later attempt after a
       lane leaves. Every replay episode hands over to live within
       64 ceil(k (B - THRESHOLD) / 8) + 128 cycles of its peak backlog B,
       with k lanes in replay during the episode. Lanes 1 to 3 equal the
       one-lane block model
     - 
     - exists
   * - ``top_admission_again``
     - three lanes at D = 4 hold 48 of the 56 slots and a fourth at D = 4 is
       refused: CNT_REFUSE and EVENT.ADMISSION as the model's allocator,
       EVENT.ADMISSION cleared by software. The lane overflows in ADMIT,
       counts one CNT_RETRY, and at its next attempt is refused again on
       the unchanged calendar within 20,000 cycles: CNT_REFUSE 2,
       EVENT.ADMISSION set again, the lane in ADMIT without ADMITTED and no
       second overflow
     - D35
     - exists
   * - ``top_mod_steps_up``, ``top_mod_steps_down``
     - one carrier on one symbol clock stepping QPSK to 8PSK to 32APSK, and
       32APSK to 8PSK to QPSK to BPSK, with no maximum burst length: a
       request within 512 symbols of each step (taken from the block end of
       the burst with RECLASS, latency printed), the burst from the block
       end in the new class, epoch, CNT_RETRY and LOCK kept, symbol counts
       against the rate, every record and LLR equal to the block model,
       FIRST_SEQ and FIRST_SYMBOL tiling the run, and the burst open at the
       final disable closed with its record
     - D7, D15
     - exist
   * - ``top_mod_burst_one``, ``top_mod_burst_tail``
     - one fixed lane at 31.25 Msym/s and about 39 dB (D = 4). QPSK steps to
       8PSK 300 symbols after the decision with SCH_MAX_BURST.LENGTH 1 (bursts
       of about 284 symbols), and 8PSK steps to QPSK 60 symbols before the end
       of a burst of about 1,138 symbols with LENGTH 4. Each test checks the
       place of the step, a request within 512 symbols (taken from the block
       end as in ``top_mod_steps_up`` and matched to a model request),
       STATUS in RECLASS and EVENT.RECLASS, the new class and LOCK at the end
       without a restart, and every record and LLR equal to the block model
     - D15
     - exist
   * - ``top_apsk_change_burst1``, ``top_apsk_change_burst2``,
       ``top_apsk_change_burst5``
     - three fixed lanes at D = 4 on 32APSK carriers of 28.2 to 30.9 Msym/s at
       about 39 dB, default tree, SCH_SETTLE.COUNT 800 and
       SCH_MAX_BURST.LENGTH 1, 2 and 5. The carriers step to 8PSK, QPSK and
       8PSK 449, 749 and 1,049 symbols after their decisions. Each lane must
       ask within 512 symbols of its step with no request before it, end in
       the new class with LOCK and without a restart, and every record and
       LLR must equal the block model
     - D15
     - exist
   * - ``top_apsk_steady_pair``
     - a 16APSK and a 32APSK carrier at 20 dB under the settings of
       ``top_apsk_change_burst2``: both lanes in RUN for 20,000 symbols after
       the decision with no request in the RTL or the model, records and
       LLRs equal to the block model
     - 
     - exists
   * - ``top_apsk_hold_ncode0``, ``top_apsk_hold_ncode2``
     - three fixed lanes at D = 4 committed before the first floor, on two
       32APSK carriers at 16.0 and 16.5 dB and a 16APSK carrier at 16.0 dB,
       all at 28.125 Msym/s (4.0 samples per symbol), roll-off 0.2, timing
       phases a third of a lane sample apart. Default tree, PSD_CTRL 0x01,
       SCH_CYC_BUDGET 13,000, SCH_ANCHOR.SPACING 500, and NCODE 0 with
       SCH_SETTLE.COUNT 800 and SCH_MAX_BURST.LENGTH 4, or NCODE 2 with 3,072
       and 8. Every lane holds its class in RUN for 20,000 symbols after the
       decision with records and LLRs equal to the block model. From symbol
       256 after the decision every data burst is compared with the sent
       symbols up to a quarter turn, in 256-symbol chunks, and may have at
       most the symbol errors of an ideal slicer on the sent symbols 1.5 dB
       below Es/N0 of its carrier, with no change of alignment
     - 
     - exist, both fail (the 32APSK lane at 16.5 dB starts 1/16 cycle per
       symbol off its carrier, and at NCODE 0 the 32APSK lane at 16.0 dB
       is off its points from symbol 256 to 1,023, listed)
   * - ``top_reprogram_traffic``
     - LLR_SCALE of one of three streaming lanes set to zero and committed
       after a burst boundary: records and LLRs of every lane equal to the
       block model, the lane equal to the same lane without the commit up
       to its next boundary and different after it, no epoch change that
       the model does not make
     - 
     - exists
   * - ``top_mer_32apsk``, ``top_mer_64qam``, ``top_mer_32apsk_low_sps``,
       ``top_mer_64qam_low_sps``
     - one lane in auto mode at Es/N0 20 dB, 5.0 and 4.8 samples per symbol
       (D = 8) and 2.8 and 2.7 (D = 16), with timing phase, drift and
       carrier offset, the class forced
       by a one-node tree and the error threshold at its maximum, as in the
       MER area. The table, RATE, OFFSET, every record field and every LLR of
       three 4,096-sample data bursts equal the block model.
     - D4, D9
     - exists
   * - ``top_acq_50msym``, ``top_acq_decimation_boundary``
     - 50 Msym/s at roll-off 0.35, and 22.5 Msym/s at roll-off 0.25 whose
       occupied bandwidth lies on the dcode 0 to 1 boundary, each in auto
       mode: DCODE by the dcode rule from the claimed width, RATE within
       2.5e-4, OFFSET within the line figure, RUN with QPSK, records well
       formed
     - D5
     - exists, ``top_acq_50msym`` fails (decided 32APSK)
   * - ``top_steady_41db``, ``top_steady_30db``
     - a clean QPSK carrier at 41.5 dB and at 30 dB held for 20,000 symbols
       after the decision: RUN with QPSK and no RECLASS in any record
     - 
     - exists, both fail (reclassification in the first bursts)
   * - ``top_corner_carrier_during_retune``
     - a stronger carrier appears, and a retune of the lane is committed as
       the first table that holds it is published: the open burst closed
       with its record, the lane locked on the new carrier, the new tuning's
       records from lane sample 0 and equal to the block model
     - 
     - exists
   * - ``top_corner_retune_run_pending``, ``top_corner_retune_reclass``,
       ``top_corner_retune_decide``
     - a retune (GAIN changed) written in RUN with SCH_MAX_BURST.LENGTH 2 and
       a commit boundary pending, in RECLASS after a QPSK to 8PSK step, and
       in DECIDE with the decision held back by SCH_CUM_QUANTUM 0: the old
       stream ends at the next lane sample to be written (in DECIDE at the
       block end already placed), and records and LLRs of both epochs equal
       the block model
     - D31
     - exist
   * - ``top_corner_retune_admitted``
     - a fixed QPSK lane at D = 16 retuned to a neighbouring carrier (CENTRE)
       in ADMIT with ADMITTED set, more than 16,384 beats before the model's
       anchor: either the retune is taken in ADMIT within 2,000 cycles and
       the old attempt writes no record, or it waits for DEMOD and the old
       stream ends with one acquisition record without ERROR at most 1,024
       lane samples past the anchor. EPOCH advances, the new bank is active
       when CTRL.COMMIT reads 0, RATE reads 0 in CAPTURE of the new tuning,
       and records and LLRs of both epochs equal the block model
     - 
     - exists
   * - ``top_apsk_steady_16apsk``, ``top_apsk_steady_32apsk``
     - four 16APSK carriers and one 32APSK carrier at Es/N0 20 dB, 3.1 to 4.2
       samples per symbol, class forced by the tree: every lane in RUN for
       20,000 symbols after its decision with no reclassification request,
       records and LLRs equal to the block model
     - 
     - exist
   * - ``top_fixed_before_floor``
     - a fixed lane committed before PSD_FLOOR.VALID: it waits for the first
       floor and reports the SNR of the carrier, records and LLRs equal to the
       block model with that floor (the model with floor 0 gives other data
       bursts, so the test tells the two apart)
     - D30
     - exists
   * - ``top_share_saturated``
     - eight noise lanes with SCH_RETRY.PERIOD 4,096, weights 3, 1, 2, 2, 1,
       1, 4, 2, at the highest load the anchor rule allows: shares within 3%
       of the weights over 16 jobs of each weight-1 lane, every job started
       within seven job budgets. ``make -C dv/unit/top share-long`` runs the
       same over 64 jobs, outside CI
     - D6
     - exists, fails (load 0.80, shares follow the anchor spacing)
   * - ``top_detect_reset_values``
     - two carriers with only PSD_CTRL.ENABLE written: PSD_THRESHOLD and
       PSD_SHAPE at reset, the table equal to the tkd_psd model, one entry per
       carrier within the tolerances of ``top_psd_detect``
     - 
     - exists
   * - ``top_detect_wide_4``, ``top_detect_wide_16``
     - one carrier of 874 bins at 37 dB, on 20 dB, off 6 dB and dip 8 dB, 4 and
       16 frames per period: one entry of the occupied bandwidth in each of
       three tables, tables equal to the model
     - 
     - exist
   * - ``top_detect_merged``
     - two overlapping carriers reported as one entry. The lane tuned to it
       leaves ANALYSE for BACKOFF twice, never reaches RUN, counts two
       CNT_RETRY and sets EVENT.RESTART, and writes a record of zero symbols
       with ACQUISITION, class NONE and no data for each attempt. Records
       equal the block model except RATE and OFFSET, which the pages leave
       open for a failure before admission.
     - 
     - exists
   * - ``top_detect_rolloff005``
     - three carriers at roll-off 0.05 (Es/N0 15, 20 and 25 dB), one lane each,
       until each runs or has failed three captures: RATE and the RATE of
       every record are zero or within 2.5e-4 of the carrier, records equal
       the block model as in ``top_detect_merged``
     - 
     - exists
   * - ``top_narrow_rates``
     - a 0.38 Msym/s and a 0.7 Msym/s carrier, C = 8,192, each lane at the D
       that the decimation rule gives for its claimed width (D = 256 for
       both, because the 0.7 Msym/s carrier is claimed 7 bins wide): RATE
       and every record's RATE within 2.5e-4 of the scenario's rate or zero,
       RATE, OFFSET and STATUS equal to the model's admitted attempt, records
       and LLRs equal to the block model, every data burst of the carrier's
       class
     - 
     - exists
   * - ``top_narrow_classes``
     - an 8PSK carrier of 0.5 Msym/s and a 16QAM carrier of 0.55 Msym/s at
       Es/N0 of about 26 dB, both claimed at D = 256 with C = 8,192, until
       each lane has written a data burst: every data burst has the class
       of its carrier and a RATE within 2.5e-4, records and LLRs equal to
       the block model with the auto lane gain. The 16QAM carrier ran at
       0.45 Msym/s until the rate window gained its 500 ksym/s floor, below
       which a rate is reported unknown by design
     - 
     - exists
   * - ``top_lane_levels``
     - five fixed lanes: the 8PSK and 16QAM carriers of ``top_narrow_classes``
       at unity GAIN and D = 256, C = 8,192, about 37 dB below the design
       level, carrier Q of ``top_stress_axi`` (QPSK, 12 Msym/s) at unity GAIN
       and D = 8, 8 dB below it, and the same carrier at GAIN 4 (4 dB above)
       and at GAIN 1/64 (44 dB below, the largest shift of tkd_tim). Each
       lane holds RUN for 1,536 symbols after its decision with the class of
       its carrier, no reclassification request, no RECLASS or ERROR record,
       and records and LLRs equal to the block model
     - 
     - exists
   * - ``top_level_band_ncode2``, ``top_level_band_ncode3``
     - a 64QAM and a 16QAM carrier of 15 Msym/s at Es/N0 34 dB, each taken
       by two fixed lanes at D = 8 with BLOCK.NCODE 2 or 3. The GAIN of each
       lane is chosen on the block model so that the level S of tkd_tim lies
       just below 2^25 (0.92 to 1 times, the top of the band after the
       shift) or just above it (1 to 1.08 times, the bottom). Each lane holds
       RUN for 1,536 symbols after its decision with the class of its
       carrier, no reclassification request, no RECLASS or ERROR record, and
       records and LLRs equal to the block model
     - 
     - exists
   * - ``top_lane_reset_in_flight``
     - lane reset with a buffer write held in flight while another lane
       streams: the open buffer completed with ERROR, nothing of the lane
       outstanding or newly issued, reset values, EPOCH advanced, kept
       registers, the other lane's epoch and stream untouched, re-acquisition
     - D10
     - exists
   * - ``top_reset_first_access``
     - global reset with a write in flight and lane reset with back-to-back
       commits, both in mid-traffic: every port quiet up to cycle 0, a read,
       a write and an ADC beat presented in cycle 0 and taken in cycle 1,
       TIME from cycle 0, the master silent until a ring is enabled,
       re-acquisition in the new epoch
     - D10
     - exists
   * - ``top_corner_reset_every_lane``
     - eight fixed lanes streaming: global reset with a write in flight and
       a read, a write and an ADC beat in cycle 0 taken in cycle 1, reset
       values of every page, then a soft reset of every lane in turn with a
       write in flight and commits written back to back, the first commit
       after the end accepted, the other lanes' epochs kept, every lane back
       in RUN
     - D10
     - exists
   * - ``top_stalled_ring_class_change``
     - ring stalled across a class change, released later, truncation
       reported, no two bursts in one buffer
     - D11
     - planned
   * - ``top_corner_retune_record``, ``top_corner_overflow_record``,
       ``top_corner_lane_reset_traffic``
     - a retune (GAIN) and a lane reset of one of three streaming lanes, and
       a reclassification block held paused until the ring overflows: the
       retune's closing record ends between the commit write and its take
       and precedes the new epoch, the overflow's closing record ends at
       the block end and not at the writer, the reset completes the open
       buffer with ERROR and writes no record of its epoch, every record
       and LLR equal to the block model and the lane back in RUN
     - D14
     - exist
   * - ``top_acq_16qam_no_line``
     - lane 2 of three streaming lanes of ``top_mod_traffic`` holds the
       16QAM carrier at D = 16 and C = 2,048, with the stimulus seed of
       ``top_corner_lane_reset_traffic``. The model's analysis of the
       admitted attempt must have hint NONE (the aimed case), the first
       data burst after acquisition must carry 16QAM, and every record and
       LLR must equal the block model. The hard decisions of the first three
       data bursts, from 256 symbols after the decision, must match the sent
       symbols under one lag and rotation per burst with at most 1e-3 of
       them wrong. ``top_corner_lane_reset_traffic`` checks the data of its
       lane 2 in the same way
     - 
     - exists
   * - ``top_qam_start_block``
     - four auto lanes with CLEN 1 on 64QAM carriers at 37 and 32 dB
       (BLOCK.NCODE 3) and 26 dB (NCODE 2) and a 16QAM carrier at 24 dB
       (NCODE 3), with the error threshold of the quality monitor at its
       maximum. Every lane must have acquired on a
       line hint (the aimed case), every record and LLR must equal the block
       model, and the hard decisions must match the sent symbols as in
       ``top_acq_16qam_no_line``, from symbol 300 after the decision and,
       on the 64QAM lane at 37 dB, from the decision on. A start phase
       within 6 degrees keeps the corner points of that lane inside their
       decision regions
     -
     - exists
   * - ``top_corner_overflow_read_boundary``
     - one lane in RUN with SCH_MAX_BURST.LENGTH at 1. The AXI write
       channel is first held for 40,000 cycles, which must drop LLR groups
       and leave the ring without an overflow. The reclassification decision
       is then starved until the ring overflows. The boundaries accepted by
       tkd_cap, their locks and the overflow are taken from the tkd_sch
       ports. The test requires a commit boundary pending at the overflow
       and two locks between the overflow and the RESTART, the records
       meeting at that boundary, ERROR on the cut burst alone, and every
       record and LLR of the epoch equal to the block model
     - 
     - exists, fails (the overflow comes while the lane is paused at its
       block end, where no commit boundary is pending)
   * - ``top_apsk_offset_lock``
     - 16APSK and 32APSK with offsets up to the coarse error lock and match
       the model
     - D13
     - planned
   * - ``top_admission_repack``
     - fragmentation case of D18 at the top level: seven lanes at D = 8, the
       three in residues 4 to 6 turned off, a lane at D = 4 admitted by a
       repack that moves the live lanes, whose records and LLRs equal those
       of a run without the D = 4 lane. The live lanes and the D = 4 lane
       equal the one-lane block model
     - D18
     - exists
   * - ``top_axi_stress``
     - five lanes with random ready and response delays on the AXI4 master.
       SLVERR on a buffer write of one lane and DECERR on a descriptor fetch
       of another are reported on those lanes only (CNT_ERROR, EVENT.ERROR,
       failed attempt). A third lane's ring runs dry, its groups are dropped
       whole (CNT_DROP equals the sum of DROP_COUNT, TRUNCATED records, no
       record or burst end lost), and it is then reset with a write and a
       fetch outstanding, which complete before it leaves reset while the
       others keep streaming. The two remaining lanes' records and LLRs
       equal those of a run without any of it and the one-lane block model
     - D10, D11
     - exists
   * - ``top_dma_error_record_buffer``, ``top_dma_error_data_buffer``
     - one fixed lane in RUN. The B response of a record write is DECERR,
       or that of the data burst that fills a buffer of 176 bytes is SLVERR
       (the fill lies inside an LLR group, so the buffer is closed before
       the response). That buffer completes with ERROR, RECORD as taken,
       BYTES as issued (48 or 176), BURST of its record or data, LAST and
       TRUNCATED clear, and the lane reports the error
     - D10
     - exists
   * - ``top_sch_retune_stale_error``
     - one fixed lane at D = 8 in RUN is retuned to CENTRE + 0x200000. B
       responses of its ID are held from the commit to the RESTART of the
       new attempt, and the last data write of the ended stream is then
       answered SLVERR. The lane reaches RUN on the new bank without
       BACKOFF, CNT_RETRY is unchanged, and the burst that ends at the end
       boundary of the retune has no record in memory
     - 
     - exists
   * - ``top_dma_closing_burst_number``
     - one fixed lane at D = 8 with SCH_MAX_BURST.LENGTH 1 and buffers of one
       LLR group. A GAIN retune and then ENABLE 0 are committed once tkd_cap
       has accepted the second maximum burst boundary after the class
       decision and the writer is at most 36 and 6 lane samples before it.
       That boundary comes before the first reclassification request of the
       quality monitor, and tkd_sch sends it against the read position, so
       the bench waits for the BND command itself. The test asserts that
       each stream went on past that boundary into a closing burst of at
       most 64 samples. Every data completion carries the BURST of the
       record after it, and the records and the LLRs of each burst, grouped
       by the BURST of the data completions, equal the block model ended at
       the same boundaries, with the epoch step of the lane reset before OFF
       after an ENABLE 0 that missed
     - 
     - exists
   * - ``top_error_fetch_capture``, ``top_error_record_backoff``
     - a fixed QPSK lane at D = 16 whose first descriptor fetch in CAPTURE
       is answered SLVERR, and one whose first attempt fails at the maximum
       rate threshold and whose failure record is answered DECERR. The
       failure record carries the failed epoch, so its error is stale: it
       sets EVENT.ERROR and CNT_ERROR, and the lane stays in BACKOFF of the
       next epoch with CNT_RETRY 1 until tkd_dma fetches descriptors again.
       That fetch is answered SLVERR in the current epoch. A fetch error
       ends the attempt as a failed one in the next epoch (CNT_RETRY 1, and
       2 after the stale error, with CNT_ERROR 2), a descriptor fetch
       follows, and the epoch it ends writes no record. The failure
       record's buffer completes once, with ERROR. The next attempt
       streams, and records and LLRs equal the block model
     - D10
     - exist
   * - ``top_confirm_threshold``
     - the fixed QPSK lane of ``top_error_fetch_capture`` in two runs from
       reset. A block model of the lane tuned at the commit gives the line
       quality Q of the first capture, and CYC_THRESHOLD.RATE is written as
       Q - 27 in the first run and Q - 81 in the second, so that the confirm
       level RATE + 54 lies above Q in the first run and below it in the
       second. The block model with the written threshold must take the
       confirming capture in the first run and the single capture in the
       second. In both runs the ANALYSE periods seen in STATUS match the
       model's cyclic jobs one for one, each leaves the model's code in
       ANALYSIS (CANDIDATE, then CONFIRMED, or CONFIRMED), the lane ends in
       RUN, and records and LLRs equal the block model
     - 
     - exists

The 8PSK carrier of lane 7 in ``top_eight_auto`` (0.62 Msym/s, D = 256,
C = 2,048) has roll-off 0.2. The rate accuracy of tkd_cyc is specified for
roll-off 0.2 to 0.35, and for a weaker line the specification asks only that
the rate be reported unknown, never wrong. The tkd_cyc page (section Open
numbers) records that this carrier at roll-off 0.1 gives LOW_QUALITY in
every capture and that a detector with a stronger line at small roll-off is
not in the design. At roll-off 0.1 the scenario therefore asked for an
acquisition that the block is not specified to make. The carrier at
roll-off 0.1 is kept in ``top_eight_rolloff01``, which checks that its rate
is unknown or right, never wrong. Since the search tilt of tkd_cyc the block
model finds its rate at the first capture.

The top-level bench binds ``tkd_lane_traffic_chk`` and ``tkd_lane_order_chk``
(``dv/checkers/tkd_lane_traffic_chk.sv``) into tkd_sch and tkd_tim. They
report the job handshakes, captures, RESTART and RING commands, replay and
calendar writes to the bench, and assert in every top-level test that the
demodulator samples of a lane and epoch reach tkd_tim in sequence without a
gap or repeat. ``top_share_weights``, ``top_admission``,
``top_admission_repack`` and ``top_axi_stress`` also check that every epoch
starts at the anchor of its RESTART and ends at the end of its last record (or
after it where an AXI error or a lane reset discarded the record store), that
records chain by FIRST_SEQ and SAMPLE_COUNT, that every settled calendar holds
one residue class per lane and at most 56 slots, that the capture ring tkd_cap
accepted is the committed one, and that every AXI4 transfer with ID l lies in
lane l's ring or buffers. The ring checks of ``tkd_cap_chk`` keep each SRAM
access inside its lane's ring. These are simulation checks, not the planned
proofs below. In the comparisons with the one-lane block model the record of
an attempt whose rate is unknown is expected with RATE and OFFSET 0, because
tkd_sch takes both only from a result with status OK, while the model writes
the values of the analysis into it.

Every top-level test also runs the bound checkers of the record path
(``dv/checkers/tkd_record_path_chk.sv``) and of the lane waits
(``tkd_lane_wait_chk`` in ``dv/checkers/tkd_lane_flow_chk.sv``):

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Assertion
     - Bound to
     - Rule
   * - ``a_record_rate``
     - tkd_sch record fields, tkd_llr record tokens
     - the record rule of the tkd_dma page (Records), three back to back
       and then one per drain period
   * - ``a_token_delay``, ``a_token_order``, ``a_fields_order``,
       ``a_same_cycle``
     - tkd_dma
     - a record token follows its fields within the join delay of the
       tkd_dma page (Records), and tokens and fields of a lane pair up in
       burst order
   * - ``a_record_latency``, ``a_record_order``, ``a_record_owed``,
       ``a_record_late``
     - tkd_llr
     - the record beat of a boundary or close token leaves within the
       tkd_llr part of the join delay of the tkd_dma page (Records), in
       token order, and no record beat comes without a token
   * - ``a_cyc_wait``, ``a_cum_wait``
     - tkd_top
     - a queued cyclic or cumulant item is taken within the wait bounds of
       the microarchitecture page (Analysis scheduling), counted from the
       last cycle in which the base quantum was below the item's cost

Gate-level netlist
------------------

``make netlist TOP=<unit>`` simulates a synthesized or laid-out netlist of
one unit in Icarus Verilog with the ASAP7 cell models of the flow and the
macro models of ``dv/macros``. The netlist defaults to the unit's layout,
else its synthesis, and ``NETLIST`` names another one. The target fails
when the netlist or the cell models are missing.

Every flip-flop starts at x, and every input other than ``clk`` and ``rst_n``
is held at zero. Reset is held for 8 cycles and released, and every output
bit must be 0 or 1 in each of the 64 cycles that follow. A data output from a
register without reset, listed with its valid and a reason in
``dv/netlist/data_outputs.list``, may be unknown only while that valid is 0
(``cap_tim_sample`` and ``cap_cyc_data`` of tkd_cap). The same bench is
then run on a copy of the netlist whose flip-flop reset and set pins are tied
inactive, and the target fails unless that copy shows unknown outputs.

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``make netlist TOP=tkd_reg``
     - every output known after reset, shipped build from synthesis
     - 
     - exists
   * - ``make netlist TOP=tkd_cap``
     - every control output known after reset, on the small build netlist
       that ``make pnr TOP=tkd_cap`` synthesizes (``NETLIST``)
     - 
     - exists

Formal
------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Property
     - Checks (two lanes, 16-sample rings)
     - Review
     - Status
   * - ``formal_sample_order``
     - every lane sample passes from tkd_ddc through replay to output exactly
       once and in order
     - 
     - write side only: ``tkd_cap_order`` to depth 20, no tracked sample
       read back within it
   * - ``formal_ownership``
     - no lane touches another lane's ring or slots
     - D12
     - capture half proved (``tkd_cap_lane_own``, ``tkd_cap_ring``), slot
       half through a repack not proved
   * - ``formal_grant_bound``
     - every request is granted within its bound
     - D17
     - proved for ``tkd_drr``, ``tkd_recip_share``, ``tkd_dma_read`` and
       ``tkd_dma_write``; the pages give no bound for slot admission

Formal proofs
~~~~~~~~~~~~~

``make formal`` runs every SymbiYosys proof of ``dv/formal`` and prints one
line per proof, ``PASS <name> (<mode> <engine>, depth N)`` or
``FAIL <name>``. A proof that ends undecided, times out or cannot start
(``sby`` missing) is a FAIL. A proof by ``abc pdr`` is complete and shows
depth unbounded. A bounded proof names its depth. Each proof has a harness
module ``dv/formal/<name>_formal.sv`` that instantiates the design at a small
size, starts from reset, constrains the inputs where its page sets a protocol
and holds the immediate assertions. Every property is also a concurrent
assertion in a bound checker, so the unit tests check it in simulation.
``make ci`` runs the target beside the tests.

.. list-table::
   :header-rows: 1
   :widths: 16 40 18 14 12

   * - Proof
     - Properties
     - Size
     - Mode
     - Result
   * - ``tkd_fifo``
     - a tracked word chosen by the solver leaves at its turn with its value
       and only once, ``count``, ``empty`` and ``full`` follow the handshakes
     - ``WIDTH`` 4, ``DEPTH_LOG2`` 2
     - abc pdr, unbounded
     - PASS
   * - ``tkd_drr``
     - no lane waits for more than ``LANES - 1`` jobs of other lanes while it
       is eligible, one item at a time, a grant goes only to a lane eligible
       in the cycle before
     - ``LANES`` 4, ``COST_W``, ``WEIGHT_W`` and ``BASE_W`` 2
     - abc pdr, unbounded
     - PASS
   * - ``tkd_sch_alloc``
     - total at most 56 and equal to the map population, the map is the
       union of the granted classes, granted classes are disjoint and hold
       their slot count, a granted lane keeps its count until its release and
       its slots move only at a repack
     - full size (8 lanes, 64 slots)
     - bmc, depth 10
     - PASS
   * - ``tkd_cap_ring``
     - an active ring lies inside the RAM and holds at least two units, the
       active rings of two lanes never share a unit, and no lane's active
       ring covers a ring that another lane still holds for a read in flight
     - small build, 2 lanes and 32 units
     - abc pdr, unbounded
     - PASS
   * - ``tkd_cap_own``
     - every write and demod read of a lane lies inside its active ring, and
       every analysis read inside the active or held ring of the lane it reads
     - small build, whole tkd_cap with 8-sample units
     - abc bmc3, depth 30
     - PASS
   * - ``tkd_cap_lane_own``
     - every write and demod read of one capture lane lies inside its active
       ring, past any number of wraps, with the ring table beside it
     - small build, one lane
     - k-induction, unbounded
     - PASS
   * - ``tkd_cap_order``
     - a tracked sample is written at most once and never both written and
       dropped; when read, it is read once, in its own epoch, with its value
       and in order
     - small build, whole tkd_cap
     - bmc, depth 20
     - PASS (no read of the tracked sample within the depth)
   * - ``tkd_recip_share``
     - a requesting port waits for at most ``PORTS - 1`` acknowledgements of
       other ports, one acknowledgement a cycle and only to a requester, none
       in reset or the cycle after, the result leaves 11 cycles after its
       acknowledgement with its port and tag
     - 3 ports
     - abc pdr, unbounded
     - PASS
   * - ``tkd_dma_read``
     - descriptor fetch in round robin, at most ``LANES - 1`` reads of other
       lanes before a waiting lane's read
     - 4 lanes
     - abc pdr, unbounded
     - PASS
   * - ``tkd_dma_write``
     - while a lane waits, at most WEIGHT.DMA bursts of each other lane are
       granted (weights held fixed, the moment of each grant left free)
     - 4 lanes
     - abc pdr, unbounded
     - PASS

The concurrent counterparts are ``a_order_kept`` and ``a_order_head`` of
``dv/checkers/tkd_fifo_order_chk.sv`` (bound in the FIFO tests of
``dv/unit/common``), ``a_start_bound``, ``a_one_item`` and
``a_grant_requester`` of ``tkd_drr_chk``, and ``a_slots_*`` of
``tkd_sch_alloc_chk`` with ``a_slots_move`` of ``tkd_sch_alloc_move_chk``
in ``dv/checkers/tkd_sch_chk.sv``, and ``a_ring_inside``, ``a_ring_apart``
and ``a_ring_held`` of ``tkd_cap_ring_span_chk`` in
``dv/checkers/tkd_cap_chk.sv``. The ring bounds of ``tkd_cap_own`` are ``a_write_in_ring``
and ``a_read_in_ring`` of ``tkd_cap_lane_chk``. Its analysis property has no
counterpart of its own, and the nearest check in simulation is
``a_ana_in_capture``.

The proofs leave out the following:

* The start bound of ``tkd_drr`` is proved in jobs, as the page states it,
  under its condition that the base covers every item cost. The base is held
  constant after reset, because a base that changes between the quantum and
  check steps ends a turn without a job. No bound in cycles is proved, since
  that needs a bound on the engine latency that the page does not give.
* ``tkd_sch_alloc`` has no size parameters and is checked at full size by
  BMC only. Ten cycles from reset allow at most two grants and no repack,
  because a repack is taken over only when the slot counter is 62. The
  56-slot limit, releases after several grants and the repack are therefore
  checked only by the concurrent assertions in the unit tests. A run of abc
  pdr on the same harness was stopped undecided after 20 minutes. The calendar
  shadow, the writes to tkd_tim and the class chosen by the buddy rule are
  not checked.
* The small build is the one of ``make lint``, two lanes and a pool of 256
  samples, so the smallest ring holds 16 samples. ``tkd_cap_ring`` is proved
  with free commands, lane pulses and ``lane_busy``. ``tkd_cap_own`` reads the
  whole unit with the SRAM replaced by a model whose read data is free, and
  assumes the command rules of the phase table, pops only of ready lanes,
  analysis starts only on a complete capture, RESTART only with a granted
  ring that meets the quota rule of tkd_reg and an anchor at least C after
  the capture start, and sample numbers from tkd_ddc that count up from 0.
  Without the quota rule the anchor of a ring exactly C long lies one past
  the ring, and the demod reader starts outside it, so the rule is a
  requirement on tkd_reg for the ring bounds. Depth 30 reaches the first
  writes, the anchor and the first demod reads, but not the first wrap of
  the write pointer. A planted fault that drops the wrap is found at step 43,
  and a single run of the unchanged design passed steps 0 to 43 in about 27
  minutes before its time limit, too long for ``make formal``. That two
  lanes never share a unit is left to ``tkd_cap_ring``. The sample order through replay
  (``formal_sample_order``) and the slot half of ``formal_ownership`` are not
  proved and stay planned.
* Under the quota rule a ring that a RESTART uses needs C plus two units,
  so in the small build the smallest ring that holds a capture has 32
  samples, and a 16-sample ring holds none. ``tkd_cap_lane_own`` assumes the
  command rules of tkd_sch, the quota rule of tkd_reg and an SRAM arbiter
  that grants only a requesting lane, which ``tkd_cap_own`` checks to depth
  30 only. A fault that moves the wrap one word past the ring end is found
  by a bounded run of its harness at step 36, which the four-step induction
  does not reach, so that fault is not a row of the mutant table.
* ``tkd_cap_order`` reaches no read of the tracked sample within depth 20,
  so its read-side checks are not exercised in ``make formal``. The order
  of samples through replay is checked in simulation only, by
  ``a_demod_sequence``, ``a_demod_sample`` and ``a_demod_epoch_opened``, and
  so are tkd_ddc before the ring and tkd_tim after it.
* The DMA proofs run at four lanes with fixed weights. The pages give no
  bound for slot admission across lanes or through a repack, so none is
  proved.
* The FIFO and arbiter are proved at one small size each. ``tkd_fifo`` is
  also used with ``DEPTH_LOG2`` 4 and wider words, which the proof does not
  cover.

Mutants
-------

Planted faults measure whether the unit tests catch a wrong line. Each fault
is a deliberate test bug that changes exactly one RTL line, and it is applied
only to a temporary copy of ``rtl/``, never to the product. The faults are
kept in ``dv/mutants/mutants.tsv`` with the unit, file, line, class, operator,
old text, new text, test area and the test that should catch it.

``python3 scripts/mutants.py draw`` lists the candidate lines. These are the
statement lines in the module bodies of ``rtl/<unit>/*.v`` outside reset
branches, without ports, declarations, comments, includes, localparams, loop
headers, instance connections or generated ROM files. Operators are not
applied inside part selects, widths or replication counts, so that a fault
still builds. A line is control when it is an ``if`` condition or when its
target names state, a valid, ready, enable, flag, count, pointer or a similar
handshake signal, and datapath otherwise. The candidates of each class are
shuffled by ``shuf`` with a random source made from the fixed seed
``teakwood-mutants-1`` (SHA-256 blocks), so the draw is reproducible with GNU
coreutils 9.7. Taking lines in shuffled order with at most two per unit and
class gives 15 control and 15 datapath rows. A later draw only adds rows for
units that have none, numbered after the last row.

Each line takes the first operator of this list that matches it.

============== =========================================
Operator       Change
============== =========================================
eq_to_ne       ``==`` to ``!=``
ne_to_eq       ``!=`` to ``==``
lt_to_le       ``<`` to ``<=``
gt_to_ge       ``>`` to ``>=``
le_to_lt       ``<=`` as a comparison to ``<``
and_to_or      ``&&`` to ``||``
or_to_and      ``||`` to ``&&``
add_to_sub     ``+`` to ``-``
sub_to_add     ``-`` to ``+``
drop_not       a ``~`` or ``!`` removed
bit_flip       ``1'b1`` to ``1'b0`` and back
const_inc      a decimal constant n to n + 1
swap_ternary   the two arms of ``? :`` swapped
shift_inc      ``>> k`` to ``>> k+1``
============== =========================================

``make mutants`` runs every row with ``python3 scripts/mutants.py run``, and
``make ci`` runs the rows of every unit whose own tests pass except tkd_sch
(``mutants-ci``, MUTANT_JOBS rows at once, default 4). Every row is applied to
its own copy of ``rtl/`` and ``dv/`` under ``/tmp``, the unit's testbench is
built with one compile job, and the named test is run on seed 1 with the
scenario files that ``make test`` made. A failing test or a cycle watchdog is
a kill. A build error at the changed line means the row does not build and
must leave the table. A row whose old text is gone or stands on several lines
is an error, as is a wall-clock time-out of 600 s or an unparsed result, and
an error fails the target. A row whose old text stands on exactly one other
line of its unit is run there and reported as moved, and
``scripts/mutants.py sync`` writes the new line into the table. The benches
of tkd_ddc and tkd_psd take no ``+test``, so their rows run every test and the
verdict is read from the row's own test line. A surviving row is answered by
a new test, by an eqy proof of equivalence in ``dv/mutants/<id>.eqy`` that
the script runs on the survivor, or by one of at most two waivers in
``dv/mutants/waivers.tsv``. The target fails on any other survivor.

Rows m031 to m034 (tkd_sch) and m035 and m036 (tkd_top) were drawn later with
the same script and operators. ``tkd_top.v`` has only three candidate lines,
all control. Row m017 left the table when the demod return rotation of
tkd_cap was removed, because its line is gone.

The table gives the result of each row in the last run of ``make ci`` on
main, and for the tkd_sch rows in ``python3 scripts/mutants.py run --units
sch``, on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 8 8 14 14 30 26

   * - Id
     - Unit
     - Class
     - Operator
     - Test
     - Result
   * - m001
     - ddc
     - control
     - bit_flip
     - ``ddc_retune``
     - killed
   * - m002
     - ddc
     - control
     - and_to_or
     - ``ddc_decimation``
     - killed
   * - m003
     - psd
     - control
     - eq_to_ne
     - ``psd_exact``
     - killed
   * - m004
     - psd
     - control
     - eq_to_ne
     - ``psd_exact``
     - killed
   * - m005
     - psd
     - datapath
     - bit_flip
     - ``psd_exact``
     - killed
   * - m006
     - psd
     - datapath
     - bit_flip
     - ``psd_exact``
     - killed
   * - m007
     - reg
     - datapath
     - bit_flip
     - ``reg_lane_reset``
     - killed
   * - m008
     - reg
     - control
     - and_to_or
     - ``reg_ring_race``
     - killed
   * - m009
     - dma
     - datapath
     - sub_to_add
     - ``dma_ring_wrap``
     - killed
   * - m010
     - dma
     - control
     - bit_flip
     - ``dma_outstanding``
     - killed
   * - m011
     - dma
     - control
     - add_to_sub
     - ``dma_completion_order``
     - killed
   * - m012
     - dma
     - datapath
     - sub_to_add
     - ``dma_records``
     - killed
   * - m013
     - llr
     - datapath
     - eq_to_ne
     - ``llr_packing``
     - killed
   * - m014
     - llr
     - datapath
     - bit_flip
     - ``llr_monitor_qpsk_8psk``
     - killed
   * - m015
     - llr
     - control
     - bit_flip
     - ``llr_scale_clamp``
     - killed
   * - m016
     - llr
     - control
     - and_to_or
     - ``llr_packing``
     - killed
   * - m018
     - cap
     - control
     - bit_flip
     - ``cap_ring_order``
     - killed
   * - m019
     - cap
     - datapath
     - add_to_sub
     - ``cap_random_0``
     - killed
   * - m020
     - cap
     - control
     - bit_flip
     - ``cap_boundary_commit``
     - killed
   * - m021
     - tim
     - datapath
     - add_to_sub
     - ``tim_banks``
     - killed
   * - m022
     - car
     - datapath
     - add_to_sub
     - ``car_apsk_offset``
     - killed
   * - m023
     - car
     - control
     - gt_to_ge
     - ``car_random``
     - survived, equivalent (eqy)
   * - m024
     - car
     - datapath
     - add_to_sub
     - ``car_noise_gain``
     - killed
   * - m025
     - cyc
     - control
     - bit_flip
     - ``cyc_abort``
     - survived, waived
   * - m026
     - cyc
     - datapath
     - bit_flip
     - ``cyc_abort``
     - killed
   * - m027
     - cyc
     - datapath
     - bit_flip
     - ``cyc_abort``
     - survived, waived
   * - m028
     - cyc
     - control
     - bit_flip
     - ``cyc_job_clear``
     - killed
   * - m029
     - cum
     - datapath
     - eq_to_ne
     - ``cum_features_exact``
     - killed
   * - m030
     - cum
     - control
     - eq_to_ne
     - ``cum_bitexact``
     - killed
   * - m031
     - sch
     - control
     - eq_to_ne
     - ``sch_drain_epoch``
     - killed
   * - m032
     - sch
     - datapath
     - bit_flip
     - ``sch_lane_reset_close``
     - survived, equivalent (eqy)
   * - m033
     - sch
     - control
     - add_to_sub
     - ``sch_lifecycle``
     - killed
   * - m034
     - sch
     - datapath
     - bit_flip
     - ``sch_reclass``
     - killed
   * - m035
     - top
     - control
     - eq_to_ne
     - ``top_one_lane_smoke``
     - killed
   * - m036
     - top
     - control
     - eq_to_ne
     - ``top_one_lane_smoke``
     - killed

The mutant stage of ``make ci`` took 905 s with four jobs on an eight-core
machine. Row m015 survived
``llr_saturation`` in the first run and is caught by ``llr_scale_clamp``,
which was added for it. Row m023 changes ``shifted > 32767`` to
``shifted >= 32767`` in the saturation of ``tkd_car_error.v``, and eqy proves
the module unchanged because the value 32767 saturates to itself. Row m025 is
waived because ``bin_last`` is only read together with ``bin_valid``, which
is cleared in the same cycle and shifts in step with it. Row m027 sets
``pw_mark_s5`` of ``tkd_cyc_gen.v`` on a job clear and is waived. The mark
only loads ``gen_k``, and the pass 1 mark of the job loads it again before
the first pass 2 sample is shifted (``gen_k_valid`` is unconnected). A probe
copy of the RTL that reports a valid pass 2 sample ahead of the job's own
mark stayed silent in ``cyc_bitexact``, ``cyc_gaps``,
``cyc_cycles_per_analysis``, ``cyc_abort``, ``cyc_stale_epoch`` and
``cyc_merged_carriers``.

Row m028 sets ``quality_valid`` of ``tkd_cyc_quality.v`` on a job clear and
survived every test that leaves at least 64 idle cycles between jobs. The
spurious outputs then carry only the x^8 id, which marks the x^8 quality as
known from the start of the next job, and the result comes one cycle earlier
with unchanged fields. ``cyc_job_clear`` was added for it. It starts every job in the cycle after the
previous result, also after aborts in the last twelve cycles before a result,
when the spurious outputs carry the ids of the line qualities still in
flight. Since the x^n peaks are interpolated, the result waits for the x^4
and x^8 fractions, which end after every line quality, so the spurious
outputs are overwritten before the result and no result differs. The
checker of tkd_cyc_quality now requires every quality output to answer a
request made since the last job clear, and that assertion kills m028 in
``cyc_job_clear``.

Row m032 changes the default of ``sch_llr_close_lane``, which differs only
while ``sch_llr_close_valid`` is low. The interface leaves the lane open
then, and tkd_llr takes it only with the valid, so no test can see the row.
``dv/mutants/m032.eqy`` proves it equivalent at the level of tkd_sch seen
through ``dv/mutants/m032_wrap.v``, which passes every other port and gives
the lane qualified by its valid. The submodules, which the row does not
touch, are black boxes, and the design is flattened so that the wrapper's
mask and the lane are in one partition, with the driver of the valid amended
into it. Without the amendment the partition cuts at the valid and the proof
fails, which is why the first attempt did not close. A copy in which the
highest closing lane wins instead of the lowest fails the same script, at
the qualified lane. The proof takes about 3.5 minutes. The tkd_sch rows
now run in ``make ci``. Row m034 was first named with
``sch_max_burst``, which never reaches its line, and now names
``sch_reclass``, which kills it.
