Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below came with a failing case, and
each changed the design. A second reading of the plan added the cases C1 to
C5. The last column names the test that covers the case, or says that the test
does not exist yet. The plan of the ternary, stateful, meter, counter and power
features was reviewed the same way before their design, which gave the cases
N1 to N19. The plan changes of the open counts, operand isolation, memory
clock gates and early stateful operands were read the same way after their
first design pass, which gave the cases P1 to P7. The egress pass, a second
input that shares the slots and stages, was reviewed the same way before its
design, which gave the cases E1 to E5. The selector tables, groups of
action data words of which a flow hash picks one, were reviewed the same way
before their design, which gave the cases S1 to S5.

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
     - ``tcam_unit`` test (writes at every cycle offset against lookups),
       the ``make formal`` atomicity proof on ``kmap_tcam``, and the
       ``tern_torn`` top-level test: entry writes every 16 cycles to entries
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
   * - N1
     - A register, meter, counter or ternary command reached its stage a few
       cycles after the write to ``CMD`` and could act ahead of headers
       accepted before the write that had not reached the stage yet, outside
       the ordering window the plan promised.
     - high
     - The window is stated from the stage's point of view: a command comes
       after every header that had reached stage cycle 6 (cycle 2 for a
       ternary entry) when the write was accepted.
     - The scoreboard checks every observed placement against this window in
       the ``tern_torn``, ``sfu_same_cell``, ``cnt_clear`` and ``sfu_starve``
       tests.
   * - N2
     - A ternary write landing at the end of a held odd cycle let a header
       frozen in cycle 3 combine the old compare with the new result.
     - high
     - Ternary writes land only at the end of an odd cycle that is not held.
     - ``tcam_unit`` (hold cycles) and the ``make formal`` atomicity proof.
   * - N3
     - A memory unit command to a unit in a read-modify-write role used its
       odd cycle, which is that unit's write-back cycle, and bypassed the
       ordering.
     - high
     - Such a command completes with zero data and no access. The unit is
       reached through the ordered commands only.
     - ``rmw_memcmd`` top-level test: reads, writes, raw reads and raw
       writes of the memory unit target to both register units, the meter
       unit and the counter unit of a stage while headers update them, each
       checked for completion without error, zero data and no memory enable,
       then every cell, meter and counter compared with the model, also
       after a commit that moves the counters to another unit.
   * - N4
     - A cancelled operation writing back the word it read erased the update
       of the live operation one slot ahead of it.
     - high
     - A cancelled operation writes back the word it works on after
       forwarding, unchanged. Commands are never cancelled.
     - ``rmw_unit`` (cancelled operations between live ones) and ``rmw_dbe``.
   * - N5
     - After a commit that moved a client to another unit, a write-back of
       the old unit could be forwarded to an operation on the new one.
     - high
     - Forwarding compares the unit number as well as the word address, and
       the write-back registers age by slot.
     - ``rmw_unit``, and the ``rmw_rerole`` top-level test: two commits
       under back-to-back headers on one register cell move both register
       arrays and the counters to other units (one of them the old register
       unit) and back, with every header and the final cells compared with
       the model. At the top level the five empty slots of a role change
       keep the two epochs' operations out of forwarding range, so only
       ``rmw_unit`` reaches the unit comparison itself.
   * - N6
     - The meter dropped the fraction of its credit at every update, so a
       slow meter flooded with packets never refilled.
     - high
     - Credit is given in whole quanta of ``2^x`` ns and the time ``T``
       advances only by the credited quanta.
     - ``mtr_unit`` (headers closer than one quantum) and the model's self-
       test.
   * - N7
     - The meter kept 32 bits of time, so an idle time just over 4.29 s
       looked short.
     - high
     - ``T`` has 56 bits and an elapsed time of ``2^32`` ns or more is
       credited as ``2^32 - 1`` ns.
     - ``mtr_unit`` (idle time over ``2^32`` ns), ``mtr_wrap``.
   * - N8
     - The rule that 16.7 ms of idle time fills the buckets ignored the rate,
       so a slow policer passed traffic above its contract.
     - high
     - The shortcut is gone, and the credit is always rate times time, capped
       at the burst.
     - ``mtr_unit``, ``mtr_wrap``.
   * - N9
     - A timestamp older than ``T``, from another port, looked like a very
       long idle time and refilled the buckets.
     - high
     - The elapsed time is signed, and a negative one earns nothing and keeps
       ``T``.
     - ``mtr_unit`` (timestamps older than ``T``).
   * - N10
     - A bypassed stage was to gate its action engine, which also carries the
       PHV to the stage output.
     - high
     - The carriage of the PHV through every stage cycle belongs to bank 0.
     - Not met yet, see the known issues.
   * - N11
     - It was open whether headers whose read word is replaced by forwarding
       also count the error found in that read, and whether a read-only
       command supplies a word.
     - medium
     - Errors count only when the read supplies the word, and only an
       operation that writes back supplies a word.
     - ``rmw_unit`` (planted errors under back-to-back traffic) and the
       ``make formal`` proof with read errors.
   * - N12
     - An operation within two slots of a raw write uses the raw data bits
       unchecked, so the outcome of a planted error depends on the placement.
     - medium
     - None. The specification states the rule, and the reference model
       follows it.
     - ``rmw_raw_near`` for headers one and two slots after a raw write.
       Commands that close cannot be placed through the control port.
   * - N13
     - The error handling of a normal write's own read was not stated.
     - medium
     - A normal write and a clearing read check their read as a header does
       and report it in ``cmd_sbe`` and ``cmd_dbe``.
     - ``rmw_unit`` and the model's self-test.
   * - N14
     - Six uncorrectable lookups can meet in one stage cycle, more than a
       2-bit count carries.
     - medium
     - ``stg_err_dbe`` is 3 bits per stage.
     - ``err_pair``.
   * - N15
     - ``PWR_RMW`` was undefined for cancelled operations and for operations
       without a unit.
     - medium
     - It counts unit reads of read-modify-write operations.
     - ``zonal_load10`` and ``zonal_load100``.
   * - N16
     - Ternary entries had no reset value, so an unwritten entry could hit
       after reset.
     - medium
     - Every entry resets to zero, which is invalid.
     - ``tcam_unit`` (reset in mid-traffic).
   * - N17
     - The forwarding rule read as if only one write-back were in flight.
     - low
     - The rule names the write-backs of the two preceding slots.
     - ``rmw_unit``, ``make formal``.
   * - N18
     - The memory-enable rule did not name the default action's own stateful,
       meter and counter operations.
     - low
     - The enable table names them.
     - ``sidefx_random``.
   * - N19
     - The PHV that operand B of a stateful program and the pre-color
       container read was not stated.
     - low
     - Both read the PHV as the stage received the header.
     - ``mtr_unit``, ``rmw_unit``.
   * - P1
     - The crossbar isolation flag, combinational from the stage input's
       metadata, and the operand select flag, one flop, each drove 1,792 AND
       gates. Synthesis builds such a net as a long buffer chain, about half
       of the cycle for a net of a hundred loads.
     - medium
     - Both flags exist once per 64-bit group of the vector. The operand
       select flag is one flop per group, and each crossbar flag copy is
       formed from its own copies of the two bypass bits, so no flag net
       has more than 64 loads. The epoch and reach bits of each crossbar
       flag copy come from their own flops in the output register of the
       previous stage or of the parser.
     - ``kmap_seq_sva`` and ``kmap_act_vliw_sva`` (the copies agree) in every
       top-level test, and ``make synth SYN_UNITS=kmap_kx`` and
       ``SYN_UNITS=kmap_act_vliw`` for the timing. ``make synth
       SYN_UNITS=kmap_seq`` and ``SYN_UNITS=kmap_stage`` for the epoch and
       reach copies.
   * - P2
     - ``seq_run_c1``, ``seq_xapply_c1`` and ``seq_used_c8`` were missing
       from the port and signal tables.
     - low
     - The tables list them.
     - not a test case
   * - P3
     - The activity counter rule did not say whether a commit is an access.
       A commit opens banks 5 and 6 of every stage, so ``PWR_OPEN[5]`` to
       ``[7]`` and ``PWR_MEMEN`` advance in a stage that saw no header.
     - low
     - The interface specification counts a commit as an access of every
       stage.
     - No test. ``zonal_load10`` and ``zonal_load100`` clear the counters
       after their commit, and no test checks the counts of a commit.
   * - P4
     - A miss runs the default action, whose stateful operation takes operand
       B from action data word ``adw``. The ALU took that word from the
       memory unit's action data, which is zero on a miss, instead of
       ``SEQ_DEF_AD``, so the cell lost every such update.
     - high
     - On a miss the ``adw`` word of ``SEQ_DEF_AD`` joins the cycle-8 operand
       select, and the memory word is taken for a hit only.
     - ``sfu_default_ad``, ``rmw_unit`` and ``a_operand_b`` of
       ``kmap_sfu_alu_sva``.
   * - P5
     - With its match vector moved to a gate of its own, bank 2 still opened
       in the even cycle of every ternary lookup, a cycle in which none of
       its registers loads.
     - medium
     - Bank 2 opens in odd cycles only.
     - ``a_key_odd`` of ``kmap_tcam_sva``, ``tcam_unit``.
   * - P6
     - The plan said the memory unit port copies equal their sources in
       every cycle, but the index and write flag copies load only with a
       memory command of the stage. A stale copy after a command to a unit in
       a register, meter or counter role, followed by a commit that makes it a
       way, looked able to enable an access.
     - medium
     - The plan states each copy's rule. Every enable and write enable needs
       the unit's command copy or a client, and a command is acknowledged
       without access by the same ``em_cmd_go`` that clears the copy.
     - ``rmw_cmd_rerole``, ``a_port_cmd`` and ``a_port_index`` of
       ``kmap_em_mu_sva``, ``a_men_source`` and ``a_wen_cmd`` of
       ``kmap_em_sva``.
   * - P7
     - The plan said a header that does not run a stateful operation leaves
       the operand B select still, but the held one-hot pick kept selecting a
       container of the changing vector.
     - low
     - The cycle-8 picks are gated by the issue flag.
     - ``a_pick_quiet`` of ``kmap_sfu_alu_sva``.
   * - E1
     - Every queued frame came back for the egress pass. At the ports' worst
       case of 41.7 million 64-byte frames a second the slots would have had
       to carry 83 million headers a second against 48 million, and at equal
       weights the ingress input got 24 million slots a second, so the
       ingress buffer lost 42% of the frames.
     - high
     - The ingress program marks the frames that need an egress pass with the
       descriptor's ``egr`` flag, and only those come back. The arbitration
       weights reset to 7 ingress and 1 egress grants, and a mixed-load
       target at the ports' worst case was added.
     - ``egr_mixed``: ingress offered at 41.7 million headers a second with
       one in eight marked, every marked header returned on the egress
       input, 20,000 ingress headers at weights 7 and 1, every header of both
       passes checked against the model and the backlog of each input
       bounded.
   * - E2
     - A commit under traffic moved the bridged metadata from bits
       ``[11:0]`` to ``[27:16]`` of its container. Frames queued in the
       traffic manager had passed ingress under the old program, and their
       egress headers ran the new one and read the wrong bits.
     - medium
     - The egress input returns the epoch bit of the ingress pass, and
       metadata byte 23 carries it to the program. The interface
       specification requires a commit that changes the bridge layout to
       keep the old layout readable or to drop such frames by their epoch.
     - ``egr_commit``: a commit under mixed traffic that changes the bridge
       layout, with egress headers of the old epoch arriving after the flip,
       checked against the model. The rule itself is stated in the interface
       specification (Rules for the traffic manager) and is not a test.
   * - E3
     - A port paused by flow control, or behind a closed transmission gate,
       lowered ``m_axis_tready`` for its egress-pass headers, and the global
       hold stopped the ingress pass of every port for the length of the
       pause.
     - medium
     - The interface specification gives the traffic manager a rule for each
       pass. It drops an ingress-pass header it cannot buffer, and dequeues a
       frame for the egress pass only against transmit credit that covers the
       pipeline latency and the output buffer, so an egress-pass header is
       always taken.
     - The rule is stated in the interface specification (Rules for the
       traffic manager). ``egr_hold`` runs output hold with mixed traffic of
       both passes and checks every header against the model.
   * - E4
     - An egress-only source that raised ``tvalid`` one cycle after each
       handshake. In the odd cycle neither input was waiting, the grant fell
       back to ingress, and the egress input got one header every four
       cycles.
     - medium
     - With neither input waiting, the grant stays with the input that took
       the last accepted first beat (ingress after reset).
     - ``egr_throughput``: egress-only traffic at one header every two
       cycles from an eager source and from one that raises ``tvalid`` a
       cycle after each handshake, and the same for ingress-only traffic.
   * - E5
     - The saturation target said that no slot is empty while an input
       waits, but the pacing slot after a long header and the slot withheld
       for an ordered operation are empty by design, so the test would have
       failed or been rewritten from its results.
     - low
     - The target excepts the slots that are closed for one of the existing
       reasons, and a closed slot uses no grant.
     - ``egr_saturate``: both inputs saturated, with long headers and counter
       reads, checking that the shares equal the weights exactly over every
       full round and that no other slot is empty.
   * - S1
     - The plan defined the hashes only for a header that applies the exact
       table, and zero otherwise. A stage with only its ternary table applied,
       whose actions count per flow with the hash as the counter index, then
       put every flow on counter 0, so a program without groups changed its
       behaviour.
     - high
     - The hashes stay defined for every header that the stage runs, as
       built, and the sequencer bit that would have limited them was
       dropped.
     - Every existing top-level test passes unchanged. ``sel_basic`` selects
       a ternary group on the stage's own hash with the exact table not
       applied, checked against the model.
   * - S2
     - The plan read the hashes as operands of kind 2 with ``b`` of 2 or 3.
       Kind 2 already reads constant ``b[0]`` for every ``b``, so an existing
       instruction with ``b`` of 3 would have changed from constant 1 to
       hash 1.
     - medium
     - A new action control bit, ``hash_op``, enables hash operands. Without
       it, kind 2 keeps its meaning for every ``b``.
     - ``alu_hashop``: random instructions with kind 2 and every ``b``, with
       and without ``hash_op``, against the model.
   * - S3
     - The plan's example placed a per-flow exact table and ternary route
       groups in one stage. A stage runs one action per header, so the
       established flows hit their flow entry and never read a bucket, or
       the flow table's stateful actions never ran.
     - medium
     - The example was removed. A group selects on its own stage's hash only
       as a ternary group in a stage whose exact table is not applied.
       Otherwise an earlier stage writes the flow hash into a container and
       the group sits in a later stage.
     - ``zonal_lag``: the zonal program with the two 10 Gb/s ports
       aggregated, the flow hash written to a container by the firewall
       stage and the group in a later stage, on scapy-built frames of many
       flows, decoded by tshark.
   * - S4
     - Carrying both hashes to the operand select for every header that
       applies its exact table loaded about 256 new flops per header in every
       active stage of the zonal program, which uses no group.
     - low
     - The hash carriage past stage cycle 5 loads only for an action whose
       controls set ``hash_op``.
     - The clock gate counts of ``zonal_load10`` and ``zonal_load100`` are
       unchanged, and a bound assertion checks that the carriage loads only
       for such actions.
   * - S5
     - The plan named a new field of ``SEQ_IDX`` for the bucket container,
       but that register has no free field wide enough for a container
       number.
     - low
     - A new sequencer register, ``SEQ_SEL``, one copy per pass, holds the
       bucket container.
     - ``regs``: ``SEQ_SEL`` written and read in both passes and both views.
