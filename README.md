# Kitchener-MAP

Kitchener-MAP is an eight-stage programmable match-action pipeline for an
automotive zonal gateway switch. It takes the first 128 bytes of each frame on
a 512-bit AXI4-Stream, parses them into a 1,792-bit packet header vector, runs
the vector through eight stages of exact and ternary tables, VLIW actions,
stateful ALUs, meters and counters, and
emits the edited header with a 128-bit descriptor, at one header every two
cycles and a fixed latency (see Measured results). A 32-bit AXI4-Lite port programs it.
The RTL is Verilog-2005 for IHP SG13G2 at 96 MHz.

```
              +------------------------------ kmap_csr <--- s_axil (AXI4-Lite)
              |  program, table access,           |
              |  commit, errors, irq              +---> irq
              v
 s_axis --> kmap_prs --> stage 0 --> ... --> stage 7 --> kmap_dep --> m_axis
 (512-bit)  8 parse      kmap_kx   key crossbar, CRC     emit, checksum,
            steps,       kmap_em   8 x 512-word units    descriptor,
            extraction   kmap_tcam 2 x 64 ternary        output buffer
                         kmap_seq  gateway, resolution   and hold
                         kmap_act  VLIW, instruction mem
                         kmap_sfu  2 stateful ALUs
                         kmap_mtr  meters, counters
                         kmap_pwr  clock gates, activity
```

## Features

- Parser with eight ternary parse steps of 32 entries, a field map into 96
  containers, drop reasons for runt, over-depth, no-match and input gaps.
  Headers have a fixed length per header number, so the parser cannot go past
  an IPv4 header with options or a header whose length is in a field, except
  where each length is programmed as its own header number.
- Eight identical stages, each with a 128-bit exact key, two run-time CRC
  hashes, eight 512-word memory units assigned to four cuckoo ways, action
  data, register arrays, meters or counters, hitless entry moves, two ternary
  blocks of 64 entries that chain to 160 bits, a gateway, table priority, a
  default action held in flops and a 16-slot VLIW engine with one ALU per
  container.
- Two stateful ALUs, a two-rate three-color meter and 64-bit packet and byte
  counters per stage, on a read-modify-write pipeline with two-slot
  forwarding, and control-plane accesses ordered with the headers.
- Deparser with program-ordered emission of up to 160 bytes, incremental IPv4
  checksum, length delta and descriptor.
- Two program epochs with commit between two headers, SECDED on every SRAM word
  with error counters, log and interrupt.
- Clock gates in eight banks per stage (the carriage with one gate per slot
  register) and two each in the parser and deparser, opened only by the loads
  of their registers, so a bypassed stage clocks only the slot registers its
  headers pass through, and activity counters per stage.

The features not yet complete and the targets not yet met are listed in
[Known issues](doc/known_issues.rst).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, `.f` file lists (`rtl/kmap.f` is the whole design) |
| `rtl/include/` | shared localparam include files |
| `dv/` | SystemVerilog testbench, bound checkers, C reference model, unit testbenches, test inputs (`dv/tests/cases/`) |
| `doc/` | interface specification, microarchitecture, design review, test plan, known issues |
| `syn/` | Yosys elaboration and synthesis scripts |
| `sw/` | C register header |

## Use

The test command is `bash .ci/run`. It installs tshark and scapy when they
are missing, then runs `make lint`, `make elab`, `make formal`, the mutant rows
of the units that have their own tests (`make mutants MUTANTS="prs_unit secded
pwr_unit rmw_unit tcam_unit mtr_unit"`), `make -j "$(nproc)" test` and `make coverage`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build |
| `make elab` | Yosys reads the synthesis build and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs on small sizes: the read-modify-write forwarding loop equals sequential update (`kmap_rmw`), ternary entry writes are atomic (`kmap_tcam`) |
| `make test` | unit and top-level tests, ending with a line of passed and failed counts. The tests listed in `dv/known_failures.txt` may fail without failing the run. |
| `make test STAGES=2` | the top-level tests on a two-stage build (`build/tb2`, results in `build/test2`) |
| `make coverage` | runs the tests as `make test` does and the unit tests, merges their coverage with `verilator_coverage`, and prints the line and branch points of each `rtl/` file, the total against the 90% target, and the cover points of the test plan hit and missed. Any build with `COVERAGE=0` is made without coverage. |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy, against its named test (top-level tests on the two-stage build, built with `TB_JOBS` jobs at `TB_OPT`), and writes the times of each row to `build/mutants/summary.tsv` |
| `make mutants-equiv` | eqy proofs that the rows in `MUTANTS_EQUIV` (`dv/mutants/mutants.mk`) are equivalent to the design, not in CI |
| `make synth` | synthesis with the IHP SG13G2 cells and OpenSTA timing, unit by unit (`SYN_UNITS`), not in CI |
| `make power` | OpenSTA power of the eight stages at 10% and full load, from the `kmap_stage` netlist of `make synth` and the logs of `zonal_load10` and `zonal_load100`, split over `POWER_JOBS` sta processes run with `make -j`, not in CI |
| `make frames` | rebuilds the zonal frames, their expectations and tables with scapy (`dv/tests/cases/gen_frames.py`) |

The top-level testbench is built with Verilator at `-O1` (`TB_OPT`), with
`kmap_stage` kept as one model for all stages (`dv/tb/kmap_tb.vlt`). The
top-level tests adapt to the stage count. In the two-stage build the zonal
program keeps its first two stages, its test compares with the reference model
only, and `frames_check` and the unit tests run in the full build only.

## Measured results

| result | figure | measured by |
| --- | --- | --- |
| latency, first input beat to first output beat | 130 cycles for every header, against a limit of 160 | `make test` (`latency`, and every test with `m_axis_tready` high) |
| throughput, 64-byte frames with an exact entry written every 16 cycles | 20,000 headers accepted in 40,000 cycles, exact table applied in every stage | `make test` (`throughput`) |
| throughput with every table, 64-byte frames with an exact entry written every 16 cycles | 20,000 headers accepted back to back, exact, ternary and stateful tables applied in every stage, no slot lost | `make test` (`throughput_all`) |
| zonal program on scapy-built frames | 417 frames (337 forwarded, 80 dropped: 33 by the firewall, 30 by the policer and 17 by the parser as runts) agree with the reference model, the scapy expectations and tshark's decode with checksum validation | `make test` (`zonal` frame checks, `frames_check`) |
| proofs | forwarding loop equals sequential update, ternary entry writes atomic, both unbounded | `make formal` |
| mutants of the units with their own tests | the 18 rows killed | `.ci/run` (`make mutants MUTANTS="prs_unit secded pwr_unit rmw_unit tcam_unit mtr_unit"`) |
| mutants of the top level, two-stage build | 17 of the 24 rows run: 14 killed (m01, m02, m03, m04, m06, m08, m09, m11, m12, m16, m17, m18, m26, m29), 3 survived (m05 and m15 waived, m10 equivalent in context but not proved). m13 is proved equivalent, and 6 rows have not been run (m07, m14, m25, m27, m28, m30, see Known issues). | `make mutants MUTANTS="<id>" TB_JOBS=2 TB_OPT=-O0` for each row (m29 at `-O1`), and `make mutants-equiv` for m13 |
| clock gating, zonal program at 10% and full load | the three bypassed stages keep banks 1 to 4 and 6 closed in every counted cycle at both loads, and only their carriage gates open for headers | `make test` (`zonal_load10`, `zonal_load100`) |
| dynamic power of the zonal program, 10% against full load, estimated at the typical corner | 675.9 mW against 1,827.5 mW (37.0%), target at most 30% | `make power` |
| coverage | 99.1% of the line and branch points of `rtl/` (592 of 597 lines, 1,093 of 1,104 branches), all 82 cover points of the test plan | `make coverage` |

No test is listed as a known failure, and every test of `make test` passed in
the `.ci/run` of this version. The misses of the clock and the power target are
in Known issues.

The power target is estimated by `make power`, because the gate-level top-level
test cannot run while the flat top level does not synthesize. It runs OpenSTA
`report_power` at the typical corner (1.20 V, 25 C) on the `kmap_stage` netlist
of `make synth`, once for each stage at each load, and adds up the dynamic power
of the eight stages. The activity of a stage comes from the counters that
`zonal_load10` and `zonal_load100` print for it. A gated bank clock pulses in
every cycle in which its gate was open. That activity is set on the gate output
and on the clock pin of every register behind it, and the registers toggle 0.1
times in each such cycle (`POWER_DATA_ACTIVITY`). The counters run from their
clear to their read, 622 cycles longer than the test's run, with the gates
closed in the extra cycles, so a bank's open cycles are that window (the count
of an idle bank of a bypassed stage) less its gated cycles. A carriage gate
opens when a header enters its slot register and again when it leaves, and
bank 0 counts the cycles in which any of the six is open, so each gate takes
twice the slot count or the open cycles of bank 0, whichever is less. The
memory enables are shared evenly by the stage's memories, and the header vector
inputs change with the stage's slot count. Registers on the free-running clock
keep the activity that OpenSTA propagates from these. The gated clock nets are
not buffered before layout, and OpenSTA limits the activity of a pin to one
transition per slew, so they are given the ideal clock's zero transition. After
every case the script checks that each annotated pin, register clock pins
included, carries its annotation in full. The estimate has no clock tree,
wiring or glitch power and leaves out the parser, deparser and control unit.
`make -j4 power POWER_JOBS=4` splits the stages over four sta processes of
about 2.5 GB each. The table is from `make -j2 power POWER_JOBS=2` on the
netlist of `make synth SYN_UNITS=kmap_stage` in the synthesis table below and
the logs of `zonal_load10` and `zonal_load100` of this version.

| stage | program | sequential, 10% load (mW) | total, 10% load (mW) | sequential, full load (mW) | total, full load (mW) |
| --- | --- | --- | --- | --- | --- |
| 0 | active | 43.9 | 104.9 | 131.8 | 304.3 |
| 1 | active | 37.6 | 103.7 | 106.2 | 296.7 |
| 2 | active | 35.2 | 96.3 | 105.0 | 285.1 |
| 3 | active | 43.5 | 105.1 | 131.8 | 315.2 |
| 4 | active | 43.7 | 107.3 | 134.2 | 326.5 |
| 5 | bypassed | 20.5 | 52.9 | 49.3 | 99.9 |
| 6 | bypassed | 20.5 | 52.9 | 49.3 | 99.9 |
| 7 | bypassed | 20.5 | 52.9 | 49.3 | 99.9 |
| all eight | | 265.6 | 675.9 | 756.7 | 1,827.5 |

The 10% load takes 37.0% of the full-load power, so the estimate misses the
target of at most 30%. A bypassed stage's sequential power follows its carriage
gates, open in 10% of the cycles at 10% load and 49% at full load. Its memory
power stays at 2.07 mW with no memory enabled, from the clock pins (0.35 pJ a
cycle each in the Liberty model) and input pins of the idle macros, while an active
stage's memory power grows from 6.4 to 7.9 mW at 10% load to 34 to 56 mW at full load with its enables. Much of the
low-load power does not follow the traffic. Every stage has 1,188 registers
clocked in every cycle (804 on the free-running clock, 566 of them the table
read-data registers of the exact and ternary units, and the 384 activity
counter registers of bank 7). At about 5.3 uW each (`report_power -instances`
on a sample) they take some 6 mW per stage at either load. The combinational
power of a bypassed stage is still 29.5 mW at 10% load.

Synthesis and timing at the slow corner (1.08 V, 125 C) with the IHP SG13G2
cells, before layout and with an ideal clock, at 96 MHz. A flat synthesis of
the whole design does not fit in the memory of the build machine, so each unit
was synthesized alone, one `make synth SYN_UNITS=<unit>` run each, on this
version. A unit timed alone takes its gated clock inputs (`gclk_*`) as the
clock. The parser and the deparser meet the clock with their pipeline and
program clock gates. The worst path of the parser starts at the epoch bit of a
parse step and runs through the entry bank select of the next step, and that
of the deparser starts at the epoch bit of `dep_md_i` and runs through the
descriptor field select.

| unit | cells | area (um2) | worst setup slack (ns) |
| --- | --- | --- | --- |
| `kmap_stage` (one of eight) | 629,241 | 13.15 M | -0.390 |
| `kmap_mtr` (in every stage) | 34,656 | 0.51 M | -0.022 |
| `kmap_prs` | 760,962 | 11.00 M | +0.917 |
| `kmap_dep` | 529,780 | 6.11 M | +1.608 |
| `kmap_csr` | 15,682 | 0.33 M | +3.265 |

The stage misses the clock on the operand selects of its stateful ALUs, and
the meter alone on its cycle-9 arithmetic, which meets the clock in the stage
run. Both are described in Known issues
(Targets, 96 MHz at the slow corner).
No layout (`make pnr`) has been run.
