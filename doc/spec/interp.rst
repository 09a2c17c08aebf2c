Echo interpolation (lrp_interp)
===============================

lrp_interp turns each candidate of the merged lane stream into a measured candidate: a background-corrected
centroid time, a signal count and a pulse width. It accepts one item per cycle and returns every item after a fixed
latency of 63 cycles, in input order. Items without a candidate (``has_echo = 0``) pass through with the same
latency. A point has up to eight items per channel, 512 in all, and the unit never stalls. It holds no state beyond
its pipeline, and reset only clears the valid bits.

Inputs
------

Every item (``echo_cand_t``) carries the peak position p, the background block sum B (``bsum``, 22 bits, read as
background in 1/1024 count per bin) and a window of seven bins p-3..p+3. The position is a time bin of 11 bits,
0 to 1,023 in a point without zoom and 0 to 2,047 in a zoom point. Window entry i (0..6) holds bin
b = p + d with d = i - 3: raw count h (10 bits), raw residual sum r (15 bits), fine count cf (``wc``, 20 bits,
1/256 count) and a valid bit. The configuration comes from the item's context: WINDOW (W, 1..3)
and MODE. The rank of the candidate travels with the item, and its place in time order (``idx``) is not used.

A window bin is *used* when its valid bit is set and \|d\| <= W. Unused bins contribute nothing to any sum, to the
peak value or to the width. In the formulas below every sum runs over used bins only. The centre bin (d = 0) is
used whenever its valid bit is set.

Residual term
-------------

The residual term r'_f is the residual sum scaled to the fine count, in 1/256 count times TDC LSB.

==============  ==========================================================================================
MODE            r'_f
==============  ==========================================================================================
MULTI_EVENT     256 r
FIRST_PHOTON    floor(m * cf / 64), with the mean residual m = floor(64 r / h) (11 bits, 1/64 LSB);
                m = 0 when h = 0. If r >= 32 h (not possible for a histogram bin) m saturates to 2047.
==============  ==========================================================================================

Sums
----

All sums are exact signed integers.

=========  ===================================================  ==================================
name       definition                                            unit
=========  ===================================================  ==================================
v_d        4 cf - B                                              1/1024 count
S0         sum of v_d                                            1/1024 count
n          number of used bins                                   (0..7)
D          sum of d * cf                                         1/256 count times bin
M          sum of (64 d + 31)                                    (-291..508)
R          sum of r'_f                                           1/256 count times LSB
S1x2       256 D + 8 R - M * B                                   1/2048 count times LSB
=========  ===================================================  ==================================

S1x2 equals 2048 times the moment sum(32 d c + r' - bg (32 d + 15.5)) of the plan, with bg = B / 1024 and counts in
whole units, so no precision is lost before the division. In MULTI_EVENT mode cf is 16 c, so 4 cf equals 64 c
exactly.

Time
----

S0 <= 0 drops the echo: ``dropped = 1``, ``has_echo`` stays 1, and time16, sig and width are 0. Otherwise

* k = 0 for S0 < 2^22, otherwise the number of bits S0 has beyond 22 (1 to 3, S0 being at most 7 * 4 * (2^20 - 1)),
* q = sgn(S1x2) * floor((floor(8 \|S1x2\| / 2^k) + floor(S0_k / 2)) / S0_k) with S0_k = floor(S0 / 2^k), which is
  8 S1x2 / S0 rounded to the nearest integer with halves away from zero, the operands first cut to a 22-bit divisor,
* time16 = 512 p + q, clamped to [0, 2^20 - 1], or to [0, 2^21 - 1] in a zoom point,
* sig = floor(S0 / 1024), saturated to 65535.

The quotient is taken with lrp_interp_div (37-bit numerator, 22-bit divisor). It compares the top 16 bits of the
numerator with the divisor to find a quotient of 2^21 or more, and forms the 21 lower quotient bits by restoring
steps. For k = 0, q equals sgn(S1x2) * floor((16 \|S1x2\| + S0) / (2 S0)). A quotient magnitude of 2^21 or more is
held at 2^21 before the add, which leaves the clamped time unchanged in every point, because 512 p is below 2^20.

Width
-----

The width is the full width at half maximum of the used window values v_d, relative to the centre value
V = v_0. If the centre bin is not used, or V <= 0, the width is 0. Otherwise the left and right edges are found
independently. For the right edge, let k be the smallest k in 1..W for which bin +k is unused or 2 v_k < V.

=========================================  =======================================================
case                                        right edge position e_R (bins from p)
=========================================  =======================================================
no such k                                   W
bin +k unused                               k - 1
2 v_k < V                                   (k - 1) + f / 512, f = floor(512 a / b),
                                            a = 2 v_(k-1) - V, b = 2 (v_(k-1) - v_k)
=========================================  =======================================================

Note that 0 <= a < b in the last case, so f is 0..511. The left edge e_L is found the same way with bins -k.
The width in 1/16 TDC LSB is

* width = 512 ((k_R - 1) + (k_L - 1)) + f_R + f_L, with k - 1 replaced by W and f by 0 when no k exists and f by 0
  when the bin is unused.

The largest width is 512 * 6 = 3,072 (6 bins) plus the fractions.

Pass-through and outputs
------------------------

===============  =====================================================================
field            value
===============  =====================================================================
ctx, chan, last  copied
rank             copied
flags, bsum      copied
has_echo         copied
dropped          S0 <= 0 and has_echo; 0 for an item without an echo
time16           as above, 0 when dropped or without an echo
sig              as above, 0 when dropped or without an echo
width            as above, 0 when dropped or without an echo
===============  =====================================================================

Latency
-------

``o_valid`` and ``o_meas`` follow ``i_valid`` and ``i_cand`` by exactly 63 cycles. The configuration (WINDOW, MODE)
is read from ``i_ctx`` in the cycle the item is presented. ZOOM, which selects the clamp, is read from the item's
context in the cycle before the item leaves. It is latched at the point start and held until the context is
released, which is after the point's items have passed.
