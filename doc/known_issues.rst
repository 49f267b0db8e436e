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
     - Met before layout, unit by unit. ``make synth`` synthesizes and times
       each unit alone, because a flat synthesis does not fit in memory.
       ``make synth SYN_UNITS=kmap_dep`` gives a worst setup slack of
       +1.802 ns with the per-unit slot copies (it was -0.287 ns on buffer
       chains from the ``slot_phase`` input), in 67 minutes on a loaded
       machine. The stage, parser and control unit met the clock in runs
       made before the slot copies and the stage number input, and have not
       been run again since.
   * - 96 MHz in the meter unit
     - ``make synth SYN_UNITS=kmap_mtr`` misses the clock by 0.132 ns from
       register to register, with a total negative slack of 1.365 ns. The
       failing paths run in cycle 9 from the forwarding select through the
       low word of the elapsed time, the shift by the exponent and the
       partial products into the 3:2 tree. The mapper rebuilds the prefix
       adder of the elapsed time as a slower carry chain, because its own
       estimate of the path is below the clock period. The paths from the
       ``seq_md_c8`` port meet the clock with 1.443 ns to spare. An OpenSTA
       report on the same netlist gives cycle 10 of the meter 1.29 ns.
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
       level. The mutant table is drawn (``dv/mutants``), 30 rows at first and
       three more for the meter unit. The rows of
       the parser, the SECDED coder and the meter unit, whose own tests pass,
       run in CI. The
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
   * - CI time
     - Over the ten-minute aim. On a shared machine with two compile jobs,
       ``make testbench`` took 1,685 s for eight stages and
       ``make testbench STAGES=2`` took 521 s, both with ``kmap_stage`` kept
       as one model and ``-O1`` (588 s for two stages with the stages
       inlined). With a built testbench, ``make -j2 test`` took
       8 min 51 s for two stages and 14 min 39 s for eight, where ``cuckoo``
       and ``throughput`` take about 270 s each. The build time is set by the
       generated C++ of the parser, the deparser and the stage, so the aim of
       four minutes for a full build is not met. Build options were not
       compared under equal load.
   * - reduced build
     - ``make test STAGES=2`` runs the 13 top-level tests. The zonal test
       compares with the reference model only (the scapy expectations need
       five stages), and ``frames_check``, ``prs_unit``, ``secded`` and
       ``model`` run in the full build only.

Area
----

A generic synthesis gives about 350,000 gates for the action engine of one
stage and about 900,000 cells for the deparser, mostly byte and operand
crossbars. The requirement of one ALU per container fixes most of the action
engine. The deparser crossbar may be reduced in a later revision.
