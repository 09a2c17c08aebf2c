ECC and scrubbing of the SRAM
=============================

Every SRAM macro of the block holds its words under a single-error-correcting, double-error-detecting (SECDED) code
in the macro's spare bits: the 80 histogram sub-arrays, the two calibration table copies, the eight coefficient
macros and the eight dump buffer macros, 98 macros. This note gives the code, the wrapper, the classes and the
rules that every reader follows. The registers, record flags, errors and contention rows are in the interface
specification (Memory protection, Registers, Errors, Contention).

Not covered: flops (the window stores, the angle tables, the walk entries of the coefficient sets, the nominal
reference times of a snapshot, FIFOs and registers) and the register files of the transform's side queue, which hold
an item for 60 cycles. An upset there is neither corrected nor detected.

The codes
---------

Each data width has a Hsiao code: every column of the check matrix H has odd weight, the columns of the check bits
have weight 1 and the data columns weight 3 or more, all distinct.

.. list-table:: Codes
   :header-rows: 1

   * - Class
     - Data bits k
     - Check bits r
     - Code word n = k + r
     - Macro
   * - HIST (histogram sub-arrays), DUMP (dump buffer)
     - 25
     - 6
     - 31
     - fakeram7_2048x39 (receive banks), fakeram7_256x32 (reference banks, dump buffer)
   * - COEF (coefficient offsets and gain deviations)
     - 21
     - 6
     - 27
     - fakeram7_256x32
   * - TABLE (calibration table copies)
     - 32
     - 7
     - 39
     - fakeram7_2048x39

The code word is ``{c[r-1:0], d[k-1:0]}``: data bit j in code bit j, check bit i in code bit k + i. Spare macro bits
above bit n-1 are written as zero and never read. The check matrices, given as one data mask per check bit, and the
inversion masks are the constant tables ``ECC_ROWS_<k>`` and ``ECC_INV_<k>`` of ``rtl/lrp_ecc_pkg.sv`` and the
tables of ``doc/spec/ecc_codes.rst``, both written by ``rtl/gen/lrp_ecc_gen.py``. ``make lint`` checks that the
committed files are those the generator writes.

Encode. ``c[i] = ^(d & ROWS[i]) ^ INV[i]``.

Decode of a read code word ``{c', d'}``: the syndrome is ``s[i] = ^(d' & ROWS[i]) ^ c'[i] ^ INV[i]``.

* s = 0: the word is clean, data d'.
* s equals the column of data bit j (``s[i] = ROWS[i][j]`` for every i): data bit j is flipped, data ``d' ^ (1 << j)``,
  corrected.
* s has weight 1: a check bit is flipped, data d', corrected.
* any other s (even weight, or odd weight and no column): uncorrectable, data d' as read.

The inversion mask has even weight, at least 2, and is chosen by the generator so that a code word of all zeros
and a code word of all ones both decode as uncorrectable. The all-zero word has the mask as syndrome, so it is
uncorrectable at every width. With 25 data bits the all-one word cannot be made uncorrectable: its 31 columns are
all but one of the 32 odd 6-bit columns, so its syndrome, the unused column XOR the mask, is always a column of
the code. There the generator takes the first mask (by weight, then value) under which the all-one syndrome is
the column of a check bit, so the all-one word decodes as corrected with its data bits as read, and is counted
and flagged as corrected. The generator checks, exhaustively at each width: every column is distinct and of odd
weight; every single-bit error gives its own column as syndrome (so it is corrected to the written data); every
double-bit error gives a nonzero syndrome that is no column (so it is uncorrectable); the all-zero code word is
uncorrectable; and the all-one code word is uncorrectable, or with 25 data bits a check bit error. The code word
of zero data is ``{INV, 0}``.

The wrapper
-----------

``lrp_ram_ecc`` wraps ``lrp_ram_sp`` for one class.

.. list-table:: Ports of lrp_ram_ecc
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - DEPTH, WIDTH
     - parameter
     - words, and data bits k (25, 21 or 32); the check bits r follow from k (``ecc_check_bits(k)`` in lrp_pkg)
   * - i_clk, i_rst_n
     - in
     - clock, and the unit's synchronous reset, which clears the read pipeline's valid bits and the flags
   * - i_en, i_we, i_addr, i_wdata
     - in
     - one access per cycle, as on lrp_ram_sp; a write stores the code word of i_wdata
   * - i_flip
     - in
     - n bits, XORed into the code word of a write in the same cycle; zero except for the injection
   * - o_rdata
     - out
     - data of the read issued in cycle t, from cycle t + 3 (ECC_READ_LAT = 3), held until the next read's data
   * - o_ce, o_ue
     - out
     - corrected and uncorrectable flags of o_rdata, held with it
   * - o_rvalid
     - out
     - high in cycle t + 3 for a read issued in cycle t, else low

The decode is a registered stage after the macro's output register, so the read latency is three cycles where
lrp_ram_sp has two. Every reader takes the extra cycle in its own pipeline. A read issued in cycle t is the cycle
with i_en = 1 and i_we = 0 at the wrapper, which is the cycle the macro sees ``ce_in = 1`` and ``we_in = 0``.

Classes and instances
---------------------

.. list-table:: Instances
   :header-rows: 1

   * - Class (code)
     - Instance
     - Word address
   * - HIST (0)
     - ``8 bank + 4 buffer + sub-array``, 0 to 79 (banks 8 and 9 are the reference banks)
     - sub-array word, 0 to 2047 (0 to 255 in a reference bank)
   * - TABLE (1)
     - physical copy, 0 or 1 (not the active or shadow role)
     - table word, 0 to 1071
   * - COEF (2)
     - ``2 context + kind``, kind 0 offset, 1 gain deviation, 0 to 7
     - receive channel, 0 to 63
   * - DUMP (3)
     - ``4 half + word``, 0 to 7
     - buffer word, 0 to 255

Receive channel c lives in bank ``c mod 8`` at slot ``c / 8``, and reference channel 64 + j in bank 8 + j at slot
0. Bin b of slot s of a buffer is word ``(1024 s + b) / 4`` of sub-array ``b mod 4`` (a zoom point addresses its
buffer with the same rule, the time bin in place of b).

Counting
--------

Every read issued to a macro is decoded and counts once in its class: in the corrected count when it decodes as
corrected and in the uncorrectable count when it decodes as uncorrectable. A word read in several cycles counts in
each. Writes never count. Reads of several macros in one cycle each count, whatever their number (up to 80 histogram
reads in a cycle of the histogram scrubber). The design issues no read whose data is not used, except the reads of
the histogram scrubber and of the table scrubber, which are used only to count, log and (table) write back, and
count like any other.

A read issued in cycle t is counted, sets its ECC_STATUS bit, may load ECC_LOG and sets the INT_STATUS bit ECC_CE or
ECC_UE at the end of cycle t + ECC_EV_LAT (ECC_EV_LAT = 6), so an APB read whose setup cycle is t + 7 or later sees
it. Each unit that holds macros of a class hands lrp_regs one ``ecc_ev_t`` per cycle (lrp_pkg): the number of
corrected reads, the number of uncorrectable reads, and the instance and word of the first uncorrectable read of the
cycle, first meaning the lowest instance, or zero instance and word in a cycle without one. Among classes, the
lowest class code is first.

Injection
---------

ECC_INJECT with ARM = 1 and access cycle t arms an injection for its CLASS. The first write to a macro of that class
issued in cycle t + 2 or later stores its code word with bit BIT flipped, and bit BIT + 1 too when DOUBLE = 1. When
several macros of the class are written in that cycle, the lowest instance takes it. Exactly one write takes an
armed injection. Every write counts, the initial clears, the sweep and scrubber clears and the table clear included.
If the write is issued in cycle w, ECC_INJECT reads ARM = 0, ACTED = 1 and the instance and word of that write from
cycle w + 4 at the latest. lrp_regs drives ``ecc_inj_t`` (lrp_pkg) from its register; each unit registers it once,
so a unit sees the arming of cycle t in cycle t + 2, and reports a write that took it with ``ecc_inj_done_t``
in cycle w + 1. A unit takes no second injection before its registered copy of ARM has been low for one cycle.
A write of ECC_INJECT with ARM = 1 clears ACTED, INSTANCE and WORD. A write with ARM = 0 withdraws the injection
and keeps them, and a report of the class that arrives after the withdrawal (from a write in the two cycles before
the units see it) still loads them.

Histogram
---------

The update pipeline reads the old value of a bin three cycles before it is used, so its add and its write move one
cycle later than in release 1.4.1, the sub-array wait follows the new write cycle, and same-bin forwarding covers
one more update in flight (the five previous updates). A forwarded value was never in the RAM, so no error can touch
it. Every update writes its whole word back, corrected.

If the old value read by an update is uncorrectable, the update adds its hits to zero and writes a valid word, and
the channel is marked in a bit per buffer and channel (2 x 66 bits). A sweep or pick sweep read that is
uncorrectable gives a bin of zero count and zero residual and marks the channel too. The marks of a buffer are read
and cleared as the processing sweep of that buffer passes each channel, so each mark belongs to the point that was
accumulated in the buffer and is then swept. The sweep reads every word of the processing buffer (every slot, every
bin, the bins outside the gates and unused zoom pages included) and clears it with a write, so every word of both
buffers is read, corrected and rewritten in every point. Every swept bin goes to the lanes and the dump path with an
ecc flag, 1 when its own read was uncorrectable or its channel is marked in the swept buffer. The mark is cleared in
the cycle that puts out the channel's last bin, and the clear wins over a set in that cycle.

The histogram scrubber runs while HIST_SCRUB = 1 and the histogram is idle: CTRL.ARM = 0, ingress in IDLE, no
context in use, every bank pipeline empty, no sweep or pick sweep running (a pick from its coarse marker to its end)
and the initial clear ended. It keeps an address A (0 after reset, not reset by disarming). In each cycle in which
the scrub timer ticks, it reads word ``A mod depth`` of every sub-array of both buffers of every bank (80 reads),
writes the code word of zero to each of them in the next cycle, and steps A to ``(A + 1) mod 2048``. The scrub timer
is a free-running counter from reset that ticks when its low ECC_CFG.INTERVAL bits are zero, every 2^INTERVAL
cycles. A pass takes ``2048 * 2^INTERVAL`` cycles, 131,072 cycles or 0.246 ms at the reset INTERVAL of 6. The
scrubber issues no read from the cycle after the access cycle of a CTRL write with ARM = 1; the write-back of a read
in that access cycle is still issued in the next cycle. Every word it leaves holds zero, so it may stop anywhere in
its pass.

Table
-----

After reset the table clear writes the code word of zero to word w of both copies in cycle w, for w = 0 to 1,071.
The table takes no load, factory access, snapshot read, readback or scrub read before cycle 1,072; a TBL_DATA read
waits with PREADY low, and the DMA does not take a TABLE descriptor (does not decide on it) before cycle 1,072, so
it stays at the head of the ring until then. The table then reads as zero offsets, zero gain deviations and zero
walk entries until the first load.

The table scrubber runs while TABLE_SCRUB = 1 and the table clear has ended. Its position (copy p, word w) starts at
copy 0, word 0 after reset and runs through words 0 to 1,071 of copy 0, then of copy 1, and again. A tick of the scrub
timer sets a due flag (a tick while it is set is lost). With the flag set and no write-back pending, the scrubber
reads word w of copy p in the first cycle in which copy p has no load write, factory read or write, snapshot read or
readback read, and clears the flag. So it never delays another access. With the read issued in cycle t:

* clean, or uncorrectable: the position steps. An uncorrectable word is counted and logged like any read and left
  as it is.
* corrected: a write-back of the corrected word is pending. It is issued in the first cycle from t + 4 in which copy
  p has no other access. A write to copy p by a load or the factory in any cycle from t + 1 to the cycle before the
  write-back cancels the write-back, and the position does not step, so the next scrub read reads the same word
  again. After an issued write-back the position steps.

The scrubber issues no read while its previous read is still in flight (cycles t + 1 to t + 3), so at most one word is
under scrub, and ticks during the table clear set no due flag. TABLE_SCRUB = 0 stops new scrub reads, while a
write-back that is already pending is still issued or cancelled by the rule above. The scrubber works on physical
copies, so a swap does not disturb it. A pass is 2,144 reads. With the table otherwise idle it reads one a
tick at INTERVAL 2 or more (137,216 cycles or 0.257 ms at INTERVAL = 6) and one every four cycles at INTERVAL = 1
(8,576 cycles).

Snapshot reads. A snapshot read that is uncorrectable uses the data bits as read. If the word belongs to rows 0 to 63
(``16 ch + k``), every record of channel ch in that point carries CAL_ECC. If it belongs to rows 64 or 65 or is a walk
word (1056 to 1071), every record of the point carries CAL_ECC and the point is an all-channel ECC point (below).

Factory writes. A factory offset write is a read-modify-write of the word that holds the offset beside the gain. If
its read is uncorrectable the word is left unwritten, so it stays uncorrectable and flagged, the channel's bit is set
in CAL_FAIL, and the read is counted and logged like any read.

Coefficient sets and dump buffer
--------------------------------

Neither is scrubbed: a coefficient set is rewritten at every point start and a dump word lives for a few hundred
cycles, and both are written before they are read. A range calculation whose offset or gain read is uncorrectable
uses the data bits as read and sets CAL_ECC in the record of the candidate's channel in that point. The nominal
reference times of a snapshot are flops, so no coefficient word feeds every channel. A dump buffer read that is
uncorrectable gives its data bits as read and sets bit 31 of its dump word. Bit 31 is also set for every bin that
the sweep delivers with its ECC flag, whose read was uncorrectable or whose channel is marked in the buffer, and the
data bits of such a bin are written out as the sweep delivered them.

Records
-------

The record of receive channel c in point P carries HIST_ECC when

* c is marked in P: an uncorrectable update, sweep or pick read of c's bins in the buffer of P, from P's first
  update to P's sweep;
* a reference channel is marked in P; or
* COINC_CFG.ENABLE = 1 in P, c has at least one candidate in its list (one the centroid did not drop), and one of
  c's enabled neighbour records (SPACE: c - 1, c + 1 of P; PREV: c of the previous point; DIAG: c - 1, c + 1 of the
  previous point) belongs to a channel that was marked in its own point.

It carries CAL_ECC when a snapshot read of P was uncorrectable in a word of c's rows, or of rows 64, 65 or the walk
words, or when a range calculation of one of c's candidates in P read an uncorrectable coefficient word.

An all-channel ECC point is one with a marked reference channel or an uncorrectable snapshot read of rows 64, 65 or
the walk words.

* Reference time: a marked reference channel has no time in its point, so the one-channel estimate applies, or
  REF_LOST when both are marked or the other has no time either. lrp_ref reports a marked reference channel with the
  point's result on ``ref_ecc``, which calibration takes as an all-channel ECC point and lrp_coinc as HIST_ECC for
  every record of the point.
* Drift filter: with TRACK = 1 an all-channel ECC point is handled as a REF_LOST point: ``t_use = t_ref``, the filter
  is neither used nor changed and DRIFT = 0.
* Factory run: an all-channel ECC point is left out of every sum and count, as a REF_LOST point is, and still takes
  part in the breakpoint check. A receive channel whose record carries HIST_ECC or CAL_ECC counts as a channel
  without an echo in that point.
* Coincidence filter: a neighbour record of a channel marked in its point counts as absent, so it supports every
  candidate.

Points without an error give the records of release 1.4.1 bit for bit.
