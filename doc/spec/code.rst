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
     - π(tag) xor SEED, with the tag, SPAN and ENABLE
   * - 2
     - π of stage 1, with the tag, SPAN and ENABLE
   * - 3
     - the answer: tag, and delay = stage 2 shifted right by 8 - SPAN when ENABLE is 1, else 0

The answer registers hold the last answer between requests and read 0 after reset, so ``o_rsp_tag`` and
``o_rsp_delay`` are never unknown. A reset clears the valid bits, and a request in flight is not answered.

Permutation table
-----------------

π is a constant case table of 256 entries in the function ``code_perm``, used once in stage 1 and once in stage 2.
Its rows lie between two marker comments and are written by ``rtl/gen/lrp_code_table.py``, which runs the 8-bit
Galois LFSR of the specification from state 1 and fails unless the result is a permutation. ``lrp_code_table.py
--check`` compares the file with the generator and exits with status 1 when they differ.

Assertions
----------

The unit checks that ``i_req_valid`` is known, that the tag and CODE_CFG of a transfer are known, that
``o_req_ready`` is low in the cycle after a reset cycle and high only after ``i_init_done``, that every transfer is
answered exactly CODE_LATENCY cycles later with its tag and every answer has its transfer, and that the delay is
below 2^SPAN and 0 with ENABLE clear, for the SPAN and ENABLE of the transfer cycle.

Formal proof
------------

``dv/formal/code/code.sby`` proves by k-induction over 10 cycles that, for every tag, CODE_CFG and reset sequence,
``o_req_ready`` follows ``i_init_done`` one cycle late, each transfer is answered exactly CODE_LATENCY cycles later
and no answer comes without one, and the answer carries the tag and d(T) for CODE_CFG of the transfer cycle. The
harness steps π out of the LFSR itself rather than reading the generated table. Run it with ``make formal
FORMAL_SBY=dv/formal/code/code.sby``.

Synthesis
---------

The unit alone was synthesized at the slow corner under the constraints of ``syn/lrp.sdc`` (``make synth
SYN_TOP=lrp_code``). The worst path runs from stage 1 through the second table to stage 2.

.. list-table::
   :header-rows: 1

   * - Registers
     - Cells
     - Area
     - Worst setup slack at 1,876 ps
   * - 80
     - 798
     - 90.8 um2
     - 976 ps
