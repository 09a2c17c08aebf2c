Histogram memory
================

lrp_hist holds the histograms of the point being accumulated and of the point being processed. It has ten
banks: eight receive banks and two reference banks. Receive channel c is held in bank ``c % 8``, slot ``c / 8``.
Reference channel 64 is held in bank 8 and channel 65 in bank 9, each with a single slot. Every bank has two
buffers, which alternate from point to point. Each buffer consists of four one-port sub-arrays, interleaved by the
bin bits [1:0], so that the update pipeline and the sweep can each make two accesses per cycle to one buffer.

Each bank has its own entry FIFO and update pipeline. The sweep controller is shared and reads all banks in the
same cycle. In a zoom point the pick sweep also reads and clears the coarse bins of the accumulating buffer in the
eight receive banks, while the update pipelines of these banks are held (Pick sweep).

Organisation
------------

.. list-table::
   :header-rows: 1

   * - Bank
     - Channels
     - Slots
     - Sub-array
     - Word address of (slot, bin)
     - Macro
   * - 0..7
     - c with ``c % 8`` = bank
     - 8
     - 2,048 x 25
     - ``slot * 256 + bin[9:2]``
     - fakeram7_2048x39
   * - 8, 9
     - 64, 65
     - 1
     - 256 x 25
     - ``bin[9:2]``
     - fakeram7_256x32

Bin (slot, bin) of a buffer is word ``address`` of sub-array ``bin[1:0]``. Every sub-array is an ``lrp_ram_ecc``
of 25 data bits (doc/spec/ecc.rst), instance ``8 bank + 4 buffer + sub-array``, so data read in cycle t is
available, corrected, in cycle t+3. The slot field of an entry for banks 8 and 9 is ignored.

A bin word (``bin_t``) holds two fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - cnt
     - [24:15]
     - hit count, saturating at 1,023
   * - rsum
     - [14:0]
     - sum of the residuals (timestamp bits [4:0]) of the counted hits

A bin holds at most 1,023 hits of residual at most 31, so rsum never exceeds 31,713 and cannot overflow.

Entry FIFO
----------

Each bank has a FIFO of 32 entries (``upd_t``). Up to four entries can be pushed into one bank in a cycle
(``i_upd_valid[bank][lane]``); they are written in ascending lane order, and the lanes with valid low are skipped.
One entry per cycle leaves the FIFO for the issue register in front of the update pipeline.
``o_fifo_level[bank]`` is the number of entries in the FIFO (0 to 32) at the start of the cycle, excluding the
issue register. The writer must push no more than ``32 - o_fifo_level[bank]`` entries into a bank in a cycle.
It is an assertion failure to push more, and the excess entries (the highest lanes) are lost.

Behind the FIFO sits an issue register that holds the entry at the head of the pipeline. The oldest FIFO entry
moves into the issue register at the end of every cycle in which the register is empty or its entry issues. An
entry pushed in cycle p can therefore move in at the end of cycle p+1 at the earliest and issue in cycle p+2.
The pipeline issues one entry per cycle, except for the sub-array waits described below.

.. list-table::
   :header-rows: 1

   * - Field of upd_t
     - Meaning
   * - fence
     - fence of buffer buf_sel, carries no increment
   * - coarse
     - with fence set, the coarse fence of a zoom point instead of a close fence
   * - buf_sel
     - buffer the entry belongs to
   * - slot, bin
     - bin address (slot ignored in banks 8 and 9)
   * - hits
     - number of merged hits h, 1 to 4
   * - res[0..3]
     - residuals of the hits in lane order, res[0] first; res[i] for i >= h is not used

Update pipeline
---------------

An update issued in cycle t goes through six stages:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Action
   * - t
     - issue
     - read the bin from its sub-array, unless the bin is in flight
   * - t+1
     - 1
     - prefix sums of the residuals
   * - t+2
     - 2
     - wait for the read
   * - t+3
     - 3
     - select the old value (read data, zero if it is uncorrectable, or a result forwarded from distance 2 to
       5), saturation candidates for every room below 8
   * - t+4
     - 4
     - take the result forwarded from distance 1 if any, add with saturation
   * - t+5
     - 5
     - write the new value back, report saturated hits

An update is in flight from its issue until its write, so in cycle t the updates issued in cycles t-1 to t-5 are
in flight. When the entry at the head matches an update in flight (same buffer and same bin), it does not read
the RAM. It takes as its old value the result of the matching update that was issued last, which covers
distances of one to five cycles. A forwarded value was never in the RAM, so no memory error reaches it. When
there is no match, the entry reads the RAM. Since the update issued in cycle t-5 writes its sub-array in cycle t,
a head entry that has to read and targets the same buffer and sub-array as that write waits one cycle. Nothing is issued in that cycle. A head entry that forwards never waits.
The distance counts cycles, not updates, so a cycle without an issue (a wait or an empty issue register) also
counts.

Saturation is applied in stage 4. With old value (cnt, rsum), hits h and residuals r0..r3:

* ``room = 1023 - cnt``
* ``k = min(h, room)``
* ``cnt_new = cnt + k``
* ``rsum_new = rsum + r0 + ... + r(k-1)`` (an empty sum for k = 0)
* saturated hits ``s = h - k``

The hits of the entry are therefore applied in ascending lane order until the bin is full. A hit that does not
fit is counted as saturated, and its residual is not added. ``o_sat_events[bank]`` is s in the write cycle t+5
of the update, and 0 in every cycle without a write. h = 0 and h = 5..7 are illegal (an assertion fails). An entry
with h = 0 is written back unchanged, and h = 5..7 is applied as if r4..r6 were zero.

Fences
------

A fence entry (``fence`` = 1) carries the buffer select of the point it closes. It never reads, writes or waits.
It passes the stages like an update and retires from its bank in the cycle when it reaches stage 5, by which time
every entry issued before it in that bank has been written. When the fence of buffer b has retired from all ten
banks, ``o_fence_done`` is high for one cycle, the cycle after the last bank's retirement, with
``o_fence_buf`` = b. A fence entry pushed in cycle p into idle banks thus gives ``o_fence_done`` in cycle p+8.

A coarse fence (``fence`` = 1 and ``coarse`` = 1) is pushed by ingress into the eight receive banks only. It
passes and retires like a close fence but does not count towards ``o_fence_done``, and it leaves the buffer state
unchanged. A receive bank that moves a coarse fence from its FIFO into the issue register takes no further entry
until ``i_pick_done``, so the entries behind it, including the point's close fence, wait in the FIFO until the
pick has ended. Pops resume in the cycle after ``i_pick_done``.

Buffer ownership
----------------

Every buffer is in one of the following states. ``o_buf_free[b]`` is high exactly in state FREE.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Left when
     - Next state
   * - INIT
     - initial clear after reset
     - the clear ends (cycle 2,048)
     - FREE
   * - FREE
     - empty, may be opened by ingress
     - an entry with buf_sel = b is pushed into any bank
     - ACCUM, or CLOSING if that entry is a fence
   * - ACCUM
     - point accumulating
     - a fence with buf_sel = b is pushed into any bank
     - CLOSING
   * - CLOSING
     - fence of b on its way through the banks
     - ``o_fence_done`` with ``o_fence_buf`` = b
     - CLOSED
   * - CLOSED
     - closed, waiting for its sweep
     - ``i_sweep_start`` with ``i_sweep_buf`` = b
     - SWEEP
   * - SWEEP
     - being swept and cleared
     - the last clear has been written
     - FREE

Only close fences count as fences here. A coarse fence is an entry of its buffer like an update, so it opens a
FREE buffer as ACCUM and leaves ACCUM as it is.

A state changes at the end of the cycle in which its event occurs, except that CLOSING becomes CLOSED in the
cycle in which ``o_fence_done`` is high. Ingress must open a point on buffer b only while ``o_buf_free[b]`` is high.
The flag stays high until the first entry of the point is pushed, which is harmless because only ingress opens
points. The sequencer must start the sweep of b only when b is CLOSED, that is, after its fence was reported.

The rules that follow from this are checked by assertions: no update or fence is pushed into a buffer in state
INIT, CLOSED or SWEEP; no update with buf_sel = b follows a fence of b in the same bank until b is free again; a
sweep starts only while no sweep is running and only on a CLOSED buffer. A violation does not change the behaviour
of the states above.

Sweep
-----

``i_sweep_start`` (one cycle s) starts the sweep of buffer ``i_sweep_buf``. The context ``i_sweep_ctx`` and the
dump flag ``i_sweep_dump`` are latched in that cycle. The sweep visits slot 0..7 and, within each slot,
bin 0..1,023, that is 8,192 bins, and reads each bin of all banks in the same cycle. The reference banks are read
with the bins of slot 0 only.

The sweep decides in cycle c, from s+1 on, whether the next bin issues, and reads it in the same cycle. It issues
when:

* the bin is not bin 0 of its slot, or ``i_chan_credit`` is high in cycle c, and
* the point is not a dump point, or ``i_dump_ok`` is high in cycle c.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event for a bin decided in cycle c
   * - c
     - issue condition sampled, RAM read of all banks
   * - c+1
     - ``o_slot_issue`` high if the bin is bin 0 of its slot
   * - c+3
     - the bin is written with zero (clear)
   * - c+4
     - ``o_sweep``, ``o_sweep_data``, ``o_ref_data``, ``o_sweep_ecc`` and ``o_ref_ecc`` carry the bin

The read is issued in the decision cycle so that the decode stage of the sub-arrays leaves the timing of the
outputs as it was with two cycles of read latency. The clear of a bin is written three cycles after its read.
The bin read in that cycle, if any, is one to three bins later in sweep order, so it lies in another sub-array.
In a cycle that carries no bin (a bubble, before and after a sweep, or when the issue condition failed four
cycles earlier) ``o_sweep``, ``o_sweep_data``, ``o_ref_data`` and the ecc flags are all zero. In a cycle that carries a bin, ``o_sweep`` holds valid = 1, ctx, slot, bin,
first = (bin = 0) and last = (bin = 1,023). ``o_sweep_data[l]`` is the bin of bank l. ``o_ref_data[i]`` is the bin
of channel 64 + i in slot 0 bins and zero in the other slots. The ecc flags are described under Memory errors.

``o_sweep_busy`` is high from cycle s+1 up to and including the cycle of the last clear. The swept buffer becomes
FREE in the cycle after the last clear, which is the cycle in which the last bin appears on ``o_sweep``. A sweep
start while ``o_sweep_busy`` is high is ignored (assertion).

The sweep and the update pipeline never use the same sub-array, because they work on different buffers.

Pick sweep
----------

``i_coarse_valid`` marks the cycle in which ingress accepts the coarse marker of a zoom point, and
``i_coarse_ctx`` and ``i_coarse_buf`` are latched with it. At most one pick runs at a time. The pick sweep starts
when the coarse fence of that buffer has retired from all eight receive banks. If the last of them retires in
cycle r, the sweep reads slots 0 to 7 and within each slot bins 0 to 64 of the eight receive banks in cycles r+1
to r+520, one bin per cycle without a pause, and clears every bin two cycles after its read.
Bin 0 of a slot is the coarse fold bin and bin k+1 is coarse bin k. The reference banks take no part. Only the
receive banks are built with the pick port and the hold (parameter ``PICK_P`` of lrp_hist_bank, 1 by default and
0 in the reference banks).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event for the n-th bin of the pick sweep (n = 0 to 519)
   * - r+1+n
     - RAM read of the eight receive banks
   * - r+3+n
     - the bin is written with zero (clear)
   * - r+5+n
     - ``o_pick_pos`` and ``o_pick_data`` carry the bin

``o_pick_pos`` holds valid = 1, the latched ctx and buffer, slot, bin, first = (bin = 0) and last = (bin = 64).
``o_pick_data[b]`` is the bin of receive bank b, zero if its read was uncorrectable. In every other cycle both
are zero. Once the last bin has been
put out, the banks stay held until ``i_pick_done``, which lrp_zoom raises when the page masks are written.

The pick sweep runs on the accumulating buffer B of the zoom point, and the processing sweep, if one is running,
on the other buffer, so the two never share a sub-array. Nothing else reaches the sub-arrays of B in a receive
bank during the pick. The update pipeline is empty from the retirement of the coarse fence on, because nothing
behind the fence is issued, and it stays empty until ``i_pick_done``. Inside the pick sweep the read of cycle t and
the clear of cycle t, which belongs to the bin read in cycle t-2, are two bins apart in sweep order, and two bins
apart always lie in different sub-arrays, also across a slot boundary (bins 63 and 0, or 64 and 1). Both sweeps
therefore run at full rate beside each other.

The pick must end within PICK_CYCLES = 1,024 cycles of the coarse marker. Ingress pushes the coarse fence three
cycles after the marker, each bank drains at most 32 entries in front of it, the pick sweep takes 520 cycles and
its data arrives 4 cycles after the last read, and lrp_zoom needs 14 cycles after the last bin. With idle banks
``i_pick_done`` comes 548 cycles after the marker. A bank waits at most once per entry, so 32 entries in front of
the fence delay the pick by at most 64 cycles, and it ends about 612 cycles after the marker at the latest.

Initial clear
-------------

The first cycle with ``i_rst_n`` high is cycle 0. In cycles 0 to 2,047 every sub-array of both buffers of every
bank is written with zero at address n in cycle n (reference sub-arrays only for n < 256). ``o_init_done`` is high
from cycle 2,048 until the next reset, and both buffers become FREE in that cycle. Before that no entry may be
pushed and no sweep started (assertions). The FIFOs, pipelines and sweep are empty after reset.

Memory errors
-------------

Every read is decoded in its wrapper (doc/spec/ecc.rst). A corrected read gives the written data, and an update
writes its whole word back, so a single flipped bit is gone after the next update of the bin. An uncorrectable
read marks the channel of the bin in the buffer read. There are 2 x 66 marks, one per buffer and channel: receive
channel ``8 slot + bank`` and reference channel ``64 + (bank - 8)``.

.. list-table::
   :header-rows: 1

   * - Uncorrectable read
     - Value used
     - Mark set
   * - update (stage 3)
     - zero as the old value, the hits are added to it and a valid word is written
     - end of cycle t+4
   * - sweep
     - zero count and zero residual on ``o_sweep_data`` or ``o_ref_data``
     - end of the cycle in which the bin is put out
   * - pick sweep
     - zero count and zero residual on ``o_pick_data``
     - end of cycle r+5+n

``o_sweep_ecc[l]`` and ``o_ref_ecc[i]`` are the ecc flags of the bin put out beside them: 1 when the bin's own
read was uncorrectable or the channel's mark in the swept buffer is set. The mark is cleared at the end of the
cycle that puts out the last bin of the channel (bin 1,023 of its slot, of slot 0 for the reference channels),
and the clear wins over a set in that cycle. A mark therefore belongs to the point accumulated in the buffer and
swept next, and every bin of a channel after its first uncorrectable read carries the flag. The DMA takes the same
flags for dump words.

The sweep reads every word of the processing buffer, bins outside the gates and unused zoom pages included, and
clears it, so both buffers are read, corrected and rewritten in every point.

Scrubber. The histogram scrubber of doc/spec/ecc.rst runs while ``i_ecc_cfg.hist_scrub`` is 1 and the histogram
is idle: ``i_arm`` low, ``i_running`` low (ingress in IDLE), ``i_ctx_busy`` low (no context in use), every bank
idle (FIFO, issue register and stages empty), no sweep running (``o_sweep_busy`` low), no pick in progress and
``o_init_done`` high. ``i_arm`` is the CTRL.ARM register, which is 1 from the cycle after the access cycle of the
write, so the scrubber issues no read from that cycle on. In a cycle in which the scrub timer ticks it reads word
``A mod depth`` of all 80 sub-arrays and writes zero to them in the next cycle. ECC_CFG refuses INTERVAL = 0, so
a read never meets the write-back of the one before.

Counting. ``o_ecc_ev`` holds the corrected and uncorrectable reads issued in cycle t, in cycle t+6. Each bank
counts its eight sub-arrays and finds its lowest uncorrectable instance in cycle t+3, lrp_hist adds the ten banks
in cycle t+4, and the event is registered once more. The word of the first uncorrectable read is the address of
whichever reader issued it (update, sweep, pick sweep or scrubber).

Injection. ``i_ecc_inj`` is registered once. From the cycle its copy shows ARM with class HIST, the first cycle
with a write to any sub-array (update, sweep clear, pick clear, initial clear or scrub write) flips the mask into
the code word of the lowest instance written, and ``o_ecc_inj_done`` gives that instance and word in the next
cycle. No second injection is taken until the registered ARM has been low.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - i_upd_valid[10][4], i_upd[10][4]
     - in
     - entries per bank and lane
   * - o_fifo_level[10]
     - out
     - FIFO occupancy, registered
   * - o_init_done
     - out
     - initial clear complete
   * - o_fence_done, o_fence_buf
     - out
     - fence of a buffer retired from every bank
   * - o_sat_events[10]
     - out
     - saturated hits written this cycle per bank
   * - i_sweep_start, i_sweep_buf, i_sweep_ctx, i_sweep_dump
     - in
     - start of a sweep
   * - o_sweep_busy
     - out
     - sweep running
   * - o_buf_free[2]
     - out
     - buffer in state FREE
   * - i_chan_credit
     - in
     - bin 0 of a slot may issue
   * - o_slot_issue
     - out
     - bin 0 of a slot is read this cycle
   * - i_dump_ok
     - in
     - a bin of a dump point may issue
   * - o_sweep, o_sweep_data[8], o_ref_data[2]
     - out
     - swept bins, registered
   * - i_coarse_valid, i_coarse_ctx, i_coarse_buf
     - in
     - coarse marker accepted, its context and buffer
   * - i_pick_done
     - in
     - page masks written, the held receive banks resume
   * - o_pick_pos, o_pick_data[8]
     - out
     - bins of the pick sweep, registered
   * - o_sweep_ecc[8], o_ref_ecc[2]
     - out
     - ecc flags of the swept bins, with o_sweep_data and o_ref_data
   * - i_arm, i_running, i_ctx_busy
     - in
     - CTRL.ARM, ingress out of IDLE, a context in use (idle condition of the scrubber)
   * - i_ecc_cfg, i_ecc_inj
     - in
     - scrub configuration and armed injection from lrp_regs
   * - o_ecc_ev, o_ecc_inj_done
     - out
     - reads of class HIST, six cycles after their issue, and the write that took an injection

Assertions
----------

The RTL checks: no push beyond the FIFO room and no pop from an empty FIFO; hits in 1..4 for updates; at most one
access per sub-array per cycle (update read, update write, sweep read, clear, pick read, pick clear, initial
clear, scrub read and scrub write are exclusive); no read of a sub-array in the cycle it is written; the buffer
ownership rules above; a fence done for a buffer only while it is CLOSING.

For the memory errors the RTL checks that the read data of every wrapper arrives three cycles after its read and
is there when the update or sweep takes it, that the scrubber reads and writes only with the banks, sweep and pick
idle, never while armed and never at INTERVAL = 0, that at most one write per cycle takes a flip and only a write,
that an injection is taken once, and that the marks of a buffer are all clear after its sweep.

For the pick the RTL checks that one pick runs at a time, that coarse fences reach receive banks only and retire
only while the pick waits for them, that every entry pushed during a pick belongs to the picked buffer, that the
picked buffer is ACCUM or CLOSING, so the sweep of its previous point is over, and that the processing sweep is
then on the other buffer. In a bank a pick access finds the bank held and its pipeline empty, so it never meets an
update, and the pick sweep and the processing sweep never use one sub-array in one cycle. ``i_pick_done`` must come
while the banks are held, and no later than cycle t_c + 1,023 for a coarse marker in cycle t_c.

Formal proof
------------

``dv/formal/hist`` holds a SymbiYosys proof that the update pipeline loses and duplicates no increment. The harness
(``lrp_hist_fv``) instantiates two banks of one slot of 16 bins (sub-arrays of 4 words, so the initial clear takes
four cycles) with 4-entry FIFOs. Free inputs drive the four event lanes, each with a channel (0 or 1, which is the
bank), a bin, a residual and a valid bit, and a buffer select for the cycle. The events pass through
``lrp_ingress_merge``, the merge and steering module of ingress, so same-cycle hits to one bank and to both banks,
and hits that merge into one entry, reach the banks as they do in the design. The gates and checks of ingress are
not part of the harness: every valid event stands for an accepted event inside the gate. As ingress does with its
ready, the harness takes the events of a cycle only when every bank has room for its entries. A fence cycle pushes
a fence into lane 0 of both banks and carries no events. The initial clear writes a freely chosen word per bank
(the bank's ``i_init_data``, tied to zero in lrp_hist), so that bins can start close to saturation.

The sub-arrays are the real ``lrp_ram_ecc`` wrappers around a stand-in for ``lrp_ram_sp``
(``dv/formal/hist/lrp_ram_sp.sv``) that XORs a mask into the code word of every read on its way to the decode
stage. In the proof the mask is the free harness input ``i_read_flip``, one per cycle for every read of that
cycle, assumed to have at most one bit set. In simulation each stand-in draws its own mask at random.

One bin and buffer, chosen freely in the reset cycle, is tracked in both banks. Since the choice is free, the proof
holds for every bin. The harness keeps a shadow of the tracked bin of each bank. The accepted events of that bin in
a cycle are applied to it as hits in lane order by the saturation rule above, and the hits that find it full are
counted. When both banks are idle the harness may read the tracked bin through the sweep port, which also clears it,
as the sweep does. While a read-back is under way, events of the tracked buffer are not taken.

The properties that state the result compare the shadow with the design:

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - p_held
     - an idle bank holds the shadow in the tracked bin of its RAM
   * - p_value
     - the read-back equals the shadow at the read
   * - p_saturated
     - an idle bank has reported on ``o_sat``, at the writes of the tracked bin, exactly the hits that found the
       shadow full
   * - p_fences
     - an idle bank has retired every fence pushed
   * - p_sat_range
     - ``o_sat`` never exceeds 4
   * - p_corrected
     - after the initial clear no read decodes as uncorrectable

The other properties make the proof inductive. The harness queues every entry pushed into a bank, and records for
an entry of the tracked bin the value of the bin before and after it, taken from the shadow. Entries leave the
queue as the bank issues them, and the values follow them through stages 1 to 8. Most of these properties read
registers inside ``lrp_hist_bank`` and ``lrp_hist_fifo`` by name.

.. list-table::
   :header-rows: 1

   * - Property
     - Checks
   * - p_merged
     - an entry of the tracked bin, with its hits applied to the shadow, gives the shadow after the events of the
       cycle
   * - p_queue_level, p_queue_head, p_fifo
     - the queue holds level plus issue register entries; the FIFO holds the queued entries in order with
       consistent pointers, and the issue register holds the oldest; queued updates have hits 1 to 4 and bins of
       the bank
   * - p_pending
     - the newest queued entry of the tracked bin holds the shadow (or the value after the issued entries, if none
       is queued); each queued entry starts from the one before it and adds its own hits
   * - p_stage, p_stages
     - the stage registers hold exactly the updates issued, the registered matches of the issue register agree
       with the stages, and every update of the tracked bin forwards from the update issued before it at the right
       distance
   * - p_old, p_result, p_forward
     - in stage 4 the old value and the result of an update of the tracked bin are the recorded ones, and so are
       the results held in stages 5 to 8 for forwarding
   * - p_codewords
     - after the initial clear every word of both banks holds the code word of its data bits
   * - p_read_back_alone
     - while a read-back runs, the tracked bin has no entry queued or in flight
   * - p_written
     - with no update of the tracked bin in flight its RAM word holds the value after the issued entries; else the
       newest update in flight computes it
   * - p_sat_written, p_sat_flight, p_fence_count
     - saturated hits and fences are accounted for from push to write

The bank's own formal assertions (one access per sub-array and cycle, no read of a sub-array that is being
written) are part of the proof. The harness leaves the pick inputs of the banks open, so their default values keep
the pick sweep idle, and it pushes no coarse fence. The proof therefore covers the update pipeline of a receive
bank without a pick. The pick sweep and the hold are covered by the unit test.

.. list-table::
   :header-rows: 1

   * - Task
     - Method
     - Result
   * - prove
     - k-induction over 6 cycles, with a base case of 6 cycles from reset (smtbmc with Bitwuzla and with Boolector
       in parallel, the first to finish decides)
     - every assertion holds in every reachable state, without a bound
   * - cover
     - cover traces from reset (smtbmc with Yices), 20 cycles
     - a full FIFO; four entries into one bank and entries into both banks in one cycle; an entry of four merged
       hits; stage-4 results of the tracked bin after forwarding at distance 1 to 5 and after a sub-array wait;
       an idle bank after saturated hits; a read-back after updates; a read-back while a bank is busy; a
       corrected read

``make formal`` runs both tasks in parallel and fails unless both end with PASS, so an undecided induction fails
it. The induction step over the full six cycles takes nearly all of the time.

Simulation and the proof share the harness. ``hist_fv_sim`` (``dv/formal/hist/tb_lrp_hist_fv.sv``) runs it at
32-entry FIFOs for 60,000 cycles with random events, where every property and cover point is a concurrent
assertion or cover property. Two assertions run in simulation only. ``p_held_every`` keeps a shadow of every bin
of both banks, adds the accepted events to it one hit at a time, and compares all of them with the RAM of an idle
bank. A proof with such shadows of all 64 bins did not get past 8 cycles of a bounded check within several
minutes, which is why the proof tracks one bin. ``p_drained`` requires a bank to be idle after
``2 * (FIFO depth + 1) + 7`` cycles without a push. It is not inductive without a bound on the work left in a bank,
so the proof leaves it out. ``p_stages`` shows instead that the issue register waits only while stage 5 writes,
and nothing issues while it waits, so a wait ends within five cycles.
