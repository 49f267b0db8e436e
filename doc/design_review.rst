Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below came with a failing case, and
each changed the design. A second reading of the plan added the cases C1 to
C5. The last column names the test that covers the case, or says that the test
does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The ternary compare sat in an odd cycle and the result select in the
       next even cycle, across the slot boundary where entry writes land, so
       a packet could match an old entry and run its new result. The key was
       also loaded before the apply decision.
     - high
     - Key loaded at the end of stage cycle 1 only when the table applies,
       compare in cycle 2, encode and select in cycle 3, entry writes at slot
       boundaries.
     - ``tern_torn`` top-level test: entry writes every 16 cycles to entries
       that back-to-back headers hit, each write's landing slot taken from
       ``stg_tc_wr`` and checked against the model. ``sidefx_random`` checks
       the ternary block enables with gateways that skip the table.
   * - R2
     - Two packets on neighbouring cells of one register word, one slot apart:
       the second wrote back the word it read before the first one's update,
       and that update was lost.
     - high
     - Forwarding compares word addresses and carries the whole word, each
       operation replaces only its own cell.
     - ``rmw_unit`` test (back-to-back headers on one cell and on the
       neighbouring cells of one word, with 32-bit and paired cells, and
       commands on the same and neighbouring cells), the ``make formal``
       proof on two words of two cells, and the ``sfu_neighbour`` and
       ``sfu_same_cell`` top-level tests.
   * - R3
     - Stateful, meter and counter memories were enabled by the action, whose
       instruction word arrives too late to address them in cycle 6.
     - high
     - A per-epoch flop table of action controls, indexed by instruction
       number and read in cycle 5.
     - The scoreboard compares every memory enable with the model in every
       top-level test, including the write-backs of stage cycle 11.
       ``sidefx_random`` mixes actions with and without side effects under
       random traffic and backpressure.
   * - R4
     - A double-bit error in the winning action data word is found in cycle 8,
       too late to read another action, and an instruction word error and the
       post-commit bank copy were not covered.
     - high
     - The stage default action is held in per-epoch flops and substituted in
       cycle 9, and the bank copy moves words raw so that a bad word stays
       bad.
     - ``errors`` top-level test (instruction word and commit copy) and
       ``rmw_dbe`` (action data with stateful, meter and counter operations
       cancelled).
   * - R5
     - A double-bit error in a register word zeroed only the addressed cell and
       sealed the corruption of its neighbours with fresh check bits.
     - high
     - The whole word is taken as zero and its address is logged.
     - ``rmw_unit`` test: a planted double-bit error is met by a header,
       then every cell of the word is read by commands and reads zero except
       the one the header wrote. The ``sfu_dbe`` top-level test does the same
       after a header and after a control-plane read.
   * - R6
     - A commit that moved a unit from register array to exact way let an old
       and a new packet read the same single-port unit in one cycle.
     - high
     - A commit that changes any role leaves five empty input slots at the
       flip.
     - ``commit`` top-level test (role change between way and action data).
   * - R7
     - A second commit during the drain flipped new packets onto the old
       registers, and a shadow write that waited for the pipeline could stall
       the control port under an output hold.
     - high
     - A commit, shadow write or command while a commit is busy is refused
       with ``SLVERR`` and a status bit. Commands report completion in
       status and never hold a bus response.
     - ``commit`` and ``regs`` top-level tests.
   * - R8
     - Parser entries shared between epochs could not stage a larger change,
       and a later commit of an unrelated register reinstated the old parse
       graph.
     - high
     - Parser entries are banked per epoch and copied at commit.
     - ``commit`` top-level test and the parser's own testbench.
   * - R9
     - Three-beat outputs arriving one per slot outran the output and raised
       every packet's latency, and a gap between input beats lost bytes or
       the slot phase.
     - high
     - An empty input slot follows a header that can grow past 128 bytes, and
       a header with a missing second beat is dropped with its own reason.
     - ``latency`` and ``gap`` top-level tests, parser's own testbench.
   * - C1
     - Under an output hold, software staged entry A, issued the write, then
       loaded the first staging words of entry B before the write had
       executed. The table received a mix of A and B.
     - high
     - The staging vector and the command are copied when the command is
       accepted, and execution uses the copy.
     - ``commit`` top-level test (staging rewritten while an accepted write
       waits under an output hold).
   * - C2
     - An entry write pending under a hold was overtaken by a commit that
       changed its unit's role, and then wrote key bits over live register
       cells.
     - high
     - The epoch flip waits until every command accepted before the commit
       has completed.
     - ``commit`` top-level test (commit written while an accepted command
       waits under an output hold).
   * - C3
     - A 128-bit key filled the whole payload, so its entries had no room for
       an action data pointer or stateful, meter and counter indexes.
     - medium
     - The memory unit word gained a 48-bit field for entry immediates (three
       512x64 macros per unit), so the key keeps the whole payload.
     - ``xkey128`` top-level test, whose 128-bit keys select their own action
       data through the immediates.
   * - C4
     - The default action that replaces a faulty action could not perform its
       own counter or stateful operation, because their words were never
       read.
     - medium
     - A default action substituted after an error runs its header edits and
       next-table choice only, and no stateful, meter or counter operation.
     - ``errors`` top-level test for the edits, ``rmw_dbe`` for the
       cancelled operations.
   * - C5
     - A program declaring 32 bytes of growth put an empty slot after every
       97-byte frame, although it parsed only 54 bytes, and cut the input
       rate below line rate.
     - medium
     - The program also declares its maximum parsed length, and the empty
       slot follows only when the smaller of that and the window, plus the
       growth, exceeds 128 bytes.
     - Parser's own testbench (pacing cases).
