Shot code port
==============

lrp_code answers the delay requests of the front end. It holds no state between requests other than its pipeline,
so every answer depends only on the request's tag and on CODE_CFG in the cycle the request was transferred. The top
level gates ``o_req_ready`` and ``o_rsp_valid`` with the port enable of group PORT_CODE and resets the unit from
its own leaf ``rst_n[RST_CODE]``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - i_clk, i_rst_n
     - in
     - clock, synchronous reset (active low), the unit's registered leaf of the reset tree
   * - i_init_done
     - in
     - end of the initial clear, the same signal that lets lrp_ingress raise ``o_tdc_ready``
   * - i_cfg
     - in
     - CODE_CFG as it stands in the cycle (``code_cfg_t``), straight from lrp_regs_apb
   * - i_req_valid, i_req_tag
     - in
     - request and its 8-bit shot tag
   * - o_req_ready
     - out
     - registered, high in cycle t + 1 when the unit is out of reset and ``i_init_done`` is high in cycle t
   * - o_rsp_valid, o_rsp_tag, o_rsp_delay
     - out
     - answer, CODE_LATENCY (4) cycles after the transfer, with the tag and the delay in time bins

Pipeline
--------

A request is transferred in a cycle with ``i_req_valid`` and ``o_req_ready`` high. Each stage is a register loaded
when the stage before it holds a request, and only the valid bits and the answer registers are reset.

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
   * - 0
     - tag and CODE_CFG of the transfer cycle
   * - 1
     - π_8(e) and π_n(x) side by side, with the tag and CODE_CFG
   * - 2
     - w = π_8 of stage 1 xor SEED, with π_n(x), the tag, SPAN and ENABLE
   * - 3
     - the answer: tag, and delay = π_n(π_n(x) xor a) xor b when ENABLE is 1, else 0

Here n is SPAN, x and e are the low n bits and the epoch of the tag, and a and b are the low and the high n bits of
w. No path reads more than one table, as stage 1 reads π_8 and π_n side by side. Stage 1 shifts the tag right by
SPAN before its π_8 read, and stage 3 takes b by a shift of 8 - SPAN. The π_n reads use only the low n bits of their
index, so x and a are not masked. SPAN 0, which CODE_CFG refuses, gives delay 0.

The answer registers hold the last answer between requests and read 0 after reset, so ``o_rsp_tag`` and
``o_rsp_delay`` are never unknown. A reset clears the valid bits, and a request in flight is not answered.

Permutation tables
------------------

π_1 to π_8 are constant case tables in the functions ``code_perm_1`` to ``code_perm_8``. The function
``span_perm`` selects π_n by SPAN for the reads of stages 1 and 3, and ``code_perm_8`` is read once in stage 1 and
once in stage 2. The rows of each table lie between its own pair of marker comments and are written by
``rtl/gen/lrp_code_table.py``. The generator holds the polynomial table of the specification, steps each LFSR from
state 1 and fails unless every table is a permutation. It then builds the code from the tables for every tag, SPAN
and SEED and fails unless each epoch takes every delay once and the SEEDs give 256 different orders of every epoch
at SPAN 4 to 7 and 2, 4 and 64 at SPAN 1 to 3. π_8 is the table of release 1.3. ``lrp_code_table.py --check``
compares the file with the generator and exits with status 1 when they differ, and ``make lint`` runs it.

Assertions
----------

The unit checks that ``i_req_valid`` is known, that the tag and CODE_CFG of a transfer are known, that
``o_req_ready`` is low in the cycle after a reset cycle and high only after ``i_init_done``, that every transfer is
answered exactly CODE_LATENCY cycles later with its tag and every answer has its transfer, and that the delay is
below 2^SPAN and 0 with ENABLE clear, for the SPAN and ENABLE of the transfer cycle. The tag and the delay of an
answer must also be known.

Formal proof
------------

``dv/formal/code/code.sby`` proves by k-induction of depth 10 that, for every tag, CODE_CFG and reset sequence,
``o_req_ready`` follows ``i_init_done`` one cycle late, each transfer is answered exactly CODE_LATENCY cycles later
and no answer comes without one, and the answer carries the tag and d(T) for CODE_CFG of the transfer cycle. This
holds for every SPAN from 1 to 7 and for SPAN 0, where the harness expects 0. The harness computes d(T) as the
specification writes it and steps each π_k out of its LFSR rather than reading the generated tables. Run it with ``make formal
FORMAL_SBY=dv/formal/code/code.sby``.

Synthesis
---------

The unit alone was synthesized at the slow corner under the constraints of ``syn/lrp.sdc`` (``make synth
SYN_TOP=lrp_code``). The worst path runs from the tag of stage 0 through the shift by SPAN and π_8 to stage 1.

.. list-table::
   :header-rows: 1

   * - Registers
     - Cells
     - Area
     - Worst setup slack at 1,876 ps
   * - 102
     - 1,655
     - 179.0 um2
     - 370 ps
