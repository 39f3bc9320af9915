Design review
=============

Before design work started, the architecture was reviewed against the
requirements by reviewers who had no part in it. Each finding below is a
failing case that was worked through the design, with its severity, the fix
that the design now carries (or the reason for none) and the test or run that
covers it. Test names are those of the test plan. A test marked planned does
not exist yet, and "exists" says only that the test is in the repository.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With the demodulator starting at the capture's first sample, eight lanes
       acquiring together wait for up to eight analyses (160,000 cycles). A
       lane then needs C + 160,000/D samples of ring, 42K at D = 4, and eight
       lanes fit in 32K only at D of 128 or more.
     - High
     - The demodulator starts at the anchor c + A, the lane's worst-case
       analysis latency. Nothing is stored between the capture's end and the
       anchor, so the quota is C plus a fixed margin, checked at commit.
     - ``top_eight_auto`` (exists), ``reg_commit_refuse`` (exists)
   * - 2
     - Four 8,192-point frames at two samples per cycle take 16,384 input
       cycles plus a 4,096-cycle drain, so the cyclic unit cannot finish in
       the planned 20,000 cycles.
     - High
     - Two FFT cores fed from one capture read, peaks searched as the bins
       stream out, at most 13,000 cycles per analysis.
     - ``cyc_cycles_per_analysis`` (exists)
   * - 3
     - At Es/N0 6 dB and roll-off 0.2 the Cramér-Rao bound gives 4.3e-4
       relative rate error at C = 2,048 and 1.5e-4 at 4,096, so the target of
       2.5e-4 on 95% of captures needs C = 8,192, and eight such captures
       need 64K samples.
     - High
     - C is chosen per lane (2K, 4K or 8K). The target is met at 8,192 and the
       accuracy of shorter captures is stated, the Gardner loop absorbing the
       rest.
     - ``cyc_rate_accuracy`` (exists, C = 8,192 checked, 2,048 and 4,096
       reported)
   * - 4
     - A Farrow at two samples per symbol ahead of the matched filter folds
       noise into the band, 2.5 dB more at roll-off 0.35 and 5.3 samples per
       symbol, which limits MER at Es/N0 20 dB to about 17.5 dB.
     - High
     - The Farrow runs at four samples per symbol and the RRC decimates by two.
       The floating-point model filters before it resamples.
     - ``mer_32apsk_*``, ``mer_64qam_*``, ``top_mer_32apsk``,
       ``top_mer_64qam``, ``top_mer_32apsk_low_sps``,
       ``top_mer_64qam_low_sps`` (exist)
   * - 5
     - Above about 42 Msym/s no decimation satisfies fs/D >= 2 x occupied
       bandwidth (67.5 MHz at 50 Msym/s and roll-off 0.35 against 112.5 MHz).
     - High
     - D is clamped at 4, and a rate giving fewer than 2 samples per symbol is
       reported as unknown.
     - ``top_acq_decimation_boundary`` (exists), ``top_acq_50msym``
       (exist)
   * - 6
     - Retries timed in cycles break isolation. A lane whose first analysis
       returns unknown gets its result up to one job budget later when a
       noise lane is present, so its retry capture and every LLR change.
     - High
     - Retries, anchors and boundaries are lane sample indices, and global
       settings are latched at lane-defined points.
     - ``top_isolation_retry`` (planned), ``top_share_weights`` (exists,
       retry captures only)
   * - 7
     - The boundary drain stopped at tkd_car while tkd_llr still held
       symbols and up to 63 packed LLRs, so symbols took the new class and
       the record depended on the lane's recent symbol spacing.
     - High
     - The boundary travels in-band, tkd_llr flushes and emits a record token,
       and tkd_dma joins it with the record fields by burst number.
     - ``top_mod_steps_up``, ``top_mod_steps_down`` (exist)
   * - 8
     - Noise correction from the floor latched at tuning ignores the
       equalizer gain. After a 10 dB rise and a change to 32APSK the
       subtracted noise is ten times too large and C42 reads 1.66 times too
       large, so the wrong class is committed.
     - High
     - tkd_car supplies the noise gain of the held taps with each block, and
       tkd_cum scales the latched floor by it and by the chain's fixed gains.
     - ``cum_noise_step_reclass`` (exists)
   * - 9
     - Using the NCO residue as the Farrow interval puts the instant up to
       0.63 input samples early at 5.4 samples per symbol, about 0.023 T rms
       of jitter, which limits MER to about 23 dB.
     - High
     - tkd_sch computes 1/W through the reciprocal at commit, and tkd_tim uses
       the residue times 1/W.
     - ``tim_farrow_instant``, ``mer_32apsk_timing_drift``,
       ``mer_64qam_timing_drift``, ``top_mer_32apsk``, ``top_mer_64qam``
       (exist)
   * - 10
     - A lane reset or an AXI error response could hang the shared master.
       Dropping a reset lane's data strands the rest of an accepted burst,
       holding its responses blocks other lanes, and an old response could
       complete a descriptor opened after the reset.
     - High
     - Bursts are issued only with all data held, lanes never reset the
       shared channels, and a reset or error stops new bursts, lets issued
       ones finish, accepts every response and closes the open descriptor
       with ERROR. A lane leaves reset with nothing outstanding.
     - ``dma_lane_reset``, ``dma_error_response``,
       ``top_lane_reset_in_flight``, ``top_reset_first_access``,
       ``top_axi_stress`` (exist)
   * - 11
     - A full output FIFO dropped records and burst markers too, so on a
       stalled ring a burst's end and record were lost and the next burst
       could merge into the same buffer.
     - High
     - Records are kept in a store that never drops, data is dropped in whole
       groups up to the next boundary, and the burst closes with TRUNCATED,
       FIRST_DROP and DROP_COUNT.
     - ``dma_stall_class_change``, ``top_axi_stress`` (exist),
       ``top_stalled_ring_class_change`` (planned)
   * - 12
     - Ring reassignment raced between lanes. A pending move of lane 2 into
       [24K, 28K) was not seen when idle lane 5 committed [26K, 30K), and a
       job still reading a released region returned a result with a valid
       epoch measured on another lane's samples.
     - High
     - Ring requests are checked against every lane's active, pending and
       releasing ring and held from the request. The old region is released
       after the boundary and its readers end. The epoch advances at every
       restart and the running job is aborted.
     - ``reg_ring_race`` (exists), ``sch_stale_result`` (exists)

Second review
-------------

A second pass over the revised design raised six cases. All six hold, and
the design now carries a fix for each.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - 16APSK and 32APSK give no usable carrier offset. The 12-point ring
       cancels in x^2, x^4 and x^8, the remaining line is about 44 dB down,
       and the PSD centre (half a bin is 55 kHz) is too coarse for a
       decision-directed 32APSK loop.
     - High
     - tkd_car estimates the APSK offset over each block from outer-ring
       symbols raised to the 12th or 16th power, on top of the coarse
       spectral estimate, and loads it at the class commit, before LLRs
       start.
     - ``car_apsk_offset`` (exists), ``top_apsk_offset_lock`` (planned)
   * - 14
     - On a retune or overflow the epoch advanced while the flagged last
       sample was still in tkd_tim and tkd_car, so every unit dropped it,
       the packer was never flushed and no record token was sent. A lane
       reset had the same problem.
     - High
     - The demodulator epoch advances only after the burst's record token
       has left tkd_llr. A lane reset sends tkd_llr a close token that is
       exempt from the epoch check.
     - ``llr_close``, ``llr_close_crowd``, ``sch_lane_reset_close``,
       ``sch_drain_epoch``, ``cap_boundary_end``, ``cap_overflow_demod``,
       ``top_corner_retune_record``, ``top_corner_overflow_record``,
       ``top_corner_lane_reset_traffic`` (exist). Every record and LLR of
       the three corner tests equals the block model, but
       ``top_corner_retune_record`` and ``top_corner_lane_reset_traffic``
       fail the class check of their 16QAM lane (case 44) and are listed.
   * - 15
     - A step down from 8PSK to QPSK or from QPSK to BPSK is never noticed,
       because the smaller constellation's points coincide with points of
       the larger one and the error level does not change.
     - High
     - The quality monitor of tkd_llr also counts decisions per point over
       256-symbol windows and requests reclassification when at most half
       the points are used, within 512 symbols.
     - ``llr_monitor_8psk_qpsk``, ``llr_monitor_qpsk_bpsk``,
       ``top_mod_steps_up``, ``top_mod_steps_down``, ``demod_reclass_down``
       (exist)
   * - 16
     - With a ring stalled for good, the maximum burst length keeps forcing
       boundaries, each adds a record, and a finite record store must
       overflow although records may never be dropped.
     - High
     - When a burst ends with one store entry free, that entry stays open
       and later bursts are merged into it (MERGED, BURST_COUNT and summed
       counts) until an entry is free again.
     - ``dma_stall_class_change`` (exists), ``dma_record_merge`` (planned)
   * - 17
     - Analysis shares cannot follow the lane weights. A searching lane never
       has a second item queued, so DRR with weights 3 and 1 splits 64 jobs
       32 to 32, and different D skew equal weights.
     - High
     - A searching lane's retry spacing is a common period in cycles divided
       by its weight, expressed in lane samples, so its request rate follows
       its weight whatever the traffic.
     - ``sch_retry_weight_share``, ``top_share_weights`` (exist).
       With the engine saturated the shares miss the 3% rule, because each
       searching lane captures at most once per anchor distance:
       ``top_share_busy``, ``top_share_saturated`` and ``make -C
       dv/unit/top share-long`` (exist, the two tests fail and are listed)
   * - 18
     - Calendar fragmentation locks out a fast carrier. Seven lanes at D = 8
       of which three end leave four lanes in residues 0 to 3 modulo 8. A
       D = 4 carrier needs 16 slots in one class modulo 4, the total of 48
       fits, but every class modulo 4 holds a live lane, so admission is
       refused forever.
     - Medium
     - When the total fits but no class is free, tkd_sch moves the live
       reservations into a packed assignment at a calendar wrap, which LLRs
       do not depend on.
     - ``sch_admission_repack``, ``top_admission_repack`` (exist)

Faults found in verification
----------------------------

The block model and the top-level tests found these cases in the design as
specified. They were worked through the same way as the review findings.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - The block end e = s + ((N x recip) >> 13) can hold N - 1 symbols,
       because recip and the shift both truncate, so tkd_cum closes the
       acquisition block short and the attempt is rejected (2 of 28 blocks in
       the model test).
     - High
     - The block end carries a margin of L/512 plus 8 lane samples, and
       tkd_cum takes the first N symbols of the block.
     - ``demod_acq_block_length``, ``top_acq_decimation_boundary`` (exist)
   * - 20
     - QPSK is committed as 16QAM, 8PSK and 16APSK as the next APSK class, at
       about 40 dB. Two causes add up. The Gardner loop (BnT 0.002) is still
       pulling in when the acquisition block starts 256 symbols after the
       anchor, so the held taps see the timing move by up to 0.3 symbol over
       the block and C42 reads -0.68 for 8PSK. The phase loop is off during
       the block, and the residual offset of tkd_cyc (up to 1.3e-4 of the
       symbol rate, because the x^n peaks were not interpolated) turns the
       constellation over a 4,096-symbol block, so C20 and C40 average down.
     - High
     - SCH_SETTLE resets to 3,072 symbols. tkd_cyc interpolates the x^n
       peaks (2e-6 to 1e-5 of the symbol rate at 15 dB). tkd_car measures
       the frequency of every block from the change of the M-th power phase
       between its halves and loads it as omega at the decision for every
       class. A block held from RUN is measured on the derotated symbols,
       and its phase and frequency are added to the held loop, which
       advances at a running mean of omega.
     - ``demod_classify_residual``, ``demod_reclass_down``, ``top_blind_lock_*``,
       ``top_steady_41db``, ``top_steady_30db``, ``cyc_offset_interp``,
       ``car_frequency_10db``, ``car_frequency_20db`` (exist)
   * - 21
     - A lane whose record token never comes stays in DRAIN for ever, and a
       refused RING is retried for ever. After an overflow the slots were
       released at the start of DRAIN, so tkd_tim never read the lane and it
       could not drain.
     - High
     - DRAIN ends after 2^22 cycles and a RING after 1,024 refusals, each
       with a failed attempt and a restart in a new epoch. Slots are kept
       until the drain ends.
     - ``sch_drain_expire``, ``sch_halt_expire``, ``sch_ring_expire``,
       ``sch_overflow_count`` (exist)
   * - 22
     - The record merge of tkd_dma holds the join for five cycles, so three
       records of one lane within that time overflow its two-entry FIFOs.
     - Medium
     - The join FIFOs hold four entries, the producers keep to three
       records of a lane back to back, then one per 256 cycles, and a token
       follows its fields within 222 cycles. The input checker and the
       record path checker assert both.
     - ``dma_join_crowd`` (exists)
   * - 23
     - An old-epoch BLOCK token in the input register of tkd_cum as the lane
       epoch changes opens a block of the old epoch, and the new epoch's job
       returns ABORT.
     - Medium
     - The epoch is checked again in the input register, and a stale token
       is dropped there.
     - ``cum_stale_block_token`` (exists)
   * - 24
     - tkd_psd measures a dip against the running peak of single bins, and
       the spread of a Welch average over a few frames passes the dip depth
       over a wide carrier. From its reset values two carriers of 180 and
       260 bins gave 12 entries, and an 874-bin carrier at 4 frames gave 16.
     - Medium
     - Dip decisions use a 16-bin moving average of the log spectrum, while
       the on and off levels still use single bins. The reset dip of 3 dB
       suits 16 frames or more.
     - ``psd_reset_values``, ``psd_wide_4``, ``psd_wide_16``,
       ``top_detect_reset_values``, ``top_detect_wide_4`` (exist)
   * - 25
     - After a ring overflow in RECLASS the acquisition records of the
       following attempts carry the class committed before, not NONE, and
       STATUS.CLASS reads it in CAPTURE.
     - Medium
     - tkd_sch clears the class in force when a drain ends or expires, not
       only at a tuning or a lane reset. The burst cut by the overflow keeps
       its class.
     - ``sch_overflow_class``, ``top_corner_overflow_record`` (exist)
   * - 26
     - tkd_psd measures a carrier only a few bins wide 2 to 3.5 bins too
       wide, and tkd_cyc searches the rate only between W/1.5 and W/0.95, so
       a narrow carrier at D = 128 or 256 can get a rate outside the window,
       in the block model sometimes with status OK (0.38 Msym/s at D = 256
       came out 37% high).
     - High
     - tkd_psd takes one bin off the width for each of five height steps
       of the run's largest bin above the off level, and tkd_cyc widens its
       window to (B - 4)/1.5 to (B + 4)/0.95. Every narrow rate now lies in
       the window. Pass 1 of tkd_cyc rounded the squared magnitude of a low
       lane level away at unity GAIN, so it now scales the filtered samples
       by a block exponent taken from the first 32 of them, and the result
       no longer depends on the lane level. The rate window never starts
       below 500 ksym/s at the lane's D, so a carrier below the block's
       range is reported unknown, and the rate search weights each bin by
       the fall of the prefiltered noise background, so a strong line at
       low k is no longer lost to background peaks.
     - ``cyc_narrow_rate``, ``cyc_narrow_accuracy`` (exist)
   * - 27
     - DET_FLAGS marked an entry claimed only when a lane was tuned exactly
       to its centre, while the interface allows half the entry's width. A
       centre that moved by one bin between tables freed the entry, and
       another auto lane took the carrier of a running lane.
     - High
     - The claim compares the distance between the tuned centre and the
       entry centre with half the entry's width, rounded down.
     - ``sch_claim_near``, ``top_corner_retune_record`` (exist)
   * - 28
     - At unity GAIN a carrier of a few bins reaches the lane about 20 dB
       below a wide one of the same density. 8PSK at D = 128 and 256 came to
       tkd_cum with an equalizer output of about 0.024 RMS, so p4 underflowed
       its Q5.11 format, the tap gain saturated and C42 read about -2.0 at
       26 dB, and pass 1 of tkd_cyc rounded the squared magnitude away.
     - High
     - An auto lane shifts GAIN by whole octaves from the band power of the
       claimed detection, which puts the carrier within 3 dB of an RMS of
       0.25 at every decimation. A fixed lane keeps GAIN. The 8PSK carrier
       of roll-off 0.1 at D = 256 of ``top_eight_rolloff01`` gets
       LOW_QUALITY at every capture. At unity gain its rate line came from
       the rounding of pass 1 in tkd_cyc, and at the design level the line
       of roll-off 0.1 stays below CYC_THRESHOLD.RATE, which the
       specification allows because it states no rate below roll-off 0.2.
     - ``sch_auto_gain``, ``top_narrow_classes``, ``top_narrow_rates``,
       ``top_eight_rolloff01`` (exist)
   * - 29
     - The confirm level of the rate confirmation was the constant 288,
       chosen 54 above the reset rate threshold. Software that raised
       CYC_THRESHOLD.RATE to 290 made every rate that passes it certain, so
       the confirmation never ran, and a lower threshold let through lines
       that needed it.
     - Medium
     - The confirm level is CYC_THRESHOLD.RATE + 54 of the cyclic job.
     - ``sch_confirm_threshold``, ``sch_rate_confirm`` (exist)
   * - 30
     - A fixed lane committed before PSD_FLOOR.VALID latched floor 0, so its
       first decisions had no noise correction and its records reported an
       SNR of 96.38 dB.
     - Medium
     - A fixed lane waits in TUNE until PSD_FLOOR.VALID is 1 and then tunes
       with the published floor. With PSD_CTRL.ENABLE at 0 it tunes at once,
       so that a lane without tkd_psd never stays in TUNE.
     - ``sch_fixed_floor_late`` (exists)
   * - 31
     - A retune written while a lane is in RECLASS with a maximum burst
       boundary pending is taken at the lock of that boundary, but the old
       epoch streams on to the reclassification block end, 3,876 lane
       samples later. In ACQUIRE the stream ran to the acquisition block end,
       and in RUN with SCH_MAX_BURST.LENGTH 2 a commit boundary was pending
       up to 2,048 samples ahead, so the end came that much late.
     - High
     - The end boundary goes after the writer's sample of the cycle the
       retune is seen, in ACQUIRE, RUN and RECLASS. Block ends and maximum
       burst boundaries are sent 64 lane samples ahead of the writer instead
       of 2,048 or at once, so a pending boundary delays the end by at most
       that much.
     - ``sch_retune_run``, ``sch_retune_reclass``, ``sch_retune_acquire``,
       ``sch_retune_decide``, ``top_corner_carrier_during_retune``,
       ``top_corner_retune_run_pending``, ``top_corner_retune_reclass``,
       ``top_corner_retune_decide`` (exist). ACQUIRE has no top-level test.
   * - 32
     - The lane wait assertion ``a_cum_wait`` stops the overflow corner
       test. The test sets SCH_CUM_QUANTUM to 0 on purpose to starve the
       cumulant unit, and the checker asserted the wait bound whatever the
       quantum, with allowances of SPACING and 512 cycles that no page gave.
     - Low
     - The microarchitecture page states both wait bounds, their allowance
       and its reason, and that they hold only while the base quantum covers
       an item. The checker counts the wait from the last cycle with a
       smaller quantum. tkd_sch was not at fault.
     - ``top_corner_overflow_record`` (exists)
   * - 33
     - A cancel of a lane's cyclic item that falls in the cycle of its DRR
       grant was lost, so the job of a lane that a retune or an overflow had
       just stopped was started later and streamed that lane's ring, possibly
       a new capture, to tkd_cyc.
     - Medium
     - The grant takes the cancel of its own cycle, and the job is handed
       over and aborted without a stream. Two assertions check that a stream
       never starts with the lane's RESTART or RESET or for a stale epoch.
     - ``sch_cancel_grant``, ``sch_ana_restart_cycle`` (exist)
   * - 34
     - An overflow after tkd_cap has read a commit boundary that tkd_tim has
       not popped gives two records with ERROR set, although the first burst
       ended normally at its boundary.
     - Low
     - tkd_sch holds the record of the first burst until a second lock or
       the drain shows whether the boundary was the end.
     - ``sch_overflow_read_boundary``, ``sch_overflow_count`` (exist).
       The case is not reached in the assembled block, because tkd_tim pops
       every lane in its own slots and tkd_dma drops LLR groups rather than
       hold back tkd_llr. A ring therefore overflows only while its lane is
       paused at a block end, and by then tkd_tim has popped every flagged
       sample that tkd_cap has read.
       ``top_corner_overflow_read_boundary`` aims at it, fails and is
       listed.
   * - 35
     - An expired DRAIN or RING wait showed only as a failed attempt, and
       after a DRAIN expiry tkd_dma kept the fields of the burst whose token
       was lost at the head of its join FIFO, where the first token of the
       next epoch would meet them as a design error. An admission refusal
       set no EVENT bit.
     - Medium
     - EVENT.EXPIRED and CNT_EXPIRE count expired waits and EVENT.ADMISSION
       follows CNT_REFUSE. A DRAIN that expires with a token owed sends a
       close token to tkd_llr first, so the held fields are joined.
     - ``sch_drain_expire``, ``sch_halt_expire``, ``sch_ring_expire``,
       ``reg_w1c_race``, ``sch_refuse_again``, ``top_admission_again``
       (exist)
   * - 36
     - A retune written while a lane drains after an overflow was taken at
       the lock of the overflow end, and the drain then went on to BACKOFF as
       after a failure. The new bank was active, but the lane retried on its
       old tuning and was tuned only when the retune flag, still set from the
       drained attempt, stopped the next acquisition at its decision.
     - High
     - A retuning commit is not taken at a lock in DRAIN, and BACKOFF takes
       it after the drain. The stop flags are cleared when an attempt starts.
     - ``sch_overflow_retune`` (exists)
   * - 37
     - The centroid of tkd_cyc came from the raw capture, which at D = 4
       also holds the neighbouring carriers in the outer half of the lane
       band. The BPSK carrier at 25.4 Msym/s of ``top_eight_auto`` got a
       centroid 0.08 of the lane rate off, its x^2 window missed the x^2
       line, and the result carried a QPSK hint with an offset of about
       6.2 MHz, after which the lane committed 32APSK.
     - High
     - The centroid sums each prefiltered sample against the raw sample
       before it. The prefilter removes the outer half, and white noise
       still adds nothing to the sum.
     - ``cyc_bpsk_hint`` (exists)
   * - 38
     - An AXI error and a retune that ended the same stream drained as a
       failure, so the retune taken at that lock was lost and the lane
       retried on its old tuning.
     - Medium
     - The retune wins. The closing record carries ERROR, the lane tunes
       and no failed attempt is counted.
     - ``sch_retune_axi_error`` (exists)
   * - 39
     - A record token that arrived in the cycle of a DRAIN expiry drew an
       extra close token, which tkd_dma treats as a design error.
     - Medium
     - A close is sent only when a token is still owed after that cycle.
     - ``sch_drain_expire_token`` (exists)
   * - 40
     - A DRAIN expiry with two records owed sent both with TOKEN set, but
       only one token came back, so tkd_dma kept the second record's fields.
     - Medium
     - An end burst holds its fields while an earlier token is owed, and at
       an expiry the held fields go out with ERROR and without TOKEN. Commit
       bursts whose tokens stop in RUN are not covered.
     - ``sch_drain_expire_two_owed`` (exists)
   * - 41
     - A record of the old epoch joined in tkd_dma after an epoch change set
       the data burst number of the new epoch, so its first data burst was
       numbered 1.
     - Medium
     - The join takes the burst number only from a record of its own epoch.
     - ``dma_epoch_first_beat`` (exists)
   * - 42
     - The delay from a record's fields to its token was bounded by no page.
       Up to 222 cycles follow from the pipeline latencies, so at one record
       per 33 cycles the four-entry join FIFOs could overflow.
     - Medium
     - The tkd_dma page states the 222-cycle bound, and the record rule is
       three records back to back, then one per 256 cycles.
     - ``a_token_delay`` and ``a_record_rate`` of ``tkd_record_path_chk`` in
       every top-level test, ``dma_join_crowd`` (exist)
   * - 43
     - The APSK start phase from the inner ring was summed in the frame of
       the front rotator, whose residual offset at top-level acquisition
       (1e-3 to 1e-2 of the rate) averages the sum out, so a 16APSK lane
       could start 30 degrees off and raise a request in steady state.
     - High
     - After the decision tkd_car sums the inner ring in the frame of the
       running loop and corrects the loop by whole outer point spacings.
     - ``car_apsk_start_centroid``, ``demod_apsk_start_residual``,
       ``top_apsk_steady_16apsk`` (exist)
   * - 44
     - A QAM carrier whose x^4 line stays below the hint threshold gets an
       offset about 1e-2 of the rate off, its acquisition block turns and it
       is decided 16APSK, then reclassified after its first data burst.
     - High
     - None yet. The acquisition block is not derotated.
     - ``top_corner_lane_reset_traffic``, ``top_corner_retune_record``
       (exist, fail, listed)
   * - 45
     - Carriers below the block's 500 ksym/s minimum were reported OK, and a
       background peak at low k could pass the rate threshold.
     - High
     - The rate window of tkd_cyc starts one bin below 500 ksym/s at the
       lane's D.
     - ``cyc_narrow_rate``, ``top_narrow_classes`` (exist)
   * - 46
     - A retune committed after the slot grant and before the anchor was
       taken with the bank, but the lane went on to ACQUIRE and RUN on its
       old tuning and epoch.
     - High
     - Between the grant and DEMOD tkd_sch takes only commits that do not
       retune. A retune waits and ends the acquisition stream.
     - ``sch_retune_anchor``, ``sch_retune_anchor_error``,
       ``top_corner_retune_admitted`` (exist)
   * - 47
     - An AXI error in CAPTURE, ANALYSE, ADMIT or BACKOFF was dropped, so no
       epoch advanced and tkd_dma stayed in its stopping state while the
       lane ran on with no output.
     - High
     - Every lane state ends the attempt as a failed attempt with a new
       epoch. The ended attempt sends no record, so none reaches memory.
     - ``sch_error_capture``, ``sch_error_analyse``, ``sch_error_admit``,
       ``sch_error_backoff``, ``sch_error_fail_end``,
       ``top_error_fetch_capture``, ``top_error_record_backoff`` (exist)
   * - 48
     - A buffer whose own write was answered SLVERR or DECERR was completed
       as a good buffer when it was already closed.
     - High
     - Each held descriptor keeps an error flag set by an error response to
       a write into it, and completes with ERROR.
     - ``dma_error_closed_buffer``, ``top_dma_error_record_buffer``,
       ``top_dma_error_data_buffer`` (exist)
   * - 49
     - The quality monitor restarted at every burst boundary and never
       judged the first window of a burst, so with short maximum bursts a
       modulation change was never requested and with longer ones it could
       be requested late.
     - High
     - The monitor windows run on across boundaries that keep the class
       and restart only at an epoch start and in a block. The first window
       after a decision is not judged.
     - ``llr_monitor_short_bursts``, ``llr_monitor_late_step``,
       ``top_mod_burst_one``, ``top_mod_burst_tail`` (exist)
   * - 50
     - A lane refused admission, failed and asked again on an unchanged
       calendar was never refused or reported again.
     - Medium
     - A lane's own release clears its refusal.
     - ``sch_refuse_again``, ``top_admission_again`` (exist)
   * - 51
     - The last data of a burst that a stop closes could be completed with
       BURST 0, because the burst number fell back to a counter that the
       epoch change had cleared.
     - Medium
     - The BURST of a data buffer is fixed at its first data grant and taken
       from the data itself.
     - ``dma_closing_burst``, ``top_dma_closing_burst_number`` (exist)
   * - 52
     - Per-part saturation of the c2 squaring formed a line at zero lane
       frequency in the x^8 spectrum of 32APSK, which gave a PSK8 hint and
       a zero offset.
     - High
     - The c2 squaring rounds with a shift of 15, so it saturates only
       outside the unit circle, and c4 rounds with 9 to keep the scale.
     - ``cyc_apsk_hint`` (exists)
   * - 53
     - The handshakes tkd_cap to tkd_tim, tkd_sch to the shared reciprocal
       and tkd_cap to tkd_sch cross units combinationally, while every unit
       was timed as if a flip-flop drove and took each port.
     - Medium
     - The ports of each such handshake have budgets that add up to one
       period, and the timing run of a unit fails on a port-to-port path
       without a budget.
     - ``make synth``, ``make sta`` per unit
   * - 54
     - A full buffer waiting for the end of its burst at a stop was
       completed as the open buffer with ERROR in the model, while the
       interface counts it as closed.
     - Low
     - The interface states which buffers are closed at a stop, and the
       model follows it.
     - ``dma_stop_full_buffer`` (exists)
   * - 55
     - The roll-off bank of a narrow carrier was taken from a tkd_psd width
       that reads one or two bins low, so roll-off 0.2 carriers at D = 64 to
       256 got bank 0, whose timing gains are 4.6 times those of bank 3.
       The timing loop jittered and, once the monitor judged every window,
       a steady 40 dB BPSK lane was reclassified after every decision.
     - High
     - The bank is taken from the width one bin wider, and is at least 3 for
       entries of 32 bins or fewer.
     - ``cyc_bank_rolloff``, ``top_eight_auto``, ``top_eight_rolloff01``
       (exist)
   * - 56
     - The monitor left the first six windows after a 32APSK decision
       unjudged, because tkd_car corrected the start phase of 32APSK only at
       symbol 1,536, so a change out of 32APSK 449 to 1,049 symbols after
       the decision was requested only at symbol 1,791.
     - High
     - Both APSK classes check the start phase over symbols 64 to 223 and
       correct at symbol 256, and repeat the check every 512 symbols. Every
       class leaves only its first window unjudged. A steady 32APSK lane at
       20 dB with a residual of -1e-2 in its block still raises one request
       in the block model (listed).
     - ``top_apsk_change_burst1``, ``top_apsk_change_burst2``,
       ``top_apsk_change_burst5``, ``top_apsk_steady_pair``,
       ``car_apsk_step_request``, ``car_apsk_steady_request``,
       ``demod_apsk_start_residual`` (exist, the last fails)
   * - 57
     - A fixed lane at unity GAIN reached tkd_car 8 to 37 dB below the
       design level. The taps saturated at the decision, 8PSK and 16QAM at
       D = 256 were decided 32APSK and 64QAM, and a steady QPSK lane at D = 8
       requested reclassification after every decision.
     - High
     - tkd_tim measures the level behind its matched filter over the first
       256 filter outputs of every epoch and shifts the filter rounding by a
       power of two from output 320 on. tkd_car raises its noise gain by 4^s,
       so the noise correction of tkd_cum follows.
     - ``top_lane_levels``, ``demod_lane_levels`` (exist)
   * - 58
     - Without an x^4 line hint the acquisition block turned at the centroid
       error of tkd_cyc (up to 1.2e-2 of the rate), C40 averaged out and
       16QAM and 64QAM were decided 16APSK.
     - High
     - tkd_cum forms lag features L20 and L40 from products with the four
       symbols before, which keep most of their value at that residual, and
       the default tree splits on them.
     - ``cum_acq_no_hint``, ``cum_classify_cyc_offset``,
       ``top_acq_16qam_no_line``, ``top_corner_lane_reset_traffic`` (exist)
   * - 59
     - The frequency of the block loaded at the decision aliases beyond
       1/(1,024 M) of the rate, so a lane without a line started its phase
       loop 2e-3 to 1.2e-2 cycles per symbol off.
     - High
     - tkd_car also measures the frequency from lag products of the fourth
       power over lags 1 to 512 and loads it after a block of 4,096 symbols
       or more when it lies beyond half the range of the 512-symbol
       difference. The start phase of such a lane is not set (listed).
     - ``car_frequency_centroid_10db``, ``car_frequency_centroid_20db``,
       ``demod_start_frequency_20db``, ``demod_start_lock_20db`` (exist,
       the last fails)
   * - 60
     - A lane reset test ran past the end of its scenario, whose replay
       breaks both carriers, and read the resulting requests as a stopped
       lane.
     - Low
     - The scenario is long enough for the run, and the test fails when the
       stream wraps.
     - ``top_lane_reset_in_flight`` (exists)
   * - 61
     - A 16QAM or 64QAM lane decided from a block of 4,096 or 8,192 symbols
       started its phase loop 12 to 30 degrees off, because the start phase
       carried the frequency of the first 1,024 symbols, mostly self-noise
       of the fourth power, over half the block. The 64QAM loop settled
       about 16 degrees off and streamed wrong labels.
     - High
     - The block power sums leak 2^-8 per symbol, so their angle is the
       phase 255 symbols before the end of the block, and the start phase
       carries it 271 symbols at the block frequency at every block length.
     - ``car_start_phase_long``, ``demod_qam_start_block``,
       ``top_qam_start_block`` (exist)
   * - 62
     - At exactly 4.0 samples per symbol a Farrow instant near the NCO wrap
       kept a Gardner correction that raised the step for one lane sample
       less and one that lowered it for one more, so the integrator wound up
       and the instant ran off by up to a tenth of a symbol when it left the
       wrap. A 32APSK lane at 20 dB then raised ERROR after its decision.
     - High
     - Each correction moves the NCO once, on the lane sample that takes it,
       by four times its value, and the error is no longer scaled by the
       rate.
     - ``tim_gardner_wrap``, ``demod_apsk_start_residual`` (exist)
   * - 63
     - A 64QAM lane whose level S fell just below 2^25 was raised by the
       level shift to the top of the band. With the start tap of 4.0 its
       equalizer output reached 1.41 RMS, the outer points clipped before
       CMA moved the taps, and C42 of an 8,192-symbol block (-0.652)
       crossed the node 6 threshold, so the lane was decided 16QAM.
     - High
     - The equalizer starts from a centre tap of 3.0, so its output lies
       at 0.53 to 1.06 RMS over the band.
     - ``top_level_band_ncode2``, ``top_level_band_ncode3`` (exist)
   * - 64
     - At Es/N0 16 dB the APSK start check took its sector from the fourth
       power of the 32APSK inner ring alone, about 20 symbols of the first
       window and 56 of a repeated one. It often put a lane on a wrong outer
       point and later moved locked lanes off their points, and the phase loop
       held them there without a request.
     - High
     - The check sums unit vectors of the M-th power of every ring, removes
       the fine phase measured on the outer ring and judges the inner and
       middle rings together. A second window corrects at symbol 768, and
       the repeated windows are 952 symbols long. The 152-symbol first
       window still picks the wrong sector for about one 32APSK lane in six
       at 16 dB, and a start frequency far off after a 1,024-symbol block
       still lets a lane slip (listed).
     - ``car_apsk_start_centroid`` (RTL against the block model),
       ``demod_apsk_start_16db``, ``demod_apsk_hold_16db``,
       ``top_apsk_hold_ncode0``, ``top_apsk_hold_ncode2`` (exist, the last
       four fail at some seeds, listed). In the top tests the 32APSK lane
       at 16.0 dB now holds its points after symbol 768, and the lane at
       16.5 dB fails because its front rotator is 4e-2 of the rate off.
   * - 65
     - An AXI error on the last data write of a stream that a retune had
       ended was answered after the lane had been tuned again. tkd_sch
       applied it to the new attempt, which failed and counted a retry, and
       the record of the closing burst reached memory.
     - Medium
     - tkd_dma reports the epoch of the errored write, tkd_sch ignores an
       error of another epoch than its demodulator view, and a record write
       waits for the responses of the lane's data writes. A stale error that
       arrives after the next stream has reached tkd_dma is not covered
       (listed on the tkd_sch page).
     - ``top_sch_retune_stale_error`` (exists)
   * - 66
     - A maximum burst boundary that lay before a reclassification block
       closed a burst only when it had been sent before the request arrived,
       so the bursts of a lane depended on the traffic of the other lanes.
     - Medium
     - The block start follows from the request index and the next maximum
       boundary alone, and maximum boundaries are sent against the read
       position, so none at or after the guard plus 64 is sent before a
       request.
     - ``sch_reclass_max_lead`` (exists)
