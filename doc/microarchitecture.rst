Microarchitecture
=================

The block runs on one clock at the ADC sample rate of 450 MHz. The ADC stream
feeds two units at one sample per cycle: tkd_psd, which finds carriers, and
tkd_ddc, which turns the wideband stream into eight lane streams. The lane
streams are written into the shared capture memory of tkd_cap, from where
captures go to the analysis engine (tkd_cyc for rate and offset, tkd_cum for
the class) and the demodulator reads every lane through one shared pipeline
(tkd_tim, tkd_car, tkd_llr). tkd_dma writes the LLRs and burst records to
memory, tkd_reg is the register file, and tkd_sch runs every lane's life
cycle and shares the engine, the memory and the demodulator slots.

.. code-block:: none

   ADC ──┬─> tkd_psd ──> detection table, floor ──> tkd_sch, tkd_reg
         └─> tkd_ddc (8 lanes) ──> tkd_cap (32K-sample ring memory)
                                     │ captures          │ demod samples
                                     v                   v
              tkd_sch <──> tkd_cyc, tkd_cum          tkd_tim ──> tkd_car ──> tkd_llr
                 ^             ^ symbols, noise gain                │    │
                 │             └────────────────────────────────────┘    v
   AXI4-Lite <──> tkd_reg                                              tkd_dma ──> AXI4

A lane's LLRs depend only on its own input and settings. Three rules make
this exact. Every loop correction takes effect a fixed number of lane samples
or symbols after the sample that produced it, and the reference model has the
same delay. Every global setting that shapes a lane's output is latched into
the lane at a lane-defined point. Every capture, anchor, block, boundary and
retry is a lane sample index.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Unit
     - Contents
     - Page
   * - tkd_psd
     - 4,096-point FFT, Welch accumulator, floor tracker, carrier detector
     - tkd_psd
   * - tkd_ddc
     - eight NCO, mixer, CIC, halfband and droop chains
     - tkd_ddc
   * - tkd_cap
     - capture memory, lane rings, capture protection, prefetch FIFOs, pause
       points, boundary and block flags
     - tkd_cap
   * - tkd_cyc
     - two 8,192-point FFT cores, cyclic spectra, peak search
     - tkd_cyc
   * - tkd_sch
     - lane state machines, two DRR schedulers, slot allocator, handover,
       boundaries, auto claim, record fields
     - tkd_sch
   * - tkd_tim
     - 64-slot calendar, lane contexts, rotator, Farrow, RRC, Gardner loop
     - tkd_tim
   * - tkd_car
     - equalizer, phase loop, slicers, equalizer noise gain, APSK offset
     - tkd_car
   * - tkd_cum
     - moment accumulators, cumulants, decision tree
     - tkd_cum
   * - tkd_llr
     - demapper, M2M4 SNR, packer, quality monitor
     - tkd_llr
   * - tkd_dma
     - output FIFOs, record stores, descriptors, AXI arbitration
     - tkd_dma
   * - tkd_reg
     - AXI4-Lite slave, banks, events, counters, interrupt
     - tkd_reg
   * - common
     - RAM wrappers, FIFO, reset synchronizer, reciprocal, DRR arbiter, FFT
       core
     - tkd_common, tkd_fft

Inter-unit interfaces
---------------------

Signals are named ``<source>_<destination>_<what>``. Per-lane buses are
packed with lane 0 in the least significant field. "Valid" means a one-cycle
qualifier without backpressure, "level" a value held until it changes, and
"pulse" a one-cycle event. Formats named ``TKD_*`` are localparams of
``tkd_defs.vh``, ``tkd_pipe_defs.vh`` or ``tkd_regmap.vh``.

.. list-table::
   :header-rows: 1
   :widths: 10 12 30 26 22

   * - Source
     - Destination
     - Signals
     - Format
     - Handshake
   * - port
     - tkd_psd, tkd_ddc
     - ``adc_tvalid``, ``adc_tdata``
     - ``{q, i}``, TKD_ADC_BUS_W
     - valid, no backpressure
   * - tkd_reg
     - tkd_psd
     - ``reg_psd_enable``, ``_fcode``, ``_on_th``, ``_off_th``, ``_dip``,
       ``_min_width``
     - PSD_CTRL, PSD_THRESHOLD, PSD_SHAPE fields
     - level, sampled at frame, period or pass start
   * - tkd_psd
     - tkd_sch, tkd_reg
     - ``psd_det_count``, ``_center``, ``_width``, ``_power``,
       ``_overflow``, ``psd_floor``, ``psd_floor_valid``, ``psd_det_pulse``
     - tkd_psd page, 16 entries flat
     - level, all change in one cycle, pulse one cycle later
   * - tkd_sch
     - tkd_ddc
     - ``sch_ddc_commit``, ``_enable``, ``_nco_word``, ``_dcode``,
       ``_gain``, ``_epoch``
     - per lane, TKD_NCO_W, TKD_DCODE_W, 16, TKD_EPOCH_W
     - commit pulse samples the levels
   * - tkd_reg
     - tkd_ddc, tkd_sch, tkd_dma
     - ``reg_ddc_lane_reset``, ``reg_sch_lane_reset``,
       ``reg_dma_lane_reset``
     - TKD_LANES
     - level, held until ``sch_reg_reset_done``. tkd_cap sees a lane reset
       as RESET from tkd_sch
   * - tkd_ddc
     - tkd_sch, tkd_reg
     - ``ddc_sch_adc_count``
     - TKD_TS_W
     - level
   * - tkd_ddc
     - tkd_cap
     - ``ddc_cap_valid``, ``ddc_cap_data``
     - TKD_LS_* per lane
     - valid per lane
   * - tkd_sch
     - tkd_cap
     - ``sch_cap_cmd_valid``, ``sch_cap_cmd_op``, ``_lane``, ``_epoch``,
       ``_tune_epoch``, ``_index``, ``_anchor``, ``_clen``, ``_kind``,
       ``_base``, ``_quota``
     - RESTART, DEMOD, BND, BLOCK, RESUME, END, RESET, RING (tkd_cap page)
     - valid, one command per cycle, answered by ``cap_sch_cmd_done`` and
       ``cap_sch_cmd_accept`` one cycle later for BND, BLOCK and RING
   * - tkd_sch
     - tkd_cap
     - ``sch_cap_ana_start``, ``sch_cap_ana_lane``, ``sch_cap_ana_abort``
     - TKD_LANE_W
     - pulses, ``cap_sch_ana_busy`` level back
   * - tkd_cap
     - tkd_sch
     - ``cap_sch_epoch``, ``cap_sch_wr_seq``, ``cap_sch_backlog``,
       ``cap_sch_capture_done``, ``cap_sch_boundary``, ``cap_sch_overflow``,
       ``cap_sch_drained``
     - per lane TKD_EPOCH_W, TKD_SEQ_W and 16, pulses per lane of the epoch
       shown
     - level and pulse
   * - tkd_cap
     - tkd_reg
     - ``cap_reg_overflow``, ``cap_reg_release``
     - TKD_LANES
     - pulse
   * - tkd_cap
     - tkd_cyc
     - ``cap_cyc_valid``, ``cap_cyc_data``, ``cap_cyc_first``,
       ``cap_cyc_last``, ``cap_cyc_lane``, ``cap_cyc_epoch``
     - two samples, 2 x TKD_CPX_W, even sample low
     - valid, gaps allowed, the capture streamed twice per start
   * - tkd_cyc
     - tkd_cap
     - ``cyc_cap_next``
     - 1
     - pulse, tkd_cap may start the second pass
   * - tkd_reg
     - tkd_cyc, tkd_sch
     - ``reg_cyc_rate_th``, ``reg_cyc_hint_th``
     - CYC_THRESHOLD fields, Q.6 log2
     - level
   * - tkd_tim
     - tkd_cap
     - ``tim_cap_pop``, ``tim_cap_lane``
     - TKD_LANE_W
     - pop, only when ``cap_tim_ready`` of the lane is set
   * - tkd_cap
     - tkd_tim
     - ``cap_tim_ready``, ``cap_tim_valid``, ``cap_tim_lane``,
       ``cap_tim_sample``
     - TKD_LANES, TKD_DS_* with BOUNDARY and BLOCK flags
     - ready level per lane, data valid at fixed latency after the pop
   * - tkd_sch
     - tkd_tim
     - ``sch_tim_cal_we``, ``_cal_slot``, ``_cal_valid``, ``_cal_lane``
     - TKD_SLOT_W, TKD_LANE_W
     - write pulse, takes effect at the next use of the slot
   * - tkd_sch
     - tkd_tim
     - ``sch_tim_replay``, ``_epoch``, ``_rot``, ``_rate``, ``_recip``,
       ``_bank``
     - per lane, tkd_tim page
     - level, loaded at epoch start and after a boundary
   * - tkd_tim
     - tkd_car
     - ``tim_car_valid``, ``tim_car_token``
     - TKD_TS_*
     - valid
   * - tkd_sch
     - tkd_car
     - ``sch_car_epoch``, ``_cls``, ``_gain``, ``_bank``
     - per lane, TKD_CLS_W, U2.14, TKD_BANK_W
     - level, loaded at the boundary
   * - tkd_reg
     - tkd_car
     - ``reg_car_cma_shift``, ``_lms_shift``, ``_kpc``, ``_kic``,
       ``_r16``, ``_r32``
     - CAR_STEP, CAR_LOOP, and per lane APSK16, APSK32_A, APSK32_B
     - level, latched by a lane at a boundary or block start
   * - tkd_car
     - tkd_llr, tkd_cum
     - ``car_sym_valid``, ``car_sym_token``
     - TKD_SY_*
     - valid
   * - tkd_car
     - tkd_cum
     - ``car_cum_eqg_valid``, ``_lane``, ``_epoch``, ``_mant``, ``_exp``
     - TKD_EQG_*
     - valid
   * - tkd_sch
     - tkd_cyc
     - ``sch_cyc_job_valid``, ``cyc_sch_job_ready``, ``sch_cyc_job``,
       ``sch_cyc_abort``
     - lane, epoch, clen, dcode, bandwidth
     - valid and ready, abort pulse
   * - tkd_cyc
     - tkd_sch
     - ``cyc_sch_valid``, ``cyc_sch_result``
     - TKD_CYR_*, TKD_CYS_*
     - valid
   * - tkd_sch
     - tkd_cum
     - ``sch_cum_job_valid``, ``cum_sch_job_ready``, ``sch_cum_job``,
       ``sch_cum_abort``, ``sch_cum_epoch``, ``sch_cum_floor``,
       ``sch_cum_fcode``, ``sch_cum_gain``, ``sch_cum_dcode``,
       ``sch_cum_rate``, ``sch_cum_ncode``
     - lane, epoch, tree bank, and per lane the tkd_cum page formats
     - valid and ready, abort pulse, levels
   * - tkd_cum
     - tkd_sch
     - ``cum_sch_block_done``, ``cum_sch_valid``, ``cum_sch_result``
     - TKD_LANES, TKD_CMR_*, TKD_CMS_*
     - pulse, valid
   * - tkd_cum
     - tkd_reg
     - ``cum_reg_node_addr``, ``reg_cum_node``
     - bank and node, TKD_NODE_*
     - registered read, data one cycle later
   * - tkd_sch
     - tkd_llr
     - ``sch_llr_epoch``, ``sch_llr_noise``, ``sch_llr_close_valid``,
       ``sch_llr_close_lane``
     - per lane, 22-bit block floating point, TKD_LANE_W
     - level, close token valid
   * - tkd_reg
     - tkd_llr
     - ``reg_llr_gain``, ``_r16``, ``_r32``, ``_err_th``, ``_snr_low``,
       ``_k16``, ``_k32``
     - LLR_SCALE and radii per lane, LLR_MONITOR, LLR_KAPPA
     - level, latched at the boundary
   * - tkd_llr
     - tkd_sch
     - ``llr_sch_req_valid``, ``llr_sch_req``
     - TKD_RQ_*
     - valid
   * - tkd_llr
     - tkd_dma, observed by tkd_sch
     - ``llr_dma_valid``, ``llr_dma_beat``
     - TKD_LB_*, record token TKD_RT_*
     - valid
   * - tkd_sch
     - tkd_dma
     - ``sch_dma_rec_valid``, ``sch_dma_rec``, ``sch_dma_epoch``
     - TKD_DR_* of ``tkd_dma_defs.vh``, epoch per lane
     - valid, level
   * - tkd_dma
     - tkd_sch
     - ``dma_sch_idle``, ``dma_sch_error``
     - TKD_LANES
     - level, pulse
   * - tkd_reg
     - tkd_dma
     - ``reg_dma_ring_*``
     - RING_* registers and WEIGHT.DMA per lane
     - level, start pulse
   * - tkd_dma
     - tkd_reg
     - ``dma_reg_head``, ``dma_reg_desc``, ``dma_reg_record``,
       ``dma_reg_drop``, ``dma_reg_error``
     - 12 per lane, TKD_LANES each
     - level, pulses
   * - tkd_reg
     - tkd_sch
     - ``reg_sch_pending``, ``reg_sch_retune``, ``reg_sch_pend_*``,
       ``reg_sch_cfg_*``, ``reg_psd_fcode``, ``reg_psd_enable``
     - pending bank per lane, SCH_* fields, TREE_CTRL.SELECT,
       PSD_CTRL.FCODE and PSD_CTRL.ENABLE
     - level
   * - tkd_sch
     - tkd_reg
     - ``sch_reg_take``, ``_status``, ``_rate``, ``_offset``, ``_snr``,
       ``_event``, ``_claim``, ``_reset_done``, ``_tree_busy``
     - tkd_sch page
     - pulse and level
   * - tkd_sch, tkd_cyc, tkd_cum
     - tkd_recip_share
     - request ports of the shared reciprocal (tkd_llr has its own)
     - tkd_common page
     - request and fixed-latency result

Lane life cycle
---------------

A lane starts when a commit of its bank with ENABLE is taken. In auto mode it
claims the strongest unclaimed detection, in fixed mode it uses the centre
and bandwidth of its bank. Tuning sets the NCO word, the decimation D and the
gain (in auto mode from the band power of the claimed detection), restarts
the lane's sample sequence at zero and advances its epoch, and the lane
latches its floor from tkd_psd. A fixed lane waits for the first floor. The first C lane
samples are the capture. When the cyclic unit finds the rate with a line
quality at the confirm level, or finds the same rate again on a confirming
capture R lane samples later, the lane asks for calendar slots, and once admitted the demodulator reads its ring
from the anchor. tkd_car adapts blind while tkd_cum accumulates the
acquisition block, and at the block end the lane pauses for the class
decision, which is committed at that sample. LLRs start with the first symbol
after it. In operation the quality monitor of tkd_llr can request a
reclassification block, after which the new class is committed the same way
without losing timing lock. An unknown rate, a rate the confirming capture
does not repeat, a reject, an overflow or an AXI error ends the attempt with a record and restarts acquisition at a retry
capture. The states, their transitions and the retry rule are on the tkd_sch
page.

Anchor and quota
----------------

The capture holds lane samples c to c + C - 1 with C = 2048 << CLEN. tkd_cap
protects it until the cyclic job has read it and stores nothing from the end
of the capture up to the anchor c + A, where

.. code-block:: none

   A = C + ceil((8 x SCH_CYC_BUDGET + SCH_ANCHOR.SPACING) / D)

is the lane's worst-case analysis latency in lane samples. A lane waits for at
most seven jobs of other lanes, each no longer than the cyclic job budget,
and then runs its own job. SPACING covers the fixed overheads (arbitration,
result transfer, reciprocal, admission). The budget and the spacing are
latched at the capture start, so A depends only on settings. A result that
arrives after sample c + A has been written is a failure.

The capture region is free again by the anchor, so a ring only has to hold
the capture plus the backlog of a pause. The quota rule is

.. code-block:: none

   1,024 x QUOTA >= C + 2,048

and tkd_reg checks it at commit. The margin of 2,048 samples holds the
backlog of a decision pause, at most 512 + 8 x SCH_CUM_BUDGET cycles, at
D = 4 for SCH_CUM_BUDGET up to 960. Larger cumulant budgets are accepted but
can overflow a lane at D = 4 while it waits for its decision.

Analysis scheduling
-------------------

tkd_cyc and tkd_cum each have a DRR scheduler, an instance of tkd_drr
(tkd_common page), with a deficit counter per lane in engine cycles and a
quantum of WEIGHT.LANE times the unit's base quantum (SCH_CYC_QUANTUM,
SCH_CUM_QUANTUM). A lane's turn is a job. When the unit is free, the
scheduler visits the lanes in round robin order from the last lane served
and adds the quantum to the first lane with an item queued. If the deficit
covers the item's cost the item runs and its cost is subtracted, otherwise
the deficit carries to the lane's next turn. The cost of an item is its
longest duration as given on the unit page, 12,400 cycles for a cyclic
analysis and 480 for a cumulant decision. The deficit of a lane with nothing
queued is cleared. A lane has at most one item queued per unit, so a job is
one item. With the base quantum at least one item's cost, a requesting lane
starts its job within seven jobs of other lanes. Its item is then taken by
the unit within

.. code-block:: none

   tkd_cyc:  7 x SCH_CYC_BUDGET + SCH_ANCHOR.SPACING cycles
   tkd_cum:  7 x SCH_CUM_BUDGET + 512 cycles

of being queued, counted from the later of the queue cycle and the last
cycle in which the base quantum was below the item's cost. The cycles above
seven budgets cover the scheduler's turns and the handshake and abort of each
job. For tkd_cyc they are the spacing that the anchor distance A already
holds for these overheads. For tkd_cum they are the 512 cycles of the
decision pause of the quota rule that are not a job, so a decision still
comes within 512 + 8 x SCH_CUM_BUDGET cycles of its block. The lane wait
checker asserts both bounds in every top-level test. A base quantum below the
cost (0 starves a unit) gives no bound, because no deficit ever covers an
item.

A job that reaches its cycle budget (SCH_CYC_BUDGET, SCH_CUM_BUDGET) is
aborted and counts as a failed attempt. Every result carries the lane epoch
of its job, and a result of a stale epoch is discarded. Because a searching
lane has only one item queued, DRR alone does not make analysis shares follow
the weights. The retry spacing of the tkd_sch page does.

Calendar admission
------------------

The calendar of tkd_tim has 64 one-cycle slots and repeats every 64 cycles.
A lane at decimation D reserves n = max(1, 64 / D) evenly spaced slots, a
residue class modulo 64 / n. The slot allocator of tkd_sch grants a request
only if the reserved total stays at or below 56 slots (seven eighths, so that
at least 8 spare slots per period let replay catch up) and a free class
exists. Classes are allocated like a buddy allocator, taking the smallest free
block that fits. A reserved slot whose owner has a sample ready is never
given to another lane. The exact rule, and the move of live reservations that
avoids a permanent refusal by fragmentation, are on the tkd_sch page.

Replay and handover
-------------------

An admitted lane whose backlog (samples written and not yet popped) exceeds
SCH_HANDOVER.THRESHOLD is in replay. It receives spare slots, the unreserved
slots and the reserved slots whose owner has no sample ready, handed out
round robin among replaying lanes by tkd_tim. When the backlog falls to the
threshold the lane is live again and uses its reserved slots only. There is
one read pointer per lane, so the handover neither loses nor repeats a
sample. A live lane that falls behind, after a pause for example, returns to
replay.

A lane in replay gains on its writer only through spare slots, of which every
64-cycle period has at least 8 while admission holds the reservations at or
below 56. With k lanes in replay sharing them round robin, a replay episode
that peaks at backlog B must hand over to live within
64 ceil(k (B - THRESHOLD) / 8) + 128 cycles of the peak, the last term
covering the calendar period in progress and the pipeline from pop to
backlog count. This is the bound that verification checks.

Burst boundaries and commits
----------------------------

A burst boundary is a lane sample index. tkd_sch sends it to tkd_cap ahead of
time, tkd_cap flags the last sample before it, and the flag travels in-band.
Each unit switches the lane's settings when the flag passes the stage that
reads them. tkd_llr flushes its packer, closes the burst's SNR and counts and
sends a record token, and tkd_dma joins the token with tkd_sch's record fields
by lane, epoch and burst number. Where the next settings are not known yet (a
cumulant decision) tkd_cap stops feeding the lane after the flagged sample
and the ring absorbs the pause.

Boundaries come from the end of a cumulant block, the maximum burst length,
a retune, an overflow, an AXI error and a lane reset. Software commit
requests are taken at the next boundary, which the maximum burst length
guarantees, so a shadow bank becomes active between two samples and no
sample sees a mixture of settings. A retune or a ring change restarts the
lane at acquisition, other changes keep timing and carrier lock. The
placement of each boundary and block, the lock cycle and the epoch rules at a
restart are on the tkd_sch page, and the view from the registers is on the
interface page.

Top level
---------

``tkd_top`` (``rtl/tkd_top.v``, build list ``rtl/tkd_top.f``) holds the
eleven units, the reset synchronizer and the shared reciprocal, and no logic
apart from the port decode of the reciprocal result. Every unit connection
follows the table above and every unit takes the synchronized reset
``rst_n_sync`` of ``tkd_rst_sync``.

The shared reciprocal is one ``tkd_recip_share`` with three ports and an
8-bit tag.

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Port
     - Unit
     - Tag
   * - 0
     - tkd_sch
     - the lane in bits 2:0, bits 7:3 zero
   * - 1
     - tkd_cyc
     - all 8 bits
   * - 2
     - tkd_cum
     - zero, the unit has one request in flight

The ``valid`` input of each unit is ``out_valid`` gated with ``out_port``
equal to the unit's port, and the result fields go to all three units.

tkd_llr reads the APSK radii on ``reg_llr_r16`` and ``reg_llr_r32``, which
the top level drives from ``reg_car_r16`` and ``reg_car_r32`` of tkd_reg,
because the values are the same. Four unit outputs have no destination in
the block: ``reg_cap_lane_reset`` (tkd_cap learns of a lane reset from
tkd_sch) and ``psd_spec_valid``, ``psd_spec_bin`` and ``psd_spec_power``,
which are observed by the tkd_psd checker.

Build size
~~~~~~~~~~

The lane count and the capture pool are set for the whole build by two
macros, which ``rtl/include/tkd_defs.vh`` defaults when they are not given on
the command line. The shipped block uses the defaults. The lane count must be
a power of two of at least 2, because lane counters wrap by their width. The
pool always has 32 ring units, so the RING.BASE and RING.QUOTA fields and the
refusal rules of the register map do not depend on it.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Macro
     - Default
     - Sets
   * - ``TKD_BUILD_LANES``
     - 8
     - ``TKD_LANES``
   * - ``TKD_BUILD_POOL``
     - 32768
     - ``TKD_POOL``, capture SRAM size in samples

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Localparam
     - Formula
     - Shipped
     - Small
   * - ``TKD_LANE_W``
     - $clog2(TKD_LANES)
     - 3
     - 1
   * - ``TKD_RING_UNIT``
     - TKD_POOL / 32, in samples
     - 1,024
     - 8
   * - ``TKD_CAP_WORDS``
     - TKD_POOL / 8
     - 4,096
     - 32
   * - ``TKD_CAP_ADDR_W``
     - $clog2(TKD_CAP_WORDS)
     - 12
     - 5
   * - ``TKD_RING_UNIT_LOG2``
     - $clog2(TKD_RING_UNIT / 8), words of a unit
     - 7
     - 0
   * - ``TKD_CAPTURE_MIN``
     - 2 x TKD_RING_UNIT, capture length C at CLEN 0
     - 2,048
     - 16

The lane fields of the internal tokens and job words (``TKD_HS_*``,
``TKD_SY_*``, ``TKD_LB_*``, ``TKD_RQ_*``, ``TKD_CYR_*``, ``TKD_CMR_*``,
``TKD_CYJ_*``, ``TKD_CUJ_*`` and ``TKD_DR_*``) are ``TKD_LANE_W`` wide, and
the fields above them move down with it. Fields seen by software keep their
width and hold the lane number zero-extended: CONFIG.LANES,
INT_STATUS.LANE, DET_FLAGS.LANE, the claim word of tkd_sch and the LANE field
of a record. The lane pages stay at 0x1000 x (lane + 1), and pages above
``TKD_LANES`` answer as unmapped.

The small build (``TKD_BUILD_LANES=2``, ``TKD_BUILD_POOL=256``) gives two
lanes and rings of 8-sample units, so the smallest ring holds 16 samples. It
is linted and elaborated by ``make lint`` and ``make elab`` and is the size of
the capture proofs. The capture length scales with the unit, but the analysis
units keep their transform sizes, so the small build cannot run a capture
through analysis and is not simulated.

Layout
~~~~~~

A unit is laid out alone at the small build with the stock OpenROAD flow
of the ASAP7 platform (``make pnr TOP=<unit>``). The flow reads
``syn/layout.mk``, which includes the ``syn/config.mk`` of synthesis, and
the same ``syn/constraints.sdc``, with ``TKD_LAYOUT`` set. The whole block
is not laid out, because even the small build of most units is well above
40,000 cells. ``make pnr`` without a unit lays out every unit in turn.

Port delays are measured from the ideal clock edge, so the insertion delay
of the clock tree is taken from every output path and added to the hold
requirement of every input. The layout settings keep it short. The clock
pin is placed at the point of the die edge nearest the centre of the
flip-flops, where clock tree synthesis roots the register tree, and sink
clusters of up to 40 flip-flops within 80 um keep the tree shallow.
Output ports are not buffered,
because a port buffer adds a stage after the flip-flop of a late handshake
output, while input ports keep their buffers for the hold repair.

Every port has a minimum and a maximum delay. The ports of the block take
the values of the port timing table (Interface, Port timing), and a unit port
that faces another unit takes the values below, as fractions of the period.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 24

   * - Ports
     - Input max
     - Input min
     - Output max
     - Output min
     - Driver or receiver
   * - unit ports inside the block
     - 0.25
     - 0.05
     - 0.25
     - 0.00
     - a flip-flop of the neighbouring unit

Some handshakes cross a unit boundary with logic on both sides, or pass
through one unit between flip-flops of two others. Their ports take the
maximum delays below instead, the output delay at the driving unit and the
input delay at the receiving unit. Each pair adds up to one period, so the
timing of the units alone covers the path through the assembled block.
Minimum delays keep the values above.

.. list-table::
   :header-rows: 1
   :widths: 34 13 13 13 13

   * - Port
     - Driver
     - Receiver
     - Output max
     - Input max
   * - ``cap_tim_ready``
     - tkd_cap
     - tkd_tim
     - 0.82
     - 0.18
   * - ``tim_cap_pop``, ``tim_cap_lane``
     - tkd_tim
     - tkd_cap
     - 0.56
     - 0.44
   * - ``sch_tim_replay``
     - tkd_sch
     - tkd_tim
     - 0.85
     - 0.15
   * - ``cap_sch_ana_busy``
     - tkd_cap
     - tkd_sch
     - 0.82
     - 0.18
   * - ``cyc_sch_job_ready``
     - tkd_cyc
     - tkd_sch
     - 0.75
     - 0.25
   * - ``sch_cyc_job_valid``
     - tkd_sch
     - tkd_cyc
     - 0.75
     - 0.25
   * - ``sch_cap_ana_start``
     - tkd_sch
     - tkd_cap
     - 0.40
     - 0.60
   * - ``reg_sch_lane_reset``
     - tkd_reg
     - tkd_sch
     - 0.85
     - 0.15
   * - ``sch_llr_close_valid``, ``sch_llr_close_lane``
     - tkd_sch
     - tkd_llr
     - 0.50
     - 0.50
   * - ``reg_dma_lane_reset``
     - tkd_reg
     - tkd_dma
     - 0.85
     - 0.15
   * - ``dma_reg_drop``
     - tkd_dma
     - tkd_reg
     - 0.45
     - 0.55

The shared reciprocal in the top level acknowledges a request of tkd_sch in
the cycle it is raised. ``sch_recip_req`` therefore takes an output delay of
0.85 at tkd_sch, which leaves 0.10 of the period for the pick of the shared
reciprocal, so that every acknowledgement still arrives within the input
delay of 0.25 at tkd_sch, tkd_cyc and tkd_cum. The pick belongs to the
top-level glue and is timed only by the whole-block run (``make synth
TOP=tkd_top``).

The whole-block run links the glue netlist, synthesized with the units as
black boxes, to the unit netlists, each synthesized alone as its own top
with default parameters. Synthesis writes the parameter list on every
black-box instance, which the OpenSTA reader does not accept, so the list is
removed after each value has been compared with the default that the same
front end elaborates for the unit. A unit netlist is kept while its RTL,
``syn/config.mk`` and the clock period are unchanged, because synthesis
reads no other constraint. The run reports the worst path through each
handshake of the table above and through the reciprocal pick.

A path from an input port to an output port of a unit is allowed only
between ports that these tables or the port timing table give a budget.
``make synth`` and ``make sta`` fail on any other such path, because the
default budgets assume a flip-flop at the far side of both ports.

The block's ``rst_n`` reaches only the synchronizer and is a false path. A
unit's ``rst_n`` is the output of that synchronizer, so the layout times it
as an input, and recovery and removal are checked at every flip-flop once the
reset tree is buffered. Synthesis leaves it untimed, because before placement
the reset tree is a single unbuffered net.

Timing is checked on the routed database with extracted parasitics and a
propagated clock at both corners of the flow.

.. list-table::
   :header-rows: 1
   :widths: 16 24 20 40

   * - Corner
     - Libraries
     - Supply
     - Temperature
   * - WC (slow)
     - RVT SS
     - 0.63 V
     - 100 C
   * - BC (fast)
     - RVT FF
     - 0.77 V
     - 25 C

A layout is accepted when every signal net is routed, the detailed router
reports no DRC violation, every timing endpoint is constrained, and no setup,
hold, recovery or removal slack is negative at either corner with the clock
at 2.222 ns. ``scripts/pnr_report.py`` reads the reports of the flow, prints
these figures and fails on a missing report or an unparsed line. A failing
path is fixed in the RTL, never by a slower clock.

.. include:: uarch/tkd_common.rst

.. include:: uarch/tkd_fft.rst

.. include:: uarch/tkd_psd.rst

.. include:: uarch/tkd_ddc.rst

.. include:: uarch/tkd_cap.rst

.. include:: uarch/tkd_cyc.rst

.. include:: uarch/tkd_sch.rst

.. include:: uarch/tkd_tim.rst

.. include:: uarch/tkd_car.rst

.. include:: uarch/tkd_cum.rst

.. include:: uarch/tkd_llr.rst

.. include:: uarch/tkd_reg.rst

.. include:: uarch/tkd_dma.rst
