Lahnstein-LRP interface specification
=====================================

Lahnstein-LRP is the digital half of a direct time-of-flight lidar receiver. It takes TDC timestamps of 66 channels
on four event lanes, accumulates them over a point of SHOTS laser shots into histograms of 1,024 bins of 2 ns per
channel, and reduces the histogram of every receive channel to at most four calibrated echoes. Channels 0 to 63 are
receive channels. Channels 64 and 65 are reference channels, which see the outgoing laser pulse through an internal
optical path and give the reference time of the point. The results of a point are written to memory as 64 records of
64 bytes through a descriptor ring. Firmware controls the block through APB registers and one interrupt.

Long-range zoom points range to 4.096 us of round trip (about 600 m) with the same 1,024 bins per channel. Their
first shots build a coarse histogram of the whole range, and the remaining shots fill 2 ns bins only on the parts of
the range in which the coarse histogram found returns.

The coincidence filter gives every echo its support, the number of neighbouring records (the channels beside it in
the same point, and the same and the neighbouring channels in the previous point) that hold an echo at nearly the same
range. It can flag echoes without support or remove them, so firmware can range at a lower threshold without more
false echoes.

Shot coding fires the laser of each shot at a pseudo-random delay within its period, which the front end asks of the
block on the shot code port. Timestamps still count from the block's own fire, so another lidar firing at the same
rate is spread over the span of the code instead of forming a peak. The local threshold keeps such a spread floor
from passing as echoes.

The Cartesian transform turns every reported echo into a position x, y, z from its range, a table of two angles per
receive channel and the scan angle of its point, which the block samples on ``i_scan_angle``. Its points are written
as long records of 128 bytes.

Times are given in TDC LSB (62.5 ps) or in 1/16 LSB (3.906 ps). A bin is 32 LSB, or 512 in 1/16 LSB. All multi-byte
values in memory are little endian.

Data flow
---------

.. code-block:: text

   events x4 --+
   markers ----+--> ingress --> 10 bank FIFOs --> histogram banks (two buffers each)
   temp code --+       |                               | sweep, bin by bin
                       v                               v
               sequencer, contexts      8 lanes: pile-up --> background, filter, candidates
                       |                               |
   APB, irq <----> registers, health                   v
                                              merge (channel order) --> centroid
                                                                          |
               reference banks --> reference time --------------------> calibration
                                                                          |
                                                                          v
                                                          point store <--> coincidence filter
                                                                          |
                                             scan angle, angle table --> transform
                                                                          |
                                        table image, descriptors <--> DMA --> records,
                                                                   AXI4     dump

Ingress checks every event, frames the shots into points and pushes histogram updates into the FIFOs of ten banks
(eight receive banks and two reference banks). Every bank has two buffers. While one point accumulates into one
buffer, the buffer of the previous point is swept bin by bin and cleared. In a zoom point the accumulating buffer is
also read and cleared once in mid-point by the pick, which selects the parts of the range that the rest of the point
accumulates. Each of eight processing lanes takes the bins of its bank, corrects pile-up, estimates background and
threshold, filters the counts and holds echo candidates. The channel results are put into channel order, measured
(centroid, signal count and width), calibrated against the reference time and the point's coefficients, judged by
the coincidence filter against their neighbours, cut to ECHOES, formatted as records and written through the AXI
master.

Each point owns a context, which holds its configuration, temperature code, point number, buffer, factory bits,
coefficient set and, in a zoom point, fine-shot count. There are four contexts, so up to four points can be in flight
at once (accumulating, closed, sweeping and draining). Everything a point produces depends only on its own context.

Clocking and reset
------------------

The block has one clock, ``i_clk`` (533 MHz, 1.876 ns), and one synchronous active-low reset, ``i_rst_n``. The APB
and AXI ports are synchronous to ``i_clk``, and every input is sampled on its rising edge.

``i_rst_n`` is registered once at the port and once more for each unit, so the logic sees it RESET_LATENCY = 2
cycles late. If ``i_rst_n`` is low in cycles a to b, the block is in reset in cycles a + 2 to b + 2. In cycles a and
a + 1 it works on as before, and a transfer completed on a port in those cycles is taken by the logic and then lost
to the reset like any other state. Cycle 0 is the first cycle in which the block is out of reset, the third cycle in
which ``i_rst_n`` is high. A low pulse of one cycle on ``i_rst_n`` resets the block fully, also from power-up.

The block has a single reset domain, so the reset acts on the whole block. It returns every register to its reset
value, clears every counter, INT_STATUS and HEALTH_STATUS, empties every FIFO and pipeline, frees all four contexts
and leaves ingress disarmed. The point number restarts at 0 and the buffer alternation at buffer 0. The DMA forgets
every descriptor, DESC_TAIL becomes 0 and the ring is not halted. AXI transactions outstanding at the reset are
abandoned, so the memory side must be reset with the block. Copy 0 of the calibration table becomes the active copy,
SHADOW_READY becomes 0 and the drift filter invalid. In cycles 0 to 1,071 the table clear writes the code word of
zero into every word of both table copies (Memory protection), so until the first load the table reads as zero
offsets, gain deviations and walk entries; release 1.4.1 left the contents undefined. Neither copy of the angle table is valid, and its SHADOW_READY and SWAPS
are 0. In cycles 0 to 2,047 every histogram buffer is cleared (the initial
clear), and INIT_DONE reads 1 from cycle 2,048.

.. table:: Ports in and after reset

   ==========================================  ========  ==============================================================
   Port                                        In reset  After reset
   ==========================================  ========  ==============================================================
   ``o_tdc_ready``, ``o_mrk_ready``            low       low during the initial clear, high at the earliest in cycle
                                                         2,049
   ``o_pready``                                low       an access whose setup cycle is cycle 0 is served normally and
                                                         sees the reset values
   ``o_awvalid``, ``o_wvalid``, ``o_arvalid``  low       low until descriptor activity begins
   ``o_bready``, ``o_rready``                  low       ``o_bready`` high from cycle 0, ``o_rready`` high only while
                                                         read data is awaited
   ``o_irq``                                   low       low until an enabled interrupt bit is set
   ``o_code_req_ready``                        low       low during the initial clear, high from cycle 2,049
   ``o_code_rsp_valid``                        low       high only for the answer of a request transferred after the
                                                         reset
   ``i_scan_angle``                            ignored   read only in the cycles of accepted markers, so not before
                                                         cycle 2,049
   ==========================================  ========  ==============================================================

The ten handshake outputs of the table other than ``o_irq`` are each the output of the unit behind the port,
gated by a register that is low exactly in the cycles in which that unit is in reset. No output depends on
``i_rst_n`` without a register between them. No port accepts a transfer while the block is in reset, and the event
and marker ports accept none until the initial clear has ended. In cycles a and a + 1 every output still follows the
logic.

Ports
-----

.. table:: Event, marker and temperature ports

   ===============  ===  ======  ============================================
   Name             Dir  Width   Description
   ===============  ===  ======  ============================================
   ``i_clk``        in   1       clock
   ``i_rst_n``      in   1       synchronous reset, active low
   ``i_tdc_valid``  in   4       event valid, one bit per lane
   ``i_tdc_data``   in   4 x 32  event word per lane
   ``o_tdc_ready``  out  4       event ready, registered, all four bits equal
   ``i_mrk_valid``  in   1       shot marker valid
   ``i_mrk_tag``    in   8       shot tag of the marker
   ``o_mrk_ready``  out  1       marker ready, equal to ``o_tdc_ready[0]``
   ``i_temp_code``  in   12      die temperature code, sampled every cycle
   ===============  ===  ======  ============================================

.. table:: Scan angle port

   ==================  ===  =====  ==========================================================================
   Name                Dir  Width  Description
   ==================  ===  =====  ==========================================================================
   ``i_scan_angle``    in   16     scan angle of the encoder, 2^16 per turn, read in marker cycles (Scan angle)
   ==================  ===  =====  ==========================================================================

.. table:: APB4 slave and interrupt

   =======================================  ===  ======  =============================================================
   Name                                     Dir  Width   Description
   =======================================  ===  ======  =============================================================
   ``i_psel``, ``i_penable``, ``i_pwrite``  in   1 each  APB control
   ``i_paddr``                              in   12      byte address, an offset with bits [1:0] set is undefined
   ``i_pwdata``                             in   32      write data
   ``i_pstrb``                              in   4       ignored, every write writes the whole register
   ``i_pprot``                              in   3       ignored
   ``o_prdata``                             out  32      read data
   ``o_pready``                             out  1       transfer done
   ``o_pslverr``                            out  1       access refused, valid with ``o_pready``
   ``o_irq``                                out  1       level interrupt, high in the cycle after INT_STATUS &
                                                         INT_ENABLE is nonzero (Interrupts)
   =======================================  ===  ======  =============================================================

.. table:: Shot code port

   ======================  ===  =====  ================================================================
   Name                    Dir  Width  Description
   ======================  ===  =====  ================================================================
   ``i_code_req_valid``    in   1      request valid
   ``i_code_req_tag``      in   8      shot tag T of the request
   ``o_code_req_ready``    out  1      request ready, registered
   ``o_code_rsp_valid``    out  1      answer valid, CODE_LATENCY cycles after the request
   ``o_code_rsp_tag``      out  8      tag of the answered request
   ``o_code_rsp_delay``    out  7      delay d(T) in time bins of 2 ns, 0 to 127
   ======================  ===  =====  ================================================================

The AXI4 master carries no AxLOCK, AxQOS, AxREGION, user or WID signals.

.. table:: AXI4 master

   ============================  ===  =====  ====================================================
   Name                          Dir  Width  Description
   ============================  ===  =====  ====================================================
   ``o_awvalid``, ``o_arvalid``  out  1      address valid
   ``i_awready``, ``i_arready``  in   1      address ready
   ``o_awid``, ``o_arid``        out  4      always 0
   ``o_awaddr``, ``o_araddr``    out  32     burst start address, 16-byte aligned
   ``o_awlen``, ``o_arlen``      out  8      beats minus one, 0 to 15
   ``o_awsize``, ``o_arsize``    out  3      always 4 (16 bytes)
   ``o_awburst``, ``o_arburst``  out  2      always INCR
   ``o_awcache``, ``o_arcache``  out  4      always 4'b0011
   ``o_awprot``, ``o_arprot``    out  3      always 0
   ``o_wvalid``                  out  1      write data valid
   ``i_wready``                  in   1      write data ready
   ``o_wdata``                   out  128    write data, byte 0 of a beat in [7:0]
   ``o_wstrb``                   out  16     always all ones
   ``o_wlast``                   out  1      last beat of a burst
   ``i_bvalid``                  in   1      write response valid
   ``o_bready``                  out  1      write response ready
   ``i_bid``                     in   4      write response ID
   ``i_bresp``                   in   2      write response, SLVERR or DECERR is an error
   ``i_rvalid``                  in   1      read data valid
   ``o_rready``                  out  1      read data ready
   ``i_rid``                     in   4      read ID
   ``i_rdata``                   in   128    read data
   ``i_rresp``                   in   2      read response, SLVERR or DECERR is an error
   ``i_rlast``                   in   1      last beat of a burst
   ============================  ===  =====  ====================================================

Events and markers
------------------

An event transfers on lane l in a cycle with ``i_tdc_valid[l]`` and ``o_tdc_ready[l]`` high. Within one cycle lane
order 0 to 3 is the arrival order. The lanes are independent, so any subset can carry an event in a cycle.

.. table:: Event word

   =======  ========  =============================================================================
   Bits     Field     Meaning
   =======  ========  =============================================================================
   [31]     flag1     the TDC dropped later events of this channel in this shot, informational only.
                      Timestamp bit 15 instead while ZOOM_CFG.ENABLE is 1 (Long-range zoom points)
   [30]     flag0     TDC conversion error
   [29:22]  tag       shot tag
   [21:15]  channel   0 to 63 receive, 64 and 65 reference, 66 to 127 illegal
   [14:5]   bin       timestamp bits [14:5], 2 ns bins 0 to 1,023, the time bin of a point without zoom
   [4:0]    residual  timestamp bits [4:0], 62.5 ps steps within the bin
   =======  ========  =============================================================================

The timestamp counts 62.5 ps steps from the fire time of its shot. A marker transfers in a cycle with
``i_mrk_valid`` and ``o_mrk_ready`` high and carries the tag of one shot. The source must keep this ordering
contract:

* there is exactly one marker per shot, and tags count up by one per shot, modulo 256;
* the marker of a shot is presented only after every event of that shot has been transferred;
* events of the next shot may transfer in the same cycle as the marker, and they belong to the next shot.

The marker of shot k therefore closes shot k. A source that breaks the contract causes tag and marker errors.

Shot framing and point sequencing
---------------------------------

In this section ARM(t) is the value of CTRL.ARM at the start of cycle t, so a write of ARM counts from the cycle
after its access cycle.

Framing
~~~~~~~

Ingress is in one of three states. The state changes at the end of a cycle and the change is decided with ARM of
that cycle.

=====  ==================================  =========================================================================
State  Meaning                             Leaves it
=====  ==================================  =========================================================================
IDLE   disarmed                            to SYNC at the end of a cycle t with ARM(t) = 1
SYNC   armed, waiting for the sync marker  to IDLE when ARM(t) = 0. A marker accepted with ARM(t) = 1 is the sync
                                           marker, starts point 0 and moves to RUN
RUN    a point is open                     the marker of the point's SHOTS-th shot closes the point. With ARM(t) = 1
                                           the next point starts at once and ingress stays in RUN. Otherwise ingress
                                           goes to IDLE
=====  ==================================  =========================================================================

The sync marker is counted in CNT_MARKER_DISARMED and only sets the open tag (below). Point 0 consists of the shots
after it, including the events transferred in its own cycle. A marker accepted in IDLE, or in SYNC with ARM(t) = 0,
is counted in CNT_MARKER_DISARMED and does nothing else. STATUS.RUNNING is high in SYNC and RUN, STATUS.SYNCED in
RUN.

Clearing ARM therefore ends acquisition at the next point close. A point that has started always completes. In SYNC
the clear takes effect at once. A closing marker accepted with ARM(t) = 1 while no start is possible (which needs
ARM to have been low in the cycle before) moves ingress to SYNC instead, and the next marker syncs again.

Tags and event checks
~~~~~~~~~~~~~~~~~~~~~

The open tag is the tag of the open shot. The sync marker and every marker accepted in RUN set it to the marker's
tag plus one, modulo 256. A marker accepted in RUN whose tag differs from the open tag before it is a marker error.
It counts in CNT_MARKER_ERR and sets the point flag MARKER_ERR of the point whose shot it closes. It still closes
the open shot and counts as one shot of the point. An event is checked against the open tag as it stands after the
marker of its own cycle.

Every transferred event has exactly one outcome. The conditions are tested in the order of the table, and GATE_LO,
GATE_HI and MODE are those of the point the event belongs to. In the table t is the time bin of the event. The
phases, pages and fold bins of a zoom point are defined under Long-range zoom points.

.. table:: Event outcomes

   =====  ========================================  ========================================  ==============  ==========
   Order  Condition                                 Outcome                                   Counter         Point flag
   =====  ========================================  ========================================  ==============  ==========
   1      disarmed: ingress in IDLE or SYNC         discarded                                 CNT_DISARMED
          outside the sync marker's cycle, or the
          cycle of a closing marker that starts
          no point
   2      flag0 set                                 discarded                                 CNT_TDC_ERR     EVENT_ERR
   3      channel above 65                          discarded                                 CNT_CHAN_ERR    EVENT_ERR
   4      tag differs from the open tag             discarded                                 CNT_TAG_ERR     TAG_ERR
   5      channel 64 or 65, zoom point, t > 1,023   discarded                                 CNT_GATED
   6      channel below 64 and t > GATE_HI          discarded                                 CNT_GATED
   7      channel below 64, t < GATE_LO,            discarded                                 CNT_GATED
          MULTI_EVENT
   8      channel below 64, zoom point, PICK        discarded (guard event)                   CNT_ZOOM_GUARD
   9      channel below 64, zoom point, COARSE,     accumulated into the coarse fold bin      CNT_ACCEPTED
          t < GATE_LO
   10     channel below 64, zoom point, COARSE      accumulated into coarse bin t[10:5]       CNT_ACCEPTED
   11     channel below 64, zoom point, FINE,       accumulated into the fold bin of the run  CNT_ACCEPTED
          FIRST_PHOTON, t < GATE_LO or page of t    that holds the lowest selected page at
          not selected, and a page at or above      or above the page of t
          the page of t selected
   12     channel below 64, zoom point, FINE,       accumulated into bin 128 s + t[6:0]       CNT_ACCEPTED
          page of t selected
   13     channel below 64, zoom point, FINE        discarded (out)                           CNT_ZOOM_OUT
   14     channel below 64, t < GATE_LO,            accumulated into bin GATE_LO - 1          CNT_ACCEPTED
          FIRST_PHOTON
   15     otherwise                                 accumulated into bin t                    CNT_ACCEPTED
   =====  ========================================  ========================================  ==============  ==========

Every accumulated event adds its residual to its bin. Flag1 alone has no effect. Rules 5 and 8 to 13 apply only in
zoom points, where rule 14 never applies. Reference channels are gated only by rule 5. With GATE_LO = 0 rules 9 and
14 never apply.

Points and contexts
~~~~~~~~~~~~~~~~~~~

A point is SHOTS shots of its own configuration (8 to 256). It closes at the marker of its SHOTS-th shot, and the
next point starts with the shot after it. The point start cycle is the cycle after the cycle of the marker that
starts the point (the sync marker or the closing marker of the previous point). In the point start cycle the point's
context latches:

* every shadowed register as it stands in that cycle, so a write whose access cycle is the marker cycle or earlier
  belongs to the starting point, and a write in the point start cycle or later belongs to the next one;
* the value of ``i_temp_code`` in that cycle;
* the point number, which counts points started since reset from 0;
* the buffer index, which alternates between 0 and 1 from point to point across disarm and rearm;
* the factory bits (Factory calibration);
* ZOOM_CFG.ENABLE, which makes the point a zoom point;
* the first-point mark, set in every point started by a sync marker (Framing), which is the first point after an
  arming, and clear in every point started by the closing marker of the point before it. A run whose ARM is
  cleared and set again before its next point start goes on without a new mark.

The point flags TAG_ERR, MARKER_ERR and EVENT_ERR collect the errors of the point's events and markers. They are
complete at the close, where a nonzero set raises IRQ_EVENT_ERR. CNT_POINTS counts closed points. At the close the
context of a zoom point also takes the point's fine-shot count.

A point can start only when its buffer is free, a context is free and no pick is running (Long-range zoom points). In
normal operation a pick has always ended by then, and the last condition only holds back points whose shots are much
shorter than a pick. A buffer is free from the cycle after the last clear of its sweep. A context is released in the
cycle in which the DMA receives the B response of the point's descriptor write-back, discards the last record of a
dropped or aborted point, or aborts a point whose records are all written. It is still in use in the two cycles after
that cycle and free from the third, for the point start (decided in the cycle of the starting marker), STATUS, the
lock of DMA_BASE and DMA_SIZE, the ENABLE rule of ZOOM_CFG and the ring flush. The releases of one cycle take effect
one per cycle, lowest context first, so a context released together with others, or while earlier releases wait,
becomes free correspondingly later. The free context with the lowest number is taken.

Backpressure
~~~~~~~~~~~~

``o_tdc_ready`` and ``o_mrk_ready`` are one register. They are high in cycle t+1 exactly when all of these held in
cycle t:

* the block out of reset and the initial clear complete;
* for every bank b, the bank FIFO occupancy at the start of cycle t (the entry held at the head until it is taken is
  not counted) plus the entries of bank b still inside ingress is at most 27. Every event transferred in cycle a whose
  channel (0 to 65, before any check or merge) maps to bank b counts from cycle a up to the cycle before its push. The
  entries pushed into bank b in cycle t count, and a fence counts in the three cycles before its push, a coarse fence
  only in the eight receive banks;
* no marker that closed a point or ended the COARSE phase of a zoom point was accepted in cycle t, because a fence
  needs a cycle of its own;
* ingress is not start-blocked. It is start-blocked when ARM(t) = 1, no start is possible, and either it is in SYNC
  after cycle t, or it is in RUN and the next accepted marker will close the point.

During the last shot of a point ready therefore stays low until a buffer and a context are free and no pick is
running. Each cycle in which ready is low because ingress was start-blocked in RUN in the cycle before counts once in
CNT_OVERRUN and sets HEALTH_STATUS.OVERRUN. This includes the last low cycle, whose start-block has already ended.
The first such cycle after a point start raises IRQ_OVERRUN. Start-blocking in SYNC is not an overrun. No accepted
event is ever lost.

The bank FIFO figures behind the rule are given under Histogram accumulation.

Histogram accumulation
----------------------

Receive channel c is held in bank ``c mod 8``, slot ``c / 8``. Channel 64 is held in bank 8 and channel 65 in bank
9. A bin holds a 10-bit count, saturating at 1,023, and a 15-bit sum of the residuals of its counted hits.

The accumulated events of one cycle that have the same channel and bin (the bin given by rules 9 to 15) are merged
into one update of 1 to 4 hits, which keeps their residuals in lane order. For an update of h hits with residuals r0
to r(h-1) on a bin holding (cnt, rsum), let ``k = min(h, 1023 - cnt)``. The bin becomes
``(cnt + k, rsum + r0 + ... + r(k-1))``, and the other ``h - k`` hits count in CNT_SATURATED without adding their
residuals. The hits are therefore applied in lane order while the count is below 1,023. Updates of one bin take
effect in transfer order, so the final value of a bin equals the sequential application of its events in transfer
order, lane order within a cycle.

Each bank has a FIFO of 32 entries. The updates of one cycle for one bank are pushed in the lane order of their first
events, and the events of cycle t are pushed in cycle t+4, after a stage that looks up the page masks of zoom points
in every point. For a marker that closes a point in cycle t, a fence entry is pushed into every bank FIFO in cycle t+4
and the updates of the events of cycle t follow in cycle t+5, so the fence lies between the last updates of the
closing point and the first of the next. For the coarse marker of a zoom point in cycle t, a coarse fence is pushed
into each of the eight receive bank FIFOs in cycle t+4, and the updates of the events of cycle t follow in cycle t+5.
A bank takes one entry per cycle from its FIFO. An entry pushed into an empty FIFO of an idle bank is taken two cycles
later. The bank skips a cycle when the entry at the head must read the sub-array (bin bits [1:0], same buffer) that
the entry taken five cycles earlier writes in that cycle, unless the head entry's bin is still in the bank's pipeline,
in which case it takes the pipeline value and never waits.

The sweep of a closed point starts when its fence has left every bank, the previous sweep has ended and the DMA has
answered the point's claim (Ring and claims). In a zoom point the close fence leaves the receive banks only after the
pick has ended. Points are swept in the order in which they closed. The sweep reads slots 0 to 7 and within a slot
bins 0 to 1,023 of the eight receive banks in lockstep, 8,192 bins, and the two reference banks with the bins of slot
0. Every bin is cleared as it is swept, and the buffer is free from the cycle after the last clear. Bin 0 of a slot
is read only when the lanes have room for a new channel, and in DUMP mode each bin only when the dump path has room,
so the sweep may pause but never loses a bin.

Long-range zoom points
----------------------

A zoom point is a point that starts while ZOOM_CFG.ENABLE is 1. It ranges over 4.096 us of round trip with the
1,024 bins of its buffer. The first COARSE_SHOTS shots accumulate a coarse histogram of 64 bins of 64 ns for every
receive channel. The pick then reads the coarse histograms and selects for each channel up to eight pages of 256 ns
around its strongest coarse returns. The remaining shots accumulate bins of 2 ns on the selected pages only, and
the point is processed from these bins. Reference channels are not zoomed. Rules that this section and the
sentences marked for zoom points elsewhere do not change hold for zoom points as for every point.

Time bins and gates
~~~~~~~~~~~~~~~~~~~

While ENABLE is 1, bit 31 of the event word is timestamp bit 15 instead of flag1. The time bin of an event is
ts[15:5] (0 to 2,047) in a zoom point and ts[14:5] (0 to 1,023) in other points, and its residual is ts[4:0] in
both. GATE_LO and GATE_HI are time bins of 11 bits. In a point without zoom a gate value above 1,023 acts as 1,023,
so any GATE_HI from 1,023 to 2,047 passes every event there. The reset value of GATE_HI ends the gate at time bin
1,023 in zoom points too, and firmware sets GATE_HI to 2,047 for the full range.

A reference event of a zoom point is accumulated at its time bin in every phase when that bin is at most 1,023, and
gated otherwise (rule 5). The reference time, the reference monitor and the reference histograms in DUMP mode are
those of a point without zoom.

The TDC die changes the meaning of bit 31 with its own long-range mode. ENABLE can therefore change only while
acquisition is stopped and no point is in flight (Registers), and firmware switches the die in the same interval.

Phases
~~~~~~

With C the COARSE_SHOTS of the point, the coarse marker is the marker of shot C, accepted in cycle t_c. The guard
marker is the first marker of the point accepted in cycle t_c + PICK_CYCLES or later, with PICK_CYCLES = 1,024, and
m is the number of the shot that it closes. The shots of a zoom point fall into three phases.

.. table:: Phases of a zoom point

   ======  ==============  ===========================================================================
   Phase   Shots           Receive events that rules 6 and 7 pass
   ======  ==============  ===========================================================================
   COARSE  1 to C          accumulated into the coarse histogram (rules 9 and 10)
   PICK    C + 1 to m      guard events, discarded and counted in CNT_ZOOM_GUARD (rule 8)
   FINE    m + 1 to SHOTS  mapped through the channel's page mask, or counted out (rules 11 to 13)
   ======  ==============  ===========================================================================

The events of a marker's cycle belong to the shot after it, so the events of cycle t_c are guard events and those
of the guard marker's cycle are fine events. The phases therefore change only between whole shots. The fine-shot
count of the point is N_f = SHOTS - m. When the point closes before a guard marker is accepted, or the guard marker
is the closing marker, the FINE phase is empty and N_f = 0. Such a point is a ZOOM_SHORT point. It closes, is
processed and is written like every other point, none of its receive channels has an echo, and its records carry
the ZOOM_SHORT flag. N_f is known at the close and kept in the point's context. COARSE_SHOTS is at most SHOTS / 2,
so the coarse marker never closes its point.

When the markers of a point are at least PICK_CYCLES apart, the guard marker is the marker of shot C + 1. The point
then has exactly one guard shot and N_f = SHOTS - C - 1.

Coarse histogram and pick
~~~~~~~~~~~~~~~~~~~~~~~~~

In the COARSE phase a receive event with time bin t is accumulated into coarse bin k = t[10:5] (timestamp bits
[15:10]), which is held at bin k + 1 of the channel. In FIRST_PHOTON mode an event below GATE_LO is accumulated into
the coarse fold bin, bin 0 of the channel, so the coarse bins hold only events in the gate. Coarse bins saturate
like every bin.

For the coarse marker, ingress pushes a coarse fence into the FIFO of each receive bank (Histogram accumulation).
Once the coarse fence has left all eight receive banks, the pick sweep reads bins 0 to 64 of slots 0 to 7 of the
point's buffer in the eight receive banks in lockstep, 520 cycles, and clears every bin as the processing sweep
does. The pick sweep never pauses. It runs beside the processing sweep of the other buffer, in DUMP mode too, and
neither sweep delays the other. A receive bank takes no entry behind the coarse fence until the pick has ended. The
pick ends when it has written the page masks of all 64 receive channels, at the latest in cycle
t_c + PICK_CYCLES - 1, and it runs from the cycle after the coarse marker up to and including the cycle in which
it ends, so a point start decided in that cycle still waits.

The pick shows at the ports only through its results. These are the page masks, which decide the outcome of every
fine event and are written out in DUMP mode (Point buffer), and two bits per receive channel that the point keeps:
coarse saturation, set when a coarse bin or the coarse fold bin has count 1,023 (SATURATED), and the coarse stuck
condition (Health monitor). The coarse histogram itself is neither processed nor dumped.

For a receive channel, h(k) is the count of coarse bin k (0 to 63) and h_f the count of the coarse fold bin, which is
0 in MULTI_EVENT mode. Coarse bin k is a candidate when all of these hold:

* ``h(k) >= MIN_COUNT`` and ``h(k) >= 1``;
* ``h(k) >= h(k-1)`` for k > 0, and ``h(k) > h(k+1)`` for k < 63;
* in FIRST_PHOTON mode, ``D(k) > 0`` with ``D(k) = N_c - S(k)``, where N_c = COARSE_SHOTS and S(k) is h_f plus the
  counts of coarse bins 0 to k-1.

The coarse fold bin is never a candidate and is not a neighbour of coarse bin 0. In MULTI_EVENT mode a candidate
with a larger count ranks higher. In FIRST_PHOTON mode, with ``h'(k) = min(h(k), D(k))``, candidate a ranks higher
than candidate b when ``h'(a) D(b) > h'(b) D(a)``. This is the order of the Coates-corrected coarse counts, in
which a bin with h >= D counts as saturated, so a far surface under pile-up is not outranked by the near slope.
Both products are at most 2^14, because D is at most N_c. Of two candidates of equal rank the earlier coarse bin
ranks higher. The eight highest-ranked candidates are kept, or all of them when there are fewer.

Page j covers time bins 128 j to 128 j + 127 (j = 0 to 15), which are coarse bins 4 j to 4 j + 3. The page mask of
a channel has bit j set when page j is selected, and it starts empty. The kept candidates are taken in rank order.
The candidate at coarse bin k needs page q = k / 4 (rounded down), page q - 1 as well when k mod 4 = 0 and q > 0,
and page q + 1 as well when k mod 4 = 3 and q < 15, so that it has at least one coarse bin of margin on both sides.
When the mask with the needed pages added has at most eight bits set, the pages are added. Otherwise the candidate
is skipped and the next one is taken. A candidate whose pages are all selected already thus adds nothing and is
never skipped. A candidate needs at most two pages, so the four highest-ranked candidates are always placed. A
channel without a candidate selects no page.

The masks are held for each buffer, so the pick of one point never changes the masks that ingress or the processing
of another point reads. In a ZOOM_SHORT point every mask counts as empty for processing and in the mask block.

Fine accumulation
~~~~~~~~~~~~~~~~~

With n the number of selected pages of a channel, segment s of the channel (bins 128 s to 128 s + 127) holds the
s-th lowest selected page for s < n and is unused for s >= n. Bin 128 s + o of a used segment whose page is q has
time bin 128 q + o, so the buffer order of the bins is their time order. A used segment s > 0 continues its
predecessor when its page is one above the page of segment s - 1. A run is a longest sequence of used segments in
which every segment after the first continues its predecessor. The fold bin of a run is bin 0 of its first segment.

In the FINE phase a receive event with time bin t lies on page p = t[10:7]. An event in the gate on a selected page
is accumulated into bin 128 s + t[6:0], where s is the number of selected pages below p. In FIRST_PHOTON mode an
event below GATE_LO, or on a page that is not selected, is accumulated into the fold bin of the run that holds the
lowest selected page at or above p, when there is one, because the running sum of the pile-up correction needs every
earlier detection of the shot. A fine event that is neither mapped nor folded is discarded and counted in
CNT_ZOOM_OUT. This is the case for an event on a page that is not selected in MULTI_EVENT mode, for an event above
the highest selected page, and for every fine event of a channel without a selected page. In MULTI_EVENT mode an
event below GATE_LO is gated as in every point. A fold bin also takes the events of its own time bin, and bin 0 of
a segment that continues its predecessor is an ordinary bin.

Timing for firmware
~~~~~~~~~~~~~~~~~~~

The shot period of zoom points must exceed 4.1 us, so that every return out to 4.096 us is timed in its own shot.
The block does not check this, and an event belongs to the shot in which the TDC die reports it. At such a period
the markers are more than PICK_CYCLES apart and every point has one guard shot. With COARSE_SHOTS = 8, a 600 m point
of 32 shots at 200 kHz has 8 coarse, 1 guard and 23 fine shots and takes 160 us. At 32 shots and four echoes the
records of a zoom point are in memory about 21 us after its last shot is fired, within the 25 us target, because
the window of the last shot grows to 4.1 us while the sweep still takes 8,192 cycles from the close.

Processing
----------

Every receive channel of a point is processed once, with the configuration of the point's context. Lane l processes
channel 8 s + l of slot s bin by bin, h being the count and r the residual sum of a bin. Every channel yields a
result, with no echo when none passes, and the results are put back into channel order.

A bin is valid when it lies in [GATE_LO, GATE_HI] and is not a floor bin (below). Bins outside 0 to 1,023 are
invalid. In FIRST_PHOTON mode the fold bin GATE_LO - 1 is therefore invalid, but its count still enters the running
sum of the pile-up correction.

In a zoom point the sweep keeps its order and length, and each bin of a used segment has the time bin given under
Fine accumulation. A bin is valid when its segment is used, its time bin lies in [GATE_LO, GATE_HI], it is not a
floor bin and, in FIRST_PHOTON mode, it is not the fold bin of a run. The bins of unused segments hold zero, are
invalid and are never floor bins. Peak positions are time bins (0 to 2,047), so echo times and ranges are absolute,
and the near test, the ties and the echo order below compare time bins.

.. table:: Number formats

   =======================  =====================================================================
   Quantity                 Format
   =======================  =====================================================================
   working count c          unsigned 16 bits, 4 fractional bits (1/16 count)
   running sum S            unsigned 20 bits, whole counts
   block sum, background B  unsigned 22 bits, sum of c over 64 bins, read as 1/1024 count per bin
   root q                   unsigned 16 bits
   threshold T              unsigned 23 bits, 1/1024 count per bin
   filter output f          unsigned 27 bits
   =======================  =====================================================================

Pile-up correction
~~~~~~~~~~~~~~~~~~

Every bin gets two corrected counts. The working count c is used by background, filter, candidates and threshold.
The fine count cf (unsigned 20 bits, 8 fractional bits, 1/256 count) is used only by the centroid, signal and width.

In MULTI_EVENT mode, and in FIRST_PHOTON mode with PILEUP = NONE, ``c = 16 h`` and ``cf = 256 h``. In FIRST_PHOTON
mode with PILEUP = COATES the Coates estimate ``-N ln(1 - h / (N - S))`` is formed, with N = SHOTS (N_f in a zoom
point) and S the sum of h over bins 0 to b-1 of the channel (every bin, valid or not). With D = N - S as a signed
value, the cases are tested in order:

=========  ==================  ==================  ==========
Case       c                   cf                  PILEUP_SAT
=========  ==================  ==================  ==========
D <= 0     0                   0                   no
h >= D     65535               2^20 - 1            yes
otherwise  steps 1 to 4 below  steps 1 to 4 below  no
=========  ==================  ==================  ==========

1. ``x = floor(65536 (D - h) / D)``, a fraction with 16 fractional bits (256 to 65536).
2. ``y = -ln(x / 65536)`` with 16 fractional bits, 20 bits, as computed by the logarithm below.
3. ``p = N y``, in 2^-16 count.
4. ``c = min(floor((p + 2048) / 4096), 65535)`` and ``cf = min(floor((p + 128) / 256), 2^20 - 1)``.

The logarithm is table based and exact as follows. For x = 65536, y = 0. Otherwise let e be the number of positions
x must be shifted left to bring its leading one to bit 16 (1 to 8), m the 16 bits below that leading one,
i = m[15:10] and s = m[9:0]. With ``base(i) = round(2^16 log2(1 + i/64))`` (i = 0 to 64),
``slope(i) = base(i+1) - base(i)``,

* ``L = floor((1024 base(i) + 512 + slope(i) s) / 1024)``, log2 of the mantissa in 2^-16,
* ``G = floor(45426 L / 4096)``, its natural logarithm in 2^-20,
* ``y = floor((726817 e + 8 - G) / 16)``.

A bin is a floor bin when the mode is COATES and D < NS_FLOOR (signed compare). A floor bin keeps its c but is
invalid for background, filter and window, and it sets FLOOR_HIT of its channel.

Background and threshold
~~~~~~~~~~~~~~~~~~~~~~~~

The channel is split into 16 blocks of bins [64 j, 64 j + 63]. Block j is included when ``64 j >= GATE_LO``,
``64 j + 63 <= GATE_HI`` and none of its bins is a floor bin. B is the smallest sum of c over an included block. With
no block included, B = 0 and the channel has NO_BG. In a zoom point block j is included when all its 64 bins are
valid, which leaves out the blocks of unused segments and, in FIRST_PHOTON mode, the first block of every run. The
threshold is

* ``q = floor(sqrt(1024 B))``,
* ``T = B + floor(K q / 16)``, with K the Q4.4 field DET_CFG.K.

Local threshold
~~~~~~~~~~~~~~~

With DET_CFG.LOCAL = 1 every entry of the candidate list at the end of the channel gets its own threshold. Let j be the
block of the entry's bin in the channel's buffer (bin ``64 j`` to ``64 j + 63`` of the sweep, which is its time bin in
a point without zoom).

Every block k has a count v_k of its valid bins (Processing) and the sum V_k of c over those bins. A block with
``v_k >= 16`` gives a local sum, its sum scaled to 64 bins by a constant reciprocal table:

* ``R(v) = floor(524288 / v)`` for v = 16 to 64, an unsigned 16-bit table (R(16) = 32768, R(64) = 8192),
* ``U_k = floor((V_k R(v_k) + 4096) / 8192)``.

``U_k = V_k`` when all 64 bins are valid, and U_k never exceeds 64 times the largest c of the block, so it fits the
22 bits of a block sum. A block with fewer than 16 valid bins gives no local sum. B keeps its own rule over included
blocks (Background and threshold).

Block k is a member of the entry's level when

* k = j - 1, j or j + 1, and 0 <= k <= 15;
* block k gives a local sum;
* in a zoom point, for k /= j, blocks j and k lie in the same run, so the first bin of block max(j, k) is not the
  first bin of a segment that does not continue its predecessor.

L is the largest U_k of the members, and with no member L is not defined. The entry's level is ``M = max(B, L)``, or
B without L, and its local threshold is

* ``q_e = floor(sqrt(1024 M))``,
* ``T_e = M + floor(K q_e / 16)``.

T_e is never below T, so an entry that passes its local threshold also passes T. Each entry that passes T but not
T_e increments CNT_LOCAL_REJECT by one. With LOCAL = 0, T_e = T for every entry, nothing is counted and the
candidates are exactly those of a point without the local threshold.

A flat floor of 128 bins or more, such as a lidar without coding spread by our coding at SPAN 7, fills at least one
of the blocks j - 1, j and j + 1 of any bin inside it, whatever its alignment to the blocks and to the gate, so
every entry inside or at the edge of the floor is tested against a level that holds the floor. A block that the
gate or a fold bin cuts still counts, scaled to 64 bins. A lidar with its own coding is spread as a triangle over
2^(SPAN+1) - 1 bins (Shot coding), whose tails put less into the blocks around its centre. The level is only as good
as the floor estimate of one point, so K must be chosen for the shot count, higher at low SHOTS, where the floor of
a point is a few counts per block.

Smallest echo. The level includes the entry's own block, so an echo raises its own level. Take a floor of μ counts
per bin in blocks j - 1 to j + 1 and in the block of B, and an echo of n counts within block j. With LOCAL the echo
passes when

* ``TAPSUM B + 1024 G n >= TAPSUM T_e(B + 16 n)``,

where ``B = 1024 μ``, ``G n = sum over k of TAP_k e(p + k - 3)`` is the filter output of the echo's own counts
e(x) at its peak p, and ``T_e(M)`` is the formula above. With κ = K / 16 and ``g = G / TAPSUM`` (the share of the
echo's counts that the filter sees at its peak, 1/2 for an echo in one bin under taps 1, 2, 1), this is close to
``n >= n_L`` with

* ``n_L = (κ² / 64 + sqrt(κ⁴ / 4096 + 4 a² κ² μ)) / (2 a²)``, ``a = g - 1/64``,

against ``n >= n_B = κ sqrt(μ) / g`` for T alone. An echo of n_B <= n < n_L counts is rejected and counted in
CNT_LOCAL_REJECT. At μ = 0.1, K = 5 and taps 1, 2, 1 an echo in one bin needs 4.2 counts with LOCAL against 3.2
without.

Masking. A stronger echo of n_s counts in block j - 1, j or j + 1 raises the entry's level by about 16 n_s, so a
weaker echo within one block (128 ns, about 19 m) of it can be rejected where B alone would have passed it, and it
is then counted in CNT_LOCAL_REJECT. The rule above decides exactly which.

List places. The candidate list is filled by filter output before any level is known (Filter and candidates), so
the local maxima of a floor take places in the list like any other maxima. An echo elsewhere in the channel whose
filter output is below that of eight held maxima loses its place, and it is not reported even when it would pass
its own threshold. LOCAL removes false echoes on a floor. It does not win back the sensitivity for echoes as weak as
the floor's own maxima, while an echo whose filter output exceeds them keeps its place and is tested as usual.

Filter and candidates
~~~~~~~~~~~~~~~~~~~~~

With c'(x) = c(x) for a valid bin and 0 otherwise, the filter output of bin b is
``f(b) = sum over k = 0..7 of TAP_k c'(b + k - 3)``. The taps are unsigned bytes (DET_TAPS0 and DET_TAPS1) and
TAPSUM is their sum. A valid bin b is a local maximum when ``f(b) > 0``, ``f(b) >= f(b-1)`` and ``f(b) > f(b+1)``,
where the condition on an invalid neighbour holds. A channel without signal, or with TAPSUM = 0, therefore has no
maximum. In a zoom point a bin in another run than b counts as invalid for f(b), for the maximum test of b and for
the window of b, so each run is searched as if it were the whole channel.

The candidate list holds up to eight entries (p, f) and is empty at the start of each channel. Local maxima are
offered in ascending bin order. A held entry (p_h, f_h) is near a new maximum (p, f) when
``p - p_h <= PULSE_WIDTH``.

1. If a near entry has ``f_h >= f``, the new maximum is dropped.
2. Otherwise a near entry, if any, is removed and the new maximum is inserted.
3. Otherwise, with fewer than eight entries held, the new maximum is inserted.
4. Otherwise the weakest entry (lowest f, on a tie the latest bin) is replaced when the new f is larger, and the new
   maximum is dropped when it is not.

Held entries are therefore always more than PULSE_WIDTH bins apart, and at most one entry is near. Each inserted
entry keeps a window of bins p-3 to p+3 with, per bin, a valid bit and its h, r and cf (all zero for an invalid bin).

Echo selection
~~~~~~~~~~~~~~

At the end of the channel an entry passes when ``64 f >= T_e TAPSUM``, where T_e is T, or with DET_CFG.LOCAL = 1 the
entry's local threshold (Local threshold). Passing entries are never within PULSE_WIDTH of each other, because of the
capture rule, so no merge is left to do. Every passing entry is a candidate of the channel, up to eight. Candidate
ranks run from 0 for the largest f up among the passing entries, on a tie the earlier bin first. Every
candidate is measured and calibrated, in ascending bin order, and the cut to ECHOES is made after the coincidence
filter (Echo cut). With the filter off the cut keeps the ECHOES best-ranked candidates, so the records are those of
a selection of the n = min(passing, ECHOES) entries with the largest f.

A channel has the SATURATED flag when any of its bins, valid or not, has h = 1,023, or in a zoom point when the pick
found a coarse bin or the coarse fold bin of the channel at 1,023. It has PILEUP_SAT when any bin has a saturated c.

Centroid, signal and width
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each candidate at bin p is measured over the window bins p + d with ``|d| <= W`` (W = DET_CFG.WINDOW) that are
valid. Such a bin is used. Every sum below runs over the used bins and takes the fine count cf of each bin.

The residual term r'_f is 256 r in MULTI_EVENT mode. In FIRST_PHOTON mode it is ``floor(m cf / 64)`` with the mean
residual ``m = floor(64 r / h)`` (1/64 LSB, 0 for h = 0, saturated to 2047), which scales the residual sum to the
corrected count.

====  ===========================  ===================
Name  Definition                   Unit
====  ===========================  ===================
v_d   ``4 cf - B``                 1/1024 count
S0    sum of v_d                   1/1024 count
Sdc   sum of ``d cf``              1/256 count x bin
M     sum of ``64 d + 31``
R     sum of r'_f                  1/256 count x LSB
S1x2  ``256 Sdc + 8 R - M B``      1/2048 count x LSB
====  ===========================  ===================

All sums are exact. S1x2 is 2048 times the moment ``sum(32 d c + r' - bg (32 d + 15.5))`` with bg = B / 1024. A
candidate with S0 <= 0 is dropped. It has no time and no range, takes no echo slot in the record and takes its place
in the echo cut, where it sets ECHO_DROPPED. Otherwise

* ``j = max(0, bits(S0) - 22)``, where bits(S0) is the bit length of S0, so j is 0 to 3,
* ``z = sgn(S1x2) floor((floor(8 |S1x2| / 2^j) + floor(S0_j / 2)) / S0_j)`` with ``S0_j = floor(S0 / 2^j)``,
* ``time16 = 512 p + z``, clamped to [0, 2^20 - 1], or to [0, 2^21 - 1] in a zoom point,
* ``sig = floor(S0 / 1024)``, saturated to 65535.

z is 8 S1x2 / S0 rounded half away from zero, with both operands first cut so that the divisor fits 22 bits. For
j = 0 it equals ``sgn(S1x2) floor((16 |S1x2| + S0) / (2 S0))`` exactly.

The width is the full width at half maximum of the used values v_d around the centre value V = v_0. It is 0 when the
centre bin is not used or V <= 0. Otherwise the right edge is found from the smallest k in 1..W for which bin +k is
unused or ``2 v_k < V``:

=============  ========================================================================================
Case           Right edge e_R in 1/512 bin
=============  ========================================================================================
no such k      512 W
bin +k unused  512 (k - 1)
2 v_k < V      ``512 (k - 1) + floor(512 a / b)`` with ``a = 2 v_(k-1) - V``, ``b = 2 (v_(k-1) - v_k)``
=============  ========================================================================================

The left edge e_L is found in the same way from bins -k, and ``width = e_R + e_L`` in 1/16 LSB.

Reference time
--------------

The reference channels are swept with slot 0. For each reference channel the largest count h in [REF_LO, REF_HI] is
found, the earliest bin on a tie. The channel has a time when that count is at least REF_MIN and at least 1. The
centroid uses bin p and its neighbours p-1 and p+1 when they lie in [REF_LO, REF_HI] and in 0 to 1,023. With H the
sum of the used counts, ``Hd = h(p+1) - h(p-1)`` over the used neighbours and Hr the sum of the used residual sums,

* ``X = 32 Hd + Hr``,
* ``z = sgn(X) floor((32 |X| + H) / (2 H))``,
* ``t = 512 p + z``, clamped to [0, 2^20 - 1].

This is the centroid arithmetic above with B = 0, W = 1 and MULTI_EVENT weighting, in every mode.

With nom64 and nom65 the interpolated offsets of rows 64 and 65 of the point's coefficient set (1/256 LSB,
Coefficient snapshot), the reference time t_ref of the point in 1/16 LSB is:

====================  =====================================  ========
Channels with a time  t_ref                                  REF_LOST
====================  =====================================  ========
both                  ``floor((t64 + t65) / 2)``             0
64 only               ``t64 + floor((nom65 - nom64) / 32)``  0
65 only               ``t65 + floor((nom64 - nom65) / 32)``  0
none                  ``floor((nom64 + nom65) / 32)``        1
====================  =====================================  ========

A lone channel thus stands in for the mean with the nominal difference of the two channels, and a point without a
reference uses the nominal reference time, ``t_nom = floor((nom64 + nom65) / 32)``. The reference time of another
point is never used.

The reference events are also watched shot by shot. For each reference channel and shot the monitor notes whether an
accumulated event with a bin in [REF_LO, REF_HI] was seen, and the smallest and largest such bin. At the close of
the shot, a channel with no such event counts one missing pulse. In MULTI_EVENT mode a channel whose largest and
smallest bin differ by more than PULSE_WIDTH counts one double pulse. The counts of a point saturate at 255 and go
into the record header. Every counted case increments CNT_REF_MISSING or CNT_REF_DOUBLE and raises IRQ_REF_FAULT,
and a nonzero count sets REF_FAULT on the point. Events transferred in the cycle of a marker belong to the next
shot.

Calibration
-----------

Table
~~~~~

The table image is 1,072 words of 32 bits. Word ``16 ch + k`` holds ``{gain_dev[15:0], offset[15:0]}`` of channel ch
(0 to 65) at breakpoint k (0 to 15). Word ``1056 + j`` holds ``{walk[2j+1], walk[2j]}`` (j = 0 to 15). Offsets and
walk entries are signed, in 1/16 LSB. The gain is ``1 + g 2^-19`` with g signed. Rows 64 and 65 hold the nominal
reference times of the two channels as their offsets, and their gains are unused. Breakpoint k lies at temperature
code ``T_BASE + k 2^T_SHIFT``.

The table has two copies, active and shadow. A swap exchanges their roles and copies nothing.

Coefficient snapshot
~~~~~~~~~~~~~~~~~~~~

At each point start, after any swap of that start, the point's coefficient set is filled from the active copy. With
``d = temp - T_BASE`` (signed), S = T_SHIFT and ``L = 15 2^S``:

=========  ==========  =============  ============
Case       Row k       Weight w       TEMP_CLAMPED
=========  ==========  =============  ============
d < 0      0           0              1
d > L      15          0              1
d = L      15          0              0
otherwise  ``d >> S``  ``d mod 2^S``  0
=========  ==========  =============  ============

For the offset and the gain deviation alike, with a the value of row k and b that of row min(k+1, 15), the set holds
``16 a + floor(16 (b - a) w / 2^S)``, 21 bits signed. The interpolated offset is thus in 1/256 LSB and the
interpolated gain is ``1 + g_i 2^-23``. The 32 walk entries are copied unchanged. The point uses only this set, so a
table load or swap never mixes two tables within a point.

Drift filter
~~~~~~~~~~~~

The filter follows the deviation of the measured reference time from the nominal reference time of the point's
coefficient set, ``e = t_ref - t_nom`` (1/16 LSB, Reference time). The table therefore follows a change of
temperature at once, and the filter removes only the slow residual. The filter value f (34 bits signed, 1/65536 LSB)
has a valid bit. Both are cleared by reset, and the valid bit also by every point with TRACK = 0 and every point of
a factory run. The table epoch counts, without limit, the swaps and the factory result groups that write at least
one offset. Each coefficient set notes the epoch as its snapshot reads the table, and the filter notes the epoch of
the set of its last update. A point whose
set has another epoch than the filter's finds the filter not valid, because f holds a deviation from the old
nominal times. Points are handled in sweep order. The time used for the ranges of a point is t_use:

* TRACK = 0, or a point of a factory run: ``t_use = t_ref`` and DRIFT = 0. A factory run thus averages against
  the reference time of each point.
* TRACK = 1 and REF_LOST: ``t_use = t_ref``, the filter is neither used nor changed and DRIFT = 0.
* TRACK = 1 with a reference: ``f := 4096 e`` when the filter is not valid (it becomes valid), else
  ``f := f + ((4096 e - f) >> TRACK_SHIFT)`` with an arithmetic (flooring) shift. Then ``d = (f + 2048) >> 12``
  (flooring), ``t_use = t_nom + d`` and DRIFT = ``|d| > TRACK_MARGIN``.

The filter keeps 12 fractional bits below 1/16 LSB, so it does not lag a steady drift by whole steps at any
TRACK_SHIFT. A point with DRIFT sets the flag in all its records and raises IRQ_DRIFT once.

Range
~~~~~

The walk argument is the signal per shot in 1/16 count, ``u = floor(16 sig / N)`` with N = SHOTS (N_f in a zoom
point), with index ``j = u >> WALK_SHIFT`` and weight ``w = u mod 2^WALK_SHIFT``. For j >= 31 the walk is
``16 walk[31]``. Otherwise ``walk_i = 16 walk[j] + floor(16 (walk[j+1] - walk[j]) w / 2^WALK_SHIFT)`` in 1/256 LSB.
With the channel's offset_i and g_i:

* ``dt = time16 - t_use``, saturated to [-2^20, 2^20 - 1], or to [-2^21, 2^21 - 1] in a zoom point,
* ``X = 16 dt + floor(g_i dt / 2^19) - offset_i - walk_i`` (1/256 LSB),
* ``range16 = floor((X + 8) / 16)``.

Table loads, swaps and read-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TABLE descriptor writes its image into the shadow copy, word by word in ascending order. The load clears
SHADOW_READY at its start, which cancels a pending swap, and sets it after its last word. A load ended by an AXI
error leaves SHADOW_READY at 0, so an incomplete image is never swapped in. A ready shadow becomes active at the
next point start, unless a load starts in that same cycle. While ingress is neither in SYNC nor in RUN, no snapshot
is pending and no point start or load start occurs in the cycle, a ready shadow becomes active at once. Each swap
clears SHADOW_READY.

A load never writes a copy that a queued or running snapshot still has to read. A point's snapshot reads the copy
that was active at the point start, and when starts come closer together than a snapshot takes, the snapshots are
queued. The first word of a load is therefore not written until every snapshot queued or running in the cycle of
the load start has ended. The load start itself (SHADOW_READY cleared, pending swap cancelled) is not delayed.

TBL_DATA returns word TBL_ADDR.WORD of the active (TBL_ADDR.SHADOW = 0) or shadow copy, as the copies stand when the
read reaches the RAM. Table writes and snapshot reads go first, so the read may wait.

Factory calibration
~~~~~~~~~~~~~~~~~~~

Writing CAL_CTRL.FACTORY = 1 requests a run. The run begins at the next point start at which no table load is in
progress, and covers CAL_SHOTS shots rounded up to whole points. A load is in progress from its start up to and
including the cycle in which it sets SHADOW_READY, or until it ends on an AXI error. A load that began before the
request thus ends before the run, and its table either swaps in at the run's first point or was already active. With R set to CAL_SHOTS at the first point, a point of SHOTS S is the last of the run
when R <= S, and otherwise R := R - S. The points of the run carry the FACTORY record flag and are processed with
their own snapshots like any other point. The run ends after its last point has been calibrated, also when
acquisition was disarmed and rearmed in between. Its sums are formed whether or not the records are written.

Points flagged REF_LOST are left out of every sum and count, and N is the number of the run's points with a
reference. For each receive channel, every such point in which one of the channel's ECHOES best-ranked candidates
was not dropped adds ``v = floor((16 dt + floor(g_i dt / 2^19) - walk_i + 8) / 16)`` of the strongest of those (largest
sig, the earliest on a tie) to the channel's sum and one to its count. These are the echoes that the point would
report with the coincidence filter off, whatever COINC_CFG holds. v is the range of the echo without its offset, in 1/16 LSB, with dt
and walk_i as in the Range section. Row 64 + j sums the time t of reference channel j over the points with a
reference in which that channel had a time, and counts those points.

Each point of the run gives the breakpoint nearest to its temperature, ``k = min(15, (d + 2^S / 2) >> S)`` for
d >= 0 and k = 0 for d < 0, with d and S as in the Coefficient snapshot (2^S / 2 is 0 for S = 0). REF_LOST points
take part in this check. When every point gives the k of the first point, each channel with ``count >= 1`` and
``2 count >= N`` gets the offset ``m - 16 TARGET_T`` (receive channels) or m (rows 64 and 65), with
``m = floor(sum / count)``, saturated to 16 bits signed. The offset replaces the offset half of word 16 ch + k of
the active copy, and the gain half is kept. TARGET_T is read when the offsets are formed. CAL_FAIL then shows the
channels not written and IRQ_CAL_DONE is raised. When the breakpoint changed during the run, nothing is written, all
66 bits of CAL_FAIL are set, CAL_STATUS.FACTORY_ERR is set and IRQ_CAL_ERR is raised. CAL_FAIL holds until the end
of the next run.

The offsets are written as one group once no snapshot is queued or running. Until the group is complete no queued
snapshot starts and no swap takes effect. A point that starts meanwhile still takes a ready shadow (which clears
SHADOW_READY), and its snapshot runs after the group, from the copy that is active after that swap. A TABLE
descriptor taken while CAL_CTRL.FACTORY reads 1 (a run requested or busy) is not executed and is written back with
code CAL_BUSY, so a load can never replace the results of a run. Firmware posts it again after the run. A TABLE
descriptor is taken in the cycle in which the DMA decides on it, which is the cycle before its load starts, or the
cycle before its write-back is queued when it fails a check. A descriptor read ahead before the FACTORY write and
decided after it is therefore written back with CAL_BUSY. FACTORY_BUSY is high from the second cycle after the start cycle of the run's
first point until the group is written or the error is raised.

Coincidence filter
------------------

A real surface is seen by several neighbouring receive channels, which look along one line in channel order, and
again by the same channels in the next point of the scan. A false echo from ambient light is not. The filter gives
every candidate its support from the neighbouring records and decides whether it passes. It then makes the cut to
ECHOES. Every point passes the filter, and the point's COINC_CFG, latched into its context at its start, decides
how.

Neighbours and support
~~~~~~~~~~~~~~~~~~~~~~

The candidate list of channel c in a point holds the candidates of the channel that were not dropped by the centroid,
each with its range16 saturated to 22 bits, ``rs = min(max(range16, -2^21), 2^21 - 1)``. The lists are formed in every
point, also with ENABLE clear, in DUMP mode, in factory runs and in points that the DMA drops or aborts.

The neighbour records of channel c in point P are up to five lists, each enabled by a field of COINC_CFG:

======  ========================================  ===========
Field   Lists                                     Records
======  ========================================  ===========
SPACE   channels c - 1 and c + 1 of P             2
PREV    channel c of the previous point           1
DIAG    channels c - 1 and c + 1 of the previous  2
        point
======  ========================================  ===========

The previous point of P is the point that started just before P. P has no previous point when it carries the
first-point mark (the first point after an arming, which includes the first point after a reset) or when the point
before it carried ZOOM_SHORT. A point dropped or aborted by the DMA is still the previous point of the next one.

A neighbour record is absent when its channel lies outside 0 to 63, or when it belongs to the previous point and P has
none. Otherwise it is present. A present record supports candidate e when it holds a candidate e' with
``|rs(e) - rs(e')| <= 16 WINDOW``, so WINDOW = 0 asks for equal ranges. The support of e is the number of enabled neighbour records that are absent or
support e, 0 to 5. An absent neighbour thus counts as support, so channels 0 and 63 and the first point of a run are
never judged harder than the rest. Support is judged on the whole lists, before any candidate is removed and before
the cut, so a removed candidate still supports its neighbours and the outcome does not depend on processing order.

Candidate e passes when its support is at least NEED, or when STRONG is nonzero and ``sig >= STRONG``. With NEED
above the number of enabled records only strong candidates pass.

Echo cut
~~~~~~~~

The candidates of a channel are taken in rank order with a count k of used slots, starting at 0, until k = ECHOES or
none is left:

* a candidate dropped by the centroid increments k, sets ECHO_DROPPED and is not reported;
* with ENABLE = 1 and ACTION = DROP, a candidate that was not dropped and does not pass is removed. It does not
  count in k, is not reported, increments CNT_COINC_DROP and sets the record flag COINC_DROP;
* any other candidate is kept and increments k.

Candidates after the cut are not reported. In DROP mode every candidate that does not pass is removed, counted and
sets COINC_DROP, whether or not the cut would have reached it, so CNT_COINC_DROP counts each removed candidate once.
A candidate dropped by the centroid has no range, so it is never judged, removed or counted. Removed candidates are
counted in every point, dropped and aborted points included. The kept
candidates fill the echo slots in ascending bin order and ECHO_COUNT is their number. A channel whose candidates are
all removed has a record without echo. In FLAG mode no candidate is removed. With ENABLE = 0 the filter removes
nothing and writes no support, so the records are exactly those of a selection of the ECHOES best-ranked candidates.

With ENABLE = 1 the TIME word of each reported echo carries the support in bits [30:28] and the pass decision in bit
31 (1 for a candidate that passes), above time16 in bits [20:0]. In DROP mode every reported echo has bit 31 set.
With ENABLE = 0 bits [31:21] of TIME are 0.

Timing
~~~~~~

Channel c is decided once the last candidate of channel c + 1 has been calibrated, and channel 63 as soon as its own
candidates are. A record is therefore held until the next channel's candidates arrive, up to a slot of the sweep
(about 1,030 cycles) for channels 8 s + 7. The last record of a point is handed to the DMA at most 64 cycles after the
last candidate of channel 63 has been calibrated. A held channel keeps one of the four record credits of the merge, so
the channels of the last slot reach calibration later than without the filter, and the records of a point are
complete up to a few hundred cycles later than in release 1.1, in every point. Records keep their channel order and
there is one per channel and point.

Shot coding
-----------

The delay of a shot is a function of CODE_CFG and the shot's 8-bit tag T alone, and the block keeps no state for it.
Reset, tag resynchronisation and lost markers therefore never put the block and the front end out of step.

The code is built on permutations π_k of 0 to 2^k - 1, for k = 1 to 8, all defined by one rule. ``π_k(0) = 0`` and
``π_k(i) = s_(i-1)`` for i = 1 to 2^k - 1, where ``s_0 = 1`` and ``s_(i+1) = (2 s_i) mod 2^k`` when bit k - 1 of
s_i is 0 and ``((2 s_i) mod 2^k) xor F_k`` when it is 1. This is the state sequence of the k-bit Galois LFSR of a
primitive polynomial, which runs through all 2^k - 1 nonzero values.

.. table:: LFSR polynomials of the code

   ===  ===========================  =====
   k    Polynomial                   F_k
   ===  ===========================  =====
   1    x + 1                        0x01
   2    x^2 + x + 1                  0x03
   3    x^3 + x + 1                  0x03
   4    x^4 + x + 1                  0x03
   5    x^5 + x^2 + 1                0x05
   6    x^6 + x + 1                  0x03
   7    x^7 + x + 1                  0x03
   8    x^8 + x^4 + x^3 + x^2 + 1    0x1D
   ===  ===========================  =====

π_1 and π_2 are the identity. With n = SPAN, the tag splits into its low n bits ``x = T mod 2^n`` and its epoch
``e = floor(T / 2^n)``. The delay of tag T is

* ``w = π_8(π_8(e) xor SEED)``,
* ``a = w mod 2^n`` and ``b = floor(w / 2^(8 - n))``, the low and the high n bits of w,
* ``d(T) = π_n(π_n(x) xor a) xor b`` with CODE_CFG.ENABLE = 1,
* ``d(T) = 0`` with CODE_CFG.ENABLE = 0,

in time bins of 2 ns, 0 to 2^SPAN - 1. The code has these properties, which the unit test checks over every tag, SPAN
and SEED:

* within one epoch the 2^SPAN tags take every delay exactly once;
* any 2^SPAN consecutive tags (counted modulo 256) therefore take each delay at most twice, and once when they lie
  in one epoch, so a point of at most 2^SPAN shots uses each delay at most twice;
* any 256 consecutive tags take each delay exactly 2^(8 - SPAN) times, twice at SPAN 7;
* at SPAN 4 to 7, a and b together hold all of w, and the 256 SEEDs give 256 different orders of the delays in every
  epoch, so another lidar shares an epoch's order with ours only under our SEED;
* at SPAN 1 to 3 there are fewer orders than SEEDs (2, 4 and 64 per epoch), and orders repeat within 256 tags.

Against a lidar coded with another SEED the code promises no evenness. Its pulses move against our fire by the
difference of two delays, each spread evenly over 2^SPAN values, so over a point they form a triangle of
2^(SPAN+1) - 1 bins centred on its phase, with the random bunching of two unrelated codes.

Code port
~~~~~~~~~

A request transfers in a cycle with ``i_code_req_valid`` and ``o_code_req_ready`` high, one per cycle at most.
``o_code_req_ready`` is low in reset and during the initial clear and high from cycle 2,049 until the next reset, so
the port has no other backpressure. A request transferred in cycle t is answered in cycle t + CODE_LATENCY, with
CODE_LATENCY = 4, by ``o_code_rsp_valid`` high for one cycle with the request's tag and delay. Answers keep the
order of their requests. The port has no response ready, and the front end must take every answer in its cycle.
Requests in flight at a reset are not answered.

CODE_CFG is not shadowed and never read by the data path. The answer to a request transferred in cycle t uses
CODE_CFG as it stands in cycle t, so a write whose access cycle is w acts on the requests transferred from cycle
w + 1 on and on every answer given after cycle w + CODE_LATENCY.

Front end
~~~~~~~~~

The front end, which is outside the block, is expected to

* ask the delay of every shot on the code port before the shot's slot in its period, with the shot's tag;
* fire the laser of the shot d(T) x 2 ns after the slot, and start the shot's timestamps at that fire, so the
  shot's frame is still 1,024 time bins (2,048 in a zoom point) long and counts from the fire;
* fire a shot whose answer has not arrived in time with delay 0, which is measured correctly like any other shot;
* keep the shot period longer than the frame plus the span, 2.048 us + 2^SPAN x 2 ns (4.096 us + 2^SPAN x 2 ns in
  zoom points).

Event words, markers, gates, the FIRST_PHOTON fold, zoom phases and every record are the same with and without
coding. The last shot of a point fires up to 2^SPAN x 2 ns later in its period, which moves the point's last marker
and its records by the same amount.

Cartesian transform
-------------------

A scanner sweeps the line of the 64 receive channels across the scene, and an encoder reports its angle on
``i_scan_angle``. With XYZ_CFG.ENABLE = 1 the block turns every reported echo into a position x, y, z in the sensor
frame, from its range, the elevation and azimuth offset of its channel and the scan angle of its point, and writes a
long record of 128 bytes that holds the coordinates in its second half. Points with ENABLE = 0 give the records of
release 1.3.1 bit for bit.

Angles are 16-bit binary angles, 2^16 per turn (0.0055 degrees). A signed angle lies in -2^15 to 2^15 - 1, so
ε = 2^14 is +90 degrees and ε = -2^14 is -90 degrees.

Scan angle
~~~~~~~~~~

``i_scan_angle`` is level-valued like ``i_temp_code`` and may change in any cycle. The block reads it in two cycles
of every point:

* a_start, in the cycle of the marker that ends the shot before the point's first accumulating shot. In a point
  without zoom this is the marker that starts the point (the sync marker or the closing marker of the point before).
  In a zoom point it is the guard marker (Phases), because only fine shots make echoes;
* a_close, in the cycle of the marker that closes the point.

A ZOOM_SHORT point has no fine shot and takes a_start = a_close. The scan angle of the point is

``α = (a_start + floor(D / 2)) mod 2^16``, with ``D = ((a_close - a_start + 2^15) mod 2^16) - 2^15``,

the signed difference of the two samples, so a wrap through zero in either direction gives the angle between them.
The halving rounds toward minus infinity (D = 3 gives 1, D = -3 gives -2). α is kept in the point's context and
does not depend on ENABLE. XYZ_CFG is shadowed and latched at the point start like FRAME_CFG. Factory runs, zoom
points, the coincidence filter, shot coding and DUMP mode work with ENABLE set or clear.

Angle table
~~~~~~~~~~~

Row c of the angle table (c = 0 to 63) holds the elevation ε_c in bits [15:0] and the azimuth offset δ_c in bits
[31:16] of receive channel c, both signed. There are two copies, the active copy and the shadow. An ANGLE descriptor
loads an image into the shadow (Angle image), word c into row c in ascending order. The load clears SHADOW_READY at
its start, which cancels a pending swap, and sets it in the cycle after its last word has been written. A load ended
by an AXI error, and an ANGLE descriptor that fails its checks, leave SHADOW_READY at 0 and are never swapped in.
An ANGLE descriptor that fails its checks counts as a load start without words, so it also cancels a pending swap.
Angle loads do not touch the calibration table and wait for no snapshot, and the calibration table's loads, swaps
and factory writes do not touch the angle table.

The copies swap at the transform's own point boundary. Items reach the transform in point order (Timing, below), and
when the first item of a point arrives in cycle t with SHADOW_READY = 1 at the start of cycle t, the copies swap
before that item is transformed: the shadow becomes active, ACTIVE_VALID becomes 1, SHADOW_READY becomes 0 and SWAPS
increments modulo 256. Every item of the point then uses the copy that was active after the swap, so all echoes of
a point use one table, whatever the DMA does meanwhile. A load that ends in cycle t sets SHADOW_READY only from cycle
t + 1 and is swapped in at the next point. A load start in the cycle of a swap does not stop the swap, and its words
go to the new shadow (the copy that was active before the swap). The swap happens with ENABLE set or clear, and in
points that the DMA drops or aborts, because every point passes the transform.

After reset neither copy is valid, ACTIVE_VALID, SHADOW_READY and SWAPS are 0. Until the first swap every record of a
point with ENABLE = 1 carries the flag NO_ANGLE, and its coordinates are 0. A reset during a load ends the load with
the rest of the block, and the shadow is not ready after it.

Arithmetic
~~~~~~~~~~

For an echo of receive channel c with range range16 (1/16 TDC LSB) in a point with scan angle α, the transform uses
the range saturated to 22 bits, ``r = min(max(range16, -2^21), 2^21 - 1)``, and the azimuth
``az = (α + δ_c) mod 2^16``. The ideal result is

``ρ = r cos ε_c``, ``z = r sin ε_c``, ``x = ρ cos az``, ``y = ρ sin az``,

in 1/16 TDC LSB. The block computes it with two rotations, each a quadrant step followed by N = 24 micro-rotations,
and every result below is exact integer arithmetic. ``a >> i`` is the arithmetic shift (floor of a / 2^i).

A rotation of a value v (an integer) by an angle θ (16 bits, read unsigned) gives the pair (X, Y):

1. The quadrant ``q = floor(((θ + 2^13) mod 2^16) / 2^14)`` and the rest ``φ = ((θ + 2^13) mod 2^14) - 2^13``
   (-2^13 to 2^13 - 1, so θ = q 2^14 + φ modulo 2^16).
2. The start pair ``(x_0, y_0)`` is ``(v, 0)``, ``(0, v)``, ``(-v, 0)`` or ``(0, -v)`` for q = 0, 1, 2 or 3, and
   the angle rest is ``z_0 = φ 2^14``, in units of 2^-30 turn.
3. For i = 0 to 23, with ``s = +1`` when ``z_i >= 0`` and ``s = -1`` otherwise:
   ``x_(i+1) = x_i - s (y_i >> i)``, ``y_(i+1) = y_i + s (x_i >> i)``, ``z_(i+1) = z_i - s A_i``.
4. ``(X, Y) = (x_24, y_24)``.

The angle constants are ``A_i = round(2^30 atan(2^-i) / (2π))``:

.. table:: Angle constants A_i

   ==  ===========  ==  ===========  ==  ===========  ==  ===========
   i   A_i          i   A_i          i   A_i          i   A_i
   ==  ===========  ==  ===========  ==  ===========  ==  ===========
   0   134,217,728  6   2,669,960    12  41,722       18  652
   1   79,233,351   7   1,335,061    13  20,861       19  326
   2   41,864,727   8   667,541      14  10,430       20  163
   3   21,251,189   9   333,772      15  5,215        21  81
   4   10,666,833   10  166,886      16  2,608        22  41
   5   5,338,616    11  83,443       17  1,304        23  20
   ==  ===========  ==  ===========  ==  ===========  ==  ===========

The transform of one echo is:

1. ``(P, Z) = rotation of r 2^8 by ε_c``, which carries 8 guard bits below the unit;
2. ``(X, Y) = rotation of P by az``;
3. ``x = (X G2 + 2^38) >> 39``, ``y = (Y G2 + 2^38) >> 39`` and ``z = (Z G1 + 2^38) >> 39``,

with the gain constants ``G1 = 1,304,065,748`` and ``G2 = 791,897,753``, which are
``round(2^31 K)`` and ``round(2^31 K^2)`` for the gain ``K = prod(1 / sqrt(1 + 2^(-2i)), i = 0..23)`` of the
micro-rotations. The last step rounds to nearest, ties toward plus infinity. Every intermediate value fits 32-bit
signed words (``|z_i| < 2^29``), and x, y and z lie within ±2^21. Against the ideal result the error is below 1 unit
of 1/16 LSB at every angle and every r (0.76 at most in a random search of 200,000 cases), well inside the 4 units
that the tests allow.

With r = 0 every coordinate is 0. A negative range gives the point mirrored through the origin, up to the rounding
of the shifts, which is not symmetric, so x(-r) can differ from -x(r) by one unit. At ε = ±90 degrees the quadrant
step alone reaches the angle (φ = 0), the micro-rotations still run and leave ρ within a unit of 0, and x and y are
within a unit of 0. The same holds for az on a quadrant boundary.

Long record
~~~~~~~~~~~

With ENABLE = 1 every record of the point is 128 bytes. Bytes 0 to 63 are the record of Point buffer, unchanged but
for the flag NO_ANGLE. Bytes 64 to 127 hold four slots of 16 bytes, slot i for echo slot i of the first half:

.. table:: Coordinate slot i of a long record

   ================  =====  ===================================================================================
   Bytes             Field  Content
   ================  =====  ===================================================================================
   64+16i..67+16i    X      x of echo i, signed, 1/16 TDC LSB
   68+16i..71+16i    Y      y of echo i, signed
   72+16i..75+16i    Z      z of echo i, signed
   76+16i..79+16i    SCAN   α of the point in [15:0], SWAPS of the table used in [23:16], NO_ANGLE in [24],
                            other bits 0
   ================  =====  ===================================================================================

Slots i < ECHO_COUNT are filled, the others are 0. Under NO_ANGLE X, Y and Z are 0 and SCAN carries α, SWAPS = 0
and NO_ANGLE = 1. NO_ANGLE (FLAGS bit 15) is set in every record of a point with ENABLE = 1 that reached the
transform with no valid active copy after its swap decision, and never with ENABLE = 0.

Timing
~~~~~~

The transform sits between the coincidence filter and the DMA. Its input is the filter's output, at most one item
per cycle, one per kept echo and one for a channel without echo, in point order and within a point in channel and
slot order. The transform takes an item in every cycle and hands it on exactly XYZ_LATENCY cycles later, with and
without an echo and with ENABLE set or clear, so it never stalls and keeps the order. The first item of a point is
the first item of its channel 0. XYZ_LATENCY = 60 is about 0.11 us, and a long record takes four more beats on
the AXI write channel than a record of 64 bytes.

Memory protection
-----------------

Every SRAM macro word is stored under a SECDED code: the 80 histogram sub-arrays (class HIST), the two calibration
table copies (TABLE), the eight coefficient macros (COEF) and the eight dump buffer macros (DUMP). The codes, their
check matrices, the wrapper, the instance numbers, the counting rule, the injection, the scrubbers, the table clear
and the exact rules for flags, reference time, drift filter, factory sums and coincidence support are given in the
note ``spec/ecc.rst``, which is part of this specification. In short:

* A single-bit error is corrected wherever its word is read. Every histogram word is rewritten by the update
  pipeline, the sweep or the histogram scrubber, and every table word by the table scrubber.
* A double-bit error is detected. A histogram bin read as uncorrectable counts as zero count and zero residual and
  marks its channel; the record of a marked receive channel carries HIST_ECC; a marked reference channel has no
  time and every record of its point carries HIST_ECC. A table or coefficient word read as uncorrectable is used as
  read and sets CAL_ECC. A dump word sets its bit 31.
* Flops and the side queue of the transform are not covered.

.. table:: Record flags in byte 7

   ====  ========  ===============================================================================================
   Bit   Name      Set when (spec/ecc.rst, Records)
   ====  ========  ===============================================================================================
   3     HIST_ECC  the channel, a reference channel, or (coincidence filter on) a neighbour record it read was marked
   4     CAL_ECC   an uncorrectable table or coefficient word was used for the channel or for every channel
   ====  ========  ===============================================================================================

ECC_COUNT counts reads, every read issued to a macro once, in the cycle t + 6 of a read issued in cycle t, with
ECC_STATUS, ECC_LOG and the interrupt bits ECC_CE and ECC_UE at the same time. ECC_LOG is loaded by an
uncorrectable read whose class has its ECC_STATUS uncorrectable bit clear; among several in one cycle it takes the
lowest class and then the lowest instance. VALID is set with it and cleared only by reset.

The histogram scrubber runs while the histogram is idle and disarmed; it reads every word and writes zero, one word
per sub-array every 2^INTERVAL cycles, 0.246 ms per pass at INTERVAL = 6, and stops from the cycle after the access
cycle of a CTRL write with ARM = 1. The table scrubber reads one word every 2^INTERVAL cycles, and at most one every
four cycles, in a cycle with no other table access. It writes a corrected word back in a later free cycle unless its
copy was written meanwhile, and takes 0.257 ms per pass at INTERVAL = 6.

DMA and the descriptor ring
---------------------------

Descriptor
~~~~~~~~~~

.. table:: Descriptor (16 bytes)

   ====  =======  ===========================================================================================
   Word  Bits     Field
   ====  =======  ===========================================================================================
   w0    [31:0]   buffer address
   w1    [31:0]   buffer length in bytes
   w2    [3:0]    type: 1 POINT, 2 TABLE, 3 ANGLE, any other value is a wrong type
   w2    [31:4]   kept, written back as read
   w3    [0]      DONE, written as 1
   w3    [3:1]    code: 0 OK, 1 WRONG_TYPE, 2 SHORT, 3 MISALIGNED, 4 CAL_BUSY
   w3    [15:4]   written as 0
   w3    [31:16]  bits [15:0] of the point number for a descriptor taken by a point, 0 for a TABLE or ANGLE
                  descriptor
   ====  =======  ===========================================================================================

The write-back is one 16-byte beat to the descriptor's address with w0 to w2 as they were read and the new w3. The
checks are made in the order below, and the first that fails gives the code.

.. table:: Descriptor checks

   ========  ========================================  ==========
   Taken as  Condition                                 Code
   ========  ========================================  ==========
   POINT     type is not 1, 2 or 3                     WRONG_TYPE
   POINT     ``w0[5:0] != 0``                          MISALIGNED
   POINT     ``w1 < R``, or ``w1 < R + 270336`` for a  SHORT
             DUMP point, or ``w1 < R + 270464`` for a
             DUMP zoom point, with R = 4096, or 8192
             for a point with XYZ_CFG.ENABLE = 1
   TABLE     ``w0[3:0] != 0``                          MISALIGNED
   TABLE     ``w1 < 4288``                             SHORT
   TABLE     CAL_CTRL.FACTORY reads 1 when the TABLE   CAL_BUSY
             descriptor is taken
   ANGLE     ``w0[3:0] != 0``                          MISALIGNED
   ANGLE     ``w1 < 256``                              SHORT
   ========  ========================================  ==========

An ANGLE descriptor is executed during a factory run like at any other time, because the run writes only the
calibration table.

Ring and claims
~~~~~~~~~~~~~~~

Descriptor i lies at ``DMA_BASE + 16 i`` for i in 0 to SIZE-1. Firmware owns DESC_HEAD and the descriptors from
DESC_HEAD up to DESC_TAIL - 1, the hardware owns DESC_TAIL and the descriptors from DESC_TAIL up to DESC_HEAD - 1.
Indices wrap from SIZE-1 to 0, and the ring is empty when DESC_HEAD = DESC_TAIL, so at most SIZE-1 descriptors can
be posted. Firmware posts descriptors by writing them and then advancing DESC_HEAD, and must not change a
hardware-owned descriptor. DESC_HEAD only moves forward: a write that takes it back over hardware-owned descriptors
is not checked, and the ring's contents are then undefined. Descriptors are taken up and written back strictly in ring order. DMA_SIZE = 0 turns the
ring off.

Every point is claimed in sweep order before the first bin of its sweep, in every mode. A claim takes the oldest
descriptor not yet taken up:

1. If the ring is halted or holds no descriptor not yet taken up, the point is dropped.
2. A TABLE or ANGLE descriptor is executed (table load), or written back with its code when it fails its checks or
   a TABLE descriptor is taken during a factory run, and the claim goes back to step 1.
3. A POINT descriptor that passes its checks is taken by the point, whose records (and dump) go to its buffer.
4. Any other descriptor is taken with its error code and written back at once, and the point is dropped.

A dropped point increments DROP_COUNT and raises IRQ_DROP. It is still swept and its buffer cleared, and nothing of
it is written. A TABLE or ANGLE descriptor also executes when no claim is waiting, at once and whatever ARM is. A TABLE
descriptor posted behind unused POINT descriptors waits until points have taken them, and while disarmed firmware
can hand those back with a ring flush first. The DMA may read the next POINT descriptor ahead of its claim, and it
keeps that copy until it is used, the ring is flushed, an error is cleared or DMA_BASE or DMA_SIZE is written
(Registers).

Point buffer
~~~~~~~~~~~~

The record of receive channel c is written at ``w0 + 64 c`` as one 4-beat burst, in channel order. Beat k carries
bytes 16k to 16k+15 of the record, byte 0 in ``o_wdata[7:0]``. A long record (XYZ_CFG.ENABLE = 1, Long record) is
written at ``w0 + 128 c`` as two 4-beat bursts, bytes 0 to 63 at ``w0 + 128 c`` and then bytes 64 to 127 at
``w0 + 128 c + 64``. A write-back may be issued between the two bursts.

.. table:: Record (64 bytes)

   ==============  ===========  ====================================================================
   Bytes           Field        Content
   ==============  ===========  ====================================================================
   0..3            POINT        point number
   4..5            FLAGS        record flags, below
   6               CHANNEL      0 to 63
   7               ECHO_COUNT   bits [2:0], number of echoes kept by the echo cut (0 to 4); bit 3 HIST_ECC and
                                bit 4 CAL_ECC (Memory protection), bits [7:5] 0
   8..9            TEMP         temperature code of the point, 12 bits
   10..11          BG           ``floor(B / 64)`` (1/16 count per bin), which fits 16 bits
   12              REF_MISSING  missing reference pulses of the point, saturated at 255
   13              REF_DOUBLE   double reference pulses of the point, saturated at 255
   14..15          FINE_SHOTS   fine-shot count N_f of a zoom point, 0 in other points
   16+12i..19+12i  RANGE        echo i, range16, signed
   20+12i..23+12i  TIME         echo i, time16 in bits [20:0], with the support in [30:28] and the pass
                                decision in [31] when COINC_CFG.ENABLE = 1 (Echo cut), other bits 0
   24+12i..25+12i  SIGNAL       echo i, sig
   26+12i..27+12i  WIDTH        echo i, width
   ==============  ===========  ====================================================================

Echoes fill slots 0 to ECHO_COUNT-1 in ascending order of their peak bins, and the unused slots are zero.

.. table:: Record flags

   ======  ============  ============================================================
   Bit     Name          Set when
   ======  ============  ============================================================
   0       REF_LOST      the point had no reference time
   1       REF_FAULT     the point counted a missing or double reference pulse
   2       TEMP_CLAMPED  the point's temperature lay outside the table
   3       DRIFT         the drift filter left the margin in this point
   4       SATURATED     a bin of the channel has count 1,023
   5       NO_BG         no background block was included
   6       ECHO_DROPPED  a candidate that the echo cut reached had S0 <= 0
   7       TAG_ERR       the point had a tag error
   8       MARKER_ERR    the point had a marker error
   9       EVENT_ERR     the point had a flag0 or channel error
   10      PILEUP_SAT    a bin of the channel had h >= N - S in the Coates correction
   11      FLOOR_HIT     the channel had a floor bin
   12      FACTORY       the point belongs to a factory run
   13      ZOOM_SHORT    the zoom point had no fine shot
   14      COINC_DROP    the coincidence filter removed a candidate of the channel
   15      NO_ANGLE      the point has XYZ_CFG.ENABLE = 1 and no valid angle table (Long record)
   ======  ============  ============================================================

In DUMP mode the histogram of channel ch (0 to 65) follows the records at ``w0 + R + 4096 ch``, one 32-bit word per
bin in bin order, where R = 4096, or 8192 for a point with long records. The offsets below are given for R = 4096,
and a point with long records adds 4096 to each. A word holds the count in [9:0] and the residual sum in [30:16], and bit 31 is set when the bin was uncorrectable
in its bank or in the dump buffer (Memory protection); the other bits are 0. The 64 bins ``64 n``
to ``64 n + 63`` of a channel form block n and are written as one burst of 16 beats at
``w0 + 4096 (ch + 1) + 256 n``, bins 4k to 4k+3 in beat k. Blocks go out in sweep order (slot by slot, block by
block, channels 8 s to 8 s + 7 and then 64 and 65 in slot 0). A block that would cross a 4 KB boundary, which
happens when ``w0[7:6] != 0`` and ``(w0[11:8] + n) mod 16 = 15``, is split into ``16 - 4 w0[7:6]`` beats at its
address and ``4 w0[7:6]`` beats at the boundary. A DUMP sweep issues a bin only when the dump path has room, so it
takes about twice as long as a sweep without dump when the bus does not stall.

In a zoom point the receive histograms hold the bins of the buffer, segment by segment, and a mask block of 128 bytes
follows the histograms at ``w0 + 274432``. Bytes 2c and 2c + 1 of the block hold the page mask of receive channel c,
bit j set when page j is selected, and a ZOOM_SHORT point writes empty masks. The block is the first dump burst of
the point, 8 beats long, and is split into 4 beats at its address and 4 beats at the 4 KB boundary when
``w0[11:6] = 63``.

Table image
~~~~~~~~~~~

A TABLE buffer holds the image at w0, table word j at bytes ``4j`` to ``4j + 3`` (4,288 bytes). It is read as 268
beats in INCR bursts of ``min(16, beats left, 256 - addr[11:4])`` beats, so no burst crosses a 4 KB boundary.

Angle image
~~~~~~~~~~~

An ANGLE buffer holds the angle table at w0, row c at bytes ``4c`` to ``4c + 3`` (256 bytes, Angle table). It is
read as 16 beats in bursts of the same rule.

Write-back and AXI behaviour
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A descriptor is written back after the B responses of all its data writes (records and dump of a POINT, or the last
table word of a TABLE). A descriptor with an error code is written back when taken. Write-backs go in ring order,
one at a time. In the cycle after the OKAY B response of a write-back, DESC_TAIL has advanced by one and
IRQ_DESC_DONE is raised.

==================  =======  ===========================================================================
Transfer            Channel  Burst
==================  =======  ===========================================================================
descriptor read     AR, R    one beat at the descriptor's address
table image         AR, R    up to 16 beats, never across a 4 KB boundary
record              AW, W    four beats at ``w0 + 64 c``, or two bursts of four beats at ``w0 + 128 c`` and
                             ``w0 + 128 c + 64`` for a long record
histogram dump      AW, W    up to 16 beats, never across a 4 KB boundary
write-back          AW, W    one beat at the descriptor's address
==================  =======  ===========================================================================

At most one read burst and four write bursts (address issued, B not yet received) are outstanding. Write data
follows the order of the write addresses, and the beats of a burst are not interleaved with another burst. A new
burst is chosen only when no burst data is being sent, in the order of a ready write-back, a waiting record and a
dump burst. The beats of a dump burst may have gaps (``o_wvalid`` low). ``o_bready`` is high at all times out of
reset.

AXI errors
~~~~~~~~~~

A SLVERR or DECERR response (``resp[1]`` set) on R or B halts the ring. In the next cycle RING_HALTED is set,
DMA_ERR_ADDR holds the start address of the failing burst and IRQ_AXI_ERR is raised. A later error response while
halted changes nothing. At the halt:

* the descriptor in work is abandoned, and the rest of a read burst is accepted and discarded;
* no further write-back is issued, so the failing descriptor and every later one stay unwritten and DESC_TAIL does
  not move, while a write-back already issued completes normally;
* every point that holds a descriptor and is not yet written back is aborted. Its remaining records and dump data
  are discarded, its context is released, and it is not counted in DROP_COUNT.

While halted, every claim drops its point (counted), no descriptor is read and records are discarded. CTRL.ERR_CLEAR
ends the halt once no write-back and no read burst is outstanding, and the DMA then resumes at DESC_TAIL, so the
failing descriptor is read again. ERR_CLEAR while not halted does nothing.

Ring flush
~~~~~~~~~~

CTRL.RING_FLUSH hands every hardware-owned descriptor back unused by setting DESC_TAIL to DESC_HEAD. It is accepted
only when ingress is neither in SYNC nor in RUN, no context is in use, no claim is pending, no descriptor is being
read, executed (a table load included) or written back, the DMA holds no histogram data, and no AXI write of the DMA
is in flight (no AW or W beat is pending and every write burst issued has received its B response). Otherwise it is
refused and DMA_STATUS.FLUSH_REFUSED is set, which stays set until the next accepted flush. A descriptor read ahead
for a future claim does not refuse a flush, and it is forgotten. A flush may be accepted while the ring is halted.
The result shows in the cycle after the flush request, which is two cycles after the access cycle of the CTRL
write.

Histogram data or a write in flight can remain with no context in use only after a halt. A point aborted by the halt
can release its context before the DMA has discarded the rest of its histograms (DUMP) and before the record and
dump bursts already issued for it have sent their data and received their B responses. DMA_BUSY stays high until
then, so firmware can wait for DMA_BUSY = 0 before it requests the flush.

Registers
---------

Registers are 32 bits wide at 4-byte offsets. Bits not listed read as 0 and are ignored on write. An access to an
undefined offset, a write to a read-only register or a write of an illegal value ends with PSLVERR and has no
effect. Shadowed registers (access shadow) are read-write, read back the last written value at once and take effect
at the next point start (Points and contexts). A locked register is read-write while it is not locked.

.. table:: Register map

   ============  ================  ======  ============================================================================
   Offset        Name              Access  Fields [bits] (reset value)
   ============  ================  ======  ============================================================================
   0x000         ID                RO      0x4C520150
   0x004         CTRL              RW      ARM [0] (0). RING_FLUSH [1] and ERR_CLEAR [2]: a write of 1 requests the
                                           action, both read 0
   0x008         STATUS            RO      RUNNING [0], SYNCED [1], INIT_DONE [2], RING_HALTED [3], SHADOW_READY [4],
                                           FACTORY_BUSY [5], DMA_BUSY [6], number of contexts in use [11:8], free
                                           buffers [13:12] (one bit per buffer)
   0x010         FRAME_CFG         shadow  SHOTS [8:0] (32), MODE [12] (0, 0 MULTI_EVENT, 1 FIRST_PHOTON), PILEUP [13]
                                           (0, 0 NONE, 1 COATES), DUMP [14] (0), ECHOES [18:16] (4)
   0x014         FRAME_GATE        shadow  GATE_LO [10:0] (0), GATE_HI [26:16] (1023), time bins
   0x018         DET_TAPS0         shadow  TAP_k in [8k+7:8k] for k = 0 to 3 (TAP_3 = 1, the others 0)
   0x01C         DET_TAPS1         shadow  TAP_(4+k) in [8k+7:8k] for k = 0 to 3 (0)
   0x020         DET_CFG           shadow  K [7:0] (0x50, Q4.4), PULSE_WIDTH [11:8] (2), WINDOW [13:12] (2), LOCAL
                                           [16] (0, local threshold)
   0x024         REF_WIN           shadow  REF_LO [9:0] (0), REF_HI [25:16] (1023)
   0x028         REF_CFG           shadow  REF_MIN [9:0] (4)
   0x02C         PILEUP_CFG        shadow  NS_FLOOR [8:0] (1)
   0x030         CAL_CTRL          RW      FACTORY [0] (0), not shadowed. TRACK [1] (0), TRACK_SHIFT [7:4] (4) and
                                           WALK_SHIFT [10:8] (3), shadowed
   0x034         CAL_TARGET        RW      TARGET_T [15:0] (0), unsigned, TDC LSB
   0x038         CAL_SHOTS         RW      shots of a factory run [19:0] (4096)
   0x03C         TRACK_CFG         shadow  TRACK_MARGIN [15:0] (0x0100), 1/16 LSB
   0x040         TEMP_CFG          shadow  T_BASE [11:0] (0), T_SHIFT [19:16] (8)
   0x044         TEMP_STATUS       RO      ``i_temp_code`` of the previous cycle [11:0] (0 in cycle 0), temperature code
                                           of the last started point [27:16] (0)
   0x048         CAL_STATUS        RO      FACTORY_BUSY [0], SHADOW_READY [1], FACTORY_ERR [2] (0)
   0x04C         ZOOM_CFG          RW      ENABLE [0] (0), not shadowed. COARSE_SHOTS [15:8] (8) and MIN_COUNT [25:16]
                                           (4), shadowed
   0x050         DMA_BASE          locked  BASE [31:4] (0), ring base address
   0x054         DMA_SIZE          locked  SIZE [15:0] (0), descriptors in the ring, 0 turns the ring off
   0x058         DESC_HEAD         RW      HEAD [15:0] (0)
   0x05C         DESC_TAIL         RO      TAIL [15:0] (0)
   0x060         DROP_COUNT        RO      dropped points, 32 bits saturating (0)
   0x064         DMA_STATUS        RO      HALTED [0], BUSY [1], FLUSH_REFUSED [2] (0)
   0x068         DMA_ERR_ADDR      RO      start address of the failing burst (0)
   0x070         INT_STATUS        W1C     interrupt bits [11:0] (0)
   0x074         INT_ENABLE        RW      enable bits [11:0] (0)
   0x078         COINC_CFG         shadow  ENABLE [0] (0), ACTION [1] (0, 0 FLAG, 1 DROP), NEED [4:2] (2), SPACE [5]
                                           (1), PREV [6] (0), DIAG [7] (0), WINDOW [17:8] (16, TDC LSB), STRONG
                                           [31:18] (0, signal counts, 0 turns it off)
   0x07C         CNT_COINC_DROP    RO      candidates removed by the coincidence filter, 32 bits saturating (0)
   0x080..0x0B8  counters          RO      32 bits saturating (0), listed below
   0x0BC         CNT_CLEAR         WO      a write with bit 0 = 1 clears every counter and DROP_COUNT, reads 0
   0x0C0         HEALTH_CFG        RW      RATE_HI [15:0] (0xFFFF), RATE_LO [31:16] (0)
   0x0C4         HEALTH_SAT        RW      SAT_THR [15:0] (0xFFFF)
   0x0C8         HEALTH_STATUS     W1C     RATE_HIGH [0], RATE_LOW [1], SATURATION [2], REF_LOSS [3], OVERRUN [4],
                                           STUCK [5] (0)
   0x0CC         HEALTH_CHAN       RO      RATE_CHAN [6:0] (0), channel of the latest rate trip. STUCK_CHAN [14:8] (0),
                                           channel of the latest stuck check that left a channel in the map
   0x0D0         TBL_ADDR          RW      WORD [10:0] (0), SHADOW [16] (0, the active copy)
   0x0D4         TBL_DATA          RO      table word at TBL_ADDR
   0x0D8         HEALTH_STUCK      RW      STUCK_POINTS [3:0] (4), STUCK_MIN [25:16] (8), stuck-channel check
   0x0E0..0x0E8  CAL_FAIL0..2      RO      channels not written by the last factory run, bits [31:0], [63:32] and
                                           [65:64] (0)
   0x0F0         STUCK_MAP0        RO      stuck receive channels 31 to 0, one bit each (0)
   0x0F4         STUCK_MAP1        RO      stuck receive channels 63 to 32, one bit each (0)
   0x0F8         CODE_CFG          RW      ENABLE [0] (0), SPAN [10:8] (7), SEED [23:16] (0), not shadowed
   0x0FC         CNT_LOCAL_REJECT  RO      entries rejected by the local threshold, 32 bits saturating (0)
   0x100         XYZ_CFG           shadow  ENABLE [0] (0), Cartesian transform and long records
   0x104         ANGLE_STATUS      RO      ACTIVE_VALID [0], SHADOW_READY [1], SWAPS [15:8] (0), angle table
   0x108         ECC_CFG           RW      TABLE_SCRUB [0] (1), HIST_SCRUB [1] (1), INTERVAL [11:8] (6), not shadowed,
                                           acts at once
   0x10C         ECC_STATUS        W1C     for class HIST, TABLE, COEF, DUMP (code q = 0 to 3): corrected [2q] and
                                           uncorrectable [2q+1] (0)
   0x110..0x11C  ECC_COUNT_HIST,   RW      per class: corrected reads [15:0], uncorrectable reads [31:16] (0), each
                 _TABLE, _COEF,            16 bits saturating; a write of any value clears both
                 _DUMP
   0x120         ECC_LOG           RO      WORD [10:0], INSTANCE [22:16], CLASS [25:24], VALID [31] (0)
   0x124         ECC_INJECT        RW      ARM [0], DOUBLE [1], CLASS [3:2], BIT [9:4] (0); ACTED [10], INSTANCE
                                           [17:11] and WORD [28:18] (0) read only
   ============  ================  ======  ============================================================================

A write is refused with PSLVERR in these cases, besides a write to a read-only register:

=============  ================================================================================================
Register       Refused write
=============  ================================================================================================
FRAME_CFG      SHOTS outside 8 to 256, ECHOES outside 1 to 4, PILEUP = COATES with MODE = MULTI_EVENT, or
               SHOTS < 2 COARSE_SHOTS while ZOOM_CFG.ENABLE = 1
FRAME_GATE     GATE_LO > GATE_HI
DET_CFG        PULSE_WIDTH = 0 or WINDOW = 0
REF_WIN        REF_LO > REF_HI
PILEUP_CFG     NS_FLOOR > 256
CAL_CTRL       TRACK_SHIFT > 12
CAL_SHOTS      a value below 8
TEMP_CFG       T_SHIFT > 8
ZOOM_CFG       COARSE_SHOTS < 4, 2 COARSE_SHOTS > FRAME_CFG.SHOTS, or a change of ENABLE unless CTRL.ARM = 0,
               ingress is in IDLE and no context is in use
DMA_BASE       any write while locked
DMA_SIZE       SIZE = 1, or any write while locked
DESC_HEAD      HEAD >= DMA_SIZE
TBL_ADDR       WORD >= 1072
HEALTH_STUCK   STUCK_POINTS = 0
COINC_CFG      NEED outside 1 to 5
CODE_CFG       SPAN = 0
ECC_CFG        INTERVAL = 0
ECC_INJECT     ARM = 1 with BIT >= n, or with DOUBLE = 1 and BIT + 1 >= n, n the code word bits of CLASS (31 for
               HIST and DUMP, 39 for TABLE, 27 for COEF)
=============  ================================================================================================

With DMA_SIZE = 0 every write of DESC_HEAD is refused. DMA_BASE and DMA_SIZE are locked unless, in the setup cycle of
the write, ARM = 0, ingress is in IDLE, no context is in use and DMA_BUSY is 0. Writing them does not move DESC_HEAD
or DESC_TAIL, and an index at or above a new, smaller DMA_SIZE counts on to 65,535 before it wraps to 0. Descriptors
still posted when DMA_BASE changes are read from the new base at the same indices. With the ring not empty, the
descriptor at DESC_TAIL is read as soon as the write has taken effect, so it must be in place at the new base before
the write. An accepted write, even of an unchanged value, drops the descriptor the DMA holds. A descriptor read under
way at the write ends on the bus, its data is discarded and the descriptor is read again, so every descriptor is taken
as it stands in memory after the write. To bring both indices below a smaller size, firmware writes DMA_SIZE with the
ring empty. It then places a descriptor that is neither TABLE nor ANGLE at DMA_BASE + 16 DESC_TAIL, because the DMA
reads it as soon as DESC_HEAD differs from DESC_TAIL, writes DESC_HEAD and requests RING_FLUSH until FLUSH_REFUSED
reads 0. DMA_BUSY is high while a claim is pending, a descriptor is read, executed or waits for its write-back, a
point holds a descriptor, the DMA holds histogram data or an AXI write of the DMA is in flight.

CAL_CTRL.FACTORY reads 1 from the write that requests a run until FACTORY_BUSY falls at its end. A write of
FACTORY = 0 withdraws a request whose first point has not started, and FACTORY then reads 0. Once that point has
started, a write of 0 has no effect on the run, and a write of 1 while FACTORY reads 1 has no effect at all.
FACTORY_ERR is cleared when the next run begins.
STATUS.SHADOW_READY and CAL_STATUS.SHADOW_READY are the same bit, as are the two FACTORY_BUSY bits.

ZOOM_CFG.ENABLE is not shadowed, but its write rule keeps it constant from the arming of acquisition until the last
point has been written back or dropped, so every point in flight has the same value. CTRL.ARM = 0, STATUS.RUNNING = 0
and no context in use show that it may be changed. COARSE_SHOTS is checked against FRAME_CFG.SHOTS as it reads back
in the access cycle, and a FRAME_CFG write against ZOOM_CFG likewise. Both are latched in the same point start cycle,
so every zoom point has 4 <= COARSE_SHOTS <= SHOTS / 2. A point without zoom does not use COARSE_SHOTS and
MIN_COUNT.

.. table:: Counters

   ======  ===================  ==================================================
   Offset  Name                 Counts
   ======  ===================  ==================================================
   0x080   CNT_ACCEPTED         events accumulated (rules 9 to 12, 14 and 15)
   0x084   CNT_TAG_ERR          events with a tag error
   0x088   CNT_CHAN_ERR         events with a channel above 65
   0x08C   CNT_TDC_ERR          events with flag0
   0x090   CNT_GATED            events outside the gate and discarded (rules 5 to 7)
   0x094   CNT_DISARMED         events discarded while disarmed
   0x098   CNT_SATURATED        hits not added because their bin was full
   0x09C   CNT_MARKER_ERR       markers with a tag out of sequence
   0x0A0   CNT_MARKER_DISARMED  markers while disarmed, sync markers included
   0x0A4   CNT_OVERRUN          cycles with ready held low for a buffer, a context or a pick
   0x0A8   CNT_POINTS           points closed
   0x0AC   CNT_REF_MISSING      missing reference pulses
   0x0B0   CNT_REF_DOUBLE       double reference pulses
   0x0B4   CNT_ZOOM_GUARD       guard events of zoom points (rule 8)
   0x0B8   CNT_ZOOM_OUT         fine events counted out (rule 13)
   ======  ===================  ==================================================

Counters are updated a fixed number of cycles after their events. An event transferred in cycle t, and a point
closed by a marker in cycle t, are counted from cycle t+4. A write of bit 0 = 1 to CNT_CLEAR takes effect at the end
of the cycle after its access cycle. Every counter, CNT_COINC_DROP, CNT_LOCAL_REJECT and DROP_COUNT then holds only
the increment it takes in that cycle, so an increment that meets the clear is kept. CNT_LOCAL_REJECT counts the
rejected entries of a channel before the channel's first candidate leaves its lane, so the count of a point is
complete before the write-back of its descriptor is issued. CNT_COINC_DROP counts the removed candidates of
a channel before the channel's record is handed to the DMA, so the count of a point is complete before the
write-back of its descriptor is issued.

APB timing
~~~~~~~~~~

A register is read in the setup cycle of an access (PSEL high, PENABLE low), and the access completes in the next
cycle without a wait state. A TBL_DATA read holds PREADY low until the table word has been read. A write takes
effect at the end of its access cycle (PSEL, PENABLE and PREADY high), and the requests of CTRL.RING_FLUSH,
CTRL.ERR_CLEAR and HEALTH_STATUS are issued in the cycle after it. PSLVERR is valid with PREADY, and PRDATA is zero
for writes and while PREADY is low.

Interrupts
~~~~~~~~~~

An INT_STATUS bit is set at the end of a cycle in which its event occurs, and cleared by a write of 1 whose access
cycle has no event for that bit. ``o_irq`` follows INT_STATUS & INT_ENABLE one cycle later.

===  =========  ==============================================================================
Bit  Name       Event
===  =========  ==============================================================================
0    DESC_DONE  OKAY B response of a descriptor write-back
1    DROP       a point dropped (not an aborted one)
2    AXI_ERR    the ring halted on an error response
3    DRIFT      a point with DRIFT
4    REF_FAULT  a point without reference time, or a missing or double reference pulse counted
5    HEALTH     a HEALTH_STATUS bit went from 0 to 1
6    CAL_DONE   a factory run wrote its results
7    CAL_ERR    a factory run ended with an error
8    OVERRUN    the first overrun cycle after a point start
9    EVENT_ERR  a point closed with TAG_ERR, MARKER_ERR or EVENT_ERR
10   ECC_CE     a corrected read counted (Memory protection)
11   ECC_UE     an uncorrectable read counted
===  =========  ==============================================================================

Health monitor
~~~~~~~~~~~~~~

The monitor counts, per point and in 16 bits saturating, the accumulated events of each receive channel and the
saturated hits of the point (every hit counted in CNT_SATURATED, reference channels included). At the point close
the channel counts are compared with RATE_HI and RATE_LO as they stand two cycles after the closing marker is
accepted, so a write whose access cycle is the cycle after the marker or earlier applies to that point. The
saturated count is compared with SAT_THR when the point's fence has left every bank, because a bank reports a
saturated hit only when it writes the bin. Both comparisons use exactly the events and hits of the point. In a
zoom point the count of a receive channel takes every event of rules 8 to 13 (accumulated, guard or out), so it
covers every shot of the point as in a point without zoom.

.. table:: HEALTH_STATUS

   ===  ==========  ==============================================
   Bit  Name        Set when
   ===  ==========  ==============================================
   0    RATE_HIGH   a receive channel's count in a point > RATE_HI
   1    RATE_LOW    a receive channel's count in a point < RATE_LO
   2    SATURATION  the saturated count of a point > SAT_THR
   3    REF_LOSS    a point had no reference time
   4    OVERRUN     a cycle counted in CNT_OVERRUN
   5    STUCK       a stuck check left a channel in the stuck map
   ===  ==========  ==============================================

The bits are sticky until cleared by a write of 1. HEALTH_CHAN.RATE_CHAN holds the highest channel number that
tripped a rate check at the latest close with a trip.

The stuck-channel check looks at the swept histogram of every receive channel of every point, dropped and aborted
points included. With T the sum of the counts of the channel's 1,024 bins and M the largest count of a bin other than the
fold bin (GATE_LO - 1 in FIRST_PHOTON mode, which gathers every early detection), the channel is stuck in the point
when T = 0 (no accumulated event) or when ``T >= STUCK_MIN`` and M = T (every accumulated event
in one bin, as from a TDC code stuck at one value). Each receive channel has a count n of its consecutive stuck
points, from 0 to 15 and cleared by reset. A stuck point sets ``n := min(n + 1, 15)``, any other point sets n := 0.
The channel is in the stuck map (STUCK_MAP0 and STUCK_MAP1) while ``n >= STUCK_POINTS``, so it enters the map at the
STUCK_POINTS-th stuck point in a row and leaves it after the first point that is not stuck. A change of STUCK_POINTS
acts on the map at once. Every check that leaves its channel in the map sets HEALTH_STATUS.STUCK and writes the
channel number to HEALTH_CHAN.STUCK_CHAN. A channel is checked as its sweep ends, the eight
channels of a slot in one cycle, and among the checks of one cycle STUCK_CHAN takes the highest channel number that
is left in the map. The checks of a point are therefore complete before the write-back of its descriptor is issued,
and the next point's checks may follow soon after.

In a zoom point T and M are taken from the coarse histogram, because a channel without a selected page has an empty
fine histogram. T is the sum of the 64 coarse bins and the coarse fold bin, and M is the largest coarse bin. The pick
decides the condition with STUCK_MIN as it stands during the pick, and the check acts at the end of the channel's
sweep as in every point.

Errors
------

Every error case is listed below with what the block does and where it is visible.

===========================================  ====================================  ==================================
Case                                         Action                                Visible as
===========================================  ====================================  ==================================
event with flag0 or a channel above 65       discarded                             CNT_TDC_ERR or CNT_CHAN_ERR,
                                                                                   EVENT_ERR, IRQ_EVENT_ERR
event tag not that of the open shot          discarded                             CNT_TAG_ERR, TAG_ERR, IRQ_EVENT_ERR
marker tag out of sequence                   closes the shot, tag resynchronised   CNT_MARKER_ERR, MARKER_ERR,
                                                                                   IRQ_EVENT_ERR
event or marker while disarmed               discarded                             CNT_DISARMED, CNT_MARKER_DISARMED
receive event outside the gate               discarded, or folded (FIRST_PHOTON)   CNT_GATED
zoom reference event above time bin 1,023    discarded                             CNT_GATED
receive event of a guard shot                discarded                             CNT_ZOOM_GUARD
fine event on no selected page or fold bin   discarded                             CNT_ZOOM_OUT
zoom point without a fine shot               no receive echo                       ZOOM_SHORT
hit into a full bin                          not added                             CNT_SATURATED, SATURATED,
                                                                                   HEALTH_STATUS.SATURATION
no buffer or context, or a running pick      ready low from the last shot on       CNT_OVERRUN, IRQ_OVERRUN,
                                                                                   HEALTH_STATUS.OVERRUN
Coates bin with h >= N - S                   c = 65535                             PILEUP_SAT
Coates bin with N - S < NS_FLOOR             bin invalid for detection             FLOOR_HIT
no background block                          B = 0                                 NO_BG
candidate with S0 <= 0                       no echo, takes its place in the cut   ECHO_DROPPED
candidate that does not pass, filter DROP    removed before the echo cut           COINC_DROP, CNT_COINC_DROP
missing or double reference pulse            counted                               REF_MISSING, REF_DOUBLE, REF_FAULT,
                                                                                   counters, IRQ_REF_FAULT
no reference time                            nominal reference time used           REF_LOST, IRQ_REF_FAULT,
                                                                                   HEALTH_STATUS.REF_LOSS
temperature outside the table                end row used                          TEMP_CLAMPED
drift beyond TRACK_MARGIN                    none                                  DRIFT, IRQ_DRIFT
ring empty, off or halted at a claim         point dropped                         DROP_COUNT, IRQ_DROP
POINT descriptor wrong, misaligned, short    written back with code, point         status code, DROP_COUNT, IRQ_DROP
                                             dropped
TABLE descriptor misaligned or short, or     written back with code, not executed  status code
taken during a factory run
AXI SLVERR or DECERR                         ring halted, points in flight         RING_HALTED, DMA_ERR_ADDR,
                                             aborted                               IRQ_AXI_ERR
factory channel with too few points          offset not written                    CAL_FAIL
factory breakpoint changed during a run      nothing written                       FACTORY_ERR, CAL_FAIL, IRQ_CAL_ERR
single-bit error in any macro word           corrected where read; rewritten by    ECC_COUNT, ECC_STATUS, IRQ_ECC_CE
                                             the update, sweep, a scrubber or the
                                             next write
double-bit error in a histogram word         bin used as zero, channel marked      HIST_ECC, dump word bit 31, ECC_LOG,
                                                                                   IRQ_ECC_UE
double-bit error in a table or coefficient   data bits used as read                CAL_ECC, ECC_LOG, IRQ_ECC_UE
word
double-bit error in a factory read           word left unwritten, channel failed   CAL_FAIL, ECC_LOG, IRQ_ECC_UE
double-bit error found by the table          word left as it is                    ECC_STATUS, ECC_LOG, IRQ_ECC_UE
scrubber
channel rate outside RATE_LO to RATE_HI      none                                  HEALTH_STATUS, HEALTH_CHAN
APB access refused (Registers)               no effect                             PSLVERR
===========================================  ====================================  ==================================

Contention
----------

This section gives the outcome wherever two requests meet on one resource in one cycle, or the order in which they
take effect.

===================  ==================================  ===========================================================
Resource             Requests                            Outcome
===================  ==================================  ===========================================================
histogram bin        hits from several lanes             merged into one update, hits applied in lane order while
                                                         the count is below 1,023
histogram bin        updates in consecutive cycles       the later update sees the result of the earlier one, so the
                                                         order is the transfer order
bank FIFO            up to four pushes                   pushed in the lane order of the updates' first events, and
                                                         the ready rule keeps room for them
buffer               the next point and the sweep of     the point cannot start until the buffer is free, and ready
                     its buffer                          is held low meanwhile
context              a release and a point start         a context released in cycle X (Points and contexts) is free
                                                         from cycle X+3, so a point whose starting marker is
                                                         accepted in X+2 or earlier does not take it
table                a load start and a point start      the load wins, so there is no swap at that start and the
                                                         shadow is rewritten
table                a load start while the shadow is    the pending swap is cancelled and the shadow rewritten
                     ready
table                a table load and factory writes     the load writes the shadow and the factory group the active
                                                         copy, so they never meet
table                a swap or snapshot and the factory  the swap or snapshot waits until the group is written
                     group
table                a table load and snapshots queued   the load's first write waits until every snapshot queued
                     or running at its start             or running at the load start has ended
descriptor           a TABLE descriptor and a factory    the descriptor is written back with CAL_BUSY and not
                     run requested or busy               executed
table                a TBL_DATA read and table writes    the read waits with PREADY low
                     or snapshot reads
descriptor           firmware and hardware               ownership follows DESC_HEAD and DESC_TAIL, and firmware
                                                         never writes a hardware-owned descriptor
descriptor           a claim and the read-ahead          the claim goes first
descriptor           a flush and any descriptor or       the flush is refused and FLUSH_REFUSED is set
                     point activity
DMA_STATUS           flush requests of successive CTRL   each request has exactly one outcome, decided with the
                     writes                              state of its request cycle (the cycle after the access
                                                         cycle) and shown from the next cycle, in which a DMA_STATUS
                                                         read already sees it. An accepted flush clears
                                                         FLUSH_REFUSED and a refused one sets it. Accesses are at
                                                         least two cycles apart, so two outcomes never fall in one
                                                         cycle, and FLUSH_REFUSED gives the outcome of the latest
                                                         request that has shown
AW and W             a write-back, a record and a dump   a write-back goes first, then a record, then a dump burst
                     burst
ring                 an error response and other events  the halt is applied after them, so a point claimed in that
                                                         cycle is aborted
shadowed register    a write and a point start           a write whose access cycle is the point start cycle belongs
                                                         to the next point
CTRL.ARM             a write and a closing marker        the write counts from the next cycle, so the next point
                                                         starts
DESC_HEAD            a write and a claim                 the claim uses the value before the write
DMA_BASE, DMA_SIZE   a write and DMA activity            the write is refused with PSLVERR (locked) when DMA_BUSY
                                                         is 1 in its setup cycle, and a descriptor read under way
                                                         when it is accepted is read again (Registers)
CAL_CTRL.FACTORY     a write of 1 and the end of a run   the write has no effect, because FACTORY still reads 1
CAL_CTRL.FACTORY     a write of 0 and the start of the   the start wins, so a write whose access cycle is the point
                     run's first point                   start cycle does not withdraw the request, and the run
                                                         begins
factory run          a request and a table load in       the run waits for a point start with no load in progress
                     progress                            (from the load start through the cycle SHADOW_READY is set)
factory run          the end of a run and the start of   never in one cycle: a run ends (CAL_DONE or CAL_ERR,
                     the next run                        CAL_FAIL updated, FACTORY_BUSY low) in the first cycle in
                                                         which FACTORY reads 0, a request written in that cycle
                                                         starts its run at a later point start, and FACTORY_ERR
                                                         reads 1 from the cycle after CAL_ERR through the start
                                                         cycle of the next run
INT_STATUS bit       its event and a W1C write           the bit stays set
ECC_STATUS bit       its event and a W1C write           the bit stays set
ECC_COUNT            an increment and a write            the register holds the increment
table copy           a scrub read and a load write,      the scrub read waits for a cycle without them
                     factory access, snapshot read or
                     readback
table copy           a scrub write-back and another      the write-back waits for a cycle without them; a load or
                     access                              factory write to its copy after the scrub read cancels it
                                                         and the word is read again
table copy           a swap and the table scrubber       the scrubber works on physical copies and is not disturbed
table                the table clear and a TABLE         the DMA does not take the descriptor before cycle 1,072;
                     descriptor or TBL_DATA read         the read waits with PREADY low
histogram            CTRL.ARM = 1 and the histogram      no scrub read from the cycle after the access cycle; the
                     scrubber                            write-back of a read in the access cycle is issued
ECC_INJECT           an arming and a write of its class  a write issued in the access cycle or the next does not take
                     in the same or the next cycle       it; the first write from the cycle after that does
ECC_INJECT, scrub    reset                               the injection is disarmed and the scrubbers restart at
                                                         their first word; a word written with an injected flip
                                                         before the reset is rewritten by the initial clear
                                                         (HIST, TABLE) or written before it is read (COEF, DUMP)
HEALTH_STATUS bit    its event and a W1C write           the bit stays set
counter, DROP_COUNT  an increment and CNT_CLEAR          the counter holds the increment
shot                 a reference event and the marker    the event belongs to the next shot
health counts        an event and the point close        the event counts towards the next point
zoom phase           a receive event and the coarse or   the event belongs to the next shot, so to the next phase
                     guard marker
pick                 the close of its point              the point closes normally, and its close fence leaves the
                                                         receive banks after the pick has ended, so its sweep
                                                         follows the pick. Without a guard marker before the close
                                                         the point is a ZOOM_SHORT point
pick                 the start of the next point         the start waits until the pick has ended, with ready held
                                                         low as for a missing buffer
pick                 a clear of CTRL.ARM                 the clear acts at the close as in every point, and the pick
                                                         runs to its end
pick                 a reset                             the reset ends the pick with every point in flight
pick sweep           a processing sweep of the other     both run on their own buffers at their own pace, and
                     buffer, DUMP mode included          neither delays the other
page masks           the pick of one buffer, and         each buffer has its own masks, so they never meet
                     ingress or processing of the other
zoom point           a table load or a factory run       as in every point, the point uses its own coefficient set
                                                         and N_f in its walk index. A ZOOM_SHORT point of a factory
                                                         run counts in N but adds to no receive channel's sum
ZOOM_CFG.ENABLE      a change while ARM is set, ingress  the write is refused with PSLVERR and changes no field
                     runs or a context is in use
ZOOM_CFG             a write of COARSE_SHOTS or          a write whose access cycle is the point start cycle belongs
                     MIN_COUNT and a point start         to the next point, like every shadowed field
COINC_CFG            a write and a point start           a write whose access cycle is the point start cycle belongs
                                                         to the next point, and every field changes at one point
                                                         start
point store          the previous point's lists and the  each channel's decision reads the previous point's lists
                     current point's lists               before they are replaced, so a point is always judged
                                                         against the whole previous point
CODE_CFG             a write and a code request          the request of the access cycle uses the old value, a
                                                         request of the next cycle the new one
code answer          an answer and a reset               a request in flight at the reset is not answered, and a
                                                         request after it is answered as usual
DET_CFG.LOCAL        a write and a point start           a write whose access cycle is the point start cycle belongs
                                                         to the next point, like every shadowed field
FRAME_CFG, ZOOM_CFG  writes of SHOTS and COARSE_SHOTS    each write is checked against the other register as it
                                                         reads in the access cycle, so the pair that a point latches
                                                         is always legal
angle table          the last word of a load and the     the swap waits for the next point, because SHADOW_READY
                     first item of a point in one cycle  is set only in the cycle after the last word
angle table          a load start and a swap in one      the swap is made, and the load writes the new shadow (the
                     cycle                               copy that was active before)
angle table          a load start while the shadow is    the pending swap is cancelled and the shadow rewritten,
                     ready                               also by an ANGLE descriptor that fails its checks
angle table          an ANGLE descriptor and a factory   the load is executed, because the run writes only the
                     run requested or busy               calibration table
angle table          an ANGLE load and a calibration     descriptors execute one at a time in ring order, each load
                     table load                          writes its own table's shadow, and each table swaps at its
                                                         own boundary (the point start, the transform's first item
                                                         of a point), so neither delays the other
angle table          a reset and a load                  the load ends, neither copy is valid and the descriptor is
                                                         forgotten like every other
XYZ_CFG              a write and a point start           a write whose access cycle is the point start cycle belongs
                                                         to the next point, like every shadowed field
scan angle           a change of ``i_scan_angle`` and a  the value in the marker's cycle is taken
                     marker
===================  ==================================  ===========================================================
