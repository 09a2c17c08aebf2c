Known issues
============

This list holds every test that fails, every target that is missed or not yet measured, every part of the sign-off
flow that was not run, and every weakness found by a test, a probe or by reasoning. Tests marked ``known`` in
``dv/tests.txt`` are run by ``make test`` and reported, but do not fail it.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Whole-design setup timing
     - ``make synth`` meets 1.876 ns by the synthesis tool's own layout estimate, but the netlist timing with
       ideal clocks and fan-out wire loads gives a worst slack of -98.9 ps (total -412 ps over 18 of the 200
       worst endpoints), on a 37-bit add in ``lrp_interp``, the point counter of the sequencer, a range product and
       the nominal reference snapshot. Every unit synthesized alone meets the clock on both figures. Two attempts
       were made: keeping the large units whole in the run (from -263 ps), then duplicating high-fanout operand
       registers and splitting adds (from -138.6 ps). The figure moves by tens of picoseconds from run to run,
       because the tool trades spare time for area against its estimate.

Sign-off steps not run
----------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Step
     - State
   * - Layout (``make pnr``)
     - Not built. There is no layout configuration yet, so routing, DRC, hold timing at the fast corner and the
       timing of the routed design are not known. The design is far above 40,000 cells, so layout would run at
       reduced size or unit by unit.
   * - Equivalence of routed netlists
     - Not run, because there is no routed netlist.
   * - Gate-level simulation
     - Not run. The synthesized netlist has not been simulated with a top-level test, and reset from X has not
       been checked on it.
   * - Hold timing
     - Not measured. Synthesis does not time hold.

Weaknesses
----------

Design
~~~~~~

* The stage budget of the plan (one 16x16 multiply or one 32-bit add per stage) does not hold in this synthesis
  flow: an 8x16 multiply fed from registers already misses 1.876 ns by its netlist timing. Every multiply is
  therefore split into slices of about eight bits, combined in the next stage.
* The design is large (about 590,000 cells after synthesis). The per-lane result FIFOs of the merge hold the whole
  candidate window in flops (about 22,000 registers).
* ``lrp_cal``: point starts closer together than the 158 cycles of a coefficient snapshot are queued. A table
  load that begins before a queued snapshot has read its copy would overwrite it; an assertion flags this but the
  hardware does not prevent it.
* A table load during a factory run replaces the factory results when its swap follows the result group. The
  specification forbids posting a TABLE descriptor while a factory run is requested or busy; the hardware does not
  refuse one.
* ``lrp_dma``: a ring flush requested during a look-ahead descriptor read is refused, so firmware has to retry.
  A table load that has finished but not been written back when the ring halts is loaded again after ERR_CLEAR.
* ``lrp_dma`` dump: the dump credit relies on the fixed four-cycle latency of the sweep outputs (an assertion
  checks it). The sweep of a dropped or aborted DUMP point is still paced by the gather rate, about half speed.
  Each dump burst loses one idle write-data cycle, about 6% of dump throughput.
* The 16 breakpoints with T_SHIFT of at most 8 span temperature codes 0 to 3,840 from T_BASE 0; codes above the
  last breakpoint are clamped (TEMP_CLAMPED).
* PILEUP_CFG.NS_FLOOR is a fixed floor on N - S. In bright light a floor of 4 at SHOTS = 32 still lets a bin just
  above it carry one corrected detection that rivals a weak surface (seen in ``bright_sun``). A floor near
  SHOTS / 4 is safer; the reset value is 1.

Verification
~~~~~~~~~~~~

* The proof of the update pipeline (``make formal``) holds without a bound, by k-induction, but on a reduced
  configuration: two banks of one slot of 16 bins with 4-entry FIFOs, and one tracked bin, chosen freely. The
  slot part of the bin address, 32-entry FIFOs and the other eight banks are covered by simulation only
  (``hist_fv_sim``, ``hist_unit``). The events enter through the merge of ingress, but the gates and checks of
  ingress and its three-cycle push timing are not part of the harness.
* The drain bound (``p_drained``) and the comparison of every bin of an idle bank (``p_held_every``) are checked in
  simulation only. A proof with shadows of all 64 bins did not pass 8 cycles of a bounded check within several
  minutes.
* The induction step of the proof is slow. On a shared machine (load average 25 to 40 on eight cores) it took 14
  minutes with Bitwuzla alone, and a full ``make formal`` run, with Boolector racing Bitwuzla and the cover task
  beside them, took 25 minutes (Bitwuzla decided). The time on an idle CI machine of two to four cores was not
  measured, so the 15 minutes aimed at for ``make formal`` are not shown to hold. The Makefile's time limit for
  the run is 3,600 s.
* Most inductive properties of the proof read registers inside ``lrp_hist_bank`` and ``lrp_hist_fifo`` by name, so
  a change to those registers or to the pipeline timing needs the harness changed with it.
* ``cal_accuracy`` runs with TRACK on and TRACK_SHIFT = 0, so every point uses its own reference time. With the
  reset value TRACK_SHIFT = 4 the test fails (worst channel -54 ps), because it jumps the temperature at every
  point and the drift filter lags by design. The plant's drift has constant, linear and square terms only, and
  amplitude walk is not exercised by this test.
* ``accuracy``: Coates-corrected counts never reach memory, so the 0.5%-or-half-a-count figure is measured on the
  bit-exact integer model of the specification (``dv/numpy/check_coates.py``), not on the design itself. The
  design's records match the SystemVerilog model bit for bit.
* The saturation check of the health monitor counts per point at the fence. Its exactness at the top level rests
  on the histogram's documented timing, and the top-level model treats SATURATION as "may be set".
* The unit test of ``lrp_cal`` did not catch a wrong-width walk product planted for a short time: large walk
  differences at nonzero interpolation weight are weakly covered.
* The unit test of ``lrp_regs`` checks INT_STATUS through a hierarchical reference, with the expected value from
  its own model.
* ``ctx_pool_full`` reaches four contexts in use only while a dropped point drains, because a claimed point cannot
  finish its sweep before the claimed point ahead of it is released. A start held back by the context pool alone,
  with the next buffer free, was never seen.
* Several same-cycle priorities are not specified and not tested: FLUSH_DONE and FLUSH_REFUSED in one cycle, and
  CAL_ERR in the cycle a factory run starts. The reset value of TEMP_STATUS's current-code field is 0.
* The mutation table (``make mutants``) has 30 standing rows: 27 are killed, 2 are proved equivalent with eqy
  and 1 is waived. Row 32 is proved equivalent only for pushes that respect the FIFO room the specification
  requires of the writer. The waived row 15 changes only the reset value of ``o_fence_buf``, which the
  specification defines only while ``o_fence_done`` is high. Eighteen earlier rows left the table because their
  lines changed; they are listed at its end.
* The top-level model in ``dv/tb/lrp_model.sv`` uses some names before their declaration, which the simulator
  and Verilator accept and slang refuses, so the testbench is not linted by slang.
* ``factory_ref_rows`` failed at seed 3 before its expected gap between the reference rows was taken from the
  plant; it now passes at seeds 1 to 8. CI runs seed 1 only, and other seeds of the other tests were run only in
  part (most top-level tests at seeds 1 and 2).
