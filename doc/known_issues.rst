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
     - Every stage has its clock gates and activity counters, and the parser
       and deparser have two gates each without counters. Clocked from their
       gates are the key crossbar and hashes (bank 1), the 96 ALUs of the
       action engine (bank 3), the four read-modify-write pipelines with the
       update registers of the stateful, meter and counter units (bank 4),
       the program banks, answer registers and ternary entries of every
       stage unit (bank 5), and the pipelines and programs of the parser and
       deparser. A bypassed stage gates banks 1, 3 and 4 while headers pass.
       The carriage (bank 0), the ternary key (bank 2), the instruction path
       (bank 6) and the remaining match and action registers of banks 1 and
       3 are still on ``clk``. Banks 0 and 6 are held open, bank 2 is counted
       from its enable but clocks nothing, and a bypassed stage does not gate
       bank 6. Bound checkers show that the registers of the gated banks hold
       while their unit's enable is low, and that bank 4 stays closed while
       the stage's headers apply nothing. With these changes ``make
       lint``, ``make elab``, ``make formal`` (both proofs, which clock the
       gated registers from ``clk``), ``prs_unit``, ``pwr_unit``,
       ``rmw_unit``, ``mtr_unit`` and ``tcam_unit`` passed. The last three
       clock their units through ``kmap_icg`` from the exported enables and
       run the bank checkers. On the two-stage testbench (seed 1) ``smoke``,
       ``alu``, ``latency``, ``gap``, ``commit``, ``throughput``,
       ``tern_prio``, ``tern_modes``, ``xkey128``,
       ``sfu_same_cell``, ``sfu_neighbour``, ``sfu_starve``, ``mtr_b2b``,
       ``mtr_wrap``, ``cnt_clear`` and ``rmw_dbe`` passed. ``regs`` fails,
       because the active ``SEQ_CTRL`` reads 0 instead of its reset value 1.
       The testbench holds ``rst_n`` low from time zero without a falling
       edge, so an asynchronously reset flop takes its reset value only at
       its first clock edge, which a closed gate never gives. The sequencer
       program bank, now on bank 5, therefore keeps its initial value. The
       testbench reset needs a falling edge.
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
     - Not measured. ``zonal_load10`` and ``zonal_load100`` print the
       activity counters and gated cycles per bank as the input, but no
       gate-level simulation or OpenSTA power analysis has been run, and most
       banks are not yet gated.
   * - 96 MHz at the slow corner
     - ``make synth`` synthesizes and times each unit alone, because a flat
       synthesis does not fit in memory. ``make synth SYN_UNITS=kmap_dep``
       gives +1.802 ns with the per-unit slot copies. ``make synth
       SYN_UNITS=kmap_mtr`` misses by 0.132 ns (total negative slack
       1.365 ns) after two restructurings of the meter arithmetic, on paths
       in stage cycle 9 from the forwarding select through the elapsed time,
       the shift by the exponent and the partial products. The stage with its
       new units, the parser and the control unit have not been synthesized
       since the ternary, stateful, meter and power units were added.
   * - layout (``make pnr``) and the gate-level test
     - Not run. The flow configuration is not written yet.

Failing tests
-------------

Each test below fails in the eight-stage build and is listed in
``dv/known_failures.txt``, so it does not fail ``make test``. The figures are
from one ``make -j8 test`` run on a clean clone. Five of them (``zonal``,
``random``, ``reset``, ``cuckoo``, ``errors``) passed before the units of this
version were added, so they are regressions. The cause of each is not yet
fixed.

.. list-table::
   :header-rows: 1

   * - test
     - observed
   * - ``random``, ``reset``, ``reset_first``, ``sidefx_random``
     - Every output header carries the byte 0x56 where the model expects a
       computed value (bytes 22 and 26 of the zonal headers, byte 96 in
       ``sidefx_random``). All four start from a random initial state
       (``+verilator+rand+reset+2``) and the tests with a zero initial state
       pass, so some register that reaches the output is used before it is
       written or reset. This is a data corruption after reset and blocks a
       release.
   * - ``zonal``
     - All 417 frames agree with the model and the scapy expectations, and
       ``frames_check`` passes. The final check of counters and register
       cells could not parse the lines of five fields of the generated
       state file. The parse was corrected after the run, which has not been
       repeated.
   * - ``cuckoo``
     - Frames of moved flows miss (portmap 0) after the moves. Whether the
       test or the design is at fault has not been found. The test installs
       the zonal program, which now has a VLAN stage with ternary entries and
       a meter ahead of its L2 stage.
   * - ``errors``
     - After two commits the last frame's descriptor has the error flag but
       not the miss portmap 0x03FF that the test expects, which is the L2
       miss portmap of the earlier zonal program.
   * - ``zonal_load10``, ``zonal_load100``
     - The bypassed stages 5 to 7 report bank 6 gated in no cycle, because
       bank 6 is held open (see Features). The activity counters that the
       model predicts agree.
   * - ``reset_first``
     - Besides the byte above, the input opens one slot after the sweep has
       ended, while a command written in that slot is already accepted. The
       specification does not yet state the cycle in which each of them
       opens.

Verification
------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - coverage in CI
     - Not built. No line, branch or cover point figure has been measured.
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
