Coincidence filter
==================

lrp_coinc sits between calibration and the DMA. It takes the calibrated candidates of each channel, gives every
candidate its support from the candidate lists of the neighbouring channels of the same and of the previous point,
makes the echo cut and hands the kept echoes to the DMA as record items. Neither side can stall it. The merge sends a
channel only with one of its four record credits, which the DMA returns as records leave its buffer, so the unit
holds the items of at most four channels.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - lrp_coinc
     - step control, channel configuration, previous-point state
   * - lrp_coinc_buf
     - input register, item buffer, range saturation and the STRONG compare
   * - lrp_coinc_store
     - point store
   * - lrp_coinc_support
     - neighbour window, range differences, window compares, support and pass
   * - lrp_coinc_cut
     - echo cut, channel results, record items and the drop count

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - i_clk, i_rst_n
     - in
     - clock, synchronous reset (active low), the unit's registered leaf of the reset tree
   * - i_ctx[4]
     - in
     - point contexts (``ctx_t``). The unit reads ``cfg.coinc``, ``cfg.echoes``, ``run_first`` and ``zoom_short``
       of the context named by an item.
   * - i_valid, i_item
     - in
     - one candidate item (``cand_rec_t``) per cycle at most
   * - i_ref_valid, i_ref_ctx, i_ref_ecc
     - in
     - reference result of a point from lrp_ref: its context and whether a reference channel is marked
       (``ref_ecc``)
   * - o_valid, o_item
     - out
     - one record item (``coinc_rec_t``) per cycle at most
   * - o_drop_inc
     - out
     - ``COINC_DROP_INC_W`` (4) bits, the candidates of a channel removed by the filter, 0 to 8

The package adds ``COINC_SLOTS`` (4), ``COINC_DROP_INC_W`` and the list type ``coinc_list_t``, which holds the
saturated range ``rs`` and a valid bit for each of the eight ranks of a channel.

Items
-----

Candidates arrive in point order, channel by channel from 0 to 63, and in ascending time order within a channel,
with ``last`` on the channel's last item. A channel without candidates is one item with ``has_echo = 0``. A
candidate dropped by the centroid has ``dropped = 1`` and no valid time or range. ``rank`` runs from 0 for the
strongest candidate, and the ranks of a channel are 0 to n-1 once each. The fields of the channel (flags, bsum,
ref_missing, ref_double) are equal on all its items. ECHO_DROPPED and COINC_DROP are set by the unit, whatever the
items carry. ``flags.hist_ecc`` of an item is the mark of its channel in the point (doc/spec/ecc.rst, Records).

Record items leave in the same channel and point order. A channel sends each kept echo as one item with
``rec.has_echo = 1``, in ascending time order, or one item with ``rec.has_echo = 0`` and zero echo fields when it
keeps none. ``rec.last`` marks the channel's last item. Every item carries the channel fields with ECHO_DROPPED and
COINC_DROP of the echo cut and HIST_ECC as given under Marked channels. ``coinc_on`` is the point's ENABLE, and
``support`` and ``pass`` are those of the echo, 0 with ENABLE clear and on an item without echo. ``o_drop_inc``
carries the channel's count in the cycle before its first item and is 0 in all other cycles, so CNT_COINC_DROP has
counted a channel before its record is complete.

Item buffer
-----------

The buffer has four slots, and channel c uses slot ``c mod 4``. A slot is taken by the first item of a channel and
released in the cycle in which the channel's last record item is formed. Channel c + 4 is sent only with the credit
that channel c returns after its record has left the unit, so its slot is free when it arrives.

A slot holds the channel fields, the number of candidates, the echo fields (time16, sig, width, range16) by time
index and, by rank, the saturated range, a valid bit, the STRONG decision and the time index. The valid bit is set
for a candidate not dropped by the centroid, and the first item of a channel clears the valid bits of the other
ranks, so a list is empty at the ranks its channel lacks. Saturation to 22 bits and ``sig >= STRONG`` (with STRONG
nonzero) are formed from the registered item, STRONG being read from the item's context. A complete channel is
reported to the step control in the cycle after its last item is written.

Steps
-----

Channels are decided one at a time in channel order. Channel c starts once channel c + 1 is complete, and channel
63 once it is complete itself. A count of complete channels not yet started (at most four) decides this. A channel
takes one step per candidate in rank order, or one step when it has no candidate. A channel of n candidates arrives
in n cycles at the fastest and is decided in n steps, so the steps keep up with the input and a backlog stays within
the steps of two channels.

With the first step of a channel the unit reads the channel's context, loads the neighbour window, reads and writes
the point store and forms the channel configuration. This holds, for each of the five neighbour lists, whether it is
enabled and whether it is present. An enabled list that is absent counts as support without a compare. Channels 0
and 63 have no neighbour c - 1 or c + 1, and the lists of the previous point are absent when the point has no
previous point.

A point has no previous point when it carries the first-point mark (``run_first``) or when the point before it in the
unit carried ZOOM_SHORT. The unit keeps the ZOOM_SHORT of the last point it decided in a register that is loaded
when channel 63 starts and set by reset, so the first point after a reset has no previous point whether or not it
carries the mark.

Point store and window
----------------------

The point store holds one row per channel, the saturated ranges and valid bits of its eight ranks, in eight flip-flop
arrays of 64 x 23 bits, one per rank, and the channel's mark in an array of 64 bits. A written bit per row is cleared
by reset, and a row not written since reset reads as empty and unmarked. The rows of every point are written, with
ENABLE set or clear.

When channel c starts, row c + 1 is read into the store's read register (row 0 when c is 63) and row c is written
with the channel's list. Rows c - 1 and c were read when channels c - 2 and c - 1 started, before this point wrote
them, and they move along two window registers. The steps of channel c therefore see rows c - 1, c and c + 1 of the
previous point although row c already holds the current one. Row 0 for channel 0 of a point is read when channel 63
of the point before starts, after that point wrote it.

The lists of the current point come from the item buffer. The list of channel c + 1 is read from its slot when c
starts, and the list of channel c - 1 is the list that channel c - 1 loaded into the window. Every list stays in its
window register until the last step of the channel has passed stage s. The marks of the five lists move with them:
the item buffer keeps one per slot, and the store's read register holds the mark of row c + 1 beside its list.

Support pipeline
----------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - the step is chosen, and the candidate's range, valid bit, STRONG decision and time index are read by rank
       from the item buffer. The first step of a channel loads the window and the channel configuration.
   * - s
     - the 40 differences ``rs(e) - rs(e')`` of 23 bits against the five lists, with one copy of the candidate's
       range per list
   * - c
     - ``|d| <= 16 WINDOW`` for every difference, taken as ``d <= 16 WINDOW`` and ``~d < 16 WINDOW`` so that no
       negation is needed, with the valid bit of the neighbour, and an OR per list
   * - p
     - support as the count of lists that are enabled and either absent, marked or hit, and pass as
       ``support >= NEED`` or the STRONG decision, and the channel's HIST_ECC from the marks
   * - cut
     - one step of the echo cut
   * - select
     - the next kept echo of the channel at the output
   * - output
     - the record item, built from the echo and channel fields of the item buffer

The marks of the step's lists are taken at stage s, as the lists are, and reach stage p beside the hits. The
subtract and the compare lie in separate stages, so no stage holds two carry chains. The channel configuration
needed after stage s travels with each step, as the window and the configuration registers already belong to the
next channel when its first step follows directly.

Marked channels
---------------

A channel is marked in a point when its histogram read was uncorrectable or its channel mark was set
(doc/spec/ecc.rst). A neighbour list of a marked channel counts as absent, so when it is enabled it supports every
candidate without a compare. The current point's marks are the ``flags.hist_ecc`` of the items, and the previous
point's marks come from the store.

The records of channel c carry HIST_ECC when c is marked, when a reference channel of the point is marked, or when
all of the following hold:

* ENABLE is set in the point.
* c has at least one candidate that the centroid did not drop (a valid entry in its list).
* One of the enabled and present neighbour lists of c (SPACE c - 1 and c + 1, PREV c, DIAG c - 1 and c + 1 of the
  previous point) belongs to a marked channel.

The unit keeps a bit per context that is loaded with ``i_ref_ecc`` when ``i_ref_valid`` names the context. The item
buffer ORs the bit of an item's context into HIST_ECC of the channel fields. The reference result of a point comes
no later than its first candidate item, because the merge forwards no item of a context before its reference result,
and the context is not used by a new point before its records have left the unit. The mark that the filter uses is
the item's own bit, so a marked reference channel does not mark the receive channels for their neighbours.

Echo cut and output
-------------------

The cut takes the steps of a channel in rank order with a count k of used slots. A dropped candidate takes a slot and
sets ECHO_DROPPED while ``k < ECHOES``. With ENABLE set and ACTION = DROP, a candidate that does not pass is removed,
counted and sets COINC_DROP, whether the cut has reached ECHOES or not. Any other candidate is kept while
``k < ECHOES`` and takes a slot. After the last step the result of the channel goes into its slot: a mask of kept
echoes by time index, their support and pass bits, ECHO_DROPPED, COINC_DROP, ENABLE and the number removed.

The output takes the slots in turn. The kept echoes of a channel leave in consecutive cycles, lowest time index
first, and the next channel follows in the next cycle when its result is ready. The select stage sets
``o_drop_inc`` for the channel it starts, one cycle before the first item of that channel reaches ``o_item``.

Timing
------

Measured by ``make test TEST=coinc_unit`` at seeds 1 to 5, 395 points per seed. The marks add no stage, and seed 1
gives the same figures with them:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - last item of channel c + 1 at ``i_item``
     - first record item of channel c at ``o_item``
     - 10 to 27 (10 with the steps idle)
   * - last item of channel 63 at ``i_item``
     - last record item of the point
     - 28 at most, against the limit of 64

The 28 cycles are those of a channel 62 and a channel 63 of eight candidates each, with four echoes kept in channel
63: 2 cycles to the step control, 16 steps, the stages s, c, p and cut, 4 cycles of select and 2 more to the
output.

``make synth SYN_TOP=lrp_coinc`` gives 65,261 cells and 18,725 registers, with a worst slack of +166.2 ps on the
range differences and 68 ps to spare by the layout estimate. The point store holds 11,840 of the registers, the
ranges and valid bits of 64 x 8 x 23 bits and the 64 marks.

Assertions
----------

The item buffer checks the input: channels in order, one context per point, at most eight items per channel, an item
without candidate alone in its channel, the ranks of a channel 0 to n-1 once each, and a free slot for every new
channel (the buffer does not overflow). The store checks that a read and a write in one cycle use different rows.
The support pipeline checks that a channel's steps are consecutive and that a decision of a point with a previous
point reads only rows written since reset. The cut checks the channel order and number of record items at the
output, that a drop count is followed by the first item of a channel, that no result overwrites one not yet sent,
that no more than ECHOES echoes are kept, that HIST_ECC from the marks comes only with ENABLE set, and that no item
and no count leave in the cycle after a reset cycle. lrp_coinc checks the count of complete channels, that the
reference inputs are known, and that the last record of a point leaves within 64 cycles of the last item of channel
63.

Unit test
---------

``coinc_unit`` (``dv/unit/coinc``) drives 400 points with random COINC_CFG (ENABLE, FLAG and DROP, NEED 1 to 5,
every neighbour set, WINDOW 0, 1, 16, 1023 and small values, STRONG off or on), ECHOES 1 to 4, points with the
first-point mark and ZOOM_SHORT points, whose channels are empty. Channels have 0 to 8 candidates in random rank
order, some dropped by the centroid. Ranges lie around surfaces that drift from point to point, at exactly
16 WINDOW and 16 WINDOW + 1 from a candidate of a neighbour, or at random, some past 22 bits. The test returns a
credit after each record with a random delay, or in the cycle of the record's last item in burst points, where whole
slots of eight channels of eight candidates are sent as fast as the credits allow. It resets the unit five times in
the middle of a point and sends the first item of the next point in the first cycle after the reset.

Half of the points have no marked channel, and the others mark one channel in ten or one in two. One point in twelve
has a marked reference channel. The reference result of a point comes with its first item, and those of contexts
without a point in flight come at random while items are sent. The marks and reference results are drawn from a
generator of their own, so the points of a seed are otherwise those of the test without marks.

Its model applies the rules of the specification to each point and its predecessor and predicts every record item
and the drop count of every channel. Each output item is compared field by field, the drop count against the cycle
before the channel's first item and in total (less a count whose first item a reset cut off), and the last record of
each point against the limit of 64 cycles. The test fails when the stimulus misses a case it is meant to cover, such
as a support value, an edge at 16 WINDOW, a removal beyond the cut, a point after a ZOOM_SHORT point, a support or a
HIST_ECC from a marked neighbour of the same or of the previous point, a marked neighbour of a channel without
candidate or of a point with ENABLE clear, or a marked reference channel.
