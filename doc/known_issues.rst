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
   * - clock gating of the activity counters (``kmap_pwr``)
     - A stage has eight clock gate banks (0 to 7), and bank 7 holds the
       activity counters. ``PWR_GATED[7]`` reads 0 in
       every stage at both loads in ``zonal_load10`` and ``zonal_load100``.
       The enable of the counter bank rises in every cycle in which any other
       bank is gated, because each gated cycle changes a ``PWR_GATED``
       counter, so bank 7 never closes while any bank is gated. This is a
       known weakness of the activity counters' own power.
   * - parser
     - Headers have a fixed length per header number (see the interface
       specification, Known limits of this version).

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
     - Not met by the estimate (37.0%), and not measured as the target
       states, because the gate-level top-level test cannot supply the
       activity while the flat top level does not synthesize in the memory
       of the build machine. ``make power`` estimates the target instead with
       OpenSTA ``report_power`` on the ``kmap_stage`` netlist at the typical
       corner, once for each stage at each load, from the activity counters
       and gated cycles that ``zonal_load10`` and ``zonal_load100`` print for
       every stage. Each gated clock and the clock pin of every register
       behind it carry the open fraction of their gate, with the gated clock
       nets at the ideal clock's zero transition. On the stage netlist of
       ``make synth SYN_UNITS=kmap_stage`` and the test logs of this version,
       the eight stages take 675.9 mW at 10% load and 1,827.5 mW at full
       load. A bypassed stage takes 52.9 mW and 99.9 mW, an active stage
       96.3 to 107.3 mW and 285.1 to 326.5 mW. Of the low-load power, the
       registers clocked in every cycle (1,188 in each stage, among them the
       table read-data registers of the exact and ternary units) and the
       combinational logic of the bypassed stages (29.5 mW each) do not
       follow the traffic.
   * - 96 MHz at the slow corner
     - Not met. ``make synth SYN_UNITS=kmap_stage`` misses by 0.390 ns (total
       negative slack 7.494 ns) at 32 endpoints, all update operands of the
       stateful ALUs (``alu_x_c10`` of ``kmap_sfu_alu``). The failing path
       starts at a bit of the program word register ``prog_word_c9`` of
       ``kmap_sfu`` (one per ALU), which feeds about a hundred operand
       selects in ``kmap_sfu_alu``. The synthesis flow buffers that net as a
       chain of eleven single buffers of fanout ten, 5.2 ns of the 10.4 ns
       path, where a buffer tree, as layout would build it, takes three
       levels. The meter paths that miss in ``kmap_mtr`` alone meet the clock
       in this run. The same report lists maximum slew violations on the
       address, enable and read enable pins of the instruction memory and
       memory unit macros, whose drivers each reach many macros through the
       same kind of chain. Neither the flow's buffering nor the operand select
       fanout has been changed.

       Earlier runs of the stage failed on three other paths, each changed
       since. The 32-bit add of the ``kmap_pwr`` activity counters followed
       the memory enable count from the stage inputs in the same cycle, and
       its events are now registered before the add. The lowest-match select
       of ``kmap_tcam`` was mapped in the flattened stage as a chain of OR
       gates and is now a tree of two-way selects. The same ALU operands were
       driven by the epoch bit of the program select through a chain of
       sixteen buffers, and the program word is now selected in stage cycle 8
       and registered.

       ``make synth`` synthesizes and times each unit alone, because a flat
       synthesis does not fit in memory, and the slack of each unit is in
       the synthesis table of the README (Measured results). With their
       pipeline and program gates, the parser (``make synth
       SYN_UNITS=kmap_prs``) meets the clock on the entry bank select of a
       parse step driven by the epoch bit of the step before, and the
       deparser (``make synth SYN_UNITS=kmap_dep``) on the path from the
       epoch bit of ``dep_md_i`` through the descriptor field select. The
       gate enables of both units have more than 6 ns of slack. ``make synth
       SYN_UNITS=kmap_mtr`` misses by 0.022 ns (total negative slack
       0.025 ns) on a path in stage cycle 9 from the read address of the
       meter's read-modify-write pipeline through the forwarding select and
       the meter arithmetic to ``meter_pfirst_c10``, and ``make synth
       SYN_UNITS=kmap_csr`` meets the clock. Runs of ``kmap_mtr`` alone
       before the constraints gave its gated clock ports the clock timed
       only its port paths, and an earlier version of the meter missed by
       0.132 ns.
   * - layout (``make pnr``) and the gate-level test
     - Not run. The flow configuration is not written yet.

Failing tests
-------------

No test is listed in ``dv/known_failures.txt``. In the ``.ci/run`` of this
version all 42 tests of ``make test`` passed.

Verification
------------

.. list-table::
   :header-rows: 1

   * - item
     - state
   * - coverage in CI (``make coverage``)
     - Met. In the ``.ci/run`` of this version the top-level and unit tests
       reach 592 of 597 line and 1,093 of 1,104 branch points of ``rtl/``
       (99.1%), against the 90% target, with the points of the SECDED
       constant functions excluded (evaluated at elaboration), and hit all
       82 cover points of the test plan. Verilator places one line point per
       block and one branch point per arm of each ``if`` and ``case``.
   * - control access delayed by owed responses
     - The interface specification (Registers) states that an access waits
       while four responses of its kind are owed. ``axil_both`` presents each
       write and read pair only after every earlier response has been
       accepted, so that wait is not tested there.
   * - raw write beside traffic
     - The interface specification (Indirect table access) defines that an
       operation within two slots after a raw write to the same register,
       meter or counter word uses the raw data bits unchecked. The reference
       model checks those bits, so the tests leave two slots after every raw
       write and that case is not tested.
   * - mutants in CI
     - The 18 rows of the units with their own tests (parser, SECDED coder,
       ``kmap_pwr``, ``kmap_rmw`` and ``kmap_sfu``, ``kmap_tcam``,
       ``kmap_mtr``) run in CI and are killed. The 24 top-level rows (m01 to
       m18 and m25 to m30) run outside CI, each on its own two-stage
       testbench build. Seventeen of them have been run (see Top-level
       mutant rows below), m13 is proved equivalent, and six have not been
       run (m07, m14, m25, m27, m28 and m30). At two jobs, a row took about
       5 to 7 minutes to build at ``TB_OPT=-O0`` (13 minutes at the default
       ``-O1``) and up to 14.5 minutes to run its test at ``-O0`` (``alu``,
       beside another build). A row that stops the pipeline or its output
       runs to the 400,000-cycle watchdog, which took 10 minutes at ``-O1``.
       At the simulation speed of the ``-O0`` runs (about 0.35 to 0.5 us of
       simulated time per second) it would take over two hours, past the
       40-minute limit of ``dv/mutants/run.py``, so such rows are to be
       built at ``-O1``. The 24 rows, with the baseline build and runs, take
       over four hours in a row, far past the ten-minute aim of CI. They are
       run with ``make mutants MUTANTS="..."`` outside CI, and because every
       row is independent, they can be spread over several machines.
   * - mutant m13 (deparser drop length) survives
     - Equivalent. ``make mutants-equiv`` proves with eqy (sat strategy)
       that ``kmap_dep_dsc`` with the mutation equals the design. The
       descriptor takes the output length and the length delta only for a
       header that is not dropped, so the length that the mutant gives a
       dropped header is never used.
   * - mutant m15 (exact hit flag reset value) survives
     - Waived. The flag is reloaded in the first even cycle after reset,
       because it opens the match bank's clock itself, while the memory
       sweep still runs and before any header can enter. Its only readers
       take it with a running header. The one visible difference is one
       more open cycle of bank 1 after reset, which only the gated-cycle
       counter of that bank shows, and the model does not predict the
       gated-cycle counters.
   * - mutant m05 (commit settle count) survives
     - Waived. It shortens the settle state of the commit sequence from two
       cycles to one. The sequence then waits for the instruction bank
       copies, and every stage raises its copy busy flag in the cycle after
       the copy pulse, so the commit still ends when the last copy does and
       no register, response or interrupt changes. It is equivalent only in
       the design's context, so eqy on ``kmap_csr`` alone cannot prove it.
   * - mutant m10 (deparser descriptor load) survives
     - Not waived and not proved. The mutation changes the cycles in which
       the deparser loads its cycle-11 descriptor register, whose clock is
       gated off in every held cycle, so the output buffer reads the same
       value as without it. ``zonal`` and ``random`` (with output
       backpressure) passed on the mutated build. An eqy proof over
       ``kmap_dep`` with its clock gate has not been written.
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
     - Over the ten-minute aim. The ``.ci/run`` of this version on a clean
       clone took 3,680 s, beside other synthesis and simulation jobs on the
       same machine. Its eight-stage testbench build with coverage took
       1,224 s, and the 18 unit mutant rows, which build a unit testbench
       each, ran beside the build and the tests and ended last.

Top-level mutant rows
---------------------

The first seven rows run (m04, m05, m15, m17, m18, m26, m29) were run with
``make mutants MUTANTS="<id>" TB_JOBS=2 TB_OPT=-O0``, one row at a time
(m29 at the default ``TB_OPT=-O1``). The later rows
were applied to their copies with ``dv/mutants/run.py --apply <id>`` and built
and run with the make targets that ``make mutants`` calls (``make -C
build/mutants/<id> build/tb2/Vtb_top STAGES=2 COVERAGE=0 TB_JOBS=2
TB_OPT=-O0``, then the result target of the test). One row was built at a
time, and each test ran beside the build of the next row, so their test times
are longer than those of a row run alone. Before them, ``random``, ``commit``,
``alu``, ``zonal``, ``regs`` and ``errors`` passed on the unmutated copy of the
same build. Build and test times are wall-clock seconds of the mutated copy.
Rows m02, m04 and m17 name a test other than the one first drawn, for the
reasons given below the table.

.. list-table::
   :header-rows: 1

   * - row
     - line
     - test
     - result
     - build (s)
     - test (s)
   * - m01
     - ``kmap_act_vliw.v:369``
     - ``alu``
     - killed, by the descriptors and output lengths against the model
       from the first header on
     - 405
     - 817
   * - m02
     - ``kmap_act_imem.v:150``
     - ``commit``
     - killed, by the descriptors against the model from the first
       header on, and by ``a_tbl_ack_open``, ``a_tbl_ack_one`` and
       ``a_tbl_ack_stage`` of ``kmap_csr_sva``
     - 324
     - 673
   * - m03
     - ``kmap_act_vliw.v:152``
     - ``alu``
     - killed, by the header bytes and descriptors against the model
       from the first header on
     - 290
     - 838
   * - m04
     - ``kmap_act_vliw.v:116``
     - ``errors``
     - killed, by ``a_default_on_dbe`` of ``kmap_act_vliw_sva`` and the
       descriptor error flag against the model
     - 357
     - 189
   * - m05
     - ``kmap_csr.v:667``
     - ``regs``
     - survived (waived, see above)
     - 343
     - 87
   * - m06
     - ``kmap_csr.v:717``
     - ``commit``
     - killed, by the ``IRQ_STATUS`` read against the model after a
       command refused alone
     - 381
     - 596
   * - m08
     - ``kmap_csr_rspq.v:51``
     - ``regs``
     - killed, by the register reads against the model from the first
       read back on (each read returns the data of the one before)
     - 330
     - 85
   * - m09
     - ``kmap_dep_obuf.v:66``
     - ``random``
     - killed, by the memory enables against the model from cycle 8,396
       on, and by the cycle watchdog with 1,500 headers in and none out
       (see below)
     - 354
     - 694
   * - m10
     - ``kmap_dep_dsc.v:191``
     - ``zonal``
     - survived (see above)
     - 322
     - 227
   * - m11
     - ``kmap_dep_obuf.v:133``
     - ``random``
     - killed, by ``a_rst_quiet`` of ``kmap_top_sva`` in reset,
       ``a_count_max`` of ``kmap_dep_obuf_sva``, and outputs with no
       accepted header left against the model
     - 307
     - 390
   * - m12
     - ``kmap_dep_csum.v:78``
     - ``zonal``
     - killed, by the IPv4 checksum bytes against the model from the
       second header on
     - 307
     - 179
   * - m15
     - ``kmap_em.v:672``
     - ``zonal``
     - survived (waived, see above)
     - 316
     - 183
   * - m16
     - ``kmap_em.v:665``
     - ``zonal``
     - killed, by the descriptors (port map) against the model from the
       first header on
     - 295
     - 171
   * - m17
     - ``kmap_kx.v:204``
     - ``commit``
     - killed, by 32 headers and descriptors against the model after the bypass
       commit
     - 307
     - 505
   * - m18
     - ``kmap_kx.v:282``
     - ``zonal``
     - killed, by the descriptors against the model from the first header on
     - 290
     - 195
   * - m26
     - ``kmap_seq.v:649``
     - ``zonal``
     - killed, by ``a_hit_vld`` and ``a_ins_hit`` of ``kmap_seq_sva`` right
       after reset
     - 317
     - 5
   * - m29
     - ``kmap_slot.v:10``
     - ``latency``
     - killed, by the cycle watchdog after 400,000 cycles with no header taken
     - 765
     - 582

m09 keeps the output buffer from taking any header, so ``random`` never
drains and runs to the cycle watchdog. It was built by ``make mutants``, and
its run at ``-O0`` was stopped after 13 minutes, because the 400,000-cycle
watchdog lies past the 40-minute limit of ``dv/mutants/run.py`` at that
speed. The same mutated testbench was then run with ``+max_cycles=25000``
(the unmutated run ends at about 17,600 cycles), and the test time in the
table is that of this run. Through ``make mutants`` the row is to be built at
``-O1``, like the rows that stop the pipeline.

Rows m07, m14, m25, m27, m28 and m30 have not been run. m07, m14 and m27
stop the pipeline and are to be built at ``-O1``. m25, m28 and m30 were not
reached in the time available. m13 is proved equivalent instead (``make
mutants-equiv``, 50 s).

The first test of each of m02, m04 and m17 cannot kill it, and m06 relies on
a case of ``commit`` that the other refusals of that test do not give:

* m04 (``kmap_act_vliw``, error flag of a substituted default action) names
  ``errors`` instead of ``alu``. ``alu`` injects no memory error, so the
  default action is never substituted and the flag is never set.
* m02 (``kmap_act_imem``, instruction bank copy) names ``commit`` instead of
  ``alu``. ``alu`` rewrites every instruction word before each commit, so a
  missing copy leaves no trace, while ``commit`` has commits that rewrite no
  instruction. The row is killed.
* m17 (``kmap_kx``, epoch of the key lanes) names ``commit`` instead of
  ``zonal``. The zonal program is committed before any traffic, and the copy
  after a commit makes both program banks equal, so the bank a header reads
  matters only between a flip and the end of the copy. ``commit`` also
  changes the exact key lanes of stage 0 in its bypass commit under full
  traffic.
* m06 (``kmap_csr``, refusal interrupt) stays on ``commit``, which reads
  ``IRQ_STATUS`` after a command refused during the sweep, a refusal that
  comes alone. The other refusals of the test come with a refused shadow
  write, which sets the interrupt bit with or without the mutant. The row
  is killed by that read.
* ``zonal`` in the two-stage build reads back only the state of the stages
  it has and compares it with the model only, as it does the headers.

Every row of the table runs its test in the two-stage build, and none of the
mutated lines sits in a stage that this build lacks: the zonal program keeps
its exact, ternary and meter tables in stage 0 and its exact table with action
data in stage 1.

Area
----

The action engine of a stage and the deparser are mostly byte and operand
crossbars. Their units' cell counts, from ``make synth SYN_UNITS=kmap_stage``
and ``make synth SYN_UNITS=kmap_dep``, are in the synthesis table of the README
(Measured results). The requirement of one ALU per container fixes most of the action engine. The
deparser crossbar may be reduced in a later revision.
