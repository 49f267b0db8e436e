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
     - Every stage has its clock gates and activity counters, but no register
       bank is clocked from its gate yet and banks 0, 1, 3 and 6 are held
       open, so power does not yet scale with traffic.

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
     - The register index hit by consecutive packets is tested in the
       ``rmw_unit`` test only. The meter buckets across a timestamp wrap are
       not yet tested at the top level. The cuckoo move, the bypass commit
       under traffic and the double-bit error in action data are tested.
   * - header in the first cycle after reset
     - The ``reset`` test checks that no header is taken while ``STATUS``
       still reports the sweep and that one is taken after it, not the exact
       first cycle.
   * - exact key of 128 bits
     - No test yet fills the whole payload with the key while the entry
       selects its own action data through the immediate field.
   * - command memory enables
     - The scoreboard checks the enables of headers, not those of commands
       in odd cycles.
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
