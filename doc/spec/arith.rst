Arithmetic and storage blocks
=============================

The divider, square root and logarithm are pipelines that take one input per cycle and return each
result after a fixed number of cycles. Every stage holds at most one subtraction of up to 32 bits
or one multiply of up to 16 x 16 bits, which fits the 1.876 ns clock at the slow corner. The FIFO
and the one-port and two-port RAM wrappers hold the data of the design. None of these blocks depends on lrp_pkg,
and all of them are sized by parameters.

Common behaviour
----------------

An input presented with ``i_valid`` high in cycle t gives its result with ``o_valid`` high in cycle
t + LATENCY, together with the ``i_tag`` value of the same cycle on ``o_tag``. There is no
backpressure. Results leave in input order, and gaps in the input leave the same gaps in the output.

Only the valid bits are reset (synchronous, ``i_rst_n`` low). A reset drops every input in flight,
and inputs presented while ``i_rst_n`` is low are dropped too. An input in the first cycle after
reset is accepted. Data registers are not reset, so outputs other than ``o_valid`` carry no
meaning while ``o_valid`` is low.

Every block checks its parameters at elaboration and stops with an error when they are out of
range. Concurrent assertions check that ``i_valid`` is never unknown outside reset and that the
operands are known whenever ``i_valid`` is high.

=========== ================= ==========================================
block       latency (cycles)  for the default parameters
=========== ================= ==========================================
lrp_div     NUM_W             32
lrp_sqrt    IN_W / 2          16
lrp_log     6                 6
lrp_ram_sp  2 (read)          2
lrp_ram_2p  1 (read)          1
=========== ================= ==========================================

Each module declares its latency as ``localparam int LATENCY``. A caller cannot take a local
parameter from an instance in synthesizable code, so it sizes its own delay lines from the formula
above.

lrp_div
-------

lrp_div is an unsigned restoring divider. It gives the quotient and remainder of ``i_num`` by
``i_den``.

=========== ======= ===================================================
parameter   default meaning
=========== ======= ===================================================
NUM_W       32      numerator and quotient width, 2 or more
DEN_W       16      divisor and remainder width, 1 to 31
TAG_W       1       side-band width
=========== ======= ===================================================

=========== ====== ========== ============================================
port        dir    width      meaning
=========== ====== ========== ============================================
i_clk       in     1          clock
i_rst_n     in     1          synchronous reset, active low
i_valid     in     1          operands present
i_num       in     NUM_W      numerator
i_den       in     DEN_W      divisor
i_tag       in     TAG_W      side-band, returned with the result
o_valid     out    1          result present
o_quo       out    NUM_W      quotient, floor(i_num / i_den)
o_rem       out    DEN_W      remainder, i_num - o_quo * i_den
o_tag       out    TAG_W      side-band of the operands
o_div0      out    1          the divisor was zero
=========== ====== ========== ============================================

Stage k (k = 0 to NUM_W - 1) finds quotient bit NUM_W - 1 - k. It appends the next numerator bit
to the partial remainder and subtracts the divisor over DEN_W + 1 bits. When there is no borrow the
quotient bit is 1 and the difference becomes the new remainder. Otherwise the quotient bit is 0 and
the remainder is kept.

With a zero divisor every step succeeds, so ``o_quo`` is all ones and ``o_rem`` is ``i_num`` modulo
2^DEN_W. ``o_div0`` is set with that result.

lrp_sqrt
--------

lrp_sqrt gives the integer square root floor(sqrt(x)) of an unsigned input by the restoring
digit-by-digit method.

=========== ======= ===================================================
parameter   default meaning
=========== ======= ===================================================
IN_W        32      input width, even, 4 to 56
TAG_W       1       side-band width
=========== ======= ===================================================

The output width OUT_W is IN_W / 2 and is not a parameter.

=========== ====== ========== ============================================
port        dir    width      meaning
=========== ====== ========== ============================================
i_clk       in     1          clock
i_rst_n     in     1          synchronous reset, active low
i_valid     in     1          input present
i_x         in     IN_W       radicand
i_tag       in     TAG_W      side-band, returned with the result
o_valid     out    1          result present
o_root      out    IN_W / 2   floor(sqrt(i_x))
o_tag       out    TAG_W      side-band of the input
=========== ====== ========== ============================================

Stage k (k = 0 to OUT_W - 1) brings down the next two radicand bits, from the top, into the
remainder and subtracts 4r + 1, where r is the root found so far. A subtraction without borrow
appends a 1 to the root and keeps the difference. Otherwise a 0 is appended and the remainder is
kept. The subtraction is OUT_W + 4 bits wide.

lrp_log
-------

lrp_log computes y = -ln(x) for an unsigned fixed-point x in (0, 1]. It serves the Coates
correction c = -N ln(1 - h/(N - S)), where x is the quotient (N - S - h) * 2^IN_FRAC / (N - S)
from lrp_div and c = N * y.

=========== ======= ===================================================
parameter   default meaning
=========== ======= ===================================================
IN_FRAC     16      fractional bits of x, 1 or more
OUT_FRAC    12      fractional bits of y, 1 to 16
OUT_W       20      width of y
TAG_W       1       side-band width
=========== ======= ===================================================

=========== ====== ============ ==========================================
port        dir    width        meaning
=========== ====== ============ ==========================================
i_clk       in     1            clock
i_rst_n     in     1            synchronous reset, active low
i_valid     in     1            input present
i_x         in     IN_FRAC + 1  x = i_x * 2^-IN_FRAC
i_tag       in     TAG_W        side-band, returned with the result
o_valid     out    1            result present
o_y         out    OUT_W        y = o_y * 2^-OUT_FRAC, saturating
o_zero      out    1            x was zero, o_y is all ones
o_tag       out    TAG_W        side-band of the input
=========== ====== ============ ==========================================

Algorithm
~~~~~~~~~

The input is normalised by its leading one, so x = 2^-E (1 + f) with f in [0, 1). Then
-ln(x) = E ln 2 - ln 2 log2(1 + f). The term log2(1 + f) comes from a 64-entry table with linear
interpolation, and the whole exponent term E ln 2 is kept with 20 fractional bits. The steps below
define the result bit for bit. X is the input as an integer, all quantities are unsigned integers,
and floor division by a power of two is a right shift.

1. If X = 0, ``o_zero`` is 1 and y = 2^OUT_W - 1. The remaining steps do not apply.
2. If X >= 2^IN_FRAC, then E = 0 and M = 0 (an input above 1.0 is read as 1.0). Otherwise let p be
   the position of the leading one of X (0 <= p < IN_FRAC), E = IN_FRAC - p and
   F = X * 2^E - 2^IN_FRAC. The 16-bit mantissa fraction is M = floor(F / 2^(IN_FRAC - 16)) when
   IN_FRAC >= 16 and M = F * 2^(16 - IN_FRAC) otherwise.
3. I = floor(M / 2^10) is the table index (6 bits) and S = M mod 2^10 the interpolation step.
4. The table entries are B(i) = floor(log2(1 + i/64) * 2^16 + 1/2) for i = 0 to 64, so B(0) = 0
   and B(64) = 65536. No entry lies within 10^-6 of a rounding tie. Entry i holds B(i) in 16 bits
   and the slope D(i) = B(i + 1) - B(i) in 11 bits.
5. T = B(I) + floor((D(I) * S + 2^9) / 2^10). T is log2(1 + f) in units of 2^-16 and is below 2^16.
6. Q = floor(T * 45426 / 2^12), where 45426 = round(ln 2 * 2^16). Q is ln 2 * T in units of 2^-20.
7. Z = E * 726817 + 2^(19 - OUT_FRAC) - Q, where 726817 = round(ln 2 * 2^20). Z is never negative.
8. y = floor(Z / 2^(20 - OUT_FRAC)), and y = 2^OUT_W - 1 when that value does not fit in OUT_W bits.

``o_zero`` is 0 in every case except step 1. The table rows in rtl/lrp_log.sv are written by
rtl/gen/lrp_log_table.py, which also checks the rounding margin and the field widths
(``lrp_log_table.py --check`` compares the file with the formula).

====== ==========================================================================
stage  work
====== ==========================================================================
1      leading-one detection and normalising shift (step 2)
2      table read, and the exponent term E * 726817 + 2^(19 - OUT_FRAC)
3      slope times each half of the step, two products of 11 x 5 bits
4      interpolation add of both products (step 5)
5      step 6 and the first part of step 7, with 45426 split as 11 * 2^12 + 370 (below)
6      subtraction, rounding and saturation (steps 7 and 8)
====== ==========================================================================

Stage 5 takes the whole multiple 11 T from the exponent term at once and keeps only
floor(370 T / 2^12) for stage 6. Since Q = 11 T + floor(370 T / 2^12) exactly, stage 6 forms the
same Z as step 7.

Accuracy
~~~~~~~~

The error against the real -ln(x) of the quantised input comes from the final rounding (half an
output LSB), the chord error of the interpolation (at most 3.1 * 10^-5), and the truncation of the
mantissa to 16 bits when IN_FRAC is above 16. Every result in the testbench must lie within
2^-(OUT_FRAC + 1) + 2^-14 of -ln(x), unless it is saturated. The measured worst cases are below.

======== ========= ======= ===================== ===================== ================
IN_FRAC  OUT_FRAC  OUT_W   inputs                worst error           in output LSB
======== ========= ======= ===================== ===================== ================
16       12        20      all 131,072           1.554 * 10^-4         0.637
8        8         12      all 512               1.934 * 10^-3         0.495
16       16        24      all 131,072           4.376 * 10^-5         2.87
20       14        16      all 2,097,152         7.848 * 10^-5         1.29
24       12        20      20,000 random         1.633 * 10^-4         0.67
======== ========= ======= ===================== ===================== ================

For the default format the worst case is at X = 17003. Note that these figures exclude the
quantisation of x itself. For x near zero (h close to N - S) one input LSB changes -ln(x) by up to
ln 2, so the caller must carry enough fractional bits in the quotient for its own accuracy target.

lrp_fifo
--------

lrp_fifo is a synchronous first-word fall-through FIFO in flip-flops. The head entry is on
``o_data`` whenever ``o_empty`` is low, and ``i_pop`` removes it at the next clock edge. A word
pushed in cycle t is at the head in cycle t + 1 if the FIFO was empty.

=========== ======= ===================================================
parameter   default meaning
=========== ======= ===================================================
WIDTH       8       word width
DEPTH       4       entries, a power of two, 2 or more
=========== ======= ===================================================

=========== ====== ==================== ==================================
port        dir    width                meaning
=========== ====== ==================== ==================================
i_clk       in     1                    clock
i_rst_n     in     1                    synchronous reset, active low
i_push      in     1                    write i_data at the tail
i_data      in     WIDTH                word to push
o_full      out    1                    DEPTH entries held
i_pop       in     1                    remove the head entry
o_data      out    WIDTH                head entry, valid while o_empty is low
o_empty     out    1                    no entry held
o_level     out    $clog2(DEPTH) + 1    entries held, 0 to DEPTH
=========== ====== ==================== ==================================

A push and a pop may happen in the same cycle. ``o_full`` blocks a push even when a pop happens in
the same cycle. The status outputs come from the pointer registers through a comparison, without
a register of their own. Reset empties the FIFO but leaves the storage as it was. A push while full
or a pop while empty is ignored by the logic and fails an assertion.

lrp_ram_sp
----------

lrp_ram_sp is the one-port RAM wrapper. Every RAM of the design is instantiated through it or
through the two-port wrapper lrp_ram_2p, and it maps the array either to an ASAP7 fakeram macro or
to flip-flops.

=========== ======= ===================================================
parameter   default meaning
=========== ======= ===================================================
DEPTH       256     words, 2 or more
WIDTH       32      bits per word
=========== ======= ===================================================

=========== ====== ================= =====================================
port        dir    width             meaning
=========== ====== ================= =====================================
i_clk       in     1                 clock
i_en        in     1                 access in this cycle
i_we        in     1                 the access is a write
i_addr      in     $clog2(DEPTH)     word address, below DEPTH
i_wdata     in     WIDTH             write data, full word
o_rdata     out    WIDTH             data of the latest completed read
=========== ====== ================= =====================================

A read issued in cycle t (``i_en`` high, ``i_we`` low) is on ``o_rdata`` in cycle t + 2. The array
gives the word in cycle t + 1 and the output register takes it at the end of that cycle.
``o_rdata`` then holds until the next read completes, through writes and idle cycles. A write in
cycle t is seen by a read in cycle t + 1 or later. The port does one access per cycle, so a read and
a write of the same word can never meet. The wrapper has no reset. Its only control bit follows
``i_en`` every cycle, so the caller must hold ``i_en`` low during its own reset.

Mapping
~~~~~~~

Arrays of up to 4,096 bits are built from flip-flops with the same two-cycle read timing. Larger
arrays go to the first macro below that holds them. Spare macro bits are written as zero and
ignored on read, and the macro address is zero-extended. An array that fits neither is refused at
elaboration.

================== ========= ========= =====================================
macro              words     bits      used when
================== ========= ========= =====================================
fakeram7_256x32    256       32        DEPTH <= 256 and WIDTH <= 32
fakeram7_2048x39   2048      39        DEPTH <= 2048 and WIDTH <= 39
================== ========= ========= =====================================

The histogram sub-arrays (2,048 x 25) therefore use fakeram7_2048x39 and the reference sub-arrays
(256 x 25) use fakeram7_256x32.

The macro pins, taken from the platform's LEF and Liberty views, are listed below. The Liberty view
gives a clock-to-output delay of 218 ps for fakeram7_2048x39, which is why the wrapper registers the
read data before it leaves.

=========== ====== ========================================================
pin         dir    meaning
=========== ====== ========================================================
clk         in     clock, rising edge
ce_in       in     access enable, active high
we_in       in     write when high, read when low
addr_in     in     word address (11 or 8 bits)
wd_in       in     write data, whole word, no mask (39 or 32 bits)
rd_out      out    read data, in the cycle after the read
=========== ====== ========================================================

Simulation models
~~~~~~~~~~~~~~~~~

The simulation models rtl/model/fakeram7_2048x39.sv and rtl/model/fakeram7_256x32.sv have the same
pins. They start with random contents from ``$urandom``, so nothing can depend on the initial state
of a RAM. ``rd_out`` carries the word only in the cycle after a read and random data after any
other cycle, which catches a reader that samples it late. Both the models and the wrapper assert
that the address and ``we_in`` are known whenever the RAM is enabled, and the wrapper asserts that
the address is below DEPTH.

lrp_ram_2p
----------

lrp_ram_2p is the two-port RAM wrapper, with one write port and one read port on one clock. It
maps the array either to ASAP7 fakeregfile macros or to flip-flops.

=========== ======= ===================================================
parameter   default meaning
=========== ======= ===================================================
DEPTH       64      words, 2 or more
WIDTH       64      bits per word
=========== ======= ===================================================

=========== ====== ================= =====================================
port        dir    width             meaning
=========== ====== ================= =====================================
i_clk       in     1                 clock
i_we        in     1                 write in this cycle
i_waddr     in     $clog2(DEPTH)     write address, below DEPTH
i_wdata     in     WIDTH             write data, full word
i_re        in     1                 read in this cycle
i_raddr     in     $clog2(DEPTH)     read address, below DEPTH
o_rdata     out    WIDTH             read data, in the cycle after a read
=========== ====== ================= =====================================

A read issued in cycle t (``i_re`` high) is on ``o_rdata`` in cycle t + 1. The read data is taken
straight from the macro outputs, which the macro registers, so ``o_rdata`` is defined only in the
cycle after a read. A write in cycle t is seen by a read in cycle t + 1 or later. A read and a
write may be issued in the same cycle. When they name the same address, the read returns the word
held before the write, and the write takes effect as usual. The flop build gives the old word as
the macro does. The wrapper has no reset, so the caller must hold ``i_we`` and ``i_re`` low during
its own reset.

Arrays of up to 4,096 bits are built from flip-flops with the same one-cycle read timing. Larger
arrays of up to 64 words go to ceil(WIDTH / 64) fakeregfile_64x64 macros side by side, word bit
64 k + j in bit j of macro k. Every macro shares the addresses and enables, spare bits are written
as zero with a full write mask and ignored on read, and the macro address is zero-extended. A
deeper array is refused at elaboration. The side queue of lrp_xyz (64 x 181, 11,584 bits) takes
three macros.

The macro pins, taken from the platform's LEF and Liberty views, are listed below. The Liberty
view gives a delay of 218 ps from the rising edge of ``rclk`` to ``rdata_out`` and setup times on
the read and write pins to their own clocks, both of which the wrapper ties to ``i_clk``.

=========== ====== ========================================================
pin         dir    meaning
=========== ====== ========================================================
rclk        in     read clock, rising edge
ren_in      in     read enable, active high
raddr_in    in     read address, 6 bits
rdata_out   out    read data, 64 bits, in the cycle after the read
wclk        in     write clock, rising edge
wen_in      in     write enable, active high
waddr_in    in     write address, 6 bits
wdata_in    in     write data, 64 bits
wmask_in    in     write mask, 64 bits, a bit written where high
=========== ====== ========================================================

The platform's Verilog view of this macro has the pins of a one-port RAM, so
rtl/model/fakeregfile_64x64.sv is the simulation model. It starts with random contents, samples
the array at the rising edge of ``rclk`` before a write of the same edge lands, and drives random
data on ``rdata_out`` after a cycle without a read. It asserts that the read address is known with
``ren_in`` and the write address and mask with ``wen_in``. The wrapper asserts the same of its own
ports, that the addresses are below DEPTH, and, from a copy of the writes kept for simulation, that
every read of a written word returns the word held before the edge of the read, which covers the
read of the address being written.

Verification
------------

Each block has a self-checking unit testbench with a cycle watchdog and a file list beside it, with
paths from the repository root. The testbenches also run under Verilator.

==================================== ======================================================
testbench                            checks
==================================== ======================================================
dv/unit/arith/tb_lrp_div.sv          exact quotient and remainder for four widths, every
                                     operand pair of an 8 by 8 divider, zero divisors
dv/unit/arith/tb_lrp_sqrt.sv         exact root for four widths, every input of 4 and 16 bits
dv/unit/arith/tb_lrp_log.sv          bit-exact model of the steps above and accuracy against
                                     the real logarithm for five formats, every input of four
                                     of them, saturation
dv/unit/ram/tb_lrp_fifo.sv           queue model for depths 2, 4 and 32, full and empty
                                     phases
dv/unit/ram/tb_lrp_ram_sp.sv         random reads and writes against a model for both
                                     macros and the flop array, output hold, spare bits
                                     read back through the hierarchy
dv/unit/ram/tb_lrp_ram_2p.sv         reads and writes against a model for three macro
                                     builds, a depth of 40 and two flop arrays: every
                                     address read while it is written, back-to-back
                                     writes and reads, delay lines of distance 1, 57 and
                                     DEPTH - 1, random traffic; spare bits read back
                                     through the hierarchy
==================================== ======================================================

The arithmetic testbenches present edge values (zero, one, the maximum, powers of two, zero and unit
divisors) back to back, then random operands with random gaps and at full rate. Each also resets in
mid-traffic with inputs held valid during the reset and presents an input in the first cycle after
it. Every result is checked for its value, its tag and its exact latency.
