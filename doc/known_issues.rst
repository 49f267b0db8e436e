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
     - Not measured. The gate-level top-level test cannot supply the
       activity, because the flat top level does not synthesize in the memory
       of the build machine. ``make power`` estimates the target instead with
       OpenSTA ``report_power`` on the ``kmap_stage`` netlist at the typical
       corner, once for each stage at each load, from the activity counters
       and gated cycles that ``zonal_load10`` and ``zonal_load100`` print for
       every stage. It has not been run, because the ``kmap_stage`` synthesis
       of this version was ended twice by the build machine running out of
       memory while other builds ran. Only banks 1, 3 and 5 are clocked from
       their gates, so the target is not expected to be met yet.
   * - 96 MHz at the slow corner
     - ``make synth`` synthesizes and times each unit alone, because a flat
       synthesis does not fit in memory. ``make synth SYN_UNITS=kmap_dep``
       gives +1.802 ns with the per-unit slot copies. ``make synth
       SYN_UNITS=kmap_mtr`` misses by 0.132 ns (total negative slack
       1.365 ns) after two restructurings of the meter arithmetic, on paths
       in stage cycle 9 from the forwarding select through the elapsed time,
       the shift by the exponent and the partial products. ``make synth
       SYN_UNITS=kmap_csr`` gives +3.265 ns. ``make synth
       SYN_UNITS=kmap_stage``, run once on the stage as it was before its
       remaining banks were gated, misses by 3.513 ns (total negative slack
       227.401 ns, 13.09 M um2, 23% of it flops). The worst path runs from
       ``tc_match_q`` through the lowest-match select of ``kmap_tcam`` to
       ``tc_ext_c5``, mapped as a chain of about forty OR gates. ``kmap_tcam``
       synthesized alone (``make synth SYN_UNITS=kmap_tcam``) meets the clock
       on the same logic, so the flattened stage maps the select differently,
       and the RTL select needs a structure that the mapper cannot turn into
       a chain. The second group runs from the ``prs_epoch`` input through
       the memory enable count into the activity counters of ``kmap_pwr``
       (-1.014 ns), whose increment is formed from stage inputs in the same
       cycle. The parser has not been synthesized since the parser gates were
       added.
   * - layout (``make pnr``) and the gate-level test
     - Not run. The flow configuration is not written yet.

Failing tests
-------------

Each test below fails in the eight-stage build and is listed in
``dv/known_failures.txt``, so it does not fail ``make test``. The figures are
from one ``make -j8 test`` run on a clean clone, and from single runs of a
five-stage build (``make STAGES=5 build/tb5/Vtb_top``) where a row says so.
Three of them (``zonal``, ``random``, ``reset``) passed before the units of
this version were added, so they are regressions.

``cuckoo`` and ``errors`` also failed in that run. Their flow frames were
1 us apart on one ingress port, above the rates of the zonal meter of stage
0, so many were red and dropped by stage 4, and a dropped header's portmap
is zero. The flow frames are now 6 us apart, below the committed rate, and
both tests pass on the five-stage build. They have not been run on the
eight-stage build since.

.. list-table::
   :header-rows: 1

   * - test
     - observed
   * - ``random``, ``reset``, ``reset_first``, ``sidefx_random``
     - Every output header carries the byte 0x56 where the model expects a
       computed value (bytes 22 and 26 of the zonal headers, byte 96 in
       ``sidefx_random``). All four start from a random initial state
       (``+verilator+rand+reset+2``) and the tests with a zero initial state
       pass. In a stage where no header runs an action (stages 5 to 7 of the
       zonal program), the ALU registers of the action engine (bank 3) get
       neither a clock nor a reset edge, so a random ``alu_wr_c11`` lets the
       never-written ``alu_res_c11`` into every header that passes. The merge
       now takes an ALU result only with ``vliw_run_c11``. A standalone run
       of ``kmap_act_vliw`` and ``kmap_icg``, with the reset low from time
       zero and no header running, changed the headers on 4 of 12 seeds
       before the change and on none after it. The eight-stage and reduced
       top-level runs have not been repeated, so the tests stay listed.
   * - ``zonal``
     - All 417 frames agree with the model and the scapy expectations, and
       ``frames_check`` passes. The check of counters and register cells
       rejected every line of five fields of the state file, because
       Verilator's ``$sscanf`` returns -1, not 5, when a line ends before a
       six-field format. Each line kind is now read with its own format. On
       a five-stage build before that change, with the state file's lines
       of five fields padded with a sixth, the test passes (22 counters, 20
       cells and 10 meters agree with the model and the generator). The
       changed test has not been run yet.
   * - ``zonal_load10``, ``zonal_load100``
     - The bypassed stages 5 to 7 reported bank 6 gated in no cycle while
       bank 6 was held open. Bank 6 is now gated, but the two tests, which
       need a build of five stages or more, have not been run since.
   * - ``reset_first``
     - Besides the byte above, a command written in the cycle before the
       end of the sweep must be refused and one in that cycle accepted, with
       the input opening three cycles later, as the interface specification
       now states (Reset and initialization). On a five-stage build with a
       zero initial state, the first header is taken 519 cycles after the
       release after each of three resets, and a command three cycles before
       the first header is accepted where the earlier version of the test
       expected a refusal. The test now expects the command path three
       cycles ahead of the input and a refusal four cycles ahead, and has not
       been run with that change.

Verification
------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - coverage in CI (``make coverage``)
     - Not measured on the top level. The 80 cover points of the test plan
       are bound and elaborate in the two-stage testbench, but its coverage
       build was stopped before it finished, so no top-level line, branch or cover point figure exists and
       ``dv/coverage/known_misses.txt`` is still empty. A first full run is
       expected to miss points and to fail ``make coverage`` until its misses
       are recorded there. The unit tests alone (``prs_unit``, ``secded``,
       ``pwr_unit``, ``rmw_unit``, ``tcam_unit``, ``mtr_unit``) reach 215 of
       216 line and 445 of 452 branch points (98.8%) of the 21 files they
       build, after excluding the constant functions of the SECDED coder
       (evaluated at elaboration), and hit 23 of the 80 cover points. Of the
       points of their own units they miss only
       ``kmap_prs_cov.c_bubble_traffic``, because the parser testbench asks
       for no empty slot. Coverage grows the generated C++ of the
       two-stage testbench from 95.3 MB in 106 files to 118.0 MB in 131
       files, with the largest file, which bounds the build time, almost
       unchanged (14.01 MB and 14.06 MB). The meter unit testbench takes
       2 min 58 s of processor time to build with coverage and 2 min 37 s
       without, and runs in 0.5 s either way. The top-level build and run
       times with and without coverage have not been compared, so coverage
       stays in the one testbench build of ``make test`` (``COVERAGE=0``
       leaves it out).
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
     - Covered by the unit test only. No top-level test commits a change of
       a register, meter or counter unit's role under traffic, and none sends
       a memory unit command to a unit in such a role.
   * - CI time
     - Over the ten-minute aim, and the four-minute aim for the testbench
       build is missed after two attempts (``-O1`` and one model for all
       stages). On a clean clone with other builds running, ``make -j8 test``
       took 3,807 s, of which 3,480 s were the eight-stage testbench build,
       mostly one file of generated C++ compiled alone. ``.ci/run`` also runs
       lint, elaboration, the proofs and the unit mutants (the mutants beside
       the testbench build).

Area
----

A generic synthesis gives about 350,000 gates for the action engine of one
stage and about 900,000 cells for the deparser, mostly byte and operand
crossbars. The requirement of one ALU per container fixes most of the action
engine. The deparser crossbar may be reduced in a later revision. The meter
unit is 34,753 cells (0.513 M um2, ``make synth SYN_UNITS=kmap_mtr``).
