Implementation results
======================

Synthesis
---------

``make synth`` synthesizes the whole ``kmap_top`` with the IHP SG13G2 cells and
times it at the slow corner (1.08 V, 125 C), before layout and with an ideal
clock, at 96 MHz. A flat synthesis of the top needs about 25 GB, so every unit
is synthesized in its own Yosys process: ``kmap_csr``, ``kmap_prs``, ``kmap_dep``,
``kmap_stage`` once for all eight stages (the stage number is an input port),
and the top's own cells (reset synchronizer, slot register and the OR of the
stages' role and bubble requests), which instantiate the units. The netlists
are joined into one netlist of the top, ``build/syn/kmap_top_netlist.v``.

One OpenSTA process on that netlist would need about 24 GB, the sum of the
units' own runs (2.4 GB for a stage), so every unit is timed alone with
``syn/kmap.sdc``, and a last OpenSTA run times the top's own cells and every
path between two units. In that run each unit is a cell whose outputs launch
at the arrival of their worst path in the unit's own run and whose inputs
capture after the delay of their worst path, so the two halves of a path
between units add up against the period. The same run checks that every path
between two units is registered at one end, with nothing but buffers and
inverters between the register and the unit's port, and ``make synth`` fails on
every pair of ports that is not.

The table is from ``make -j2 synth`` on commit 85300d6, two units at a time
on two cores of a shared machine. The stage took 43 minutes and 3.8 GB in
Yosys, the parser 73 minutes and 3.1 GB, the deparser 46 minutes and 3.2 GB,
and the control unit 46 seconds. With two units in Yosys and their ABC
processes the run held up to 8.5 GB. OpenSTA took 2.4 GB and 3 minutes for the
stage and about 2 GB and 6 minutes for the parser and for the deparser.

.. list-table::
   :header-rows: 1

   * - block
     - instances
     - cells
     - area (um2)
     - worst setup slack (ns)
   * - ``kmap_top``, whole
     - 1
     - 6,413,665
     - 122.20 M
     - +0.384
   * - ``kmap_stage``
     - 8
     - 637,492
     - 13.09 M
     - +0.555
   * - ``kmap_prs``
     - 1
     - 760,530
     - 10.99 M
     - +0.384
   * - ``kmap_dep``
     - 1
     - 537,506
     - 6.18 M
     - +1.473
   * - ``kmap_csr``
     - 1
     - 15,680
     - 0.33 M
     - +3.265
   * - paths between units and the top's own cells
     -
     - 13
     - 283
     - +3.341


A unit's slack is that of its own run, in which its ports carry the input and
output delays of ``syn/kmap.sdc``. The slack of the whole top is the worst of
the units' internal paths and of the paths between units.

The worst paths of the stage are still those of the meter arithmetic in
``kmap_mtr``. They start at the far forwarding hit ``rmw_far_c9`` of the meter's
read-modify-write pipeline, which selects the forwarded word, and end at
``meter_pfirst_c10``, ``meter_cfirst_c10``, ``meter_psecond_c10`` and
``meter_csecond_c10`` with 0.555 to 0.82 ns to spare. The 40 worst endpoints of
paths between registers of the stage are all meter registers. Outside the
meter the worst path runs from the exact match ways ``em_ways_c4`` to
``em_xext_c5`` (+1.65 ns). No path into the stateful units has less than 2.827
ns of slack, the worst being from ``prs_epoch`` into their configuration banks.
Between registers, the worst path into a stateful ALU runs from the far
forwarding hit ``rmw_far_c9`` of its read-modify-write pipeline to ``alu_x_c10``
(+3.430 ns). These figures outside the meter come from ``report_checks`` queries
on the stage netlist of ``make synth`` with ``syn/kmap.sdc``.

The meter and counter unit synthesized alone (``make synth
SYN_UNITS=kmap_mtr`` at commit 24ce004) meets the clock with 0.702 ns to
spare, on the same path from ``rmw_far_c9`` to ``meter_cfirst_c10``, in
33,469 cells and 0.51 mm2.

The worst path of the parser (+0.384 ns) starts at the epoch bit ``stp_epoch_o`` of
parse step 3 and reaches the state register of step 4 through a chain of 23
single-drive buffers, which synthesis builds for the fanout of that bit. The
worst path of the deparser (+1.473 ns) starts at the epoch bit of ``dep_md_i``,
which passes chains of 13 and four buffers, and ends at the descriptor
register ``raw_c1`` of ``kmap_dep_dsc``. Its internal paths meet the clock with
3.475 ns to spare.

The stage report lists 78 maximum slew violations before layout, all on
address pins of memory macros. The nine instruction memory macros of the
action engine (``u_act.u_imem``) see up to 2.02 ns on ``A_ADDR[0]`` to
``A_ADDR[5]``, against a limit of 0.60 ns, and the 24 macros of the memory units
(``u_em``) up to 0.78 ns on ``A_ADDR[6]``. In both, one single-drive gate at the
end of the address select (``sg13g2_nor3_1`` for the instruction memory,
``sg13g2_o21ai_1`` or ``sg13g2_a21oi_1`` for a memory unit) drives the address bit
of every macro of the memory, and synthesis places no buffer after it. Every
path into a macro meets setup, the worst (into ``A_ADDR[5]`` of an instruction
memory macro) by 2.562 ns.

The boundary check fails on 4,498 pairs of ports, each an output of a stage
or of the deparser that is not a flop output into an input of the control
unit or the parser that is not a flop input. They are the table and
configuration read data of every stage (``stg_tbl_rdata``, ``stg_cfg_rdata``,
``stg_cfg_hit``), its ``stg_tbl_ack``, ``stg_tbl_sbe``, ``stg_tbl_dbe`` and
``stg_sweep_done`` into ``kmap_csr``, its ``stg_roles_diff`` and ``stg_bubble_req``
through the top's OR into ``kmap_prs``, and ``dep_pkt_out`` and ``dep_pkt_drop``
into ``kmap_csr``. With both halves added, every one of these paths meets the
clock, the tightest (``dep_pkt_drop``) by 3.639 ns. ``build/syn/kmap_top.sta.rpt``
lists them all.

Units inside the stage can also be synthesized alone with ``make synth
SYN_UNITS=<unit>``, which takes their gated clock inputs (``gclk_*``) as the
clock. Runs of the key crossbar, the sequencer and the VLIW engine alone,
with operand isolation, gave the figures below. They were made on an earlier
version of this design and were not repeated on this one. Each isolation flag copy
reaches its 64 AND gates through three levels of buffers (about 0.7 ns). The
worst path through a copy has 2.6 ns of slack in the key crossbar and 4.2 ns
in the VLIW engine, whose worst path starts at ``seq_hit_c8`` and runs through
the default-action substitution into the operand selects.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - worst setup slack (ns)
   * - ``kmap_kx``
     - 69,410
     - 0.92 M
     - +1.282
   * - ``kmap_act_vliw``
     - 249,732
     - 2.92 M
     - +1.879
   * - ``kmap_seq``
     - 37,630
     - 0.88 M
     - +1.076


Gate-level reset
----------------

``make gl-reset`` simulates a netlist of ``make synth`` in Icarus Verilog 13
with the PDK's cell models (``libs.ref/sg13g2_stdcell/verilog``) and the
behavioral models of the SRAM macros, compiled with ``-gno-specify``. Nothing
in the netlist is initialized, so every flop and memory bit starts unknown.
The inputs are held idle at known values, reset is asserted for 8 cycles, and
the run goes on for 64 cycles after reset is released. Before every rising
clock edge from the second cycle of reset on, the testbench samples the
control outputs and fails on an unknown bit, on a valid, acknowledge, request
or error output that is high (no header or request is sent), and on
``s_axis_tready`` or ``irq`` high while reset is asserted.

By default the target takes the netlist of the whole top for the given
``STAGES`` with ``dv/gl/kmap_gl_reset_tb.v``. With ``GL_UNIT`` set to
``kmap_csr``, ``kmap_prs``, ``kmap_dep`` or ``kmap_stage`` it takes that unit's
netlist alone with ``dv/gl/kmap_gl_unit_tb.v``. The unit's valid, request and
table inputs are held low, its ready inputs high and its data inputs at zero,
and reset reaches the unit directly, released at a falling clock edge because
the top's reset synchronizer is not in the unit. The unit run also prints how
many of its data output bits are still unknown at the end, without failing on
them. The control outputs checked are those below. Those in the last column
must also stay low.

.. list-table::
   :header-rows: 1

   * - unit
     - top outputs
     - control outputs into other units
     - must stay low
   * - ``kmap_csr``
     - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
       ``s_axil_bresp``, ``s_axil_arready``, ``s_axil_rvalid``,
       ``s_axil_rresp``, ``irq``
     - ``csr_cfg_wr``, ``csr_cfg_rd``, ``csr_cfg_copy``, ``csr_tbl_req``,
       ``csr_flip_req``, ``csr_sweep_done``
     - ``s_axil_bvalid``, ``s_axil_rvalid``, ``csr_cfg_wr``, ``csr_cfg_rd``,
       ``csr_tbl_req``, ``csr_flip_req``
   * - ``kmap_prs``
     - ``s_axis_tready``
     - ``prs_cfg_hit``, ``prs_tbl_ack``, ``prs_tbl_sbe``, ``prs_tbl_dbe``,
       ``prs_flip_ack``, ``prs_epoch``, ``prs_pkt_in``, ``prs_vld_o``
     - ``prs_tbl_ack``, ``prs_tbl_sbe``, ``prs_tbl_dbe``, ``prs_flip_ack``,
       ``prs_pkt_in``, ``prs_vld_o``
   * - ``kmap_dep``
     - ``m_axis_tvalid``
     - ``dep_cfg_hit``, ``dep_hold_next``, ``dep_pkt_out``, ``dep_pkt_drop``
     - ``m_axis_tvalid``, ``dep_pkt_out``, ``dep_pkt_drop``
   * - ``kmap_stage``
     - none
     - ``stg_vld_o``, ``stg_cfg_hit``, ``stg_tbl_ack``, ``stg_tbl_sbe``,
       ``stg_tbl_dbe``, ``stg_sweep_done``, ``stg_copy_busy``,
       ``stg_roles_diff``, ``stg_err_sbe``, ``stg_err_dbe``,
       ``stg_bubble_req``
     - ``stg_vld_o``, ``stg_tbl_ack``, ``stg_tbl_sbe``, ``stg_tbl_dbe``,
       ``stg_err_sbe``, ``stg_err_dbe``

The table is from ``make gl-reset STAGES=1 GL_UNIT=<unit>`` on commit
85300d6, one run at a time on two cores of a shared machine. The control unit
netlist is that of ``make synth STAGES=1``, and the parser, deparser and stage
netlists, which do not depend on ``STAGES``, are those of ``make -j2 synth``,
all on the same commit. Memory is the peak resident size that
``/usr/bin/time`` reports for the Icarus compiler and for ``vvp``.

.. list-table::
   :header-rows: 1

   * - netlist
     - cells
     - compile, memory and time (m:ss)
     - simulation, memory and time (m:ss)
     - data output bits unknown at the end
     - result
   * - ``kmap_csr`` (``STAGES=1``)
     - 10,785
     - 0.14 GB, 0:04
     - 0.06 GB, 0:04
     - 0 of 870
     - pass
   * - ``kmap_prs``
     - 760,530
     - 8.06 GB, 1:56
     - 3.03 GB, 1:43
     - 1,951 of 6,085
     - pass
   * - ``kmap_dep``
     - 537,506
     - 5.64 GB, 1:22
     - 2.07 GB, 1:37
     - 0 of 737
     - pass
   * - ``kmap_stage``
     - 637,492
     - 6.70 GB, 1:40
     - 2.50 GB, 1:11
     - 1,957 of 2,770
     - pass

The stage leaves 1,957 data output bits unknown, as many as its header
vector, header valid and metadata outputs hold together, and the parser six
fewer. The run counts them without recording which bits they are. A copy of
the control unit netlist in which the ``irq`` flop has no reset and holds its
own value fails the check in every sampled cycle.

The whole top has not been simulated. The Icarus compiler takes about 10.6 kB
per cell on the three large netlists and the simulation about 4 kB, so the
one-stage top of ``make synth STAGES=1`` (1,946,320 cells) would need about
21 GB to compile, against the 15 GB that a run may take on the build machine
beside other jobs, and the eight-stage top (6.4 million cells) about 68 GB.
On an earlier version of this design, ``make gl-reset STAGES=1`` was started
once with 17 GB of the machine available and a limit of 15 GB
(``prlimit --as=15000000000``). After 3 min 20 s of compiling, the Icarus
processes held 13.3 GB and the machine had less than 3 GB left, so the run
was stopped before the simulation. That attempt was not repeated on this
version. ``make synth STAGES=1`` on commit 85300d6 wrote the one-stage
netlist (1,946,320 cells), with the unit slacks of the table under Synthesis
and +3.340 ns between units, and failed only on the boundary check, on 564
pairs of ports.

The unit runs together are not the check of the whole netlist. The top's own
cells (reset synchronizer, slot register and the OR of the stages' requests)
are in none of them, the stage runs once with stage number 0, and each unit
sees idle constants at its inputs instead of the outputs of its neighbours,
so an unknown value that one unit passes to another is not followed.

Layout
------

The design is far past the 40,000 cells that the OpenROAD flow takes whole,
so ``make pnr`` lays it out unit by unit with the stock flow scripts
(``FLOW_HOME``) on the IHP SG13G2 platform. ``make pnr PNR_UNIT=<unit>
PNR_CORES=<n>`` runs the flow in ``build/pnr/<unit>`` from ``syn/config.mk``,
which holds every unit's die and parameters, and the constraints of synthesis
(``syn/kmap.sdc``), at 96 MHz with the slow (1.08 V, 125 C) and fast (1.32 V,
-40 C) corners and a hold margin of 0.2 ns. The units come in through slang
with ``SYNTH_ARGS = -noabc``. The macros of both memories
(``RM_IHPSG13_1P_512x64_c2_bm_bist`` and ``RM_IHPSG13_1P_64x64_c2_bm_bist``) are
named with their LEF, GDS and Liberty files, and get Metal5 stripes that join
their ``VDD!``, ``VDDARRAY!`` and ``VSS!`` columns on Metal4 to the TopMetal1
grid (``syn/pdn.tcl``). The README lists the units and their sizes.

Input and output delays count from the clock at a register of the unit
(``-reference_pin``), which after the clock tree stands for the register across
the port on the same tree. With an ideal clock this is the same as counting
from the clock port, so synthesis timing does not change. The gated clock
outputs of a unit are generated clocks and take no output delay.

Wrappers
~~~~~~~~

The wrappers in ``syn/pnr/`` lay out one part of a stage alone, with the stage
logic that drives it replaced by ports.

.. list-table::
   :header-rows: 1

   * - wrapper
     - contents
     - ports that stand for stage logic
   * - ``kmap_pnr_mu``
     - one ``kmap_em_mu`` (port registers, address, enable and write data
       select, ``kmap_sram_sp`` with three 512x64 macros, read data register
       and its clock gate) and the sweep and command clock gates of
       ``kmap_em``
     - the way selects and addresses, action data select, client binds,
       addresses and data from which ``kmap_em`` builds the selects
   * - ``kmap_pnr_imem``
     - ``kmap_act_imem`` and its ``kmap_sram_sp`` with nine 64x64 macros,
       connected as in ``kmap_act``
     - none
   * - ``kmap_pnr_pwr``
     - ``kmap_pwr`` with six carriage gates, and a register of 32 flops behind
       each carriage gate and each of banks 1 to 6 in place of the stage
       banks, so every gated clock tree is built and timed
     - ``bank_d``, ``bank_q`` and ``carriage_q`` of the stand-in registers
   * - ``kmap_pnr_rmw``
     - ``kmap_rmw`` and ``kmap_sfu_alu`` of ALU 0 with the request and
       program word registers of ``kmap_sfu``
     - ``sfu_prog_c7``, the program word that ``kmap_sfu`` selects from its
       program banks in cycle 7

Floorplans
~~~~~~~~~~

A macro has its pins along one long edge on Metal2 and blocks Metal1 to
Metal4, so a pin can only be reached through the channel beside that edge and
no signal crosses a macro below Metal5. The instruction memory stacks its nine
macros with channels of 100 um (a halo of 10 by 50 um) on a die of 1,000 by
1,800 um. The memory unit places its three macros in one row with their pins
up on a die of 2,520 by 480 um, so all of its logic sits in the channel above
them, and no port is placed below the top of the macros. The script that
places them (``syn/pnr/kmap_pnr_mu.tcl``) runs after the macro placer, and it
must also remove the hard placement blockages that the macro placer leaves
where it had put the macros, because they would cover the channel.

The control unit keeps its die of 1,100 um square, because its 8,418 ports
need pins two tracks apart on two layers each way. ``kmap_tcam``, ``kmap_mtr``
and ``kmap_pnr_rmw`` are sized at 30% utilization with a placement density of
0.45. ``kmap_pnr_pwr`` is sized at 30% and may add buffers up to half its cell
count (``syn/pnr_hold.tcl``), because hold repair behind its gates reached the
resizer's default limit of 20%.

Checks
~~~~~~

After the flow, ``syn/pnr_check.py`` fails the run on an unrouted net, a
violation left by the detailed router, negative setup or hold slack at either
corner after extraction, a maximum slew or capacitance violation at either
corner, a port without input or output delay, a missing report, or a report
line that it cannot parse. It prints the worst slew on a macro address pin.
Only the final metrics are reported, because each stage's metrics took about
ten minutes on a unit with thousands of ports. ``make pnr-cts PNR_UNIT=<unit>``
and ``make pnr-grt PNR_UNIT=<unit>`` write the same reports for a run that has
not finished, from its clock tree or global routing database with placement
parasitics, to ``reports/.../cts`` or ``reports/.../grt`` of the run. Their
figures are not sign-off figures.

Results
~~~~~~~

``kmap_pnr_rmw`` and ``kmap_csr`` pass ``make pnr``, and no other unit has
passed it on this version. The second attempt of ``kmap_csr`` ran on commit
50a7f1e. It reached detailed routing after 75 minutes on two cores and was
stopped in the fifth iteration, then ``make pnr PNR_UNIT=kmap_csr
PNR_CORES=4`` went on from its global routing database on four cores
(``taskset -c 4-7``), in 183 minutes to the end of the check. Since then the
control unit's RTL has changed in names, constants, comments and the shape of
the corrected error sum, and has not been laid out again. The slack of the
meter's second attempt is from ``make pnr-grt PNR_UNIT=kmap_mtr`` on its
global routing database, and the run was still routing when this was written.
The first attempts
of ``kmap_pnr_rmw`` and ``kmap_csr`` were run on commit 85300d6, RTL and
layout configuration alike, side by side on two cores (``taskset -c 4,5``,
``PNR_CORES=2``), so each wall time includes the time the run waited for a
core. The figures of ``kmap_pnr_rmw`` are those that ``syn/pnr_check.py``
printed at the end of ``make pnr``, with the slack after extraction. Those of
``kmap_csr`` are from ``make pnr-grt PNR_UNIT=kmap_csr`` of commit f22cec3 on
its global routing database with placement parasitics (fill cells not
counted, antenna diodes counted).

.. list-table::
   :header-rows: 1

   * - run
     - command, commit
     - die (um)
     - reached
     - wall time (min)
     - cells / area (um2) / utilization
     - hold buffers at the clock tree and global routing
     - worst slack, setup / hold slow, setup / hold fast (ns)
     - router violations
   * - ``kmap_pnr_rmw``, attempt 1
     - ``make pnr PNR_UNIT=kmap_pnr_rmw PNR_CORES=2``, 85300d6
     - 802 square
     - passed, every net routed
     - 178
     - 17,589 / 227,618 / 40%
     - 1,338 and 25
     - +0.613 / +0.397 / +4.230 / +0.158
     - 0
   * - ``kmap_csr``, attempt 1
     - ``make pnr PNR_UNIT=kmap_csr PNR_CORES=2``, 85300d6
     - 1,100 square
     - global routing without overflow, stopped at the pin access of detailed routing
     - 71
     - 32,032 / 500,121 / 45% after global routing
     - 4,265 and 4
     - +1.524 / +0.454 / +4.406 / +0.199 after global routing
     - not reached
   * - ``kmap_csr``, attempt 2
     - ``make pnr PNR_UNIT=kmap_csr``, 50a7f1e, two then four cores
     - 1,100 square
     - passed, every net routed
     - 75 to detailed routing, then 183
     - 32,314 / 501,656 / 45%
     - 4,265 and 4
     - +1.333 / +0.409 / +4.433 / +0.157
     - 0
   * - ``kmap_mtr``, attempt 2
     - ``make pnr PNR_UNIT=kmap_mtr PNR_CORES=2``, 79d5066, pinned to one core from placement on
     - sized at 30%
     - detailed routing, 43,187 violations after the first iteration, still routing
     - 50 to global routing
     - not counted / 681,213 / 33% after global routing
     - 5,313 and 20
     - +0.364 / +0.521 / +3.518 / +0.199 after global routing
     - 43,187 after the first iteration

Neither unit has a maximum slew or capacitance violation or a port without
input or output delay at either corner.

The read-modify-write unit (12,271 cells after synthesis) took 23 minutes of
global routing, 21 of which were pin access. Its global routing had no
overflow, with 35% of Metal2 and 40% of Metal3 used, against 8% and 7% of
Metal4 and Metal5, and antenna repair added 295 diodes and 167 jumpers.
Detailed routing took 144 minutes, with pin access of 23 minutes before it.
Nearly all of its violations were shorts and spacing on Metal2, as in the
ternary block (7,784 shorts and 5,879 spacing violations after iteration 1).
The first three iterations took 23 to 32 minutes each and left 23,120, 14,662
and 13,625 violations, and iterations 3 to 6 left 1,718, 144, 13 and none.
The antenna check then found 12 violations, and the flow added 25 diodes and
rerouted the nets in five more iterations, after a second pin access, to no
violation and no antenna violation. The routed wire is 1,185 mm, 34% of it on
Metal2, 41% on Metal3, 17% on Metal4 and 8% on Metal5. The final report took
4 minutes.

The second attempt of the control unit left 54,365 router violations after
the first detailed routing iteration, 5,488 after the fourth and none after
the tenth. The antenna check then found 188 violations, and four rounds of
diodes and rerouting cleared them, the last with one net. The routed wire is
3,977 mm with 253,726 vias.

The control unit inserted 4,265 hold buffers at the clock tree step, for
3,088 endpoints within the hold margin. Its global placement took 23 minutes,
because it stayed in routability mode for 11,764 of its 11,897 iterations and
inflated the cell area by 74%. Global routing took
38 minutes, 30 of them in pin access, and ended without overflow after 2,794
antenna diodes and 1,657 jumpers. The run was stopped at the pin access of
detailed routing, because its detailed routing could not have finished in the
time left.

The runs below are on an earlier version of this design, whose commits were
folded into this version's history and are not in the repository. Each row
names the layout configuration it used by the attempt number of its unit. The
runs went two at a time on three cores. Slack, violations and macro address
slew are from ``make pnr-cts PNR_UNIT=<unit>`` of that version on the run's
clock tree database, and the cells and area are those of that database
(macros in the area, fill cells not). A wall time includes the time the run
waited for a core. None of these runs was repeated on this version.

.. list-table::
   :header-rows: 1

   * - run
     - command, commit of the configuration
     - die (um)
     - reached
     - wall time (min)
     - cells / area (um2) after the clock tree
     - hold buffers at the clock tree
     - slack after the clock tree, setup / hold slow, setup / hold fast (ns)
     - slew and capacitance violators, slow / fast
     - worst macro address slew (ns)
   * - ``kmap_tcam``, depth 8, attempt 1
     - ``make pnr PNR_UNIT=kmap_tcam PNR_CORES=2``, earlier version
     - 1,029 square
     - detailed routing, 40,333 violations after the first iteration, stopped in the second
     - 100
     - 26,201 / 471,940
     - 3,916
     - +0.466 / +0.411 / +4.224 / +0.195
     - 0 / 0
     - no macros
   * - ``kmap_pnr_imem``, attempt 1
     - ``make pnr PNR_UNIT=kmap_pnr_imem PNR_CORES=1``, earlier version
     - 1,000 square
     - global routing, overflow left after 17 of 30 extra iterations, stopped
     - 31
     - 15,290 / 655,049
     - 1,294
     - +0.003 / +0.389 / +3.668 / +0.199
     - 22 and 2 / 6 and 3
     - 1.042 (slow), 0.44 (fast)
   * - ``kmap_pnr_imem``, attempt 2
     - ``make pnr PNR_UNIT=kmap_pnr_imem PNR_CORES=1``, earlier version
     - 1,000 by 1,600
     - macro placement, no solution (MPL-0040)
     - 3
     - not reached
     - not reached
     - not reached
     - not reached
     - not reached
   * - ``kmap_pnr_mu``, attempt 1
     - ``make pnr PNR_UNIT=kmap_pnr_mu PNR_CORES=1``, earlier version
     - 1,000 by 1,100, macros stacked
     - global routing, failed with an overflow of 2,275 (GRT-0116)
     - 17
     - 4,831 / 510,291
     - 762
     - +2.638 / +0.265 / +4.381 / +0.201
     - 0 / 0
     - 0.366 (slow)
   * - ``kmap_pnr_mu``, attempt 2
     - ``make pnr PNR_UNIT=kmap_pnr_mu PNR_CORES=1``, earlier version
     - 2,520 by 480, macros in a row
     - global routing, overflow over the macros, stopped
     - 21
     - 4,629 / 507,740
     - 622
     - +1.954 / +0.227 / +4.236 / +0.201
     - 0 / 1
     - 0.463 (slow), 0.39 (fast)
   * - ``kmap_pnr_pwr``, attempt 1
     - ``make pnr PNR_UNIT=kmap_pnr_pwr PNR_CORES=1``, earlier version
     - 525 square
     - clock tree, hold repair stopped at the buffer limit (RSZ-0060)
     - 2
     - not reached
     - 803 at the limit
     - not reached
     - not reached
     - no macros
   * - ``kmap_pnr_pwr``, attempt 2
     - ``make pnr PNR_UNIT=kmap_pnr_pwr PNR_CORES=1``, earlier version
     - 525 square
     - detailed routing, 3,582 violations at 80% of the first iteration, stopped
     - 90
     - 5,319 / 100,846
     - 1,307
     - +3.080 / +0.429 / +5.867 / +0.198
     - 0 / 0
     - no macros
   * - ``kmap_mtr``, attempt 1
     - ``make pnr PNR_UNIT=kmap_mtr PNR_CORES=2``, earlier version
     - 1,467 square
     - global routing without overflow and its repair, stopped in antenna repair
     - 78
     - 47,650 / 685,791
     - 5,139
     - -0.014 / +0.528 / +3.491 / +0.198
     - 0 / 0
     - no macros

The ternary block routed with 40,333 violations after the first detailed
routing iteration (19,771 shorts and 13,510 spacing violations on Metal2),
where the flow puts most of its wire, and was stopped in the second iteration.
Its cells were placed at a density of 0.60, which the area-sized units no
longer use. The instruction memory's first die left the global router with
overflow in the 20 um channels between its stacked macros, and the macro
placer found no solution for the 1,600 um die. The memory unit's stacked
floorplan overflowed in the strip between the macros and the ports along the
side edges. In its row floorplan, the blockages left by the macro placer kept
the cells out of the channel, so 2,609 of them were placed under and between
the macros and the global router overflowed over the macros. The current
floorplans of both memories (die 1,000 by 1,800 um, and the row without those
blockages) have been run through the floorplan step only.

The clock gate unit's first run stopped at the clock tree, where hold repair
of 1,111 endpoints within the hold margin behind the gates reached the
resizer's limit of 20% of the cells (803 buffers), although only two endpoints
had negative hold slack (worst -0.058 ns). With the limit at half the cells,
the second run inserted 1,307 buffers, global routed without overflow and
reached 80% of its first detailed routing iteration with 3,582 violations
after 40 minutes on one core, where it was stopped.

The meter and counter unit has 43,708 cells after the flow's synthesis, past
the 40,000 that the flow takes, and is laid out whole. After the clock tree
its worst setup path at the slow corner misses the clock by 0.014 ns, from
``mtr_epoch_c9`` through the buffers of its fanout and the meter time
arithmetic to ``u_meter.meter_time_c10[42]``. That is before the setup repair
of the global routing step. Global routing had no overflow, and its repair
brought the worst setup slack to +0.008 ns and inserted 18 hold buffers. Pin
access before global routing took 52 minutes on two cores, and the run was
stopped in antenna repair, before detailed routing.

Pin access took 11 to 16 minutes on the smaller units and 52 minutes on the
meter unit, once before global routing and again before detailed routing, and
the first detailed routing iteration of the ternary block took 54 minutes on
two cores.

The macro address slew of the stage synthesis (up to 2.02 ns on the
instruction memory and 0.78 ns on the memory unit, against 0.60 ns) is not
shown after routing, because no memory has been routed. After the clock tree
the memory unit's address pins are within the limit at the slow corner (0.366
ns stacked, 0.463 ns in the row). In the row, ``A_ADDR[8]`` of one macro is at
0.39 ns against 0.38 ns at the fast corner. The instruction memory's
``A_ADDR[3]`` and ``A_ADDR[5]`` are at 1.04 ns at the slow corner. Each of
those nets is driven by a delay cell (``sg13g2_dlygate4sd3_1``) that hold
repair put at the end of the address select, after the flow's slew repair, and
that cell drives three macros and two buffers (0.12 pF). The other address
bits are within the limit.


Power
-----

The power target is measured with OpenSTA at the typical corner (1.20 V,
25 C) on the unit netlists of ``make synth`` (``kmap_csr``, ``kmap_prs``,
``kmap_dep`` and ``kmap_stage``), with the switching activity of
``zonal_load10`` and ``zonal_load100``. The whole top netlist (6,413,665
cells) does not fit in one simulator build on the 24 GB build machine, and
the stage netlist inside the RTL top (``make tb-gl``) did not build (Gate-level
builds below). The top-level test is therefore replayed unit by unit: the
RTL run records the ports of every unit instance in every cycle, and each
unit netlist is simulated alone on its own recording, compared with it, and
its activity written out. The top's own cells (reset synchronizer, slot
register and the OR of the stages' requests) are in no unit and are left out.

Unit replay
~~~~~~~~~~~

``make record`` runs ``zonal_load10`` and ``zonal_load100`` on the
eight-stage RTL build of ``make test`` (``build/tb``) with the same random
initial state and checks, shortened to ``GL_HEADERS`` headers, with
``+record`` naming a folder in ``build/record/<headers>``. Recorders bound
into ``kmap_csr``, ``kmap_prs``, ``kmap_dep`` and ``kmap_stage``
(``dv/gl/replay/kmap_record_bind.sv``) then write the value of every input
and output port of their instance at every rising clock edge, in hex, one
line per cycle, to ``kmap_csr.hex``, ``kmap_prs.hex``, ``kmap_dep.hex`` and
``kmap_stage0.hex`` to ``kmap_stage7.hex``. The test writes the first and
last cycle of its counted window to ``window.txt``. The recording starts at
the first clock edge, not at the window, because the netlist has to reach
the state of the window through the same reset, memory sweep and
programming as the RTL. The recorders are in every testbench build and stay
idle without ``+record``. Each unit's ports are listed once, in
``dv/gl/replay/<unit>_ports.vh``, which the recorder, the bind and the
replay testbench include.

``make replay`` compiles ``dv/gl/replay/kmap_replay_tb.v`` with each unit
netlist, the PDK's cell models and the behavioral SRAM models (with
``FUNCTIONAL``) in Icarus Verilog 13 with ``-gno-specify``, once per unit, so
the eight stage instances share one build, and runs every instance on its own
recording. The testbench drives the recorded inputs of a cycle at the falling
clock edge and compares every output with its recorded RTL value 1 ns before
the rising edge. Comparison starts when the unit's reset (the output of the
top's reset synchronizer) is first released, and the run ends with the
counted window. An output that differs from the RTL is a mismatch, and so is
an unknown bit on an output within the window. Unknown bits before the window
are counted but do not fail the run, because every flop and memory bit of
the netlist starts unknown, and a register without reset stays so until it
is first loaded, where the RTL starts from a random value. The run prints the
first ten differences and the counts, and passes with no mismatch.

During the counted window Icarus dumps the nets of the netlist module, not
those inside the cell models, to a VCD file. ``dv/gl/replay/vcd_saif.py``
turns it into a SAIF file per instance, with the time at 0, at 1 and unknown
and the toggle count of every net, placed on the cell output pin that
drives the net and on the unit's input ports, and the VCD is deleted. Every
cell output of the netlist is annotated from simulation, so OpenSTA
propagates nothing. A net is counted at its settled value in each time step
of the zero-delay simulation, so no glitch is counted.

``make power`` (``POWER_ACTIVITY=replay``, the default) runs
``syn/power_unit.tcl`` once per unit netlist, which annotates the SAIF file of
every instance of the unit in turn and reports its dynamic power (internal
and switching), then ``syn/power_replay_sum.tcl`` prints every instance at
both loads, their sum as the top and the ratio. ``REPLAY_POWER_UNITS`` takes
a subset of the units, and the sum then names the instances it lacks and
fails. The gated clock nets get the ideal clock's zero transition, as in the
stage report below.

Replay results
~~~~~~~~~~~~~~

The runs below were made on the RTL of commit 199e301 with the netlists of
``make -j2 synth SYN_UNITS="kmap_csr kmap_prs kmap_stage kmap_dep"`` on that
commit, on a shared machine. The replay testbench was that of commit 61d3e0e
for the control unit with 100 headers and the parser at 10% load, and that of
0de4f58 for the others, which counts alike and only lists the failing outputs
instead of the first ten unknown ones. Both recordings start
the counted window at cycle 11,726, after reset, memory sweep and
programming. The window is 2,150 cycles at 10% load and 350 at full load with
100 headers, and 4,150 and 550 with 200 headers. Each RTL run took under 25 s.

.. list-table::
   :header-rows: 1

   * - unit
     - headers
     - cycles compared, 10% / full load
     - outputs that differ
     - unknown outputs in the window, 10% / full load
     - result
   * - ``kmap_csr``
     - 100
     - 13,864 / 12,064
     - 0
     - 0 / 0
     - pass
   * - ``kmap_csr``
     - 200
     - 15,864 / 12,264
     - 0
     - 0 / 0
     - pass
   * - ``kmap_prs``
     - 100
     - 13,864 / 12,064
     - 0
     - 120 / 66
     - fail
   * - ``kmap_prs``
     - 200
     - not run
     -
     -
     -
   * - ``kmap_dep``
     - 100
     - stopped at cycle 10,000, before the window
     - none listed up to there
     - not reached
     - not finished
   * - ``kmap_stage``
     - 100, 200
     - not run, no netlist
     -
     -
     -

The control unit netlist (15,681 cells with eight stages) compiles in 2 s and replays a run in
under 30 s at 0.07 GB. The parser netlist (761,965 cells) took 1 min 12 s and
8.07 GB to compile and 2.5 to 3.2 minutes and 3.0 GB per run. The parser
outputs no value that differs from the RTL in any compared cycle. Its
failures are unknown bits in the first cycles of the window on
``prs_phv_o``, ``prs_hv_o`` and ``prs_md_o``, the header outputs, whose
registers have no reset and are first loaded when the first header of the
window leaves the parser. The RTL starts them at a random value. The
reported cycles hold only these three outputs, and the counts are multiples
of three, but the runs do not record whether ``prs_vld_o`` was low in every
one of those cycles. Unknown outputs before the window were 35,142 in both
runs, on the same registers. The deparser netlist (532,993 cells) compiled in
43 s at 5.6 GB. Its two runs with 100 headers were stopped after 22 minutes,
about 7.5 cycles a second, at cycle 10,000, before the window, with no
failing output listed up to there. Icarus buffers the log, so a run shows
its progress lines only when it ends.

The stage netlist was not written. Its ``make synth`` was ended by the
machine's out-of-memory killer in technology mapping, with the other units'
syntheses and other jobs of the shared machine running, and a second attempt
did not fit in the time left. The eight stage replays, and with them the sum
of the top and the ratio, have therefore not been run, and the power target
is still measured only on RTL activity (Measured power below).

``make power GL_HEADERS=100 REPLAY_POWER_UNITS=kmap_csr`` and the same with
200 headers give the control unit 16.156 and 16.162 mW at 10% and full load
with 100 headers, and 16.158 and 16.169 mW with 200. Nearly all of it is the
internal power of its flops at the clock, which has no gate in the control
unit. The sum then names the ten instances it lacks and fails. The parser's
SAIF files were written but ``make power`` refuses them, because its replays
failed.

RTL activity
~~~~~~~~~~~~

``make tb-saif`` builds the eight-stage testbench of ``make test`` in
``build/tbsaif`` with Verilator's SAIF writer (``--trace-saif
--trace-underscore``), with ``KMAP_SAIF`` and ``KMAP_SAIF_RTL`` defined and
without coverage. ``dv/gl/kmap_rtl_saif.cpp`` opens the SAIF file when the
test clears the activity counters and closes it when the last header has left
and been checked, which is the window that the counters report. The writer's
time origin is moved to the opening time, so ``T0``, ``T1`` and ``DURATION``
cover that window alone.

``make test-saif`` runs ``zonal_load10`` and ``zonal_load100`` on that build
with ``GL_HEADERS`` headers (400 by default) and the checks of ``make test``.
``dv/gl/saif_rtl.py`` then writes the activity of each stage instance onto the
stage netlist. It annotates every input port bit of the stage and the output
of every register, clock gate and memory macro whose net in the netlist
carries the name of an RTL signal. Synthesis keeps those names, because
``syn/synth.tcl`` names every flop after its output net, and the gated clocks
and macro read data are nets of the clock gate and SRAM wrappers. The two tie
cells are written with no toggle, because OpenSTA otherwise gives a tie output
the default activity of an input, which alone put about 14 mW of macro power
into every stage. OpenSTA propagates the activity from there through the
combinational cells with its own probabilistic model, so combinational
activity is estimated rather than simulated, and no glitch is counted.

.. list-table::
   :header-rows: 1

   * - netlist pins of one stage
     - annotated from the RTL
     - propagated by OpenSTA
   * - input ports (bits, clock excluded)
     - 2,806
     - 0
   * - clock gate outputs
     - 37
     - 0
   * - memory macro read data (bits)
     - 2,112
     - 0
   * - register outputs
     - 34,038
     - 28,226
   * - tie cell outputs
     - 2
     - 0

Verilator traces no signal wider than 256 bits and no array of more than 32
words at its default limits (``--trace-max-width``, ``--trace-max-array``).
The 28,226 registers without RTL activity belong to such signals: the values
and masks of the ternary entries (``u_tc.tc_value_q`` and ``u_tc.tc_mask_q``,
20,480 flops), the entry results (6,784, whose nets carry the name
``u_tc.tc_node_res_c3``) and 960 container copies of the sequencer
(``seq_clow_c4``). OpenSTA gives each of them the activity that it
propagates to its data input. Every stage annotates the same 38,995 pins at
both loads.

Measured power
~~~~~~~~~~~~~~

The table is from ``make power POWER_ACTIVITY=rtl POWER_JOBS=2`` at commit
f65c4ea (the RTL of 85300d6), after ``make tb-saif`` and ``make test-saif``
with 400 headers, on two cores of a shared machine. The build took 44 minutes
with a peak of 2.7 GB, each run under 1.5 minutes at 0.45 GB, and each sta
process 18 minutes at 2.4 GB. The window is 8,150 cycles at 10% load and 950
at full load, and the power is the mean over the window.

.. list-table::
   :header-rows: 1

   * - stage
     - bypassed
     - 10% load (mW)
     - full load (mW)
   * - 0
     - no
     - 35.8
     - 146.4
   * - 1
     - no
     - 30.5
     - 121.1
   * - 2
     - no
     - 26.6
     - 111.6
   * - 3
     - no
     - 34.3
     - 142.0
   * - 4
     - no
     - 32.8
     - 132.1
   * - 5
     - yes
     - 12.5
     - 48.3
   * - 6
     - yes
     - 12.5
     - 48.2
   * - 7
     - yes
     - 12.5
     - 48.2
   * - all
     -
     - 197.7
     - 797.9

The sum is 197.7 mW at 10% load against 797.9 mW at full load, a ratio of
24.8% against the target of at most 30%. The three bypassed stages take
12.5 mW each at 10% load and 48.2 mW at full load, because every header
still passes through them. At full load OpenSTA puts 489.8 mW of the sum in
the sequential cells, 190.8 mW in the combinational cells, 38.6 mW in the
clock gates and 78.8 mW in the memory macros.

The figure is not that of the gate-level test. The activity of the
combinational cells is propagated rather than simulated, 28,226 registers of
every stage take propagated activity, and no glitch, clock tree or wiring is
counted. The parser, deparser and control unit are outside it, and 400
headers have not been shown to give a steady figure.

Gate-level build
~~~~~~~~~~~~~~~~

``make tb-gl`` builds the top-level testbench of ``make test`` around that
top, with ``KMAP_GL`` defined. The cell models are written at build time by
Yosys (``read_liberty -ignore_miss_func`` of the typical Liberty file) into
``build/tbgl/sg13g2_cells.v``. Yosys skips ``sg13g2_lgcp_1``, whose latch is
a state table, and ``dv/gl/sg13g2_lgcp_1.v`` models it as a latch that is
open while the clock is low, ANDed with the clock. The memory macros use the
PDK's behavioral models with ``FUNCTIONAL`` defined.

The netlist is prepared in three steps to fit in memory:

#. Yosys flattens the cell models into the netlist
   (``build/tbgl/kmap_stage_flat.v``, 1,716,553 assignments, 62,264
   registers and 1,812,374 nets). The nets keep their names. The clock gates
   and memory macros stay instances. This took 8 minutes and 10.8 GB.
#. ``dv/gl/saif_pins.py --names`` renames the nets of the synthesized
   netlist from ``_123_`` to ``n_123_`` and gives the 1,135,724 nodes inside
   the cell models a leading underscore, so that Verilator traces the
   597,407 netlist nets and not the nodes.
#. Verilator verilates the stage alone into a protected library
   (``--lib-create``), which the top links and calls once for every stage
   instance. The library's wrapper is given the SAIF writer of
   ``dv/gl/kmap_stage_trace.h``.

The checks of every header against the reference model stay (descriptor,
output bytes, beat count, order and latency), and so do the test's own
checks of the header count, the offered rate and the closed clock gates of
the bypassed stages. The unit checkers of ``dv/sva/units``,
which look inside the stage, and the coverage points are left out. The stage
netlist keeps none of the nets that the scoreboard observes in the RTL
(``stg_mem_en``, ``stg_ord_go``, ``stg_tc_wr``), so the gate-level build
compares neither memory enables nor command placements with the model. It
takes the slot hold and phase from the top's own slot register, which runs in
step with the stages' own.

Gate-level activity
~~~~~~~~~~~~~~~~~~~

``make test-gl`` runs ``zonal_load10`` and ``zonal_load100`` on the
gate-level build with the same pcap headers and checks as ``make test``,
shortened to ``GL_HEADERS`` headers by the ``+zonal_headers`` plusarg. The
default of 400 has not yet been shown to give a steady figure, which needs two
lengths that agree. With
``+saif``, the test opens the SAIF file when it clears the activity counters
and closes it when the last header has left and been checked, so the file
covers the window that the counters report. One file holds all eight stages.
It is written at the settled values of each time step, so that the stages'
evaluations within a step leave no false toggles. Verilator's writer counts
the duration from time zero, and the wrapper overwrites the ``DURATION`` line
with the window. A net that is high when the file opens is counted with one
toggle too many.

``dv/gl/saif_pins.py`` then writes the activity of each net onto the cell
output that drives it in the synthesized netlist, and OpenSTA carries it to
the loads.

Power report
~~~~~~~~~~~~

``make power`` reads the stage netlist into OpenSTA with the typical Liberty
files of the cells and macros and ``syn/kmap.sdc``, annotates each stage
instance in turn from the SAIF file of ``make test-gl``, or of ``make
test-saif`` with ``POWER_ACTIVITY=rtl`` (results in ``build/power_rtl``), and prints the dynamic power (internal
and switching) of every stage at both loads, their sums and the ratio.
``POWER_JOBS`` splits the stages over several sta processes. The gated clock
nets are not buffered before layout, their slews run to tens of nanoseconds,
and OpenSTA limits the activity of a pin to one transition per slew, so they
are given the ideal clock's zero transition. Other nets keep the pre-layout
slews of the netlist. The figure has no clock tree and no wiring.

Gate-level builds
~~~~~~~~~~~~~~~~~

No gate-level run has been made. The table lists the builds that were tried
on the ``kmap_stage`` netlist of an earlier version of this design, each on
two cores and stopped at 11 GB, the memory allowed for it on the shared
machine. They were not repeated on this version. Verilator
keeps its memory while ``--build`` compiles, so the last build was compiled
after Verilator had ended, as ``make tb-gl`` now does.

.. list-table::
   :header-rows: 1

   * - build
     - result
   * - netlist with its 637,492 cell instances and the Yosys cell models, in
       the top with ``kmap_stage`` kept as one model for all stages
     - stopped at 11.4 GB after 2.5 minutes, while still elaborating
   * - cell models flattened into the netlist, same top build
     - stopped at 11.0 GB after 4 minutes
   * - flattened netlist as a hierarchical block (``--hierarchical``)
     - stopped at 11.2 GB after 3.5 minutes, in the first pass over the
       whole design
   * - flattened netlist alone in a protected library, every net traced
     - stopped at 11.0 GB after 11 minutes
   * - flattened netlist alone in a protected library, only the nets of
       the synthesized netlist traced
     - verilated in 27 minutes with a peak of 10.1 GB into 1.2 GB of C++
       in 1,212 files. gcc on two cores (``-O1``, then ``-O0``) compiled
       255 MB of it in 42 minutes, at 6 to 11 MB a minute, and was stopped
       there.
   * - top of the gate-level build: testbench, parser, deparser, control
       unit, top glue and the library's stage wrapper
     - verilated and compiled in 9 minutes with a peak of 1.5 GB, not linked
       for want of the library

