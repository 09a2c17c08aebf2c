Ingress, point sequencing and registers
=======================================

lrp_ingress accepts up to four events and one shot marker per cycle, frames shots into points, checks and
gates every event, merges the hits of one cycle that fall into one bin and pushes the resulting updates into the
ten bank FIFOs of lrp_hist. In a zoom point it also tracks the phases of the open point and maps the fine events
through the page masks held by lrp_zoom. lrp_regs holds the APB register file, the shadowed configuration, the pool
of four point contexts, the sweep sequencer, the counters and the interrupt. The APB port and the registers outside
the point configuration are in lrp_regs_apb, the shadowed configuration in lrp_regs_cfg, the factory run and sweep
sequencing in lrp_seq, which contains the context pool lrp_regs_ctx, the counters in lrp_regs_count and the
memory protection registers in lrp_regs_ecc. The interrupt logic is in lrp_regs itself.

Cycle numbering
---------------

In this section cycle t is the cycle in which a transfer takes place on the event lanes or the marker port,
that is, ``i_tdc_valid[l] && o_tdc_ready[l]`` or ``i_mrk_valid && o_mrk_ready``. Everything ingress derives from
that transfer appears at fixed offsets from t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Visible effect
   * - t
     - framing state updated (shot count, point open, sync, zoom phase), ``o_running`` and ``o_synced`` change in
       t+1. ``o_coarse_valid`` for a coarse marker, and the page mask reads of the events
   * - t+1
     - ``o_point_start``, ``o_point_ctx``, ``o_point_buf`` for the point that starts with the shot after the marker,
       and ``o_guard``, ``o_guard_ctx`` for a guard marker that does not close its point
   * - t+2
     - ``o_cnt``, ``o_acc_*``, ``o_ref_evt_*``, ``o_shot_close``, ``o_shot_ctx``, ``o_point_close``,
       ``o_close_ctx``, ``o_close_flags``, ``o_close_n_fine``, ``o_close_short``
   * - t+4
     - ``o_upd_valid`` and ``o_upd`` of the events of cycle t, and the close or coarse fence of a marker of cycle t
   * - t+5
     - ``o_upd_valid`` and ``o_upd`` of the events of a cycle that also carried a closing or coarse marker

The updates take four stages: the checks, the page lookup, the merge and the push register. The lookup has a stage
of its own in every point, so a point without zoom pushes one cycle later than the checks alone would need.

Event word
----------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31]
     - flag1, the TDC dropped later events of this channel in this shot (informational). Timestamp bit 15 in a
       zoom point
   * - [30]
     - flag0, TDC conversion error
   * - [29:22]
     - shot tag
   * - [21:15]
     - channel
   * - [14:5]
     - bin
   * - [4:0]
     - residual

The time bin t of an event is {bit 31, bin} (0 to 2,047) in a zoom point and the bin (0 to 1,023) in other points.

Framing
-------

Ingress is in one of three framing states. The state changes at the end of cycle t and is evaluated with the
value of ``i_arm`` in cycle t.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Transition
   * - IDLE
     - not armed
     - to SYNC when ``i_arm`` is high
   * - SYNC
     - armed, waiting for the first marker
     - to IDLE when ``i_arm`` is low. An accepted marker with ``i_arm`` high and a start possible
       (below) starts point 0 and goes to RUN
   * - RUN
     - a point is open
     - the marker of the point's SHOTS-th shot closes it. With ``i_arm`` high and a start possible the next
       point starts at once (RUN). With ``i_arm`` high and no start possible ingress goes to SYNC,
       otherwise to IDLE

A start is possible when the next buffer is available, ``i_ctx_free`` is high and no pick is running (Zoom
points). Points use the buffers
alternately, starting with buffer 0 after reset, and the alternation continues across disarm and rearm. Buffer b
is available when ``i_buf_free[b]`` is high and b is not held. Buffer b is held from the ``o_point_start`` cycle
of a point with ``o_point_buf`` = b up to and including the first cycle from then on in which ``i_buf_free[b]`` is
low. This keeps a buffer that lrp_hist still reports as free (no entry pushed yet) from being
opened a second time.

A marker accepted in SYNC that starts point 0 is the sync marker. It sets the open tag to its tag plus one, and
the events of its own cycle belong to point 0. Every other marker accepted in IDLE or SYNC is a disarmed marker with
no further effect. Both kinds count in CNT_MARKER_DISARMED. A marker accepted in RUN closes the open shot. Events
accepted in the cycle of a marker belong to the shot after it, and so to the next point when the marker closes the
point. Events accepted in IDLE or SYNC (other than with the sync marker), or in the cycle of a closing marker that
starts no new point, are disarmed events.

The shot count of the point is the number of markers accepted in RUN since the point started. SHOTS is taken
from the point's configuration, which ingress latches from ``i_cfg`` in the ``o_point_start`` cycle, the same
cycle in which lrp_regs latches the context. ZOOM, COARSE_SHOTS, GATE_LO, GATE_HI and MODE are latched in the same
cycle. Clearing ARM therefore ends acquisition at the next point close, or at once in SYNC.

At a point start ``o_point_start`` is high for one cycle (t+1) with ``o_point_ctx`` equal to ``i_ctx_next`` of
cycle t and ``o_point_buf`` the buffer. ``o_running`` is high in SYNC and RUN, ``o_synced`` in RUN.

Tags
----

The open tag is the tag of the shot that is open. The sync marker and every marker accepted in RUN set it to the
marker's tag plus one (mod 256), whether or not the marker was in sequence. It is 0 after reset. An event is checked against the open tag as it
stands after the marker of its own cycle. A marker accepted in RUN whose tag differs from the open tag before it is
a marker error: CNT_MARKER_ERR, point flag MARKER_ERR of the point it belongs to. It still closes the shot and
counts as one shot.

Zoom points
-----------

A point whose latched ZOOM bit is 1 is a zoom point. Ingress keeps the phase of the open point, which is COARSE
from the start. The coarse marker is the marker accepted in RUN while the shot count is COARSE_SHOTS - 1. It
moves the phase to PICK, raises ``o_coarse_valid`` in its own cycle with ``o_coarse_ctx`` and ``o_coarse_buf`` of
the open point, sets the pick flag and loads a timer with PICK_CYCLES - 1. The timer counts down to 0 and stays
there. The first marker accepted in PICK while the timer is 0, at least PICK_CYCLES cycles after the coarse marker,
is the guard marker. Unless it closes the point it moves the phase to FINE, stores N_f = SHOTS - m, where m is
the shot count after the marker, and raises ``o_guard`` in t+1 with ``o_guard_ctx`` of the open point. The events of a marker's cycle take the phase after the marker. COARSE_SHOTS is
at most SHOTS / 2, so the coarse marker never closes the point, and an assertion checks both bounds at each zoom
point start.

At the close ``o_close_n_fine`` is N_f and ``o_close_short`` is 0 when the phase is FINE. In a zoom point closed
in COARSE or PICK, the guard marker included, they are 0 and 1. A point without zoom closes with 0 and 0.

The pick flag is cleared by ``i_pick_done``. While it is set no point can start, so a point that closes during
its pick holds ready low as for a missing buffer, and the cycles count in CNT_OVERRUN. Assertions check that one
pick runs at a time, that ``i_pick_done`` comes while the flag is set and before the timer reaches 0, and that the
pick has ended at the guard marker and whenever a fine event is checked.

The page masks are read in cycle t on four ports, lane l asking for channel ``i_tdc_data[l][20:15]`` of the open
point's buffer. The events of a start cycle are never fine events, so the buffer of a starting point is never
needed. lrp_zoom answers on ``i_mask`` in the same cycle, and the masks are registered with the events. The checks
use the mask bit of the event's page p = t[10:7] and whether any page from p up is selected. The lookup stage
then counts the selected pages below p (the segment s) and, for an event that folds onto a selected page, leaves
out the selected pages directly below p, which belong to the same run. An assertion checks that a mask has at
most eight pages whenever a fine event reads it.

Event checks
------------

Every accepted event gets exactly one outcome, tested in this order:

.. list-table::
   :header-rows: 1

   * - Order
     - Condition
     - Outcome
     - Counter
     - Point flag
   * - 1
     - disarmed event
     - discarded
     - CNT_DISARMED
     - none
   * - 2
     - flag0 set
     - discarded
     - CNT_TDC_ERR
     - EVENT_ERR
   * - 3
     - channel > 65
     - discarded
     - CNT_CHAN_ERR
     - EVENT_ERR
   * - 4
     - tag differs from the open tag
     - discarded
     - CNT_TAG_ERR
     - TAG_ERR
   * - 5
     - channel 64 or 65, zoom point, t > 1023
     - discarded
     - CNT_GATED
     - none
   * - 6
     - channel < 64 and t > GATE_HI
     - discarded
     - CNT_GATED
     - none
   * - 7
     - channel < 64 and t < GATE_LO in MULTI_EVENT
     - discarded
     - CNT_GATED
     - none
   * - 8
     - channel < 64, zoom point, PICK
     - discarded (guard event)
     - CNT_ZOOM_GUARD
     - none
   * - 9
     - channel < 64, zoom point, COARSE, t < GATE_LO
     - accumulated into bin 0
     - CNT_ACCEPTED
     - none
   * - 10
     - channel < 64, zoom point, COARSE
     - accumulated into bin t[10:5] + 1
     - CNT_ACCEPTED
     - none
   * - 11
     - channel < 64, zoom point, FINE, FIRST_PHOTON, t < GATE_LO or page p not selected, a page from p up
       selected
     - accumulated into bin 128 s of the first segment of the run holding the lowest selected page from p up
     - CNT_ACCEPTED
     - none
   * - 12
     - channel < 64, zoom point, FINE, page p selected
     - accumulated into bin 128 s + t[6:0]
     - CNT_ACCEPTED
     - none
   * - 13
     - channel < 64, zoom point, FINE
     - discarded (out)
     - CNT_ZOOM_OUT
     - none
   * - 14
     - channel < 64 and t < GATE_LO in FIRST_PHOTON
     - accumulated into bin GATE_LO - 1, residual unchanged
     - CNT_ACCEPTED
     - none
   * - 15
     - otherwise
     - accumulated into bin t
     - CNT_ACCEPTED
     - none

GATE_LO, GATE_HI and MODE are those of the event's point. They are time bins of 11 bits. In a point without zoom
a gate above 1,023 acts as 1,023. Ingress applies this itself, which changes only the low gate test of bin 1,023
and the fold bin, so it does not rely on lrp_regs to clamp. Flag1 has no effect. Reference channels 64 and 65 are
gated only by rule 5.

Merging and bank FIFOs
----------------------

Receive channel c goes to bank ``c % 8``, slot ``c / 8``. Channel 64 goes to bank 8 and channel 65 to bank 9,
slot 0. Accumulated events of one cycle with equal channel and buffer bin (the bin of rules 9 to 15) form one group.
The group becomes one ``upd_t`` with fence = 0, ``buf_sel`` of the point, hits = group size (1 to 4), and res[k]
the residual of the k-th member in lane order. Unused res entries are zero. The groups of one cycle that go to one
bank take the push slots ``o_upd_valid[bank][0..]`` in the lane order of their first members. Unused slots have
valid low and all fields zero.

When a marker closes a point in cycle t, ingress pushes in cycle t+4 one fence entry into slot 0 of every bank
(fence = 1, ``buf_sel`` of the closing point, all other fields zero), and in cycle t+5 the updates of the events of
cycle t. The fence therefore follows every update of the closing point and precedes every update of the next one.
For a coarse marker in cycle t the coarse fence (fence = 1, coarse = 1, ``buf_sel`` of the open point) goes into
slot 0 of the eight receive banks only, also in cycle t+4, and the updates of cycle t follow in cycle t+5.

Ready
-----

``o_tdc_ready[3:0]`` and ``o_mrk_ready`` are one register and always equal. In cycle t+1 they are high exactly when
all of the following held in cycle t:

* ``i_rst_n`` high and ``i_init_done`` high;
* for every bank b: ``i_fifo_level[b] + F(b) <= 27``. F(b) counts the entries of bank b inside ingress: one for
  every accepted event whose channel (0 to 65, before any check or merge) maps to bank b, in each cycle from its
  acceptance cycle up to the cycle before its push cycle (t+4, or t+5 after a closing or coarse marker), the push
  slots of bank b valid in cycle t, and one for every fence of bank b in the three cycles before its push. A coarse
  fence counts in the receive banks only. The 27 leaves room for four updates and a fence accepted in cycle t+1.
  ``i_fifo_level`` must count an entry pushed in cycle p from cycle p+1 until it leaves the FIFO for the bank's
  issue register;
* no marker closing a point and no coarse marker was accepted in cycle t (the fence needs a cycle of its own, so
  ready is low for one cycle after each);
* not start-blocked. Ingress is start-blocked when ``i_arm`` is high, no start is possible, and either the state
  after cycle t is SYNC, or it is RUN and the next accepted marker will close the point.

Every cycle in which ready is low because ingress was start-blocked in RUN in the cycle before sets
``o_cnt.overrun`` in that cycle (CNT_OVERRUN), regardless of the other conditions. Start-blocking in SYNC is not an overrun.

Outputs for the monitors
------------------------

.. list-table::
   :header-rows: 1

   * - Output (cycle t+2)
     - Meaning
   * - ``o_acc_valid[l]``, ``o_acc_chan[l]``
     - the event of lane l was accumulated (rules 9 to 12, 14 and 15), or is a guard or out event of a receive
       channel in a zoom point (rules 8 and 13), and its channel. In a zoom point the rate count of a receive
       channel thus takes every event of rules 8 to 13
   * - ``o_ref_evt_valid[l]``, ``o_ref_evt_chan[l]``, ``o_ref_evt_ts[l]``
     - the event of lane l is an accumulated event of channel 64 (chan 0) or 65 (chan 1), its 15-bit timestamp
   * - ``o_shot_close``, ``o_shot_ctx``
     - a marker accepted in RUN closed a shot of the point with context ``o_shot_ctx``. Reference events shown in
       the same cycle belong to the next shot. In every other cycle ``o_shot_ctx`` is the context of the point that
       the events shown in that cycle belong to (the point open in cycle t, or the one started in cycle t)
   * - ``o_point_close``, ``o_close_ctx``, ``o_close_flags``
     - the point of context ``o_close_ctx`` closed, with its flags: TAG_ERR and EVENT_ERR from its own events,
       MARKER_ERR from its own markers including the closing one
   * - ``o_close_n_fine``, ``o_close_short``
     - valid with ``o_point_close``: N_f and ZOOM_SHORT of the closed point (Zoom points)
   * - ``o_cnt``
     - per-cycle counter increments (0 to 4 events per field, 1 bit for markers). ``overrun`` is the exception:
       it is set in the cycle in which ready is held low

Zoom ports
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``o_coarse_valid``, ``o_coarse_ctx``, ``o_coarse_buf``
     - out
     - a coarse marker is accepted in this cycle, with the context and buffer of its point. The valid is
       ``i_mrk_valid && o_mrk_ready`` gated by a registered condition
   * - ``i_pick_done``
     - in
     - one-cycle pulse when the running pick has written all 64 masks
   * - ``o_mask_buf[l]``, ``o_mask_chan[l]``
     - out
     - buffer and receive channel of the mask read of lane l, driven from the event port in the transfer cycle
   * - ``i_mask[l]``
     - in
     - the page mask asked for by lane l, in the same cycle
   * - ``o_guard``, ``o_guard_ctx``
     - out
     - one cycle after a guard marker that moves its point to FINE, with the context of the point. A guard marker
       that closes its point raises no pulse

Reset
-----

After reset ingress is in IDLE with ready low, the open tag is 0, the next buffer is 0, no buffer is held and the
point configuration is SHOTS 8, GATE_LO 0, GATE_HI 1023, MULTI_EVENT, no zoom (used only before the first point
starts). The phase is COARSE, no pick is running and the pick timer is 0. Nothing inside ingress survives a reset,
and ready stays low until ``i_init_done``.

Registers
---------

The APB port ignores PSTRB and PPROT; every write writes the whole register. Bits not listed read as zero and
are ignored on write. An access to an undefined offset, a write to a read-only register or a write with an illegal
value ends with PSLVERR high and has no effect.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields [bits] (reset)
     - Illegal writes
   * - 0x000
     - ID
     - RO
     - 0x4C520150
     -
   * - 0x004
     - CTRL
     - RW
     - ARM [0] (0); RING_FLUSH [1] write 1 requests a ring flush (below), reads 0; ERR_CLEAR [2] write 1
       pulses ``o_err_clear``, reads 0
     -
   * - 0x008
     - STATUS
     - RO
     - RUNNING [0], SYNCED [1], INIT_DONE [2], RING_HALTED [3], SHADOW_READY [4], FACTORY_BUSY [5],
       DMA_BUSY [6], contexts in use [11:8], ``i_buf_free`` [13:12]
     -
   * - 0x010
     - FRAME_CFG
     - shadow
     - SHOTS [8:0] (32); MODE [12] (0); PILEUP [13] (0); DUMP [14] (0); ECHOES [18:16] (4)
     - SHOTS outside 8..256, ECHOES outside 1..4, PILEUP = 1 with MODE = 0, SHOTS < 2 COARSE_SHOTS
       while ENABLE is set
   * - 0x014
     - FRAME_GATE
     - shadow
     - GATE_LO [10:0] (0); GATE_HI [26:16] (1023), time bins
     - GATE_LO > GATE_HI
   * - 0x018
     - DET_TAPS0
     - shadow
     - tap k in bits [8k+7:8k], k = 0..3 (tap 3 = 1, others 0)
     -
   * - 0x01C
     - DET_TAPS1
     - shadow
     - tap 4 + k in bits [8k+7:8k] (0)
     -
   * - 0x020
     - DET_CFG
     - shadow
     - K [7:0] (0x50); PULSE_WIDTH [11:8] (2); WINDOW [13:12] (2); LOCAL [16] (0), latched as ``cfg.local_thr``
     - PULSE_WIDTH = 0, WINDOW = 0
   * - 0x024
     - REF_WIN
     - shadow
     - REF_LO [9:0] (0); REF_HI [25:16] (1023)
     - REF_LO > REF_HI
   * - 0x028
     - REF_CFG
     - shadow
     - REF_MIN [9:0] (4)
     -
   * - 0x02C
     - PILEUP_CFG
     - shadow
     - NS_FLOOR [8:0] (1)
     - NS_FLOOR > 256
   * - 0x030
     - CAL_CTRL
     - RW, shadow except FACTORY
     - FACTORY [0] (0); TRACK [1] (0); TRACK_SHIFT [7:4] (4); WALK_SHIFT [10:8] (3)
     - TRACK_SHIFT > 12
   * - 0x034
     - CAL_TARGET
     - RW
     - TARGET_T [15:0] (0), drives ``o_target_t`` directly
     -
   * - 0x038
     - CAL_SHOTS
     - RW
     - [19:0] (4096)
     - value < 8
   * - 0x03C
     - TRACK_CFG
     - shadow
     - TRACK_MARGIN [15:0] (0x0100)
     -
   * - 0x040
     - TEMP_CFG
     - shadow
     - T_BASE [11:0] (0); T_SHIFT [19:16] (8)
     - T_SHIFT > 8
   * - 0x044
     - TEMP_STATUS
     - RO
     - code now [11:0] (``i_temp_code`` of the previous cycle, 0 in the first cycle after reset); code of
       the last started point [27:16] (0)
     -
   * - 0x048
     - CAL_STATUS
     - RO
     - FACTORY_BUSY [0]; SHADOW_READY [1]; FACTORY_ERR [2]
     -
   * - 0x04C
     - ZOOM_CFG
     - RW, shadow except ENABLE
     - ENABLE [0] (0); COARSE_SHOTS [15:8] (8); MIN_COUNT [25:16] (4)
     - COARSE_SHOTS < 4, 2 COARSE_SHOTS > SHOTS, a change of ENABLE while locked (below)
   * - 0x050
     - DMA_BASE
     - RW, locked
     - BASE [31:4] (0)
     - any write while locked
   * - 0x054
     - DMA_SIZE
     - RW, locked
     - SIZE [15:0] (0)
     - SIZE = 1, any write while locked
   * - 0x058
     - DESC_HEAD
     - RW
     - HEAD [15:0] (0)
     - HEAD >= DMA_SIZE
   * - 0x05C
     - DESC_TAIL
     - RO
     - ``i_desc_tail``
     -
   * - 0x060
     - DROP_COUNT
     - RO
     - saturating count of ``i_drop_inc`` (0)
     -
   * - 0x064
     - DMA_STATUS
     - RO
     - HALTED [0]; BUSY [1]; FLUSH_REFUSED [2] (0)
     -
   * - 0x068
     - DMA_ERR_ADDR
     - RO
     - ``i_dma_err_addr``
     -
   * - 0x070
     - INT_STATUS
     - W1C
     - bits 0..11 (0)
     -
   * - 0x074
     - INT_ENABLE
     - RW
     - bits 0..11 (0)
     -
   * - 0x078
     - COINC_CFG
     - shadow
     - ENABLE [0] (0); ACTION [1] (0); NEED [4:2] (2); SPACE [5] (1); PREV [6] (0); DIAG [7] (0); WINDOW [17:8]
       (16); STRONG [31:18] (0)
     - NEED outside 1..5
   * - 0x07C
     - CNT_COINC_DROP
     - RO
     - saturating count of ``i_coinc_drop_inc`` (0)
     -
   * - 0x080..0x0B8
     - counters
     - RO
     - 32 bits, saturating (0)
     -
   * - 0x0BC
     - CNT_CLEAR
     - WO, reads 0
     - bit 0 = 1 clears every counter, CNT_COINC_DROP, CNT_LOCAL_REJECT and DROP_COUNT
     -
   * - 0x0C0
     - HEALTH_CFG
     - RW
     - RATE_HI [15:0] (0xFFFF); RATE_LO [31:16] (0)
     -
   * - 0x0C4
     - HEALTH_SAT
     - RW
     - SAT_THR [15:0] (0xFFFF)
     -
   * - 0x0C8
     - HEALTH_STATUS
     - W1C
     - [5:0] ``i_health_status``; a write pulses ``o_health_clear`` with the written bits [5:0]
     -
   * - 0x0CC
     - HEALTH_CHAN
     - RO
     - RATE_CHAN [6:0] ``i_health_chan``; STUCK_CHAN [14:8] ``i_stuck_chan``
     -
   * - 0x0D0
     - TBL_ADDR
     - RW
     - WORD [10:0] (0); SHADOW [16] (0)
     - WORD >= 1072
   * - 0x0D4
     - TBL_DATA
     - RO
     - table word at TBL_ADDR
     -
   * - 0x0D8
     - HEALTH_STUCK
     - RW
     - STUCK_POINTS [3:0] (4), drives ``o_stuck_thr``; STUCK_MIN [25:16] (8), drives ``o_stuck_min``
     - STUCK_POINTS = 0
   * - 0x0E0..0x0E8
     - CAL_FAIL0..2
     - RO
     - ``i_cal_fail`` bits [31:0], [63:32], [65:64]
     -
   * - 0x0F0, 0x0F4
     - STUCK_MAP0, STUCK_MAP1
     - RO
     - ``i_stuck_map`` bits [31:0] and [63:32]
     -
   * - 0x0F8
     - CODE_CFG
     - RW
     - ENABLE [0] (0); SPAN [10:8] (7); SEED [23:16] (0), drives ``o_code_cfg`` directly
     - SPAN = 0
   * - 0x0FC
     - CNT_LOCAL_REJECT
     - RO
     - saturating count of ``i_local_reject_inc`` (0)
     -
   * - 0x100
     - XYZ_CFG
     - shadow
     - ENABLE [0] (0), latched as ``cfg.xyz``
     -
   * - 0x104
     - ANGLE_STATUS
     - RO
     - ACTIVE_VALID [0] ``i_angle_active_valid``; SHADOW_READY [1] ``i_angle_shadow_ready``; SWAPS [15:8]
       ``i_angle_swaps``
     -
   * - 0x108
     - ECC_CFG
     - RW
     - TABLE_SCRUB [0] (1); HIST_SCRUB [1] (1); INTERVAL [11:8] (6), drives ``o_ecc_cfg`` directly
     - INTERVAL = 0
   * - 0x10C
     - ECC_STATUS
     - W1C
     - corrected [2q] and uncorrectable [2q+1] of class q (0), set by ``i_ecc_ev[q]``
     -
   * - 0x110..0x11C
     - ECC_COUNT_HIST, _TABLE, _COEF, _DUMP
     - RW
     - corrected reads [15:0] and uncorrectable reads [31:16] of class q (0), 16 bits saturating; a write of any
       value clears both
     -
   * - 0x120
     - ECC_LOG
     - RO
     - WORD [10:0], INSTANCE [22:16], CLASS [25:24], VALID [31] (0)
     -
   * - 0x124
     - ECC_INJECT
     - RW
     - ARM [0], DOUBLE [1], CLASS [3:2], BIT [9:4] (0), drive ``o_ecc_inj``; ACTED [10], INSTANCE [17:11], WORD
       [28:18] (0), read only
     - ARM = 1 with BIT >= n, or with DOUBLE = 1 and BIT + 1 >= n (n = 31, 39, 27, 31 for class 0 to 3)

DMA_BASE and DMA_SIZE are locked unless, in the setup cycle of the write, ARM = 0, ``i_running`` and ``i_dma_busy``
are low and no context is in use. ``o_ring_write`` is high in the access cycle of an accepted write of either
register, the cycle whose end gives the register its value, and tells lrp_dma to drop what it read of the old ring.
It is formed from the address compared in the setup cycle and the registered PREADY and PSLVERR, so no APB input
reaches lrp_dma in the same cycle.

CAL_CTRL.FACTORY reads 1 while a factory run is requested, while its points are being started, in the cycle after its
first point starts (which covers a run of one point until lrp_cal raises ``i_factory_busy``) and while
``i_factory_busy`` is high. ``o_factory_reads`` carries this value for the CAL_BUSY check of lrp_dma. Writing
FACTORY = 1 while it reads 1 has no further effect. Writing FACTORY = 0 withdraws a request that no point start has taken yet.
A point start in the access cycle of that write takes the request first, and the run goes on. FACTORY_ERR is set by
``i_evt_cal_err`` and cleared when the next run starts. STATUS.FACTORY_BUSY and CAL_STATUS.FACTORY_BUSY are
``i_factory_busy``.

The counters at 0x080..0x0B8 are ACCEPTED, TAG_ERR, CHAN_ERR, TDC_ERR, GATED, DISARMED, SATURATED, MARKER_ERR,
MARKER_DISARMED, OVERRUN, POINTS, REF_MISSING, REF_DOUBLE, ZOOM_GUARD and ZOOM_OUT, in this order. They count the
``i_cnt`` fields (``zoom_guard`` and ``zoom_out`` for the last two), ``i_point_close`` (POINTS),
``i_ref_missing_inc`` and ``i_ref_double_inc``. CNT_COINC_DROP adds ``i_coinc_drop_inc`` (0 to 8), which
lrp_coinc raises in the cycle before the first record item of a channel. SATURATED counts the sum of
``i_sat_events`` over the ten banks, delayed by one cycle. CNT_LOCAL_REJECT counts the sum of
``i_local_reject_inc`` over the eight lanes (0 to 64), which is also formed in a stage of its own. Increments are registered before they are added, so an
increment present in cycle t is in the counter from cycle t+2 (SATURATED and CNT_LOCAL_REJECT, with their own delay, from t+3). A counter
that would pass 0xFFFFFFFF stays there.

APB timing
----------

An access is served in the cycle after the first cycle in which PSEL is high and PREADY is low, so a normal
access has no wait state. In that first cycle the register is read, the legality of a write is decided, and a
TBL_DATA read issues ``o_tbl_rd_req`` in the next cycle. A TBL_DATA read holds PREADY low until the cycle after
``i_tbl_rd_valid``. A write takes effect at the end of the access cycle (PSEL, PENABLE and PREADY high). PSLVERR is valid with PREADY,
PRDATA is zero for writes and whenever PREADY is low. The pulses
``o_err_clear`` and ``o_health_clear`` are high in the cycle after the access cycle. PREADY is
low in reset, and an access whose setup cycle is the first cycle after reset is served normally.

Ring flush
----------

A write of RING_FLUSH = 1 makes the cycle after its access cycle the request cycle. When no context is in use in
that cycle, ``o_flush_req`` is high in it and lrp_dma answers in the next cycle with ``i_flush_done`` or
``i_flush_refused``. Otherwise ``o_flush_req`` stays low, because a closed point that waits for its claim holds a
context that lrp_dma does not see yet, and lrp_regs refuses the flush itself, also in the cycle after the request
cycle. A context is in use until the end of its ``i_ctx_release`` cycle (Point contexts). Every request therefore
has exactly one outcome, two cycles after the access cycle. An accepted flush clears FLUSH_REFUSED and a refused one
sets it, and DMA_STATUS read in the outcome's cycle already shows it. Accesses are at least two cycles apart, so the
outcomes of two requests never fall in one cycle. Should ``i_flush_done`` meet a refusal anyway, the accepted flush
wins, and an assertion flags the case.

Zoom configuration
------------------

ZOOM_CFG.ENABLE drives ``o_cfg.zoom`` and is not shadowed. A write that changes it is refused while ENABLE is
locked, which is while ARM is 1, ``i_running`` is high or a context is in use (DMA_BUSY does not lock it). A write
that leaves ENABLE as it is may change COARSE_SHOTS and MIN_COUNT at any time. Every ZOOM_CFG write is checked
against SHOTS as it reads during the access, and a FRAME_CFG write against COARSE_SHOTS while ENABLE is 1. While
ENABLE is 1, SHOTS >= 2 COARSE_SHOTS therefore holds at every point start, and an assertion checks it.

FRAME_GATE reads back its 11-bit fields as written. While ENABLE is 0 a gate above 1,023 drives ``o_cfg`` as
1,023, so ingress and the context of a point without zoom see the values of a short-range point.

Writes at a point boundary
--------------------------

Shadowed registers read back the last written value at once and drive ``o_cfg``. The context of a point latches
``o_cfg`` in the cycle in which ``i_point_start`` is high, so a write whose access cycle is that cycle belongs to
the next point, and a write one cycle earlier belongs to the starting point. COINC_CFG is one register, so all its
fields change at the same point start.

CODE_CFG is not part of the point configuration. Its register in lrp_regs_apb drives ``o_code_cfg`` from the end
of the access cycle of a write, and lrp_code samples it with each request, so a request in the access cycle gets
the old value and a request in the next cycle the new one.

Interrupts
----------

``INT_STATUS[i]`` is set at the end of a cycle in which its event is high, and cleared by a write of 1 whose
access cycle has no event for that bit. ``o_irq`` is a register, high in the cycle after a cycle in which
``INT_STATUS & INT_ENABLE`` is nonzero, and it is held low while ``i_rst_n`` is low.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Event
   * - 0
     - DESC_DONE
     - ``i_evt_desc_done``
   * - 1
     - DROP
     - ``i_evt_drop``
   * - 2
     - AXI_ERR
     - ``i_evt_axi_err``
   * - 3
     - DRIFT
     - ``i_evt_drift``
   * - 4
     - REF_FAULT
     - ``i_ref_valid`` with ``i_ref_have`` = 0, or ``i_ref_missing_inc``, or ``i_ref_double_inc``
   * - 5
     - HEALTH
     - ``i_evt_health``
   * - 6
     - CAL_DONE
     - ``i_evt_cal_done``
   * - 7
     - CAL_ERR
     - ``i_evt_cal_err``
   * - 8
     - OVERRUN
     - the first ``i_cnt.overrun`` after a point start (or after reset)
   * - 9
     - EVENT_ERR
     - ``i_point_close`` with any ``i_close_flags`` bit set
   * - 10
     - ECC_CE
     - any ``i_ecc_ev[q].ce`` nonzero
   * - 11
     - ECC_UE
     - any ``i_ecc_ev[q].ue`` nonzero

Memory protection registers
---------------------------

Each unit that holds macros of class q hands ``i_ecc_ev[q]`` to lrp_regs, already registered, and lrp_regs applies
it at the end of the cycle it arrives in. The two counts of the class add ``ce`` and ``ue`` and stop at 0xFFFF. A
write to an ECC_COUNT register leaves it holding the increment of its access cycle. An event sets its ECC_STATUS
bit, and wins over a W1C of that bit in the same cycle. ECC_LOG is loaded from ``ue_inst`` and ``ue_word`` of the
lowest class whose ``ue`` is nonzero and whose ECC_STATUS uncorrectable bit was clear before the cycle, and VALID
is set with it.

``o_ecc_inj`` is a register: ARM and CLASS as written, and a mask of bit BIT, with bit BIT + 1 when DOUBLE is set.
``i_ecc_inj_done[q]`` with q equal to CLASS clears ARM and loads ACTED, INSTANCE and WORD at the end of its cycle.
A write with ARM = 1 clears ACTED, INSTANCE and WORD, and wins over a report in its access cycle, which belongs to
the previous arming. A write with ARM = 0 withdraws the injection and keeps the report fields, and a report that
arrives after the withdrawal is still recorded.

Counter clear
-------------

A write of bit 0 = 1 to CNT_CLEAR sets every counter, CNT_COINC_DROP, CNT_LOCAL_REJECT and DROP_COUNT to its increment of the access cycle (zero when
there is none) at the end of the cycle after the access cycle. Increments of earlier cycles are lost, and those of
later cycles are added as usual.

Point contexts
--------------

lrp_regs owns four contexts. A context is in use from the end of the ``i_point_start`` cycle that takes it until the
end of the ``i_ctx_release`` cycle that frees it. lrp_dma releases a context in the cycle in which it receives the B
response of the point's descriptor write-back, discards the last record of a dropped or aborted point, or aborts a
point whose records are all written, and raises ``i_ctx_release`` for it two cycles later. The context is therefore
free from the third cycle after that event. When several releases are pending, lrp_dma raises them one per cycle,
lowest context first. ``o_ctx_free`` is high when a context is free and ``o_ctx_next`` is the lowest-numbered free
one (0 when none is). In the ``i_point_start`` cycle context ``i_point_ctx`` latches:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - cfg
     - ``o_cfg`` of that cycle
   * - temp
     - ``i_temp_code`` of that cycle
   * - point
     - number of points started since reset (0 for the first)
   * - buf_sel
     - ``i_point_buf``
   * - factory, factory_last
     - factory run bookkeeping, below
   * - flags
     - 0
   * - n_fine, zoom_short
     - 0
   * - run_first
     - 1 when ``i_synced`` was low in the cycle before
   * - scan_start
     - ``i_scan_angle`` of the cycle before

In the ``i_point_close`` cycle ``flags`` of ``i_close_ctx`` takes ``i_close_flags``. When the context is that of
a zoom point (``cfg.zoom`` set), ``n_fine`` and ``zoom_short`` take ``i_close_n_fine`` and ``i_close_short`` in
the same cycle, and a point without zoom keeps them at 0. TEMP_STATUS[27:16] takes
the temperature latched by the last started point.

The cycle before ``i_point_start`` is the cycle of the marker that starts the point. Ingress is still in SYNC
there when the marker is the sync marker and already in RUN when it closes the previous point, so ``run_first`` is
the first-point mark. ``i_synced`` is registered for this in lrp_seq, and the register is cleared by reset.

Scan angle
----------

Every point samples ``i_scan_angle`` twice, in the cycle of the marker that starts its first accumulating shot
(a_start) and in the cycle of its closing marker (a_close). Ingress reports these markers late, so
``i_scan_angle`` passes through two registers and each pulse takes the stage that matches its delay:

.. list-table::
   :header-rows: 1

   * - Pulse
     - Marker cycle
     - Value written
   * - ``i_point_start``
     - one cycle before
     - ``scan_start`` of ``i_point_ctx`` takes the angle after one register
   * - ``i_guard``
     - one cycle before
     - ``scan_start`` of ``i_guard_ctx`` takes the angle after one register, replacing the start value of the
       zoom point
   * - ``i_point_close``
     - two cycles before
     - a_close is the angle after two registers. A zoom point with ``i_close_short`` writes it to ``scan_start``
       too

In the close cycle both samples are registered, and in the next cycle ``alpha`` of the context takes
``(a_start + a_close) >> 1``, with bit 15 inverted when the 17-bit difference ``a_close - a_start`` lies outside
-2^15 to 2^15 - 1. This equals the interface formula ``a_start + floor(D / 2)`` modulo 2^16 for every pair, and it
keeps one adder in the path because sum and difference are formed side by side. A ZOOM_SHORT point uses a_close
for both samples and gets ``alpha`` = a_close. ``alpha`` is written whatever XYZ_CFG.ENABLE holds, and it is final two cycles after
``i_point_close``, long before the point's sweep can start. A reset clears both fields with the context and drops
a pending ``alpha``.

Factory run
-----------

Writing CAL_CTRL.FACTORY = 1 requests a run. At the next point start the run begins: ``o_factory_start`` is high
in that ``i_point_start`` cycle, and the remaining shot count R is set to CAL_SHOTS. Each point started during
the run has factory = 1. With S the point's SHOTS, the point has factory_last = 1 when R <= S, which ends the run,
and otherwise R becomes R - S.

Sweep sequencing
----------------

Closed points wait in a queue in close order. The sweep of the oldest closed point, of buffer b, is claimed when
``i_fence_done`` has been seen for b since b's last sweep start, ``i_sweep_busy`` is low, and no sweep start is
waiting for ``i_sweep_busy`` to rise. ``o_claim_req`` is then high with ``o_claim_ctx`` until a cycle in which
``i_claim_ack`` or ``i_claim_drop`` is high. In the next cycle ``o_claim_req`` is low and ``o_sweep_start`` is
high for one cycle with ``o_sweep_buf`` and ``o_sweep_ctx`` of the point. A dropped point is swept too, so its
buffer is cleared. The conditions are evaluated on registered state, so ``o_claim_req`` rises two cycles after
``i_fence_done`` at the earliest, and one cycle after ``i_sweep_busy`` falls. An answer while ``o_claim_req`` is low
is ignored. The next claim waits until ``i_sweep_busy`` has been seen high after the sweep start and has fallen
again.
