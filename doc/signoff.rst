Sign-off runs
=============

CI (``.ci/run``) must end within 60 minutes on two cores, and its own limit
is 120. Before a release, ``make regress`` must pass in full. The figures of
the current version are in the README's results table, and the earlier ones
are kept here.

Measuring CI time
-----------------

The time is measured from a clean clone with an empty HOME, on two pinned
cores of a machine that runs nothing else, and on every core:

.. code-block:: sh

   git clone <this repository> /tmp/ci2core && cd /tmp/ci2core
   env -i PATH=$PATH HOME=$(mktemp -d) CI=true NPROC=2 taskset -c 6,7 bash .ci/run
   env -i PATH=$PATH HOME=$(mktemp -d) CI=true bash .ci/run

The run prints a line ``CI minutes:`` with the minutes of each check and of
the whole run. The checks run side by side under one make jobserver, so the
whole run is about as long as ``test``. On two cores it is bound by compute,
so its length is close to the CPU seconds of every check divided by two.

The CI list
-----------

CI runs every unit test, and at the top level of each build one test or
more for each feature in the README, for each finding of the design review
that names a top-level test, for each reset case (``rst_n`` alone,
``trst_n`` alone, in mid-traffic, and an access in the first cycle after),
and for each measured target. The rest of the top-level tests, the
four-state runs of top-level tests in the simulator and ``chain_top`` are in
``dv/*/regress.txt``, unchanged, and ``make regress`` runs them with the CI
lists.

Where the time goes
~~~~~~~~~~~~~~~~~~~

We measured every test of the former CI list in Verilator with four job
slots on a shared 8-core host (load average 4 to 17). The CPU seconds that
Verilator reports for each run are used below, because the wall-clock
times of a shared host run high. The timing table ``dv/test_times.tsv``
had most of its figures from such hosts and was 2 to 3 times above these.

.. list-table::
   :header-rows: 1

   * - Job
     - Former CI list
     - This CI list
   * - ``tb_factory`` runs
     - 46 tests, 1,832 s
     - 18 tests, 713 s
   * - ``tb_field`` runs
     - 62 tests, 2,396 s
     - 24 tests, 1,088 s
   * - Unit test runs, Verilator
     - 151 runs, 59 s
     - the same
   * - Simulator runs (unit tests, four-state top-level runs, ``chain_top``)
     - 151 runs, 481 s
     - 148 runs, 278 s
   * - ``tb_field`` build
     - 405 s
     - the same
   * - ``tb_factory`` build
     - 276 s
     - the same
   * - Unit model builds (24 models)
     - about 950 s
     - the same

The two top-level builds were timed as the CPU seconds of their compile
jobs, with an empty compiler cache. The unit builds were not timed one by
one on an idle core. Their figure is the CPU time of the whole runner less
that of its runs, and their wall-clock times on the loaded host sum to
1,050 s.

A factory test runs about 3,800 cycles a second and a field test about
3,000. Of the factory tests' 7.0 million cycles, 30% are power-ons with
BIST, and those tests check the power-on flow itself (sessions, analysis,
retests, fuse candidates and the spare maps). The field tests power on
without BIST in 23,376 cycles each, 25% of their 6.3 million cycles, and
only four of them (``field_irq``, ``field_offline``, ``field_spare_r38`` and
``field_spare_records``) power on with BIST, for 6%. None of these four is
in CI. The online and migration tests spend the rest in their slices, whose
lengths the specification fixes, so their cycles could only be cut by
testing less.

Choice of tests
~~~~~~~~~~~~~~~

Every unit test stays, because none runs longer than a minute, and so does
every test named by a planted-bug row. Each model is built once per run and
shared by all tests of its testbench, so no build could be saved without a
change to a testbench. Of the top-level tests, CI keeps:

- features: ``top_main_short``, ``topmarch_counts_a``, ``topmarch_counts_b``,
  ``topmarch_seq_colfast``, ``topmarch_bg_rowfast``, ``lbist_poweron``,
  ``field_regs``, ``field_rec_basic``, ``online_stuck_at``,
  ``online_write_half``, ``online_snoop_rmw``, ``field_lbist_apb`` and the
  migration tests below,
- review findings: ``top_row_map_override`` (R3), ``top_poweron_cycles``
  (R6), ``online_cx_snoop_march_b`` (R1), ``online_lock_writes`` (R10),
  ``top_fused_no_refuse`` (R11), ``top_shared_lane`` (R12),
  ``online_transition`` (R13), ``online_decoder`` (R15),
  ``online_cx_restore_writes`` (R16), ``online_repair_traffic`` (R18),
  ``top_r19_retest`` (R19), ``top_elem_table`` (R22),
  ``field_release_irq_log`` (R24), ``field_release_reload_unrepairable``
  (R25), ``release_fused_spare_retire`` (R27),
  ``field_release_fuse_map_retire`` (R28), ``lbist_reset`` (R31),
  ``field_lbist_apb`` (R32), ``spare_r36_short`` (R36),
  ``online_mig_pinned`` (R37), ``spare_r38`` (R38) and ``online_mig_fuse``
  (R39),
- resets: ``top_main_short``, ``field_resets``, ``online_reset_clk``,
  ``online_reset_tap``, ``lbist_reset`` and ``online_mig_reset``,
- targets: ``top_poweron_cycles``, ``top_poweron_cycles_column``,
  ``spare_poweron_cycles`` and ``online_snoop_latency``, with the 10,000
  seeded maps of ``ra_random_full`` among the unit tests,
- cover points: ``online_mig_stop`` and ``online_mig_stop12``, the only
  tests that stop a migration in steps 1 and 2 by RUN, RELOAD and a logic
  BIST session.

Random runs on fixed seeds are ``top_main_short``'s traffic and the unit
tests ``ra_random``, ``ra_repeat``, ``rec_random``, ``lbist_unit_random``
and ``online_unit_random_hits``. ``spare_r36_budgets`` is the only test cut
into a short form. With ``+SHORT`` it runs the first and the last of its six
RUNs (budget 12 over ids 0 to 179 and 16 over 4 to 179), with the same
checks, and the full form stays in ``make regress``. ``chain_top`` left the
CI list, because the planted-bug check runs it as the baseline of m23 and
m59 and needs it to pass. No planted-bug row changed, because every row
already names a unit test or ``chain_top``.

Estimated two-core time
~~~~~~~~~~~~~~~~~~~~~~~

The estimate adds the CPU seconds of every job of CI and divides them by
two, because a two-core run is bound by compute. It is an estimate, not a
measured run.

.. list-table::
   :header-rows: 1

   * - Job
     - CPU seconds
     - Source
   * - Model builds
     - 1,631
     - the measurements above
   * - Test runs
     - 2,133
     - the measurements above
   * - Planted bugs
     - 1,826
     - the sum of the job times of the last all-core run
       (``dv/mutants/times.tsv``), 1,571 s of it in the proofs
   * - Formal proofs
     - 492
     - the last all-core run, on one slot
   * - Lint and elaboration
     - 66
     - the last all-core run
   * - Total
     - 6,148
     - 51 minutes on two cores

A formal proof runs its base case and induction step as two processes in its
one slot, so the formal figure can be up to twice as high, which would add
about 4 minutes. The new feature's few short top-level tests and March
engine unit test fit in the rest of the hour. On every core, the run is set
by the planted bugs, which take two threads of their own (1,259 s in the
last all-core run), so we expect about 21 minutes.

Measured runs
~~~~~~~~~~~~~

With the low-voltage screening's tests added (22 short field tests, one
factory test, the March engine's and the handshake controller's unit tests
and the ``not_nominal`` proof), the commands above were run on commit
e107d24 from a clean clone with an empty HOME:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Minutes of each check
   * - NPROC=2, pinned to cores 0 and 1 of an otherwise idle 8-core machine
     - 409 passed, 0 failed, 47.8 minutes in all
     - lint 0.3, elab 0.0, formal 3.6, mutants 10.6, test 47.7,
       coverage 0.0
   * - every core (8), nothing else running
     - 409 passed, 0 failed, 11.9 minutes in all
     - lint 0.2, elab 0.0, formal 3.1, mutants 8.9, test 11.9,
       coverage 0.0

With the tests of the not-nominal flag in online slices and the power-on
flow, of result entries after handshake errors and of retired spares added
(13 short top-level tests and 12 unit tests, and four
known tests that count again), the same commands on commit
201fd31 gave:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Minutes of each check
   * - NPROC=2, pinned to cores 0 and 1 of an otherwise idle 8-core machine
     - 450 passed, 0 failed, 45.1 minutes in all
     - lint 0.3, elab 0.0, formal 3.4, mutants 8.4, test 45.1,
       coverage 0.0
   * - every core (8), nothing else running
     - 450 passed, 0 failed, 11.8 minutes in all
     - lint 0.3, elab 0.0, formal 3.7, mutants 7.8, test 11.7,
       coverage 0.0

With the three short tests of STATUS reads at the end of a command added,
the two-core command on commit 2d615a7 gave 453 passed, 0 failed in 64.7
minutes (lint 0.5, elab 0.0, formal 4.5, mutants 10.5, test 64.5, coverage
0.1). The three new tests ran 218 s of it. The other runs took about 30%
longer in all than their recorded times, and formal and the planted bugs
took longer than on commit 201fd31, so the machine ran slower than in that
run. No all-core run was made of this commit. On commit af49d29, which
changes only documents and comments, the same command gave 453 passed, 0
failed in 61.2 minutes (lint 0.4, elab 0.0, formal 3.9, mutants 10.6, test
61.0, coverage 0.0).

The two-core run of commit e107d24 came in under the estimate because the builds and runs of
the estimate were timed on a loaded host. Its tests took 2,865 s of wall
time, of which about 20 minutes went to the model builds, the two top-level
models first. An all-core run of commit fb7037d, one commit earlier, took
12.2 minutes and failed its coverage check on the March engine's ROM, whose
new low-voltage element was built by a function that Verilator evaluates at
elaboration and never counts. Commit e107d24 gives that element as a
constant instead.

Regression before a release
---------------------------

``make regress`` runs the CI lists together with ``dv/*/regress.txt``.
Its last run was made on the test lists of commit a00fdad, in two parts
with the same sources: the CI lists by ``make test`` (341 runs, all passing)
and then ``dv/*/regress.txt`` alone (75 runs, 75 passing).

Earlier CI runs
---------------

On release 1.2's sources before this list was chosen, the all-core command
with NPROC=6 on six pinned cores, while the other two cores ran the two-core
run, took 46.0 minutes (lint 0.9, elab 0.2, formal 8.2, mutants 20.9, test
45.8, coverage 0.1) and ended 414 passed, 0 failed. Its test jobs took
13,840 s of their slots (3,182 s of model builds, 10,658 s of runs), and its
planted bugs 1,259 s on two slots. Two cores would therefore have needed
about 140 minutes for the whole run, past CI's own limit of 120. The
two-core command, started on the sources just before the last changes of
the bank pair's spare path and of the planted-bug lines (the same tests and
checks), was stopped after 103 minutes for the end of the session, with its
formal proofs, lint, elaboration and planted bugs (20.4 minutes) done and
114 of about 440 test jobs ended. Its planted-bug check failed on five rows
whose lines had moved and on the m59 proofs, which did not read the pair
module, both mended in the final sources of that release.

Before the spare arrays, one such run on two cores of a host that other jobs
shared (load average 10 to 16 on its 8 cores) took 97.4 minutes (lint 0.9,
elab 0.1, formal 4.7, mutants 17.4, test 97.2, coverage 0.1). That run was
bound by compute, not by its order of jobs. The jobs of ``test`` took
9,984 s on the two slots (3,115 s of model builds, 6,868 s of runs), and the
runs of the two top-level models in Verilator alone 5,322 s. The spare
arrays then added about 25 top-level tests and made ``read_write_bank`` a
proof of 6 to 7 minutes on one core.

Model builds
------------

Verilator's ``--build`` runs make with ``-j 1``, so every model used to
compile one file at a time. Verilator also copies a module's task or
function into every call, so tests that call a session or check task dozens
of times gave coroutines of 100,000 lines and more. Both were fixed in
release 1.2. Where the build time went, measured with the Makefile's build
command on two cores (``taskset -c 2,3``), in CPU seconds where the host was
shared:

.. list-table::
   :header-rows: 1

   * - Model
     - Before
     - After
   * - ``tb_field``
     - 892 s: front end 57 s, then 185 files (96 MB) compiled one at a time
     - every compile slot of the jobserver
   * - ``tb_factory``
     - 550 s: front end 52 s, RTL 183 s, test classes 149 s, macro models
       85 s, cold code 76 s, precompiled headers 23 s
     - every compile slot of the jobserver
   * - ``tb_cnm_lbist``, ``tb_cnm_lbist_defaults``
     - 484 s each, a 12 MB file with the tests inlined into one 160,000-line
       coroutine
     - one model of 2.4 MB, 25 s
   * - ``cnm_ra_tb``
     - 235 s, a 108,000-line coroutine
     - 3.9 MB, 38 s
   * - ``tb_bank_port``, ``tb_bank_port_load``
     - 105 s each, 19 MB
     - 7 MB, 45 s each

Every file loads a precompiled header of about 100 MB (0.9 s), which is why
compiling a model as one unit saves 8% (``tb_cnm_online_bank``, 14 MB) to
49% (``tb_bank_port``) on the unit testbenches. ``-O0`` compiles a file of
RTL in a quarter of the time of ``-O1`` (3.9 s against 15 s, ``-O2`` 33 s),
but runs 5 times slower (``ra_random`` 125 s against 26 s), so every model
keeps ``-O1``. ``--output-split-cfuncs 2000`` saved 7% of the factory build
and cost 4 to 11% of its run time, and ``--output-split`` of 5,000 or
500,000 cost 13% and 100% more on the bank port, so both stay at
Verilator's default. The compiler cache starts empty in CI and is hit only
by the Verilator runtime, once per model after the first. Coverage counters
sit in ``rtl/`` and the cover modules only (``dv/coverage/rtl_only.vlt``),
and the cache controller model gives one function of 10,000 lines (4 s).
The top-level runs spend their time in the RTL: in ``field_regs``, the bank
ports' combinational logic in Verilator's active region takes 21% and the
macro models 7%.

The calls of the bus models and the reference model's functions were
inlined the same way into every test step of the top-level models. Each
fault population, fuse CRC or APB transfer that a test called gave another
copy, and ``test_offline`` of the field tests was a coroutine of 56,600
lines. With those calls out of line, Verilator's front end gives these
sizes:

.. list-table::
   :header-rows: 1

   * - Model
     - C++
     - Test classes
     - Largest test function
   * - ``tb_field``
     - 128.0 MB before, 106.5 MB after
     - 37.8 MB before, 17.3 MB after
     - 56,600 lines before, 19,850 after
   * - ``tb_factory``
     - 103.7 MB before, 89.3 MB after
     - 26.8 MB before, 13.4 MB after
     - 51,762 lines before, 20,970 after

Compiled one file at a time at ``-O1`` without the precompiled header, the
test classes of ``tb_factory`` took 406 s of CPU before and 350 s after (14%
less), so the gain is far smaller than the size suggests. The whole
``tb_field`` build took 1,221 s on one core of a host with a load average of
about 14 on its 8 cores, a figure not comparable with the ones above.

