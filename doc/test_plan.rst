Test plan
=========

Every test is self-checking. Expected values come from the reference model in
``dv/ref`` or from an independent model inside the testbench, written from
the interface specification, never from the design. Each test runs with
assertions on, from a random initial state and on a fixed seed, and has a
cycle watchdog. The lists ``dv/*/tests.txt`` name the tests that ``make test``
and CI run and the simulators each runs in. ``make regress`` runs them
together with the lines of ``dv/*/regress.txt``: the top-level tests that CI
leaves out, the four-state runs of top-level tests in the simulator, and
``chain_top``. Every test below is in one of the two.

Unit tests
----------

================== ==================================================================
Test               What it shows
================== ==================================================================
bank_port          Functional traffic on the three port types against a logical
                   memory with random repairs loaded through the chain, exact cycle
                   and content of fail reports, X blocking, reset under traffic
tb_cnm_march       Operation sequence and counts of every ROM algorithm on every type
                   (5n, 6n, 10n, 17n), both address orders, every background, tables
                   with descending, either and pause elements, hold without skipping
tb_cnm_sched       Session membership under budgets 1, 16 and 32, distinct lanes in
                   every session, retest and rerun sessions, power-on with and
                   without BIST, on-demand runs, command errors, reset in mid-flow,
                   budget fields of 0 and 40 (run as 1 and 32), and a fuse load
                   that outlasts the power-on write sweep
RA unit tests      Seeded repairable fault maps delivered in March C- order with an
                   independent repairability check, and the directed cases of the
                   repair model and the repeat-run rule
ra_spare_row0      Column at the spare-row limit with spare row 0 failing in it in
                   the first run, in both runs or not at all, beside a column that
                   takes the spare I/O: the lane counts main rows only, so spare
                   row 0 is flagged bad when the array is unrepairable
ra_fused_retire    Row 100 on fused spare 0, whose row fails in both runs (the
                   same bit or different bits), in the kept run only, in the first
                   run only, or in a column that only the first run excluded:
                   candidates, moved row and transient flag of each
tb_cnm_signature   Worked LFSR and MISR example, all 18 stuck-at faults, aliasing
                   at widths 4 and 8, fuse check against a software model
tb_cnm_fuse_ctrl   Record loading and apply rules, programming with read-back,
                   reset at every step of a record's programming, eFuse full.
                   ``fuse_soft_repair`` plays an online soft repair on the
                   image port against programming: the command 3 and 1 cycles
                   before the repair's read, in the same cycle, 1 and 20 cycles
                   after it, a repair that writes nothing new, an offline
                   operation and a reset while programming waits for a repair
tb_cnm_repair_dist Chain load and check, a broken chain, image port arbitration
tb_cnm_result_file Clear, writes and reads under reset
access_path        Every TAP instruction, IDCODE, BYPASS length, register map,
                   each domain's reset alone in mid-access, stopped TCK at trst_n
regs_apb           APB4 slave, arbiter and field registers: wait states, every
                   PSLVERR case, each PSTRB and PPROT value, TAP and APB accesses to
                   one register at offsets of -2 to 2 cycles, the element table lock,
                   interrupt status, enable and line, reset in mid-transfer and a
                   transfer in the first cycle after reset, and STATUS read from
                   two cycles before to two after the end of a RUN, a fuse
                   programming and a handshake error, over the APB and the TAP side
regs_header        The software register header against ``cnm_pkg``, through DPI-C
tb_cnm_recorder    Every record write checked in its cycle against a model of the
                   specification, and every readout window: random bursts,
                   sustained overload, eight banks into one free slot (R9),
                   filters, trigger with pre- and post-counts, software freeze,
                   wrap on the freeze cycle, a lost trigger event, equal and
                   changed MISR runs, reset in mid-traffic. The ``rec_small``
                   lines repeat them at 2 banks, 4 slots and 16 records.
online             Online engine and the eight online ports at a depth of 16 words,
                   with random traffic whose every read is checked against the last
                   write and every tested word checked at the end: clean slices of
                   each algorithm with their exact operation count; a stuck-at,
                   transition, inversion coupling and decoder fault found and
                   soft-repaired; a one-off read error logged transient; snoops
                   inside each read-invert-write; a write hit after half the way is
                   inverted, then a write into one word of the restore or into every
                   word it reads (R16); March B with a
                   snoop after every operation on a word and a write hit between
                   each pair (R1), and hits while the engine's write waits; random
                   hits up to the lock; a failing spare, a row already on a spare
                   (R3), no spare left; every free spare failing, with and without
                   the row on a spare, with the collar's entries checked against
                   the image; a repair whose lock times out; reset and an offline
                   run mid-slice; a RUN or RELOAD accepted in the prediction pass,
                   the test pass, the restore, a retest, a soft repair and the wait
                   for the lock, with every word checked against the model
                   afterwards; lock timeouts and a grant crossing the release
                   (R10); the registers and log. The ``online_bank`` lines repeat
                   seven of them with the real bank port, its collars and the
                   fault-injecting macros.
================== ==================================================================

Top-level tests
---------------

The top-level tests drive ``cnm_mbist_factory`` through the TAP BFM, the cache
controller BFM, the eFuse model and the fault-injecting SRAM models, and check
every result against the reference model. They all run in one testbench,
``tb_factory``, which includes a class of tests for each group below and picks
the test from ``+TEST=``. They are listed in ``dv/top/tests.txt``.

Field build
~~~~~~~~~~~

The field-build tests in ``dv/field`` drive ``cnm_mbist_field`` through the
same TAP, cache controller and eFuse models, plus an APB4 requester with a
checker of the slave's side, a coherence-event source that never stalls and a
way-lock responder. The register map, the interrupt and the recorder are
predicted by ``dv/ref/cnm_ref_field_pkg.sv``, which runs the recorder cycle
by cycle from the events the source logged and the cycles of each register
write. A command given while events flow can take effect in any cycle of its
APB transfer, so the recorder check tries every cycle of that span and needs
one placement that matches the whole readout.

================== ==================================================================
Test               What it shows
================== ==================================================================
field_regs         Reset values, writes through one port read back through the
                   other, three wait states for a direct register, and APB and TAP
                   streams at once on their own registers and on BUDGET
field_apb_errors   Misaligned PADDR, every partial PSTRB, unprivileged PPROT,
                   unknown registers on both ports, the recorder's refusals, and
                   ELEM writes from the RUN write on while BUSY, with PRDATA 0 and
                   no wait state where the slave checks in the setup phase
field_irq          POWERON_DONE, CMD_ERR, PORT_ERR, RUN_DONE after RUN and RELOAD,
                   FUSE_DONE, UNREPAIRABLE and FUSE_ERR: status set while masked,
                   ``o_irq`` one cycle after the enable and the clear
field_offline      Power-on with a seeded fault population and the repair checked
                   against the model, traffic on every port, March C- on demand over
                   32 arrays, fuse programming and a power-on from the new records
field_resets       ``i_rst_n`` under APB, TAP and bank traffic, a reset starting in
                   each cycle of one APB read, an APB read set up in the first cycle
                   after the reset, a bank request waiting for the first ready
                   cycle, ``i_trst_n`` in mid-access with TCK stopped while the APB
                   and the bank ports carry on
field_rec_basic    Filters, loss under load, freeze and readout, commands while
                   frozen, RESTART, and equal MISR for the same events with other
                   idle gaps
field_rec_saturate Eight banks every cycle (R9) and bursts past a RAM wrap, with
                   contiguous sequence numbers once loss records are expanded
field_rec_trigger  The PRE 4, POST 3 example, a trigger event under load, a lost
                   trigger event, the last post-trigger record at index 1,023, a
                   TRIGGER command with POST 0, and both recorder interrupts
field_rec_freeze   RESTART and FREEZE given while eight banks keep sending
================== ==================================================================

The CHAIN_ERR, ONL_REPAIR and ONL_ERROR interrupts are not raised by these
tests, because the pins give no way to break the repair chain and the online
engine is tested on its own lines. A clearing write that meets an event in the
same cycle is left to the unit test of the register file.

The SRAM models also log which arrays are accessed together in each cycle.
After every power-on flow and on-demand run, the tests compare that log with
the reference model's session plan: the first-run sessions in session order,
each retest right after its own session, and the overflow reruns after the
pass, with the operation count of every session. An array that runs once more
than the plan without overflow allows is taken as an overflow rerun.

========================= ============================================================
Test                      What it shows
========================= ============================================================
top_main, top_main_short  Power-on with BIST and the stated population, result and
                          image of every array, status and POWERON, directed and
                          random traffic, refused accesses and commands, TAP reset
                          alone, clk reset alone in mid-traffic, power-on without BIST
top_poweron_cycles        Power-on cycles at budget 16 with the stated and the
                          column-fault-heavy population, against 150,000
top_fused_no_refuse       Fused arrays get no retest and no new fuse record (R11)
top_row_map_override      A later row map for a held row clears the older entry (R3)
top_fuse_program          Fuse programming of the candidates, then a power-on without
                          BIST that uses the programmed repair
top_shared_lane           Two arrays of one lane (bank 0 ways 3 and 7), each with
                          its own analysis
top_transient             Faults in the first run only, in the retest only, and beside
                          a hard fault: the transient and hard flags, fuse records for
                          the hard rows only, and a power-on from those fuses (R2)
top_transient_column      A hard cell under a column excluded in the first run only,
                          repaired by a spare row in the retest: the row is the fuse
                          candidate and the array is transient
top_transient_row_column  The reverse: a spare row in the first run, the column in the
                          retest, which covers the hard cell and is the only candidate
top_transient_same_column Both runs exclude one new column, with and without a cell
                          failing in both, and a row failing in two other columns in
                          each run: all three hard, none transient; then programming and
                          a power-on without BIST
top_r19_retest            Failing arrays at session positions 0 and 33 at budget 16,
                          each retested right after its own session (R19)
top_r19_overflow          Lane overflow at positions 0 and 64 (both lane 0), rerun in
                          separate sessions after the pass (R19, R6)
top_overflow_pairs        Arrays that overflow again in their rerun pairs, each then
                          rerun alone before the next pair
top_elem_table            ELEM writes during a RUN are refused with ``err`` and change
                          nothing, an ALGO write is stored but not used, and the
                          retests use the table the RUN started with
topmarch_*                Every macro operation of the initialization sweep and of
                          on-demand runs (ROM algorithms, tables with pauses, both
                          address orders, every background, budgets 1, 16 and 32)
                          against a generator, ports not ready during runs, offers
                          while not ready never taken, functional accesses at the pins
vinfra_*                  Self-tests of the SRAM fault models against their semantics,
                          of the fault classes each ROM algorithm detects, and of the
                          cache controller model (write hold, snoop latency)
========================= ============================================================

Logic BIST
~~~~~~~~~~

The logic BIST tests run the controller against the cache controller model
of ``dv/lbist`` (see the Cache controller model for logic BIST document). The
reference model ``dv/ref/cnm_ref_lbist_pkg.sv`` shifts the PRPG, the phase
shifter, the boundary registers, the paths and the MISR pulse by pulse, and
gives the expected port values of every cycle of a session. It takes the
controller's capture function from a class: a small stub in the unit
testbench, and ``dv/ref/cnm_ref_cc_pkg.sv``, a behavioural description of the
model written apart from its scan netlist, everywhere else. At the top level
the model's tag and data requests go to bank 0's ports, so capture cycles
really present requests that the ports must refuse.

======================== ==============================================================
Test                     What it shows
======================== ==============================================================
lbist_unit_*             ``cnm_lbist`` with the stub controller: signatures for several
                         seeds and masks, CAPTURES 1 and 2 with control points off and
                         on, the same signature at every DIV and at DEAD 1 and 15,
                         SHIFT 1 and 1,024, PATTERNS 1, 150 and 65,535, the phase of
                         every output in every cycle and the session length against
                         the formula, every refused setting, HARD and UNSTABLE,
                         writes to every register during a session, reset values of
                         both parameter sets, and a reset in every phase of both
                         runs followed by a full session
cc_*                     The model's scan netlist against its behavioural reference:
                         stitch and path lengths, one and two captures from random
                         states with control points off and on, random functional
                         and reset steps, whole sessions, host lookups against a tag
                         memory, stuck-at nets forced in the netlist and set in the
                         reference, and the committed power-on signature
lbist_poweron            Power-on with the strap: PASS, POWERON and SIG1, and the
                         power-on cycles with and without the strap
lbist_tap                A TAP session with its own settings: outputs in every cycle,
                         ``o_func_ready`` low for exactly the specified time, a write
                         during the session unused, traffic and model lookups after it
lbist_stuck              ``hit`` and ``eq[5]`` stuck at 1: FAIL, HARD and the
                         reference's faulty signature twice
lbist_unstable           MASK 0 over the X paths, and a fault in the first run only:
                         UNSTABLE
lbist_masked, lbist_tp   Masked X paths pass, and control points off and on give the
                         reference's two signatures
lbist_ports              No request of the model or the cache BFM is taken during a
                         session, and all read data is zero
lbist_refusals           Every refused setting, a session during RUN, FUSE_PROG and a
                         session, and RUN, RELOAD and FUSE_PROG during one
lbist_reset              ``i_rst_n`` in a load and in the reset pulse: idle outputs from
                         the first reset edge, ``o_cc_rst`` for RST_LEN cycles, the
                         power-on flow again and the model working afterwards
lbist_long               The one long session, 2,000 patterns
lbist_4state             In the simulator, with the model's X sources really unknown:
                         the masked power-on and register sessions give the
                         reference's signatures
field_lbist_apb          An APB session: PASS, a hard fail and a plain fail, BUSY,
                         LBIST_DONE and ``o_irq``, writes during the session, traffic
field_lbist_slice        A session command during an online test pass: the slice ends
                         and restores first, and the initialized vector is kept
field_lbist_quiet        Events on every bank and lock grants during a session are
                         ignored, and the recorder's records and sequence numbers run
                         on unbroken around the session
field_lbist_refusals     The refusals of ``lbist_refusals`` through the APB
field_lbist_poweron      Power-on with the strap in the field build, a passing
                         session and one with a stuck-at fault, and no strap
======================== ==============================================================

Shared spare arrays
~~~~~~~~~~~~~~~~~~~

The reference model walks the spares as a type between data and tag arrays,
analyses them as data arrays, and maps them at the end of each pass by the
allocation rules of the specification: a hard need before a kept-only one,
the lower id between equal needs, a spare free only when it is unmapped, not
bad and repairable since power-on, and a map loaded from the fuses kept
whatever its array does later. It predicts the map words, SPARE_MAP, the
``replaced``, ``spare`` and ``in_use`` fields, the transient flag of a
kept-only map, IN_USE_UNREP, the array-map records and which array serves each
way. Every status check of the older top-level tests now reads the four map
words and SPARE_MAP as well.

The SRAM models add two fault classes beyond an array's spares: a dead macro,
whose outputs hold a fixed pseudo-random or constant word whatever is
written, and a block of rows and columns stuck at a value. Both are placed in
any array, the spares included. The spare arrays' macros report their pins to
the testbench through the fault package, which finds them by instance path,
so the routing checks see the original's and the spare's macros side by side.

========================= ============================================================
Test                      What it shows
========================= ============================================================
spare_needs               Power-on with BIST: a dead macro mapped as a fuse candidate,
                          a retest-only need mapped without one and transient, a
                          first-run-only need left unmapped, and two hard needs of one
                          pair (the lower id wins, the other stays unrepairable in
                          use); routing at the macro pins
spare_r38                 The case of R38, FUSE_PROG with the map record after the
                          arrays' records, and a power-on without BIST that finds the
                          map and routes bank 3 way 9 to spare 177 while bank 2 way 9
                          stays on its own array
spare_own_repair          A spare repaired by its own spare rows takes a dead way and
                          serves a repaired row, an unrepairable spare maps nothing
spare_fuse_records        Preset records: a later map wins, a bad mark clears a map, a
                          map after a bad mark maps again, a kind-0 record naming
                          another pair is bad; fused maps stay through a power-on with
                          BIST
spare_range_only          RUN over RANGE 176 to 179 with MATS+, a fused map that stays
                          over its spare's unrepairable result, IN_USE_UNREP, and a
                          RUN of the spares on every background code, whose session
                          lengths show all nine intra-word backgrounds
spare_r36_budgets         MATS+ RUNs at budgets 12, 20, 24, 28 and 30 over ids 0 to
                          179 and 16 over 4 to 179, each finding the stuck-at-0 of id
                          108 and the stuck-at-1 of spare 179 on lane 24, with no
                          session seen at the macros holding two arrays of one lane
                          (R36). The longest test of the feature. Its short form
                          ``spare_r36_short`` (``+SHORT``) runs the first and the
                          last of these RUNs.
field_spare_r38           R38 in the field build, programming over the APB
field_spare_records       Preset records in the field build, SPARE_MAP over both ports,
                          routing, and the fused maps through a power-on with BIST
========================= ============================================================

``ref_check`` also checks the plans at every budget over ids 3 to 179, the R36
budgets, the spares split below a budget of 4, the load of array-map records
and the allocation cases of R38 on the model alone.

Low-voltage retention screening
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The field testbench places a power-controller model (``dv/bfm/cnm_pm_bfm.sv``)
on the supply ports. It keeps the contract of the specification with
programmable acknowledge delays and a supply ramp of 1,000 cycles, longer than
the fuse load, and it can break the contract on purpose: no acknowledge, a
late one, an early withdrawal, an acknowledge stuck high and a spurious pulse.
It tells the SRAM models the supply state, and every macro model of the 180
cache arrays counts and reports an access while the supply is not nominal.
The models add a low-voltage retention fault: a cell with the value it loses,
the lowest level code at which it fails and the shortest time at that level
that flips it, optionally in the first screen only. The reference model
predicts the pauses, the weak cells' effect, the spare-cell rules of a screen
and the outcome of every handshake error (``dv/ref/cnm_ref_ret_pkg.sv``).
Every test below also checks that no array was accessed off nominal.

========================= ===========================================================
Test                      What it shows
========================= ===========================================================
march_lv                  Exact cycles of a low-voltage pause in the March engine:
                          drain, request, pause from the synchronized acknowledge
                          at every prescale, P of 0 and 1, pauses first, last and
                          back to back, aborts in every phase, the factory form
march_lv_longest,         The largest count (0xFFFFFF) and 1 ms; 100 ms runs in
march_lv_1ms              ``make regress`` (``march_lv_100ms``)
march_flag                Spurious acknowledges of 1 to 12 cycles in mid-run, at
                          every cycle around an element boundary and at the first
                          and last ops: every op waits for the nominal supply,
                          reaches the macros once and in order, and the stream
                          loses only the cycles of the access hold
bank_march_flag           The same at a bank port behind the engine and the
                          supply controller: every op at the macros once, every
                          read compared once without a failing report, every word
                          0 after March C- or the initialization sweep
ret_ctrl                  The handshake controller alone: each error at its boundary
                          cycle, settling after reset and after a late answer, the
                          flag in every cycle, the hold
sched_screen              Copies at RUN accept, the screen flag, the RUN stopped by
                          each error, settling at power-on and the hold
ra_screen_spare,          A spare failing in a screen forces the retest and is
ra_screen_spio            retired after both runs, with the column exception
fuse_retire_column        Retire records with a column, their load, a row map after
field_screen_algo4        ALGO 4 at budgets 16 and 32 with weak cells in every array
                          type, spare rows and the spare I/O, both polarities, two
                          levels (ids 0 to 179 in ``make regress``)
field_screen_hard         A hard weak cell through FUSE_PROG to a power-on without
                          BIST, and a transient one
field_screen_r44          A weak cell in unused spare row 3 retired with its column,
                          FUSE_PROG, then a power-on with a new fault (R44)
field_screen_beyond       Weak cells beyond an array's spares taken by the pair's
                          spare array
field_screen_table        Table algorithms with a low-voltage pause first and last,
                          RET_PAUSE of 0 and 1
field_screen_overhead     The request and access cycles of every pause (8 cycles of
                          overhead) and the screen length at budget 16 against the
                          same RUN without pauses
screen_factory_algo4      ALGO 4 in the factory build as a plain pause, and the
                          screening registers refused there
field_ret_*_first,        Each error in a first run, in a retest and outside a RUN:
field_ret_*_retest,       RET_STATUS, RET_ERR and the interrupt within RET_TIMEOUT
field_ret_*_idle          plus a few cycles, and the run's end (R43)
field_ret_late_ack,       A rise timeout answered late, ``rst_n`` in each handshake
field_ret_resets,         phase with an access in the first cycle after ready, and
field_ret_poweron         the power-on wait (R41)
field_ret_regs_pause      Register writes during a pause and between a run and its
                          retest, and reads during the pause (R45)
field_ret_hold_run,       A hold during a RUN and a screen, in each phase of a slice
field_ret_hold_screen,    and during a migration's copy, with reads checked against
online_ret_hold_slice,    the last write (R42)
online_ret_hold_migration
online_ret_screen_slice   A screen accepted during an online slice
field_ret_flag_sweep,     An acknowledge with no request in the initialization
field_ret_flag_sweeps     sweep: every word reads 0, RET_STATUS names the session's
                          first array, and the flow is longer by the flag's cycles
                          and at most 8 more (six pulses in ``make regress``)
field_ret_flag_spare,     The same in the spare session of March C-, and in a data
field_ret_flag_bist       session in ``make regress``: every array reads tested and
                          nothing else, and the sessions run as planned
online_flag_test_*,       An acknowledge with no request of 1 to 12 cycles in an
online_flag_predict,      online slice's test pass and prediction pass, and in a
online_flag_mig_*         migration's spare test and copy: the slice or migration
                          goes on and ends within its bound, and every word of the
                          way reads its last write (every length at three seeds in
                          ``online_flag_sweep_*`` of ``make regress``)
field_lbist_hold          A hold acknowledged during a logic BIST session that ends
                          under it: the ports stay down until the hold ends
field_result_rise_retest, A rise timeout in the retest of a tag array and in the
field_result_rise_rerun   overflow rerun of two: each keeps its entry from before
                          the RUN
field_result_spurious_*   An acknowledge with no request between the two sessions
                          of an ALGO 5 RUN, and across the first session's last
                          writes in ``make regress``: RET_STATUS names the session
                          in progress, which gives no result
field_result_retired_*,   A clean RUN of an array whose spare row and spare I/O the
result_retired_spares     fuses retired reads tested only, in both builds
field_status_done,        STATUS read back to back over the end of a RUN, a RELOAD
status_end_short          and a FUSE_PROG at every phase of the reads, over the APB
                          (field) and the TAP (factory): every read shows the command
                          in progress or ended, and the done bit stays set (more
                          arrays, offsets and seeds in ``field_status_sweep_*`` and
                          ``status_end_sweep*`` of ``make regress``)
field_status_probe        STATUS read in every cycle around the end of the power-on
                          flow, an unrepairable RUN, a RUN whose chain check fails,
                          a FUSE_PROG ending with FUSE_ERR or FUSE_FULL, and logic
                          BIST sessions: the first read without BUSY shows every
                          result as it stays (``field_status_probe_full`` in
                          ``make regress``)
========================= ===========================================================

Online test
~~~~~~~~~~~

The online tests (``dv/field/online_tests.svh`` in the field testbench
``tb_field``) run the field build with its own way-lock responder
(``dv/bfm/cnm_lock_bfm.sv``). On a request it holds new writes and fills to
the way in the cache controller model, grants once no
write to the way is left on the port, and releases when the request drops. It
can also delay the grant, never grant, or grant in an exact cycle, and it
flags any write taken by a locked way and any request that breaks the
crossing rules. Every data read is judged against the functional memory. A
word that an injected coupling or decoder fault may have damaged is not
judged until it is written again. Stuck-at and transition faults are placed on
a bit that already holds the stuck value, so the word stays judged and must
reach the spare row intact.

The model in ``dv/ref/cnm_ref_online_pkg.sv`` runs the transparent form of
the slice's algorithm on a copy of the array's cells with the SRAM models'
fault semantics: the prediction pass, every test-pass read and the read-back
of every write. It gives the first failing address, and from two restricted
reruns whether the fault is hard or transient. From that the test expects the
log entry, the interrupt bits, ONL_COUNTS and the exact image entry after the
soft repair: the lowest free spare that passes its write and read-back takes
the row, and the spares that failed and the row's old spare are retired as
fuse candidates.

======================== ==============================================================
Test                     What it shows
======================== ==============================================================
online_clean             March C- over two ways under traffic, then MATS+ and March X
                         (the clean March B slice is the end of ``online_march_b``): no
                         log entry, no interrupt, images unchanged, every word true
                         afterwards, no lock without a write hit
online_clean_banks       MATS+ over one array per bank (way 5 * bank mod 16, which
                         takes every value of way mod 4 and of way div 4) with reads
                         of every way: no log entry
online_clean_all         The same over all 128 data arrays. It runs far longer than
                         the others, so it is left out of CI and run for a release
                         by ``make online-all``.
online_stuck_at          A stuck-at cell found, located, repaired and clean on the
                         next slice
online_transition        Cells that cannot fall and cannot rise (R13)
online_coupling          Inversion and idempotent coupling faults
online_decoder           A row decoded as another, so a word reads inverted (R15)
online_transient         A fault that acts for two writes only, logged as transient
                         with no repair
online_spare_fault       Spares 0 and 1 faulty, so the repair must reach spare 2
online_respare           A fused spare fails in the field: soft repair to another spare,
                         the old one retired, fuse programming and a second power-on
                         from the new records (R3)
online_no_spare          Every spare in use: logged unrepairable, image unchanged
online_repair_traffic    Soft repair in way 5 while the other ways carry traffic, and
                         way 7's fused row and column untouched (R18)
online_write_half        A write hit taken with exactly words 0 to 255 inverted, and
                         writes on both sides of the restore pointer
online_march_b           March B with write hits swept over the first words and snoops
                         of those words in every free cycle (R1)
online_snoop_rmw         Snoops of six words, each between the engine's read of the
                         word and its write, in every element of a March C- slice
online_lock_writes       Continuous writes to the way: each slice ends through the
                         lock (R10)
online_reset_clk         ``i_rst_n`` in mid-slice with traffic, a request waiting from
                         the first cycle after the reset, then a clean slice
online_reset_tap         ``i_trst_n`` in mid-slice, with no effect on the slice
online_cx_*              The directed cases of the protocol models listed below
field_repair_no_spare    Every free spare row faulty, once for a row on no spare and
                         once for a row on a fused spare that fails: ``UNREPAIRABLE``,
                         the collar's loads one by one and its final entries against
                         the image entry, and every word of the way read back
field_fuse_vs_repair     FUSE_PROG after a soft repair's collar load, before the
                         repair takes the image, and at p = g - 1 and p = g, where g is
                         the grant of the repair's image read seen in the first trial
                         (halving the offsets takes over if an aim misses): which side
                         goes first, the boundary at g, the records appended, the
                         image, and a power-on from the records
field_reload_mid_slice   A RELOAD, then a RUN of one tag array, accepted in the test
                         pass of a March C- slice: ports up until the slice has ended,
                         no log entry, ``ONL_SLICES`` and ``ONL_INIT``, and the way
                         read back word by word
online_pin_window        A stuck-at in row 5 of a MATS+ slice, with a read of that word
                         kept on the port in every cycle the engine leaves it, from the
                         prediction pass until after the read-back that pins the word:
                         every read returns the last write. The test also checks that
                         a read was taken in each cycle between the engine's write and
                         its read-back
online_snoop_latency     Snoops of the way under test and of another way, taken in
                         turn through one slice at ``ONL_STARVE`` 1 and one at 4, each
                         with a prediction pass, a write hit, its restore, the lock
                         wait and the locked slice. Prints the snoops of each phase and
                         the largest number of cycles the online test adds to a snoop,
                         and fails above 8. ``make snoop-latency`` runs it.
======================== ==============================================================

The lines ``field_repair_no_spare``, ``field_fuse_vs_repair`` and
``field_reload_mid_slice`` (``dv/field/repair_tests.svh``) run in the same
testbench. They read the repair register of each data collar, to compare it
with the image entry, and they watch the writes of one row at the macro
models to time a command against the engine. ``field_fuse_vs_repair`` also
reads the grant of the online engine's image requests, which gives cycle *g*.
Offsets count from the sixth write of row 8 (the anchor), near the end of the
last retest. Cycle *p* of a FUSE_PROG is taken from the APB transfer, and the
outcome of each trial is seen at the ports and in the fuses.

The lines ``field_release_irq_log``, ``field_release_reload_unrepairable``,
``field_release_settings_wait`` and ``field_release_fuse_map_retire`` run the
release-rule tests of ``dv/field/release_tests.svh`` in the same testbench:
``o_irq`` against the log entry that raises it, a RELOAD after unrepairable
slices, settings written while a RUN waits for a slice, and a row map failing
in both slots with FUSE_FULL before its retire record.

The engine's position inside a slice is not visible at the ports, so a
monitor (``dv/bfm/cnm_online_monitor.sv``) watches the macros of the array
under test. An operation at a rising edge at which the bank's data port took
no request is the engine's. Three corner cases are steered by it and fail
when it does not see them happen. ``online_snoop_rmw`` posts a snoop whenever
the engine reads one of its words and counts the snoops that land before the
engine's next operation, a write of that word. ``online_write_half`` posts
its write hit when the 256th word is inverted and checks that exactly words 0
to 255 are inverted when the port takes it. ``online_cx_inflight_write``
checks that a write to the way is on the port in the cycle ``o_lock_req``
rises, stops its writes once it sees the request, and expects one abort. The
sweep of ``online_march_b`` still places its hits by time, and no test proves
that it lands between every pair of operations on the first words.

Migration
~~~~~~~~~

The migration tests (``dv/field/migrate_tests.svh``) run in ``tb_field``
like the online tests. Most of them start with a power-on without BIST and a
RUN of the four spare arrays alone, so that every spare is tested since
power-on and free. The migration part of ``dv/ref/cnm_ref_online_pkg.sv``
says whether step 0 refuses a spare, and runs the spare test (a destructive
March C- with the solid background in the logical domain) and the copy on
copies of the spare's and the source's cells with the SRAM models' fault
semantics, the pinned word taking the place of its read. From that the tests
expect the log entry with its address, the interrupt bits, the map word
through SEL 180 to 183, SPARE_MAP and the fuse records. Every functional
read is judged by the harness scoreboard in every step, and after a switch
the monitor counts the accesses at the replaced array's macros, which must
be none.

======================== ==============================================================
Test                     What it shows
======================== ==============================================================
online_mig_slice         A hard stuck-at in a way whose four spare rows are fused in
                         use: the slice gives up and the way moves to its spare under
                         traffic, with snoops of the way completing in the copy and
                         writes in the spare test. ``MIGRATED`` only, no
                         ``UNREPAIRABLE``
online_mig_command       ONL_MIGRATE under reads, writes and snoops: the readback
                         while running and after, a second command refused with
                         PSLVERR, writes held through the copy, the other bank of the
                         pair unchanged
online_mig_refused       ``MIGRATE_REFUSED`` with address 1 (a map fused valid), 2 (a
                         spare fused bad) and 3 (a spare not tested since power-on),
                         and the fused map serving its way from the spare
online_mig_pinned        R37: a word pinned by a failed read-back, once from a cell
                         that cannot rise and once from a coupling fault inside the
                         word whose aggressor the slice writes, read and written in
                         every step of the migration and reaching the spare with its
                         last write
online_mig_pin_window    The first case of ``online_mig_pinned`` with the word also
                         snooped through the slice, so a read falls between the
                         engine's failing write and its read-back
online_mig_lock_timeout  No grant in the copy: ``LOCK_TIMEOUT`` after exactly
                         ONL_TIMEOUT cycles, the map word unchanged, the way still on
                         its array, then a migration that completes
online_mig_spare_bad     A stuck-at in the spare: ``SPARE_BAD`` 1 without a lock
                         request, the next command refused with address 2, and the
                         bad-mark record from FUSE_PROG
online_mig_readback      An idempotent coupling inside a spare word, which the solid
                         spare test cannot see and the copied word triggers:
                         ``SPARE_BAD`` 2, the lock released, the way on its array
online_mig_stop          A RUN in the spare test and in the copy and a RELOAD in the
                         copy: ``MIGRATE_STOPPED`` with the step, the map unchanged,
                         every word kept. A RUN taken one cycle before the lock
                         release, aimed from a reference migration, lets the switch
                         complete before the RUN runs
online_mig_stop12        A RELOAD and a logic BIST session in the spare test and a
                         session in the copy, each under traffic on every way of the
                         bank: ``MIGRATE_STOPPED`` with the step, no lock request
                         before the copy, the map word and both image entries
                         unchanged, ``ONL_SLICES`` counting the migration, the lock
                         released before cycle 0 of the session, the session's ports
                         and result, then a migration of the same way that completes
online_mig_step_field    ONL_MIGRATE [2:1] after a session stopped the migration in the
                         spare test (1) and after a migration that switched (3)
online_mig_reset         ``i_rst_n`` in the spare test, the copy and one cycle before
                         the release: no map after the power-on flow, no log entry,
                         the way reads 0
online_mig_fuse          R39 with a bit program time of 300 cycles: FUSE_PROG before
                         the command (programming first, no spare test and no lock
                         request until the eFuse is idle), in the copy and one cycle
                         before the release (the map in the records, programming
                         only after the release, the lock no longer than without
                         programming), a RELOAD right after FUSE_DONE, and a power-on
                         from the records finding the four maps
online_mig_after         A slice of a replaced way reaches only the spare, and a hard
                         stuck-at in the spare is soft-repaired on the spare's collar
                         (image entry 176 + *p*, ``REPAIRED`` for the way)
======================== ==============================================================

The switch itself is not visible at the ports, so ``online_mig_stop``,
``online_mig_reset`` and ``online_mig_fuse`` take the time from the lock grant to
the lock release of a reference migration with no traffic and aim at one cycle
before the release of a later one under the same conditions. The aim is
checked against the release seen in that migration.

No field test stops a migration in step 0. With the image free, a command
written right after ONL_MIGRATE raises BUSY five cycles after the
ONL_MIGRATE write's PREADY, when the engine is already in the spare test
(its first spare operation follows one cycle later). The register bus takes
a TAP access and an APB access one after the other, so writing ONL_MIGRATE
through the TAP does not bring the command closer: BUSY rose either in the
spare test or before the migration was taken, which then ran to its switch
after the session. While fuse programming holds the image, step 0 lasts, but
a RUN, RELOAD or session is refused then. The only cycles left are those
right after FUSE_BUSY falls, while step 0 reads the map word, and no test
aims at them yet.

Cases of the design review
--------------------------

The online and recorder cases of the design review are tests now:

========================================================= ==================================
Case                                                      Tests
========================================================= ==================================
Online March B slice with a snoop and a write hit between ``online_unit_marchb_hits_a``,
every pair of operations on one word (R1)                 ``online_unit_marchb_hits_b``,
                                                          ``online_march_b``
A transition fault that lets a cell rise but not fall,    ``online_unit_transition``,
hit by an online slice: reads keep returning the last     ``online_transition``
functional write and the spare row gets the true word
(R13)
An address-decoder fault that makes a word read fully     ``online_unit_decoder``,
inverted: the signatures differ, the locating rerun finds ``online_decoder``
the address and the row is repaired (R15)
A restore with the device writing the word under restore  ``online_unit_restore_storm``,
in every starvation interval ends within its retry bound  ``online_cx_restore_writes``
(R16)
Recorder loss runs under saturating eight-bank bursts     ``rec_r9``, ``rec_overload``,
with contiguous sequence numbers (R9)                     ``field_rec_saturate``
Way-lock grant under unbounded writes (R10)               ``online_lock_writes``
A write hit in each element of the test pass in turn, for ``online_unit_abort_mats``,
every transparent algorithm, up to the lock after the     ``online_unit_abort_marchx``,
last abort                                                ``online_unit_abort_marchc``,
                                                          ``online_unit_abort_marchb``
ONL_RETRY, ONL_TIMEOUT and ONL_STARVE lowered and raised  ``online_unit_mid_retry``,
in mid-slice (R29)                                        ``online_unit_mid_timeout``,
                                                          ``online_unit_mid_starve``
A RELOAD while the engine waits for the way lock, with a  ``online_unit_offline_lock_pin``
pinned word: the request falls at once (R30)
========================================================= ==================================

Cases from the protocol models
------------------------------

The protocol models of the way lock gave these directed cases, which are the
top-level tests ``online_cx_*`` of the field build. The
controller bus-functional model checks in every case that no write or fill
reaches the locked way while ``gnt`` is high, and the reference model checks
every read.

* Grant crossing a timeout. ``ONL_RETRY`` 1 and a short ``ONL_TIMEOUT``, the
  device writes the way under test every cycle it can, and the controller
  model raises ``gnt`` in exactly the cycle ``req`` falls on the timeout. The
  engine logs ``LOG_LOCK_TIMEOUT`` and skips the slice. The next ``req`` of the
  bank rises only after ``gnt`` has been low for a cycle, and the next slice
  runs only after a fresh grant.
* Release before grant. The controller model keeps a write to the way in
  flight until the timeout. ``req`` falls with ``gnt`` never high, the slice is
  skipped and logged, and the next slice of the mask starts normally.
* Restore under repeated writes to one word. One write hit aborts the slice
  halfway through, then the device writes the word under restore in every
  starvation interval. The restore ends, the data reads back as written, and
  the slice ends within its retry bound. This extends the R16 case above.
* Stalled write at the end of a restore. ``ONL_STARVE`` 1 and ``ONL_RETRY`` 1,
  with the device presenting a write to the way in the cycle the engine takes
  for the last restore write. The write is taken in the next cycle and stored
  in true polarity, ``gnt`` comes only after it, and the locked slice sees no
  write hit.
* Write in flight when ``req`` rises. Two writes to the way committed just
  before ``req`` land between ``req`` and ``gnt``. No abort is counted and the
  words read back as written.
* Snoops in mid March B element. A locked March B slice with a read of the
  word under test in every free cycle between its operations, covering the
  two writes of one element to one word. Every read returns the last
  functional write.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, one harness and
one ``.sby`` file each, and prints one line per proof with its mode, depth and
run time. The target fails when a proof fails, ends undecided or cannot run,
except a proof listed with its reason in ``dv/formal/known.tsv``, which still
runs and is reported as a known issue.
Each property is also written as a concurrent assertion at the end of its RTL
module, so every simulator test checks it too.

The proofs read the RTL with ``SYNTHESIS`` defined, which leaves out the
concurrent assertions, because the formal front end takes immediate
assertions only. Proofs of logic behind gated clocks use a formal clock that
makes one edge per solver step, so their depth counts two steps per clock
cycle. The memory macros are replaced by formal views that hold their first
8 rows and assert that no access goes above them.

.. list-table::
   :header-rows: 1
   :widths: 16 44 28 12

   * - Proof
     - Property
     - Size
     - Mode
   * - ``rec_contiguous``
     - Recorder sequence numbers are contiguous, and every lost event is
       counted in a loss record.
     - Recorder at 2 banks, 4 FIFO slots and 16 records
     - k-induction, depth 8
   * - ``remap``
     - A functional access goes to spare row *i* only when entry *i* of the
       addressed array's repair register is valid, not retired and holds the
       row, and the image has not retired that spare. A main row is used only
       when no usable entry holds it. Every register holds a row at most
       once, and the I/O shift never reads the failing I/O or the unused spare
       I/O.
     - Field-build bank port with 2 data ways of 8 words, and its 4 tag and 2
       snoop-filter arrays at full depth, macro outputs free
     - k-induction, depth 8 steps (4 cycles)
   * - ``read_write``
     - A functional read returns the last functional write, whatever the
       online engine does.
     - Online port and field-build bank port with 2 data ways of 8 words,
       collars, RAM wrappers and formal macro views
     - k-induction, depth 8 steps (4 cycles), undecided (see below)
   * - ``way_lock``
     - A lock request rises only after two quiet cycles with the grant seen
       low, the lock is taken only on a grant to a request and held only
       under it, the request line names the engine's bank and way, and an
       ungranted request ends within ``ONL_TIMEOUT`` cycles.
     - The engine's lock unit, with any grant on every bank
     - k-induction, depth 8
   * - ``lbist_idle``
     - Outside a session (from a reset until the start, and from the cycle after
       the end of the reset pulse), ``o_cc_clk_en`` is high and scan enable,
       test mode and the control points are low, ``o_cc_rst`` is high exactly in
       the first RST_LEN cycles after a reset, and ``o_cc_scan_in`` is 0 after a
       reset and held after a session.
     - ``cnm_lbist`` at its default settings, register writes and the
       scheduler's handshake free
     - k-induction, depth 20
   * - ``lbist_ports``
     - While test mode is high, no bank port is ready and none enables a macro
       for a functional request.
     - Scheduler and controller as in the core, one field-build bank port with 2
       data ways of 8 words, every other input free
     - k-induction, depth 8 steps (4 cycles)
   * - ``not_nominal``
     - While the supply is not nominal, no array chip enable is asserted and
       no port is ready. This is checked against the controller's flag and
       against the settling time as the specification defines it.
     - Supply handshake controller and one field-build bank pair with 8-word
       data arrays, every input free
     - pdr, unbounded

The remap proof lets the repair chain shift any bits while the ports are
off, and takes the registers as a checked load of the repair image when the
ports come up: each row at most once, a retired spare not valid, and the
image's retired marks equal to the registers'. Entry loads then follow the
soft repair rules (a free spare, the row's other entry cleared, never two
loads in a row to one collar), or take any one spare out, and each spare
that a load clears is retired in the image. Fuse loading is covered only through that assumption on the
loaded image.

The read-write proof lets the cache side issue any request to either data
way, lets the chain load any repair while the ports are off, and follows one
freely chosen word, so it holds for every word. The online engine is free
within the rules of the data port: it sends a command only with no operation
pending, every command keeps the port's tables equal to the polarity each
word is stored in, the restore pointer moves up one word at a time, every
engine write goes to the word the tables flip and stores the true word with
its polarity flipped, and a pinned word is served with its true value and
kept one cycle past its release. A new slice never starts while a word is
pinned. The proof holds the repair fixed while the ports are up (no entry
load) and leaves out the tag and snoop-filter ports and offline operations,
which only run while the ports are off.

The way-lock proof lets the grant of every bank change in any cycle, and lets
the engine wait and release at any time, holding only the bank, the way and
the timeout steady under a request and waiting for as long as it requests.

Two properties have no proof yet. The read-write proof passes its base case (4
cycles from reset), but its induction step does not finish within the target's
five minutes, and runs stopped after more than 10 minutes had no answer, so
``make formal`` fails on it. The property is checked in simulation by the
online port's ``a_func_read_last_write``. That a slice finishes within its
retry bound is checked in simulation only, by the engine's slice bound
assertion (``a_slice_bound`` in ``cnm_online``).

Coverage
--------

``make coverage`` merges the Verilator coverage of every passing test run of
``make test`` (each Verilator model is built with line and user coverage, so
the test runs themselves give the data) and sums the line and branch figures
of each module in ``rtl/`` against 90% of lines and 90% of branches. Lines
are those of the lcov file that ``verilator_coverage --write-info`` writes.
Branches are the arms of every ``if``, ``case`` and ``?:``, each counted once
at its place in the source, so the instances and parameter sets of a module
in both builds count together. Lines that
cannot be reached are listed with their reason in
``dv/coverage/exclusions.tsv``, and a module below target gets tests, not
exclusions. A module or cover point that is below target and listed in
``dv/coverage/known_gaps.tsv`` is reported as a known issue.

The cover points of the plan are cover properties in the modules
``dv/coverage/cnm_cover_*.sv``, each bound into the unit where its points
show. Both simulators compile a cover module into every test that holds its
unit, and the hit counts are read from the Verilator coverage data. A point counts as hit when at least one passing
Verilator run reaches it.

========================= ==================================================
Cover point               Event
========================= ==================================================
``snoop_rmw``             A functional read of the word under test on the
                          online port while the engine's write to that word
                          is waiting, so the read falls inside its
                          read-invert-write
``write_half``            A write hit in the first element of the test pass
                          after the engine has passed the middle of the way
``spare_row_fault``       A fail report at a spare row reaching the analysis
``unrepairable``          The analysis declares an array unrepairable, one
                          failure past the spares
``reset_in_program``      ``i_rst_n`` asserted while the fuse controller is
                          programming or verifying a record
``wrap_on_freeze``        The record that wraps the record RAM is written in
                          the cycle the recorder freezes
``abort_<alg>_e<n>``      A write hit aborting the test pass of a slice in
                          element n, for every element of the transparent
                          MATS+, March X, March C- and March B
``lock_timeout``          A way-lock request ending by its timeout
``loss_at_trigger``       The trigger firing on the cycle a loss record is
                          written
``budget_1``,             A session started under a budget of 1, 16 and 32
``budget_16``,
``budget_32``
``lbist_reset_<phase>``   ``i_rst_n`` asserted in each phase of a logic BIST
                          session: entry gap, load, gap before capture,
                          capture, gap after capture, final unload, end gap,
                          check, second run and reset pulse
``lbist_div_<n>``         A load ended at DIV 1, 2, 4 and 8
``lbist_captures_<n>``    A capture of one and of two pulses
``lbist_pass``,           A session ending with PASS, FAIL without a second
``lbist_fail``,           run, HARD and UNSTABLE
``lbist_hard``,
``lbist_unstable``
``mig_migrated``          A migration's switch, seen as its ``MIGRATED``
                          entry
``mig_refused_<a>``       A migration refused with address 1, 2 and 3
``mig_spare_bad_<a>``     A spare found bad in the spare test (1) and on the
                          read-back (2)
``mig_stopped_<n>``       A migration stopped by an offline command in step
                          0, 1 and 2
``mig_spare_pass``,       The spare test passed (step 1 to 2), and the copy
``mig_copy_pass``         read back equal (step 2 to the switch)
``mig_lock_timeout``      A migration ending by the timeout of its lock wait
``mig_stop_<k>_<n>``      A migration stopped in step 0, 1 and 2 as the engine
                          sees it, by a stop without (``run``) and with
                          (``reload``) the reload input, which a RELOAD and a
                          logic BIST session both set
``mig_<c>_stop_<n>``      The same at the field build's top, by the command
                          that stopped it (``run``, ``reload``, ``lbist``)
``mig_reset_<n>``         ``i_rst_n`` asserted during a migration, in step 0
                          to 3
``alloc_hard_map``,       A free spare mapped to a need seen in both runs,
``alloc_kept_map``        and to a need of the kept run only
``alloc_hard_beats_kept`` A need of both runs taking a pair from a kept-run
                          need, and (``alloc_kept_loses_to_hard``) a
                          kept-run need losing to one of both runs
``alloc_tie_lower_id``,   Two needs of one pair of the same kind, the new one
``alloc_tie_higher_id``   with the lower and with the higher id
``alloc_spare_bad``,      A need whose spare is not free: marked bad,
``alloc_spare_untested``, without a usable result, and with a kept
``alloc_spare_unrep``     unrepairable result
``alloc_map_kept``        A valid map word kept at the end of a pass
``alloc_mapped_unrep``    A mapped spare whose own kept result is
                          unrepairable, so the pair stays in use unrepairable
``lbist_command``,        A session accepted by command, at power-on and
``lbist_poweron``,        after an online slice ended for it
``lbist_after_slice``
``map_record_read``       A sealed array-map record read from the eFuse
``bad_mark_read``         A sealed bad-marking record read from the eFuse
``map_record_sealed``     The seal bit of an array-map record programmed
========================= ==================================================
