Processing lanes
================

Each of the eight processing lanes reduces the histograms of its own bank to a channel result. Lane ``l``
receives slot ``s`` of bank ``l``, which is receive channel ``8 s + l``, as a stream of one bin per cycle in
bin order 0 to 1023, with bubbles (valid low) between bins. A lane is lrp_pileup followed by lrp_bg and
lrp_peak in parallel. Every unit of a lane has a fixed latency and never stalls. The lane results of all eight
lanes are put back into channel order by lrp_merge.

Every configuration field used by a lane is read from ``i_ctx[ctx].cfg``, where ``ctx`` is the context index
that travels with the bin (``pos.ctx``). Widths and field layouts are those of ``lrp_pkg``.

In a zoom point the sweep keeps its order and length, but the bins of a channel are segments of the range. Each
bin therefore carries its time bin and two segment marks (``zbin_t``, formed in lrp_pileup), and the lane works on
time bins wherever the bin position matters: gates, peak positions, the near test, ties and the candidate order.
The buffer order of the bins is their time order. In a point without zoom the time bin equals the bin, there are
no marks, and the lane behaves exactly as described for the bin.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - raw count ``h``, residual sum ``r``
     - unsigned 10 bits, unsigned 15 bits, as swept
   * - working count ``c``
     - unsigned 16 bits, 4 fractional bits (1/16 count)
   * - fine count ``cf``
     - unsigned 20 bits, 8 fractional bits (1/256 count)
   * - running sum ``S``
     - unsigned 20 bits, whole counts
   * - block sum, background ``B``
     - unsigned 22 bits, sum of ``c`` over 64 bins, read as 1/1024 count per bin
   * - root ``q``
     - unsigned 16 bits, ``floor(sqrt(1024 B))``
   * - threshold ``T``
     - unsigned 23 bits, 1/1024 count per bin
   * - filter output ``f``
     - unsigned 27 bits, 1/16 count times tap units

Bin validity
------------

A bin is *valid* when it lies inside ``[GATE_LO, GATE_HI]`` and is not a floor bin (see lrp_pileup). Bins
outside 0 to 1023 do not exist and are treated as invalid. An invalid bin is read as ``c = 0`` by the filter,
cannot be a local maximum, is absent as a neighbour in the maximum test, and has its window valid bit cleared.
In FIRST_PHOTON mode the fold bin ``GATE_LO - 1`` is therefore invalid, while its raw count still enters the
running sum ``S``.

The gates are time bins of 11 bits. Without zoom a gate above 1023 acts as 1023. In a zoom point a bin is valid
when its segment is used, its time bin lies inside ``[GATE_LO, GATE_HI]``, it is not a floor bin and, in
FIRST_PHOTON mode, it is not the fold bin of a run (a bin with ``run_start``). For the bin at the centre of the
filter, of the maximum test or of a window, a bin of another run counts as invalid, so each run is searched as if
it were the whole channel.

lrp_pileup
----------

lrp_pileup keeps the running sum of raw counts of the channel and forms two corrected counts of each bin: the
working count ``c``, which lrp_bg and the filter, maximum and candidate logic of lrp_peak use, and the fine count
``cf``, which only travels in the candidate window to lrp_interp. For bin ``b``, ``S(b)`` is the sum of ``h`` over
bins 0 to ``b - 1`` of the same channel (``S(0) = 0``). Bubbles do not change ``S``.

With ``MODE = MULTI_EVENT``, or ``MODE = FIRST_PHOTON`` and ``PILEUP = NONE``, the counts are ``c = h << 4`` and
``cf = h << 8``, and ``c_sat`` and ``floor_hit`` are 0.

With ``MODE = FIRST_PHOTON`` and ``PILEUP = COATES`` the Coates estimate ``c = -N ln(1 - h / (N - S))``
is formed, with ``N = SHOTS`` (``n_fine`` in a zoom point). Let ``D = N - S`` as a signed integer.

.. list-table::
   :header-rows: 1

   * - case (checked in this order)
     - ``c``
     - ``cf``
     - ``c_sat``
   * - ``D <= 0``
     - 0
     - 0
     - 0
   * - ``h >= D``
     - 65535
     - 1048575
     - 1
   * - otherwise
     - Coates arithmetic below
     - Coates arithmetic below
     - 0

The Coates arithmetic has four steps.

1. ``x = floor((D - h) * 65536 / D)``, an unsigned fraction with 16 fractional bits (``256 <= x <= 65536``),
   from lrp_div.
2. ``y = -ln(x / 65536)`` with 16 fractional bits, 20 bits wide, from lrp_log with ``IN_FRAC = 16``,
   ``OUT_FRAC = 16`` and ``OUT_W = 20`` (its rounding is given in doc/spec/arith.rst). ``y`` is at most
   ``-ln(256 / 65536)``, so it never saturates.
3. ``p = N * y``, in 2^-16 count (27 bits).
4. ``c = min((p + 2048) >> 12, 65535)`` and ``cf = min((p + 128) >> 8, 1048575)``.

Both counts are rounded from the same exact product ``p``.

The bin is a floor bin, ``floor_hit = 1``, when ``D < NS_FLOOR`` (signed compare). This holds in the
COATES mode only. A floor bin still carries its ``c`` as computed above.

The output ``o_bin`` carries ``pos``, ``h`` and ``r`` of the input unchanged together with ``z``, ``c``, ``cf``,
``c_sat`` and ``floor_hit``. The latency is 36 cycles in every mode: the bin presented in cycle ``t`` appears on
``o_bin``, ``o_coarse_sat`` and ``o_ecc`` in cycle ``t + 36``, and a bubble stays a bubble.

Bin flag
~~~~~~~~

Each bin of the sweep carries the flag of its histogram read on ``i_ecc``. The flag is 1 when the read was
uncorrectable, in which case the bin arrives with ``h = 0`` and ``r = 0``, or when the channel is marked in the
buffer (doc/spec/ecc.rst). The lane uses the data of a flagged bin as they arrive. lrp_pileup delays the flag with
the bin to ``o_ecc``, and lrp_peak takes it on its input ``i_ecc`` and forms ``flags.hist_ecc`` of the channel.

Zoom points
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``i_zinfo``
     - in
     - page mask, coarse saturation and coarse stuck bit of the channel on ``i_sweep``, valid with it and
       constant over the channel
   * - ``o_coarse_sat``
     - out
     - coarse saturation of the channel on ``o_bin``, 0 in a point without zoom

In a zoom point (``cfg.zoom``) ``N`` is the fine-shot count ``n_fine`` of the context, and the running sum runs in
buffer order. The mask of a ZOOM_SHORT point (``zoom_short``) counts as empty. With the selected pages taken in
ascending order, segment ``s = bin[9:7]`` holds the s-th of them when there are more than ``s``, and is unused
otherwise. The marks of a bin are:

.. list-table::
   :header-rows: 1

   * - field
     - used segment of page ``q``
     - unused segment
   * - ``z.tbin``
     - ``128 q + bin[6:0]``
     - not defined
   * - ``z.run_start``
     - 1 on ``bin[6:0] = 0`` when ``s = 0`` or page ``q - 1`` is not selected
     - 0
   * - ``z.unused``
     - 0
     - 1

A bin of an unused segment is never a floor bin. Its raw count is 0, because ingress never writes an unused
segment. Without zoom ``z.tbin`` is the bin and both marks are 0.

The page of a segment is found in two stages after the input register (a prefix count of the mask compared with
``s``, then an encoder). The four page bits and the marks then travel beside the arithmetic, so the mask itself is
not carried.

lrp_bg
------

lrp_bg sums ``c`` over the 16 blocks ``[64 j, 64 j + 63]`` of the channel. Block ``j`` is included when
``64 j >= GATE_LO``, ``64 j + 63 <= GATE_HI`` and none of its bins is a floor bin. ``B`` is the smallest
included block sum. When no block is included, ``B = 0`` and ``no_block = 1``.

In a zoom point a block lies inside one segment, so its time bins are consecutive. The gate test is made on the
time bins of the block, and a block is also left out when it belongs to an unused segment or, in FIRST_PHOTON mode,
holds the fold bin of a run. A block is thus included exactly when all its 64 bins are valid. The gates are taken
as in lrp_peak, so without zoom a gate above 1023 acts as 1023.

The threshold is ``T = B + ((K * q) >> 4)`` with ``q = floor(sqrt(B * 1024))`` from lrp_sqrt and ``K`` the
Q4.4 field of DET_CFG. No intermediate value can overflow.

One ``o_bg`` result is produced per channel. ``o_bg.valid`` is high for one cycle, 22 cycles after the bin
1023 of the channel was on ``i_bin``, and carries ``ctx`` and ``slot`` of the channel, ``bsum = B``,
``thr = T`` and ``no_block``.

Local sums
~~~~~~~~~~

For the local threshold lrp_bg counts the valid bins of every block (see Bin validity) and sums their ``c``,
which gives ``v`` and ``V`` of the block. A block with ``v >= 16`` has the local sum

``U = (V * R(v) + 4096) >> 13``, with ``R(v) = floor(524288 / v)``,

which is its sum scaled to 64 bins. ``R`` is a constant table of 16-bit entries for ``v`` from 16 to 64, built
at elaboration. ``U = V`` for a block whose 64 bins are all valid, which every included block is, and ``U``
always fits 22 bits. The count and the sum run in stages of their own beside the block sum. After the last bin of
a block, ``U`` takes five more stages: the table, the byte products of ``V`` and ``R``, their sum over the bytes
of ``V``, the add with rounding, and a register ahead of the write into the set. ``R`` and ``V`` are held in one
copy per byte slice of the other operand, to keep the fanout into the products low.

The local sums, their ok bits and the run marks are collected as the blocks complete and copied to a held set
when the local sum of block 15 is formed, so the blocks of the next channel do not disturb them.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``o_bg.blk_local[k]``
     - ``U`` of block ``k``, 0 when ``v < 16``
   * - ``o_bg.blk_local_ok[k]``
     - ``v >= 16``, block ``k`` has a local sum
   * - ``o_bg.blk_run[k]``
     - ``run_start`` of the first bin of block ``k``, never set without zoom

The held set is valid from 8 cycles after the bin 1023 of the channel was on ``i_bin`` until the same point of
the next channel, well before the channel's ``o_bg`` result. It is not qualified by ``o_bg.valid``.

Root requests
~~~~~~~~~~~~~

Post-processing asks lrp_bg for the threshold of a level ``M`` through ``i_root_req`` and receives it on
``o_root_res``. A request enters the root and K product pipeline of ``T`` in a cycle of its own and is answered
19 cycles later with the same tag and ``thr = M + ((K * q) >> 4)``, ``q = floor(sqrt(1024 M))``, where ``K`` is
that of the channel of the last ``o_bg`` result. ``o_bg`` keeps its timing and values.

.. list-table::
   :header-rows: 1

   * - port
     - fields
   * - ``i_root_req`` (``root_req_t``)
     - ``valid``, ``tag`` (place of the entry in the list), ``level`` (``M``, 22 bits)
   * - ``o_root_res`` (``root_res_t``)
     - ``valid``, ``tag``, ``thr`` (23 bits)

A request must not come in the cycle in which the channel's own root starts (3 cycles after bin 1023) or in the
18 cycles before it, so ``K`` holds until the answer. Two requests with one tag must be at least 19 cycles apart,
because the level is kept by tag until the answer. Post-processing meets both, since it asks only after the
channel's ``o_bg`` result and finishes long before the next channel ends.

lrp_peak
--------

lrp_peak filters the working counts, finds local maxima, holds up to eight candidates while the channel
streams by, and at the end of the channel emits the candidates that pass the threshold. Its inputs
``i_coarse_sat`` and ``i_ecc`` are ``o_coarse_sat`` and ``o_ecc`` of the lane's lrp_pileup, aligned with ``i_bin``.

Filter
~~~~~~

For every bin ``b`` of the channel, with ``c'(x) = c(x)`` for a valid bin ``x`` and 0 otherwise,

``f(b) = sum over k = 0..7 of TAP_k * c'(b + k - 3)``

where ``TAP_k`` is byte ``k mod 4`` of DET_TAPS0 (``k < 4``) or DET_TAPS1, unsigned. ``TAPSUM`` is the sum
of the eight taps.

Local maxima
~~~~~~~~~~~~

A valid bin ``b`` is a local maximum when ``f(b) > 0``, ``f(b) >= f(b - 1)`` and ``f(b) > f(b + 1)``, where
a condition on an invalid neighbour holds. Two adjacent valid bins of one run are never both maxima.

The run of a bin is told by a parity bit that turns at every ``run_start``, next to the channel parity. A run is at
least 128 bins long, so no filter span or window holds bins of two runs with the same parity.

The test ``f(b) > 0`` only matters where the right neighbour is invalid (at ``GATE_HI``, bin 1023 or before a
floor bin). Without it, a channel with no signal would offer a candidate of height 0 there, which passes a
threshold of 0.

Capture
~~~~~~~

The candidate list holds up to eight entries ``(p, f)`` and is empty at the start of every channel. The local
maxima are offered in ascending bin order. For a new maximum ``(p, f)``, a held entry is *near* when
``p - q <= PULSE_WIDTH`` for its bin ``q``. Positions are time bins.

1. If a near entry has ``f_q >= f``, the new maximum is dropped.
2. Otherwise, if a near entry exists, it is removed and the new maximum is inserted.
3. Otherwise, if fewer than eight entries are held, the new maximum is inserted.
4. Otherwise the weakest entry (lowest ``f``, on a tie the latest bin) is replaced when ``f`` is larger than
   its ``f``, and the new maximum is dropped when it is not.

These rules keep every pair of held entries more than ``PULSE_WIDTH`` bins apart, so at most one entry is ever
near. With each inserted entry the window of bins ``p - 3`` to ``p + 3`` is stored (see Window store).

A maximum is compared with the list one step before it is captured. In MULTI_EVENT mode of a zoom point the last
bin of a run and the first bin of the next run can both be maxima, on adjacent steps. The compare therefore sees
the list as the capture of the same step leaves it. The held entries and the entry being captured are compared
separately, and their results are moved as the capture moves the entries.

Channel end
~~~~~~~~~~~

The lane advances in steps. A step is a cycle in which ``i_bin`` carries a bin, or a cycle without a bin while no
channel is open and a channel end is still pending. A channel is open from its bin 0 to its bin 1023 on
``i_bin``. The channel ends at the thirteenth step after the step of its bin 1023. When the next channel begins before
that, its bins are the remaining steps, and bubbles between them do not count.

At the channel end the list moves to a post-processing buffer, and the next channel starts with an empty list.
Each entry carries the buffer block of its bin (bin bits [9:6] of the sweep). Post-processing waits for the
channel's ``o_bg`` result and then works as follows.

1. An entry passes when ``64 f >= T_e * TAPSUM`` (exact, 34 bits), where ``T_e = T`` with DET_CFG.LOCAL = 0.
2. Merging pairs still within ``PULSE_WIDTH`` is part of the rule set, but it never applies, because the
   capture already keeps held entries further apart.
3. Every passing entry is a candidate, so a channel has ``n`` candidates with ``n`` from 0 to 8. The rank of
   a candidate is its place among them in order of ``f``, 0 for the largest, the earlier bin first on a tie.
4. The candidates are emitted in ascending bin order.

The held list is kept in rank order, so the rank of a passing entry is the number of passing entries before it
in the list. With LOCAL = 0 the passing entries lead the list and the rank is the place in the list. ECHOES is not
used by the lane. The cut to ECHOES is made after calibration by lrp_coinc (doc/spec/coinc.rst).

Local threshold
~~~~~~~~~~~~~~~

With LOCAL = 1 (taken from the context of the channel) every entry ``i`` gets its own level from the held set of
lrp_bg. With ``j`` the block of the entry, block ``k`` is a member when ``k`` is ``j - 1``, ``j`` or ``j + 1`` and
lies in 0 to 15, ``o_bg.blk_local_ok[k]`` is set and, for ``k`` other than ``j``, ``o_bg.blk_run[max(j, k)]`` is
clear. ``L`` is the largest ``o_bg.blk_local[k]`` of the members, and the level is ``M = max(B, L)``, or ``B``
without a member.

The levels are formed one entry per cycle in the order of the requests, from one set of selects. A counter steps
through the places 0 to 7 of the list, and each place passes four registered steps:

1. the block ``j`` and the valid bit of the entry,
2. the local sums and member bits of blocks ``j - 1``, ``j`` and ``j + 1``, from three 16-to-1 selects on ``j``,
3. the largest member sum ``L``, from three compares side by side,
4. ``M``, which is the request register.

The eight requests ``M`` with tags 0 to 7 thus go to lrp_bg on consecutive cycles, one for every place of the
list, valid or not. A place without a valid entry asks for ``B``. The answers are registered and pass through
the product slices of ``T * TAPSUM`` in place of ``T``, so every entry gets its own limit ``T_e * TAPSUM``. The
limit of ``T`` is kept as well.

Entry ``i`` passes ``T`` when it is valid and ``64 f >= T * TAPSUM``, and passes when it is valid and
``64 f >= T_e * TAPSUM``. The passing entries need not lead the list. Because ``M >= B``, an entry that passes
``T_e`` also passes ``T``. ``o_reject_inc`` carries the number of entries that pass ``T`` but not ``T_e`` for one
cycle, the cycle before the channel's first item, and is 0 in every other cycle and always 0 with LOCAL = 0.

Result items
~~~~~~~~~~~~

Every channel yields a result on ``o_cand_valid`` / ``o_cand`` (``echo_item_t``), one item per cycle on
consecutive cycles. With ``n > 0`` there are ``n`` items with ``has_echo = 1``, ``idx`` 0 to ``n - 1`` and
their ranks, and ``last = 1`` on the final one. With ``n = 0`` there is one item with ``has_echo = 0``,
``last = 1``, ``idx = 0``, ``rank = 0``, ``pos = 0`` and ``win = 0``. The window of a candidate stays in the
window store of the lane, and the item carries its place there.

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ctx``
     - context of the channel
   * - ``chan``
     - ``8 slot + LANE``
   * - ``last``, ``has_echo``, ``idx``
     - as above
   * - ``rank``
     - rank of the candidate, 3 bits
   * - ``flags.saturated``
     - some bin of the channel (any bin, valid or not) has ``h = 1023``, or ``o_coarse_sat`` of lrp_pileup is
       set for the channel (a zoom point)
   * - ``flags.no_block``
     - from lrp_bg
   * - ``flags.floor_hit``
     - some bin of the channel is a floor bin
   * - ``flags.pileup_sat``
     - some bin of the channel has ``c_sat = 1``
   * - ``flags.hist_ecc``
     - some bin of the channel (any bin, valid or not) carries the bin flag
   * - ``bsum``
     - ``B``
   * - ``pos``
     - time bin ``p`` of the candidate, 11 bits
   * - ``win.bank``, ``win.slot``
     - entry of the candidate's window in the window store

The first item of a channel appears on ``o_cand`` 8 cycles after the later of the channel end step and the
``o_bg`` result, or 41 cycles after it with LOCAL = 1. With LOCAL = 0 this is 30 cycles after the bin 1023 of the
channel was on ``i_bin``, unless the next channel begins within 13 cycles and has bubbles among its first bins,
which only the dump throttle of the sweep can cause. Each such bubble delays the channel end by one cycle. The
items of a channel, at most eight, are finished long before the next channel ends, because channels on a lane
are at least 1,024 cycles apart.

A channel with ``TAPSUM = 0`` has ``f = 0`` everywhere, so it has no maxima and yields the single item with
``has_echo = 0``. The same holds for a channel whose valid bins all have ``c = 0``.

Window store
~~~~~~~~~~~~

The window store of a lane has two banks of eight entries. A channel writes the bank of its slot's parity (the
lane's channels of slots s and s + 1 alternate), and a candidate writes the entry of its place in the held list,
which it keeps while it is held. Each entry holds the window of bins ``p - 3`` to ``p + 3``, ``echo_win_t``:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``wvalid[k]``, ``wh[k]``, ``wr[k]``, ``wc[k]``
     - bin ``p - 3 + k`` for ``k = 0..6``: its valid bit, and its ``h``, ``r`` and fine count ``cf``; all four
       are 0 when the bin is invalid

Every candidate of a channel therefore has its own entry. The store has one read port for the merge,
``i_win_read``, ``i_win_read_ptr`` (``win_ptr_t``) and ``o_win_data``. The read is combinational from the entry,
and ``o_win_data`` is 0 while ``i_win_read`` is low. A bank is written again only by the channel after next, which
the lane receives only after the merge has forwarded the last item of the channel before (see the channel credit
of lrp_merge), so an entry is never overwritten while its item waits in the merge.

lrp_merge
---------

lrp_merge holds the items of each lane in a FIFO of sixteen entries (two channels of up to eight items) and
forwards them in channel order 0 to 63 (lanes 0 to 7 of slot 0, then slot 1, and so on) to ``o_valid`` /
``o_cand`` (``echo_cand_t``), one item per cycle. The merge forwards all items of one channel before it turns to
the next lane, and it moves from lane 7 to lane 0 of the next slot. ``idx`` and ``rank`` pass unchanged.

The FIFOs hold items without their windows. An item is forwarded in the cycle in which the merge takes it from
its FIFO, two cycles before it appears on ``o_valid``. In the cycle after that, the merge reads its window
from the window store of its lane, raising ``o_win_read`` of that lane with ``o_win_read_ptr`` set to the item's
``win`` (only when ``has_echo = 1``), and in the next cycle the item appears on ``o_valid`` with the window
that was read. The window of an item with ``has_echo = 0`` is all zero. An item pushed in cycle ``t`` can appear
on ``o_valid`` in cycle ``t + 3`` at the earliest.

Three conditions can hold an item back.

.. list-table::
   :header-rows: 1

   * - condition
     - rule
   * - reference result
     - An item is forwarded only while the reference-done bit of its context is set. The bit is set in the
       cycle after ``i_ref_valid`` for ``i_ref_ctx``, and cleared in the cycle after the last item of channel 63
       of that context is forwarded. A set and a clear in the same cycle leave the bit set.
   * - record credit
     - The first item of a channel is forwarded only when the record credit is above zero. The credit starts
       at 4, decreases after the first item of a channel is forwarded and increases after ``i_rec_pop``.
       Both in one cycle leave it unchanged. The four credits are the only bound on the channels between the
       merge and the record buffer of lrp_dma, and lrp_coinc holds one channel per credit (``COINC_SLOTS``).
   * - empty FIFO
     - The FIFO of the current lane holds no item.

Channel credit protects the FIFOs and the banks of the window stores. Every lane has two channel credits at
reset. ``i_slot_issue`` takes one credit from every lane, counted in the cycle after it. The last item of a
lane's channel gives that lane one back in the cycle in which it appears on ``o_valid``, after its window has
been read. ``o_chan_credit`` is high when every lane holds at least one credit. The sweep checks it before it
issues a slot, so a lane never holds more than two channels, one per bank, and a FIFO never more than
sixteen items.

Errors and limits
-----------------

The lane relies on its input and the merge on the credit protocol. Each rule below is checked by an assertion,
and a violation is not handled otherwise.

* The bins of a channel arrive in order 0 to 1023, with ``first`` on bin 0 and ``last`` on bin 1023.
* In a zoom point ``i_zinfo`` holds still over the channel, selects at most eight pages, and the bins of unused
  segments are empty. The time bins of the used bins rise by one from bin to bin, except at a run start.
* A channel end does not come while the post-processing buffer of the lane is still busy, and a second
  ``o_bg`` result does not come before the first was used.
* A root request keeps the distance to the channel's own root and to the previous request of its tag given
  under Root requests, and is answered after 19 cycles.
* The held set of lrp_bg holds still while post-processing selects from it, and every block included in ``B``
  has all its bins valid.
* ``i_slot_issue`` comes only while ``o_chan_credit`` is high, and a lane never pushes into its full FIFO.
* ``i_rec_pop`` never raises the record credit above 4.

Reset
-----

The reset clears every running sum, block sum, candidate list, post-processing buffer, FIFO and reference-done
bit, sets the channel credits to two and the record credit to four. Data held in storage registers is not
cleared and is never used before it is written.
