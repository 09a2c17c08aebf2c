DMA, descriptor ring and health monitor
=======================================

lrp_dma moves every result of the device through one 128-bit AXI4 master. It fetches
descriptors from a ring in memory, writes the 64 channel records of each point into the
buffer of a POINT descriptor, followed in DUMP mode by the 66 raw histograms, loads table
images named by TABLE descriptors into the shadow calibration table and angle images named by
ANGLE descriptors into the shadow angle table, and writes each descriptor back with its status.
A point with the Cartesian transform on (``cfg.xyz`` of its context) has long records of 128
bytes, which carry the coordinates of its echoes.

.. list-table:: Modules
   :header-rows: 1

   * - module
     - contents
   * - lrp_dma
     - context states and releases, halt and error clear, flush decision, status
   * - lrp_dma_ring
     - ring indices, claims, descriptor engine, table and angle loads, write-back queue
   * - lrp_dma_axi
     - AXI address, data and response channels, write response tracking
   * - lrp_dma_rec
     - record buffer and record assembly, short and long records
   * - lrp_dma_dump
     - histogram gathering, dump buffer and its ECC events, dump credit, dump bursts, mask block
       of a zoom point

lrp_health watches event rates, saturation, reference loss, overrun and stuck channels per point.

All state is reset synchronously by ``i_rst_n``. After the first reset edge the AXI master
drives ``o_awvalid``, ``o_wvalid``, ``o_arvalid`` and ``o_rready`` low and ``o_bready`` high,
so that ``o_bready`` is high from the first cycle out of reset. In the cycle before that edge
they still show their last value, so the top level gates them with the DMA's port enable, a
register that is low exactly while the DMA's reset is.

Descriptor ring
---------------

Descriptor ``i`` lies at ``{BASE[31:4], 4'b0} + 16 i`` for ``i`` in ``0 .. SIZE-1``.
Firmware owns ``DESC_HEAD``. The hardware owns ``DESC_TAIL`` and every descriptor from the
tail up to ``DESC_HEAD - 1``. Inside that range the DMA keeps a second index, the fetch
index ``NEXT``, which marks the oldest descriptor not yet taken up by a claim or a table
load. Descriptors between the tail and ``NEXT`` have been taken up and wait for their
write-back. All indices advance by one and wrap from ``SIZE - 1`` to 0, and an index at or
above a new, smaller ``SIZE`` counts on and wraps from 65,535 to 0. The ring counts as
empty for a claim when ``NEXT == DESC_HEAD`` or ``SIZE == 0``.

.. list-table:: Descriptor (16 bytes, little-endian words)
   :header-rows: 1

   * - word
     - bits
     - field
   * - w0
     - 31:0
     - buffer address
   * - w1
     - 31:0
     - buffer length in bytes
   * - w2
     - 3:0
     - type: 1 POINT, 2 TABLE, 3 ANGLE, any other value is a wrong type
   * - w2
     - 31:4
     - kept, written back as read
   * - w3
     - 0
     - DONE, written as 1
   * - w3
     - 3:1
     - code: 0 OK, 1 WRONG_TYPE, 2 SHORT, 3 MISALIGNED, 4 CAL_BUSY
   * - w3
     - 15:4
     - written as 0
   * - w3
     - 31:16
     - point number bits 15:0 for a descriptor taken up by a claim, 0 for a TABLE or ANGLE
       descriptor

The write-back is one 16-byte beat to the descriptor's own address carrying w0, w1 and w2
as they were read and the new w3.

Descriptor checks
~~~~~~~~~~~~~~~~~

Checks are made in the order of the table, and the first that fails gives the code.

.. list-table::
   :header-rows: 1

   * - taken up as
     - check
     - code
   * - POINT (claim)
     - type is not 1 (and not 2 or 3, see below)
     - WRONG_TYPE
   * - POINT
     - ``w0[5:0] != 0``
     - MISALIGNED
   * - POINT
     - ``w1 < R``, or ``w1 < R + 270336`` when ``cfg.dump`` of the claiming context is set, or
       ``w1 < R + 270464`` when ``cfg.dump`` and ``cfg.zoom`` are both set, with R = 4096, or
       8192 when ``cfg.xyz`` is set
     - SHORT
   * - TABLE
     - ``w0[3:0] != 0``
     - MISALIGNED
   * - TABLE
     - ``w1 < 4288``
     - SHORT
   * - TABLE
     - ``i_factory_active`` high in the cycle the descriptor is taken up
     - CAL_BUSY
   * - ANGLE
     - ``w0[3:0] != 0``
     - MISALIGNED
   * - ANGLE
     - ``w1 < 256``
     - SHORT

``i_factory_active`` is the value CAL_CTRL.FACTORY reads (a factory run requested or busy), from
``o_factory_reads`` of lrp_regs, so a table load can never replace the results of a run. A POINT descriptor with any code other than OK is written back with that code, and the point
that claimed it is dropped and counted. A TABLE descriptor that fails a check is written back
with its code and not executed. An ANGLE descriptor is executed during a factory run as at any
other time, because the run writes only the calibration table. A dump point needs R bytes of
records and 270,336 bytes of histograms (see Dump mode), and a zoom dump point 128 bytes more
for its mask block.

The minimum length of the claiming context is registered in the cycle the claim is taken, one
cycle before the claim's descriptor is checked at the earliest, so the context fields stay out
of the claim decision. The fields it reads are latched at the point start, long before the
claim.

Claims
------

The sequencer raises ``i_claim_req`` with the point's context in ``i_claim_ctx`` before the
first bin of the point's sweep issues, in every mode. A request is taken in any cycle in which
``i_claim_req`` is high, no claim is pending and ``o_claim_ack`` is low. The request may
therefore be a single-cycle pulse, or a level held up to and including the cycle of
``o_claim_ack``, but no longer. The answer is a one-cycle pulse of ``o_claim_ack``,
with ``o_claim_drop`` high in the same cycle when the point is dropped. The ack comes at
least two cycles after the request is taken.

A claim is answered in this order:

#. If the ring is halted, the point is dropped.
#. If the ring is empty, the point is dropped.
#. The descriptor at ``NEXT`` is fetched, unless the idle look-ahead (below) already holds it.
#. A TABLE or ANGLE descriptor is executed (Table loads, Angle table loads), or written back
   with its code when it fails its checks, ``NEXT`` advances and the claim goes back to step 1.
   A TABLE descriptor waits for the table clear first (Table clear hold).
#. A POINT descriptor that passes its checks is claimed: ``o_claim_ack`` without drop,
   ``NEXT`` advances, the point's records go to the buffer.
#. Any other descriptor is taken up with its error code, ``NEXT`` advances, the point is
   dropped.

A dropped point raises ``o_drop_inc`` and ``o_evt_drop`` for one cycle together with
``o_claim_ack``. Its items are discarded as they arrive and each of its channel records
still returns its record credit. Its context is released after the last item of channel 63.

Idle look-ahead
~~~~~~~~~~~~~~~

When no claim is pending, the ring is not halted or empty and the descriptor engine is idle,
the DMA fetches the descriptor at ``NEXT`` once. A TABLE or ANGLE descriptor is executed at
once, also while disarmed, a TABLE descriptor only once the table clear has ended. Any other
descriptor is kept in the DMA unused and serves the next claim without a second fetch. The kept
copy is forgotten when ``NEXT`` changes, at an accepted RING_FLUSH, when an error is cleared,
and when ``i_ring_write`` is high.

``i_ring_write`` is high in the cycle in which DMA_BASE or DMA_SIZE takes a written value, even
an unchanged one. In that cycle the engine starts no fetch and no evaluation, and an evaluation
under way ends without effect. A fetch under way is marked stale. Its R beat is taken from the
bus and dropped, and the engine then fetches the descriptor at ``NEXT`` again from the new base.
The register lock keeps the pulse away from table loads, pending claims and queued write-backs.

Table clear hold
~~~~~~~~~~~~~~~~

After reset the calibration unit clears both table copies, and ``i_tbl_clear_done`` is low until
the clear has ended (cycle 1,072). While it is low the engine does not decide on a TABLE
descriptor. The descriptor is fetched and kept at ``NEXT`` without any check, write-back or load
start, and a pending claim behind it waits. The engine takes it up in the first cycle in which
``i_tbl_clear_done`` is high and checks it as Descriptor checks gives, and a waiting claim then
continues. POINT and ANGLE descriptors are not held. A held TABLE descriptor keeps ``o_busy``
high. It does not refuse a RING_FLUSH, and like a look-ahead copy it is forgotten by the flush,
an error clear or ``i_ring_write``.

Table loads
-----------

A TABLE descriptor that passes its checks is executed by reading its 1,072-word image
(268 beats of 16 bytes) from ``w0`` upwards. Reads are INCR bursts of
``min(16, beats left, 256 - addr[11:4])`` beats, so no burst crosses a 4 KB boundary.
``o_tbl_load_start`` pulses once before the first word. Word ``j`` of a beat (bits
``32j+31 .. 32j``) is table word ``4 beat + j``. Words are written in ascending address order
0 to 1,071, one per cycle at most, as ``o_tbl_wr_valid`` with ``o_tbl_wr``.
``o_tbl_load_done`` pulses in the cycle after the last word, and the descriptor is then queued
for write-back with code OK. A load ended by an AXI error gives no ``o_tbl_load_done``, so the
incomplete shadow is never swapped in.

``o_tbl_busy`` is high from the cycle of ``o_tbl_load_start`` through the cycle of ``o_tbl_load_done``, or until
a halt abandons the load, and stays low during angle loads. lrp_seq starts no factory run at a point start while it is high, so a load that was
taken before the run's request ends before the run begins.

No image burst is requested while ``i_tbl_hold`` is high. lrp_cal raises it from the cycle after
``o_tbl_load_start`` until every coefficient snapshot queued or running at the load start has
ended, so the first word waits for them while the load start itself is not delayed. Holding the
read rather than the words keeps the R channel free, and the hold lasts at most four snapshots
(about 640 cycles).

Angle table loads
~~~~~~~~~~~~~~~~~

An ANGLE descriptor uses the read path of a table load. Its image of 64 words (16 beats) is
read from ``w0`` in bursts of the same rule, and word ``c`` is written to row ``c`` of the
shadow angle table as ``o_angle_wr_valid`` with ``o_angle_wr``, in ascending order and one per
cycle at most. The angle load does not wait for ``i_tbl_hold``, which only guards the
calibration snapshots, and it leaves ``o_tbl_busy`` low, so it never delays a factory run.

.. list-table:: Angle table port
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``o_angle_load_start``
     - out
     - 1
     - one-cycle pulse when an ANGLE descriptor is taken up, also when it fails its checks
   * - ``o_angle_wr_valid``
     - out
     - 1
     - row write
   * - ``o_angle_wr``
     - out
     - 38
     - row in ``addr`` (6 bits), word in ``data``
   * - ``o_angle_load_done``
     - out
     - 1
     - one-cycle pulse in the cycle of the write of row 63

The start pulse of a descriptor that fails its checks is followed by no write and no done pulse,
and lrp_xyz takes it as a load without words, which cancels a pending swap. The done pulse comes
with the last row, so SHADOW_READY is set in the cycle after the last row is written, as the
interface specification gives. A load ended by an AXI error gives no done pulse, so its shadow is
never swapped in. The descriptor is queued for write-back with code OK in the cycle after the
done pulse. Loads of both tables go through the one
descriptor engine in ring order, so they never overlap.

Records
-------

Items (``xyz_rec_t``) arrive from lrp_xyz one per cycle at most, in point order and within
a point in channel order 0 to 63, and are never stalled. An item is the ``coinc_rec_t`` item of
lrp_coinc in ``item`` with the point's scan angle, the table's swap count and the coordinates
of its echo. A channel is one item per kept echo, or one item without echo, and its last item has
``rec.last`` set. The merge holds four record
credits, and a channel takes one from its first item at the merge until its record leaves this
buffer, so the channels in lrp_coinc and the records here never exceed four together.
``o_rec_pop`` returns one credit per channel record after the record has left the record
buffer (the last data beat of its last burst was loaded into the W channel register, or it was
discarded). The record buffer holds ``COINC_SLOTS`` (4) records, each with room for the
coordinates of four echoes, so the four credits are covered with long records too. Items are registered on entry and join their record one cycle
after they arrive, so a record can be written at the earliest from the second cycle after its
last item.

A record is assembled from the items of one channel:

* ECHO_COUNT is the number of items with ``has_echo`` set, at most 4. Echo ``i`` is taken from
  the ``i``-th such item.
* FLAGS is the OR of the ``flags`` of every item of the channel, bits 14:0 with COINC_DROP in
  bit 14. Bit 15 (NO_ANGLE) is taken from the items in a long record and written as 0 in a
  record of 64 bytes. In a zoom point bit 13 (ZOOM_SHORT) is also set when ``zoom_short`` of
  the context is set.
* TIME of an echo is ``{pass, support, 7'b0, time16}`` when the item has ``coinc_on`` set and
  ``{11'b0, time16}`` otherwise, so the filter's marks reach memory only while the point's
  COINC_CFG.ENABLE is set.
* CHANNEL, BG, REF_MISSING and REF_DOUBLE are taken from the channel's last item.
  BG is ``bsum[21:6]``.
* POINT and TEMP are ``i_ctx[ctx].point`` and ``i_ctx[ctx].temp`` of the item's context,
  sampled at the last item.
* FINE_SHOTS is ``n_fine`` of the context in a zoom point and 0 otherwise. It is read together
  with ZOOM_SHORT as the record is written. Both are set at the point's close, long before its
  records, and the context stays in use until the point's write-back.

.. list-table:: Record (64 bytes, little-endian)
   :header-rows: 1

   * - bytes
     - field
   * - 0 .. 3
     - POINT
   * - 4 .. 5
     - FLAGS
   * - 6
     - CHANNEL
   * - 7
     - ECHO_COUNT in bits 2:0
   * - 8 .. 9
     - TEMP, 12 bits
   * - 10 .. 11
     - BG
   * - 12
     - REF_MISSING
   * - 13
     - REF_DOUBLE
   * - 14 .. 15
     - FINE_SHOTS
   * - 16 + 12 i .. 19 + 12 i
     - echo i RANGE (``range16``, signed)
   * - 20 + 12 i .. 23 + 12 i
     - echo i TIME (``time16`` in 20:0, support in 30:28 and pass in 31)
   * - 24 + 12 i .. 25 + 12 i
     - echo i SIGNAL
   * - 26 + 12 i .. 27 + 12 i
     - echo i WIDTH

Echo slots ``i >= ECHO_COUNT`` are written as 0. The record of channel ``c`` is written as one
4-beat INCR burst to ``w0 + 64 c``. Bytes ``16 k .. 16 k + 15`` form beat ``k``, byte 0 in
``o_wdata[7:0]``.

Long records
~~~~~~~~~~~~

A point whose context has ``cfg.xyz`` set writes every record as a long record of 128 bytes at
``w0 + 128 c``, in two 4-beat bursts: bytes 0 to 63 at ``w0 + 128 c``, as above, and bytes 64
to 127 at ``w0 + 128 c + 64``. The second half holds one coordinate slot of 16 bytes for each
echo slot, taken from the item of that echo.

.. list-table:: Coordinate slot i (bytes 64 + 16 i to 79 + 16 i)
   :header-rows: 1

   * - bytes
     - field
   * - 64 + 16 i .. 67 + 16 i
     - X, ``x`` of the item, signed
   * - 68 + 16 i .. 71 + 16 i
     - Y, ``y`` of the item, signed
   * - 72 + 16 i .. 75 + 16 i
     - Z, ``z`` of the item, signed
   * - 76 + 16 i .. 79 + 16 i
     - SCAN, ``alpha`` in 15:0, ``swaps`` in 23:16, NO_ANGLE of the item in 24, other bits 0

Slots ``i >= ECHO_COUNT`` are written as 0. Under NO_ANGLE X, Y, Z and the swap count are
written as 0 whatever the item holds. Both bursts are record bursts. The second takes its place
as a waiting record, so only a write-back can go between the two, and only its B response
completes the record for the point's write-back. A long record takes four more beats on W than
a record of 64 bytes, and the buffer slot is freed after its second burst.

The context bit ``cfg.xyz`` selects the record size, the buffer offsets and the size check, and
the item's ``xyz_on`` must equal it (an assertion of lrp_dma checks this). With ``cfg.xyz``
clear the records, their addresses and the order and timing of their bursts are those of a
point before the transform.

Write-back and completion
-------------------------

Every descriptor taken up gets a write-back entry, in ring order, in a queue of four. The
engine waits while the queue is full. An entry becomes ready:

* for a TABLE descriptor, when its load is done or its check failed;
* for a POINT descriptor with an error code, when it is taken up;
* for a claimed POINT descriptor without dump, at the B response of the record of channel 63
  (of its second burst for a long record), which is the last record of the point because write
  responses return in order;
* for a claimed dump point, at the later of that B response and the B response of its last
  dump burst (channel 63, bins 960 to 1,023).

Write-backs are issued one at a time from the head of the queue, and only while the ring is
not halted. After the B response of a write-back with OKAY, the next cycle shows
``o_evt_desc_done`` for one cycle and ``o_desc_tail`` advanced by one. For a POINT descriptor
that was claimed, the context is released as well (Context release).

Context release
~~~~~~~~~~~~~~~

``o_ctx_release`` pulses for one cycle with the context in ``o_release_ctx``. A release event
in cycle X makes its context pending from X+1, and releases are issued one per cycle, lowest
pending context first, so ``o_ctx_release`` pulses in X+2 at the earliest and lrp_regs frees the
context from X+3, as the specification gives ("Points and contexts"). The release events are:

* the B response of a claimed point's write-back, OKAY or error;
* the last item of channel 63 of a dropped or aborted point;
* the halt, for a claimed point whose items have all arrived but whose write-back was not
  issued.

AXI behaviour
-------------

.. list-table::
   :header-rows: 1

   * - transfer
     - channel
     - burst
   * - descriptor fetch
     - AR
     - 1 beat at the descriptor address
   * - table or angle image
     - AR
     - up to 16 beats, no 4 KB crossing
   * - record
     - AW/W
     - 4 beats at ``w0 + 64 c``, or 4 beats at ``w0 + 128 c`` and 4 at ``w0 + 128 c + 64`` for
       a long record
   * - write-back
     - AW/W
     - 1 beat at the descriptor address
   * - histogram dump
     - AW/W
     - 16 beats, or two bursts at a 4 KB boundary (Dump mode)
   * - mask block
     - AW/W
     - 8 beats at ``w0 + R + 270336``, or two bursts of 4 at a 4 KB boundary (Mask block)

AxID is 0, AxSIZE 4, AxBURST INCR, AxCACHE ``4'b0011``, AxPROT 0 and WSTRB all ones.
``o_awvalid``, ``o_wvalid`` and ``o_arvalid`` and their payloads come from registers. One read
burst is outstanding at most. Up to four write bursts are outstanding (address issued and B
response not yet received). A write burst's address and its data are sent in the same order,
and the data of one burst is sent before the data of the next. A burst is chosen only when
no burst data is being sent, in this order: a ready write-back, a waiting record, a dump
burst. The data of a dump burst may have gaps (``o_wvalid`` low) while its beats are read
from the dump buffer. ``o_bready`` is high at all
times out of reset. ``o_rready`` is high while a descriptor beat is awaited and, during a
table load, while the beat buffer holds no word that is still to be written.

Errors
------

A response of SLVERR or DECERR (``resp[1]`` set) on R or B halts the ring. The cycle after
the response shows ``o_halted`` high, ``o_err_addr`` with the start address of the failing
burst and a one-cycle ``o_evt_axi_err``. While halted a later error changes nothing. At the
halt:

* the descriptor in work is abandoned: a fetch, a table load or an angle load stops, the rest
  of a read burst is accepted and discarded;
* the write-back queue is emptied, so the failing descriptor and every later one is not
  written back and the tail stays where it is; a write-back already sent completes when its
  B response arrives, normally;
* every point claimed and not written back is aborted. Its remaining records are discarded,
  records waiting in the buffer are discarded, and its context is released as listed above.
  An aborted point is not counted in DROP_COUNT.

While halted, claims are answered with drop (counted), no descriptor is fetched and records
are discarded. ``i_err_clear`` (one cycle) requests the restart. The halt ends in the first
cycle where the request is pending, no write-back is in flight and no read burst is
outstanding. ``NEXT`` is then set to the tail, so the descriptor that failed is fetched
again. ``i_err_clear`` while not halted does nothing.

RING_FLUSH
----------

``i_flush_req`` (one cycle) is accepted when every condition below holds in that cycle, and
refused otherwise:

* ``i_running`` is low;
* no claim is pending and the descriptor engine is idle (no fetch, no look-ahead fetch, no
  table load);
* the write-back queue is empty and no write-back is in flight;
* no context is held by the DMA (claimed, dropped or aborted point whose items are not all
  through, or whose write-back is not done);
* the dump path is idle (no live dump point, no credited bin on its way, and no group, block,
  dump burst or beat held);
* no write is in flight on AXI (no AW or W beat is pending and every write burst issued has
  received its B response).

The cycle after the request shows ``o_flush_done`` with ``o_desc_tail`` and ``NEXT`` equal to
``i_desc_head``, or ``o_flush_refused``. A flush may be accepted while halted.

Without a halt the last two conditions follow from the ones before. A claimed point is written
back, and its context released, only after the B responses of its last record and its last dump
burst, when every beat has left the dump path, and a dropped dump point is never live. A halt,
however, releases a point whose items have all arrived at once, and an aborted point at its last
item, while the blocks held for the point may still be read out and discarded and the record and
dump bursts already issued still send their data and wait for their B responses. The flush waits
for the dump path and for these writes, so no buffer is handed back while histogram data for it
is still held or a write into it can still happen. An assertion at the end of lrp_dma checks that
a busy dump path with every context free holds only data of a point aborted by a halt.

Busy
----

``o_busy`` is high while a claim is pending, the descriptor engine is not idle, a TABLE
descriptor is held for the table clear, the write-back queue is not empty, a write-back is in
flight, a claimed point is not yet written back, the dump path holds data, credit or a live
point, or a write is in flight on AXI (RING_FLUSH). After a halt the dump path and the writes
already issued can keep ``o_busy`` high for a while after every context has been released.

Order at shared resources
-------------------------

.. list-table::
   :header-rows: 1

   * - resource
     - rule
   * - descriptor engine
     - a pending claim goes before the look-ahead; TABLE descriptors at ``NEXT`` run before
       the claim continues
   * - AW/W
     - a ready write-back goes before a waiting record, and a record before a dump burst; a
       discarded record or dump burst uses no bus cycle; the second burst of a long record is
       a waiting record, so a dump burst never goes between the two
   * - halt and other events in one cycle
     - the halt is applied after them (a point claimed in the halt cycle is aborted, an entry
       queued in that cycle is removed)
   * - ``o_rec_pop``
     - at most one per cycle, since one record leaves the buffer per cycle at most

Dump mode
---------

A point is a dump point when ``i_ctx[ctx].cfg.dump`` is set and its claim is taken without
drop. Its histograms are written after its records. Channel ``ch`` (0 to 65) occupies the
4,096 bytes at ``w0 + R + 4096 ch``, and bin ``b`` is the 32-bit word at offset ``4 b``, where
R is 4,096, or 8,192 for a point with long records. The offsets below are given for R = 4,096,
and a point with long records adds 4,096 to each. The DMA keeps a second buffer base per
context for the dump, ``w0`` or ``w0 + 4096``, set at the claim, so the burst generator and its
4 KB split rules are those of a point with short records (adding 4,096 leaves ``w0[11:0]``
unchanged).

.. list-table:: Dump word
   :header-rows: 1

   * - bits
     - field
   * - 9:0
     - count
   * - 15:10
     - 0
   * - 30:16
     - residual sum
   * - 31
     - ECC flag: the bin's ``i_sweep_ecc`` or ``i_ref_ecc`` flag, or an uncorrectable read of the
       word in the dump buffer

Gathering
~~~~~~~~~

The sweep presents the bins of slot ``s`` in order 0 to 1,023, channel ``8 s + l`` on lane
``l`` of ``i_sweep_data``, and channels 64 and 65 on ``i_ref_data`` with the bins of slot 0.
The DMA takes a bin from ``i_sweep`` only when the bin was credited (Dump credit). The four
bins ``4 k .. 4 k + 3`` of one lane form one 16-byte beat, bin ``4 k + j`` in word ``j``
(bytes ``4 j .. 4 j + 3``). Sixteen such groups, bins ``64 n .. 64 n + 63`` of a slot, form
block ``n`` of the slot. A block holds 16 beats for each of 10 lanes in slot 0 and of 8 lanes
in slots 1 to 7.

The DMA holds two groups of four bins in registers and two blocks in RAM. A complete group is
copied into the RAM at one lane per cycle. Once its last group is copied, a block is written
out, lane by lane in the order 0 to 7 and then 64, 65, each lane of block ``n`` of slot ``s``
as one burst of 16 beats at ``w0 + 4096 (ch + 1) + 256 n``. The RAM of a block is free for
the block after next when its last beat has been read towards the W channel.

Dump buffer
~~~~~~~~~~~

The RAM of the two blocks is the dump buffer, eight macros of 256 words of 25 data bits (the count
and residual sum of one bin), each behind the ECC wrapper of the ECC note. Half ``h`` holds one
block, and word ``j`` of its beats is kept in instance ``4 h + j`` of class DUMP, at word address
``16 l + k`` for beat ``k`` of lane ``l`` (lanes 8 and 9 carry channels 64 and 65).

The ECC flag of a bin does not fit into the 25 data bits, so each half keeps the four flags of a
beat beside it in flops behind the RAM wrapper, 128 words for lanes 0 to 7 and 32 words for lanes 8
and 9 (1,280 bits in all), written and read with the macros at the same address.
The data bits of a flagged bin are stored and written out as they arrived. A read issued in cycle
``t`` returns its data in cycle ``t + 3``. Bit 31 of the dump word is the stored flag or the
uncorrectable flag of the read, and the data bits of an uncorrectable read are written out as
read. The beat queue holds eight beats. The reads in flight and the queued beats are limited to
five, one for each cycle of the loop from a read through the queue to the W channel and back to
the next read, so the beats still leave at one per cycle.

Every read of the dump buffer is counted. The four reads of a beat issued in cycle ``t`` are handed
to lrp_regs in ``o_ecc_ev`` in cycle ``t + 6``, with the lowest instance and the word address of
an uncorrectable one. Beats of a point aborted by a halt are read, counted and then discarded.

``i_ecc_inj`` is registered once. With ARM set for class DUMP, the first beat written into the
buffer from the cycle after the registered ARM rises, which is the second cycle after the access
cycle of ECC_INJECT, stores word 0 of its beat, the lowest instance written, with MASK XORed into
the code word. ``o_ecc_inj_done`` reports that instance and the word address in the next cycle.
Every beat written counts, also one of a point aborted by a halt. No further write takes an
injection until the registered ARM has been low for a cycle.

.. list-table:: Memory protection ports
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``i_sweep_ecc``
     - in
     - 8
     - ECC flag of the bin on each lane of ``i_sweep_data``, aligned with it
   * - ``i_ref_ecc``
     - in
     - 2
     - ECC flag of the bins of channels 64 and 65 on ``i_ref_data``
   * - ``i_tbl_clear_done``
     - in
     - 1
     - the table clear after reset has ended (Table clear hold)
   * - ``i_ecc_inj``
     - in
     - ``ecc_inj_t``
     - armed injection from lrp_regs
   * - ``o_ecc_ev``
     - out
     - ``ecc_ev_t``
     - dump buffer reads of cycle ``t - 6`` (register)
   * - ``o_ecc_inj_done``
     - out
     - ``ecc_inj_done_t``
     - the write of the previous cycle took the injection (register)

Burst split
~~~~~~~~~~~

A burst of 16 beats crosses a 4 KB boundary only when ``w0[7:6] != 0`` and
``(w0[11:8] + n) mod 16 = 15``. This burst is split in two: ``16 - 4 w0[7:6]`` beats at its
address, then ``4 w0[7:6]`` beats at the 4 KB boundary. Each channel has at most one split.

Dump credit
~~~~~~~~~~~

``o_dump_ok`` comes from a register. A dump point is live from the cycle of its
``o_claim_ack`` up to and including the cycle in which its last bin (slot 7, bin 1,023)
arrives on ``i_sweep``.
While no point is live ``o_dump_ok`` is high. Two counters, in bins, bound the data in flight:
the gather space G (8 after reset) and the RAM space R (128 after reset).

* In a cycle with ``o_dump_ok`` high and a live point, one bin is counted as issued: G and R
  decrease by one.
* Four cycles later, when ``i_sweep`` carries the bin of that cycle, the bin is taken. When it
  carries no bin, the count is returned: G and R increase by one. A bin whose cycle was not
  counted is ignored.
* G increases by 4 when a group has been copied into the RAM, and R by 64 when the last beat
  of a block has been read.

``o_dump_ok`` is high in the next cycle when no point is live then, or when G and R, after
the changes of the cycle, are both non-zero and no mask block is pending (Mask block). The sweep can therefore never deliver a bin
for which there is no room, whatever the stalls on AXI. With the W channel as the limit
(8 beats per 4 bins in slots 1 to 7, 10 in slot 0), a dump sweep takes about twice as long as
a sweep without dump when the bus does not stall.

Mask block
~~~~~~~~~~

A zoom dump point writes the page masks of its 64 receive channels as a block of 128 bytes at
``w0 + 274432`` (``w0 + 278528`` with long records), after the 66 histograms. Bytes ``2c`` and ``2c + 1`` hold the mask of channel
``c``, so beat ``k`` of the block holds channels ``8k`` to ``8k + 7``, channel ``8k + i`` in bits
``16i + 15 .. 16i``. The block is the first dump burst of the point, 8 beats long. It is split
into 4 beats at its address and 4 beats at the 4 KB boundary when ``w0[11:6] = 63``.

The masks are read from lrp_zoom through a combinational port while the beats go out on W. The
mask set of a buffer stays unchanged until the next pick of that buffer, which comes only after
the sweep of the point has ended, and the sweep cannot end before the mask block has been sent,
because the block goes ahead of every histogram burst of the point. A ZOOM_SHORT point writes
zeros.

.. list-table:: Mask port
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``o_mask_buf``
     - out
     - 1
     - buffer of the live zoom dump point (register)
   * - ``o_mask_beat``
     - out
     - 3
     - beat of the block sent next (register)
   * - ``i_masks``
     - in
     - 128
     - masks of channels ``8 o_mask_beat`` to ``8 o_mask_beat + 7`` of buffer ``o_mask_buf``

The block becomes pending when the point goes live. While it is pending ``o_dump_ok`` stays low,
so no bin of the point is issued. The burst generator takes the block up once no credited bin,
group or pending block of the previous point is left, and ``o_dump_ok`` may rise from then on.
The mask beats bypass the beat queue. A mask block whose point is aborted, or that is taken up
while the ring is halted, is discarded without a bus cycle. A point without zoom never holds its
sweep for a mask block, so its timing is unchanged.

Dropped and aborted dump points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A dump point that is dropped at its claim (empty ring, halt, SHORT or another descriptor
error) is never live: ``o_dump_ok`` stays high, its bins are ignored and nothing is written
to its buffer. A dump point aborted by a halt keeps being gathered and read out at the
normal rate, so its sweep still completes, but its data and every block held at the halt are
discarded instead of being sent, also after the halt is cleared.

Health monitor
--------------

lrp_health keeps, for each receive channel 0 to 63, a 16-bit saturating count of accepted
events in the current point, and one 16-bit saturating count of saturated events.

.. list-table:: Inputs that close a point
   :header-rows: 1

   * - signal
     - meaning
     - closes
   * - ``i_point_close``
     - close of a point, two cycles after ingress accepts its closing marker
     - the channel counts
   * - ``i_fence_done``
     - close fence of a point retired from every bank (lrp_hist ``o_fence_done``)
     - the saturated count

Every cycle, each lane ``l`` with ``i_acc_valid[l]`` and ``i_acc_chan[l] < 64`` adds one to
its channel; up to four lanes may name the same channel. In a zoom point ingress also reports
guard and out events on ``i_acc_valid``, so the count takes every event of rules 8 to 13 and
covers every shot of the point. The monitor treats them like accepted events. An accepted event presented in the
same cycle as ``i_point_close`` counts towards the next point. At ``i_point_close`` every
channel count is compared, in parallel, with ``i_rate_hi`` and ``i_rate_lo`` as they stand in
the cycle of ``i_point_close`` (the thresholds are registered on entry), and the counts restart
from the inputs of that cycle.

The saturated count adds the sum of ``i_sat_events`` over all ten banks. A bank reports a
saturated hit when it writes the bin, which can be many cycles after the event was accepted,
so the saturated count is closed by ``i_fence_done`` and not by ``i_point_close``. At
``i_fence_done`` the count is compared with ``i_sat_thr`` as it stands in that cycle, and it
restarts from the inputs of the ``i_fence_done`` cycle. Fences retire in close order, one per
point, so each ``i_fence_done`` closes the oldest point whose saturated count is still open.

The count of every point is exact. A bank retires a fence only after it has written every
entry ahead of it, and ``o_fence_done`` follows the last bank by one cycle, so every
saturated hit of a point is presented before its ``i_fence_done``. A hit of the next point
cannot be reported earlier: that point accumulates into a cleared buffer, where a bin saturates
only after at least 256 updates in its bank, while every bank retires the fence within the
time it takes to drain its 32-entry FIFO (at most two cycles per entry).

.. list-table:: Status bits (``o_status``)
   :header-rows: 1

   * - bit
     - name
     - set when
   * - 0
     - RATE_HIGH
     - some channel count ``> i_rate_hi`` at a point close
   * - 1
     - RATE_LOW
     - some channel count ``< i_rate_lo`` at a point close
   * - 2
     - SATURATION
     - saturated count ``> i_sat_thr`` at a fence
   * - 3
     - REF_LOSS
     - ``i_ref_valid`` with ``i_ref_have == 0``
   * - 4
     - OVERRUN
     - ``i_overrun``
   * - 5
     - STUCK
     - a stuck check left its channel in the stuck map

The bits are sticky. ``i_clear`` clears the bits it names in the cycle it is presented, and a
bit that is set in the same cycle stays set. ``o_evt`` is high for one cycle when any bit of
``o_status`` goes from 0 to 1, in the same cycle as the new ``o_status``.

``o_chan`` holds the highest-numbered channel that tripped either rate check at the latest
close that tripped one. It keeps its value over closes without a trip and is 0 after reset.

For an ``i_point_close`` in cycle ``t`` the rate results show in ``o_status`` and ``o_chan``
in cycle ``t + 3``, and for an ``i_fence_done`` in cycle ``t`` the saturation result shows in
cycle ``t + 3``. REF_LOSS and OVERRUN inputs in cycle ``t`` show in cycle ``t + 2``. A clear
in cycle ``t`` shows in cycle ``t + 1``.

The highest tripped channel is found by slot and then by lane, each as a tree of eight,
because a priority chain over 64 channels misses the clock in the whole design.

Stuck channels
~~~~~~~~~~~~~~

The stuck check reads the sweep outputs of lrp_hist, ``i_sweep`` and the counts of
``i_sweep_data``, for every point that is swept, dropped and aborted points included. The
eight lanes sweep their channels in lockstep, so channels ``8 s`` to ``8 s + 7`` of slot
``s`` start with the same bin (``first``) and end in the same cycle (``last``). Each lane
keeps the sum T of its channel's counts and the largest count M, both restarted by
``first``. M leaves out the fold bin ``GATE_LO - 1`` when the swept point's context has
FIRST_PHOTON and GATE_LO > 0, because that bin gathers every early detection. The context is
the sweep's ``ctx``, looked up in ``i_ctx``. T saturates at 2,047 in 11 bits. Because M is
at most 1,023, a saturated T never equals M, so the test M = T stays exact.

A channel is stuck in the point when T = 0, or when ``T >= i_stuck_min`` and M = T. Each
receive channel has a 4-bit count n of its consecutive stuck points, 0 after reset. A stuck
channel sets ``n := min(n + 1, 15)`` and any other sets n := 0. ``o_stuck_map[c]`` is
``n >= i_stuck_thr`` without a register, so a new STUCK_POINTS acts on the map from the
cycle after the write. A check whose new n is at least ``i_stuck_thr`` keeps its channel in
the map. It sets STUCK, and ``o_stuck_chan`` takes the highest channel kept by the checks of
that cycle.

.. list-table:: Stuck check of slot ``s`` whose last bin is on ``i_sweep`` in cycle ``t``
   :header-rows: 1

   * - cycle
     - step
   * - t + 1
     - sweep outputs registered
   * - t + 2
     - T and M of the eight channels complete
   * - t + 3
     - stuck or not, decided with ``i_stuck_min`` of cycle t + 2
   * - t + 4
     - n of the eight channels and ``o_stuck_map`` updated, kept channels decided with
       ``i_stuck_thr`` of cycle t + 3
   * - t + 5
     - STUCK in ``o_status``, ``o_stuck_chan`` and ``o_evt``

The last check of a point therefore ends a few cycles after the sweep, long before the
write-back of its descriptor, which waits for the records of the last slot.

In a zoom point the fine histogram of a channel without a selected page is empty, so the
condition is taken from the coarse histogram instead. The pick decides it with STUCK_MIN as it
stands during the pick, and lrp_zoom presents it as ``coarse_stuck`` of ``i_sweep_info[l]``, for
the channel on lane ``l`` and aligned with ``i_sweep``. The bit of the channel's last bin is
taken, and the count n, the map and STUCK follow with the latencies of the table above. T and M
of the swept bins are not used in a zoom point.
