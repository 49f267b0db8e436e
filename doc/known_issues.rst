Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, and every failing or missing test, with its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - feature
     - reason and effect
   * - clock gating (``kmap_pwr``)
     - Only the key crossbar (banks 1 and 5) and the ALU registers of the
       action engine (bank 3) are clocked from their gates, so a bypassed
       stage gates those registers while headers pass. Every other register
       is still on ``clk``. Banks 0 and 6 are held open, and banks 2 and 4 are
       counted from their enables but clock no register yet, so power does
       not yet scale with traffic and a bypassed stage does not gate bank 6.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 20,000 back-to-back 64-byte frames at one header every two cycles with
       an exact entry written every 16 cycles
     - Met with an exact table applied in every stage (``throughput`` test).
       The test does not yet apply the ternary and stateful tables of the
       requirement.
   * - fixed latency of at most 160 cycles
     - 130 cycles for every header (``latency`` and every other test with
       ``m_axis_tready`` high).
   * - dynamic power at 10% load at most 30% of full load
     - Not measured. It needs the clock gating unit, a gate-level test and
       OpenSTA power analysis.
   * - 96 MHz at the slow corner
     - Not closed. ``make synth`` synthesizes and times each unit alone,
       because a flat synthesis does not fit in memory. The stage, parser and
       control unit meet the clock, the deparser misses it by 0.287 ns on
       buffer chains that the mapper built on the ``slot_phase`` input, so
       ``make synth`` ends with a failure. One full run takes about 105
       minutes.
   * - layout (``make pnr``) and the gate-level test
     - Not run. The flow configuration is not written yet.

Verification
------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - coverage, formal and mutant runs in CI
     - Not in CI. The requirements add them once every unit runs at the top
       level. The 30-row mutant table is drawn (``dv/mutants``). The rows of
       the parser and the SECDED coder, whose own tests pass, run in CI. The
       other rows run with ``make mutants`` outside CI, and only one of them
       had been run (killed). The rows of the stateful units (m33 to m36)
       run in CI against ``rmw_unit`` and are killed. ``make formal`` proves
       the stateful forwarding loop, unbounded, in about six minutes, and is
       not in CI. The ternary entry write proof is not written.
   * - corner cases of the requirements
     - Every one has a top-level test: ``sfu_same_cell`` for the register
       index hit by consecutive packets, ``cuckoo``, ``commit``, ``mtr_wrap``
       for the meter buckets across the wrap of the time, and ``rmw_dbe`` for
       the double-bit error in action data. The ones that fail are listed
       below.
   * - ordering window of commands
     - ``tern_torn``, ``sfu_same_cell``, ``sfu_neighbour`` and
       ``sidefx_random`` fail. A ternary write or a register command lands in
       its stage within a few cycles of the ``CMD`` write, ahead of headers
       accepted before the write that have not yet reached the stage. In
       ``tern_torn`` a write lands six cycles after its ``CMD`` write, before
       the compare of a header accepted 17 cycles before the write.
   * - first cycle after the sweep
     - ``reset_first`` fails. A command written four cycles before the first
       slot in which the input takes a waiting header is accepted, so the
       input opens at least one slot after the sweep has ended. The control
       port takes its first access in the first cycle after the reset ends.
   * - ``PWR_MEMEN``
     - Every new top-level test that reads the activity counters fails. The
       hardware count leaves out the enables of the initialization sweep
       (4,160 per stage), which the specification and the model count.
   * - meter
     - ``mtr_wrap``, ``mtr_b2b``, ``rmw_dbe`` and ``sidefx_random`` fail on
       meter colors and times. ``kmap_mtr_meter`` implements the earlier
       meter definition and names ``MTR_ELAPSED_W``, which the include files
       no longer define, so the testbench does not build from this tree. The
       tests were run with that constant added to a copy of the include
       file outside the tree.
   * - ``ERR_LOG`` overflow
     - The reference model has no cycles. It sets the overflow bit for every
       later lookup with an error, while the hardware leaves it clear for two
       lookups of one stage in one cycle, so tests keep planted errors apart.
   * - CI time
     - The top-level testbench takes about 15 minutes to compile on eight
       cores, because the generated C++ of the eight stages is large, so
       ``.ci/run`` takes about 25 minutes and exceeds the ten-minute aim.

Area
----

A generic synthesis gives about 350,000 gates for the action engine of one
stage and about 900,000 cells for the deparser, mostly byte and operand
crossbars. The requirement of one ALU per container fixes most of the action
engine. The deparser crossbar may be reduced in a later revision.
