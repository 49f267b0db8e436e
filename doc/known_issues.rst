Known issues
============

This list holds every feature not yet complete, every target not yet met or
measured, and every failing or missing test, with its reason.

Features
--------

.. list-table::
   :header-rows: 1

   * - feature
     - state
   * - clock gating (``kmap_pwr``)
     - Every register of a stage is clocked from one of its gates: the
       carriage with one gate per slot register (bank 0), the match path
       (bank 1), the ternary key (bank 2), the action engine and action data
       (bank 3), the read-modify-write pipelines with the update registers of
       the stateful, meter and counter units (bank 4), the program banks,
       answer registers and ternary entries (bank 5) and the instruction path
       (bank 6), except the few flops that must see every cycle (memory sweep
       and command handshake, error reports). The parser and deparser each
       have two gates, pipeline and program. Bound checkers show that the
       registers of each gated bank hold while its enable is low, that a stage
       with no active header and no control-plane work keeps banks 1 to 4 and
       6 closed, and that bank 4 stays closed while the stage's headers apply
       nothing. The gates of banks 0 to 3 and 6 and those of banks 4 and 5,
       the parser and the deparser were each run on their own two-stage build
       before they were merged (see Tests for the merged runs).
   * - parser
     - Headers have a fixed length per header number (see the interface
       specification, Known limits of this version).
   * - raw write beside traffic
     - An operation within two slots of a raw write to the same register,
       meter or counter word uses the raw data bits unchecked. The reference
       model checks them, so tests leave two slots after a raw write.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - state
   * - 20,000 back-to-back 64-byte frames at one header every two cycles with
       an exact entry written every 16 cycles, every stage applying an exact,
       a ternary and a stateful table
     - Met. ``throughput_all`` sends 20,000 back-to-back 64-byte headers
       with an exact entry written every 16 cycles while every stage applies
       an exact, a ternary and a stateful table, and checks every header
       against the model with no slot lost. ``throughput`` does the same
       with the exact table alone.
   * - fixed latency of at most 160 cycles
     - 130 cycles for every header, checked on every header of every test
       with ``m_axis_tready`` high.
   * - dynamic power at 10% load at most 30% of full load
     - Not met by the estimate (36.9%), and not measured as the target
       states, because the gate-level top-level test cannot supply the
       activity while the flat top level does not synthesize in the memory
       of the build machine. ``make power`` estimates the target instead with
       OpenSTA ``report_power`` on the ``kmap_stage`` netlist at the typical
       corner, once for each stage at each load, from the activity counters
       and gated cycles that ``zonal_load10`` and ``zonal_load100`` print for
       every stage. Each gated clock and the clock pin of every register
       behind it carry the open fraction of their gate, with the gated clock
       nets at the ideal clock's zero transition. On a stage netlist of
       630,104 cells from ``make synth SYN_UNITS=kmap_stage`` and the logs of
       this version's tests, the eight stages take 666.9 mW at 10% load and
       1,806.5 mW at full load. A bypassed stage takes 52.1 mW and 99.5 mW,
       an active stage 94.8 to 106.0 mW and 281.0 to 321.2 mW. Of the
       low-load power, the registers clocked in every cycle (1,188 in each
       stage) and the combinational logic of the bypassed stages (28.7 mW
       each) do not follow the traffic.
   * - 96 MHz at the slow corner
     - ``make synth`` synthesizes and times each unit alone, because a flat
       synthesis does not fit in memory. With their pipeline and program
       gates, ``make synth SYN_UNITS=kmap_prs`` gives +0.917 ns, on the entry
       bank select of a parse step driven by the epoch bit of the step before,
       and ``make synth SYN_UNITS=kmap_dep`` gives +1.608 ns, from the epoch
       bit of ``dep_md_i`` through the descriptor field select. The gate
       enables of both units have more than 6 ns of slack. ``make synth
       SYN_UNITS=kmap_mtr`` misses by 0.132 ns (total negative slack
       1.365 ns) after two restructurings of the meter arithmetic, on paths
       in stage cycle 9 from the forwarding select through the elapsed time,
       the shift by the exponent and the partial products. ``make synth
       SYN_UNITS=kmap_csr`` gives +3.265 ns. ``make synth
       SYN_UNITS=kmap_stage`` on the stage with every bank gated gives
       628,997 cells and 13.11 M um2 (23% of it flops) and misses by
       1.758 ns (total negative slack 115.198 ns) in two groups. The first
       runs from the ``prs_epoch`` input through the memory enable count into
       the activity counters of ``kmap_pwr`` (-1.758 ns), whose increment is
       formed from stage inputs in the same cycle and added with a ripple
       carry. The second runs from ``tc_match_q`` through the lowest-match
       select of ``kmap_tcam`` to ``tc_ext_c5`` (-1.618 ns), mapped as a chain
       of OR gates. ``kmap_tcam`` synthesized alone (``make synth
       SYN_UNITS=kmap_tcam``) meets the clock on the same logic, so the
       select needs a structure that the mapper cannot turn into a chain in
       the flattened stage. An earlier run, before the remaining banks were
       gated, missed by 3.513 ns on the same select. This is the first
       attempt at timing the stage with its new units, and neither path has
       been changed yet.
   * - layout (``make pnr``) and the gate-level test
     - Not run. The flow configuration is not written yet.

Failing tests
-------------

The test below fails in the eight-stage build and is listed in
``dv/known_failures.txt``, so it does not fail ``make test``. ``random``,
``reset``, ``reset_first`` and ``sidefx_random`` passed in an eight-stage build
of this version, run with seed 1 and the arguments of ``dv/tests.mk``, as did
``smoke``, ``alu``, ``latency``, ``gap`` and ``commit``. The other tests were
not run on this version.

.. list-table::
   :header-rows: 1

   * - test
     - observed
   * - ``zonal_load10``
     - Every header agrees with the model, but ``a_rise`` and ``a_clear`` of
       ``kmap_pwr_sva`` fail 144 times, on the memory-enable and gated-cycle
       counters of every stage. The activity counters now take the events and clears of a cycle
       one cycle later, and the two assertions still expect a clear to show
       in the next cycle. ``zonal_load100`` was not run and uses the same
       checker.

Verification
------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - coverage in CI (``make coverage``)
     - In the run of ``.ci/run`` above, the top-level and unit tests reach
       592 of 597 line and 1,085 of 1,098 branch points of ``rtl/`` (98.9%),
       against the 90% target, with the points of the SECDED constant
       functions excluded (evaluated at elaboration). Verilator places one
       line point per block and one branch point per arm of each ``if`` and
       ``case``. 78 of the 80 cover points of the test plan are hit. The two
       that run missed are now reached in the two-stage build by tests of
       their own: ``kmap_stage_cov.c_sbe_stateful`` by ``sbe_stateful`` (32
       cycles with a corrected register, meter or counter error) and
       ``kmap_top_cov.c_axil_both`` by ``axil_both`` (600 cycles with a write
       and a read address presented together), so
       ``dv/coverage/known_misses.txt`` lists no point. ``make coverage`` has
       not been run again on either build since.
   * - control write and read in one cycle
     - The interface specification (Registers) states the order of a write
       and a read ready in the same cycle. ``axil_both`` does not predict it:
       it accepts the old or the new value for a read of the address being
       written and checks every other response and read value exactly.
   * - mutants in CI
     - The rows of the units with their own tests (parser, SECDED coder,
       ``kmap_pwr``, ``kmap_rmw`` and ``kmap_sfu``, ``kmap_tcam``,
       ``kmap_mtr``) run in CI and are killed. The 22 rows of the stage,
       control, deparser and top-level units run with ``make mutants`` on the
       two-stage build outside CI and have not been run, because every row
       builds its own testbench, about 30 minutes on this machine.
   * - formal
     - ``make formal`` proves, unbounded (abc pdr), that the forwarding loop
       of ``kmap_rmw`` equals sequential update on two words of two 2-bit
       cells, and that ``kmap_tcam`` entry writes are atomic on two entries
       of 4-bit keys. It runs in CI.
   * - read-modify-write unit re-roled by a commit
     - ``rmw_memcmd`` sends memory unit commands to units in a register,
       meter or counter role under traffic and checks that they complete
       with zero data and no access. ``rmw_rerole`` commits a change of those
       roles under traffic, twice, and checks every header and cell. A role
       change empties the input for five slots at the flip, so at the top
       level no operation of the old epoch comes within forwarding range of
       one of the new epoch, and the unit-number compare of the forwarding is
       reached by ``rmw_unit`` only.
   * - CI time
     - Over the ten-minute aim. One run of ``.ci/run`` on a clean clone,
       with a synthesis running beside it, took 2,676 s. Of that, the
       eight-stage testbench build with coverage took 632 s (3,480 s in the
       previous version, before the tests became class methods and the cold
       code was compiled at ``-O0``), and the unit mutant rows, which build a
       unit testbench each, ran beside the build and the tests and ended
       last. That run failed only on the two cover point misses, which were
       then listed, so the final commit has not been run through
       ``.ci/run`` as a whole.

Area
----

A generic synthesis gives about 350,000 gates for the action engine of one
stage and about 900,000 cells for the deparser, mostly byte and operand
crossbars. The requirement of one ALU per container fixes most of the action
engine. The deparser crossbar may be reduced in a later revision. The meter
unit is 34,753 cells (0.513 M um2, ``make synth SYN_UNITS=kmap_mtr``).
