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
cycle with push and pop, every SHIFT_MASK stage halving.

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
   * - ``psd_hysteresis``, ``psd_exact``, ``psd_long``, ``psd_reset``
     - on and off levels, bit-exact frames with gaps, enable drops and fcode
       change, the longest period, reset in mid-accumulation and mid-pass
     - 
     - exists

Cover points: dip split, run at the spectrum edge, run below the minimum
width, every fcode.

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
gain saturation.

tkd_cap
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``cap_ring_order``
     - every written sample is popped exactly once and in order, eight lanes
       at mixed D
     - 
     - planned
   * - ``cap_capture_anchor``
     - capture protected until read, nothing stored from the capture end to
       the anchor, writes from the anchor on
     - D1
     - planned
   * - ``cap_overflow``
     - overflow at the last intact sample, boundary flag, other lanes untouched
     - D14
     - planned
   * - ``cap_pause_resume``
     - no sample after a block end delivered before resume
     - 
     - planned
   * - ``cap_ring_release``
     - old region released only after the boundary and its readers end
     - D12
     - planned
   * - ``model_cap_ring``
     - Murphi model of ring ownership, capture protection, pause and replay
     - 
     - exists

Cover points: write and both reads to one macro in one cycle, prefetch FIFO
full, capture read of a lane while its ring wraps.

tkd_cyc
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``cyc_cycles_per_analysis``
     - cycles per analysis at most 13,000
     - D2
     - planned
   * - ``cyc_rate_accuracy_8k``
     - rate within 2.5e-4 relative on at least 95% of 300 captures, C = 8,192,
       Es/N0 6 dB or more, roll-off 0.2 to 0.35
     - D3
     - planned
   * - ``cyc_rate_accuracy_short``
     - reports the accuracy at C = 2,048 and 4,096 against the figures of the
       tkd_cyc page
     - D3
     - planned
   * - ``cyc_unknown_rate``
     - roll-off 0.05 and two merged carriers report unknown, not a wrong rate
     - 
     - planned
   * - ``cyc_abort``
     - abort in every phase of a job leaves the unit ready for the next job
     - 
     - planned

Cover points: every result status, every hint, every roll-off bank.

tkd_sch
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``sch_anchor``
     - A for every C and D and budget extremes, against the formula
     - D1
     - planned
   * - ``sch_drr``
     - job order and deficits with saturated requests and random weights
     - 
     - planned
   * - ``sch_budget_abort``
     - a job at its budget is aborted and counted as a failure
     - 
     - planned
   * - ``sch_stale_result``
     - a result of a restarted or reset lane is discarded
     - D12
     - planned
   * - ``sch_retry_timing``
     - c' for every failure kind, backoff doubling and cap
     - D6
     - planned
   * - ``sch_retry_weight_share``
     - two searching lanes with weights 3 and 1 share 64 jobs 48 to 16 within
       two jobs, and equal weights at different D stay equal
     - D17
     - planned
   * - ``sch_admission_buddy``
     - granted class against a buddy model for random request sequences,
       56-slot limit
     - 
     - planned
   * - ``sch_admission_repack``
     - seven lanes at D = 8, three end, a D = 4 lane is admitted after a move
       at a calendar wrap, every lane keeps n slots in every period
     - D18
     - planned
   * - ``sch_handover``
     - replay above the threshold, live at or below it
     - 
     - planned
   * - ``sch_commit_lock``
     - commit accepted before, in and after the lock cycle of a boundary
     - 
     - planned
   * - ``sch_max_burst``
     - boundaries every SCH_MAX_BURST samples in RUN, none inside a block
     - D16
     - planned
   * - ``sch_drain_epoch``
     - demodulator epoch advances only after the record token has left
       tkd_llr, for retune, overflow and AXI error
     - D14
     - planned
   * - ``sch_lane_reset_close``
     - close token to tkd_llr in the cycle the lane reset starts, both epoch
       views advance
     - D14
     - planned
   * - ``sch_auto_claim``
     - strongest unclaimed entry, two lanes claiming in one cycle
     - 
     - planned

Cover points: every state and every transition of the state table, refusal
followed by admission, repack with a lane in replay, a reclassification
request during a pending commit.

tkd_tim
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``tim_calendar``
     - slot priority, spare round robin, reserved slot never given away
     - 
     - planned
   * - ``tim_farrow_instant``
     - interpolation instant across the step range against the model
     - D9
     - planned
   * - ``tim_back_to_back``
     - two samples of one lane in consecutive cycles
     - 
     - planned
   * - ``tim_epoch``
     - samples of a stale epoch dropped, context cleared at a new epoch
     - D14
     - planned

Cover points: every roll-off bank, k = 0, 1 and 2 instants per sample, a
calendar write in the cycle its slot is used.

tkd_car
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``car_bit_true``
     - equalizer, derotator, loop and slicers against the model for every
       class and mode
     - 
     - planned
   * - ``car_noise_gain``
     - noise gain of held taps against the model
     - D8
     - planned
   * - ``car_apsk_offset``
     - 16APSK and 32APSK with residual offsets inside the unambiguous range,
       fine offset loaded at the class commit against the model
     - D13
     - planned

Cover points: ACQ, RUN and HOLD, boundary with NONE and REJECT, accumulator
shift in the APSK estimate.

tkd_cum
-------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``cum_classify``
     - at least 95% of 100 bursts per class of 4,096 symbols at Es/N0 15 dB,
       confusion matrices printed at 8 and 11 dB
     - 
     - planned
   * - ``cum_noise_step_reclass``
     - QPSK at 6 dB then 32APSK at 16 dB classified right after the step
     - D8
     - planned
   * - ``cum_tree_banks``
     - bank latched per lane at block start, BUSY, reject leaf
     - 
     - planned

Cover points: every feature selector, every leaf class, walk limit reached.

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
   * - ``llr_boundary``, ``llr_boundary_crowd``
     - flush and padding at a boundary, record token with SNR, counts and
       flags, eight lanes closing within a few cycles
     - D7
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

Cover points: every class, a symbol straddling two groups, a burst shorter
than one window, both request reasons.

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

Cover points: eight bursts outstanding, a completion waiting for a response,
a record without data, a record descriptor shorter than 48 bytes.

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
       set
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
pending commit.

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

Top level
---------

.. list-table::
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Review
     - Status
   * - ``top_blind_lock``
     - three bursts per class, random rate, roll-off, timing and offset, LLRs
       equal to the bit-true model
     - 
     - planned
   * - ``top_acq_eight_lanes``
     - eight lanes at mixed D, one at D = 4, acquiring at once with 4K quotas,
       no overflow
     - D1
     - planned
   * - ``top_isolation``
     - eight lanes, one pure noise and one with a stalled ring, the other six
       LLR streams identical to a run without those two
     - 
     - planned
   * - ``top_isolation_retry``
     - as ``top_isolation`` with one lane made to retry
     - D6
     - planned
   * - ``top_analysis_share``
     - shares within 3% of the weights over 64 jobs, every request starts
       within seven job budgets
     - D17
     - planned
   * - ``top_modulation_steps``
     - QPSK to 8PSK to 32APSK and back down, request within 512 symbols,
       LLRs from the first symbol after each commit, records and sequence
       tags without loss or repeat
     - D7, D15
     - planned
   * - ``top_shadow_reprogram``
     - reprogramming one lane's shadow bank under traffic leaves the others
       identical
     - 
     - planned
   * - ``top_mer_apsk32_qam64``
     - MER within 0.25 dB of the floating-point model at Es/N0 20 dB, swept
       timing and offsets, roll-off 0.35 near 5.3 samples per symbol
     - D4, D9
     - planned
   * - ``top_acq_50msym``, ``top_acq_decimation_boundary``
     - 50 Msym/s at roll-off 0.35, and a rate on a decimation boundary
     - D5
     - planned
   * - ``top_corner_cases``
     - carrier appearing during reconfiguration, merged carriers, roll-off
       0.05 reported unknown
     - 
     - planned
   * - ``top_lane_reset_in_flight``
     - lane reset with writes in flight while another lane streams
     - D10
     - planned
   * - ``top_reset_first_access``
     - global reset and lane reset in mid-traffic, access in the first cycle
       after each
     - D10
     - planned
   * - ``top_stalled_ring_class_change``
     - ring stalled across a class change, released later, truncation
       reported, no two bursts in one buffer
     - D11
     - planned
   * - ``top_retune_record``, ``top_overflow_record``,
       ``top_lane_reset_close``
     - the closing burst has its record and flushed packer after a retune,
       an overflow and a lane reset
     - D14
     - planned
   * - ``top_apsk_offset_lock``
     - 16APSK and 32APSK with offsets up to the coarse error lock and match
       the model
     - D13
     - planned
   * - ``top_admission_repack``
     - fragmentation case of D18 at the top level, other lanes' LLRs unchanged
       by the move
     - D18
     - planned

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
     - planned
   * - ``formal_ownership``
     - no lane touches another lane's ring or slots
     - D12
     - planned
   * - ``formal_grant_bound``
     - every request is granted within its bound
     - D17
     - planned
