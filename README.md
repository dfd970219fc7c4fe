# Dunite-MMSE

Dunite-MMSE is an MMSE MIMO detection block for a 5G NR uplink receiver with up
to 32 antennas, 8 layers and 273 resource blocks (PRBs). It takes
frequency-domain antenna samples and per-granule channel estimates on
AXI4-Stream, computes unbiased MMSE weights and per-layer SINR in 24-bit block
floating point, and returns equalized layer symbols with their SINR on
AXI4-Stream. Slot configurations are written through AXI4-Lite and committed
at slot boundaries while traffic runs. The block runs on one 333 MHz clock in
ASAP7.

This is release 1.0. The `VERSION` register at 0x008 reads 0x00000100.

```
 estimates -> dn_hin -> dn_gram -> dn_inv -> dn_filt -> dn_wbank (2 banks) -> dn_eq -> dn_out -> symbols
                 |                               ^                              ^
                 +------------ H store ----------+                              |
 samples   ------------------------------------------------------------ dn_rx -+
 AXI4-Lite -> dn_cfg <-> dn_slot <- slot/symbol strobe                          irq <- dn_out
                 +-----> dn_seq (validation, granule list)
```

## Features

- 512-bit sample and estimate inputs and a 256-bit output on AXI4-Stream, with
  the SINR, epoch and flags of each RE in the output `tuser`
- Up to 16 allocations per slot, each with its own PRB range, 1 to 8 layers,
  1-, 2- or 4-PRB granularity, noise variance and antenna mask
- Shadow and active slot tables, commit at the next slot boundary under a
  4-bit epoch, and rejection of a whole commit with status codes 1 to 5, one of
  them for a cycle estimate above the symbol budget
- Gram matrix, block-recursive Hermitian inversion at padded sizes 2, 4 and 8
  with a determinant floor, filter, unbiased gain and SINR, all bit-exact to
  the C reference model in `dv/model`
- Two weight banks with an exclusive acquire and release handshake
- A one-symbol sample buffer for REs that arrive before their weights, with
  late REs zeroed, flagged and counted
- 21 event counters, 9 interrupt sources and a datapath abort that drains in
  a bounded number of cycles and leaves every AXI handshake whole
- Throughput parameters (`EQ_ANT_PER_CYCLE`, `GRAM_MACS`, `FILT_MACS`,
  `INV_II`) that trade area for rate

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Parameters, ports, stream formats, register map, commit and timing rules |
| `doc/arithmetic.rst` | The numeric definition that the RTL and the C model share, and the cycle estimate |
| `doc/microarchitecture.rst` | Units, dataflow, pipelines and memories |
| `doc/design_review.rst` | Review cases of the architecture and the test that covers each |
| `doc/testplan.rst` | Test list, coverage measurement, exclusions and cover points |
| `syn/README.rst` | ASAP7 synthesis, layout and netlist simulation, with their results |
| `sw/dn_mmse_regs.h` | Register header for software |
| `dv/known_issues.txt` | Every failing test, missed target and open point, one line each |

## Sizes

Two sizes are shipped. The full size is the product. The layout size is the
one that `make pnr` lays out, with the narrowest throughput values that its
units accept, so that each unit comes close to what one layout run can take
(`syn/README.rst` gives the reasons). Five more builds cover the parameter
range of the requirements, and `make lint` and `make elab` check all seven.

| Build | `NANT` | `NLAYER` | `NRB_MAX` | `EQ_ANT_PER_CYCLE` | `GRAM_MACS` | `FILT_MACS` | `INV_II` | Top-level tests that pass |
|---|---|---|---|---|---|---|---|---|
| `full` | 32 | 8 | 273 | 16 | 32 | 64 | 1 | The test list at 1, 2, 3, 4, 6 and 8 layers |
| `layout` | 8 | 4 | 25 | 1 | 1 | 1 | 64 | The test list at 1 to 4 layers |
| `m8x2x25` | 8 | 2 | 25 | 4 | 4 | 4 | 8 | `range_l2` |
| `m16x3x52` | 16 | 3 | 52 | 8 | 8 | 9 | 4 | `range_l3` |
| `m16x4x106` | 16 | 4 | 106 | 8 | 8 | 16 | 4 | `range_l4` |
| `m24x6x273` | 24 | 6 | 273 | 8 | 8 | 36 | 2 | `range_l6` |
| `m32x8x106` | 32 | 8 | 106 | 16 | 32 | 64 | 1 | `range_l8` |

The RTL accepts the range of the Parameters section of `doc/interface.rst`:
`NANT` of 8, 16, 24 or 32, `NLAYER` of 2 to 8 and `NRB_MAX` of 25 to 273, with
`NANT * NLAYER` a multiple of 16. Elaboration stops with an error when
`NLAYER` is outside 2 to 8, `NANT * NLAYER` is not a multiple of 16,
`GRAM_MACS` or `EQ_ANT_PER_CYCLE` does not divide `NANT`, `FILT_MACS` is below
1 or `INV_II` is not a power of two up to 64. A simulation stops at time 0
when an RE takes more than two sample beats (`NANT` above 32) or
`EQ_ANT_PER_CYCLE` does not divide 16.

A top-level test line with `+sym_cycles` sets its own symbol length. The
other tests run the real symbol of 11,880 cycles, except in a range build
whose whole carrier fits 3,000 cycles, which keeps the tests short. The carrier
takes the C model's cycle estimate of one `NLAYER`-layer allocation over
`NRB_MAX` PRBs at 2-PRB granularity plus `NANT / EQ_ANT_PER_CYCLE` cycles per
RE. On 11,880-cycle symbols the watchdog and any `+lead` are stretched in
proportion.

## Status

The full path from samples to output runs at 1 to 8 layers, bit-exact against
the C reference model.

| Feature | State |
|---|---|
| Registers, shadow, active and previous tables, commit lock, validation codes 1 to 4 | Works |
| Slot boundaries, commit at the boundary, 4-bit epoch, `active_epoch` output | Works |
| Estimate intake by slot with source-epoch check, placement, missing and dropped granules | Works, with the lead close at `max(D - INTAKE_LEAD, c + 2)` as the interface defines it |
| Gram matrix, inversion at P = 2, 4 and 8, filter, unbiased weights, SINR | Works at 1 to 8 layers |
| Weight banks with exclusive handshake and expiry at slot `s + 2` | Works |
| Symbol buffer, late release, equalizer, output with `tuser`, counters, interrupt | Works |
| Truncated REs (a sample `tlast` before the last beat of an RE) | Output zeroed with `TRUNCATED` (flag 6) and counted with counter 20, checked against the C model by `top/truncate` at 24 and 32 antennas |
| Cycle estimate, over-budget rejection (code 5), `ESTIMATE` register | Works, within the 5% target on every table of `top/estimate` and `top/estimate_sweep` at both sizes and of `top/estimate_miss` and `top/estimate_ring` at full size. That the estimate is an upper bound rests on these runs (listed) |
| Datapath abort, counters 16 to 19, interrupt 8 | Works, checked against the C model at both sizes |
| Synthesis | Every unit at full size within 3.0 ns before placement, on the release RTL (dn_eq alone with its lane modules), and the paths between units at full size untimed where dn_inv, dn_filt or dn_eq is one end (listed). At layout size the whole design in one run on the release RTL, every unit and every path between units within 3.0 ns, with dn_inv and dn_filt above the DR-5 cell budget (listed) |
| Layout and netlist simulation | `make pnr PNR_UNIT=...` lays out one unit or part. `dn_slot`, `dn_out`, `dn_gram`, `dn_wbank`, `dn_rx`, the `dn_inv` parts `inv_mul2`, `inv_add2` and `inv_inv2` and the `dn_filt` parts `filt_gain`, `filt_pass2` (second run, with a 20 ps hold repair margin) and `filt_pass3`, and `dn_seq` pass (BC hold of `dn_gram` and `dn_wbank` not confirmed, listed). `inv_shell`, `filt_shell`, `filt_pass1`, `dn_eq`, `dn_hin` and `dn_cfg` have no layout yet (listed). `make gate-x` and `make gate-sim` pass on the whole-design layout-size netlist of the release RTL |

Every open point is listed in `dv/known_issues.txt` with its reason.

## Measured results

Targets are those of the requirements, or, where a row says so, the unit
budget that a unit test checks. Each figure names the make target that
measured it, with the test in parentheses.

| Figure | Target | Full size | Layout size | Make target |
|---|---|---|---|---|
| Equalized error against double-precision MMSE, 1 and 2 layers, 30 dB SNR, Gram condition up to 30 dB | at most -40 dB | -78.1 to -80.1 dB | -78.6 to -80.1 dB | `make test-top` (`top/accuracy/*`) |
| Reported SINR error, 1 and 2 layers, up to 30 dB | within 0.3 dB | at most 0.003 dB | at most 0.003 dB | `make test-top` (`top/accuracy/*`) |
| Equalized error, 4 and 8 layers, as above | at most -40 dB | -78.3 dB (4 layers), -77.6 dB (8 layers) | -75.7 to -80.1 dB (4 layers) | `make test-top` (`top/accuracy_p48/*`) |
| Reported SINR error, 4 and 8 layers | within 0.3 dB | at most 0.032 dB | at most 0.003 dB (4 layers) | `make test-top` (`top/accuracy_p48/*`) |
| Sample input stall over two continuous slots, output ready | never | 0 cycles at 1 layer (peak buffer 2,646 of 3,276 REs) and 8 layers (3,276 of 3,276) | 0 cycles at 1 layer and at 4 layers, 2-PRB (peak buffer 300 of 300 REs in both) | `make test-top` (`top/rate_l1/*`, `top/rate_l8/full`, `top/rate_l4/layout`) |
| Sample input stall as above, output ready in 70 percent of cycles | reported, no target | 0 cycles, peak buffer 3,276 of 3,276 REs | not run | `make test-top` (`top/rate_l8_bp/full`) |
| Filter rate (unit budget) | at most 40 cycles per granule at full size, 240 at `FILT_MACS = 1` | 33.0 at 1 to 8 layers | 159.1 at 1 and 2 layers, 161.5 at 3 and 4 | `make test-dn_filt` (`tb_filt_full`, `tb_filt_layout`) |
| Gram rate (unit budget) | at most 36 cycles per granule at full size and 8 layers, 80 at `GRAM_MACS = 1` and 4 layers | 36.0 | 80.0 | `make test-dn_gram` (`tb_dn_gram`) |
| RE latency, weights and output ready | fixed | 24 cycles | not measured | `make test-dn_rx` (`tb_dn_rx_rate`) |
| Weight deadline at 2-PRB granularity, last estimate beat to bank ready | within one symbol (11,880 cycles) | 2,470 to 3,203 cycles (5 tables, 1 to 8 layers) | at most 3,026 cycles (4 layers, two continuous slots) | `make test-top` (`top/estimate/full`, `top/rate_l4/layout`) |
| Cycle estimate against the measured weight path | measured <= estimate <= 1.05 x measured | 1.000 to 1.011 x (10 of 10 tables), 1.001 to 1.010 x (10 of 10 random tables), 1.001 to 1.007 x (3 of 3 random tables of `top/estimate_miss/full`), 1.000 to 1.007 x (9 of 9 random tables of `top/estimate_ring/full`) | 1.000 to 1.002 x (4 of 4 tables), 1.000 to 1.031 x (30 of 30 random tables) | `make test-top ONLY='top/estimate*'` |
| REs equalized with another epoch's weights, random commits, 1 to 8 layers, output backpressure | zero | 0 of 57,576 REs over 12 slots (6 commits applied, 2 in a boundary cycle, 2 one cycle before) | 0 of 32,592 REs over 40 slots (24 commits applied) | `make test-top` (`top/reconfig_all/*`) |
| Clock in ASAP7, slow corner, before placement | 333 MHz (3.0 ns) | met by every unit (table below), paths between units partly timed (see Status) | met by every unit and every path between units (table below) | `make synth`, `make synth-layout` |
| Leaf cells per unit, for the layout flow | about 40,000 (design-review case DR-5) | not applicable | missed by dn_inv and dn_filt, every other unit within (table below) | `make synth-layout` |
| Control outputs of the netlist from an unknown state | known from the third reset cycle, 0 in reset | not applicable | 3,240 of 3,240 checks (12 outputs, 14 reset and 256 idle cycles) | `make gate-x` |
| Top-level test `gran_l4` on the netlist against the C model | every check passes | not applicable | 240,354 of 240,354 checks, 1,584 of 1,584 output beats exact | `make gate-sim` |

Layout (`make pnr`): see `syn/README.rst`. The Status table above gives the
layout state of each unit.

The synthesis figures per unit come from `syn/README.rst`, which gives the run
and the RTL of each row. Slack is the setup slack at the slow corner against
3,000 ps, before placement and with no wire load.

| Unit | Leaf cells, full size (`make synth`) | Slack (ps), full size | Leaf cells, layout size (`make synth-layout`) | Slack (ps), layout size |
|---|---|---|---|---|
| `dn_cfg` | 35,613 | 1,802 | 36,265 | 1,834 |
| `dn_slot` and top level | 163 | 1,848 | 163 | 1,814 |
| `dn_seq` | 28,571 | 1,445 | 25,361 (`make synth-layout DN_UNITS=dn_seq`) | 1,415 |
| `dn_hin` | 152,331 | 1,678 | 30,501 | 1,640 |
| `dn_gram` | 248,012 | 1,153 | 24,934 | 1,233 |
| `dn_inv` | 911,250 | 1,043 | 105,312 | 1,293 |
| `dn_filt` | 992,020 | 707 | 86,166 | 1,015 |
| `dn_wbank` | 85,776 | 2,205 | 30,000 | 1,623 |
| `dn_rx` | 34,716 | 367 | 14,696 | 1,835 |
| `dn_eq` | 946,209 (synthesized alone) | 1,086 | 27,880 | 909 |
| `dn_out` | 7,577 | 2,064 | 7,577 | 1,832 |
| Whole design | not synthesized in one run | not timed | 388,510 | 909 |

Results of the whole suite:

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Line and branch coverage of `rtl/`, in total and per unit, over all seven builds, and the cover bins of `doc/testplan.rst` | at least 90 percent, every bin hit | 99.8 percent of lines, 99.3 percent of branches, each unit at 96.9 percent or above (the branches of dn_out), 73 of 73 bins | `make coverage` (in `.ci/run`) |
| Mutants killed | 30 rows, at most two waived | 30 of 30 killed, none waived | `make mutants` (in `.ci/run`) |
| Proofs | every property proved, every cover reached | 9 of 9 tasks of the 4 proofs pass (see Formal proofs) | `make formal` (in `.ci/run`) |
| `.ci/run` on two cores (`taskset -c 0,1`, `JOBS=2`) | the half hour that CI aims at | 62.0 minutes of wall time, 6,449 CPU seconds, with a layout on the other six cores and, for its last 20 minutes, another `.ci/run` (missed, listed) | `.ci/run` |
| `.ci/run` on eight cores (`JOBS=8`) | the half hour that CI aims at | 18.4 minutes of wall time, 5,837 CPU seconds, with nothing else running | `.ci/run` |

### Not run

- The full-size paths between units where dn_inv, dn_filt or dn_eq is one end,
  and the synthesis of the odd layer counts (`NLAYER` 3, 5 and 7).
- `make pnr` of `inv_shell`, `filt_shell`, `filt_pass1`, dn_eq, dn_hin and
  dn_cfg to a finished layout, and of the whole design.
- The RE latency and the rate under 70 percent output backpressure at the
  layout size, because their tests run at the full size only.
- Narrow filter shapes other than `FILT_MACS` 1 at 4 layers and 12 at 6
  layers, which come from the same code (listed).
- A proof of the cycle estimate's upper bound, which rests on the tables run.

## Build and test

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, a C
compiler, ccache and Python 3 with NumPy. The test command is

```
make ci
```

It runs `lint`, `elab` and `formal` side by side, then `coverage` and
`mutants`. `make coverage` runs the tests of `make test` on benches built with
coverage, and the test results and the coverage report come from one build of
each bench and one run of each test. CI runs `make ci` through `.ci/run`,
which checks the tools, installs what it can and sets `JOBS` to the number of
cores.

Each bench is compiled through ccache with its cache in `BUILD_DIR`, and the
Verilator runtime is compiled once per run. The top-level benches compile
their evaluation code at `-O1` and the unit benches at `-O0`, because a unit
test runs for a few seconds and its build is most of its cost. The runner
writes the CPU time of every build and run to
`BUILD_DIR/coverage/cpu_times.tsv`. The stages below were measured one at a
time at `JOBS=2` on a shared 8-core machine. Their wall times are upper
bounds, because other jobs ran beside them.

| Stage | Make target | CPU seconds | Wall time |
|---|---|---|---|
| Lint and elaboration at seven sizes | `make lint elab` | 165 | 4.7 minutes at one job |
| Proofs | `make formal` | 159 | 3.4 minutes |
| 7 top-level builds and 98 top-level tests | `make coverage` | 1,959 | 26.5 minutes |
| 31 unit builds, 31 unit tests and the model tests | `make coverage` | 1,523 | 16.6 minutes |
| 30 mutants and 8 baselines | `make mutants` | 1,493 | 15.8 minutes |

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the seven builds, with the waivers in `lint/` |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | Every unit, model and top-level test at fixed seeds, with assertions on and random initial state, without coverage |
| `make test-dn_<unit>` | The unit tests of one unit |
| `make test-top` | The top-level tests of all seven builds |
| `make formal` | The SymbiYosys proofs |
| `make coverage` | Every test of `make test` with line, branch and covergroup coverage, then the report of `doc/testplan.rst` |
| `make mutants` | Each row of `dv/mutants/table.tsv` applied to a copy of the tree and run against its test |
| `make synth` | ASAP7 synthesis at full size, unit group by unit group, with the worst paths (not in CI) |
| `make synth-layout` | ASAP7 synthesis of the whole design at layout size (not in CI) |
| `make pnr PNR_UNIT=dn_<unit>` | ASAP7 layout of one unit or part at layout size, then `make pnr-report` (not in CI) |
| `make gate-x` | Icarus Verilog simulation of the layout-size netlist from an unknown state (not in CI) |
| `make gate-sim` | One 4-layer top-level test on the layout-size netlist under Verilator (not in CI) |

Set `BUILD_DIR` to keep builds apart, `JOBS` for parallel test runs, and
`ONLY` to a comma-separated list of test-name globs (such as
`ONLY='top/abort_*/layout'`) to run part of a test target.

## Verification

### Formal proofs

| Proof | Properties | Method and size |
|---|---|---|
| `formal/dn_commit` | Commit and epoch logic, 11 assertions | k-induction at 8 antennas, 4 layers and 25 PRBs |
| `formal/dn_wbank` | Bank handshake, exclusive ownership and expiry at slot `s + 2` | abc pdr, unbounded |
| `formal/dn_abort` | A bank that holds weights when an abort starts is not granted to the equalizer afterwards and not offered as usable to a later RE | abc pdr, unbounded |
| `formal/dn_rxbuf` | RE order, conservation and the leave bound of the symbol buffer (`doc/microarchitecture.rst`) | 2-induction with smtbmc and yices, unbounded, on a 12-RE buffer at one and two beats per RE |

### Mutants

`dv/mutants/table.tsv` holds 30 one-line faults, 15 in control logic and 15 in
the datapath, on RTL lines that `scripts/mutants_draw.py` drew with `shuf` from
a committed random source. Each row gives the old and new text of its line and
the one test it runs against. `make mutants` runs each named test on the
unchanged tree, then applies each row to a copy of the tree and runs its test
there. A row is killed only by a failing check, a failing assertion or the
bench's cycle watchdog. A build error, a crash or a wall-clock time-out leaves
the row not judged, and a survivor or a row not judged fails the target unless
it is waived with a reason in `dv/mutants/waivers.tsv` (at most two, none at
present). A row whose line is gone or that does not build leaves the table in
a commit of its own, and `scripts/mutants_draw.py --add` draws its
replacement, numbered after the highest id so far. M31 to M46 were drawn this
way.

| Test | Rows killed |
|---|---|
| `dn_cfg/tb_dn_cfg_small` | M02, M04, M09, M10, M11, M21, M34, M35, M44 |
| `top/axil_scramble/layout` | M36 |
| `dn_inv/tb_dn_inv_psize8` | M03, M05, M12, M23, M25, M27, M28, M30 |
| `dn_eq/tb_dn_eq_serial` | M14, M16, M26 |
| `dn_rx/tb_dn_rx` | M08, M33 |
| `dn_filt/tb_filt` | M24 |
| `dn_hin/tb_dn_hin` | M31, M40, M42 |
| `dn_gram/tb_dn_gram` | M43, M45 |
| `dn_wbank/tb_wbank` | M46 |

M36 survived the dn_cfg benches and `top/commit`, whose AXI4-Lite master holds
the last address after a handshake. `top/axil_scramble` drives other address,
data and strobe values while the valids are low (`+axil_scramble`) and kills
it.

### Cycle estimate

The measured cycles run from the cycle in which the slot's first estimate beat
is accepted to the first cycle in which its weight bank reads ready on
`dn_bank_if`, with the estimates streaming at one beat per cycle and no
samples. The estimate is the `ESTIMATE` register, which `top/estimate` also
compares with the C model for each table. The figures come from
`make test-top ONLY='top/estimate/*'`.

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

The estimate has no margin and takes the filter latency and the fixed
latencies of the other units as they are, so most tables are within 0.2%.
`top/estimate_sweep` measures random tables in the same way from fixed seeds,
30 at the layout size and 10 at the full size, a third of them slots of one to
three granules. It prints the measured cycles, the estimate and the ratio of
each table.

The fixed unit latencies of the estimate are the unit timing constants of
`dn_pkg`, listed in the Cycle estimate section of `doc/arithmetic.rst`. The
bound checker of each unit times its latency whenever nothing is ahead of a
granule or block, in each test that contains the unit, and fails on any other
value. `GRAM_REFILL_CYCLES` and `INV_ROOM_CYCLES` stand for a wait on a full
ring of 64 granules instead, so they are timed only in slots of more than 64
granules, which the layout size cannot hold. The deliberate test bugs below
were applied to a copy of the tree, never to the product, to show that a
pipeline one cycle longer fails a test.

| Deliberate test bug, applied to a copy | Test | Failure |
|---|---|---|
| `dn_hin_gstore` offers a stored granule to the Gram unit one cycle later, 4 cycles after its last beat | `make test-dn_hin` (`dn_hin/tb_dn_hin`) | `dn_hin_chk: granule not offered 3 cycles after its last beat, HIN_READ_DELAY` |
| `dn_inv_seq` waits one more cycle before it takes a queued block, so a block starts 4 cycles after its closing commit | `make test-dn_inv` (`tb_dn_inv_p2`, `tb_dn_inv_psize`, `tb_dn_inv_psize64` and `tb_dn_inv_psize8`, while `tb_dn_inv_units` passes) and `make test-top ONLY='top/estimate/layout'` | `dn_inv_chk: first step 4 cycles after the closing commit, INV_OPEN_CYCLES is 3` |
| `dn_inv` releases the input ring slot of a granule 2 cycles after its last result | `make test-dn_inv ONLY='dn_inv/tb_dn_inv_p2'` | `dn_inv_chk` assertion `a_free_time` (`INV_FREE_CYCLES`) |
| `dn_filt_load` releases the output ring slot of a granule one cycle later | `make test-dn_filt ONLY='dn_filt/tb_filt_full'` | `dn_filt_chk: output ring slot released 1 cycles from its due cycle, Ld(L) - FILT_FREE_LEAD` |

## Repository

| Folder | Content |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, with the file list `rtl/dn_rtl.f` |
| `dv/checkers/` | Bound assertion checkers |
| `dv/unit/` | Unit testbenches |
| `dv/tb/` | Top-level testbench and its test list |
| `dv/model/` | C reference model with its DPI-C functions |
| `dv/tests/` | Channel-set generator, generated cases and model checks |
| `dv/gate/` | Netlist testbench and cell models |
| `formal/` | SymbiYosys proofs |
| `syn/` | ASAP7 flow configuration and macro mapping |
| `scripts/` | Test runner, elaboration check and mutant scripts |
