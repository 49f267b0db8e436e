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
     - ``kmap_pwr`` has its own test (``pwr_unit``) but is not yet placed in
       ``kmap_stage``, so the ``PWR_*`` registers are unmapped. ``kmap_kx``
       (banks 1 and 5) and ``kmap_act`` (banks 3 and 5) take gated clocks,
       which ``kmap_stage`` does not connect yet. The other banks of the
       gating plan (microarchitecture, Gating plan) are still on ``clk``.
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
       had been run (killed). No SymbiYosys proof is written, because both
       required proofs concern units not built (the stateful forwarding loop
       and the ternary entry write).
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
