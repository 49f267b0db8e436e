Test plan
=========

Every feature of the interface specification is exercised by self-checking
tests and shown to have happened by cover points, except the cases listed
in Known issues. The top-level tests are the
``+test=`` names of the testbench (listed in ``dv/tests.mk``) and compare every
output header, descriptor and register read with the C reference model. Every
top-level run on an RTL build starts with every flop and memory bit at a
random value drawn from its seed (``+verilator+rand+reset+2``), so a flop that
is neither reset nor written before use shows up as a mismatch. The unit tests
run one unit against its own model or an independent computation.

Cover points are SystemVerilog ``cover property`` statements in modules under
``dv/sva/cov``, bound to the ports and internal signals of the design by
``dv/sva/cov/kmap_cov_bind.sv``. A point is named by its coverage module and
label (``kmap_seq_cov.c_tern_beats_exact``). It counts as hit when any instance
of the module hits it in any run, so a point of a stage is hit by any stage.
Signals that hold for a whole slot are sampled in the cycle of their stage
cycle suffix.

Coverage
--------

``make coverage`` merges the coverage files of the runs of ``make test`` on
the two-stage build and of the unit tests, and reports, per file of ``rtl/``, the line and branch points that Verilator
places (one per block and one per arm of each ``if`` and ``case``) and the
cover points. Points of the testbench and checkers are switched off in
``dv/coverage/coverage.vlt``. The target is 90% of the line and branch points
of ``rtl/`` taken together, after the exclusions of
``dv/coverage/exclusions.txt``, and every cover point hit. A miss fails the
target unless it is listed in ``dv/coverage/known_misses.txt`` and explained in
the known issues.

The eight-stage build, which runs the tests of the zonal program and of the
targets, is made of hierarchical blocks and has no coverage, because
Verilator's coverage write crashes in such a model. On the results of ``make
test`` at commit 85300d6, the two-stage and unit runs reached every line,
branch and cover point that the eight-stage runs reached. In that build the testbench reads
the stage's memory enables and command placement from a probe bound inside
the stage, and each slot register copy inside a block stores its value at the
clock edge for a comparison with the top's reference at the falling edge, in
place of the hierarchical references of the flat build.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - feature
     - tests
     - cover points
   * - parser
     - ``smoke``, ``zonal``, ``gap``, ``random``, ``prs_unit``
     - ``kmap_prs_cov``: ``c_two_beats``, ``c_drop_runt``, ``c_drop_depth``,
       ``c_drop_nomatch``, ``c_drop_gap``
   * - key crossbar and hashes
     - ``xkey128``, ``zonal``, ``cuckoo``
     - ``kmap_kx_cov.c_poly_other``
   * - exact tables and cuckoo moves
     - ``cuckoo``, ``xkey128``, ``throughput``, ``throughput_all``
     - ``kmap_em_cov``: ``c_hit_way0`` to ``c_hit_way3``,
       ``c_write_beside_lookup``, ``c_client_beside_lookup``;
       ``kmap_csr_cov.c_cmd_mem_write``
   * - ternary tables
     - ``tern_torn``, ``tern_modes``, ``tern_prio``, ``throughput_all``,
       ``tcam_unit``
     - ``kmap_tcam_cov``: ``c_hit_single``, ``c_hit_chained``,
       ``c_write_beside_lookup``; ``kmap_csr_cov.c_cmd_tern``
   * - gateway and sequencing
     - ``zonal``, ``tern_prio``, ``random``, ``commit``, ``seq_jump``
     - ``kmap_seq_cov``: ``c_bypass``, ``c_ntbl_jump``, ``c_gate_skip``,
       ``c_tern_beats_exact``, ``c_exact_beats_tern``
   * - VLIW actions
     - ``alu``, ``random``, ``zonal``, ``sidefx_random``, ``seq_jump``
     - ``kmap_top_cov``: ``c_out_grow``, ``c_out_shrink``,
       ``c_out_program_drop``, ``c_out_mirror``, ``c_out_mcast``;
       ``kmap_stage_cov.c_cancel``
   * - conditional operations
     - ``alu``, ``model``
     - ``kmap_act_alu_cov``: ``c_cset_write``, ``c_cset_keep``,
       ``c_csetz_write``, ``c_csetz_keep``, ``c_ccopy_write``,
       ``c_ccopy_keep``, ``c_ccopyz_write``, ``c_ccopyz_keep``,
       ``c_opc15``; ``kmap_act_vliw_cov.c_lowest_conditional``
   * - stateful ALUs
     - ``sfu_same_cell``, ``sfu_neighbour``, ``sfu_starve``, ``sidefx_random``,
       ``sfu_default_ad``, ``rmw_unit``
     - ``kmap_rmw_cov``: ``c_near_register``, ``c_far_register``;
       ``kmap_stage_cov.c_sfu_both``
   * - meters
     - ``mtr_wrap``, ``mtr_b2b``, ``zonal``, ``mtr_unit``
     - ``kmap_stage_cov``: ``c_meter_yellow``, ``c_meter_red``;
       ``kmap_mtr_meter_cov``: ``c_stamp_behind``, ``c_long_idle``,
       ``c_peak_full``, ``c_full_after_wrap``, ``c_pre_red``;
       ``kmap_rmw_cov``: ``c_near_meter``, ``c_far_meter``
   * - counters
     - ``cnt_clear``, ``mtr_b2b``, ``zonal``, ``mtr_unit``
     - ``kmap_rmw_cov``: ``c_near_counter``, ``c_far_counter``;
       ``kmap_csr_cov.c_cmd_count_read``
   * - ordered commands
     - ``sfu_same_cell``, ``sfu_starve``, ``cnt_clear``, ``tern_torn``,
       ``rmw_memcmd``, ``rmw_raw_near``, ``rmw_unit``
     - ``kmap_rmw_cov``: ``c_cmd_forwarded``, ``c_cmd_bubble``;
       ``kmap_prs_cov.c_bubble_traffic``; ``kmap_csr_cov``:
       ``c_cmd_reg_read``, ``c_cmd_meter_write``, ``c_cmd_refused``
   * - operations within two slots of a raw write
     - ``rmw_raw_near``, ``model``
     - ``kmap_csr_cov.c_cmd_raw_write``, ``kmap_rmw_cov.c_hdr_near_cmd``
   * - commit and epochs
     - ``commit``, ``errors``, ``zonal_load10``, ``zonal_load100``,
       ``rmw_rerole``, ``rmw_cmd_rerole``
     - ``kmap_prs_cov``: ``c_flip_between``, ``c_flip_roles``;
       ``kmap_csr_cov``: ``c_commit_waits_cmd``, ``c_commit_waits_copy``,
       ``c_commit_held``, ``c_commit_refused``
   * - deparser
     - ``zonal``, ``frames_check``, ``alu``, ``random``
     - ``kmap_dep_obuf_cov.c_out_three_beats``; ``kmap_top_cov``:
       ``c_out_drop``, ``c_out_oversize``
   * - deparser copy of the field map and header lengths
     - every test of the two-stage build, in which ``kmap_fmap_copy_sva``
       compares both banks of the copy with the parser's in every cycle
     - 
   * - errors and SECDED
     - ``errors``, ``err_pair``, ``sfu_dbe``, ``rmw_dbe``, ``sbe_stateful``,
       ``secded``
     - ``kmap_stage_cov``: ``c_dbe_way``, ``c_dbe_action_data``,
       ``c_dbe_instruction``, ``c_dbe_register``, ``c_dbe_meter``,
       ``c_dbe_counter``, ``c_dbe_cmd_read``, ``c_sbe_way_or_data``,
       ``c_sbe_stateful``, ``c_pkt_dbe_stateful``, ``c_pkt_dbe_meter``;
       ``kmap_seq_cov.c_dbe_tern_decides``; ``kmap_top_cov``:
       ``c_out_error``, ``c_irq``
   * - clock gating and activity counters
     - ``zonal_load10``, ``zonal_load100``, ``pwr_idle``, ``pwr_unit``,
       ``commit``
     - ``kmap_stage_cov.c_gated_pass``, ``kmap_seq_cov.c_bypass``
   * - reset and sweep
     - ``reset``, ``reset_first``, ``random``
     - ``kmap_top_cov``: ``c_reset_traffic``, ``c_reset_access``;
       ``kmap_csr_cov.c_cmd_after_sweep``
   * - control port registers, order of a write and a read
     - ``regs``, ``axil_both``
     - ``kmap_top_cov``: ``c_axil_both``, ``c_axil_write_first``,
       ``c_axil_read_first``
   * - register bits outside the listed fields read as zero
     - ``reg_fields``
     - 
   * - control accesses waiting on owed responses
     - ``axil_owed``
     - ``kmap_top_cov``: ``c_axil_write_owed``, ``c_axil_read_owed``,
       ``c_axil_write_freed``, ``c_axil_read_freed``
   * - flow control
     - ``gap``, ``latency``, ``throughput``, ``throughput_all``, ``random``,
       ``sparse``
     - ``kmap_top_cov.c_out_stall``, ``kmap_dep_obuf_cov.c_hold``,
       ``kmap_stage_cov.c_held_slot``
   * - egress input and arbitration
     - ``egr_regs``, ``egr_throughput``, ``egr_saturate``,
       ``egr_arb_write``, ``egr_gap``, ``egr_reset``, ``egr_hold``,
       ``egr_mixed``, ``sparse``
     - ``kmap_arb_cov``: ``c_grant_only_ingress``, ``c_grant_only_egress``,
       ``c_grant_idle_ingress``, ``c_grant_idle_egress``,
       ``c_grant_both_stay``, ``c_grant_both_switch``, ``c_grant_untaken``,
       ``c_weight_ingress_zero``, ``c_weight_egress_zero``,
       ``c_weight_ingress_max``, ``c_weight_egress_max``
   * - per-pass program, shared stages and bridge
     - ``zonal_egr``, ``frames_check``, ``egr_mixed``, ``egr_shared``,
       ``egr_commit``
     - ``kmap_pass_cov``: ``c_bypass_ingress``, ``c_bypass_egress``,
       ``c_jump_ingress``, ``c_jump_egress``, ``c_active_ingress``,
       ``c_active_egress``, ``c_skip_ingress``, ``c_skip_egress``
   * - selector groups
     - ``sel_basic``, ``sel_regs``, ``sel_member``, ``sel_resize``,
       ``sel_throughput``, ``model``, ``zonal_lag``, ``frames_check``
     - ``kmap_sel_cov``: ``c_sel_one_bucket``, ``c_sel_code_above_max``,
       ``c_sel_unaligned``, ``c_sel_other_bucket``, ``c_sel_tern_hash``,
       ``c_sel_exact_cont``, ``c_sel_bucket_counter``, ``c_sel_no_ad``;
       ``kmap_stage_cov.c_dbe_action_data``
   * - hash operands
     - ``alu_hashop``, ``sel_basic``, ``model``, ``zonal_lag``
     - ``kmap_sel_cov``: ``c_hash_op_hit``, ``c_hash_op_default``

Test lengths
------------

A test sends no more headers than its checks need. ``throughput_all`` sends
the 20,000 back-to-back headers of the first target. ``throughput`` applies
the exact table alone and sends 2,000 headers, during which about 250 entry
writes (some 31 in each stage) are placed, and checks the same acceptance,
latency and write timing. Both read back every entry word written during the
run once the traffic has drained, and compare it with the word placed.
``zonal_load10`` and ``zonal_load100`` send each of
the 417 frames of ``dv/tests/cases/zonal_in.pcap`` once, so that the gating
and activity counter checks see every frame of the zonal program's mix at
each load (``+zonal_headers`` sets another count). ``sel_throughput`` sends
6,000 headers and ``sel_member`` about 1,200. ``sel_resize`` sends one header
every two cycles for as long as its ten group moves take to write, about
22,800 headers, because the new buckets of each move are written one command
at a time. These counts are those of
``make build/test/<test>.result`` and ``make build/test2/<test>.result``.

Cycle rules
-----------

The bus monitor ranks every control access by the cycle in which the rules of
the interface specification (Registers) serve it, and a read must return the
value of the writes ranked before it. A response stops counting as owed in the
cycle of its handshake, as an access counts as arrived in the cycle of its
own, so an access that waits for the limit is served in that cycle unless an
access of the other kind is. ``axil_owed`` holds the write or the read
responses, presents a fifth and a sixth access, and places a read or a write
of the waiting access's register in one of the four cycles from the cycle
before a response handshake to two cycles after it. It checks every response
in order, that no more than one access of a kind waits, and that the
placements in the cycle before the handshake, in it and in the cycle after it
were reached.

The testbench gives the reference model the slot of every header and ordered
command, so that an operation within two slots of a raw write of its word
works on the written data bits unchecked (interface specification, Indirect
table access). ``rmw_raw_near`` writes register, meter and counter words raw
under traffic, with consistent check bits, one or two flipped data bits or a
flipped check bit, and follows half of the writes with a command on the same
word as soon as the port takes one. It reports the slots between each raw
write and the first header on its word, and fails unless every client met a
header one slot and two slots after a raw write and each kind of inconsistent
word met a header within two slots. In the two-stage run the command that
follows came 8 to 22 slots after its raw write, because the port takes one
command at a time, so a command within two slots of a raw write is checked
only by the model's own test (``model``).

Default action data and re-roled units
--------------------------------------

``sfu_default_ad`` runs both stateful ALUs of stage 0 on one fixed cell each,
with operand B taken from action data word ``adw`` (0 to 3, one program per
word), and the meter and counter 0 in the same actions. For each ``adw`` it
first sends headers that all run the default action, half of them after a
miss and half applying no table, and then hits with action data from memory,
a hit without ``ad_en``, misses and headers applying no table back to back.
The cells are compared after each burst with the model and with the sum of
the operands that the interface specification (Action resolution, Stateful
ALUs) gives. No meter or counter operand comes from action data, so the meter
and counter only show that the default action runs them.

``rmw_cmd_rerole`` sends memory unit commands of every operation to a register
unit and a counter unit of stage 0, and posts a last read or write to the
register unit 0, 3 or 60 slots before a commit that makes it way 2 and the
counter unit a second action data unit. It checks the five empty slots at the
flip, the command status and zero read data, reads back the words the
commands addressed, then writes way 2 entries and their action data under
traffic that looks them up, reads every written word back and commits back.
Every header, enable and cell is compared with the model.

Next-table jumps and program drops
----------------------------------

``seq_jump`` runs on the two-stage build. Stage 0 looks up byte ``B0`` of the
header in its exact table behind a gateway, and its actions set the next-table
number to 0, 1 or 2, or set the drop bit of the flags container with next
table 2. A miss runs the default action with next table 15, and a header that
fails the gateway skips to table 2. Stage 1 applies no table, and its default
action marks ``W2`` and ORs ``B3`` into the flags container. The flags container
is enabled and the reason container is not, so every program drop carries
``PROGRAM``. Two more bursts start every header at table 1 and then at table 2
(``PRS_START.first``). Every header is compared with the model, and the test
fails unless some header leaves with ``PROGRAM``.

Lower bounds
------------

A test whose checks compare what comes out also requires that enough of it
came. ``cuckoo`` checks at least the 1,600 frames of its explicit moves,
``xkey128`` at least 100 headers with an installed 128-bit key and 10 with a
changed one, and ``tern_modes`` requires instructions 1, 3, 4, 5 and 6 in
chained mode and instruction 3 in 128-entry mode. Entry 3 covers entry 10
(instruction 2) and entry 4 covers entry 69 (instruction 7), and in 128-entry
mode the empty low half of entry 1 matches every key, so no header of
``tern_modes`` reaches the high halves as entries 64 to 127. Every commit of
``commit`` must show a header of the new epoch. A commit written while no
indirect command is open (none accepted since a ``STATUS`` read showed
``cmd_busy`` clear) fails the test when a header accepted four or more cycles
after the commit write has left in the old epoch by the time ``commit_busy``
clears.

Bypass by a commit under traffic
--------------------------------

``commit`` sends a stage to bypass with a commit under full traffic (stage 3,
or the last stage of a smaller build). After the flip it pauses the traffic,
drains, clears that stage's activity counters, sends 200 headers and drains
again. ``PWR_SLOTS`` must read 200, and the open counts of banks 1 to 4 and 6
(match, ternary key, action, stateful and instruction memory) must read zero.

Activity counter gates
----------------------

``pwr_unit`` compares, in every cycle, the gated clock of each activity
counter and of the event and clear registers of three ``kmap_pwr`` copies
with the gates that its model opens: a counter's gate for a clear or a
registered event below the top, and the event gate for a new event, clear or
open bank 7 and in the cycle after one. It also compares their pulse totals.
``zonal_load10`` and ``zonal_load100`` count the open cycles
of every counter gate of every stage from the observed gate enables, from
eight cycles after the counters are cleared to the start of the read-back. A
counter that steps by one (``PWR_SLOTS``, ``PWR_XLOOK``, ``PWR_TLOOK``,
``PWR_OPEN[0]`` to ``[4]`` and ``[6]``) must have opened its gate in exactly
as many cycles as it reads, and ``PWR_RMW`` and ``PWR_MEMEN`` in no more.
``PWR_OPEN[5]`` and ``[7]`` are not compared, because the read-back itself
opens bank 5. The gate-level build observes no gates and prints no gate
table.

Reset release
-------------

``reset_first`` holds a read, a write address and write data on the control
port, and two headers on the input, while ``rst_n`` rises at a falling edge.
The read must be taken in the first cycle after the reset ends (three cycles
after the release), the write address and data no earlier, the write must be
answered ``OKAY`` and the written ``STAGING0`` read back. The top checker's
``a_rst_release`` requires ``awready``, ``wready`` and ``arready`` low at the
first two rising edges with ``rst_n`` high.

Zonal program against the generator
-----------------------------------

On a build of five stages or more, ``zonal`` compares every output descriptor
with the line of ``dv/tests/cases/zonal_expected.txt`` for its frame and every
forwarded frame with ``dv/tests/cases/zonal_expected.pcap``, both written by
``gen_frames.py`` independently of the model. The test fails when either file
is not given or cannot be read, when it ends early or holds frames left over,
and unless both counts of compared frames equal the outputs (forwarded outputs
for the pcap), which it prints. With fewer stages, or with frames built in the
testbench, it prints that the generator's files are not compared.

Egress pass
-----------

The egress pass is checked by the tests below. Every one of them runs the
reference model on the headers of both inputs in their one acceptance order,
so every output header and descriptor of either pass, every memory enable and
every control read is compared as in the other top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus and checks
   * - ``egr_regs``
     - ``REG_PASS``, ``REG_ARB``, ``REG_PKT_EGR`` and ``REG_VERSION``, and the
       two pass copies of every per-pass program register in both views
   * - ``egr_throughput``
     - egress-only traffic at one header every two cycles, from a source that
       presents each header at once and from one that raises ``tvalid`` a
       cycle after each handshake, and the same for ingress-only traffic
   * - ``egr_saturate``
     - both inputs saturated, shares of accepted slots equal to the weights
       over every full round, and no empty slot but an untaken grant or a
       slot withheld for one of the existing reasons
   * - ``egr_arb_write``
     - both inputs saturated with one-beat headers at the weights 9 and 1,
       ``ARB`` written when the ingress input has taken each of 1 to 8
       grants in a row, lowering its weight to 2 and raising it again, then
       the egress weight lowered from 15 to 3 after 1, 4, 7, 10 and 13
       egress grants in a row and raised again, zero weights, a write of the
       same value and a change of both weights. A grant decided between the
       write's address handshake and its response may follow the old or the
       new weights, and every other grant must follow the weights of its
       own cycle. The test fails unless some decision in a write could go
       either way
   * - ``egr_gap``
     - a missing second beat and late-beat discard on each input
   * - ``egr_reset``
     - reset under mixed traffic, both ``tready`` low until the sweep ends
   * - ``egr_hold``
     - output hold with mixed traffic
   * - ``sparse``
     - 4,000 headers on both inputs in one-beat, two-beat and 128-byte
       windows, each after its own idle gap of 0, 1 to 3, 4 to 40 or 200 to
       400 cycles, and bursts of 8 to 32 back-to-back headers on one input or
       both. The run begins with pairs of headers into a drained pipeline,
       the second 0 to 24 idle cycles after the first, on the same input or
       the other. Every 150 headers the pipeline drains, and one header, two
       on one input or one on each follow. One two-beat header in twelve, or
       one in three in the phases with backpressure, has its second beat 1
       to 4 cycles late (half of them 1 cycle). It must leave as ``GAP``
       unless every cycle of the delay was held, and the test fails unless
       both outcomes occur. Each phase between drains has ``m_axis_tready`` high,
       low in stretches of 1 to 30 cycles (one in eight of 31 to 300) from a
       random cycle or one in which a header moves, or high at random in 10%
       to 60% of cycles. The headers of the ready phases have their latency
       checked exactly. Counters are read between headers
   * - ``egr_mixed``
     - the mixed load of the architecture's egress pass targets, below
   * - ``egr_shared``
     - one register cell and one counter used by both passes, below
   * - ``egr_commit``
     - commits that move a table between the passes and change the bridge
       layout, below
   * - ``zonal_egr``
     - the zonal program with its egress part, against the generator, below

``egr_mixed`` runs on the two-stage build with the flat 112-byte header of
the feature tests, whose containers are all emitted. Stage 0 of the ingress
pass marks a header for the egress pass when bits 2 to 0 of container ``B0``
are zero, and the testbench makes exactly one header of every eight consecutive
ingress headers so, at a random place in the eight. The marked header copies
``W1`` into the bridge container, and an unmarked header skips
stage 1 by its next-table number. Every egress header starts at table 1, past
an egress stage 0 that is not bypassed, and stage 1 of the egress pass
rewrites a container by egress port in its ternary table and counts each
port. The 20,000
ingress headers are offered at the ports' worst case of 41.7 million a second
in the 48 million slots: header ``k`` is offered in slot
``floor(48k/41.7) + j``, with ``j`` drawn from 0 to ``J = 8``, and never before
the header ahead of it. Every output with the ``egr`` flag is returned on the
egress input from 0 to 128 cycles after it leaves, with its bridge value, its
ingress port and epoch, and random queue, depth and delay fields. The weights
are 7 and 1, and the test fails unless every marked header came back and left
again.

The backlog of an input is the number of its headers whose offer slot has
passed and which it has not yet accepted, and the test checks it in every
cycle. No slot of this program closes for pacing, commit or ordered commands,
so while the ingress input waits it loses at most one slot in each round of
eight to the egress input, and takes at least ``L - ceil(L/8) - 1`` of any
``L`` consecutive slots. At most ``ceil((L + J) x 41.7/48) + 1`` ingress
headers are offered in ``L`` slots, so the ingress backlog stays at or below
``ceil(J x 41.7/48) + 4`` plus the header being presented, which is 12. The
egress input receives at most one header for every eight ingress headers
accepted in any ``L + 64`` slots (the spread of the return delay), plus two
for the random place in the eight. At most ``41.7/48 x (L + 64) + 7 + 12``
ingress headers are accepted in that time, and the egress input takes at
least ``floor(L/8) - 1`` of ``L`` slots while it waits, so its backlog stays
at or below ``(41.7/48 x 64 + 19)/8 + 4`` plus the header being presented,
which is 15. The test reports the largest backlog of each input. In ``make
build/test2/egr_mixed.result`` at commits 994698f and f42c263, the 20,000 ingress
headers took 46,229 cycles and the
largest backlogs were 9 ingress and 7 egress headers.

``egr_mixed`` then saturates both inputs at the weights 15 and 0, 0 and 15,
and 7 and 1 in turn. While both inputs hold queued headers, every run of
first beats from one input, except the first, must have the length of that
input's weight, a weight of 0 counting as 1.

``egr_shared`` runs on the two-stage build. Stateful ALU 0 of stage 0 and its
counter 0 are used by the default action of both passes on index zero, the
ingress pass adding one to the cell and the egress pass XORing a constant
into it, so that the final value depends on the order of the headers. The gateway of
egress stage 1 skips half of the egress headers. Bursts
of interleaved ingress and egress headers, back to back and with gaps, run
while the control plane reads the cell and the counter between them. Every
read is compared with the model, and at the end the cell and the counter are
read and compared with the model and with the totals the test counts itself.

``egr_commit`` runs on the two-stage build under mixed traffic. The first
commit moves the exact table of stage 1 from the ingress pass to the egress
pass: the sequencer program of both passes changes and the table's entries
stay. The second commit moves the bridge value from bits 11 to 0 to bits 27
to 16. The testbench holds back the egress headers that return from ingress
headers of the old epoch and presents them after the flip, and the new egress
program reads the old layout for a header whose ingress epoch bit is the old
epoch, as the interface specification requires. The test fails unless headers
of both passes ran in each epoch and old-epoch egress headers arrived after
the flip.

``zonal_egr`` runs on the eight-stage build. The zonal program keeps its
ingress stages and adds stage 5 of the ingress pass, whose gateway marks a
forwarded header whose portmap holds port 2, 4, 5, 8 or 9 and copies its IPv4
source address into the bridge. The egress pass uses stages 5 to 7, which the
ingress pass leaves free or bypasses: stage 5 pushes a tag on untagged
headers (exact table on the egress port) and rewrites or pops the tag of
tagged ones (ternary table), stage 6 drops a header that waited past 500 us,
returns to its own ingress port, or leaves the inside zone 10.1.0.0/16 on the
outside port, and stage 7 counts the forwarded headers of each egress port.
``gen_frames.py`` writes the egress frames with their ``tuser`` fields
(``zonal_egr_in.pcap`` and ``.txt``), the descriptors and frames it expects
(``zonal_egr_expected.txt`` and ``.pcap``), the mark and bridge of each
ingress output (``zonal_egr_mark.txt``) and the port counters
(``zonal_egr_state.txt``), computed with scapy independently of the model.
The egress frames are the marked outputs of the ingress frames, each on up to
two of its marked ports, and frames built to reach every egress rule on every
port. Both streams run at once. ``frames_check`` decodes the egress output
with tshark as it does the ingress output, checksums included.

Zonal link aggregation
----------------------

``zonal_lag`` runs on the eight-stage build. Its program is the zonal
program with ports 8 and 9, the two 10 Gb/s ports, aggregated into one port.
Every action of the firewall stage (stage 3), its default action included,
sets ``hash_op`` and writes hash ``h1`` of the stage's exact key, the ordered
5-tuple of the flow, into ``H19`` (operand kind 2 with ``b`` 3). The default
action of stage 4 keeps the portmap without bits 8 and 9 in ``H20``. Stage 5
skips a header that carries a program drop, and its one ternary entry matches
any portmap that names both ports. That entry is a group of 64 buckets at
action data word 128, with ``sel_k`` 6, ``sel_src`` 3 and ``SEQ_SEL.cont``
naming ``H19``. Its instruction ORs the member port bit of the bucket into
``H20`` and writes the result to the portmap ``H12``, and it counts each
bucket at counter 64 plus the bucket number. Ports 8 and 9 own 32 buckets
each, in an order that the generator draws.

``gen_frames.py`` writes the stream (``zonal_lag_in.pcap`` and ``.txt``): the
417 zonal frames with 256 flows of one to four frames inserted, each flow in
its own order and the policed burst kept together. The flows come from the
inside ports 0 to 7 and are bridged to the MAC address of the aggregated
port, routed to 172.16.0.5 behind it, or flooded, and 40% of their TCP flows
open with a SYN that the firewall's open rule counts. For every frame the
generator computes the outcome of the zonal program, then, for a forwarded
frame whose portmap names both ports, the CRC of the firewall's exact key as
the interface specification defines it, the bucket and the member. It writes
the descriptor fields with the bucket and a flow number
(``zonal_lag_expected.txt``), the forwarded frames
(``zonal_lag_expected.pcap``), the counters, cells and meters of the zonal
program with the 64 bucket counters (``zonal_lag_state.txt``), and the bucket
table (``zonal_lag_tables.svh``), independently of the model.

Every header is compared with the model, and every descriptor and forwarded
frame with the generator, and the counters, cells and meters are read back and
compared with both. A header that selects must leave on one member, the
member of its bucket, every flow must keep one member, the bucket counters of
each member must add up to the headers that left on it, and each member must
carry at least a third of the flows. The test prints the split of flows and
frames. ``frames_check`` decodes the output with tshark as it does the zonal
output, checksums included. On a build of fewer than six stages the test
compares with the model only.

Errors and the error log
------------------------

``errors`` plants errors in the words that stage 1 of the zonal program reads
for two flows. A corrected word must leave the entry's portmap and queue with
no error flag, count once per header and word in ``ERR_SBE``, set
``IRQ_STATUS.sbe`` and leave ``ERR_LOG`` clear. This is checked for one
flipped bit in the key's own way word, and for one flipped bit each in the
flow's action data word and instruction, which together count two per header.
An uncorrectable way word must give the miss portmap 0x03FF with the error
flag, whatever the other ways hold, count once per header in ``ERR_DBE`` and
be named in ``ERR_LOG``. This is checked for the key's own way word, for
another way's word at the key's index there with the key's word clean, and for
the lower of two valid copies of the key, as in the middle of a move, after
headers have hit the two clean copies.

``rmw_dbe`` ends with one header whose action data, register and counter
words all hold a double-bit error, sent with the error log cleared. The three
reads are three lookups found in one cycle of one stage, so ``ERR_DBE`` must
rise by three and ``ERR_LOG`` must name the action data word (the lowest
memory) with the overflow bit set, as the interface specification (Errors and
interrupt) gives for a second lookup counted in the same cycle. The model's
own test (``model``) runs the same case with the action data and counter
words of one hit.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - point
     - case
   * - ``kmap_prs_cov.c_two_beats``
     - a header of two input beats is accepted
   * - ``kmap_prs_cov.c_drop_runt``, ``c_drop_depth``, ``c_drop_nomatch``,
       ``c_drop_gap``
     - the parser drops a header for each of its reasons
   * - ``kmap_prs_cov.c_flip_between``
     - a commit flips the epoch within eight cycles after one header and
       sixteen before the next
   * - ``kmap_prs_cov.c_flip_roles``
     - a commit changes memory unit roles, so the input leaves empty slots
   * - ``kmap_prs_cov.c_bubble_traffic``
     - an ordered command takes an empty slot while headers are offered
   * - ``kmap_kx_cov.c_poly_other``
     - a hash unit uses a polynomial other than CRC-32
   * - ``kmap_em_cov.c_hit_way0`` to ``c_hit_way3``
     - a header hits in each cuckoo way
   * - ``kmap_em_cov.c_write_beside_lookup``
     - an entry write takes the spare cycle of a slot whose header looks up
   * - ``kmap_em_cov.c_client_beside_lookup``
     - a stateful, meter or counter access runs in the cycle of a lookup
   * - ``kmap_tcam_cov.c_hit_single``, ``c_hit_chained``
     - a ternary hit in 80-bit and in chained 160-bit mode
   * - ``kmap_tcam_cov.c_write_beside_lookup``
     - a ternary entry write while a lookup is in flight
   * - ``kmap_seq_cov.c_bypass``
     - a live header passes a bypassed stage
   * - ``kmap_seq_cov.c_ntbl_jump``
     - a header passes a stage that its next-table number skips
   * - ``kmap_seq_cov.c_gate_skip``
     - a false gateway skips the stage's tables
   * - ``kmap_seq_cov.c_tern_beats_exact``, ``c_exact_beats_tern``
     - both tables hit and each wins by priority
   * - ``kmap_seq_cov.c_dbe_tern_decides``
     - a way with a double-bit error leaves a ternary hit to decide
   * - ``kmap_rmw_cov.c_near_*``, ``c_far_*`` (register, meter, counter)
     - a header's read-modify-write forwards from the previous slot, or from
       the slot before it
   * - ``kmap_rmw_cov.c_cmd_forwarded``
     - a control-plane access to a word that a header has just written
   * - ``kmap_rmw_cov.c_cmd_bubble``
     - a waiting command asks the input for an empty slot
   * - ``kmap_rmw_cov.c_hdr_near_cmd``
     - a header takes a forwarded word one or two slots after a command
       used the same unit
   * - ``kmap_stage_cov.c_dbe_*``
     - a double-bit error in a way word, action data word, instruction word,
       register, meter and counter word, and in a control-plane read
   * - ``kmap_stage_cov.c_sbe_way_or_data``, ``c_sbe_stateful``
     - a corrected error in a lookup and in a read-modify-write word
   * - ``kmap_stage_cov.c_pkt_dbe_stateful``, ``c_pkt_dbe_meter``
     - a header's stateful or meter operation meets a double-bit error
   * - ``kmap_stage_cov.c_sfu_both``
     - both stateful ALUs return a result for one header
   * - ``kmap_stage_cov.c_meter_yellow``, ``c_meter_red``
     - meter colors
   * - ``kmap_stage_cov.c_cancel``
     - a conditional action cancels its side effects
   * - ``kmap_stage_cov.c_gated_pass``
     - a header passes while the key, ternary key and ALU banks are closed
   * - ``kmap_stage_cov.c_held_slot``
     - a stage is held with a header in it
   * - ``kmap_mtr_meter_cov.c_stamp_behind``, ``c_long_idle``
     - a timestamp behind the meter's time, and an idle time past the
       product range
   * - ``kmap_mtr_meter_cov.c_peak_full``, ``c_full_after_wrap``
     - the peak bucket at its cap, and at its cap after either of the above
   * - ``kmap_mtr_meter_cov.c_pre_red``
     - a header pre-colored red
   * - ``kmap_csr_cov.c_cmd_*``
     - commands to exact memory, ternary, register, meter and counter targets,
       a raw write of a register, meter or counter word, and a refused
       command
   * - ``kmap_csr_cov.c_commit_waits_cmd``, ``c_commit_waits_copy``
     - a commit waits for a command, and for the shadow copy
   * - ``kmap_csr_cov.c_commit_held``, ``c_commit_refused``
     - a commit in progress while the pipeline is held, and a refused commit
       or shadow write
   * - ``kmap_csr_cov.c_cmd_after_sweep``
     - a command within four cycles of the end of the sweep
   * - ``kmap_dep_obuf_cov.c_out_three_beats``, ``c_hold``
     - an output header of three beats, and the hold of a full output buffer
   * - ``kmap_top_cov.c_out_*``
     - descriptors with drop, oversize and program drop reasons, mirror,
       error, multicast, and a positive and negative length delta
   * - ``kmap_top_cov.c_out_stall``, ``c_axil_both``, ``c_irq``
     - output backpressure, a control write and read in one cycle, the
       interrupt
   * - ``kmap_top_cov.c_axil_write_first``, ``c_axil_read_first``
     - a control write and read ready in the same cycle, served write first
       and read first
   * - ``kmap_top_cov.c_axil_write_owed``, ``c_axil_read_owed``
     - a fifth write or read has arrived while four responses of its kind
       are owed
   * - ``kmap_top_cov.c_axil_write_freed``, ``c_axil_read_freed``
     - one of four owed responses is taken while a fifth access of its kind
       waits
   * - ``kmap_act_alu_cov.c_cset_write`` to ``c_ccopyz_keep``
     - each conditional operation, as the lowest slot naming its container,
       both writes and leaves its container unchanged
   * - ``kmap_act_alu_cov.c_opc15``
     - operation 15 is the lowest slot naming its container
   * - ``kmap_act_vliw_cov.c_lowest_conditional``
     - a default action runs an instruction whose lowest slot naming a
       container is a conditional operation and a later slot names the same
       container. Whether the conditional operation writes is not seen there,
       because each ALU's ports carry only the slot that wins, so ``alu``
       counts the headers in which it writes and in which it does not
   * - ``kmap_top_cov.c_reset_traffic``, ``c_reset_access``
     - reset entered with traffic in flight, and a read or write address
       handshake in the first cycle after the reset ends inside the block
       (the third rising edge with ``rst_n`` high)
   * - ``kmap_arb_cov.c_grant_only_ingress``, ``c_grant_only_egress``
     - only one input waits in the odd cycle and takes the grant
   * - ``kmap_arb_cov.c_grant_idle_ingress``, ``c_grant_idle_egress``
     - neither input waits and the grant stays with the input of the last
       accepted header
   * - ``kmap_arb_cov.c_grant_both_stay``, ``c_grant_both_switch``
     - both inputs wait and the grant stays or passes to the other input
   * - ``kmap_arb_cov.c_grant_untaken``
     - a grant is not taken while the other input presents a header
   * - ``kmap_arb_cov.c_weight_ingress_zero``, ``c_weight_egress_zero``
     - a weight of 0 gives one grant, as a weight of 1
   * - ``kmap_arb_cov.c_weight_ingress_max``, ``c_weight_egress_max``
     - a weight of 15 gives 15 grants in a row before the other input's turn
   * - ``kmap_pass_cov.c_bypass_*``, ``c_jump_*``, ``c_active_*``,
       ``c_skip_*`` (ingress, egress)
     - a live header of each pass passes a stage bypassed for its pass, a
       stage its next-table number skips, an active stage, and a stage whose
       gateway skips the tables

Selector groups
---------------

``sel_basic`` runs two stages. Stage 0 applies only its ternary table, whose
entries are groups on hash ``h0`` or ``h1`` of flow fields that the exact key
lanes pick, and its action writes ``h1`` into W3 with ``hash_op``. Stage 1 is
an exact table of groups whose bucket number is the low byte of W3, so the
flow hash of the earlier stage picks the bucket. Every bucket word carries its
stage, unit and row in its first two bytes, which the actions copy into
emitted containers. The groups are rewritten in six phases. The first two give
every ``sel_k`` code from 0 to 15 to both tables. A third of the pointers are
multiples of ``2^k`` and the others are drawn at random, so most of them are
not. Each table also holds an entry without a bucket
source (whose ``sel_k`` is ignored), and the ternary table a group whose action
has no ``ad_en``. The third phase plants double-bit errors in buckets of the
exact groups with a raw write, and the fourth in buckets of the ternary groups
with the default action's ``hash_op`` set, so the errors of one phase are
found in one stage only and ``ERR_LOG`` has one order. After the traffic of each of these phases, one
header alone in the pipeline meets a corrupted bucket and another the
corrupted word of the entry without a bucket source, and ``ERR_LOG`` is
compared with the model after each. The last two phases take
the bucket number from container 100 (read as zero) and from an 8-bit
container. Every hit counts on its counter with index source immediate, and
misses count on counter 0 through the default action. After each phase every
counter that the phase reached, and some that it did not, is read with clear.
The count is compared with the model and with a count that the testbench
keeps itself from the hashes, groups and planted errors.

``alu_hashop`` runs random instructions in which three operands of four are
kind 2 with any ``b``, on destinations of all three widths, in six programs:
``hash_op`` clear in every action, set in every action, set at random, set at
random with stage 0 applying no table, and twice set at random in the hit
actions and clear in the default action. The last two programs are committed
one after the other, so each bank holds one of them and a hit action alone must
load the hashes. Stage 0 has double-bit errors in eight action data words in
the third and fourth programs, so that the default action and its own
``hash_op`` replace those hits.

``sel_regs`` writes ``SEQ_SEL`` and ``SEQ_DEF_CTL`` under both values of
``PASS`` and ``ACT_CTL`` words under either, and reads all of them in both
views and both passes before and after each of three commits. It checks the
bits that the interface specification stores as well as the model's value.

Selector groups under traffic
-----------------------------

``sel_member``, ``sel_resize`` and ``sel_throughput`` share one program on a
64-byte header whose every byte is a container. Even stages apply their ternary table alone and hold a group
entry that selects on the stage's own ``h0``, computed from both MAC
addresses although the exact table does not apply. The same action writes
``h1`` into ``W10`` through a hash operand. Odd stages hold an exact group
entry on the destination address that selects on ``W10`` (``SEQ_SEL``). Each
bucket word carries a tag (member, version, stage, unit and word number) that
the action writes into ``W2`` plus the stage number, and the member's port bit
into the portmap. Every entry counts per bucket, at a counter base equal to
its group's base. The testbench predicts each header's bucket in every stage
from its own CRC of the key, and a header whose tag names another bucket, or
a word never written there, fails.

A bucket or exact entry word written under traffic may be seen old or new by
a header that meets the write. The testbench writes it on the port alone and
gives it to the model just before the first header whose tag shows the new
word, or before the first header that reads it two or more cycles after the
write has surely completed (the next command accepted, or ``STATUS`` read with
``cmd_busy`` clear). Every header is then compared with the model in full, so
each one used the whole old word or the whole new one, and no header after
the first new one used the old. A header that shows the new word although it
read the word before the ``CMD`` write was accepted fails. A ternary entry
rewrite is an ordered command and goes to the model at its observed
placement, as in every other test.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - test
     - stimulus and checks
   * - ``sel_member``
     - Two-stage build, 192 flows, four members over 64 buckets in stage 0
       and 32 in stage 1. Every flow is sent once and its member in both
       stages recorded, then 24 active flows run and the per-bucket counters
       are read and cleared, each count compared with the headers the
       testbench sent to that bucket. A new member takes 16 idle buckets of
       stage 0 and 8 of stage 1, found from the counters that read zero.
       Then every bucket of member 2 is given to the other members in random
       order. Each round writes one bucket every 16 cycles while one header
       enters every two cycles, half of them from flows of the bucket being
       written. After each round every flow is sent again, and a flow must
       show another member in a stage exactly when its bucket there got
       another member, and that member. The active flows must keep their
       members through the addition. The test fails unless some header met a
       write and read the old word and some the new one
   * - ``sel_resize``
     - Two-stage build, 256 flows at one header every two cycles throughout.
       Each stage moves its group five times, writing the new buckets
       elsewhere and then rewriting the one entry (the ternary entry in
       stage 0, the exact entry in stage 1). The groups grow, shrink and move
       from 1 to 256 buckets, with a pointer that is not a multiple of its
       group size and an exponent code of 12, read as 8. For every header and
       stage the testbench finds a group in force before or after a rewrite
       whose window the header's lookup falls in, whose mapping of the
       header's hash gives the bucket and member the header shows. No slot
       may be lost
   * - ``sel_throughput``
     - Eight-stage build, 6,000 headers of 512 flows, one every two cycles,
       each hitting a group entry in every stage, with exponents 2 to 8 and a
       bucket rewrite every 16 cycles in a rotating stage. Every header is
       checked against the model and the predicted buckets, every latency
       must be 130 cycles, and no slot may be lost

.. list-table:: Selector traffic results at commit f5457fe
   :header-rows: 1

   * - make target
     - result
   * - ``make build/test2/sel_member.result``
     - pass, 1,192 headers, 41 bucket writes, 4 headers met a write and read
       the old word and 19 the new word, 97 flow stages moved by the
       addition and 74 by the removal
   * - ``make build/test2/sel_resize.result``
     - pass, 22,839 headers, 10 entry rewrites, in the rewrite windows 195
       old and 105 new ternary lookups, 35 old and 20 new exact lookups
   * - ``make build/test/sel_throughput.result``
     - pass, 6,000 headers accepted in 12,000 cycles, every latency 130
       cycles, 745 bucket writes, 94 headers met one with the old word and
       202 with the new

The eight-stage build leaves out the hash carriage checker
(``kmap_seq_sel_sva``), because Verilator refuses its reference into the
stage in every model of a hierarchical build. It runs in the two-stage build.
