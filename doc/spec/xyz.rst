Cartesian transform
===================

lrp_xyz sits between the coincidence filter and the DMA. It holds the two copies of the angle table, makes the swap
at the first item of every point and hands each item on exactly XYZ_LATENCY = 60 cycles after it arrived, with the
coordinates x, y and z of an echo. The coordinates come from two rotations in lrp_cordic and a gain product. The unit
takes an item in any cycle and never stalls. The fields of an item that the arithmetic does not need wait in a side
queue beside the pipeline.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - lrp_xyz
     - table copies and swap, input and read stages, side queue, operands, the waits between the rotations, gain
       products and the output register
   * - lrp_cordic
     - one rotation, a quadrant step and CORDIC_STEPS = 24 micro-rotations, one per cycle

.. list-table:: Ports of lrp_xyz
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - i_clk, i_rst_n
     - in
     - clock, synchronous reset (active low), the unit's leaf RST_XYZ of the reset tree
   * - i_ctx[4]
     - in
     - point contexts (``ctx_t``). The unit reads ``cfg.xyz`` and ``alpha`` of the context named by an item.
   * - i_valid, i_item
     - in
     - one record item (``coinc_rec_t``) per cycle at most
   * - o_valid, o_item
     - out
     - the item (``xyz_rec_t``) XYZ_LATENCY cycles later
   * - i_load_start
     - in
     - one-cycle pulse at the start of every ANGLE descriptor, also one that fails its checks
   * - i_wr_valid, i_wr
     - in
     - one row (``angle_wr_t``) for the copy that is the shadow in that cycle
   * - i_load_done
     - in
     - one-cycle pulse after all 64 rows of a load were written without an AXI error
   * - o_active_valid, o_shadow_ready, o_swaps
     - out
     - ACTIVE_VALID, SHADOW_READY and SWAPS (8 bits) of ANGLE_STATUS, straight from their registers

.. list-table:: Ports of lrp_cordic
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - VALUE_W
     - parameter
     - width of the value, 30 for r 2^8 and 32 (CORDIC_W) for P
   * - i_valid, i_value
     - in
     - the value v to rotate, signed
   * - i_angle
     - in
     - the angle θ (16 bits, unsigned), given one cycle before its value
   * - o_valid, o_x, o_y
     - out
     - the pair (X, Y) of 32 bits, LATENCY = 25 cycles after i_valid

Angle table and swap
--------------------

Each copy is a flip-flop array of 64 rows of 32 bits (2,048 bits), ε in bits [15:0] and δ in [31:16]. A register
names the active copy, and a row write always goes to the other one. The state registers are the active copy,
ACTIVE_VALID, SHADOW_READY, SWAPS and a mark that the latest item was of channel 0, all cleared by reset. The table
contents are not reset.

The first item of a point is an item of channel 0 that arrives while the mark is clear, so the first item after a
reset counts when it is of channel 0. Its swap is decided in its arrival cycle on the input port, with SHADOW_READY as
the register holds it in that cycle. On a swap the active copy changes, ACTIVE_VALID is set, SWAPS increments modulo
256 and SHADOW_READY is cleared, all at the end of that cycle. i_load_start also clears SHADOW_READY, so a load start
in the cycle of a swap leaves it clear and its rows go to the new shadow. i_load_done sets SHADOW_READY at the end of
its cycle, so a point whose first item arrives in that cycle sees it clear.

The state registers are read in the cycle after the arrival, when they hold the state after the item's own decision.
From them the item takes:

* the row of its channel from the active copy;
* NO_ANGLE, set when ``cfg.xyz`` is 1 and ACTIVE_VALID is 0, and cleared otherwise;
* swaps, the count SWAPS;
* the coordinate flag, set when ``cfg.xyz``, ACTIVE_VALID and ``has_echo`` are 1.

A copy that was active can be written only after a later swap, which needs the first item of the next point to
arrive. The last item of a point arrives at least one cycle earlier and reads its row in the next cycle, before the
write, so a point never reads a row that a load is changing. The side queue's entry and the output carry the flag
NO_ANGLE in ``rec.flags``, xyz_on as ``cfg.xyz``, alpha as the context's α and swaps, for every item.

Pipeline
--------

Cycle 0 is the cycle in which the item is on ``i_item``. Each row gives the work done in that cycle, which is
registered at its end.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - swap decision, input register
   * - 1
     - context read, row read from the active copy, range saturation to 22 bits, side queue write. An item without
       the coordinate flag loads zero range and angles.
   * - 2
     - ``az = (α + δ_c) mod 2^16`` and r 2^8 as the value of the first rotation. ε enters the rest stage of the first
       rotation.
   * - 3 to 27
     - first rotation, r 2^8 by ε: quadrant step in cycle 3, micro-rotation i in cycle 4 + i, (P, Z) from cycle 28.
       az enters the rest stage of the second rotation in cycle 27.
   * - 28 to 52
     - second rotation, P by az, (X, Y) from cycle 53. The gain product of Z takes cycles 28 to 33 in the same six
       stages as X and Y below, and its result waits 25 cycles to meet theirs.
   * - 53
     - sixteen partial products of each coordinate, each 16-bit half of it by one nibble of its gain (G2 for X and
       Y, G1 for Z)
   * - 54
     - the products with the gain bytes, each from two partial products by a sum of 20 bits
   * - 55
     - the four products of the halves, each from two byte products by a sum of 24 bits
   * - 56 to 58
     - column sums of the products, the rounding constant and the floor over 2^39. The side queue is read in cycle
       58.
   * - 59
     - side queue read data, output register with the coordinates set to 0 without the coordinate flag
   * - 60
     - ``o_valid``

The valid bits are reset and the data registers are not. The stages fill XYZ_LATENCY exactly. Elaboration stops with
an error when they need more, and a spare cycle would go to a pad after cycle 2, which also delays ε to keep it a
cycle ahead of its value.

Rotation
--------

lrp_cordic computes the rotation of the specification step by step. The rest z runs one cycle ahead of x and y. In
the cycle before the value the angle gives the quadrant q and ``z_0 = φ 2^14``. In every later cycle the rest stage
forms the next rest and registers the direction of the next micro-rotation, so that the direction of a stage is a
register of its own and not the sign of ``z_k``, which also drives the next rest. The quadrant step takes the value,
its negation and q into ``(x_0, y_0)``, and micro-rotation i forms ``x_i ∓ (y_i >> i)`` and ``y_i ± (x_i >> i)``,
one 32-bit sum for each coordinate.

Each sum is a carry select of four 8-bit segments. The lowest segment is summed with the carry of a difference, every
other segment is summed for both carries in, and the carries then choose from the lowest segment up. Synthesis would
build a plain sum of 32 bits as one ripple chain, because its layout estimate allows it, and under the wire loads of
the netlist timing such a chain misses the clock. The segment sums are therefore held as kept wires. The direction of
a stage is held in eight kept registers, one for each segment of each sum, so that none of them drives more than 8
operand bits.

The rest of every stage fits the angle of the stage before, ``|z_k| <= A_(k-1)``, which holds for every φ, so stage k
keeps only ``ceil(log2(A_(k-1) + 1)) + 1`` bits of it (28 bits for z_0). A_0 = 2^27 is not a 28-bit signed value,
but ``z_0 ± 2^27`` is the same sum modulo 2^28, and its result fits. The angle constants are written out as a table
of 24 values.

Gain
----

With the 32-bit coordinate ``v = vh 2^16 + vl`` (vh signed, vl unsigned) and the gain ``G = gh 2^16 + gl``, the sum
``v G + 2^38`` is ``2^32 A + 2^16 B + (vl gl mod 2^16)``, where:

* ``A = vh gh + floor(vh gl / 2^16) + floor(vl gh / 2^16) + 2^6``;
* ``B = (vh gl mod 2^16) + (vl gh mod 2^16) + floor(vl gl / 2^16)``, below 2^18.

The last term never carries into 2^32, so the result is ``(A + floor(B / 2^16)) >> 7``. Each of the four products of
the halves is formed from two products with one byte of gh or gl, ``p = p1 2^8 + p0``, whose upper 24 bits
``p1 + (p0 >> 8)`` are one sum because p fits 32 bits. Each byte product is formed in the same way from two products
with one nibble, ``p = n1 2^4 + n0``, by a sum of 20 bits, so that no multiply is wider than 17 by 5 bits.

A is kept as ``2^16 H + L`` with H the signed upper halves and L an 18-bit column. The first column stage forms the
carry of B from its three terms, L without that carry and H. The second adds the carry of B to L and drops the bits
below 2^7, and the last adds the carry of L to H. Every column sum is at most 18 bits wide, and each stage holds at
most one product or one sum in series.

Z takes its gain product right after the first rotation, while X and Y are still in the second, and the 32-bit
result waits in their place. The product stages of Z are then fed from the output register of the first rotation
alone, as those of X and Y are fed from the second.

Side queue
----------

The side entry holds the ``coinc_rec_t`` item with NO_ANGLE set as above, xyz_on, alpha, swaps and the coordinate
flag, 181 bits. The queue is a delay line in one ``lrp_ram_2p`` of 64 words of 181 bits, which takes three
fakeregfile_64x64 macros. A write pointer steps once in every cycle, whether or not an item arrives, and is cleared
by reset. An item's entry is written at the pointer in cycle 1 and read in cycle 58 at the pointer less 57
(``XYZ_LATENCY - 3``), which is the address of cycle 1, so the word is on the read data in cycle 59 for the output
register. The read is enabled by the valid bit of cycle 58 in the product stages. Write and read addresses are 57
apart and never meet, and a word is read 57 cycles after its write, before the pointer comes back to it after 64.
Gaps need no handling, because the distance is fixed, and a reset clears the valid bits that enable the reads, so no
entry written before a reset is read after it. The fields of the output register are undefined in a cycle without
``o_valid``.

Synthesis
---------

``make synth SYN_TOP=lrp_xyz`` gives 46,673 cells, 11,504 registers and 7,510 um2 with the three macros of the side
queue. The netlist timing has a worst slack of +79.6 ps, within the first rotation, and no endpoint misses the clock.
The layout estimate meets the clock with 117 ps to spare. The table copies hold 4,096 registers and the two rotations
about 4,300 with their rests and direction copies. With the side queue in three flop FIFOs of 11,584 registers the
unit had 87,259 cells, 23,125 registers and 12,931 um2.

Paths with multiplies lose 100 to 150 ps in the synthesis of the whole design against the unit alone. In the whole
design no endpoint of lrp_xyz is among the 200 worst.

Assertions
----------

The latency checks compare ``o_valid`` with a shift register of ``i_valid`` that reset clears like the pipeline, one
implication each way, instead of a sequence with a delay, so that a reset within the delay breaks no check. Every
check is disabled in reset.

lrp_cordic checks that every input leaves after exactly 25 cycles and no output appears without one, that the value
and the stored angle are known with ``i_valid``, that every rest lies within the angle of the stage before and that
the outputs are known with ``o_valid``.

lrp_xyz checks the latency of XYZ_LATENCY cycles in the same way, that no item leaves in the cycle after a reset cycle
and that items name a receive channel. On the load side it checks that rows are written only during a load, in
ascending order from row 0, that a load start and a load done never meet, that a load done follows all 64 rows, that
a ready shadow is never written and that no swap meets a load done. The side queue is read in a cycle exactly when
an item entered 57 cycles before, and the wrapper checks each read word against the writes. The outputs and status
must be known, NO_ANGLE comes only with xyz_on and SWAPS = 0, and the coordinates lie within ±2^21.
