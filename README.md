# Cornettin-MBIST

Cornettin-MBIST is the memory self-test and repair subsystem of a 1 MiB,
16-way, 8-bank coherent device cache. It owns the cache's 176 SRAM arrays
(128 data, 32 tag and 16 snoop-filter arrays), presents them to the cache
controller as eight bank ports, and tests and repairs them with March
algorithms, redundancy analysis over four spare rows and one spare I/O per
array, eFuse records and a serial repair chain.

```
            TAP (tck)                         eFuse
               |                                |
      +--------v---------+            +---------v--------+
      | TAP, TCK crossing|            | fuse controller  |
      | registers,       |            | (CRC on MISR)    |
      | result file      |            +---------+--------+
      +--------+---------+                      |
               |                     +----------v----------+
      +--------v---------+           | repair image, chain |
      | scheduler        |           | distribution        |
      +---+----------+---+           +----+-----------^----+
          |          |                    | chain     | image
  +-------v--+   +---v-----------+   +----v-----------+----+
  | March    |   | fail lanes,   |<--| 8 bank ports, each |<--> cache
  | engine   |-->| redundancy    |   | with 22 collars    |     controller
  | + ROM    |   | analysis      |   | and their arrays   |
  +----------+   +---------------+   +--------------------+
```

## Features

- Eight bank ports (data, tag, snoop filter) with one request per cycle and
  read data in the next cycle. Row remap and I/O shift hide the repair.
- March engine with MATS+, March X, March C- and March B in ROM (exactly 5n,
  6n, 10n and 17n), a programmable table of 16 elements with pause elements,
  ascending, descending and either-direction addressing, row-fast and
  column-fast order, and solid, checkerboard, stripe and intra-word
  backgrounds.
- Sessions of one array type under a budget of 1 to 32 concurrently active
  arrays, with the power-on flow (fuse load, March C- or an initialization
  sweep, analysis, retests, repair load and check).
- 32 fail lanes and a redundancy analysis that decides must-repairs during
  the test, tests spares before use, reallocates bad spares and finds the
  repair with the fewest spares. The repeat-run rule separates hard defects
  (fuse candidates) from transients.
- Fuse records with a seal bit and a CRC from the signature unit, appended by
  command and merged at power-on.
- IEEE 1149.1 TAP with IDCODE, BYPASS and register access, and a
  four-phase crossing to the cache clock.

The design is specified in [doc/interface.rst](doc/interface.rst). The
review of the architecture is in [doc/design_review.rst](doc/design_review.rst)
and the test plan in [doc/test_plan.rst](doc/test_plan.rst).

## Builds

| Build | Top | State |
|---|---|---|
| factory | `cnm_mbist_factory` | built, file list `rtl/factory.f` |
| field | `cnm_mbist_field` | not built yet (APB4, interrupt, online test, recorder) |

## Use

```
make lint elab test      # what CI runs (.ci/run)
make synth               # full-size synthesis of the factory build
make mutants             # planted-bug runs of dv/mutants/mutants.tsv
```

The commands of the team's synthesis, layout, simulation and equivalence
tools, and which tool runs each step, are in [tools/](tools/README.rst).

CI (`.ci/run`) runs `make lint elab test` and `make mutants`, and ends with a
line `N passed, N failed`, in which lint, elab and the mutant run count as one
check each. A test is one line of a `dv/*/tests.txt` file
(`<name> <file list> <top> <both|sim|verilator> [plusargs]`). It passes when
the simulator exits 0 and prints `PASS <name>`. A line that starts with
`#known` is a listed known issue: it runs and is reported but not counted.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Logic outside the macros, factory build | at most 2.5% of 464,347 um2 (11,609 um2) | 28,022 um2, 6.03% (missed) | `make synth` |
| Setup slack at the slow corner, `clk` 2,500 ps | 0 or better | +90 ps | `make synth` |
| Setup slack at the slow corner, `tck` 20,000 ps | 0 or better | +5,723 ps | `make synth` |
| Power-on at budget 16, stated population (7 faulty arrays) | at most 150,000 cycles | 89,615 cycles | `make poweron` |
| Power-on at budget 16, column-fault-heavy population (13 faulty arrays) | at most 150,000 cycles | 95,129 cycles | `make poweron` |
| Seeded repairable fault maps repaired | at least 99% of 10,000 | 10,000 of 10,000, each with the fewest spares | `make repair-maps` |
| MISR aliasing, 200 responses, 5% bit errors, 100,000 trials | within 20% of 2^-n | 6.27% at 4 bits, 0.367% at 8 bits | `make test` (`tb_cnm_signature`) |
| Planted bugs (30 one-line mutants) | each killed, proved equivalent, or one of at most two waived | 24 killed, 4 proved equivalent, 2 waived | `make mutants` |

Area by unit from `make synth`, in um2: collars 16,077 (103, 65 and 51 per
data, tag and snoop-filter collar), bank ports 6,306, fail lanes 2,736,
redundancy analysis 1,178, access path 480, scheduler 470, March engine 438,
fuse controller 189, repair distribution 129. The other macros (result file,
analysis lane state, repair image) add 1,856 um2. The collars alone exceed the
2.5% budget, as the design review expected (R5). Two attempts at reducing
the collar and bank port area moved the data row remap into the bank port and
narrowed compare stage 1, and brought one bank from 2,862 to 2,658 um2.

Timing is the synthesis estimate with ideal clocks. Its layout estimate
still lists two short segments below zero: the TRST synchronizer input into
`clk` (-34 ps), which the constraints declare false, and a collar's repair
register into the bank port's remap (-7 ps). Layout, the
equivalence check of the routed netlist and gate-level simulation have not
been run.

## Known issues

- The factory build's logic is 6.03% of the protected macro area against
  2.5% (`make synth`). The collars alone hold more than the budget, which the
  design review expected (R5). Two reduction attempts are in; the figure
  above is the best.
- The field build (`cnm_mbist_field`) is not built: APB4 slave, interrupt,
  online test engine, way-lock port and coherence-event recorder, with their
  rules already in the specification (R13, R15, R16) and their cases in the
  test plan (R1, R9, R10). Its 5% area target, the SymbiYosys proofs of the
  invariants and the Murphi models of the way lock are not done either.
- The coverage and formal CI targets are not built, and line and branch
  coverage has not been measured.
- Layout, the equivalence check of routed netlists and
  gate-level simulation have not been run. Timing figures are synthesis
  estimates with ideal clocks, which moved by up to about 300 ps between
  runs of slightly different RTL.
- The top-level March tests (`dv/topmarch`) run in the simulator only. Their
  testbench inlines into one coroutine that Verilator does not compile in
  time, the problem that was fixed in `dv/top/tb_top.sv`.
- CI takes longer than its ten-minute aim: 22 minutes on an 8-core machine
  for `.ci/run` (59 passed, 0 failed), mostly the top-level tests on the full
  design and the mutant run.
- The row, index and retired fields of the collars' repair registers are not
  reset, so in a gate-level run from power-up the read data is unknown until
  the chain is loaded. The ports are not ready during that time.
- At the top level the transient classification and the overflow reruns are
  covered only indirectly (the analysis unit tests cover both), and the top
  tests drive the ports with their own queues rather than the cache BFM.
- Fail lanes overflow a little more often since the round-robin pick moved a
  cycle ahead for timing: 253 overflow reruns in the 10,000-map run, all
  repaired.
- A TAP access whose acknowledge meets the start of an `rst_n` reset within
  about two TCK cycles may report done with or without `err`. It never hangs
  or issues twice. The register file has no response time-out.
- The element table registers are read again when a retest starts, so
  software that rewrites them during a RUN changes the retest's table.
- Of the 30 planted bugs, two survivors are waived with their reasons
  (`dv/mutants/waivers.tsv`) and five are proved equivalent to the design by
  the equivalence proofs in `dv/mutants/equiv`, which every mutant run repeats.
