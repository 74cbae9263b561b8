# Cornettin-MBIST

Cornettin-MBIST is the memory self-test and repair subsystem of a 1 MiB,
16-way, 8-bank coherent device cache. It owns the cache's 176 SRAM arrays
(128 data, 32 tag and 16 snoop-filter arrays), presents them to the cache
controller as eight bank ports, and tests and repairs them with March
algorithms, redundancy analysis over four spare rows and one spare I/O per
array, eFuse records and a serial repair chain. The field build also tests
the data arrays under live traffic with a transparent March and records
coherence events. Both builds run a logic BIST of the cache controller over
its 32 scan paths.

```
   TAP (tck)        APB4, irq (field)                     eFuse
       |                 |                                  |
  +----v-----------------v---+                    +---------v--------+
  | TAP, TCK crossing,       |                    | fuse controller  |
  | arbiter, registers,      |                    | (CRC on MISR)    |
  | result file, interrupt   |                    +---------+--------+
  +----+-------------+-------+                              |
       |             |                           +----------v----------+
  +----v------+  +---v-----------+  soft repair  | repair image, chain |
  | scheduler |  | online engine +-------------->| distribution        |
  +--+-----+--+  | (field)       |               +----+-----------^----+
     |     |     +---+-------+---+                    | chain,    | chain
  +--v---+ |         |       | way lock               | entry     | check
  |March | |         |       +---------> cache        | load      |
  |+ ROM | |         | slices               controller|           |
  +--+---+ |         |                                |           |
     |     |    +----v--------------------------------v-----------+---+
     +-----+--->| 8 bank ports: online port (field), 4 compare slots, |<--> cache
                | 22 collars with their arrays                        |     controller
                +-------------------------+---------------------------+
                                          | 32 fail lanes
                             +------------v-----------+
                             | fail lanes, redundancy |
                             | analysis               |
                             +------------------------+

  spare data arrays 176 to 179, one between the two banks of each pair

  coherence events (field) ---> recorder (FIFO, 1,024 x 64 records, MISR)

  cache controller's 32 scan paths, root clock gate, reset <---> logic BIST
                                    (PRPG, phase shifter, masks, MISR)
```

This version is release 1.2 with low-voltage retention screening added to
both builds. Release 1.2 added shared spare arrays: four spare data arrays,
one per pair of banks, that replace a data array whose defects exceed its own
spare rows and spare I/O, with migration of a live way to its spare in the
field build. Version 1.1 added the logic BIST of the cache controller. Every
block is laid out on this version's RTL. The screening is not yet a release:
it has no planted bugs, cover points or gate-level run of a screen of its
own, and the known issues at the end list what it misses. Every measured
figure in this file comes from the make target named beside it, and the text
says which sources it ran on.

## Features

- Eight bank ports (data, tag, snoop filter) with one request per cycle and
  read data in the next cycle. Row remap and I/O shift hide the repair.
- Four compare slots per bank, one per fail lane, shared by the arrays that
  are never active together. Each collar keeps only its enables, read
  select, active bit and a repair register on a gated clock.
- March engine with MATS+, March X, March C- and March B in ROM (exactly 5n,
  6n, 10n and 17n), a programmable table of 16 elements with pause elements,
  ascending, descending and either-direction addressing, row-fast and
  column-fast order, and solid, checkerboard, stripe and intra-word
  backgrounds. A RUN and its retests use the table as it was at the start.
- Sessions of one array type under a budget of 1 to 32 concurrently active
  arrays, taken in a session order with one array per lane, with the
  power-on flow (fuse load, March C- or an initialization sweep, analysis,
  retests, overflow reruns, repair load and check).
- 32 fail lanes and a redundancy analysis that decides must-repairs during
  the test, tests spares before use, reallocates bad spares and finds the
  repair with the fewest spares. The repeat-run rule separates hard defects
  (fuse candidates) from transients.
- Four shared spare data arrays (ids 176 to 179), each serving a pair of
  banks. A spare is an ordinary repairable data array with its own collar,
  tested through its home bank as a type of its own. After a pass, a data
  array that is still unrepairable gets its pair's spare (a need seen in
  both runs first, then the lower id), and the map is held in the spare
  collar, the repair image and an array-map fuse record. The bank sends the
  replaced way's requests to the spare with read data in the next cycle.
  In the field build the online engine moves a live way onto the spare after
  a hard fault that soft repair cannot cover, or on command: a spare test, a
  copy under the way lock checked by both MISRs, and a one-cycle switch.
- Fuse records with a seal bit and a CRC from the signature unit, appended by
  command and merged at power-on.
- IEEE 1149.1 TAP with IDCODE, BYPASS and register access, and a
  four-phase crossing to the cache clock.
- Logic BIST of the cache controller in both builds (STUMPS): a 32-bit PRPG
  through a phase shifter into 32 registered scan paths, a mask per path, a
  32-bit MISR, shift pulses every 1, 2, 4 or 8 cycles, dead cycles around
  one or two at-speed captures, the controller's root clock gate and reset,
  and the repeat-run rule (the same wrong signature twice is HARD, a
  different one UNSTABLE). It runs by CTRL.LBIST like RUN, or at power-on by
  the `i_lbist_on_reset` strap with settings given as top-module parameters.
  The bank ports, the online engine and the recorder stay quiet during a
  session. Control and observation point cells (`cnm_tp_ctrl`,
  `cnm_tp_obs`) are supplied for the controller's netlist.
- Low-voltage retention screening. A pause element can be a low-voltage
  pause, and ALGO 4 is the retention algorithm ⇑(w0) LV ⇑(r0,w1) LV ⇑(r1)
  (4n). In the field build the March engine asks the chip's power
  controller for a retention level through a four-phase handshake
  (`o_ret_req`, `o_ret_level`, `i_ret_ack`), counts RET_PAUSE cycles from
  the acknowledge, and adds exactly 8 cycles per pause. Weak cells go through
  the ordinary analysis, repeat-run rule and repair, and a spare failing in
  a screen is retired with a record that names its column. A hold handshake
  (`i_pm_hold_req`, `o_pm_hold_ack`) takes the arrays away from the online
  engine before the chip's idle states lower their supply. One registered
  not-nominal flag keeps every array chip enable and port ready low while
  the supply may be away from nominal, and handshake timeouts and protocol
  breaks set RET_ERR and an interrupt. In the factory build a low-voltage
  pause is a plain pause of RET_PAUSE cycles.
- Field build: APB4 slave sharing the registers with the TAP, one interrupt,
  an online engine that runs transparent March slices on one data array at a
  time with cycle stealing, abort and restore on write hits, a way lock,
  retest and soft repair through a one-cycle entry load, and a recorder of
  coherence events with filters, loss records, trigger, freeze and a stream
  MISR.

The design is specified in [doc/interface.rst](doc/interface.rst) and the
testbench's cache controller model in [doc/cc_model.rst](doc/cc_model.rst).
The review of the architecture is in
[doc/design_review.rst](doc/design_review.rst) and the test plan in
[doc/test_plan.rst](doc/test_plan.rst). Software sees the
registers through [sw/cnm_mbist_regs.h](sw/cnm_mbist_regs.h), which a test
keeps equal to the package.

## Builds

| Build | Top | File list | Contents |
|---|---|---|---|
| factory | `cnm_mbist_factory` | `rtl/factory.f` | TAP access only, with the logic BIST |
| field | `cnm_mbist_field` | `rtl/field.f` | everything, with APB4, interrupt, online test, way lock, recorder and the power controller's screen and hold handshakes |

## Use

```
make lint elab test      # lint, elaboration check and tests, both builds
make regress             # the tests of CI and the long runs of dv/*/regress.txt
make coverage            # line, branch and cover-point figures of the test runs
make formal              # SymbiYosys proofs of dv/formal
make mutants             # planted-bug runs of dv/mutants/mutants.tsv
make synth               # full-size synthesis of the factory build
make synth BUILD=field   # the same for the field build
make poweron             # power-on cycles at budget 16
make repair-maps         # 10,000 seeded fault maps of the analysis
make repair-beyond       # maps beyond an array's spares, taken by the pair's spare
make online-all          # online pass over all 128 data arrays, before a release
make snoop-latency       # cycles that online test adds to a snoop
make model               # Murphi models of the way lock and online port (rumur)
make lbist-faults        # stuck-at fault grading of the logic BIST (outside CI)
make pnr equivalence gls # layout, equivalence and gate-level runs (outside CI)
make pnr-whole_field     # one layout run of the whole field build (outside CI)
```

The commands of the team's synthesis, layout, simulation and equivalence
tools, and which tool runs each step, are in [tools/](tools/README.rst).

A planted bug that its test does not catch is counted as equivalent only
when every proof named after it in `dv/mutants/equiv/` passes, and the
runner reruns those proofs on its own copy of `rtl/` each time. An `.eqy`
file compares the unit and its mutated copy with eqy. A reset value that
no output ever shows cannot be proved that way, because eqy splits the
design at matched registers and takes each partition's inputs as free. For
those the `.sby` file is a miter in SymbiYosys instead: the unit and its
mutated copy start from one power-up state, get the same free inputs with
reset asserted in the first cycle, and must agree on every output from then
on (m28 on the TAP, m43 on one online port). m41 holds the restore walk's
first-word flag at 1, which turns each later restore step into a restore
start. Only a port can tell the two apart, and only while it is active and
not restoring, so its miter is the online engine with its eight ports at
8-word ways. That miter also asserts lemmas that bound where the copies
may differ, and k-induction proves them with the outputs in two steps. A
proof that fails or runs past the runner's limit leaves its row a survivor.

Every test runs in Verilator, whose models are built once each with line
and branch coverage of the RTL on, so the test runs also give the coverage
data. One model serves every test of a testbench, whatever its plusargs:
the top-level tests of each build share `tb_factory` or `tb_field`, and the
logic BIST unit tests choose the controller with the module's default reset
settings by `+DEFAULTS`. Verilator copies a module's task or function into
every call, so test steps that are called more than once are static tasks
of classes. The APB and cache controller models keep the bodies of their
most used calls (`transfer`, `new_txn`, `random_traffic`) in a class
behind same-named module tasks, and the reference model's pure
functions that tests call most carry Verilator's `no_inline_task`
comment. A test runs in the simulator as well where that adds a check: the
unit tests, and a few top-level tests with a four-state run, as the
comments in the test lists say.

The SRAM models in `dv/models/` are no looser than the platform's own
models. Read data is unknown after a cycle in which the macro was not read
(chip or read enable low), and after a write or a read of the word being
written. In Verilator it is a new pseudo-random word each time, so a unit
that uses a macro's read data later than the cycle after the read fails in
both simulators. The analysis keeps the register-file read enabled on the
lane while its final allocation uses the word.

## CI

CI (`.ci/run`) runs `make ci`, which starts lint, elab, test, formal and
mutants under one parallel make of NPROC jobs (every core unless NPROC is
set), and coverage once the tests have ended. The test runner and every
Verilator model build take their job slots from that make's jobserver. The
runner calls each model's make itself, because Verilator's own build step
runs make with `-j 1`. A model of less than 16 MB of C++ (every unit
testbench) is compiled as one unit, and the two top-level models file by
file. Each build and test runs in a session of its own, and a stop signal
to the runner ends them with it. Each check leaves its log and exit status
in `build/ci/`, and the run
prints the minutes of every check and of the whole run before its closing
line `N passed, N failed`, in which every target other than `test` counts
as one check.

A test is one line of a `dv/*/tests.txt` file
(`<name> <file list> <top> <both|sim|verilator> [plusargs]`). It passes when
the simulator exits 0 and prints `PASS <name>`. A line that starts with
`#known` is a listed known issue: it runs and is reported but not counted.
The same holds for the proofs listed in `dv/formal/known.tsv`, the coverage
gaps in `dv/coverage/known_gaps.tsv` and the planted-bug survivors in
`dv/mutants/known.tsv`. `make regress` runs the lists of CI together with
the lines of `dv/*/regress.txt`, which have the same form. A test may sit
in both with other simulators on each line, as `field_rec_basic` does.

### What CI runs

CI runs every unit test, and at the top level of each build the tests of
each feature above, of each review finding that names a top-level test, of
each reset case (`rst_n` alone, `trst_n` alone, in mid-traffic, and an
access in the first cycle after), and of the measured targets: the three
power-on populations at budget 16, the snoop latency, and the 10,000 seeded
fault maps (`ra_random_full`, a unit test). The long R36 test
`spare_r36_budgets` runs in CI as its short form `spare_r36_short`, two of
its six RUNs. Coverage is measured on these runs alone.

`make regress` adds the other 75 top-level tests, among them
`vinfra_faults`, the full `spare_r36_budgets` and `online_march_b`, the
four-state runs of top-level tests in the simulator, and `chain_top`. CI
still runs `chain_top` as the baseline of planted bugs m23 and m59, which
the planted-bug check needs to pass. `make regress` must pass in full
before a release.

| Run | Make target | What CI keeps |
|---|---|---|
| top-level tests beyond those above, `dv/*/regress.txt` | `make regress` | a test per feature, review finding, reset case and target |
| four-state top-level runs in the simulator | `make regress` | the unit tests in four states |
| `online_clean_all` | `make online-all` | slices on a few arrays in the online tests |
| stuck-at fault grading | `make lbist-faults` | the sample `lbist_faults_sample` |
| Murphi models | `make model` | |
| synthesis, layout, equivalence, gate level | `make synth`, `make pnr equivalence gls` | `make elab` |

The simulator counts no coverage, so the four-state runs add checks but no
coverage figure. `make poweron`, `make repair-maps` and `make snoop-latency`
run their tests on their own to print their figures, `make poweron` from
both lists of `dv/top`.

### CI time

CI must end within 60 minutes on two cores, and its own limit is 120. The
commands that measure it, how the list of CI was chosen, the measured runs of
this version and the timings of earlier versions are in
[doc/signoff.rst](doc/signoff.rst).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Logic outside the macros, factory build | at most 2.5% of 477,103 um2 (11,928 um2) | 19,006 um2, 3.98% (missed); 4.09% of the 176 cache arrays' 464,347 um2 | `make synth` |
| Logic outside the macros, field build | at most 5% of 477,103 um2 (23,855 um2) | 23,568 um2, 4.94%; 5.08% of the 176 cache arrays' 464,347 um2 (23,217 um2 at 5%, over by 351 um2) | `make synth BUILD=field` |
| Low-voltage retention screening: handshake controller, registers and copies, pause counter, analysis rules | at most 250 um2 field, 80 um2 factory | 184 um2 field (met), 116 um2 factory (missed), each the growth of the whole build over the same run on the sources before the feature (23,336.6 and 18,911.0 um2) | `make synth BUILD=field`, `make synth` |
| Shared spare arrays: four spare collars with their request multiplexers, allocation, migration unit | at most 600 um2 (field build) | 433 um2 factory, 495 um2 field | `make synth`, `make synth BUILD=field` |
| Logic BIST controller with its register decode | at most 350 um2 | 300 um2 factory, 293 um2 field | `make synth`, `make synth BUILD=field` |
| Setup slack at the slow corner, `clk` 2,500 ps | 0 or better | +57 ps factory, +93 ps field | `make synth`, `make synth BUILD=field` |
| Setup slack at the slow corner, `tck` 20,000 ps | 0 or better | +5,674 ps factory, +5,740 ps field | `make synth`, `make synth BUILD=field` |
| Power-on at budget 16, stated population | at most 150,000 cycles | 99,314 cycles | `make poweron` |
| Power-on at budget 16, column-fault-heavy population | at most 150,000 cycles | 104,794 cycles | `make poweron` |
| Power-on at budget 16, stated population and a dead data array in each pair, every spare taking a way | at most 150,000 cycles | 120,362 cycles, each way served by its spare | `make poweron` (`spare_poweron_cycles`) |
| Power-on at budget 16, stated population, with the logic BIST strap | none (reported beside the limit) | 100,077 cycles, the session passing | `make poweron` (`top_poweron_cycles_lbist`) |
| Logic BIST stuck-at coverage of the controller model at 256 patterns, over the faults not proved untestable | at least 95% | 97.00% (84.46% over all 12,568 faults, 96.29% without control points) | `make lbist-faults` |
| Seeded repairable fault maps repaired | at least 99% of 10,000 | 10,000 of 10,000, each with the fewest spares | `make repair-maps` |
| Seeded maps beyond an array's spares, one data array per pair, taken by the pair's spare | none stated (each as the reference model predicts) | 24 of 24 taken by the spare, as the reference model predicts (six power-ons, a quarter of the spares carrying a repairable map of their own) | `make repair-beyond` (`spare_beyond_maps`, six rounds) |
| MISR aliasing, 200 responses, 5% bit errors, 100,000 trials | within 20% of 2^-n | 6.27% at 4 bits, 0.367% at 8 bits | `make test` (`tb_cnm_signature`) |
| Low-voltage pause: cycles the March engine adds beyond RET_PAUSE and the two acknowledge delays | at most 8 | exactly 8 at every pause, and the screen at budget 16 longer than the same RUN without pauses by the specification's formula | `make test` (`field_screen_overhead`) |
| Field power-on: first array access after `rst_n` with the acknowledge low | none stated (about RET_ACK_MAX) | 68 cycles; the power-on without BIST ends after 23,421 cycles | `make test` (`field_ret_poweron`) |
| Cycles that online test adds to a snoop | at most 8 | 2 (worst snoop 4 cycles against 2 with the engine off, 92,314 snoops under full read traffic, through every phase of a slice at ONL_STARVE 1 and 4) | `make snoop-latency` (`online_snoop_latency`, Verilator) |
| Line coverage of the RTL, both builds | at least 90% | 99.1% (4,637 of 4,677) merged over the Verilator runs of the CI lists alone | `make test`, then `make coverage` (in the two-core `.ci/run` of this version) |
| Branch coverage of the RTL, both builds | at least 90% | 97.8% (1,988 of 2,032); of the test plan's cover points, the three migration stops by command in step 0 are unhit and listed in `dv/coverage/known_gaps.tsv`, and every other point is hit (the screening has no cover points of its own yet) | `make test`, then `make coverage` (in the two-core `.ci/run` of this version) |
| Planted bugs (65 one-line mutants, none yet on the screening's lines) | each killed, proved equivalent, or one of at most two waived | 55 killed, 10 proved equivalent (m16, m22, m25, m26, m28, m30, m41, m43, m45, m59), none waived, no survivor | `make mutants` (in the two-core `.ci/run` of this version) |
| CI time on 2 cores | at most 60 minutes (CI's own limit is 120) | 61.2 minutes (missed), 453 passed, 0 failed (lint 0.4, elab 0.0, formal 3.9, mutants 10.6, test 61.0, coverage 0.0) | `.ci/run` with NPROC=2 from a clean clone with an empty HOME, pinned to two cores of an otherwise idle machine (commit af49d29) |
| CI time on every core | none (reported beside the two-core figure) | 11.8 minutes, 450 passed, 0 failed (lint 0.3, elab 0.0, formal 3.7, mutants 7.8, test 11.7, coverage 0.0) | `.ci/run` on all 8 cores from a clean clone with an empty HOME (commit 201fd31) |
| Regression before a release | every test of `dv/*/tests.txt` and `dv/*/regress.txt` passes | last run in full on the sources before the screening (commit a00fdad): 416 of 416 runs. On this version the CI lists pass (`make test`), and so do the five new lines of `dv/field/regress.txt` and `dv/top/regress.txt` for the STATUS reads (run on commit 2d615a7) and the seven lines added before them (run on release 1.2's mends); the other lines of `dv/*/regress.txt` were not run | `make regress` |

The snoop-latency and power-on figures come from the same tests
(`online_snoop_latency`, `top_poweron_cycles`, `top_poweron_cycles_column`,
`spare_poweron_cycles`, `field_ret_poweron`) in `make test` on this
version's sources, and equal release 1.2's, because the factory build's
power-on has no settling time. The logic BIST strap's power-on figure is release 1.2's
(`top_poweron_cycles_lbist` is now in `make regress`). In the population
with a dead macro in one data array of each pair, the power-on takes
21,048 cycles more than with the stated population alone, and the four
failing arrays are retested under the repeat-run rule. The aliasing figures are
version 1.0's and were not measured again (the signature unit has not
changed). The coverage and planted-bug rows come from `make test`,
`make coverage` and `make mutants` in the two-core `.ci/run` of this
version, and every module meets both coverage targets. The
logic BIST figures of the coverage rows come from `make test` and
`make coverage` of the `dv/lbist` and `dv/ccmodel` tests alone, which is a
lower bound of the merged figure, with every logic BIST cover point of the
controller hit; the scheduler's three logic BIST cover points are reached
only by tests outside that set and were not counted. The repair-map figure
was measured on this version's RTL.

Area by unit from `make synth` (factory) and `make synth BUILD=field`,
against the plan's budget for the field build, in um2. Both runs were made
with two synthesis threads on this version's RTL (the netlist does not
depend on the thread count).

| Unit | Budget | Factory | Field |
|---|---|---|---|
| Collars of the 176 cache arrays (field: with the entry load) | 6,000 + 700 | 6,041 | 6,816 (over) |
| Bank ports, 8, with slots and online state | 8,000 | 7,424 | 7,607 + 922 = 8,529 (over) |
| Fail lanes | 2,300 | 2,199 | 2,199 |
| Redundancy analysis | 1,100 | 943 | 932 |
| Scheduler, March engine, access, fuse controller, distribution | 1,700 | 1,633 | 1,713 (over) |
| Online engine, without its migration unit | 1,700 | | 1,565 |
| Recorder | 1,300 | | 917 |
| APB4 slave and arbiter (field registers count under access) | 400 | | 47 |
| Logic BIST controller with its register decode | 350 | 300 | 293 |
| Shared spare arrays (four spare collars, request multiplexers, allocation, migration unit) | 600 | 433 | 495 |

The shared spare arrays' line holds the synthesis instances of the four
spare arrays (collars, request multiplexers and read-select flops), the
allocation and the online engine's migration unit. The bank ports'
replaced-way decode and their choice of the spare's repair register sit
inside the bank ports and cannot be told apart by instance, so they count
under the bank ports, which measured 7,313 um2 in the factory build before
the feature. The field build holds its 5% of the protected macro area
with the spare arrays' macros (287 um2 to spare) and is 351 um2 over 5% of
the 176 cache arrays alone. The screening's handshake controller (about
25 um2, field build only) counts under the core's wiring, and its other
parts under the units that hold them: the register file and its copies
(access and scheduler), the pause counter (March engine) and the spare
rules (analysis). The spare's row remap in each bank port, which
keeps the way decode out of the spare's row, counts under the bank ports.
The worst `clk` path with ideal clocks moves by up to 250 ps between
synthesis runs of nearly the same RTL, so the slack figures are those of
one run each. In both builds the worst path runs from the analysis's type
register to its transient flag (+57 ps factory, +93 ps field). The field
build's path from a data request port through the online and bank ports to
the write data of a shared spare array's macro has +160 ps here. The supply
handshake ports and the
paths between `clk` and `tck` are timed (see Layout) and meet with more
than 1.8 ns to spare.

Timing is the synthesis estimate with ideal clocks and wires by fan-out.

### Planted bugs

Each row of `dv/mutants/mutants.tsv` is a one-line fault that
`make mutants` applies to a copy of `rtl/` and runs against the test named
in the row. A survivor that no test can catch is proved equal to the
design by the equivalence checker with the configurations in
`dv/mutants/equiv`, and every run repeats the proofs. The figures in the
results table come from `make mutants` on this version's sources. Planted
bug m23 moved with the bank loop into the pair module (a third bank port
in each pair, `rtl/cnm_bank_pair.sv`), where `chain_top` kills it.

Rows m31 to m33 were drawn when m05, m12 and m17 left the table, m34 to m36
when m16, m26 and m29 left, and m60 in place of m53. Of these seven, only
m16 and m53 had a reason to leave. The other five statements were still in
the design, but the runner no longer found their old text. It looks for
the text elsewhere in the file only when it occurs there exactly once, and
the statements of m05, m12 and m17 now occur twice in their files, the loop
bound of m26 was renamed when the RAM wrapper gained its stacked form, and
m29's line was realigned. Such a row was reported as gone without failing
the run, and it now fails it. These rows are back as extra rows with their
original faults:

| Row | Fault | Line now | Result |
|---|---|---|---|
| m05 | a dropped report stays remembered after its column proves must-repair | `rtl/cnm_fail_lanes.sv` 328 | killed by `ra_directed` |
| m12 | first map step of the final allocation inverted | `rtl/cnm_ra_final.sv` 603 | killed by `ra_directed` |
| m16 | one pass too many over the lanes of a rerun session | `rtl/cnm_sched.sv` 868 | proved equivalent |
| m17 | unrepairable pulse reset to 1 | `rtl/cnm_ra_final.sv` 539 | killed by `ra_directed` |
| m26 | one flat RAM tile too many | `rtl/cnm_ram_sp.sv` 39 | proved equivalent |
| m29 | fuse-program command reset to 1 | `rtl/cnm_regs.sv` 619 | killed by `access_path` |

m16's own line, a generate loop that built the first run's lane mask, went
away with the scheduler's session order, where the walk sets a session's
lanes one per cycle. We placed its fault on the loop that marks the lanes
of a rerun session (their windows, in `ST_RERUN_PICK`), which is the one
loop over the lanes that still does that job. As with the original, the
extra pass reads past the lane masks and writes a lane that does not
exist. Its proof took 171 s in that run and 277 s on its own on a busy
machine, most of it in the overflow map, whose cone is too large for the
SAT strategy and is proved by pdr instead.

m26 is proved for the three flat shapes of the RAM wrapper (result file
180 x 32, repair image 184 x 64, online hash 512 x 8). In the recorder's
stacked 1,024 x 64 RAM the extra pass adds a 512 x 8 macro that drives the
read data beside the stacked macros. Lint of the field build then fails
on the second driver, and the recorder testbench does not build because
its file list has no 512 x 8 model, so that instance is neither run nor
proved.

m53 stays out because it still does not build. With its condition
inverted, the configuration check's `$fatal` elaborates in every legal
configuration. Ids m48 and m49 were never given to a row.

### Layout

The builds hold about 146,500 (factory) and 184,000 (field) cells, past
what one run of the stock OpenROAD flow takes here, so `make pnr` lays them
out unit by unit, from one config and one set of constraints (`pnr/`), with
constraints of their own for the bank pairs. A bank pair holds two bank
ports whole, with their collars and macros, so the single bank ports are
not laid out on their own. Each block port gets a fifth of the clock period
on each side with a separate minimum delay, as the top-level ports do, so a
path that crosses a unit boundary is timed in two halves and not end to
end. Paths between `clk` and `tck` are bounded by one period of the
capturing clock without clock latency and have no hold check, and so are
the power controller's ports, on `clk`. `o_ret_level` may trail `o_ret_req`
at the pins by at most 250 ps. The targets are every net routed, no router
DRC violation, and no negative setup or hold slack at the slow (WC) and
fast (BC) corners, with `clk` at 2,500 ps and `tck` at 20,000 ps.

Every block below was laid out on this version's RTL and constraints, and
`make equivalence` proves each routed netlist equal to its source. Every
block has 0 router DRC violations and 0 unrouted nets. Worst slack in ps
after routing, from `make pnr`:

| Block | Cells | Macros | Setup WC | Setup BC | Hold WC | Hold BC | Clock gates kept |
|---|---|---|---|---|---|---|---|
| Bank pair 0, factory (banks 0 and 1, spare array 176) | 26,293 | 210 | +241.4 | +959.6 | +15.6 | +20.1 | 3 of 3 |
| Bank pair 0, field (with both online ports) | 29,278 | 210 | +317.2 | +895.4 | +31.9 | +23.1 | 136 of 136 |
| Fail lanes | 15,243 | 0 | +1,347.5 | +1,425.9 | +39.7 | +19.5 | |
| Redundancy analysis | 7,315 | 10 | +1,014.9 | +1,618.5 | +43.0 | +14.9 | |
| Scheduler | 4,498 | 0 | +945.2 | +1,231.9 | +19.8 | +17.8 | |
| March engine | 1,095 | 0 | +994.7 | +1,262.8 | +32.2 | +28.5 | |
| Repair distribution | 1,222 | 1 | +1,167.2 | +1,342.3 | +25.6 | +15.2 | |
| Fuse controller | 1,551 | 0 | +1,484.6 | +1,750.7 | +20.1 | +22.8 | |
| TAP (`tck`) | 234 | 0 | +5,783.6 | +5,899.7 | +85.1 | +39.6 | |
| TCK crossing (both clocks) | 557 | 0 | +1,819.5 | +1,909.7 | +28.3 | +26.0 | |
| Supply handshake controller (`cnm_ret_ctrl`, field) | 191 | 0 | +278.2 | +264.1 | +54.2 | +33.1 | |
| Registers, factory | 3,034 | 0 | +1,358.5 | +1,432.3 | +21.0 | +19.6 | |
| Registers, field | 3,379 | 0 | +1,330.1 | +1,418.9 | +13.6 | +17.3 | |
| Result file | 112 | 1 | +1,612.9 | +1,734.8 | +28.2 | +9.7 | |
| Online engine | 10,851 | 1 | +936.5 | +1,289.1 | +33.7 | +19.3 | |
| Online port, bank 0 | 1,071 | 0 | +741.3 | +1,133.0 | +44.0 | +35.1 | |
| Recorder | 6,525 | 4 | +1,014.9 | +1,545.2 | +68.1 | +23.7 | |
| APB4 slave | 259 | 0 | +1,402.6 | +1,453.1 | +17.7 | +24.5 | |
| Register arbiter | 166 | 0 | +1,361.9 | +1,436.0 | +52.0 | +42.8 | |
| Logic BIST controller | 2,074 | 0 | +1,553.4 | +1,791.9 | +22.1 | +21.5 | |

The online blocks and the result file have their own utilization in the
config, because their pins or their macro, not their cells, set the die.
The supply handshake controller's worst setup check is the level's skew
against the request. Its inputs meet their bound with +1,933.0 ps at WC,
and in the TCK crossing the access word into `reg_req_r` meets with
+2,332.7 ps and the result into the `tck` side with more than 19.8 ns.

The bank-pair blocks (`pair_factory`, `pair_field`) are pair 0 of
`cnm_bank_pair`, the module that the core instantiates once per pair: both
bank ports with their collars and arrays, the pair's spare array with its
collar and request multiplexer, and in the field build both online ports.
A pair sits inside the core, and the core's registers across each of its
ports hang on the same clock tree as its macros, so its constraints
(`pnr/pair.sdc`) time every port from the clock's arrival at a main macro
of the spare array, about 700 ps after the clock port at WC and 400 ps at
BC, and not from an ideal clock. The layout writes the spare's own paths
into `6_pair_paths.rpt` (`pnr/pair_paths.tcl`), timed end to end from the
data request ports to the spare's macro pins and from the spare's macros to
the read data ports of each bank:

| Path, pair 0 | Factory setup WC | Factory hold BC | Field setup WC | Field hold BC |
|---|---|---|---|---|
| Bank 0 data request to spare array 176 | +393.0 | +181.3 | +332.4 | +162.8 |
| Bank 1 (the far bank) data request to spare array 176 | +449.6 | +162.4 | +364.6 | +192.2 |
| Spare array 176 to bank 0 read data | +749.0 | +437.0 | +750.2 | +397.5 |
| Spare array 176 to bank 1 read data | +936.9 | +437.3 | +638.9 | +538.7 |
| Online port 0 to bank 0's data macros | | | +733.9 | +179.3 |
| Online port 1 to bank 1's data macros | | | +672.5 | +264.9 |
| Online port 0 to spare array 176 | | | +746.6 | +254.0 |
| Online port 1 to spare array 176 | | | +685.2 | +251.1 |

Not laid out: bank pairs 1 to 3 and online ports 1 to 7 (the same logic as
pair 0 and online port 0 with other array ids), and the glue cells of
`cnm_mbist_core` (among them the 24 repair-chain stage flops).

One layout run of the whole field build (`make pnr-whole_field`, the same
config and constraints, the 833 macros placed by the flow's macro placer)
was tried once, with a 60-minute cap, and missed. It reached global route
with 165,385 cells on a 1,109.9 x 1,109.9 um die and was stopped there,
inside the timing repair, so there is no DRC count, no unrouted count and
no routed timing. After the clock tree (39 levels, 1,081 to 1,527 ps of
insertion delay) setup was -1,639 ps and hold -1,391 ps at WC on port paths,
because the block constraints time every port against an ideal clock, and
about 69,000 input endpoints needed hold repair. Register to register, the
worst path was -521 ps at WC (+684 ps at BC), from the online port's steal
flop of bank 0 to the chip enable of a data macro of that bank, about 380 ps
of it clock skew. The factory build was not tried, because the field build
did not land.

`make gls` synthesizes each build at full size (`make synth`) and runs
top-level tests on the netlist in the simulator, with the ASAP7 cell models
and no timing, from unknown start values. Besides the testbenches' own
checks, `dv/gls/` binds a check that the remaining control outputs are
known once each clock domain has left reset. The control outputs checked
are `o_func_ready`, the `ready` of every bank port, `o_efuse.req` and
`o_efuse.prog`, `o_tdo_oe` (after a TAP reset), and in the field build
`o_irq`, every `o_lock_req` and `pready` and `pslverr` of `o_apb_rsp`. The
five logic BIST control outputs (`o_cc_test_mode`, `o_cc_clk_en`,
`o_cc_scan_en`, `o_cc_tp_en` and `o_cc_rst`) are checked known from the
first reset edge, in reset as well. Every run below passed on this
version's netlists.

| Build | Test | Result |
|---|---|---|
| Factory | `top_main_short` (`tb_factory`) | pass, power-on with BIST in 97,839 cycles, a power-on without BIST after a `rst_n` reset in 23,377 cycles, and 121,510 functional reads checked without error |
| Field | `field_regs` (`tb_field`) | pass, power-on without BIST in 23,421 cycles, then 300 APB and 24 TAP register accesses |
| Field | `field_spare_fused` (`tb_field`) | pass, preset array-map records loaded by a power-on without BIST in 23,421 cycles, ways of banks 0, 1, 2, 4 and 5 routed to their spare or own arrays at the macro pins, 554 reads checked without error over 25,269 cycles |
| Field | `field_lbist_apb` (`tb_field`) | pass, three APB sessions (a pass, a hard fail with a second run, a fail without one) judged against the reference model with the model's X paths masked, and none of the model's 6,620 requests taken |

Formal proofs (`make formal`, SymbiYosys on reduced sizes). All eleven
proofs are decided, ten by k-induction and `not_nominal` by pdr without a
bound, and none is listed as a known issue. On this version's sources
with `FORMAL_JOBS=2` every proof passed, `not_nominal` in 28 s and
`read_write_bank` in 148 s. Each proof's time limit is 600 s. The other
times in the table are release 1.2's.

| Proof | Property | Reduced to | Depth | Time |
|---|---|---|---|---|
| `fail_lanes` | every report a fail lane queues reaches the analysis once, in order and unchanged | all 32 lanes as built | 4 | 13 s |
| `read_write` | functional reads return the last functional write, whatever the online engine does, its operations on the spare included | online port, 2 ways of 8 words, the bank port taken as a memory | 8 | 12 s |
| `read_write_bank` | the bank port, its arrays and the pair's spare return the last functional write of every data word, through a migration's spare operations, its map loads and the switch, and spare operations never enable a data array | field bank port, 2 data ways of 8 words, the pair's spare array of 8 words with the other bank idle, tag and snoop-filter collars and compare slots cut to free outputs | 8 steps (4 cycles) | 338 s |
| `rec_contiguous` | recorder sequence numbers contiguous, every loss recorded | 2 banks, 4 FIFO slots, 16 records | 8 | 3 s |
| `rec_queue` | every numbered event leaves the recorder FIFO once with its content, or inside exactly one loss record | 2 banks, 4 FIFO slots | 6 | 45 s |
| `remap` | remap never selects a failing resource, and a functional request never enables a mapped-out array | field bank port, 2 data ways of 8 words, the pair's spare array | 8 steps (4 cycles) | 18 s |
| `slice_bound` | a slice ends within (ONL_RETRY + 4) x 18,632 + 2 x ONL_TIMEOUT + 6,320 counted cycles | engine with 2-word ways, ONL_STARVE 1 to 8, ONL_RETRY 0 to 3, ONL_TIMEOUT 1 to 6, no migration | 4 | 59 s |
| `way_lock` | way-lock request and grant handshake, time-out | the engine's lock unit | 8 | 2 s |
| `lbist_idle` | outside a session the controller outputs hold their idle values, and `o_cc_rst` is high exactly for RST_LEN cycles after a reset | logic BIST controller at its default settings, register writes and the scheduler's handshake free | 20 | 4 s |
| `lbist_ports` | while test mode is high no bank port is ready or takes a request | scheduler and logic BIST controller as in the core, field bank port with 2 data ways of 8 words | 8 steps (4 cycles) | 19 s |
| `not_nominal` | no array chip enable and no ready port while the screen request is up, the synchronized acknowledge was high in the cycle before, the subsystem is settling or the hold is acknowledged | the supply handshake controller driving bank pair 0 with 8-word arrays, every input free | unbounded (pdr) | 28 s |

The read-after-write property is proved in two parts. `read_write_bank`
shows that the bank port behaves as a memory: with the row remap and I/O
shift of any repair loaded while its ports were off, a read returns the last
write to that word since the ports became ready. It covers the migration of
a way to the spare: spare operations flagged for the spare while the map is
not valid, map loads whose spare entry part changes no remap, and the
switch, after which the way reads and writes the spare. The proof assumes
what the migration's copy and way lock give: the switch comes only when the
spare holds the watched word's last write, and no write to the way and no
spare operation comes from the switch's load until the map has changed. `read_write` then takes the
bank port as such a memory and proves the property for the online port.

The slice bound is the formula of the assertion `a_slice_bound`, at 2 words
per way. Cycles in which a soft repair waits for fuse programming are not
counted. The proof assumes only what the specification promises of the
engine's neighbours: the port takes each engine operation within
ONL_STARVE + 1 cycles and sends no write to the way while the grant is high,
the cache controller grants only on a request and drops the grant the cycle
after the request drops, the image port grants within two cycles while fuse
programming is idle, and an offline command that ends the slice waits until
it has ended. Writes, grants, time-outs and compare results are free.
The proof keeps migration off. Software writes no ONL_MIGRATE and no spare
is usable (as after a power-on without BIST), so a soft repair that gives up
ends the slice, and the spare maps stay as they are. The formula has no term
for a migration's spare test, copy and lock wait, so a migration is not
covered by this bound.

### Logic BIST fault grading

`make lbist-faults` grades the logic BIST at unit level: the controller's
RTL against a gate netlist of the testbench's cache controller model
(5,586 cells), synthesized flat with its scan flops kept. Every net of the
netlist gets a stuck-at-0 and a stuck-at-1 fault (12,568 in all). A fault is
dropped at the first load after which its MISR differs from the fault-free
one, because it could then return to the good signature only by aliasing,
about 2^-32. The faults left undetected are proved untestable where they
can be: under the session's constant inputs, the next value of every scan
flop of the unmasked paths is the same with and without the fault, for
every state. The settings are the testbenches' power-on settings (SHIFT 38,
MASK 0xC0000000, DIV 1, DEAD 2, CAPTURES 1) at the default 256 patterns. The
fault-free signatures equal the reference model's. The run took 655 s with
three processes.

| Figure | Control points on | Control points off |
|---|---|---|
| Detected | 10,615 | 10,537 |
| Proved untestable | 1,625 | 1,625 |
| Proof undecided | 0 | 0 |
| Coverage over all faults | 84.46% | 83.84% |
| Coverage over the faults not proved untestable (aim 95%) | 97.00% | 96.29% |

The untestable faults by cause, with control points on: the read-data side
of the tag compares behind the test-mode bypass (468), outputs that no scan
flop captures (446), nets that reach only the masked paths (328), the byte
fold of the data read data (283), host inputs held by test mode (70),
nets no cell reads (8), the tag-ready logic (7) and 15 others (reset, test
mode and control point enable held constant, two redundant gates). Each has
its proof in the report. The 328 faults that stay undetected and are not
untestable were all shown testable, so they resist random patterns. They sit
in the hit, way and victim logic. CI runs a fixed sample of 150 faults
(`lbist_faults_sample`) and fails when a sampled fault that the full grading
detects is not detected.

## Known issues

- The factory build's logic is 3.99% of the protected macro area with the
  spare arrays (19,006 um2 against 11,928 um2), and 4.09% of the 176 cache
  arrays alone, against 2.5% (`make synth`), a structural miss that the design review expected
  (R5, R20). Selecting the read word among each bank's data arrays and
  their spare macros costs about 0.9% on its own, and the collars and bank
  ports together hold more than the budget.
- In the field build, which meets its 5% in all, three units are over their
  lines of the plan's budget (`make synth BUILD=field`): the collars with
  the entry load (6,816 against 6,700), the bank ports with the online
  state (8,529 against 8,000), and the central units (1,713 against 1,700,
  after the screening's registers, copies and pause counter). The collars
  and bank ports had two area attempts in earlier releases. The field build
  keeps 287 um2 of its 5% of 477,103 um2, the base with the four spare
  arrays' macros, and is 351 um2 (5.08%) over 5% of the 176 cache arrays'
  464,347 um2.
- The screening's logic misses its 80 um2 in the factory build: the build
  grew by 116 um2 (`make synth`, against 18,911.0 um2 on the sources before
  the feature), of which the analysis's spare rules are about 31 um2, the
  RET_PAUSE register, its copy and the pause counter most of the rest. The
  field build grew by 184 um2 against its 250. A first attempt measured
  +136 and +320 um2, and the second took the analysis's 41 flops of re-read
  image fields out again. Units that the feature did not touch moved by up
  to 65 um2 between those runs, so the field figure is within the noise of
  its line.
- The field build's path from a data request port through the online and
  bank ports to the write data of a shared spare array's macro has about
  1,950 ps of logic after the port's 500 ps. `make synth BUILD=field` gives
  it +160 ps on this version, but runs of nearly the same RTL gave -37 to
  +16 ps, so synthesis of the field build can miss `clk` on it.
  The path meets in the field bank pair's layout (+332.4 ps at WC), which
  times it from the clock's arrival at the macros. It needs a shorter cone
  before a release.
- Synthesis's estimate of the layout puts both builds about 35 ps short of
  the clock, on the path from `i_trst_n` to the first flop of the TCK
  crossing's synchronizer of the TAP reset. The estimate does not apply the
  constraints' false path to a port timed on the other clock, and allows such a path only about one gate delay, which the AND
  gate of that flop's synchronous reset exceeds. The timing with ideal
  clocks leaves the path out, and the layout of the TCK crossing meets
  timing (`tools/README.rst` has the details).
- The repeat-run rule counts every cell of a run's new excluded column, and
  every cell of a row that failed in two or more columns, as failing in that
  run, because the analysis keeps no finer record of them. It never leaves a
  cell that failed in both runs out of the fuses, but it can fuse a
  transient column or row (one column failing in different rows in the two
  runs does). A row that fails in the excluded column and exactly one other
  column is judged by row or by cell depending on the order of its fails,
  and the specification allows either.
- `online_clean_all` (a slice on every data array) is left out of CI and
  run by `make online-all`, in the simulator only. `make regress` runs
  `online_clean_banks`, one array per bank covering every value of way
  mod 4 and way div 4.
- The online monitor at the macros sees a snoop inside a read-invert-write,
  a write hit with exactly half the way inverted and a write on the port
  when a lock request rises. That write is taken in the cycle the request
  rises, because the cache controller model commits only the request it
  presents, so no test has a write land after that cycle and before the
  grant. The write hits of `online_march_b` are still placed by time, and
  each of its 14 hits aborts an attempt that repeats the March B prediction
  pass, so it stays about 525,000 cycles long.
- `field_fuse_vs_repair` reads each data collar's repair register and the
  grant of the online engine's image reads, which gives the cycle g in
  which a soft repair takes the image. Its trials at g - 1 and g show the
  boundary at the ports. The other repair tests read the repair registers
  too, to compare them with the image.
- A functional read returns the last functional write only for words the
  engine holds. A coupling or address-decoder fault that damages another
  word is found and repaired, but that word's data is lost, and the online
  port's read-after-write assertion is switched off in tests that inject
  such faults. A second damaged word in one slice is not held: the engine
  holds one word between its write and the read-back, and none while a word
  is pinned, so a read of a second word over a failing cell in that time
  returns what its cells hold.
- A reset ends an online slice at once without a restore, so words the
  slice had inverted stay inverted, and the specification declares the
  way's contents undefined. A word pinned after a failed read-back is
  written back into its own failing row when a RUN or RELOAD ends the
  slice, so it keeps its value only as far as its cells allow.
- No field test stops a migration in step 0 (`dv/coverage/known_gaps.tsv`).
  With the image free, step 0 is over before a second register write can
  raise BUSY, from the APB or the TAP, and while fuse programming holds the
  image the commands are refused. The online unit tests stop a migration in
  step 0 through the engine's stop and reload inputs. Field tests stop it by
  RUN, RELOAD and a logic BIST session in steps 1 and 2.
- A RUN, RELOAD or FUSE_PROG accepted during a soft repair waits for the
  repair, which can include up to ONL_TIMEOUT cycles (1,048,576 by
  default) of waiting for the way lock.
- The remap proof checks where a request goes, not what it reads, so a
  wrong I/O shift on the spare's read word passes it. `read_write_bank`
  fails on that change. `read_write_bank` leaves out entry loads to the
  data ways (soft repair), the other bank of the pair using the spare, and
  a map load over a valid map, which no migration sends.
- The slice bound is proved only for slices without a migration. The
  specification gives no bound for a migration, and the assertion
  `a_slice_bound` holds it to the slice formula in simulation only.
- The way-lock model starts a migration at the copy's lock request. The
  spare test takes no lock and leaves the way alone, so it is left out, as
  is the pinned word of a soft repair that gave up.
- The Murphi models of the way lock and the online port do not include the
  stop for an offline command or the lock release while a repair waits for
  fuse programming.
- The `NOT_INIT` skip in the cycle a RUN or RELOAD is accepted is checked
  by an assertion only. A RELOAD during a lock wait with a pinned word is
  tested at unit level only. The online limits written during a slice
  (`ONL_RETRY`, `ONL_TIMEOUT`, `ONL_STARVE`) are checked in simulation only,
  where `a_retry_bound` and `a_slice_bound` use the largest limit of the
  slice and two assertions excuse one or two cycles after a change, and no
  test writes a limit in back-to-back cycles.
- The specification gives no read latency for the online registers, so
  `field_release_irq_log` finds the cycle of the `REPAIRED` entry from
  several events and assumes that latency is fixed.
- A collar entry that an entry load clears reads retired 0, while the image
  says retired, until the next chain load. The remap does not use that bit.
- The row, index and retired fields of the factory collars' repair registers
  and of all tag and snoop-filter collars are not reset (resetting them
  would cost about 11% of the collar area), so in a gate-level run from
  power-up the read data is unknown until the chain is loaded. The ports are
  not ready during that time.
- The elaboration check warns that the enables of the repair registers'
  clock gates come from flops of the same edge (the gate wrapper is a black
  box there). The gate latches its enable while the clock is low, and the
  chain and entry-load tests pass in Verilator, and `online_respare` in the
  simulator as well.
- Formal: the remap proof takes the chain-loaded registers as a checked
  image load, so the repair distribution, fuse controller and chain check
  are outside it. The online port's read-after-write proof assumes that the
  engine keeps the data-port rules instead of checking the engine, and both
  read-after-write proofs tie off the online entry load, so a soft repair
  that moves a live word is outside them. `read_write_bank` has no matching
  assertion in the bank port, because the fault-injecting array models break
  read-after-write on purpose; simulation checks the whole property at the
  field build's online ports (`a_func_read_last_write`). The slice bound is
  proved with 2-word ways and ONL_TIMEOUT up to 6, not at 512 words and the
  reset value 0x100000, and with the settings held during the slice.
- The proof of planted bug m41 holds at 8-word ways, not at 512 words. Its
  miter names every register of the online engine and its ports, so a
  register added to those units must be added there as well, or the proof
  can fail.
- The simulator runs of the top-level tests start the design from a random
  two-state state (the simulator's option, scoped to the design), not from
  X. Only `make gls` starts the netlists from X. Of the field tests, only
  `online_respare` runs the entry-load path in the simulator.
- The eFuse model's errors fail the field harness's pass line, but an
  `$error` of the fault package is caught only by the runner's scan of the
  log.
- The top-level tests do not predict which arrays overflow their lane,
  because that depends on timing. They infer overflow from extra runs seen
  at the macros, and an overflow in a retest is not inferred.
- A TAP access whose acknowledge meets the start of an `rst_n` reset within
  about two TCK cycles may report done with or without `err`. It never hangs
  or issues twice. The register file has no response time-out.
- A formal proof runs its base case and induction step as two processes in
  one job slot, and the planted-bug runner can run a proof beside a test in
  one slot, so CI briefly runs one process more than NPROC.
- Layout runs unit by unit (`make pnr`), so most paths between units are
  timed only by the synthesis estimate of `make synth`. The bank-pair
  blocks time the spare's paths and the online ports' paths into their
  banks end to end for pair 0 only. Pairs 1 to 3 and the core's glue cells
  were not laid out.
- `tb_spare_pair` and `tb_spare_pair_load` still wire two bank ports and a
  spare array themselves, not `cnm_bank_pair`, because they drive each bank
  port's flag that sends a request to the spare (`i_dat_spare`), which the
  online port drives inside the pair module. The top-level tests run the
  pair module, and the pair layouts prove it equal to their netlists.
- The one attempt at laying out the whole field build in one run
  (`make pnr-whole_field`) missed: it was stopped after 60 minutes inside
  global route, so there is no DRC or routed timing figure. The block
  constraints time every port against an ideal clock, which a 1.1 mm die with
  1.1 to 1.5 ns of clock insertion delay breaks, and a whole-build run would
  need port delays that carry the neighbours' clock latency. Register to
  register, the online port's steal flop to the chip enable of a data macro
  of its bank missed by 521 ps at WC after the clock tree, about 380 ps of it
  skew. That path meets in the unit-by-unit layout, where it is timed in two
  halves, and with ideal clocks in `make synth`. Placed whole, it needs a
  register stage between the steal and the macro enables or the online port
  placed with its bank. The factory build was not tried whole.
- The testbenches' power-on settings for the logic BIST (16 patterns) never
  switch a control point's effect into a captured bit, so the power-on
  signature is the same with control points on and off, and it is weak on
  the hit side of the tag compares. `lbist_tp` uses 64 patterns for that
  reason, and the fault grading uses 256.
- The logic BIST tests run the controller model on bank 0's tag and data
  ports only. The other banks' ports are checked not ready and returning
  zero read data in every session, but no controller request reaches them.
  The power-on session with both straps set runs in the factory build only
  (`top_poweron_cycles_lbist`, in `make regress` and `make poweron`).
- Both field-build logic BIST tests that meet an online slice or the
  recorder run in Verilator only. The four-state run of a session with the
  model's X sources unknown is the factory test `lbist_4state`, in
  `make regress`.
- The stock layout flow bars the integrated clock-gate cells. The layout
  config marks the repair registers' gate instances untouchable, and every
  one survives, but the flow never sizes them either.
- `field_screen_algo4` (and its full range in `make regress`) is a known
  test. A second screen that tests an array clean keeps an earlier screen's
  candidate spare row valid in the image (ids 140 and 171), where the
  repeat-run rule starts from the fused repair.
- A spare row that the fuses retired reads `spare_bad` when a failure
  reached the analysis outside the column excluded at that time, even when
  that column is excluded later in the same run, because the row's summary
  keeps only whether it failed.
- `.ci/run` took 61.2 minutes on two pinned cores (commit af49d29), over
  the 60 minutes that CI aims at there, though within its own limit of 120.
  No test left the list for it. The earlier runs and where the time goes are
  in the Sign-off runs document, sections Measured runs and Where the time
  goes.
- The gate-level check of known control outputs leaves out the supply
  handshake outputs (`o_ret_req`, `o_ret_level`, `o_pm_hold_ack`), and no
  gate-level run holds a screen.
- Screening has no planted bugs on its own lines, no cover points of its
  own in `dv/coverage` and no gate-level run. No test holds
  the engine in its short slice states (2, 7, 8, 10, 11) or a migration's
  spare test when a hold comes, nor gives an error in the cycle a RUN is
  accepted or while a RUN waits for a slice, and no screening test runs in
  four states.
- A low-voltage pause that comes first in a session, or follows another
  one, has no cycle count in the specification, only its order.
