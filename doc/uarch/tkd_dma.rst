tkd_dma
=======

tkd_dma moves each lane's LLRs and burst records into the lane's descriptor
ring through the shared AXI4 master. It holds an output FIFO and a record
store per lane, fetches descriptors ahead, forms write bursts only from data
it already holds, completes descriptors after their writes are answered, and
arbitrates between lanes by DMA weight. A lane that cannot write drops only
its own LLR data and counts it. The formats are those of the interface page.

Input stream
------------

Beats from tkd_llr (``llr_dma_beat``, ``TKD_LB_*`` fields) arrive at most one
per cycle without backpressure. A beat whose epoch differs from the lane's
demodulator epoch (``sch_dma_epoch``), or whose lane is in reset
(``reg_dma_lane_reset``), is discarded, both sampled in the cycle in which
the beat is at the port. tkd_sch changes ``sch_llr_epoch`` and
``sch_dma_epoch`` in the same cycle and tkd_llr drops tokens of another
epoch itself, so a beat of a new epoch never arrives before
``sch_dma_epoch`` shows that epoch. Data beats come in groups of three (BEAT 0, 1, 2). A record beat
carries the record token of tkd_llr and ends the burst's data.

Output FIFO and drops
---------------------

Each lane has a FIFO of 64 beats, held for all lanes in one 512 x 128
tkd_ram_1r1w (eight regions of 64 beats) with per-lane pointers in
flip-flops. A beat is free from the cycle after its W handshake. When BEAT 0 of a group arrives, the group is accepted only if
three beats are free. Otherwise the lane starts dropping. That group and every
later data group of the burst are discarded and counted (``dma_reg_drop`` per
group), until the record beat. The lane notes for the burst the groups
accepted before the first drop (FIRST_DROP) and the groups dropped
(DROP_COUNT), and TRUNCATED. At the record beat the lane also notes the total
count of groups it has accepted so far, the burst's end mark, which tells the
writer where the burst's data ends in the FIFO.

Records
-------

The record of a burst has two parts, the fields from tkd_sch
(``sch_dma_rec``) and the record token from tkd_llr. Two record beats of one
lane can arrive in consecutive cycles (bursts without data).
``sch_dma_rec`` is laid out by the ``TKD_DR_*`` localparams of
``rtl/include/tkd_dma_defs.vh``:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - TIME
     - TIMESTAMP of the record
   * - 95:64
     - FIRST_SEQ
     - first lane sample
   * - 127:96
     - SAMPLES
     - SAMPLE_COUNT
   * - 159:128
     - RATE
     - rate word
   * - 191:160
     - OFFSET
     - front rotator step
   * - 207:192
     - BURST
     - burst number
   * - 211:208
     - CLS
     - class
   * - 214:212
     - DCODE
     - decimation code
   * - 217:215
     - LANE
     - lane
   * - 221:218
     - EPOCH
     - epoch
   * - 222
     - TOKEN
     - a record token follows from tkd_llr
   * - 223, 224, 225
     - ACQ, REJECT, ERROR
     - record flags

The width is 226 bits (``TKD_DR_W``). The record word itself and the
descriptor formats are the ``TKD_REC_*``, ``TKD_DESC_*`` and ``TKD_CPL_*``
localparams of ``rtl/include/tkd_regmap.vh``.

Each lane has a fields FIFO and a token FIFO of four entries each. The two
parts are joined when lane, epoch and burst number match, or when the fields
have TOKEN clear. A token without fields of the same burst, or fields of an
older burst than the token, are a design error and are checked.

One join engine serves the lanes round robin. A record that takes a free
entry holds it for one cycle, and a merge holds it for four (read, wait,
merge and write), so a lane with a complete record is served within 33
cycles even while the seven other lanes merge.

The record token of a burst whose fields come first reaches tkd_dma at most
222 cycles after the fields (``TKD_DMA_JOIN_DELAY``). The bound follows from
the pipeline latencies. tkd_sch sends the fields three cycles after the lock
of the boundary at the earliest, one cycle to register the record in the lane
and two in its record stage. The lock is the cycle in which the flagged
sample enters tkd_tim. From there the sample's token takes 26 cycles through
tkd_tim and 27 through tkd_car. The record beat leaves tkd_llr 24 cycles
after the token when both of its queues are empty. The token can wait at
most 7 cycles in the input queue of eight entries, and the beat at most
three cycles for each of the at most 47 items ahead of it in the beat queue
(a group of three beats, or a record with its gap of up to two cycles).
This gives 26 + 27 + 24 + 7 + 3 x 47 - 3 = 222 cycles. A
drain that expires (tkd_sch page, Bounded waits) ends a burst whose token
never came, and it is outside the bound.

The producers must keep the records of each lane within a bucket of three
that drains one record every 256 cycles (``TKD_DMA_JOIN_DRAIN``). tkd_llr may
send three record beats of one lane back to back and after that one more per
256 cycles, and the same holds for the record fields from tkd_sch. Fields
wait in their FIFO for at most 222 cycles for their token and 33 cycles for
the join, 255 cycles in all, so the first of three records sent back to back
has left before the bucket admits a fourth. A lane therefore never has more
than three fields or three tokens waiting, and the FIFOs of four cannot
overflow. The fields of a boundary burst arrive before its token, and the
fields of a block end arrive after it while the lane is paused, so at most
one token waits for its fields. Bursts are much longer than 256 cycles in
operation, and a close right after a boundary gives two records back to
back. Assertions at the inputs check both buckets and both FIFO levels, and
the record path checker of the top-level bench checks the delay from the
fields to the token against the bound.

The record fields come from three sources:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Source
     - Fields
   * - ``sch_dma_rec``
     - TIMESTAMP, FIRST_SEQ, SAMPLE_COUNT, RATE, OFFSET, BURST, CLASS, LANE,
       EPOCH, DCODE, ERROR, ACQUISITION, REJECT
   * - record token
     - FIRST_SYMBOL, SYMBOL_COUNT, SNR, SNR_LOW, RECLASS, SHORT
   * - tkd_dma
     - FIRST_DROP, DROP_COUNT, TRUNCATED, MERGED, BURST_COUNT (1)

For a burst without a token the token fields are zero, FIRST_SYMBOL
included. Such a burst ends an attempt that failed before admission, so it
is the only burst of its epoch.

The joined record goes into the lane's record store, four entries of 384
bits per lane in one 32 x 384 tkd_ram_1r1w. An entry is free from the cycle
after the W handshake of the last beat of its record burst. An entry is
closed (ready to write) or open, and an open entry is closed as soon as
another entry is free. When a record is joined:

1. If an entry is open and no other entry is free, the record is merged into
   the open entry.
2. Otherwise the record takes a free entry, which stays open if no entry is
   free any more, and is closed otherwise.

Merging keeps TIMESTAMP, FIRST_SEQ, FIRST_SYMBOL and BURST of the entry,
takes RATE, OFFSET, SNR, CLASS, DCODE and EPOCH of the new record, adds
SAMPLE_COUNT, SYMBOL_COUNT, DROP_COUNT and BURST_COUNT (which saturates at
255), adds FIRST_DROP while the entry has no dropped group, ORs the flags,
sets MERGED and takes the new end mark. The additions are 32 bits, split over
two cycles. A record is either merged or finds a free entry, so the store
never drops a record.

Without the merge, a ring that stays stalled would fill the store, because
the maximum burst length forces a boundary, and so a record, every SCH_MAX_BURST
samples.

Descriptors
-----------

Each lane keeps up to four fetched descriptors (address and length) in
flip-flops, and a fetch index, a completion index (``dma_reg_head``) and a
descriptor sequence number. While the ring is enabled and at most two
descriptors are held, the lane asks for a fetch of

.. code-block:: none

   k = min(4 - held, TAIL - fetch index, size - fetch index,
           beats to the next 4 KB boundary)

descriptors in one read of k beats. TAIL is taken from the cycle before the
read address is issued. One read is outstanding per lane, and lanes with a request are served
round robin, one read address per cycle. A read response with an error is a
lane error and the descriptors of that read are not used.

The oldest held descriptor is the lane's current buffer. Data fills it from
its start. It is completed when the writer reaches the burst's end mark
(LAST), or when it is full and the burst continues. A buffer that fills
exactly at the last beat written so far is completed only once the writer
knows which case holds, that is once the next data group of the burst or its
record beat has arrived, so LAST is set when the burst's data ends exactly at
the buffer end. The next descriptor after a burst's last data
buffer, or the current one if the burst wrote no data, takes the record.

The lane registers TAIL, the ring size mask decoded from LOG2_SIZE and the
page position of RING_BASE before they enter the fetch size, so TAIL is
sampled two cycles before the read address is presented, and a new size or
base applies from the second cycle after its write. Software changes
LOG2_SIZE and RING_BASE only while the ring is disabled, and the enabling
write clears RING_TAIL, so the first fetch of the enabled ring already uses
the new values. Software only advances TAIL, so an older TAIL can only
shorten a fetch. The descriptor sequence number steps in the cycle after the grant of its
completion write. The lane makes no request in the two cycles after a grant,
so the next completion word already carries the new number.

BURST of a data completion is taken when the first data burst is issued
into the buffer and does not change later. It is the burst of the data
being written, found in this order: the lane's oldest record entry, the
lane's record in the join engine, the oldest record token waiting for its
fields, and otherwise the burst the input side is filling (the last joined
BURST plus one, 0 in a new epoch). tkd_sch changes the epoch once the record
token has left tkd_llr, while the burst's last groups can still wait in the
FIFO, so the last data of a burst often finds its record in the join or its
token still waiting. A record descriptor takes the BURST of its record, also
when it is too short for the record. TRUNCATED is set on the LAST data
descriptor and on the record descriptor of a truncated burst.

Writes
------

A lane can issue one of three kinds of write burst:

* data: k beats from the FIFO, where k is at most 16, at most the rest of
  the buffer, at most the beats to the next 4 KB boundary and at most the
  beats to the burst's end mark. The burst is issued only when its k beats
  are all in the FIFO and either k = 16 or k reaches the buffer end, the
  4 KB boundary or the end mark;
* record: the three beats of the lane's oldest closed record entry, once the
  writer has reached the record's end mark, the record descriptor is held and
  every data write of the lane has its response. Where the three beats would cross a 4 KB boundary they go out as two
  bursts, split at the boundary, and the entry is free after the second;
* completion: one beat at RING_BASE + 16 x index, once every write into that
  buffer has its response. Completions are issued in ring order.

The three limits of a data burst (the rest of the buffer, the 4 KB boundary
and the end mark) are compared with each other in parallel, and the FIFO
compare and the next positions are formed for each limit and then selected,
so the size of the next burst takes one compare level, not a chain.

Lanes with a write ready are served by weighted round robin. In a round each
lane may issue up to WEIGHT.DMA bursts, and a lane without a ready burst
passes its turn. A burst's address and data are sent together, and its W
beats follow the previous burst's beats without interleaving. At most eight
write bursts are outstanding in total.

Responses
---------

``m_axi_bready`` and ``m_axi_rready`` are always high out of reset, and the
B and R channels are registered at the port. Each lane
keeps the outstanding bursts of each kind in issue order, and a response with
ID l is matched to lane l's oldest outstanding write or read, which AXI
guarantees for one ID. Responses of different lanes may come in any order.
``dma_reg_desc`` or ``dma_reg_record`` pulses in the cycle after the B
handshake of a completion, and the head index and the sequence number show
their new values from the second cycle after it, when the EVENT bit in
tkd_reg is also set.
``dma_reg_error`` pulses in the cycle after the handshake of an error
response.

Errors and lane reset
---------------------

A SLVERR or DECERR response on any transaction of lane l pulses
``dma_reg_error`` and ``dma_sch_error``. ``dma_sch_error_epoch`` gives the
epoch of the transaction with the pulse:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Transaction
     - Epoch
   * - data write
     - the epoch of the burst of the data, found in the same order as the
       BURST of a data completion
   * - record write
     - EPOCH of the record
   * - completion write
     - the epoch of the data or record part in the buffer, latched with its
       BURST
   * - descriptor read
     - ``sch_dma_epoch`` of the lane in the cycle of the response, or the
       epoch of the stopping state while the lane stops, because such a
       read was issued before the stop

An error whose epoch equals ``sch_dma_epoch`` in the cycle of the pulse
puts the lane in its stopping state. Because a record write waits for the
responses of the data writes before it, the record of a burst whose data
write is answered with such an error is still in the record store and is
discarded, so that burst has no record in memory.

An error of another epoch belongs to a stream that tkd_sch has already
ended, while the lane may already hold bursts of its next stream. It sets
the error flag of the held descriptor that the write went into, so that
buffer is completed with ERROR, but the lane does not stop and discards
nothing. The rest of the ended stream is written as usual, its record
included, so the ERROR completion of the data buffer, with the BURST of its
data, is what shows the loss.

The stopping state is also entered while ``reg_dma_lane_reset`` is high. In it the
lane issues no new data or record burst and no fetch, discards its FIFO
data, its join buffers and its record store, and discards incoming beats.
Every burst already issued finishes and every response is accepted. Buffers
already closed (full, LAST, or with their record written) are completed
normally, unless a write into the buffer was answered with SLVERR or
DECERR. Such a buffer is completed with ERROR, RECORD if it holds a record,
and LAST and TRUNCATED clear. A full buffer whose end mark had not come is
closed as well and is completed with LAST clear. Each held descriptor keeps an error flag,
which the error response of a write into it sets. The open buffer is the
held descriptor into which at least one burst (data, or a part of a record)
has been issued and which is not closed. When none is outstanding, the open
buffer, if any, is completed with ERROR, RECORD if it was taken for a
record, LAST and TRUNCATED clear, BURST of the data or record part issued into it (as
above) and BYTES counting every burst issued into it, and the lane waits
for that response. Descriptors held but not used are
given back, the fetch index returning to the head index. ``dma_sch_idle`` is
then high. After an error the lane leaves the stopping state when it is idle
and ``sch_dma_epoch`` differs from the epoch of the error that started it,
whichever comes last. After
a lane reset it leaves when the reset level falls. The shared channels are
never reset by a lane.

Modules
-------

=================== ===========================================================
Module              Contents
=================== ===========================================================
tkd_dma_input       FIFO pointers, group drops and end marks of every lane,
                    record tokens and fields into the join FIFOs
tkd_dma_join        join engine and merge of the record store
tkd_dma_lane        one per lane: write candidate and position, stopping
                    state
tkd_dma_slots       one per lane: held descriptors, their fill, close and
                    error flags, bytes and burst numbers
tkd_dma_fetch       one per lane: fetch size and request, descriptor reads
tkd_dma_store       one per lane: record store entries and burst numbers
tkd_dma_complete    one per lane: completion order, ring indices, outstanding
                    transactions and the completion word
tkd_dma_ring_addr   descriptor address, base + 16 x index with the carry into
                    the upper bits, used by tkd_dma_fetch and tkd_dma_complete
tkd_dma_write       weighted arbiter, AW and W channels
tkd_dma_read        AR channel
=================== ===========================================================

Synthesis
---------

The flow of ``make synth TOP=tkd_dma`` (stock synthesis, then timing of the
netlist at the slow corner before placement, ideal clock, no wires) gives:

=========================== =============================================
Result                      Value
=========================== =============================================
cells, cell area            145,269 cells (17 regfile macros), 23,635 um2
worst setup slack           480 ps at 2,222 ps
worst path                  ``reg_dma_lane_reset`` through the group drop
                            decision of tkd_dma_input into the 32-bit drop
                            count of the lane's burst
=========================== =============================================

No endpoint has less than 444 ps (a fifth of the period). The used and
left counts of the held descriptors are formed from the buffer in use
before the grant, so the grant only enables their load. Before TAIL, the size mask and the base page were registered, the
fetch size from the ring ports was the worst path (336 ps), and before the
sequence number stepped a cycle after its grant, the lane reset reached the
32-bit sequence count (387 ps). Placement, wires and clock skew are not
included, so the slack is an upper bound.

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
   * - ``llr_dma_valid``, ``llr_dma_beat``
     - in
     - 1, TKD_LB_W
     - beat stream from tkd_llr
   * - ``sch_dma_epoch``
     - in
     - TKD_LANES x TKD_EPOCH_W
     - demodulator epoch per lane
   * - ``sch_dma_rec_valid``, ``sch_dma_rec``
     - in
     - 1, record fields
     - lane, epoch, burst, TOKEN, timestamp, FIRST_SEQ, SAMPLE_COUNT, rate,
       offset, class, dcode, ACQUISITION, REJECT, ERROR
   * - ``dma_sch_idle``, ``dma_sch_error``
     - out
     - TKD_LANES each
     - nothing outstanding, error pulse
   * - ``dma_sch_error_epoch``
     - out
     - TKD_LANES x TKD_EPOCH_W
     - epoch of the transaction of the error pulse
   * - ``reg_dma_lane_reset``
     - in
     - TKD_LANES
     - lane soft reset level
   * - ``reg_dma_ring_*``
     - in
     - per lane
     - base, size, enable, tail, start pulse, DMA weight
   * - ``dma_reg_head``
     - out
     - TKD_LANES x 12
     - completion index
   * - ``dma_reg_desc``, ``dma_reg_record``, ``dma_reg_drop``, ``dma_reg_error``
     - out
     - TKD_LANES each
     - event pulses
   * - ``m_axi_*``
     - 
     - as the interface page
     - AXI4 master

Reset
-----

``rst_n`` clears every pointer, count, held descriptor, join buffer, entry
state and outstanding table, and holds the AXI valid and ready outputs low.
FIFO and record store contents are not reset.
