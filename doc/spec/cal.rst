Reference path and calibration (lrp_ref, lrp_cal)
=================================================

lrp_ref measures the two reference channels of every point and watches their events shot by shot. lrp_cal holds
the calibration table, takes a coefficient snapshot for every point, combines the reference times, runs the drift
filter and turns each measured candidate into a calibrated candidate item for lrp_coinc. Times and ranges are in
1/16 TDC LSB throughout.

Reference time (lrp_ref)
------------------------

The reference banks are read with slot 0 of every sweep: when ``i_sweep.valid`` is set and ``i_sweep.slot`` is 0,
``i_ref_data[j]`` holds bin ``i_sweep.bin`` of reference channel 64 + j. Bins arrive in ascending order, possibly
with idle cycles between them. The configuration is that of context ``i_sweep.ctx``, taken at bin 0.

For each channel the largest count h in [REF_LO, REF_HI] is found (the earliest bin on a tie). Its centroid uses
the bin p and its neighbours p-1 and p+1, each only if it lies in [REF_LO, REF_HI] and in 0..1023. With H the sum of
the used counts, Sd = h(p+1) - h(p-1) over used neighbours and Sr the sum of the used residual sums:

* X = 32 Sd + Sr,
* q = sgn(X) * floor((32 \|X\| + H) / (2 H)),
* time = 512 p + q, clamped to [0, 2^20 - 1].

This is the lrp_interp arithmetic with B = 0, W = 1 and MULTI_EVENT weighting in every mode. A channel has a time
(``have`` bit set) only when its largest count is at least REF_MIN and at least 1. Without a time its ``ch_time`` is 0.
A zoom point is measured in the same way, so reference times always lie below 2^20 and the top bit of ``ch_time``
is 0. lrp_cal relies on this, and an assertion checks it.

The result (``ref_res_t``) is presented on ``o_ref_valid`` for one cycle, 31 cycles after the cycle that carried
slot-0 bin 1023. It carries the sweep's context, both ``have`` bits and times, and the point's missing and double
pulse counts, which are then cleared for that context.

Reference pulse monitor (lrp_ref)
---------------------------------

The monitor follows the accepted reference events (``i_evt_valid``, ``i_evt_chan`` 0 for channel 64 and 1 for 65,
``i_evt_ts``) and the shot closes. Events presented in the cycle of ``i_shot_close`` belong to the next shot.
``i_shot_ctx`` must name, in every cycle, the context of the shot that is open, and in a close cycle the context of
the shot being closed. An event is tested against REF_LO, REF_HI, PULSE_WIDTH and MODE of the context named by
``i_shot_ctx`` in the cycle it is presented, except an event presented together with ``i_shot_close``, which is
tested against the context named in the following cycle.

For each channel and shot the monitor keeps whether an event with bin (ts[14:5]) in [REF_LO, REF_HI] was seen, and
the smallest and largest such bin. At the close of a shot, for each channel:

* no event in the window counts one missing pulse,
* MULTI_EVENT only: largest bin - smallest bin > PULSE_WIDTH counts one double pulse.

The counts of a point's shots are summed per context, saturating at 255. ``o_missing_inc`` and ``o_double_inc`` pulse
once for every counted case, so a shot in which both channels miss gives two pulses on consecutive cycles. The first
pulse comes 4 cycles after the close when no earlier pulse is pending. Pending pulses are held in a saturating 4-bit
counter per kind, which cannot fill while closes are at least 2 cycles apart.

Calibration table
-----------------

The table image is 1,072 words of 32 bits. Word 16 ch + k holds ``{gain_dev[15:0], offset[15:0]}`` of channel ch
(0..65) at breakpoint k (0..15), and word 1056 + j holds ``{walk[2j+1], walk[2j]}``. Offsets and walk entries are
signed, in 1/16 LSB. The gain is 1 + g * 2^-19 with g signed. Rows 64 and 65 hold the nominal reference times as their
offsets; their gains are not used.

Two copies of the table are kept in two one-port RAMs, each an ECC wrapper instance of 32 data bits (``lrp_ram_ecc``,
2048 words, instance = physical copy). One is active, the other is the shadow. Swapping exchanges their roles, it
copies nothing.

=====================  ================================================================================
event                  action
=====================  ================================================================================
``i_tbl_load_start``   SHADOW_READY := 0, which cancels a pending swap; the shadow is then rewritten
``i_tbl_wr_valid``     shadow word ``i_tbl_wr.addr`` := ``i_tbl_wr.data`` (one word per cycle)
``i_tbl_load_done``    SHADOW_READY := 1
point start            if SHADOW_READY and no ``i_tbl_load_start`` in the same cycle: swap, SHADOW_READY := 0
idle swap              if SHADOW_READY while ``i_running`` is low, no snapshot is queued or running, no factory
                       results are being written and there is neither a point start nor a load start in that
                       cycle: swap, SHADOW_READY := 0
=====================  ================================================================================

SHADOW_READY is ``o_shadow_ready``. After a swap the shadow holds the previously active table. At reset the active
copy is RAM 0 and SHADOW_READY is 0.

After reset the table clear writes zero to word w of both copies in cycle w (0 to 1,071), and ``o_tbl_clear_done``
rises in cycle 1,072. No load, factory access, snapshot read or read-back reaches a copy before then. A point start
during the clear is queued, and its snapshot starts when the clear has ended. Until the first load both copies read
as zero offsets, gain deviations and walk entries.

The table scrubber follows doc/spec/ecc.rst (Table) on physical copies. It issues no read while one of its reads is
still in flight (the three cycles up to its decode) or a write-back is pending, so at most one word is under scrub.
TABLE_SCRUB = 0 stops new scrub reads, and a write-back that is already pending is still issued or cancelled.
``dv/formal/table/table.sby`` proves, at eight words per copy with free loads, factory accesses, snapshots,
read-backs, scrub settings and injections, that a scrub write-back never lands on a word that a load or the factory
wrote after its scrub read. The same property is a concurrent assertion of lrp_cal_table.

Read-back
---------

``i_tbl_rd_req`` (one cycle) asks for word ``i_tbl_rd_addr`` of the active (``i_tbl_rd_shadow`` = 0) or the shadow
copy, resolved when the read reaches the RAM. The read reaches the RAM in the cycle after the request unless that
copy is busy with the table clear, a table write or a snapshot read, which take precedence. ``o_tbl_rd_valid`` pulses
with ``o_tbl_rd_data`` 4 cycles after the read reaches the RAM, so 5 cycles after the request when the copy is free.
The data is corrected, and an uncorrectable word is returned as read and only counted. Only
one read may be outstanding. A word address of 1,072 or more returns undefined data.

Coefficient snapshot
--------------------

At every point start the context's coefficient set is filled from the copy that is active after any swap of that
cycle. The set is complete 160 cycles after the point start cycle (or after the end of the table clear), long before
the point's reference result or records can arrive. Point starts that come while a snapshot runs are queued (up to
four) and served in order, each reading the copy that was active after its own start. A later start can swap that
copy into the shadow, which a table load then rewrites. At ``i_tbl_load_start`` the number of snapshots queued or
running is therefore taken into a count, which falls as each of them ends, and ``o_tbl_hold`` is high while it is
nonzero. lrp_dma requests no image burst while ``o_tbl_hold`` is high. Snapshots that start after the load start need no wait, because a load clears
SHADOW_READY and so blocks every swap until it is done. An assertion checks that no table word is written while
``o_tbl_hold`` is high.
The temperature code, T_BASE and T_SHIFT are those of the context. A T_SHIFT above 8 is used as 8.

With d = temp - T_BASE (signed), S = T_SHIFT and L = 15 * 2^S:

===================  ===========  ================  =============
case                 row k        weight w          TEMP_CLAMPED
===================  ===========  ================  =============
d < 0                0            0                 1
d > L                15           0                 1
d = L                15           0                 0
otherwise            d >> S       d mod 2^S         0
===================  ===========  ================  =============

For offset and gain deviation alike, with a = row k and b = row min(k + 1, 15) (signed 16 bits),
value_i = 16 a + floor(16 (b - a) w / 2^S). value_i is 21 bits signed with 4 extra fractional bits: offset_i in
1/256 LSB, gain g_i with gain = 1 + g_i * 2^-23. The walk entries are copied unchanged. The nominal reference times
nom64_i and nom65_i are the offset_i of rows 64 and 65.

A snapshot reads only the active copy and writes only its context's set, and a record uses only its own context's
set, so a table load or swap never mixes two tables within a point.

Reference time of a point
-------------------------

On ``o_ref_valid`` of lrp_ref the point's reference time t_ref (1/16 LSB, signed) is formed:

=================  ===============================================  =========
reference result   t_ref                                            REF_LOST
=================  ===============================================  =========
both channels      floor((t64 + t65) / 2)                           0
channel 64 only    t64 + floor((nom65_i - nom64_i) / 32)            0
channel 65 only    t65 + floor((nom64_i - nom65_i) / 32)            0
none               floor((nom64_i + nom65_i) / 32)                  1
=================  ===============================================  =========

The lone-channel rule is the mean of the present time and the other channel estimated as present time plus the
nominal difference. The nominal reference time t_nom = floor((nom64_i + nom65_i) / 32).

Drift filter
------------

The filter follows the deviation e = t_ref - t_nom of the measured reference time from the nominal of the point's
own coefficient set, so a change of temperature is followed at once by the table and the filter removes only the
slow residual. The filter value f is held with 12 fractional bits below 1/16 LSB (1/65536 LSB, 34 bits signed)
together with a valid bit. Both are cleared by reset and the valid bit also by every point with TRACK = 0 and every
point of a factory run. Points are handled in sweep order.

* TRACK = 0, or a point of a factory run (its context's FACTORY bit): t_use = t_ref. DRIFT = 0.
* TRACK = 1 and REF_LOST: t_use = t_ref (the nominal), the filter is neither used nor changed, DRIFT = 0.
* TRACK = 1 in an all-channel ECC point (the snapshot's all-channel bit, or ``i_ref_ecc`` with the reference result
  for a marked reference channel): handled as a REF_LOST point, with t_use = t_ref. The point's REF_LOST flag is
  that of its reference result.
* TRACK = 1 with a reference: if the filter is not valid, f := 4096 e and it becomes valid; otherwise
  f := f + ((4096 e - f) >>> TRACK_SHIFT) (arithmetic shift, floor, a TRACK_SHIFT above 12 used as 12).
  Then d = (f + 2048) >>> 12, t_use = t_nom + d and DRIFT = \|d\| > TRACK_MARGIN. A point with DRIFT pulses
  ``o_drift`` once.

A tracked point with a reference also finds the filter not valid when its coefficient set was read from a copy in
another table epoch than the set of the filter's last update, because f then holds a deviation from other nominal
times. A copy enters a new epoch when it becomes active (a swap, also a deferred one) and when a factory group
writes into it (``o_bank_new`` of the table, one bit per copy). The snapshot does not count epochs. At the start of
each snapshot it notes in ``o_new_epoch`` of the context whether its copy differs from the copy of the previous
snapshot or has entered a new epoch since that snapshot began. This is exact because sets are read in point order and
a copy keeps its epoch from a point's start until the point's snapshot reads it. A load into it waits for the
snapshot and a factory group waits for the queue to empty. A count of epochs would instead alias after enough swaps
between two points, for example while disarmed. The filter keeps a flag of an epoch change seen in the points that
left it alone (tracked points with REF_LOST and tracked all-channel ECC points) and restarts when the flag or the
point's own bit is set.

The register holds f + 2048, so d is its upper bits and needs no add. The path has nine stages: capture, sums,
reference time, deviation, step, scaled step with the low half of the update, the high half, rounding, and t_use
with the margin check.

REF_FAULT of the point is set when its missing or double pulse count is nonzero.

Range
-----

Every measured candidate of the point becomes one candidate item. The signal per shot is
u = floor(16 sig / N) (lrp_div) with N = SHOTS, or N = N_f (``n_fine`` of the context) in a zoom point. The walk
index is j = u >> WALK_SHIFT and the walk weight w = u mod 2^WALK_SHIFT. If j >= 31 the walk is entry 31 and
w = 0. Otherwise walk_i = 16 walk[j] + floor(16 (walk[j+1] - walk[j]) w / 2^WALK_SHIFT) in 1/256 LSB.

With the channel's offset_i and g_i from the snapshot:

* dt = time16 - t_use, saturated to [-2^20, 2^20 - 1], or to [-2^21, 2^21 - 1] in a zoom point,
* X = 16 dt + floor(g_i * dt / 2^19) - offset_i - walk_i (1/256 LSB),
* range16 = floor((X + 8) / 16).

X is the exact value of gain * dt - offset - walk with 4 extra fractional bits, and range16 is X rounded to
1/16 LSB with halves up. dt (22 bits) and g_i (21 bits) are each cut into three slices of 7 bits, the top slice
signed. The top slice of dt takes bit 21 as its sign bit, so every slice product is still 8 by 8 bits. The nine slice
products (one stage) are added by weight 2^(7k) in the next. The three lowest weights are then summed and shifted
down by 19 while the two highest, which are multiples of 2^19, go in whole, so the floor is exact. The time
difference is formed over two stages, its low 10 bits first, and is saturated in the stage of its upper bits. The
walk weight is held as w 2^(7 - WALK_SHIFT), which is exact because w < 2^WALK_SHIFT, so the walk product is
shifted by the constant 7. X is summed in halves of 16 bits over two stages, the low halves first.

Candidate items
---------------

lrp_cal emits one ``cand_rec_t`` item per ``echo_meas_t`` item, in the same order, 31 cycles after it, so the
items of a channel keep their time order. Every candidate is calibrated, up to eight per channel and 512 per point,
and the unit takes one item per cycle without a stall. The record fields and flags of the point are taken when the
item leaves the signal-per-shot divider and has waited one cycle for the decode of its coefficient read, 22 cycles
after it arrives. Only an item with ``has_echo`` that was not dropped reads its channel's offset and gain.

=============  ===================================================================================
field          value
=============  ===================================================================================
ctx, chan      copied
last           copied
has_echo       copied, 0 for a channel without candidates
dropped        copied, 1 for a candidate dropped by lrp_interp (S0 <= 0)
rank           copied
bsum, time16   copied
sig, width     copied
range16        as above for an item with has_echo and not dropped, 0 otherwise
ref_missing    the point's missing pulse count
ref_double     the point's double pulse count
flags          see below
=============  ===================================================================================

==============  ====================================================================
flag            source
==============  ====================================================================
REF_LOST        point, no reference channel had a time
REF_FAULT       point, missing or double count nonzero
TEMP_CLAMPED    point, from the snapshot
DRIFT           point, drift filter
SATURATED       item's channel flags
NO_BG           item's channel flags (no_block)
ECHO_DROPPED    0, set by the echo cut of lrp_coinc
TAG_ERR         context flags
MARKER_ERR      context flags
EVENT_ERR       context flags
PILEUP_SAT      item's channel flags
FLOOR_HIT       item's channel flags
FACTORY         context factory bit
ZOOM_SHORT      context ``zoom_short`` bit
COINC_DROP      0, set by lrp_coinc
HIST_ECC        item's channel flags
CAL_ECC         the snapshot's mark of the item's channel or of the point, or an uncorrectable offset or gain
                read of the item itself
==============  ====================================================================

Each snapshot keeps, for its context, a mark per receive channel and an all-channel bit, both cleared when the
snapshot starts. An uncorrectable read of a word of rows 0 to 63 marks that word's channel, and one of rows 64 or 65
or of a walk word sets the all-channel bit. The data bits as read are used in every case.

A ZOOM_SHORT point has N_f = 0, and none of its items has an echo, which an assertion checks. The quotient of its
division by zero is therefore never used.

The items of a point must come after the point's reference result has been handled, which is complete 10 cycles
after ``o_ref_valid``. lrp_merge holds a point's channels until its reference result, and lrp_interp adds 63 cycles.

Factory mode
------------

A factory run is made of the points whose context has the FACTORY bit; the point with FACTORY_LAST ends it.
lrp_regs sets both bits at point start. The run begins in the cycle after the start of its first point, which
clears every sum and count, and ``o_factory_busy`` is high from the following cycle until the results are written.
``i_factory_start`` marks the start cycle of a run's first point and is used only by the checks below. Points of a run use their own snapshot like any other point.
Zoom points take part like any other point. A ZOOM_SHORT point with a reference counts in N but adds to no receive
channel's sum, because it has no echo. A channel's echo is chosen among the echoes that the point would report with
the coincidence filter off, whatever COINC_CFG holds.

A run ends in the cycle in which ``o_factory_busy`` falls, with the pulse of ``o_cal_done`` or ``o_cal_err`` and the
new ``o_cal_fail``. CAL_CTRL.FACTORY reads 1 up to the cycle before, so a new request is taken at the earliest in
that cycle and its run starts at a later point start. The end of one run and the start of the next therefore never
fall in one cycle, and FACTORY_ERR reads 1 for at least one cycle before the next run clears it. Assertions check
that the first point of a run starts while no run is in progress and that no run starts in the cycle of
``o_cal_done`` or ``o_cal_err``.

=====================  ==========================================================================================
quantity               rule
=====================  ==========================================================================================
N                      number of factory points with a reference (REF_LOST points and all-channel ECC points are
                       left out)
receive channel sum    per point counted in N, unless an item of the channel carries HIST_ECC or CAL_ECC, the
                       strongest echo of the channel adds
                       v = floor((16 dt + floor(g_i dt / 2^19) - walk_i + 8) / 16), the range of the echo without
                       its offset in 1/16 LSB, and its count is incremented; the echo is taken among the
                       candidates with rank < ECHOES (ECHOES of the point's context) that were not dropped, the
                       largest sig, the first in time order on a tie
row 64 and 65 sums     per point counted in N, t64 (t65) adds to row 64 (65) when that channel has a time
breakpoint k           per factory point, k = 0 if d < 0, else min(15, (d + 2^S / 2) >> S) with d = temp - T_BASE,
                       S = T_SHIFT (above 8 used as 8, 2^S / 2 is 0 for S = 0); every point of the run must give
                       the k of its first point, REF_LOST and all-channel ECC points included
failed channel         count = 0, or 2 count < N
=====================  ==========================================================================================

The run ends when the item of channel 63 with ``last`` of the FACTORY_LAST point has passed lrp_cal. If the
breakpoint changed, nothing is written, ``o_cal_fail`` becomes all ones and ``o_cal_err`` pulses. Otherwise, for
every channel that did not fail, the mean m = floor(sum / count) (floor also for negative sums) gives the offset
m - 16 TARGET_T for receive channels and m for rows 64 and 65, saturated to 16 bits signed. The offset replaces the
offset half of word 16 ch + k of the active copy, the gain half is kept. When every offset is written,
``o_cal_fail`` shows the failed channels (bit ch) and ``o_cal_done`` pulses. ``o_cal_fail`` holds until the end of
the next run.

The results are written as one group. The writing waits until no snapshot is queued or running, and from then on
no queued snapshot starts and no swap takes effect until the group is complete. A point start during the group still
clears SHADOW_READY if it takes the shadow, and its snapshot, which runs after the group, reads the copy that becomes
active. A table load must not write while such a deferred swap waits, which an assertion checks. lrp_dma refuses a TABLE
descriptor with CAL_BUSY while CAL_CTRL.FACTORY reads 1, so no load starts during a run, and lrp_seq begins a run
only at a point start with no load in progress (``o_tbl_busy`` of lrp_dma), so none is running either. The group takes
4 cycles per written channel: the read, two cycles for the decode, and the write. If the read is uncorrectable the
word is left unwritten and the channel's bit is set in ``o_cal_fail``. Read-back requests wait while the group uses
the active copy.
