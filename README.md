# Kitchener-MAP

Kitchener-MAP is an eight-stage programmable match-action pipeline for an
automotive zonal gateway switch. It takes the first 128 bytes of each frame on
a 512-bit AXI4-Stream, parses them into a 1,792-bit packet header vector, runs
the vector through eight stages of exact and ternary tables, VLIW actions,
stateful ALUs, meters and counters, and
emits the edited header with a 128-bit descriptor, at one header every two
cycles and a fixed latency of 130 cycles. A 32-bit AXI4-Lite port programs it.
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

The known issues are listed in [doc/known_issues.rst](doc/known_issues.rst).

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
pwr_unit rmw_unit tcam_unit mtr_unit"`), `make -j test` and `make coverage`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the simulation build, slang on the synthesis build |
| `make elab` | Yosys reads the synthesis build and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs on small sizes: the read-modify-write forwarding loop equals sequential update (`kmap_rmw`), ternary entry writes are atomic (`kmap_tcam`) |
| `make test` | unit and top-level tests, ending with a line of passed and failed counts; the tests listed in `dv/known_failures.txt` may fail without failing the run |
| `make test STAGES=2` | the top-level tests on a two-stage build (`build/tb2`, results in `build/test2`) |
| `make coverage` | runs the tests as `make test` does and the unit tests, merges their coverage with `verilator_coverage`, and prints the line and branch points of each `rtl/` file, the total against the 90% target, and the cover points of the test plan (`doc/test_plan.rst`) hit and missed; `COVERAGE=0` builds without coverage |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy, against its named test (top-level tests on the two-stage build, built with `TB_JOBS` jobs at `TB_OPT`); the times of each row go to `build/mutants/summary.tsv` |
| `make mutants-equiv` | eqy proofs that the rows in `MUTANTS_EQUIV` (`dv/mutants/mutants.mk`) are equivalent to the design, not in CI |
| `make synth` | synthesis with the IHP SG13G2 cells and OpenSTA timing, unit by unit (`SYN_UNITS`), not in CI |
| `make power` | OpenSTA power of the eight stages at 10% and full load, from the `kmap_stage` netlist of `make synth` and the logs of `zonal_load10` and `zonal_load100`, not in CI |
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
| zonal program on scapy-built frames | 417 frames (337 forwarded, 80 dropped by the firewall and the policer) agree with the reference model, the scapy expectations and tshark's decode with checksum validation | `make test` (`zonal` frame checks, `frames_check`) |
| proofs | forwarding loop equals sequential update, ternary entry writes atomic, both unbounded | `make formal` |
| mutants of the units with their own tests | the 18 rows killed | `.ci/run` (`make mutants MUTANTS="prs_unit secded pwr_unit rmw_unit tcam_unit mtr_unit"`) |
| mutants of the top level, two-stage build | 17 of the 24 rows run: 14 killed (m01, m02, m03, m04, m06, m08, m09, m11, m12, m16, m17, m18, m26, m29), 3 survived (m05 and m15 waived, m10 equivalent in context but not yet proved); m13 proved equivalent; 6 rows not run (m07, m14, m25, m27, m28, m30, see the known issues) | `make mutants MUTANTS="<id>" TB_JOBS=2 TB_OPT=-O0` for each row (m29 at `-O1`); `make mutants-equiv` |
| clock gating, zonal program at 10% and full load | the three bypassed stages keep banks 1 to 4 and 6 closed in every counted cycle at both loads, and only their carriage gates open for headers | `make test` (`zonal_load10`, `zonal_load100`) |
| coverage | 98.9% of the line and branch points of `rtl/` (592 of 597 lines, 1,085 of 1,098 branches), 78 of the 80 cover points of the test plan | `make coverage` |

No test is listed as a known failure. The misses of the clock and the power
target are in the known issues.

The power target is to be estimated by `make power`, because the gate-level
top-level test cannot run while the flat top level does not synthesize. It runs
OpenSTA `report_power` at the typical corner (1.20 V, 25 C) on the `kmap_stage`
netlist of `make synth`, once for each stage at each load, and adds up the
dynamic power of the eight stages. The activity of a stage comes from the
counters that `zonal_load10` and `zonal_load100` print for it. A gated bank
clock toggles in the cycles in which its gate was open, the registers on it
toggle 0.1 times in each such cycle (`POWER_DATA_ACTIVITY`), the memory enables
are shared evenly by the stage's memories, and the header vector inputs change
with the stage's slot count. Registers on the free-running clock keep the
activity that OpenSTA propagates from these. The estimate has no clock tree,
wiring or glitch power and leaves out the parser, deparser and control unit. It
has no figure yet. Its first run on the stage netlist of this version takes
about three minutes for each of the sixteen stage and load cases and was not
complete when these results were written. The gates of the carriage are counted
together, so each of them takes the open fraction of the whole carriage.

Synthesis and timing at the slow corner (1.08 V, 125 C) with the IHP SG13G2
cells, before layout and with an ideal clock, at 96 MHz. A flat synthesis of
the whole design does not fit in the memory of the build machine, so each unit
was synthesized alone, one `make synth SYN_UNITS=<unit>` run each. The rows
are from `make synth SYN_UNITS=kmap_stage`, `make synth SYN_UNITS=kmap_prs`,
`make synth SYN_UNITS=kmap_dep` and `make synth SYN_UNITS=kmap_csr` on this
version, the parser and deparser with their pipeline and program clock gates.
Both meet the clock, and their worst paths start at a packet's epoch
bit and run through the selection of the epoch's program bank.

| unit | cells | area (um2) | worst setup slack (ns) |
| --- | --- | --- | --- |
| `kmap_stage` (one of eight) | 629,241 | 13.15 M | -0.390 |
| `kmap_mtr` (in every stage) | 34,753 | 0.51 M | -0.132 |
| `kmap_prs` | 760,962 | 11.00 M | +0.917 |
| `kmap_dep` | 529,780 | 6.11 M | +1.608 |
| `kmap_csr` | 15,689 | 0.33 M | +3.265 |

The stage misses the clock by 0.390 ns on the operand selects of its stateful
ALUs, where a high-fanout program word bit is buffered by the synthesis flow as
a chain of single buffers, and the meter alone by 0.132 ns on its cycle-9
arithmetic, both listed as known issues.
No layout (`make pnr`) has been run.
