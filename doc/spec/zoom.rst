Page masks and pick
===================

lrp_zoom turns the coarse histograms of a zoom point into page masks. It takes the bins of the pick sweep from
lrp_hist, runs one picker per receive bank and keeps the page mask, coarse saturation and coarse stuck bits of
every receive channel, one set for each buffer. Ingress reads the masks to map the fine events of a point, the
processing lanes and the health monitor read the results of the channel being swept, and the DMA reads the masks
for the mask block of a DUMP point.

Picker b (lrp_zoom_pick) sees the channels of bank b in slot order, channel ``8 s + b`` in slot s. Each channel
arrives as 65 bins in consecutive cycles, the coarse fold bin first and then coarse bins 0 to 63, and the channels
of a pick follow each other without a gap. The eight pickers run in lockstep and write the results of the eight
channels of a slot in the same cycle.

Configuration
-------------

MODE, MIN_COUNT and COARSE_SHOTS are read from ``i_ctx[i_pick_pos.ctx].cfg`` and registered with every bin of the
pick sweep, together with the buffer of the pick. They are steady during a pick, since the picking point owns its
context. STUCK_MIN (``i_stuck_min``) is sampled for a channel three cycles after its last bin arrives on
``i_pick_pos``.

Picker
------

The picker is a pipeline that never stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input
     - the bin is registered
   * - channel
     - running sum S and largest coarse bin M of the channel, a flag for a bin at 1,023, and the coarse bin that
       waits for its right neighbour
   * - test
     - the held bin k is tested against its neighbours when bin k+1 arrives, and bin 63 in the cycle after it
       arrives
   * - candidate
     - MIN_COUNT, h >= 1 and, in FIRST_PHOTON mode, D(k) > 0 decide the candidate, and D(k) and h'(k) are
       formed
   * - product
     - the cross products with the eight kept candidates
   * - insert
     - the candidate enters the kept list at its rank, and the list is handed to placement at the channel's end
   * - placement
     - eight cycles, one kept candidate per cycle in rank order
   * - write
     - mask and coarse results of the channel are written

The running sum counts the fold bin and the coarse bins in arrival order and saturates at 2,047. It is S(k) for
coarse bin k when the bin arrives, and T at the channel's end. Since STUCK_MIN and every coarse bin are at most
1,023, the saturation changes neither the compare ``T >= STUCK_MIN`` nor ``M = T``, nor ``D(k) > 0`` with
COARSE_SHOTS at most 255.

Coarse bin k is a candidate when ``h(k) >= h(k-1)`` (k > 0), ``h(k) > h(k+1)`` (k < 63), ``h(k) >= MIN_COUNT``,
``h(k) >= 1`` and, in FIRST_PHOTON mode, ``S(k) < COARSE_SHOTS``. Two candidates are at least two coarse bins
apart, and because bin 63 is tested a cycle late, two tests that find a candidate are at least two cycles apart.
The product stage therefore never reads the kept list in a cycle in which the insert stage changes it, and the
products always belong to the list they are compared against.

The kept list holds up to eight candidates in rank order, each with k, its count (h' in FIRST_PHOTON mode, h
otherwise) and D. In FIRST_PHOTON mode a new candidate n outranks kept candidate i when
``h'(n) D(i) > h'(i) D(n)``, with ``D = COARSE_SHOTS - S`` and ``h' = min(h, D)``, both at most 128, so each
product is a multiply of 8 by 8 bits. In MULTI_EVENT mode it outranks i when its count is larger. A new candidate is
the latest bin so far, so on an equal rank it stays behind. It is inserted in front of the first kept candidate it
outranks, and the lowest one drops out of a full list. An empty entry is outranked by every candidate.

Placement takes the kept candidates in rank order. The candidate at coarse bin k needs page ``k / 4``, the page
below when ``k mod 4 = 0`` and the page above when ``k mod 4 = 3``, where they exist. The pages are added when the
mask then has at most eight bits set, and the candidate is skipped otherwise. The picker counts the bits of the
mask as it adds pages.

.. list-table:: Results of a channel (``zinfo_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - mask
     - bit j set when page j is selected, at most eight bits
   * - coarse_sat
     - a coarse bin or the coarse fold bin holds 1,023
   * - coarse_stuck
     - ``T = 0``, or ``T >= STUCK_MIN`` and ``M = T``, with T the sum of the fold bin and the 64 coarse bins and M
       the largest coarse bin

Timing
------

The pickers write the results of slot s 14 cycles after bin 64 of slot s arrives on ``i_pick_pos``.
``o_pick_done`` is high in the cycle in which slot 7 is written, 14 cycles after the last bin of the pick, and the
new results can be read from the next cycle. A pick sweep of 520 bins therefore ends 533 cycles after its first
bin arrives.

Storage and read ports
----------------------

The results are held in flip-flops, 2 x 64 entries of 18 bits, cleared by reset. A pick writes only the set of its
own buffer, one slot at a time, so the other set is steady throughout, and the set of the picked buffer is steady
from the pick's end until the next pick of that buffer. The entries of a slot not yet written by a running pick
still hold the results of the buffer's earlier point, which nothing reads any more. The read ports are
combinational and read the state at the start of the cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - i_ctx[4], i_stuck_min
     - in
     - contexts, STUCK_MIN
   * - i_pick_pos, i_pick_data[8]
     - in
     - bins of the pick sweep from lrp_hist
   * - o_pick_done
     - out
     - one cycle, all 64 results of the pick are written
   * - i_ing_buf[4], i_ing_chan[4], o_ing_mask[4]
     - in, in, out
     - mask of receive channel ``i_ing_chan[l]`` of buffer ``i_ing_buf[l]`` for event lane l
   * - i_sweep_buf, i_sweep_slot, o_sweep_info[8]
     - in, in, out
     - results of channel ``8 i_sweep_slot + l`` of buffer ``i_sweep_buf`` for processing lane l
   * - i_dma_buf, i_dma_beat, o_dma_masks
     - in, in, out
     - masks of channels ``8 i_dma_beat`` to ``8 i_dma_beat + 7`` of buffer ``i_dma_buf``, channel
       ``8 i_dma_beat + i`` in bits ``[16 i + 15 : 16 i]``

lrp_zoom does not know whether a point is ZOOM_SHORT. The readers treat the masks of such a point as empty.

Assertions
----------

The pickers check that the bins of a channel arrive in order without a gap and that a channel begins with its fold
bin, that two candidates reach the product stage at least two cycles apart, that the kept list is in rank order
at every insertion, that placement is done before the next channel's list arrives, and that a mask never has more
than eight bits. lrp_zoom checks that the pickers write in step and slot by slot, that one pick runs at a time on
a steady buffer, and that ``o_pick_done`` follows the last bin after exactly 14 cycles.

Unit test
---------

``zoom_unit`` (``dv/unit/zoom``) drives 48 picks on random buffers, contexts, modes, MIN_COUNT, COARSE_SHOTS
and STUCK_MIN, with a reset in the middle of one pick. The coarse histograms of every channel are drawn from
patterns that reach the rules above: empty channels, noise with a few returns, combs of up to 32 candidates,
single bins with and without a fold bin, full bins and plateaus, FIRST_PHOTON pile-up that cuts candidates by
D(k) <= 0 or gives h >= D, equal ranks on page edges, and returns at both ends of the range. Its model selects the
candidates, sorts them by the spec's rank with exact integer products, and places the pages. After every pick all
64 results of both buffers are compared on every read port, and during a pick random reads check that the other
buffer's set does not change. The test also checks the latency and the single pulse of ``o_pick_done``.
