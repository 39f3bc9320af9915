Interface
=========

Teakwood-DEMOD (``tkd_top``) is an eight-lane blind demodulator with one
clock, ``clk`` at 450 MHz, and one asynchronous active-low reset, ``rst_n``.
Complex ADC samples enter on an AXI4-Stream port without backpressure,
software controls the block through a 32-bit AXI4-Lite slave with one
interrupt, and a 128-bit AXI4 master writes 6-bit LLRs and burst records into
a descriptor ring per lane.

Widths named ``TKD_*`` are localparams of ``rtl/include/tkd_defs.vh``.
Register offsets, fields and reset values are also given as localparams in
``rtl/include/tkd_regmap.vh`` and as C macros of the same names in
``sw/tkd_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 450 MHz (2.22 ns), also the ADC complex sample rate
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released through a two-flop synchronizer
   * - ``adc_tvalid``
     - in
     - 1
     - ADC beat valid, there is no ``tready``
   * - ``adc_tdata``
     - in
     - TKD_ADC_BUS_W (24)
     - ``{q, i}``, I in bits 11:0 and Q in bits 23:12, 12-bit two's complement
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1, 1
     - register write address handshake
   * - ``s_axil_awaddr``
     - in
     - TKD_AXIL_ADDR_W (16)
     - byte address, bits 1:0 ignored
   * - ``s_axil_awprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1, 1
     - register write data handshake
   * - ``s_axil_wdata``
     - in
     - TKD_AXIL_DATA_W (32)
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - byte strobes, must be all ones
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1, 1
     - write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1, 1
     - register read address handshake
   * - ``s_axil_araddr``
     - in
     - TKD_AXIL_ADDR_W (16)
     - byte address, bits 1:0 ignored
   * - ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1, 1
     - read data handshake
   * - ``s_axil_rdata``
     - out
     - TKD_AXIL_DATA_W (32)
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - write address handshake
   * - ``m_axi_awid``
     - out
     - TKD_AXI_ID_W (4)
     - lane number (0 to 7)
   * - ``m_axi_awaddr``
     - out
     - TKD_AXI_ADDR_W (40)
     - byte address, 16-byte aligned
   * - ``m_axi_awlen``
     - out
     - TKD_AXI_LEN_W (8)
     - beats minus one, 0 to 15
   * - ``m_axi_awsize``
     - out
     - 3
     - always 3'b100 (16 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR (2'b01)
   * - ``m_axi_awcache``
     - out
     - 4
     - always 4'b0010 (normal, non-cacheable, non-bufferable)
   * - ``m_axi_awprot``
     - out
     - 3
     - always 3'b000
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``m_axi_wdata``
     - out
     - TKD_AXI_DATA_W (128)
     - write data, byte 0 in bits 7:0
   * - ``m_axi_wstrb``
     - out
     - 16
     - always all ones
   * - ``m_axi_wlast``
     - out
     - 1
     - last beat of a burst
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - write response handshake
   * - ``m_axi_bid``
     - in
     - TKD_AXI_ID_W (4)
     - response ID
   * - ``m_axi_bresp``
     - in
     - 2
     - OKAY, EXOKAY, SLVERR or DECERR
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``m_axi_arid``
     - out
     - TKD_AXI_ID_W (4)
     - lane number (0 to 7)
   * - ``m_axi_araddr``
     - out
     - TKD_AXI_ADDR_W (40)
     - byte address, 16-byte aligned
   * - ``m_axi_arlen``
     - out
     - TKD_AXI_LEN_W (8)
     - beats minus one, 0 to 3
   * - ``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 3, 2, 4, 3
     - as on the write channel
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - read data handshake
   * - ``m_axi_rid``
     - in
     - TKD_AXI_ID_W (4)
     - response ID
   * - ``m_axi_rdata``
     - in
     - TKD_AXI_DATA_W (128)
     - read data
   * - ``m_axi_rresp``
     - in
     - 2
     - read response
   * - ``m_axi_rlast``
     - in
     - 1
     - last beat of a read burst

AXI4 signals not listed (``AxLOCK``, ``AxQOS``, ``AxREGION``, user signals)
are not present and take their default values in the interconnect.

Port timing
-----------

Every output port is driven directly by a flip-flop, and there is no
combinational path from an input port to an output port. Each input reaches
its first flip-flop through at most a small mux (the skid buffer of a
channel). The layout constrains the ports with these delays, given as
fractions of the 2.22 ns period and measured from the rising edge of ``clk``
outside the block.

.. list-table::
   :header-rows: 1
   :widths: 26 10 10 10 10 34

   * - Ports
     - Input max
     - Input min
     - Output max
     - Output min
     - Reason
   * - ``adc_tvalid``, ``adc_tdata``
     - 0.40
     - 0.05
     - 
     - 
     - driven by the registered ADC interface next to the block, so only wire
       delay precedes the port
   * - ``s_axil_*`` inputs and outputs
     - 0.60
     - 0.05
     - 0.60
     - 0.00
     - the interconnect may decode and mux its outputs and needs most of a
       cycle behind our registered outputs
   * - ``m_axi_*`` inputs and outputs
     - 0.60
     - 0.05
     - 0.60
     - 0.00
     - as the register port, the interconnect arbitrates in the same cycle
   * - ``irq``
     - 
     - 
     - 0.50
     - 0.00
     - registered, and the interrupt controller synchronizes it
   * - ``rst_n``
     - 0.50
     - 0.05
     - 
     - 
     - asynchronous, it reaches only the synchronizer, whose output is timed
       as an internal path

The minimum input delay of 0.05 (0.11 ns) stands for the shortest clock to
output delay of a driving flip-flop. The minimum output delay of zero asks for
hold margin against a receiver clocked by the same edge.

ADC stream
----------

A beat is taken in every cycle in which ``adc_tvalid`` is high, and cycles
with ``adc_tvalid`` low are skipped by every unit. There is no backpressure
and no beat is ever dropped while the block is out of reset. Beats presented
during reset are ignored. The ADC beat index counts valid beats from the
release of reset, starting at 0. It is readable as ``TIME_LO`` and
``TIME_HI`` and is the time base of every timestamp.

Register port
-------------

The register port is an AXI4-Lite slave with 16-bit byte addresses and 32-bit
data. Accesses are whole words, and address bits 1:0 are ignored. The slave
has at most one write and one read in progress.

* Write. The address and the data channel are accepted independently, in any
  order. The write is applied in the cycle after both have been accepted, and
  ``s_axil_bvalid`` rises in the cycle after that. No new address or data is
  accepted until the response has been taken.
* Read. The register is sampled in the cycle after the address is accepted,
  and ``s_axil_rvalid`` rises two cycles after the sample cycle, three cycles
  after the address handshake. No new read address is accepted until the
  data has been taken.
* An access to an unmapped address (pages 9 to 15, and every offset of pages
  0 to 8 that is not listed below) changes nothing and is answered with
  SLVERR, a read returning zero.
* A write whose ``s_axil_wstrb`` is not all ones changes nothing and is
  answered with SLVERR. A write that the rules below refuse (a busy decision
  tree bank, a ring register of an enabled ring) is also answered with
  SLVERR. Every other write is answered with OKAY, including writes to
  read-only registers and reserved bits, which change nothing.
* Every read of a mapped address is answered with OKAY. Write-only registers
  read as zero.

Register map
------------

Address bits 15:12 select a page. Page 0 holds the global registers. Page
``1 + l`` holds the registers of lane l, so lane l starts at
``0x1000 + l x 0x1000``.

The access types are:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Access
     - Meaning
   * - RO
     - read only, writes are ignored
   * - RW
     - read and write, reads return the last value written
   * - W1C
     - set by hardware, a write of 1 clears the bit, a write of 0 has no effect
   * - W1S
     - a write of 1 sets the bit and starts an action, hardware clears the bit
       when the action is complete, a write of 0 has no effect
   * - WO
     - write only, reads return 0

Reserved bits read as zero and ignore writes. Fields marked "latched" are
taken by a unit at the point named in their description, so a write affects
the lane or the next period only from that point.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 16 8 8 12 30

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - VALUE
     - 31:0
     - RO
     - 0x544B4430
     - block identifier, "TKD0" in ASCII
   * - 0x004
     - VERSION
     - MINOR
     - 7:0
     - RO
     - 0x00
     - minor version
   * -
     -
     - MAJOR
     - 15:8
     - RO
     - 0x01
     - major version
   * - 0x008
     - CONFIG
     - LANES
     - 3:0
     - RO
     - 8
     - number of lanes
   * -
     -
     - SLOTS
     - 14:8
     - RO
     - 64
     - calendar slots
   * -
     -
     - DETECTIONS
     - 20:16
     - RO
     - 16
     - detection table entries
   * -
     -
     - NODES
     - 29:24
     - RO
     - 32
     - decision tree nodes per bank
   * - 0x010
     - TIME_LO
     - VALUE
     - 31:0
     - RO
     - 0
     - ADC beat index, bits 31:0. A read also copies bits 63:32 into TIME_HI.
   * - 0x014
     - TIME_HI
     - VALUE
     - 31:0
     - RO
     - 0
     - bits 63:32 as copied by the last read of TIME_LO
   * - 0x020
     - INT_STATUS
     - LANE
     - 7:0
     - RO
     - 0
     - bit l is set while lane l has an event bit set whose enable bit is set
   * -
     -
     - PSD
     - 8
     - W1C
     - 0
     - a new detection table was published
   * - 0x024
     - INT_ENABLE
     - LANE
     - 7:0
     - RW
     - 0
     - interrupt enable per lane summary bit
   * -
     -
     - PSD
     - 8
     - RW
     - 0
     - interrupt enable of INT_STATUS.PSD
   * - 0x040
     - PSD_CTRL
     - ENABLE
     - 0
     - RW
     - 0
     - spectrum averaging and detection on, latched at every FFT frame start
   * -
     -
     - FCODE
     - 6:4
     - RW
     - 3
     - frames per averaging period are 2 << FCODE (2 to 256), latched at the
       start of a period
   * - 0x044
     - PSD_THRESHOLD
     - ON
     - 9:0
     - RW
     - 0x080
     - on threshold above the floor, unsigned Q4.6 log2 (0x080 is 2 octaves,
       about 6 dB), latched at the start of a detection pass
   * -
     -
     - OFF
     - 25:16
     - RW
     - 0x040
     - off threshold above the floor, unsigned Q4.6 log2, latched as ON
   * - 0x048
     - PSD_SHAPE
     - DIP
     - 9:0
     - RW
     - 0x040
     - dip depth that splits two adjacent carriers, unsigned Q4.6 log2,
       latched as ON
   * -
     -
     - MIN_WIDTH
     - 28:16
     - RW
     - 4
     - minimum carrier width in bins, latched as ON
   * - 0x04C
     - PSD_FLOOR
     - VALUE
     - 11:0
     - RO
     - 0
     - noise floor of the published table, unsigned Q6.6 log2 per frame
   * -
     -
     - VALID
     - 16
     - RO
     - 0
     - a table has been published since reset
   * - 0x050
     - DET_STATUS
     - COUNT
     - 4:0
     - RO
     - 0
     - valid entries in the published table (0 to 16)
   * -
     -
     - OVERFLOW
     - 8
     - RO
     - 0
     - the last pass found more carriers than the table holds
   * -
     -
     - PUBLISH
     - 31:16
     - RO
     - 0
     - count of tables published since reset, modulo 2^16
   * - 0x080
     - SCH_CYC_QUANTUM
     - VALUE
     - 23:0
     - RW
     - 16384
     - DRR base quantum of the cyclic unit in engine cycles
   * - 0x084
     - SCH_CUM_QUANTUM
     - VALUE
     - 15:0
     - RW
     - 512
     - DRR base quantum of the cumulant unit in engine cycles
   * - 0x088
     - SCH_CYC_BUDGET
     - VALUE
     - 23:0
     - RW
     - 16384
     - cycle budget of one cyclic job
   * - 0x08C
     - SCH_CUM_BUDGET
     - VALUE
     - 11:0
     - RW
     - 512
     - cycle budget of one cumulant job
   * - 0x090
     - SCH_BACKOFF
     - BASE
     - 23:0
     - RW
     - 65536
     - retry backoff after the first failure, in cycles
   * -
     -
     - CAP
     - 27:24
     - RW
     - 4
     - the backoff doubles per consecutive failure at most CAP times
   * - 0x094
     - SCH_ANCHOR
     - SPACING
     - 15:0
     - RW
     - 1024
     - fixed part of the anchor distance, in cycles
   * - 0x098
     - SCH_RETRY
     - PERIOD
     - 27:0
     - RW
     - 0x100000
     - common retry period in cycles, divided by the lane weight
   * - 0x09C
     - SCH_HANDOVER
     - THRESHOLD
     - 11:0
     - RW
     - 32
     - backlog in lane samples above which a lane is in replay
   * - 0x0A0
     - SCH_MAX_BURST
     - LENGTH
     - 15:0
     - RW
     - 256
     - maximum burst length in units of 1,024 lane samples, 0 sets no
       maximum
   * - 0x0A4
     - SCH_SETTLE
     - COUNT
     - 15:0
     - RW
     - 3072
     - symbols from the anchor to the first symbol of the acquisition block
   * - 0x0A8
     - CYC_THRESHOLD
     - RATE
     - 15:0
     - RW
     - 0x00EA
     - line quality below which the rate is unknown, Q.6 log2 (0x00EA is
       about 11 dB), latched at each cyclic job start. RATE + 54 is the
       confirm level of the job's result (Acquisition outcome)
   * -
     -
     - HINT
     - 31:16
     - RW
     - 0x012A
     - line quality for the PSK order hint, Q.6 log2, latched as RATE
   * - 0x0B0
     - CAR_LOOP
     - KPC
     - 15:0
     - RW
     - 556
     - phase loop proportional gain, latched by a lane at each boundary
   * -
     -
     - KIC
     - 31:16
     - RW
     - 59
     - phase loop integral gain, latched as KPC
   * - 0x0B4
     - CAR_STEP
     - CMA_SHIFT
     - 4:0
     - RW
     - 12
     - CMA step shift, latched as KPC
   * -
     -
     - LMS_SHIFT
     - 12:8
     - RW
     - 10
     - LMS step shift, latched as KPC
   * - 0x0B8
     - LLR_MONITOR
     - ERR_TH
     - 7:0
     - RW
     - 0x20
     - quality monitor error threshold Te, unsigned U4.4, latched by a lane at
       each boundary
   * -
     -
     - SNR_LOW
     - 31:16
     - RW
     - 0x0600
     - records with an SNR below this value (signed Q8.8 dB) have SNR_LOW set
   * - 0x0BC
     - LLR_KAPPA
     - K16
     - 15:0
     - RW
     - 0x53D3
     - M2M4 constant round(2^14 / (2 - kappa)) for 16APSK, where kappa is the
       mean r^4 of the programmed rings
   * -
     -
     - K32
     - 31:16
     - RW
     - 0x6D14
     - the same constant for 32APSK
   * - 0x0C0
     - TREE_CTRL
     - SELECT
     - 0
     - RW
     - 0
     - decision tree bank that a lane latches at the start of its next block
   * -
     -
     - BUSY
     - 9:8
     - RO
     - 1
     - bit b is set while bank b is selected or latched by any lane (bank 0
       is selected after reset)
   * - 0x200
     - TREE_NODE
     - 
     - 
     - RW
     - 0xBEF00000
     - 2 banks of 32 nodes, node n of bank b at ``0x200 + 0x80 b + 4 n``
   * - 0x400
     - DET_CENTRE, DET_BANDWIDTH, DET_POWER, DET_FLAGS
     - 
     - 
     - RO
     - 0
     - 16 detection entries, entry e at ``0x400 + 0x10 e``

The scheduler settings are used as described on the tkd_sch page. SCH_*
registers and TREE_CTRL.SELECT take effect for a lane only at the points
given there, all of them lane sample indices or lane boundaries.

Decision tree nodes
~~~~~~~~~~~~~~~~~~~

Each of the two banks holds 32 nodes. Evaluation starts at node 0 of the bank
the lane latched. A node compares one normalized cumulant feature with its
threshold and moves to its TRUE target when the feature is at or above the
threshold, to its FALSE target otherwise. A target with bit 5 set is a leaf,
and its bits 3:0 give the class (a class code, or 15 for reject). A target
with bit 5 clear names the next node in bits 4:0. The features, their
normalization and the walk limit are defined on the tkd_cum page. The reset
value makes both targets of every node the reject leaf, so a tree that has
not been programmed rejects every carrier.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Field
     - Bits
     - Access
     - Meaning
   * - THRESHOLD
     - 15:0
     - RW
     - threshold, signed Q4.12, in the unit of the features
   * - SELECT
     - 19:16
     - RW
     - feature: 0 C20, 1 C40, 2 C41, 3 C42, 4 C60, 5 C63, 6 C80, 7 noise to
       signal ratio, 8 the ratio 12 (-C42)^3 / C63^2, 9 L20, 10 L40 (C20
       and C40 from lagged pairs of symbols, which hold with a residual
       carrier offset), 11 to 15 the value 0
   * - FALSE
     - 25:20
     - RW
     - target when the feature is below the threshold
   * - TRUE
     - 31:26
     - RW
     - target when the feature is at or above the threshold

A write to a node of a bank whose TREE_CTRL.BUSY bit is set changes nothing
and is answered with SLVERR. Software therefore writes the bank that is not
selected, waits until its BUSY bit is clear, and then moves SELECT to it.

Detection table
~~~~~~~~~~~~~~~

The table is the one tkd_psd published last. All sixteen entries,
DET_STATUS.COUNT and DET_STATUS.OVERFLOW change together in one cycle, and
PUBLISH counts up one cycle later. A reader that reads PUBLISH before and
after the entries and sees the same value has a consistent table.

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 8 56

   * - Offset
     - Register
     - Field
     - Bits
     - Meaning
   * - +0x0
     - DET_CENTRE
     - VALUE
     - 11:0
     - centre bin, a signed frequency in units of fs/4096 (109.9 kHz)
   * - +0x4
     - DET_BANDWIDTH
     - VALUE
     - 12:0
     - occupied bandwidth in bins (1 to 4096), less the spreading of the
       analysis window as given on the tkd_psd page
   * - +0x8
     - DET_POWER
     - VALUE
     - 11:0
     - in-band power, unsigned Q6.6 log2 per frame
   * - +0xC
     - DET_FLAGS
     - VALID
     - 0
     - entry is below DET_STATUS.COUNT
   * -
     -
     - CLAIMED
     - 1
     - an enabled lane in auto mode is tuned to this entry
   * -
     -
     - LANE
     - 6:4
     - the lane that claims it (the lowest one if several do)

An entry is claimed by lane l when lane l is enabled in auto mode and its
tuned centre bin lies within the entry, that is within half the entry's
bandwidth of its centre, rounded down.

Lane registers
~~~~~~~~~~~~~~

The shadow bank is written by software and has no effect until it is
committed. The active bank at offset +0x40 is a read-only copy of the bank in
force, and changes in the cycle in which a commit is taken. Offsets are
relative to the lane's page.

.. list-table::
   :header-rows: 1
   :widths: 8 12 12 8 8 12 40

   * - Offset
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - MODE
     - ENABLE
     - 0
     - RW
     - 0
     - lane enabled
   * -
     -
     - AUTO
     - 1
     - RW
     - 0
     - 1 claims the strongest unclaimed detection, 0 uses CENTRE and BANDWIDTH
   * -
     -
     - CLEN
     - 5:4
     - RW
     - 0
     - capture length C = 2048 << CLEN, 3 is refused
   * - 0x004
     - CENTRE
     - VALUE
     - 31:0
     - RW
     - 0
     - fixed mode NCO word, carrier frequency in units of fs/2^32, signed
   * - 0x008
     - BANDWIDTH
     - VALUE
     - 12:0
     - RW
     - 0
     - fixed mode occupied bandwidth in bins of fs/4096
   * - 0x00C
     - RING
     - BASE
     - 4:0
     - RW
     - 0
     - capture ring base in units of 1,024 samples
   * -
     -
     - QUOTA
     - 13:8
     - RW
     - 0
     - capture ring size in units of 1,024 samples
   * - 0x010
     - WEIGHT
     - LANE
     - 3:0
     - RW
     - 1
     - analysis weight, 1 to 15
   * -
     -
     - DMA
     - 11:8
     - RW
     - 1
     - AXI write weight, 1 to 15
   * - 0x014
     - BLOCK
     - NCODE
     - 1:0
     - RW
     - 0
     - cumulant block length N = 1024 << NCODE symbols. A lane whose
       carrier can be 16QAM or 64QAM needs 2 or more, and 3 to tell the two
       apart with the margin of the tkd_cum page (16QAM against 64QAM). The reset
       value suits the PSK and APSK classes
   * - 0x018
     - GAIN
     - VALUE
     - 15:0
     - RW
     - 0x0100
     - lane gain, unsigned with 8 fraction bits (0x0100 is unity). In auto
       mode the level relative to the design level (Lane gain)
   * - 0x01C
     - LLR_SCALE
     - VALUE
     - 7:0
     - RW
     - 0x10
     - LLR gain g = VALUE / 16, unsigned U4.4
   * - 0x020
     - APSK16
     - R1
     - 15:0
     - RW
     - 0x196A
     - 16APSK inner ring radius, Q2.14 at unit mean energy
   * -
     -
     - R2
     - 31:16
     - RW
     - 0x486E
     - 16APSK outer ring radius
   * - 0x024
     - APSK32_A
     - R1
     - 15:0
     - RW
     - 0x0F81
     - 32APSK inner ring radius, Q2.14
   * -
     -
     - R2
     - 31:16
     - RW
     - 0x2C09
     - 32APSK middle ring radius
   * - 0x028
     - APSK32_B
     - R3
     - 15:0
     - RW
     - 0x51B7
     - 32APSK outer ring radius
   * - 0x040 to 0x068
     - active bank
     - 
     - 
     - RO
     - as above
     - the bank in force, same layout as 0x000 to 0x028
   * - 0x080
     - CTRL
     - COMMIT
     - 0
     - W1S
     - 0
     - request a commit of the shadow bank, reads 1 while a commit of the
       lane is pending
   * -
     -
     - RESET
     - 1
     - W1S
     - 0
     - start a lane soft reset, reads 1 until the lane has left reset
   * - 0x084
     - STATUS
     - STATE
     - 3:0
     - RO
     - 0
     - lane state, codes below
   * -
     -
     - CLASS
     - 7:4
     - RO
     - 0
     - class in force, codes below
   * -
     -
     - LOCK
     - 8
     - RO
     - 0
     - a class is committed and LLRs are produced (states RUN and RECLASS)
   * -
     -
     - REPLAY
     - 9
     - RO
     - 0
     - the lane is in replay
   * -
     -
     - ADMITTED
     - 10
     - RO
     - 0
     - the lane holds calendar slots
   * -
     -
     - HINT
     - 13:12
     - RO
     - 0
     - PSK order hint of the cyclic result whose rate was taken, 0 until a
       rate is taken
   * -
     -
     - REFUSE
     - 19:16
     - RO
     - 0
     - reason of the last refused commit, codes below
   * -
     -
     - DCODE
     - 22:20
     - RO
     - 0
     - decimation in force, D = 4 << DCODE
   * -
     -
     - EPOCH
     - 27:24
     - RO
     - 0
     - lane epoch
   * -
     -
     - ANALYSIS
     - 30:28
     - RO
     - 0
     - outcome of the lane's last cyclic result, codes below
   * - 0x088
     - RATE
     - VALUE
     - 31:0
     - RO
     - 0
     - symbol rate in force, Rs/(fs/D) x 2^32, 0 from a tuning until a
       rate is taken
   * - 0x08C
     - OFFSET
     - VALUE
     - 31:0
     - RO
     - 0
     - carrier offset removed by the front rotator, cycles per lane sample x
       2^32, signed, 0 from a tuning until a rate is taken
   * - 0x090
     - SNR
     - VALUE
     - 15:0
     - RO
     - 0
     - SNR estimate of the last closed burst, signed Q8.8 dB
   * - 0x094
     - EVENT
     - LOCK
     - 0
     - W1C
     - 0
     - the lane committed its first class after acquisition
   * -
     -
     - RESTART
     - 1
     - W1C
     - 0
     - the lane restarted acquisition
   * -
     -
     - CLASS
     - 2
     - W1C
     - 0
     - a class decision was committed
   * -
     -
     - REFUSED
     - 3
     - W1C
     - 0
     - a commit request was refused
   * -
     -
     - OVERFLOW
     - 4
     - W1C
     - 0
     - the capture ring overflowed
   * -
     -
     - ERROR
     - 5
     - W1C
     - 0
     - an AXI error response was received for the lane
   * -
     -
     - DESC
     - 6
     - W1C
     - 0
     - a data descriptor was completed
   * -
     -
     - RECORD
     - 7
     - W1C
     - 0
     - a record descriptor was completed
   * -
     -
     - DROP
     - 8
     - W1C
     - 0
     - the output FIFO dropped an LLR group
   * -
     -
     - RECLASS
     - 9
     - W1C
     - 0
     - tkd_sch placed a reclassification block for a request of the
       quality monitor. A request that comes while the lane's stream is
       ending places none and sets no event, although the burst's record
       shows RECLASS.
   * -
     -
     - EXPIRED
     - 10
     - W1C
     - 0
     - a wait of the lane on another unit expired (CNT_EXPIRE)
   * -
     -
     - ADMISSION
     - 11
     - W1C
     - 0
     - the calendar refused the lane's admission request (CNT_REFUSE)
   * - 0x098
     - EVENT_ENABLE
     - MASK
     - 11:0
     - RW
     - 0
     - bit i enables EVENT bit i into INT_STATUS.LANE
   * - 0x0A0
     - CNT_OVERFLOW
     - VALUE
     - 31:0
     - RO
     - 0
     - ring overflows
   * - 0x0A4
     - CNT_DROP
     - VALUE
     - 31:0
     - RO
     - 0
     - dropped LLR groups of 64 LLRs
   * - 0x0A8
     - CNT_RETRY
     - VALUE
     - 31:0
     - RO
     - 0
     - failed acquisition attempts
   * - 0x0AC
     - CNT_REFUSE
     - VALUE
     - 31:0
     - RO
     - 0
     - refused admission attempts
   * - 0x0B0
     - CNT_ERROR
     - VALUE
     - 31:0
     - RO
     - 0
     - AXI error responses
   * - 0x0B4
     - CNT_EXPIRE
     - VALUE
     - 31:0
     - RO
     - 0
     - attempts ended by an expired wait
   * - 0x0C0
     - RING_BASE_LO
     - ADDR
     - 31:4
     - RW
     - 0
     - descriptor ring base, address bits 31:4
   * - 0x0C4
     - RING_BASE_HI
     - ADDR
     - 7:0
     - RW
     - 0
     - descriptor ring base, address bits 39:32
   * - 0x0C8
     - RING_CTRL
     - LOG2_SIZE
     - 3:0
     - RW
     - 0
     - the ring holds 2^LOG2_SIZE descriptors, 1 to 12
   * -
     -
     - ENABLE
     - 8
     - RW
     - 0
     - descriptor ring enabled
   * - 0x0CC
     - RING_HEAD
     - INDEX
     - 11:0
     - RO
     - 0
     - index of the next descriptor that hardware will complete
   * - 0x0D0
     - RING_TAIL
     - INDEX
     - 11:0
     - RW
     - 0
     - index one past the last descriptor given to hardware
   * - 0x0D4
     - RING_DOORBELL
     - ADD
     - 12:0
     - WO
     - 0
     - adds the value to RING_TAIL modulo the ring size

Counters count up by one per event, saturate at 0xFFFFFFFF and are cleared
only by reset (global or lane). An event bit is set in the cycle in which its
counter, if it has one, is incremented.

A lane that is refused admission waits in ADMIT and asks again after the next
change of the calendar, and each refusal sets EVENT.ADMISSION and counts in
CNT_REFUSE. Two waits of a lane on other units are bounded (tkd_sch page,
Bounded waits): the drain at the end of a stream, 2^22 cycles, and a capture
ring that tkd_cap refuses, 1,024 refusals. When either expires, the attempt
fails, EVENT.EXPIRED is set and CNT_EXPIRE counts it, as does CNT_RETRY. An
expired RING wait writes no record, because the attempt made no capture. A
drain that expires with a record still owed closes the burst in the
demodulator first, so the closing record is written with the symbols that had
arrived and no record fields of the old epoch are left waiting. The record
of an end boundary placed right after that burst is then written with ERROR
set and zero symbols.

Codes
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - STATE
     - Name
     - Meaning
   * - 0
     - OFF
     - not enabled, or out of a lane reset
   * - 1
     - TUNE
     - enabled in auto mode and waiting for an unclaimed detection, or
       enabled in fixed mode and waiting for PSD_FLOOR.VALID
   * - 2
     - CAPTURE
     - writing the C samples of the capture, or waiting for the confirming
       capture after a first rate below the confirm level
   * - 3
     - ANALYSE
     - waiting for the cyclic result
   * - 4
     - ADMIT
     - rate taken, waiting for calendar slots and then, with ADMITTED set,
       for the anchor
   * - 5
     - ACQUIRE
     - demodulating blind, accumulating the acquisition block
   * - 6
     - DECIDE
     - paused at the end of a block for the cumulant decision
   * - 7
     - RUN
     - producing LLRs
   * - 8
     - RECLASS
     - producing LLRs while a reclassification block accumulates
   * - 9
     - BACKOFF
     - waiting for the start of the next capture after a failure
   * - 10
     - DRAIN
     - waiting for the last burst to leave before the lane restarts
   * - 11
     - RESET
     - lane soft reset in progress

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - REFUSE
     - Name
     - Commit refused because
   * - 0
     - NONE
     - no commit has been refused since reset
   * - 1
     - QUOTA
     - QUOTA is below C/1024 + 2
   * - 2
     - RANGE
     - BASE + QUOTA exceeds 32, or CLEN is 3
   * - 3
     - OVERLAP
     - the ring overlaps a region held by another lane
   * - 4
     - WEIGHT
     - WEIGHT.LANE or WEIGHT.DMA is zero
   * - 5
     - BANDWIDTH
     - fixed mode with BANDWIDTH of zero or above 1,024 bins
   * - 6
     - RESET
     - the lane is in soft reset
   * - 7
     - RELEASE
     - the request moves or drops the ring while the previous ring of the
       lane is still being released

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - ANALYSIS
     - Name
     - Meaning
   * - 0
     - NONE
     - no cyclic result since the last tuning or lane reset
   * - 1
     - LOW_QUALITY
     - the rate line is below CYC_THRESHOLD.RATE, the rate is unknown
   * - 2
     - BANDWIDTH
     - the rate line lies outside the range the bandwidth allows, as with
       two merged carriers, or below 500 ksym/s
   * - 3
     - LOW_SPS
     - fewer than two lane samples per symbol
   * - 4
     - CANDIDATE
     - a first rate below the confirm level was found and a confirming
       capture follows
   * - 5
     - CONFIRMED
     - the first rate reached the confirm level, or the confirming capture
       gave the same rate, and RATE holds it
   * - 6
     - MISMATCH
     - the confirming capture gave another rate, the attempt failed
   * - 7
     - ABORT
     - the cyclic job was aborted or its result came after the anchor

The class codes are those of ``tkd_defs.vh``: 0 none, 1 BPSK, 2 QPSK, 3 8PSK,
4 16APSK, 5 32APSK, 6 16QAM, 7 64QAM and 15 reject. The hint codes are 0 none,
1 two-fold, 2 four-fold and 3 eight-fold symmetry.

Commits
~~~~~~~

A write of 1 to CTRL.COMMIT asks for the shadow bank to become active. The
request is checked in the cycle in which the write is applied. Every check
but RESET and RELEASE applies only when the shadow MODE.ENABLE is 1:

* C + 2,048 <= 1,024 x QUOTA, with C = 2048 << CLEN (the quota rule);
* BASE + QUOTA <= 32 and CLEN < 3;
* the region [BASE, BASE + QUOTA) overlaps no region held by another lane. A
  lane holds the ring of its active bank while that bank is enabled, the
  ring of a pending bank that is enabled, and an old ring until that ring
  has been released after the boundary that left it;
* both weights are non-zero;
* in fixed mode, BANDWIDTH is 1 to 1,024;
* the lane is not in soft reset;
* the request does not move or drop the lane's enabled ring while the
  lane's previous ring is still being released.

A refused request sets EVENT.REFUSED and STATUS.REFUSE in the cycle it is
checked and changes nothing else, so a commit that was already pending stays
pending and CTRL.COMMIT keeps reading 1. When several checks fail,
STATUS.REFUSE is RESET if the lane is in reset, and otherwise the lowest
failing code. A write to CTRL with both COMMIT and RESET set starts the lane
reset and refuses the commit with code RESET. An accepted request copies the
shadow bank into a pending bank, and the ring region of the pending bank is
held from that cycle on. A second accepted request before the first is taken
replaces the pending bank. A request accepted in the cycle in which the
earlier pending bank is taken is compared with that bank to decide whether
it retunes.

The pending bank is taken at the lane's next boundary (tkd_sch page). A
retuning commit of a lane with a demodulated stream (ACQUIRE, DECIDE, RUN or
RECLASS) ends the stream after lane sample w, the next lane sample to be
written when tkd_sch sees the commit one cycle after it is accepted. It is
taken at the lock of that end, and the closing record has FIRST_SEQ +
SAMPLE_COUNT = w + 1. The commit therefore never waits for the maximum burst
length or for a block end. The stream ends elsewhere in three cases:

* A lane in DECIDE is paused at its block end. It takes the commit one cycle
  after seeing it, and its stream ends at that block end.
* A boundary that tkd_sch has already placed lies at most 64 lane samples
  ahead of the writer. A block end at or after w + 1 ends the stream there.
  After a commit boundary at or after w + 1 the stream ends after the next
  lane sample to be written when that boundary is locked.
* When the demodulator has already read sample w from the ring, the stream
  ends after the next lane sample to be written when tkd_sch places the end
  again.

An AXI error of the lane ends the stream in the same way. When an AXI error
and a retuning commit end the same stream, in either order, the lane is
tuned to the new bank (or stops, for ENABLE 0) without a failed attempt, so
CNT_RETRY does not count it. The burst that they end has no record in memory
(Lane errors). A retuning commit that arrives while the lane drains after an overflow or an
AXI error is taken when the drain ends, and the lane is tuned again. A lane that is off,
tuning, capturing, analysing, waiting for admission or in backoff has no
demodulated stream, and takes the commit two cycles after it is accepted,
so a read sampled from the third cycle after the check shows the new active
bank and CTRL.COMMIT 0. A change of ENABLE, AUTO, CENTRE,
BANDWIDTH, GAIN, BASE or QUOTA retunes the lane, which restarts at
acquisition with a new epoch (with ENABLE 0 it stops). Every other change
keeps timing and carrier lock. CLEN applies from the next capture, NCODE
from the next block, the weights from the next scheduling decision, and
LLR_SCALE and the radii from the boundary.

Acquisition outcome
~~~~~~~~~~~~~~~~~~~

An acquisition attempt uses the rate of its first capture at once when the
line quality of the cyclic result reaches the confirm level, which is
CYC_THRESHOLD.RATE + 54 with the RATE value that the cyclic job latched (288
at the reset value, see the tkd_sch page, section Rate confirmation). A
weaker first rate is used only when a
confirming capture gives it again within a relative 4.9e-4, so such an
attempt analyses two captures. A first rate below the
confirm level never reaches RATE, OFFSET, HINT or a record. Software sees
the outcome of an attempt as follows:

* rate taken: STATUS.ANALYSIS is CONFIRMED, RATE and OFFSET hold the rate of
  the capture that gave it (the second one when there were two), STATE goes
  on to ADMIT, and the acquisition record carries the same RATE;
* failed before admission (an unknown rate, a mismatch, an abort or a late
  result): STATUS.ANALYSIS gives the cause, STATE is BACKOFF, CNT_RETRY
  counts the attempt, and one record of the failure is written (Records).
  EVENT.RESTART is set when the next attempt starts.

RATE keeps the rate taken through later failures of the same tuning, and
is cleared by a tuning and a lane reset.

The block measures symbol rates from 500 ksym/s to 50 Msym/s. tkd_cyc does
not search its rate line below 500 ksym/s at the lane's D, so a carrier
below that rate is reported with an unknown rate (BANDWIDTH or LOW_QUALITY)
A rate that is reported lies at most 1.5 bins of the 8,192-point lane
spectrum below 500 ksym/s (tkd_cyc page, section Search windows).

A detection that covers two adjacent carriers gives an unknown rate
(BANDWIDTH or LOW_QUALITY) or a MISMATCH in nearly every attempt. The lane
keeps its claim and retries with the growing backoff. Software that sees a
lane in BACKOFF with CNT_RETRY rising and ANALYSIS BANDWIDTH can tune two
lanes in fixed mode, one to each carrier. The record flag MERGED has another
meaning (records joined in the record store).

The floor of the published table sets the noise level of a lane's class
decisions and its SNR, and the lane latches it when it tunes. A lane in
fixed mode whose commit is taken while PSD_FLOOR.VALID is 0 and
PSD_CTRL.ENABLE is 1 therefore waits in TUNE and tunes in the first cycle in
which PSD_FLOOR.VALID is 1 or PSD_CTRL.ENABLE is 0. Commits taken while it
waits replace the bank as in TUNE of an auto lane. With PSD_CTRL.ENABLE at 0
the lane tunes at once with the floor in PSD_FLOOR (0 before the first
table), so its decisions have no noise correction and its SNR is reported
against that floor. PSD_FLOOR.VALID stays 1 once set, so later tunings do
not wait.

Lane gain
~~~~~~~~~

At a fixed gain the level of a carrier in the lane follows its power at the
ADC, so at equal spectral density a carrier of a few bins reaches the lane
about 20 dB below one of a few hundred bins, and the cyclic and cumulant
units lose it in their rounding. The design level of the lane is an RMS of
0.25 of full scale. A lane in auto mode is brought to it from the DET_POWER
value P of the entry it claims. tkd_ddc then uses the gain

.. code-block:: none

   k = floor((1893 - P) / 128)
   G = min(0xFFFF, GAIN << k)     for k >= 0
   G = GAIN >> -k                 for k < 0

GAIN is the level relative to the design level, so its reset value 0x0100
puts the carrier band at the design level within half an octave (3 dB).
The constant 1893 is 1829 + 64, where 1829 is the band power (Q6.6 log2 per
frame, tkd_psd page) of a carrier that reaches RMS 0.25 at unity gain, and
64 rounds k to the nearest octave. A lane in fixed mode uses GAIN as it is.
G is set at every tuning and held to the end of the tuning.

The active bank at 0x058 reads the GAIN value that software committed in
both modes, not G. Records carry no gain. Behind its matched filter, tkd_tim
measures the level of every lane at the start of each epoch and shifts it
by a power of two, from 2^-1 to 2^7, to within 3 dB of the design level. In
both modes a lane whose RMS at the filter output lies between 0.0014 and
0.71 of full scale is timed, equalized and decided at that level from
symbol 160 of the epoch, before its first acquisition block. A lane whose
shifted level lies below the design level pulls in its timing more slowly,
so with SCH_SETTLE.COUNT under its reset value it can report a lower SNR in
its first data bursts. The SNR and the class are ratios, and the noise
correction of tkd_cum uses G and the shift. Software can form G from the
entry that the lane claims (DET_FLAGS.LANE) and its DET_POWER in the table
of the tuning.

Interrupt
~~~~~~~~~

``irq`` is high in the cycle after any bit of INT_STATUS AND INT_ENABLE is
set, and low in the cycle after none is. INT_STATUS.LANE bit l is the OR over
the lane's EVENT AND EVENT_ENABLE bits. A write of 1 to an EVENT bit in the
same cycle as a new hardware set of that bit leaves the bit set, and the same
holds for INT_STATUS.PSD.

Memory port
-----------

The AXI4 master uses the lane number as ID on both the read and the write
channels, so IDs 0 to 7 are used and 8 to 15 never are. Every burst is INCR
with 16-byte beats, never crosses a 4 KB boundary, and carries only whole
beats (``m_axi_wstrb`` all ones).

* Writes carry LLR data (1 to 16 beats), records (3 beats, split into two
  bursts where the record buffer crosses a 4 KB boundary) and descriptor
  completions (1 beat). A write burst is issued only when all its data is
  held in the block, and ``m_axi_wvalid`` stays high from the first to the
  last beat. W beats follow the order of their addresses. At most 8 write
  bursts are outstanding in total.
* Reads fetch descriptors, 1 to 4 beats. At most one read is outstanding per
  lane and 8 in total.
* ``m_axi_bready`` and ``m_axi_rready`` are high in every cycle out of reset,
  so responses never wait on the block.

Responses may return in any order across IDs. For one ID the block relies on
the AXI rule that responses return in issue order, and matches each response
to the oldest outstanding request of that ID. A completion is written only
after every write into its buffer has received its response, so the block
never relies on ordering between different bursts for data to be visible.
A response of SLVERR or DECERR on any transaction of lane l is an error of
lane l (below). EXOKAY is taken as OKAY.

Descriptor rings
~~~~~~~~~~~~~~~~

Each lane has a ring of 2^LOG2_SIZE descriptors of 16 bytes at the 16-byte
aligned address RING_BASE. Descriptors from RING_HEAD up to RING_TAIL - 1
(modulo the size) belong to hardware, the others to software. The ring is
empty for hardware when RING_HEAD equals RING_TAIL, so software gives at most
size - 1 descriptors. Software writes a descriptor in memory, makes the
write visible, then advances RING_TAIL by writing it or by writing the
number of new descriptors to RING_DOORBELL.

While RING_CTRL.ENABLE is 1, a write to RING_BASE_LO or RING_BASE_HI, or a
write to RING_CTRL that changes LOG2_SIZE, changes nothing and is answered
with SLVERR. A write to RING_CTRL that keeps LOG2_SIZE may clear ENABLE.
Setting ENABLE clears RING_TAIL at the same clock edge, and RING_HEAD and the
lane's descriptor sequence number one cycle later. Clearing ENABLE stops the fetch of new descriptors. Descriptors
already fetched are used until the lane's output stops, and a lane whose ring
is disabled drops its data and keeps its records as with an empty ring.

Hardware fetches descriptors ahead, up to four per lane, reading from its
own fetch index up to the RING_TAIL value of the second cycle before the
read address is presented. Each fetched descriptor is completed in ring order.
RING_HEAD reads the new index from the second cycle after the B handshake of
the completion write, and EVENT.DESC or EVENT.RECORD is set at the same time.
Descriptors that were fetched but not used when a lane stops (an error or a
lane reset) are given back and fetched again later, so none is skipped.

.. list-table:: Descriptor as written by software
   :header-rows: 1
   :widths: 16 14 70

   * - Bits
     - Field
     - Meaning
   * - 39:0
     - ADDR
     - buffer address, 16-byte aligned
   * - 63:40
     - 
     - zero
   * - 87:64
     - LEN
     - buffer length in bytes, a multiple of 16, at least 48
   * - 127:88
     - 
     - zero

.. list-table:: Descriptor as completed by hardware
   :header-rows: 1
   :widths: 16 14 70

   * - Bits
     - Field
     - Meaning
   * - 39:0
     - ADDR
     - buffer address as fetched
   * - 40
     - DONE
     - always 1 in a completion
   * - 41
     - RECORD
     - the buffer holds a record, otherwise LLR data
   * - 42
     - LAST
     - the buffer holds the last data of its burst (data descriptors)
   * - 43
     - ERROR
     - a write into the buffer was answered with SLVERR or DECERR, or the
       buffer was the open one when an error or a lane reset stopped the
       lane (Lane errors), or it was a record descriptor too short for the
       record
   * - 44
     - TRUNCATED
     - LLR groups of this burst were dropped (on the LAST data descriptor and
       the record descriptor of the burst)
   * - 63:48
     - BURST
     - burst number of the record, or of the data in the buffer (for a merged
       record the BURST of the record). With ERROR it is the burst of the
       data or record part written into the buffer before the lane stopped,
       or of the lost record when the record descriptor was too short
   * - 87:64
     - BYTES
     - bytes of all write bursts issued into the buffer, whatever their
       response
   * - 127:96
     - SEQ
     - descriptor sequence number of the lane, 0 for the first completion
       after the ring is enabled

Buffers and bursts
~~~~~~~~~~~~~~~~~~

LLR data of a burst fills data buffers from their start in 16-byte beats.
A buffer is completed when it is full or when the last group of its burst
has been written, so a burst always starts in a new buffer. A buffer that
fills exactly with the last group of its burst is completed with LAST. The descriptor
after the burst's last data descriptor takes the burst's record. A burst
without data (an acquisition burst, or one whose groups were all dropped)
has only its record descriptor. A record descriptor whose LEN is below 48 is
completed with ERROR and BYTES 0, and the record is lost.

When the lane has no fetched descriptor, data waits in the lane's output
FIFO of 64 beats. A group of 64 LLRs enters the FIFO only when its three
beats fit. Otherwise the group and every later group of the burst are
dropped and counted in CNT_DROP, and the burst's record has TRUNCATED set.
Records wait in a record store of four entries per lane that never drops a
record, but may merge records (below).

LLR packing
~~~~~~~~~~~

LLRs leave in groups of 64 six-bit values in three 128-bit beats. LLR k of a
group (k = 0 to 63) occupies bits 6k + 5 to 6k of the 384-bit group word, and
bit j of the group word is bit j mod 128 of beat floor(j / 128). LLRs 21 and
42 therefore straddle two beats (bits 127:126 of beat 0 and 3:0 of beat 1,
bits 255:252 and 257:256). On the bus byte b of a beat is bits 8b + 7 to 8b.

Each LLR is a two's complement value from -31 to +31, positive when the bit
is more likely 0. The LLRs of one symbol are consecutive, the label bit b0
first, in the labelling of the tkd_car page. Symbols follow in order and a
symbol may straddle two groups. A class carries 1 (BPSK), 2 (QPSK), 3
(8PSK), 4 (16APSK, 16QAM), 5 (32APSK) or 6 (64QAM) LLRs per symbol. The last
group of a burst is padded with zero LLRs. The first LLR of a burst is LLR
0 of a new group.

Records
~~~~~~~

Every burst produces one record of 48 bytes (three beats) in a record
descriptor's buffer. Bit positions are in the 384-bit record word, numbered
as the group word above.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - TIMESTAMP
     - ADC beat index of the first lane sample of the burst
   * - 95:64
     - FIRST_SEQ
     - sequence number of the first lane sample of the burst
   * - 127:96
     - SAMPLE_COUNT
     - lane samples from FIRST_SEQ up to the last sample of the burst
       delivered to the demodulator
   * - 159:128
     - FIRST_SYMBOL
     - lane symbol index of the first symbol of the burst
   * - 191:160
     - SYMBOL_COUNT
     - symbols in the burst, dropped ones included
   * - 223:192
     - FIRST_DROP
     - groups written before the first dropped group, equal to the number of
       groups of the burst when none was dropped
   * - 255:224
     - DROP_COUNT
     - dropped groups
   * - 287:256
     - RATE
     - symbol rate, Rs/(fs/D) x 2^32
   * - 319:288
     - OFFSET
     - carrier offset removed by the front rotator, cycles per lane sample x
       2^32, signed
   * - 335:320
     - SNR
     - SNR estimate in force at the burst's last symbol, from the last
       1,024-symbol window whose result had taken effect, signed Q8.8 dB.
       Its accuracy is not specified.
   * - 351:336
     - BURST
     - burst number
   * - 359:352
     - BURST_COUNT
     - bursts covered by the record, 1 unless MERGED, saturating at 255
   * - 360
     - SNR_LOW
     - the SNR is below LLR_MONITOR.SNR_LOW
   * - 361
     - RECLASS
     - the quality monitor requested reclassification during the burst
   * - 362
     - SHORT
     - no window result had taken effect by the burst's last symbol, so the
       SNR comes from the class decision
   * - 367:364
     - EPOCH
     - lane epoch of the burst
   * - 371:368
     - CLASS
     - class of the burst
   * - 374:372
     - LANE
     - lane number
   * - 376
     - TRUNCATED
     - LLR groups were dropped
   * - 377
     - ERROR
     - the burst ended on an error
   * - 378
     - ACQUISITION
     - the burst is an acquisition burst and carries no LLRs
   * - 379
     - REJECT
     - the burst ended with a reject decision
   * - 380
     - MERGED
     - the record covers several bursts
   * - 383:381
     - DCODE
     - decimation of the burst, D = 4 << DCODE

Bits 363 and 375 are zero.

A burst cut by a ring overflow has ERROR set and ends at the last sample
delivered to the demodulator. When the ring overflows after tkd_cap has read
a commit boundary whose flagged sample the demodulator has not yet taken, the
burst up to that boundary is complete and its record has ERROR clear. The
samples from the boundary to the overflow end form the next burst, whose
record has ERROR set.

A failure before admission is recorded with ACQUISITION and ERROR set,
SAMPLE_COUNT, SYMBOL_COUNT, RATE, OFFSET and CLASS zero, and FIRST_SEQ the
start of the last capture of the attempt. No rate has been taken at that
point, so RATE and OFFSET are zero even when the lane holds a rate from an
earlier attempt of the same tuning.

A record store entry normally holds one burst and closes at the burst's end.
When a burst ends while only one entry of the lane's store is free, its
record goes into that entry and the entry stays open. The records of the
following bursts are merged into it. The open entry is closed as soon as
another entry of the store becomes free, which happens when a record has
been written, and the next burst takes a new entry. A merged record keeps TIMESTAMP, FIRST_SEQ, FIRST_SYMBOL and BURST of
its first burst, takes RATE, OFFSET, SNR, CLASS, DCODE and EPOCH of its last
burst, adds SAMPLE_COUNT, SYMBOL_COUNT, DROP_COUNT and BURST_COUNT, ORs the
flags, and sets MERGED. FIRST_DROP adds the groups of every merged burst up to its
first dropped group. The store therefore never overflows, and no burst ends
unrecorded.

Sequence numbers and timestamps
-------------------------------

* ADC beat index: 64 bits, counts valid ADC beats from reset, never wraps in
  practice.
* Lane sample sequence number: 32 bits, 0 for the first lane sample after
  each tuning, then one per lane sample, wrapping modulo 2^32. Lane sample n
  has the timestamp T0 + D n, where T0 is the ADC beat index of the lane's
  first input beat after tuning.
* Lane symbol index: 32 bits, 0 for the first symbol of each epoch,
  wrapping modulo 2^32.
* Burst number: 16 bits, 0 for the first burst of each epoch, then one per
  burst, wrapping modulo 2^16. Consecutive records of one epoch without
  MERGED have consecutive burst numbers.
* Descriptor sequence number: 32 bits per lane, one per completed descriptor.
* Epoch: 4 bits per lane, advanced at every tuning, acquisition restart and
  lane reset, never reset by a lane reset, shown in STATUS.EPOCH.

Within one epoch the bursts of a lane tile its sample stream. FIRST_SEQ of a
burst is FIRST_SEQ plus SAMPLE_COUNT of the previous burst, and FIRST_SYMBOL
likewise with SYMBOL_COUNT. The first burst of an epoch starts at the
capture start of its acquisition attempt, so the gap before it shows the
samples skipped between two attempts. The samples between the end of a
capture and its anchor are counted in SAMPLE_COUNT although they were never
stored.

Lane errors
-----------

An error response on a transaction of a lane's current stream stops new
bursts of that lane. EVENT.ERROR and CNT_ERROR show every error response
from the second cycle after its handshake. Every issued burst finishes and every response is accepted.
A buffer is closed once it is full, once the last group of its burst has
been written into it, or once its whole record has been written into it.
The open buffer is the one into which a write has been issued and which is
not closed. Closed buffers are completed normally, unless a write into the
buffer itself was answered with SLVERR or DECERR, in which case it is
completed with ERROR set. A full buffer whose burst end was not yet known
when the lane stopped is completed with LAST clear. The open buffer, if
any, is then completed with ERROR set. An ERROR completion has RECORD set
if the buffer was taken for a record, and LAST and TRUNCATED clear. The
lane ends its burst and restarts acquisition with a new epoch, as after a
failed attempt. The burst that the error ends has no record in memory, and
neither has a burst whose data write was answered with an error, because a
record is written only after every data write of the lane has its response.
An error response on a transaction of a stream that has already ended,
such as the last writes of a stream that a retune ended, answered after the
lane was tuned again, is counted, and a buffer that it wrote into is
completed with ERROR, but it neither stops the lane's output nor fails the lane's current attempt.
The rest of the ended stream is written as usual, including the record of
a burst whose data write was answered this way. A descriptor read answered
while the lane is stopped by an error belongs to that stop and does not
fail a second attempt. Other lanes are not affected.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Outcome
   * - Write of 1 to a W1C bit in the cycle in which hardware sets it
     - the bit stays set, the set wins
   * - Counter increment in the cycle in which a read samples it
     - the read returns the value before the increment
   * - Register read sampled in the cycle in which a write to it is applied
     - the read returns the value before the write
   * - Ring overflow after tkd_cap has read a commit boundary and before the
       demodulator has taken its flagged sample
     - two records, the burst up to the boundary with ERROR clear and the
       burst from it to the overflow end with ERROR set (Records). The case
       needs a lane that tkd_tim does not pop while its reader runs. In the
       assembled block tkd_tim pops every lane in its own slots and tkd_dma
       never holds back tkd_llr, so a ring overflows only while its lane is
       paused at a block end, when every flagged sample that tkd_cap has read
       has been popped, and the case does not arise there.
   * - Retuning commit while a boundary of the lane is pending in tkd_cap
     - the stream ends at a pending block end, or after the next lane sample
       to be written when a pending commit boundary is locked (Commits)
   * - Commit request applied in the cycle in which a boundary is locked
       (tkd_sch page)
     - a commit that was already pending is taken at this boundary. The new
       request is checked and, if accepted, is taken at the following
       boundary.
   * - Commit request during a lane soft reset
     - refused with code RESET
   * - CTRL.RESET write applied in the cycle in which tkd_sch takes the lane's
       pending commit
     - the reset wins, the take is ignored and the pending bank is dropped
   * - Event or counter pulse of a lane in the cycle in which its reset ends
     - the reset wins, EVENT and the counters read zero afterwards
   * - CTRL.RESET write applied in the cycle in which the lane's reset ends
     - the lane takes the values it has after a reset (active bank, EVENT,
       counters, REFUSE, ring regions) and a new lane reset starts at once
   * - Commit request applied in the cycle in which a take moves the lane's
       ring
     - the take starts a release, so a request that moves or drops the ring
       again is refused with RELEASE
   * - Commits of two lanes whose new rings overlap, applied in consecutive
       cycles
     - the first is accepted and holds its region, the second is refused with
       OVERLAP (only one write is applied per cycle)
   * - Two lanes ready to issue a write burst in the same cycle
     - weighted round robin by WEIGHT.DMA decides, the order between lanes
       is otherwise free
   * - Two lanes' descriptor fetches ready in the same cycle
     - round robin in lane order, one read address per cycle
   * - RING_TAIL or RING_DOORBELL written while a fetch is being issued
     - a write applied in cycle t is seen by read addresses presented from
       cycle t + 2 on. An earlier read uses the old RING_TAIL, and the new
       descriptors are fetched by a later read.
   * - Software writes a descriptor between RING_HEAD and RING_TAIL
     - not allowed, hardware may already hold the old contents
   * - Read address accepted in the same cycle as the later of a write's
       address and data
     - both proceed, and the read returns the value before the write
   * - Capture memory requests of several lanes in one cycle (tkd_cap)
     - one access per cycle, a write first (round robin over lanes), then a
       demodulator prefetch read (round robin), then the analysis read. The
       order changes no lane's output.
   * - AXI responses of different IDs
     - any order, each matched to its own lane
   * - Tree node write while the bank is busy
     - refused with SLVERR, the node is unchanged
   * - TREE_CTRL.SELECT written while a lane latches the bank
     - a lane latches the bank selected in the cycle in which tkd_sch places
       its block start, a write in that cycle counts from the next one

Reset
-----

Global reset
~~~~~~~~~~~~

``rst_n`` resets every control register of the block asynchronously.
Internally it is released through a two-flop synchronizer, so the logic
leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises. Call
the first cycle after that edge cycle 0.

* While in reset, including cycles up to and including cycle 0, the ready and
  valid outputs ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
  ``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
  ``m_axi_arvalid``, ``m_axi_bready`` and ``m_axi_rready`` are low, and
  ``irq`` is low. No port accepts a transfer.
* ADC beats are taken from cycle 0, and the first valid beat at or after
  cycle 0 has ADC beat index 0.
* The register port accepts its first address and data in cycle 1. A read
  accepted in cycle 1 returns the reset value of the register.
* Every register takes its reset value, every lane is OFF with epoch 0, the
  detection table is empty and the calendar holds no reservation.
* The AXI master issues nothing until software enables a lane and its ring.
  The interconnect and memory must be reset with the block, because
  transactions in flight when ``rst_n`` falls are abandoned.

Lane soft reset
~~~~~~~~~~~~~~~

A write of 1 to CTRL.RESET resets lane l alone. Within a few cycles of the
write:

* the lane's epoch advances, so every unit drops the lane's samples and
  results still in flight, and the running job of the lane is aborted;
* tkd_sch sends tkd_llr a close token for the lane, which flushes its packer
  and burst state whatever the epoch;
* the lane releases its calendar slots and its detection claim, tkd_cap
  stops the lane's ring, and tkd_ddc clears the lane. The ring region stays
  held for the overlap check of other lanes' commits until the lane has left
  reset;
* any pending commit is dropped, and CTRL.COMMIT reads 0;
* tkd_dma stops issuing new bursts of the lane and discards the lane's FIFO
  data and stored records.

Every burst of the lane already issued finishes and its response is
accepted. tkd_dma then completes the lane's descriptors as after an error
(Lane errors), the open one, if any, with ERROR set. The lane leaves reset
when nothing of it is outstanding at the AXI master and no job of it is
running. At that point CTRL.RESET reads 0 and
the lane is OFF with its active bank, STATUS (except EPOCH), EVENT and
counters at their reset values. The shadow bank, EVENT_ENABLE and the ring
registers keep their values. The lane's capture ring regions are free from
the cycle after the reset ends, and tkd_cap sends no release for them.
Other lanes and the shared AXI channels are not affected.

While the lane is in reset its commit requests are refused with code RESET,
and its registers can be read and its shadow bank written. The first cycle in
which CTRL.RESET reads 0 is the first cycle in which a commit of the lane is
accepted, and a read in that cycle returns the reset values above.
