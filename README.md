# Dunite-MMSE

Dunite-MMSE is an MMSE MIMO detection block for a 5G NR uplink receiver with up
to 32 antennas, 8 layers and 273 resource blocks. It takes frequency-domain
antenna samples and per-granule channel estimates on AXI4-Stream, computes
unbiased MMSE weights and per-layer SINR in 24-bit block floating point, and
returns equalized layer symbols with their SINR on AXI4-Stream. Slot
configurations are written through AXI4-Lite and committed at slot boundaries
while traffic runs. The target is one 333 MHz clock in ASAP7.

```
 estimates -> dn_hin -> dn_gram -> dn_inv -> dn_filt -> dn_wbank (2 banks) -> dn_eq -> dn_out -> symbols
                 |                               ^                              ^
                 +------------ H store ----------+                              |
 samples   ------------------------------------------------------------ dn_rx -+
 AXI4-Lite -> dn_cfg <-> dn_slot <- slot/symbol strobe                          irq <- dn_out
                 +-----> dn_seq (validation, granule list)
```

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, stream formats, register map, commit and timing rules |
| `doc/arithmetic.rst` | The exact numeric definition that the RTL and the C model share |
| `doc/microarchitecture.rst` | Units, dataflow, pipelines and memories |
| `doc/design_review.rst` | Review cases of the architecture and the test that covers each |
| `doc/testplan.rst` | Coverage measurement, exclusions and the cover points of the top-level tests |
| `sw/dn_mmse_regs.h` | Register header for software |
| `dv/known_issues.txt` | Every failing test, missed target and unbuilt feature, one line each |

## Status

The full path from samples to output runs at 1 to 8 layers, bit-exact
against the C reference model. The top-level tests run 1, 2, 3, 4, 6 and 8
layers at the full size and 1 to 4 layers at the layout size.

| Feature | State |
|---|---|
| AXI4-Lite registers, shadow, active and previous tables, commit lock, validation codes 1 to 4 | Works |
| Slot boundaries, commit at the boundary, 4-bit epoch, `active_epoch` output | Works |
| Estimate intake by slot with source-epoch check, placement, missing and dropped granules, intake close rules | Works, with the lead close at `max(D - INTAKE_LEAD, c + 2)` as the interface defines it |
| Gram matrix, P = 2, 4 and 8 inversion, filter, unbiased weights, SINR (1 to 8 layers) | Works |
| Weight banks with exclusive handshake and expiry at slot `s + 2` | Works |
| Symbol buffer, late release, equalizer, output with TUSER, counters, interrupt | Works |
| Truncated REs (a sample `tlast` before the last beat of an RE) | Output zeroed with `TRUNCATED` (flag 6) and `tlast`, counted with counter 20, checked by `make test-dn_rx` and `make test-dn_out`. `top/truncate` (24 and 32 antennas) checks the flag, counters 5 and 20 and every output beat against the C model |
| Cycle estimate, over-budget rejection (code 5) and `ESTIMATE` register | Works against the specification's recurrence and is within the 5% target on every table of `top/estimate` and `top/estimate_sweep` at both sizes. The unit timing constants it uses are timed by the bound checkers of their units. The upper bound is not proved (listed) |
| Datapath abort, counters 16 to 19, interrupt 8 | Works, checked against the C model by the top-level abort and interrupt tests at both sizes |
| Synthesis | Every unit at full size, all within 3.0 ns before placement, on RTL that has changed since for dn_inv and dn_filt. The paths between groups are timed at full size except those with dn_inv, dn_filt and dn_eq (listed). At the narrow layout size the whole design in one run, every unit and every path between units within 3.0 ns, with dn_inv and dn_filt above the DR-5 cell budget (listed), see `syn/README.rst` |
| Mutants | 30 rows in `make ci`, none waived, see Mutants below |
| Coverage | Runs in `make ci`. 99.5 percent of lines and 99.1 percent of branches of `rtl/`, every unit at 90.9 percent or above (the lines of dn_seq), 73 of 73 cover bins (`.ci/run`) |
| Layout and netlist simulation | `make pnr PNR_UNIT=...`, `make gate-x` and `make gate-sim` exist. `dn_slot`, `dn_out` and `dn_gram` are laid out and pass. `dn_wbank` passes clock tree synthesis and global routing with no hold violation, and its run was ended in detailed routing. `dn_inv` and `dn_filt` are laid out as four and five parts of at most 26,313 cells, none of which is laid out yet, and the other units have no layout. `make gate-x` passes on the whole-design layout-size netlist. `make gate-sim` builds on it in 16 minutes and stops at a read of counter 20, which that netlist predates, after 239,712 passed checks (listed in `dv/known_issues.txt`) |

Every open point is listed in `dv/known_issues.txt` with its reason.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, a C
compiler, ccache and Python 3 with NumPy. The test command is

```
make ci
```

It runs `lint`, `elab` and `formal` side by side, then `coverage` and
`mutants`. `make coverage` runs every test of `make test` on benches built with
coverage, so the test results and the coverage report come from one build of
each bench and one run of each test. CI runs `make ci` through `.ci/run`, which
checks the tools, installs what it can and sets `JOBS` to the number of cores.

Every bench is compiled through ccache with its cache in `BUILD_DIR`, so the
Verilator runtime is compiled once for all benches of a run. Construction code
is compiled at `-O0`, the evaluation code of the top-level bench at `-O1` and
that of the unit benches at `-O0`, because a unit test runs for a few seconds
and its build is most of its cost. The test runner starts the top-level builds
first and never leaves a job waiting on a build that another job has started
while other work is ready. It reports the CPU time of every build and run and
writes them to `BUILD_DIR/coverage/cpu_times.tsv`.

CI must finish `.ci/run` within 60 minutes on a machine with two cores.
`.ci/run` on a clean clone, with an empty `HOME`, `CI=true` and `taskset -c 0,1`
(so `JOBS=2`), passed in 44.0 minutes of wall time and 4,924 CPU seconds. The
other six cores of the build machine were busy with a layout and a synthesis
run at the time. The stages below were measured one at a time at `JOBS=2`
(lint and elab at `-j1`) on the same shared machine, so their wall times are
upper bounds.

| Stage | Make target | CPU seconds | Wall time on the shared machine |
|---|---|---|---|
| Lint and elaboration at seven sizes | `make lint elab` | 165 | 4.7 minutes at one job |
| Proofs | `make formal` | 159 | 3.4 minutes |
| 7 top-level builds and 98 top-level tests | `make coverage` | 1,959 (builds 1,010, tests 949) | 26.5 minutes |
| 31 unit builds, 31 unit tests and the model tests | `make coverage` | 1,523 (builds 1,248, tests 259) | 16.6 minutes |
| 30 mutants and 8 baselines | `make mutants` | 1,493 | 15.8 minutes |
| Whole run on two cores | `.ci/run` | 4,924 | 44.0 minutes |

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and layout-size builds, with the waivers in `lint/` |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Every unit test, the model self-tests and the top-level tests, at fixed seeds, with assertions on and random initial state, on benches built without coverage (`make ci` runs the same tests through `make coverage`) |
| `make test-dn_<unit>` | The unit tests of one unit |
| `make test-top` | The top-level tests at both sizes |
| `make formal` | The SymbiYosys proofs of the commit, epoch, bank handshake, abort and symbol buffer |
| `make synth` | ASAP7 synthesis at full size, unit by unit, with the worst paths of each unit (not run in CI) |
| `make synth-layout` | ASAP7 synthesis of the whole design at layout size (not run in CI) |
| `make pnr PNR_UNIT=dn_<unit>` | ASAP7 layout of one unit at layout size, or of the whole design without `PNR_UNIT`, then `make pnr-report` (not run in CI) |
| `make pnr-report PNR_UNIT=...` | Checks finished layouts for unrouted nets, router DRC violations and negative setup or hold slack at the WC and BC corners (not run in CI) |
| `make gate-x` | Icarus Verilog simulation of the layout-size netlist from an unknown state, failing on an unknown control output after reset (not run in CI) |
| `make gate-sim` | One 4-layer top-level test on the layout-size netlist under Verilator (not run in CI) |
| `make coverage` | Every unit, model and top-level test, each bench built once with line, branch and covergroup coverage, then line and branch figures of `rtl/` in total and per unit and the cover bins of `doc/testplan.rst`. It fails on a failing test that is not a known issue, on a missing data file, on a total or unit figure below 90 percent, on an unhit cover bin and on a wrong exclusion. Part of `make ci` |
| `make mutants` | Each row of `dv/mutants/table.tsv` applied to a copy of the tree and run against its test; a survivor or a row that cannot be judged fails it unless waived |

Set `BUILD_DIR` to keep builds apart, `JOBS` for parallel test runs, and
`ONLY` to a comma-separated list of test-name globs (such as
`ONLY='top/abort_*/layout'`) to run part of a test target.

The shipped builds are the full size (`NANT=32 NLAYER=8 NRB_MAX=273
EQ_ANT_PER_CYCLE=16 GRAM_MACS=32 FILT_MACS=64 INV_II=1`) and the layout size
(`NANT=8 NLAYER=4 NRB_MAX=25 EQ_ANT_PER_CYCLE=1 GRAM_MACS=1 FILT_MACS=1
INV_II=64`). The layout size is as narrow as its own rate allows, so that its
units come close to what the layout flow can take. At 25 PRBs a symbol of
11,880 cycles carries 300 REs and at most 25 granules, and the narrow units
take 16 cycles per RE in the equalizer and about 160 cycles per granule in the
weight path.

Five parameter-range builds cover the rest of the requirements' range of
`NANT`, `NLAYER` and `NRB_MAX` together with the two shipped sizes. `make lint`
and `make elab` check them like the shipped sizes, and `make test-top` runs
one whole-carrier test (`range_l*`) on each at its largest layer count.

| Build | NANT | NLAYER | NRB_MAX | EQ_ANT_PER_CYCLE, GRAM_MACS, FILT_MACS, INV_II | State |
|---|---|---|---|---|---|
| `m8x2x25` | 8 | 2 | 25 | 4, 4, 4, 8 | Lint, elaboration and the 2-layer test pass |
| `m16x3x52` | 16 | 3 | 52 | 8, 8, 9, 4 | Lint, elaboration and the 3-layer test pass |
| `m16x4x106` | 16 | 4 | 106 | 8, 8, 16, 4 | Lint, elaboration and the 4-layer test pass |
| `m24x6x273` | 24 | 6 | 273 | 8, 8, 36, 2 | Lint, elaboration and the 6-layer test pass |
| `m32x8x106` | 32 | 8 | 106 | 16, 32, 64, 1 | Lint, elaboration and the 8-layer test pass |

The 8-layer test runs 11,880-cycle symbols, because 3,000-cycle symbols are
shorter than the weight path of 53 eight-layer granules.

### Symbol length in the top-level tests

The full-size tests run the real symbol of 11,880 cycles. Below the full size
the testbench runs 3,000-cycle symbols when the build keeps up with them, so
that the tests stay short. It takes the cycles that a whole carrier needs from
the build parameters: the cycle estimate of one allocation of `NLAYER` layers
over `NRB_MAX` PRBs at 2-PRB granularity (from the C model), plus
`NANT / EQ_ANT_PER_CYCLE` cycles for every RE of the carrier. When this is
above 3,000 cycles, every symbol is 11,880 cycles long, and the watchdog and a
`+lead` given on the test line are stretched in the same proportion. Without a
`+lead` the intake lead on such symbols is at least that cycle estimate, up to
half a symbol, because a slot whose intake closes by the lead can have most of
its weight path still ahead of it. A test line that gives `+sym_cycles` keeps
its own length. The layout size needs more than 3,000 cycles, because its
equalizer takes 16 cycles per RE, and runs the real symbol.

## Measured results

Each figure names the target that measured it. Targets are those of the
requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Equalized error against double-precision MMSE, 1 and 2 layers, 30 dB SNR, Gram condition up to 30 dB | at most -40 dB | -78.1 to -80.1 dB (full size) | `make test-top` (`top/accuracy/full`) |
| Reported SINR error, up to 30 dB | within 0.3 dB | at most 0.003 dB | `make test-top` (`top/accuracy/full`) |
| Equalized error, 4 and 8 layers, 30 dB SNR, Gram condition up to 30 dB | at most -40 dB | -78.3 dB (4 layers) and -77.6 dB (8 layers) at full size, -75.7 dB (4 layers) at layout size | `make test-top` (`top/accuracy_p48`) |
| Reported SINR error, 4 and 8 layers, up to 30 dB | within 0.3 dB | at most 0.032 dB (4 and 8 layers) | `make test-top` (`top/accuracy_p48`) |
| Sample input stall over two continuous slots, full size, 1 layer, output ready | never | 0 cycles, peak buffer 2,646 of 3,276 REs | `make test-top` (`top/rate_l1/full`) |
| Sample input stall over two continuous slots, full size, 8 layers, output ready | never | 0 cycles, peak buffer 3,276 of 3,276 REs | `make test-top` (`top/rate_l8/full`) |
| Sample input stall as above with the output ready in 70 percent of cycles | reported, no target | 0 cycles, peak buffer 3,276 of 3,276 REs | `make test-top` (`top/rate_l8_bp/full`) |
| Sample input stall over two continuous slots, layout size, 4 layers, 2-PRB, output ready | never | 0 cycles, peak buffer 300 of 300 REs, on 11,880-cycle symbols | `make test-top` (`top/rate_l4/layout`) |
| Filter rate, full size, 1 to 8 layers | at most 40 cycles per granule | 33.0 at every layer count | `make test-dn_filt` |
| Gram rate, full size, 8 layers | at most 36 cycles per granule | 36.0 | `make test-dn_gram` |
| RE latency with weights and output ready, full size | fixed | 24 cycles | `make test-dn_rx` |
| Weight deadline at 2-PRB granularity, full size (bank ready after the last estimate beat) | within one symbol (11,880 cycles) | 2,470 to 3,203 cycles (5 tables, 1 to 8 layers) | `make test-top` (`top/estimate/full`) |
| Weight deadline at 2-PRB granularity, layout size, 4 layers, two continuous slots (bank ready after the last estimate beat) | within one symbol (11,880 cycles) | at most 3,026 cycles | `make test-top` (`top/rate_l4/layout`) |
| Cycle estimate against the measured weight path, full size | measured <= estimate <= 1.05 x measured | 1.000 to 1.008 x measured, 10 of 10 tables within | `make test-top ONLY='top/estimate/*'` (`top/estimate/full`) |
| Cycle estimate against the measured weight path, layout size | measured <= estimate <= 1.05 x measured | 1.000 to 1.002 x measured, 4 of 4 tables within | `make test-top ONLY='top/estimate/*'` (`top/estimate/layout`) |
| Cycle estimate against the measured weight path, 30 random layout-size tables of 1 to 25 granules | measured <= estimate <= 1.05 x measured | 1.000 to 1.031 x measured, 30 of 30 tables within | `make test-top ONLY='top/estimate_sweep/*'` (`top/estimate_sweep/layout`) |
| Cycle estimate against the measured weight path, 10 random full-size tables of 1 to 215 granules | measured <= estimate <= 1.05 x measured | 1.001 to 1.010 x measured, 10 of 10 tables within | `make test-top ONLY='top/estimate_sweep/*'` (`top/estimate_sweep/full`) |
| REs equalized with another epoch's weights under random commits, 1 to 8 layers, output backpressure | zero | 0 of 57,576 output REs over 12 slots at full size (6 random commits applied, 2 in a boundary cycle, 2 one cycle before), 0 of 32,592 over 40 slots at layout size (24 applied) | `make test-top` (`top/reconfig_all/*`) |
| Clock in ASAP7, slow corner, before placement | 333 MHz (3.0 ns) | met by every unit: dn_cfg, dn_slot, dn_seq with dn_seq_est, dn_hin, dn_gram, dn_rx, dn_wbank and dn_out on the current RTL (worst slack 422 ps, in dn_rx), dn_inv (1,047 ps, 1.51 M cells) and dn_filt (784 ps, 1.00 M cells) on their RTL before the layout-size narrowing; dn_eq with 1,086 ps (946,209 cells, synthesized alone with one module per multiply lane) | `make synth` |
| Clock in ASAP7, slow corner, before placement, full size, paths between the default synthesis groups | 333 MHz (3.0 ns) | met among dn_cfg, dn_slot, dn_seq, dn_hin, dn_gram, dn_rx, dn_wbank and dn_out: dn_cfg tables into the dn_hin first-beat decision 1,948 ps, into dn_rx 2,076 ps, worst 1,146 ps (dn_hin granule store into dn_gram). Not timed with dn_inv, dn_filt and dn_eq (listed) | `make synth SYNTH_GROUPS="cfg,slot,seq,hin,rx,wbank,out"` and `SYNTH_GROUPS="slot,hin,gram"`, with `make synth-paths UNIT_PAIRS=1` |
| Clock in ASAP7, slow corner, before placement, layout size, whole design | 333 MHz (3.0 ns) | met by every unit and every path between units, worst slack 863 ps (dn_wbank weight RAM through the bank select into the dn_eq multiply), worst inside a unit 967 ps (dn_filt), 385,995 cells | `make synth-layout` |
| Clock in ASAP7, slow corner, before placement, layout size, data path group (dn_rx, dn_eq, dn_wbank, dn_out) at `EQ_ANT_PER_CYCLE=1` | 333 MHz (3.0 ns) | met, worst slack 909 ps (weight RAM macro through the layer-step select into the dn_eq multiply lane) | `make synth-layout` (`DN_UNITS` data path group) |
| Leaf cells per unit at layout size | about 40,000 per unit (design-review case DR-5), for the layout flow | dn_inv 104,286 (missed), dn_filt 85,343 (missed), dn_cfg 35,679, dn_hin 30,534, dn_wbank 29,971, dn_eq 28,064, dn_seq 24,998, dn_gram 24,930, dn_rx 14,539, dn_out 7,488, dn_slot and top level 163 | `make synth-layout` |
| Control outputs of the layout-size netlist from an unknown state | known on every cycle from the third reset cycle, 0 in reset | 3,240 of 3,240 checks (12 outputs, 14 reset and 256 idle cycles) | `make gate-x` |
| Line and branch coverage of `rtl/`, in total and per unit, and cover bins of `doc/testplan.rst` | at least 90 percent, every bin hit | 99.5 percent of lines and 99.1 percent of branches, every unit at 90.9 percent or above, 73 of 73 bins | `make coverage` (in `make ci`) |
| `.ci/run` on two cores | within 60 minutes | 44.0 minutes, 4,924 CPU seconds | `.ci/run` under `taskset -c 0,1` |
| Top-level test `gran_l4` on the layout-size netlist against the C model | every check passes | 239,712 checks pass, then the read of counter 20 fails (SLVERR) and stops the test, because the netlist was synthesized before counter 20 was added. Build 15 min 51 s at a peak of 7.35 GB, run 44 s | `make gate-sim` |

The proofs in `make formal` cover the commit and epoch logic (k-induction, 11
assertions, 8 antennas, 4 layers, 25 PRBs), the bank handshake (abc pdr,
unbounded) and the abort's effect on the slot contexts and the banks (abc pdr,
unbounded). The abort proof shows that a bank holding weights when an abort
starts is never granted to the equalizer afterwards and never offered as usable
to a later RE.

The symbol buffer proof builds dn_rx with one PRB, so its buffer holds 12 REs
and both pointers wrap every 12 REs. It runs with one beat per RE (8 antennas,
as at layout size) and with two (32 antennas, as at full size). The harness
follows one RE that the solver picks freely, marked in its tag and in the first
lane of each beat, and counts the REs ahead of it. Every property is proven by
2-induction (smtbmc with yices) with no bound on the length of the run:

- REs leave in arrival order, each once and with its own beats in order, and
  no RE is offered that did not arrive.
- The REs in the tagging stages, the RAM and the output register add up to
  those that have arrived and not left, and the pointers, occupancy and input
  flow control agree with them.
- An RE at the front of the buffer past its deadline leaves within 4 + BEATS
  cycles in which the output is ready, also after the stamps wrap and the age
  ticks decide lateness.

The invariants that the induction needs are assertions of the harness. They
give the place of the tracked RE, the markers of every RAM entry, the stamps
and age ticks of the tracked RE and how long it can have waited in each place.
A cover task reaches a full buffer, a pointer wrap, a truncated RE, a late RE
and a wait of exactly the bound. The harness drives one slot with one
allocation that covers every RE and a budget of 2 cycles, and leaves the bank
states, the abort inputs and the output backpressure free. The one-beat proof,
the two-beat proof and the cover task took 13, 27 and 49 seconds of processor
time when run one at a time as `make formal` runs them.

### Mutants

The mutant table `dv/mutants/table.tsv` holds one-line faults on RTL lines that
`scripts/mutants_draw.py` drew with `shuf` from a committed random source, half
in control logic and half in the datapath. Each row gives the old and new text
of its line and the one test that it runs against, named as for `ONLY=`.
`make mutants` first runs each named test on the unchanged tree, then applies
each row to a copy of the tree and runs its test there.

A row is killed only by a failing check, a failing assertion or the bench's
cycle watchdog. A build error, a crash or a wall-clock time-out leaves the row
not judged. A survivor or a row not judged fails the target unless it is one of
at most two rows waived with a reason in `dv/mutants/waivers.tsv`. A row finds
its line at the table's line number or, failing that, as the only line of its
file with the same text. A row whose line is gone or that does not build leaves
the table in a commit of its own, and `scripts/mutants_draw.py --add` then draws
replacement rows, numbered after the highest id so far.

The mutant builds go through ccache, with Verilator's output in separate files,
so that a mutant recompiles only the files it changes. Lint and style warnings
are off in these builds, because a mutant that leaves a signal unused still
builds, but an elaboration-time `$error` stops the build as usual.

The table holds 30 rows, 15 in control logic and 15 in the datapath. M01 and
M07 left it because their lines are gone and M38 because it does not build, and
M31 to M37 and M39 were drawn with `--add` in their place and in place of the
six rows that left earlier. The dn_eq area change then removed the lines of M18
and M32, and M40 and M41 were drawn in their place. On the RTL before that
change `make mutants` with `JOBS=2` and an empty ccache killed 29 rows and
M39 survived every dn_inv bench and was waived, in
17.1 minutes of wall time and 1,851 CPU seconds on the shared build machine.
M40 and M41 were then run alone and killed by `dn_hin/tb_dn_hin`. The whole
table runs in `make ci`, where on a clean clone with 8 jobs it killed 29 rows
and waived M39, in 361 s of wall time and 1,545 CPU seconds. The inverter
bank write change then removed the line of M39, so M39 and its waiver left the
table, and M42 was drawn in its place. Run alone with
`scripts/mutants_run.py --only M42`, it was killed by `dn_hin/tb_dn_hin`. The
intake close change in `dn_hin` then removed the line of M41, and M43 was drawn
in its place. Run alone with `--only M43`, it was killed by `dn_gram/tb_dn_gram`.

| Test | Rows killed |
|---|---|
| `dn_cfg/tb_dn_cfg_small` | M02, M04, M09, M10, M11, M21, M22, M29, M34, M35, M37 |
| `top/axil_scramble/layout` | M36 |
| `dn_inv/tb_dn_inv_psize8` | M03, M05, M12, M23, M25, M27, M28, M30 |
| `dn_eq/tb_dn_eq_serial` | M14, M16, M26 |
| `dn_rx/tb_dn_rx` | M08, M33 |
| `dn_filt/tb_filt` | M24 |
| `dn_hin/tb_dn_hin` | M31, M40, M42 |
| `dn_gram/tb_dn_gram` | M43 |

M36 survived the dn_cfg benches and `top/commit`, whose AXI4-Lite master holds
the last address after a handshake. `top/axil_scramble` runs the commit test
with a master that drives other address, data and strobe values while the
valids are low (`+axil_scramble`), and kills it.

### Cycle estimate

The measured cycles run from the cycle in which the slot's first estimate beat
is accepted to the first cycle in which its weight bank reads ready on the bank
status signals of `dn_bank_if`, with the estimates streaming at one beat per
cycle and no samples. The estimate is the `ESTIMATE` register, which
`top/estimate` also compares with the C model's value for every table.

| Build | Table | Granules | Measured | Estimate | Ratio |
|---|---|---|---|---|---|
| Full | 1 allocation, 1 layer, 2-PRB | 137 | 5,275 | 5,276 | 1.000 |
| Full | 1 allocation, 2 layers, 1-PRB | 273 | 9,765 | 9,766 | 1.000 |
| Full | 16 allocations, 2 layers, 2-PRB | 144 | 5,508 | 5,512 | 1.001 |
| Full | 16 allocations, 1 and 2 layers, 4-PRB | 80 | 3,394 | 3,401 | 1.002 |
| Full | 1 allocation, 8 layers, 1-PRB | 273 | 12,551 | 12,564 | 1.001 |
| Full | 1 allocation, 8 layers, 2-PRB | 137 | 7,505 | 7,510 | 1.001 |
| Full | 1 allocation, 8 layers, 4-PRB | 69 | 4,982 | 4,983 | 1.000 |
| Full | 16 allocations, 1 to 8 layers, 2-PRB | 144 | 6,834 | 6,886 | 1.008 |
| Full | 16 allocations, 8 and 1 layers in turn, 1-PRB | 273 | 10,929 | 10,929 | 1.000 |
| Full | 1 and 8 layers, 2-PRB | 137 | 6,070 | 6,074 | 1.001 |
| Layout | 1 allocation, 2 layers, 2-PRB | 13 | 3,141 | 3,148 | 1.002 |
| Layout | 16 allocations, 1 and 2 layers, 1-PRB | 25 | 5,227 | 5,240 | 1.002 |
| Layout | 1 allocation, 4 layers, 1-PRB | 25 | 6,827 | 6,828 | 1.000 |
| Layout | 16 allocations, 1 to 4 layers, 1-PRB | 25 | 4,976 | 4,982 | 1.001 |

The figures come from `make test-top ONLY='top/estimate/*'`, and every table
is within the target. The estimate has no margin, and it takes the filter
latency and the fixed latencies of the other units as they are, so most tables
are within 0.2%. The slot of 8- and 1-layer allocations in turn is exactly
equal, because the filter runs at its full rate from the slot's first granule
on and that granule meets every fixed latency of the recurrence with nothing
ahead of it. `IRING_HANDOFF` counts a cycle for the filter's bank grant, which
the filter already has when the slot's close reaches it before the first
inverter result, so such slots are a cycle or more above.

`top/estimate_sweep` measures random tables in the same way, 30 at the layout
size and 10 at the full size, from fixed seeds. Every third table is a slot of
one to three granules in one or more allocations, and the others are tables of
1 to 16 allocations with random layer counts, granularities, antenna masks and
uncovered PRBs. The test prints the measured cycles, the estimate and the ratio
of every table, then the lowest and highest ratio. With
`make test-top ONLY='top/estimate_sweep/*'` the ratios are 1.000 to 1.031 at
the layout size and 1.001 to 1.010 at the full size, and every table is within
the target.

### Unit timing constants

The estimate uses fixed unit latencies from `dn_pkg` (`HIN_OPEN_CYCLES`,
`HIN_READ_DELAY`, `gram_latency`, `INV_OPEN_CYCLES`, `IRING_HANDOFF` and
`WBANK_READY_CYCLES`), which the Cycle estimate section of the Arithmetic
chapter lists. The bound checker of each unit times its latency whenever
nothing is ahead of a granule or block, in every unit and top-level test that
contains the unit, and fails on any other value. Each checker prints how many
cases it timed when the test ends, and `top/estimate` times all six at both
sizes.

The deliberate test bugs below were applied to a copy of the tree, never to the
product, to show that a pipeline one cycle longer fails a test.

| Deliberate test bug, applied to a copy | Test | Failure |
|---|---|---|
| `dn_hin_gstore` offers a stored granule to the Gram unit one cycle later, 4 cycles after its last beat | `make test-dn_hin` (`dn_hin/tb_dn_hin`) | `dn_hin_chk: granule not offered 3 cycles after its last beat, HIN_READ_DELAY` |
| `dn_inv_seq` waits one more cycle before it takes a queued block, so a block starts 4 cycles after its closing commit | `make test-dn_inv` (`dn_inv/tb_dn_inv_p2`, `tb_dn_inv_psize`, `tb_dn_inv_psize64` and `tb_dn_inv_psize8`; `tb_dn_inv_units` passes) and `make test-top ONLY='top/estimate/layout'` | `dn_inv_chk: first step 4 cycles after the closing commit, INV_OPEN_CYCLES is 3` |

## Repository

| Folder | Content |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, with the file list `rtl/dn_rtl.f` |
| `dv/checkers/` | Bound assertion checkers |
| `dv/unit/` | Unit testbenches |
| `dv/tb/` | Top-level testbench and its test list |
| `dv/model/` | C reference model with its DPI-C functions |
| `dv/tests/` | Channel-set generator, generated cases and model checks |
| `formal/` | SymbiYosys proofs |
| `syn/` | ASAP7 flow configuration and macro mapping |
| `scripts/` | Test runner, elaboration check and mutant scripts |
