tkd_reg
=======

tkd_reg is the AXI4-Lite slave of the block. It holds the global registers,
three banks per lane (shadow, pending and active), the lane control, event and
counter registers, the two decision tree banks and the descriptor ring
registers, checks commit requests, and drives ``irq``. Register offsets,
fields and reset values are the localparams of
``rtl/include/tkd_regmap.vh``, and the behaviour seen at the port is the one of
the interface page.

Bus interface
-------------

The AW, W and AR channels each enter through a one-entry skid register, so
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are flip-flop
outputs that are high while the entry is empty. A write is applied in the
cycle after both its address and data entries are full, and the B response is
registered in the cycle after that. A read samples the selected register in
the cycle after its address entry fills. The read mux (page, then offset
within the page) is split over two register stages for timing, so
``s_axil_rvalid`` rises two cycles after the sample cycle. The entries are
freed when the response handshake completes.

Registers driven by other units (STATUS, RATE, OFFSET, SNR, TREE_CTRL.BUSY,
the detection entries, DET_STATUS.COUNT and OVERFLOW, PSD_FLOOR, RING_HEAD
and TIME_LO) return the value of their input port in the sample cycle, with
no further register in between.

Address bits 15:12 select the page and bits 11:2 the word. A lane page is
decoded once and indexed by the lane number, so the eight lane register sets
share one decoder. The decoder also flags unmapped addresses, which are
answered with SLVERR.

Banks and commits
-----------------

The shadow bank is written by software. A commit request is checked in the
cycle it is applied, with the rules of the interface page. The ring check
keeps a 32-bit mask of 1K units per lane for each of the active ring (while
the active bank is enabled), the pending ring and the ring being released.
The request is refused when its own mask, ((1 << QUOTA) - 1) << BASE, meets
the OR of the other lanes' masks. A release mask is set when a commit that
moves or drops the ring is taken, and cleared when tkd_cap reports the old
region free (``cap_reg_release``). When a new release is set in the cycle in
which ``cap_reg_release`` arrives for the lane, the new region stays held.
During a lane reset the active ring stays held, and it is released when the
active bank returns to its reset value in the cycle after
``sch_reg_reset_done``.

When several checks fail, the code is RESET for a lane in reset and
otherwise the lowest failing code. A write to CTRL with both COMMIT and
RESET set starts the reset and refuses the commit with RESET.

An accepted request copies the shadow bank into the pending bank and raises
``reg_sch_pending``. It also compares the pending bank with the active bank
(with the bank that becomes active, when a take happens in the same cycle)
and drives ``reg_sch_retune`` when ENABLE, AUTO, CENTRE, BANDWIDTH, GAIN,
BASE or QUOTA differ. On ``sch_reg_take`` the pending bank is copied into the
active bank and the pending flag clears. CTRL.COMMIT reads the pending flag.
A refused request sets STATUS.REFUSE and EVENT.REFUSED and changes nothing
else. A pending bank holds its ring only when its MODE.ENABLE is 1. A
request that moves or drops an enabled ring while the lane's release mask is
not empty is refused with RELEASE, so each lane has at most one region being
released. The active bank feeds the per-lane settings that the units read
at a boundary (``reg_car_r16``, ``reg_car_r32``, ``reg_llr_r16``,
``reg_llr_r32`` and ``reg_llr_gain`` per lane), because it changes only when
a commit is taken at a boundary.

Lane reset
----------

A write of 1 to CTRL.RESET raises the lane's bit of ``reg_ddc_lane_reset``,
``reg_cap_lane_reset``, ``reg_sch_lane_reset`` and ``reg_dma_lane_reset``.
The level is held until ``sch_reg_reset_done``. While it is high, commit requests of the lane are
refused with code RESET and the pending bank is dropped. A ``sch_reg_take``
in the cycle in which the reset write is applied is ignored. In the cycle of
``sch_reg_reset_done`` the active bank, STATUS (except EPOCH, which tkd_sch
drives), EVENT and the counters of the lane are loaded with their reset
values, which wins over any event pulse in that cycle.

``reg_sch_lane_reset`` and ``reg_dma_lane_reset`` are driven by a second
flip-flop per lane that holds the same level and feeds no other register.
Their output budget leaves 0.15 of the period to this unit, less than the
latency of a leaf of the clock tree (about 300 ps) plus the clock-to-output
delay. In the layout these flip-flops therefore take their clock from the
output of the root buffer, which ``syn/early_clock.tcl`` reconnects after
clock tree synthesis. Their data inputs pass only a few gates from the
register decode and ``sch_reg_reset_done``, so capturing about 180 ps early
still leaves them most of the period.

Events, counters and interrupt
------------------------------

Each EVENT bit is set by a one-cycle pulse from its source and cleared by a
write of 1. When a pulse and a clearing write meet in one cycle the bit stays
set. Counters add one per pulse and saturate. A read samples the register
before the update of that cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Event
     - Counter
     - Source
   * - LOCK, RESTART, CLASS, RECLASS
     - CNT_RETRY (with RESTART after a failure)
     - ``sch_reg_event``
   * - REFUSED
     - 
     - commit check in tkd_reg
   * - ADMISSION
     - CNT_REFUSE
     - ``sch_reg_event`` bit 5 (admission refusal)
   * - EXPIRED
     - CNT_EXPIRE
     - ``sch_reg_event`` bit 6 (expired DRAIN or RING wait)
   * - OVERFLOW
     - CNT_OVERFLOW
     - ``cap_reg_overflow``
   * - ERROR
     - CNT_ERROR
     - ``dma_reg_error``
   * - DESC, RECORD
     - 
     - ``dma_reg_desc``, ``dma_reg_record``
   * - DROP
     - CNT_DROP
     - ``dma_reg_drop``

INT_STATUS.LANE bit l is the registered OR of EVENT AND EVENT_ENABLE of lane
l. ``irq`` is a flip-flop loaded with the OR of INT_STATUS AND INT_ENABLE,
so it follows the status by one cycle.

Decision tree
-------------

The two banks of 32 nodes are flip-flops (2,048 bits). tkd_cum reads nodes
through a registered read port. ``reg_cum_node`` in cycle t + 1 holds the node
named by ``cum_reg_node_addr`` (bank in bit 5, node in bits 4:0) in cycle t,
with the contents of cycle t, so a node write applied in cycle t is seen by
a read address of cycle t + 1. TREE_CTRL.SELECT goes to tkd_sch, which
latches it per lane when it places a block start, names the bank in the
cumulant job, and reports the banks that any lane holds until its decision
(``sch_reg_tree_busy``). BUSY is that report ORed with the selected bank. A
node write to a busy bank is answered with SLVERR and changes nothing.

Detection table and time
------------------------

The detection registers are read straight from the published outputs of
tkd_psd, which change together, and DET_FLAGS.CLAIMED and LANE from
``sch_reg_claim``. PUBLISH counts ``psd_det_pulse``. A read of TIME_LO
returns bits 31:0 of ``ddc_sch_adc_count`` and copies bits 63:32 into the
TIME_HI holding register in the same cycle.

Descriptor ring registers
-------------------------

RING_BASE_LO, RING_BASE_HI, RING_CTRL and RING_TAIL go to tkd_dma as levels.
RING_HEAD is tkd_dma's completion index. A write to RING_DOORBELL adds its
value to RING_TAIL modulo 2^LOG2_SIZE in the cycle it is applied. While
ENABLE is 1, writes to RING_BASE_LO and RING_BASE_HI and a RING_CTRL write
that changes LOG2_SIZE are refused with SLVERR, and a RING_CTRL write that
keeps LOG2_SIZE may clear ENABLE. A write that changes ENABLE from 0 to 1
clears RING_TAIL at the same edge, and ``reg_dma_ring_start`` pulses in the
following cycle, in which tkd_dma clears its head index and sequence number.
A write of ENABLE 1 while it is already 1 does neither.

The per-lane buses to other units are:

.. list-table::
   :header-rows: 1
   :widths: 36 22 42

   * - Signals
     - Width per lane
     - Source
   * - ``reg_sch_pend_enable``, ``_auto``, ``_clen``, ``_centre``,
       ``_bandwidth``, ``_ring_base``, ``_ring_quota``, ``_weight``,
       ``_ncode``, ``_gain``
     - 1, 1, 2, 32, 13, 5, 6, 4, 2, 16
     - pending bank (``_weight`` is WEIGHT.LANE)
   * - ``reg_dma_ring_base``
     - 40
     - RING_BASE_HI and RING_BASE_LO, bits 3:0 zero
   * - ``reg_dma_ring_log2_size``, ``_enable``, ``_tail``, ``_start``,
       ``_weight``
     - 4, 1, 12, 1, 4
     - RING_CTRL, RING_TAIL, start pulse, WEIGHT.DMA of the active bank
   * - ``reg_car_r16``, ``reg_car_r32``, ``reg_llr_r16``, ``reg_llr_r32``
     - 32 ``{R2, R1}``, 48 ``{R3, R2, R1}``
     - APSK16 and APSK32 of the active bank, the same values to tkd_car and
       tkd_llr
   * - ``reg_llr_gain``
     - 8
     - LLR_SCALE of the active bank

The global settings to tkd_sch are ``reg_sch_cfg_cyc_quantum``,
``_cum_quantum``, ``_cyc_budget``, ``_cum_budget``, ``_backoff_base``,
``_backoff_cap``, ``_anchor_spacing``, ``_retry_period``, ``_handover``,
``_max_burst``, ``_settle`` and ``_tree_select``, each with the width of its
register field.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 22 44

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - clock and synchronized reset
   * - ``s_axil_*``
     - 
     - as the interface page
     - AXI4-Lite slave
   * - ``irq``
     - out
     - 1
     - interrupt
   * - ``reg_psd_*``
     - out
     - as tkd_psd
     - enable, fcode, thresholds, dip, minimum width
   * - ``psd_det_*``, ``psd_floor*``
     - in
     - as tkd_psd
     - published table, floor and publish pulse
   * - ``reg_sch_*``, ``sch_reg_*``
     - 
     - as tkd_sch
     - pending bank, global settings, take, status, events, claims
   * - ``reg_ddc_lane_reset``, ``reg_cap_lane_reset``,
       ``reg_sch_lane_reset``, ``reg_dma_lane_reset``
     - out
     - TKD_LANES each
     - lane soft reset level
   * - ``reg_car_*``
     - out
     - as tkd_car
     - loop gains and step shifts (global), radii (per lane, active bank)
   * - ``reg_llr_*``
     - out
     - as tkd_llr
     - error threshold, SNR low, K16, K32 (global), gain and radii (per lane)
   * - ``cum_reg_node_addr``, ``reg_cum_node``
     - in, out
     - 1 + 5, 32
     - tree node read port
   * - ``sch_reg_tree_busy``
     - in
     - 2
     - banks held by lanes
   * - ``ddc_sch_adc_count``
     - in
     - TKD_TS_W
     - ADC beat count for TIME_LO and TIME_HI
   * - ``cap_reg_overflow``, ``cap_reg_release``
     - in
     - TKD_LANES each
     - overflow pulse, old ring region free
   * - ``reg_dma_ring_*``
     - out
     - per lane
     - base, size, enable, tail, start pulse, DMA weight
   * - ``dma_reg_head``
     - in
     - TKD_LANES x 12
     - completion index
   * - ``dma_reg_desc``, ``dma_reg_record``, ``dma_reg_drop``, ``dma_reg_error``
     - in
     - TKD_LANES each
     - event pulses

Reset
-----

``rst_n`` of the unit is the synchronized reset. It loads every register
with its reset value and clears the skid entries. Call the first cycle with
``rst_n`` high at the unit cycle 0. Every ready is low in cycle 0, and an
address or data presented in cycle 1 is accepted in cycle 1.
