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
     - Every stage has its clock gates and activity counters. Only the
       registers of the key crossbar and hashes (bank 1), the 96 ALUs of the
       action engine (bank 3) and the configuration of those two units (bank
       5) are clocked from their gates, so a bypassed stage gates them while
       headers pass. Every other register is still on ``clk``. Banks 0 and 6
       are held open, and banks 2 and 4 are counted from their enables but
       clock no register yet. Power therefore does not yet scale with traffic
       as the architecture intends, and a bypassed stage does not gate bank 6.
       The parser and deparser have no gates yet. No bound checker yet shows
       that the flops of a closed bank hold.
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
     - ``throughput`` applies an exact table in every stage.
       ``throughput_all`` applies all three tables in every stage. See the
       test list below for their state.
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

Each test below fails and is listed in ``dv/known_failures.txt``, so it does
not fail ``make test``. The causes were found in the two-stage build before
the last fixes, and each names what is still to be done.

.. list-table::
   :header-rows: 1

   * - test
     - reason
   * - ``tern_torn``, ``sfu_same_cell``, ``sfu_neighbour``, ``sidefx_random``
     - Written against the first ordering window, in which a command came
       after every header accepted before the write to ``CMD``. The design
       review changed the window to the headers that had reached the
       command's stage, and the scoreboard's window check now follows it, but
       these tests have not been run since.
   * - ``tern_modes``, ``tern_prio``, ``xkey128``, ``sfu_dbe``, ``sfu_starve``,
       ``cnt_clear``
     - They failed only on ``PWR_MEMEN``, which the model counted from reset
       and the hardware from the end of the sweep. The specification and the
       model now count from the end of the sweep. Not run since.
   * - ``mtr_wrap``, ``mtr_b2b``, ``rmw_dbe``
     - They failed on the earlier meter arithmetic, since replaced in the
       RTL, the model and the unit test. Not run since at the top level.
   * - ``reset_first``
     - The input opens one slot after the sweep has ended, while a command
       written in that slot is already accepted. The specification does not
       yet state the cycle in which each of them opens.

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
     - Over the ten-minute aim. With two compile jobs on a loaded machine
       the eight-stage testbench took 1,685 s to build before the new units
       and the two-stage one 1,995 s after them. One file of generated C++
       dominates the build. ``.ci/run`` also runs the unit mutants and the
       proofs.

Area
----

A generic synthesis gives about 350,000 gates for the action engine of one
stage and about 900,000 cells for the deparser, mostly byte and operand
crossbars. The requirement of one ALU per container fixes most of the action
engine. The deparser crossbar may be reduced in a later revision. The meter
unit is 34,753 cells (0.513 M um2, ``make synth SYN_UNITS=kmap_mtr``).
