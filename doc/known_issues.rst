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
   * - ternary blocks (``kmap_tcam``)
     - Not written yet. ``SEQ_CTRL.ten`` has no effect, the ternary table
       never hits, ``KX_TLANE`` is unmapped and ``TGT_TERN`` commands are
       refused.
   * - stateful ALUs (``kmap_sfu``)
     - Not written yet. The register roles 7 and 8, the stateful fields of
       ``ACT_CTL`` and ``TGT_REG`` commands have no effect or are refused.
   * - meters and counters (``kmap_mtr``)
     - Not written yet. Roles 9 and 10, the meter and counter fields of
       ``ACT_CTL`` and their commands have no effect or are refused.
   * - clock gating and activity counters (``kmap_pwr``)
     - Not written yet. ``kmap_icg`` exists but no register bank is gated,
       so power does not yet scale with traffic.
   * - ordered control-plane operations and the 64-slot bubble
     - They belong to the stateful, meter and counter units.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 20,000 back-to-back 64-byte frames at one header every two cycles with
       an exact entry written every 16 cycles
     - Met with an exact table applied in every stage (``throughput`` test).
       The ternary and stateful tables of the requirement are not built, so
       they are not applied.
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
       22 rows of top-level tests run with ``make mutants`` on the two-stage
       build outside CI. They have not been run on it, because every row
       builds its own copy of the testbench (521 s for the two-stage build at
       two compile jobs), about four hours for the 22 rows. No SymbiYosys
       proof is written, because both required proofs concern units not built
       (the stateful forwarding loop and the ternary entry write).
   * - corner cases of the requirements
     - The register index hit by consecutive packets and the meter buckets
       across a timestamp wrap are not tested, because their units are not
       built. The cuckoo move, the bypass commit under traffic and the
       double-bit error in action data are tested.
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
