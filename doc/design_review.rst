Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show. A second review of the plan added R12 to R17, and a review of
the shared compare slots and gated repair registers added R18 to R20. A review
of three later changes (failing cells in the repeat-run rule, offline commands
during an online slice, and soft repair next to fuse programming) added R21 to
R28. The proof of the online slice bound raised R29 and R30, the review
of the logic BIST plan added R31 to R35, the review of the shared spare
arrays added R36 to R40, and the review of low-voltage retention screening
added R41 to R46. Each row gives
the failing case, its severity, the fix now in the design (or the reason there
is none) and the test or run that covers it. Where that test does not exist
yet, the row says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 30 19

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An online March B element writes a word three times. After the second
       write the word holds its true value again but is still marked inverted,
       so a snoop returns the complement and a write hit is stored inverted.
     - high
     - The bank port keeps a current-word register whose polarity flips on
       every engine write, ahead of the element pointer.
     - ``online_unit_marchb_hits_a``, ``online_unit_marchb_hits_b`` and
       ``online_march_b`` (a snoop and a write hit between every pair of
       operations, in ``make regress``), ``online_cx_snoop_march_b``, and the
       Murphi model of the online port.
   * - R2
     - One hard multi-bit row fail and one one-off fail in another row. Judged
       per array, the differing runs call the whole array transient and the
       hard row is never fused.
     - high
     - The repeat-run rule works per allocation (refined by R14 to failing
       cells).
     - ``ra_directed`` (one hard and one transient defect) and ``ra_repeat``.
   * - R3
     - A row fused to spare 0 is later given spare 1. Entry 0 stays valid, so
       the remap still hits the bad spare.
     - high
     - Loading a row map clears any older entry for the same row. The collar
       asserts that at most one valid entry matches a row.
     - ``tb_cnm_fuse_ctrl`` and ``top_row_map_override``. Online soft repair:
       ``online_unit_respare`` and ``online_respare`` (through fuse
       programming and a second power-on).
   * - R4
     - The RA lane state does not fit the planned RAM, and a single-port RAM
       gives half an event per cycle, so column faults in lockstep overflow.
     - high
     - Lane state in a 1R1W register file, one event per cycle with
       forwarding, a two-entry pending queue and a local must-repair column
       counter per lane.
     - ``ra_directed`` (back-to-back events on one lane, column faults in
       lockstep).
   * - R5
     - The area estimate is 4.7% for the factory build against 2.5%. A lower
       bound for the collars alone is already above budget.
     - high
     - None keeps the required features. Collar and bank port are written for
       area and the figure is measured and reported.
     - ``make synth``. The measured figure is in the README.
   * - R6
     - Whole-session retests and lone overflow reruns push plausible fault
       populations past 150,000 power-on cycles.
     - high
     - Retest sessions hold only the arrays that need one, overflow reruns
       take sessions of at most two, and lanes filter column faults locally.
     - ``make poweron`` (``top_poweron_cycles`` and
       ``top_poweron_cycles_column``).
   * - R7
     - A spare I/O with one bad cell, or a spare row whose only bad cell is in
       the excluded column, is judged bad as a whole, and a repairable map is
       called unrepairable.
     - medium
     - Exactly one column is excluded and spares are judged by their failing
       cells under that exclusion.
     - ``ra_directed`` and the seeded maps of ``ra_random`` and
       ``make repair-maps``.
   * - R8
     - With a zero-start CRC, a record cut short by a reset can check good, and
       a blank record checks too.
     - medium
     - Nonzero CRC start value and a seal bit programmed last. Only sealed
       records with a good check apply.
     - ``tb_cnm_fuse_ctrl`` (a reset at every step of a record).
   * - R9
     - Eight banks send every cycle into a nearly full FIFO. The loss record
       never finds a slot and sequence numbers skip.
     - medium
     - A loss run counts every event as lost until its loss record is queued,
       and the loss record takes the first free slot ahead of new events.
     - ``rec_r9`` and ``rec_overload`` (``dv/recorder``), which check the
       record stream against a model and the numbering assertion of the
       queue. ``dv/formal/rec_contiguous.sby`` proves the numbering invariant
       by k-induction at 2 banks and 4 slots (``make formal``).
   * - R10
     - Steady writes keep one write to the way pending, so the way lock is
       never granted and online test stops.
     - medium
     - The lock request stops new writes, the grant follows the bounded
       in-flight writes, and a lock timeout ends the slice.
     - ``online_lock_writes`` (continuous writes to the way under test),
       ``online_unit_lock_timeout``, ``online_cx_grant_timeout`` and the Murphi
       model of the way lock with unbounded writes.
   * - R11
     - Arrays repaired from fuses fail every power-on March, since tests run
       physically. They are retested and re-fused at each power-on.
     - medium
     - An array whose allocation adds nothing to the fused repair needs no
       retest, and a fused allocation is never a candidate.
     - ``ra_directed`` (two runs of a fused array) and
       ``top_fused_no_refuse``.
   * - R12
     - Retest sessions of failing arrays only, selected by id range, can put
       arrays 3 and 35 on lane 3. Their fails are ORed into one analysis, and
       the range also activates 33 arrays.
     - high
     - The retest of a session follows it at once, so its arrays keep
       distinct lanes. Arrays are activated by id, never by range, and every
       session is checked for distinct lanes.
     - ``sched_flow`` (lanes of every session) and ``top_shared_lane``.
   * - R13
     - In an online slice a cell that can rise but not fall damages the word
       under test. The engine holds only the damaged word and later copies it
       into the spare row.
     - high
     - Rule for the online engine: every engine write is read back while the
       true word is still held. On a mismatch the word is kept, serves
       functional reads of its address and is the source for the spare row.
     - ``online_unit_transition`` and ``online_transition`` (a cell that rises but
       does not fall, spare row loaded with the true word).
   * - R14
     - Comparing allocations between runs: hard cells (10,5), (20,5), (30,7)
       plus transients (40,7), (50,7) in run 1 give allocations that share
       nothing with run 2's, so no hard defect is fused.
     - high
     - Cells failing in both runs are hard. Every kept allocation that covers
       a hard cell becomes a fuse candidate.
     - ``ra_directed`` (this exact map) and ``ra_repeat``.
   * - R15
     - An address-decoder fault makes whole words read inverted. An XOR fold
       of an even number of bits cannot see an inverted word, and a mismatch
       without a located address is never retested.
     - high
     - Rule for the online engine: every fold output bit XORs an odd number
       of data bits, and a signature mismatch without a located address starts
       a locating rerun and is logged.
     - ``online_unit_decoder`` and ``online_decoder`` (a word read fully inverted,
       located and repaired).
   * - R16
     - During a restore, a word written by the device at least once per
       starvation interval is re-read forever, and the slice never ends.
     - medium
     - Rule for the online engine: during restore a functional write to the
       current word is stored in true polarity, cancels the engine's pending
       write and counts the word as restored.
     - ``online_unit_restore_storm`` and ``online_cx_restore_writes``.
   * - R17
     - A synchronous TRST does nothing while TCK is stopped. The crossing's
       request flop can wake at 1 and cause a random register write when
       ``rst_n`` ends.
     - high
     - The TAP controller, the instruction register and the crossing's
       request flop are reset asynchronously by ``trst_n``, as IEEE 1149.1
       requires.
     - ``access_path`` (TCK stopped during ``trst_n``).
   * - R18
     - Bank 3 way 7 holds a spare row and a column repair. An online soft
       repair of way 5 opens one clock gate for the whole segment, every flop
       of the segment takes its chain neighbour, and way 7's live traffic reads
       a wrong row through a wrong I/O shift.
     - high
     - The entry load opens only the addressed collar's own spare-entry
       gates, with load multiplexers on the spare-entry flops of data collars
       only. Shift and reset use one repair clock per bank. An assertion
       checks that an entry load changes no other collar's repair register.
     - ``bank_port_load`` (loads under traffic on the other ways, every
       collar shifted out and compared) and the assertion
       ``a_load_other_collar``. Top level: ``online_repair_traffic``.
   * - R19
     - At budget 16, arrays at session positions 0 and 33 (lanes 0 and 1)
       fail. A retest broadcast as a lane mask with one base position
       activates the wrong array for lane 1, so its hard fault looks
       transient.
     - high
     - Arrays are activated by id, one per cycle, so any set with one array
       per lane can be activated. The retest of a session follows it at once
       and holds only its failing arrays.
     - ``top_r19_retest`` and ``top_r19_overflow`` (positions 0 and 64
       overflowing), ``sched_flow``.
   * - R20
     - Recomputed from the plan's own figures, collars and bank ports alone
       exceed the factory build's 11,609 um2, and the field build lands
       above its 23,217 um2 before the entry load is counted.
     - high
     - None for the factory build, whose 2.5% is a structural miss reported
       with its measured figure. The field build has a per-unit area budget,
       and a unit over its line is reworked.
     - ``make synth`` and ``make synth BUILD=field``, with the figures by
       unit in the README.
   * - R21
     - Row 7 of array 51 is under soft repair (state 9), spare 1 is loaded and
       its ~x write is done when a RELOAD is accepted. The table of offline
       commands during a slice says the repair runs to its end and logs
       ``REPAIRED``, so the image gets spare 1 and the reload keeps it. The
       table of soft repair and fuse programming says the slice ends at once
       and the image keeps its old value, so the reload puts row 7 back on its
       failing main row, with no log entry and no ONL_REPAIR interrupt. The
       two give different IMAGE_LO, ONL_LOG, interrupt and read data.
     - medium
     - The "ends at once" row is gone. A RUN or RELOAD accepted while the
       repair holds the image waits for the repair to end, write its image
       entry and log, as the table of offline commands during a slice says.
       The RTL already did this, because the engine ignores the stop in
       state 9 and while it waits for the lock for a repair.
     - ``online_unit_offline_repair`` (stop in state 9, ``REPAIRED``
       logged, row on its new spare after the command).
   * - R22
     - A RUN with ALGO 2 and RANGE 0 to 19 is accepted while bank 2 way 7 is
       in its test pass. BUSY rises, the restore takes thousands of cycles, and
       software writes ALGO 3 and RANGE first 40, last 10 in that time. The
       table of meeting requests says an ALGO write while BUSY is used from the
       next RUN, but the CTRL text says a RUN keeps what it started with, and
       this RUN starts only after the slice ends, so it would take March B.
       Nothing says which RANGE, BGSEL or BUDGET it takes, and the new RANGE
       was never checked (first > last).
     - medium
     - A RUN takes ALGO, BGSEL, RANGE and BUDGET in the cycle it is
       accepted and checks RANGE there, and a write to any of them while BUSY
       is stored for the next RUN. The element table is locked from the RUN
       write. The CTRL text and the table of meeting requests say so. The
       RTL already did this (the scheduler latches the settings on
       acceptance and the register block holds the element count).
     - ``top_elem_table`` (ALGO and its element count written while BUSY,
       the run and its retests checked against the model) and
       ``release_settings_wait`` (ALGO, BGSEL, RANGE and BUDGET written while
       a RUN waits for a slice, sessions checked at the macros, and the next
       RUN taking the new values).
   * - R23
     - A slice of bank 2 way 7 holds the way lock after its retries, and its
       retest finds a hard fault. A FUSE_PROG with 20 candidates reached the
       fuse controller a few cycles before the engine entered state 9
       (*p* < *g*). The engine keeps the lock while it waits for FUSE_DONE,
       so the controller holds every write and fill to way 7 through 20
       records of up to 32 blown bits, each read back, and each eFuse
       operation lasts as long as ``busy`` stays high, which nothing bounds. The lock is no longer short, and the slice
       no longer ends within its retry bound.
     - medium
     - While the soft repair's image read waits for FUSE_BUSY, a lock held
       from the retries is released with the usual handshake, and step 2
       takes it again after the read, under the lock timeout. Nothing is
       inverted then, and a pinned word keeps its write rule. An assertion
       in the repair sequencer checks that the lock is never held through
       that wait.
     - ``online_unit_repair_fuse_wait`` (lock taken at once, FUSE_BUSY high
       when the repair starts, lock low during the wait, two lock requests
       and ``REPAIRED`` after programming ends).
   * - R24
     - A soft repair's image write is granted in cycle *w*, so the
       ``REPAIRED`` entry is written in *w* + 2. The log section pulses the
       repair event in *w* + 1, which sets IRQ_STATUS bit 8 in *w* + 2. The
       soft repair section sets the interrupt status bit in the cycle after
       the entry, *w* + 3. A cycle-exact check of ``o_irq`` fails against one
       of them.
     - low
     - The soft repair section no longer gives a timing of its own and
       points to the log section, which states the RTL's timing: the repair
       event pulses in *w* + 1, so the ``REPAIRED`` entry and IRQ_STATUS bit
       8 both appear in *w* + 2, while an error entry sets bit 9 in the cycle
       after it is written. The log and the interrupt agree, so the RTL is
       kept.
     - ``release_irq_log`` (``o_irq`` timed against the ``REPAIRED``
       entry at the top level).
   * - R25
     - Row 7 of array 51 is not on a spare, and spares 1 and 3 fail their test,
       so the collar is put back to main row 7 before ``UNREPAIRABLE``. A
       RELOAD then follows. The section on offline commands during a slice
       still says that such a row is left on a retired spare and returns to its
       main row with the reload, so a model built from it expects word 7 to
       change at the reload, while the collar already maps it to main row 7
       and the reload changes nothing.
     - low
     - The exception is deleted. After the put-back load the collars match
       the image, as the RTL does, and the pinned word is the only word a
       RELOAD can change.
     - ``online_unit_all_spares_fail`` and ``online_bank_all_spares_fail``
       check the put-back load and the image, and
       ``release_reload_unrepairable`` runs a RELOAD after two
       ``UNREPAIRABLE`` slices (a row with no spare left, a failing fused
       spare).
   * - R26
     - ONL_INTERVAL expires in cycle *t* and the engine takes array 37 (or
       skips it with ``NOT_INIT``), and a RUN is accepted in the same cycle.
       Bit 11 is 0 in *t*, so the command starts at once as in the factory
       build, but the engine is in state 2 when BUSY rises in *t* + 1, so the
       slice table ends a slice first. The cycle in which FUNC_READY falls,
       ONL_SLICES and the log entry differ, and no rule says which wins or that
       the order is free.
     - low
     - The scheduler tells the engine in the cycle a RUN or RELOAD is
       accepted, and the engine takes or skips no array in that cycle or
       later, so bit 11 in the acceptance cycle alone decides whether the
       command waits for a slice. An assertion in the engine checks it.
     - ``online_unit_offline_accept`` (command accepted in the cycle the
       interval ends, no slice, no log entry, ONL_SLICES unchanged). The
       ``NOT_INIT`` skip in that cycle is covered by the assertion only.
   * - R27
     - Row 100 of array 9 is on fused spare 0. In the first run spare row 0
       fails at bit 40 only, so it is retired and row 100 gets spare 1. In the
       kept run it fails at bit 90 only, with the same result. No cell fails in
       both runs and main row 100 takes no part, so under the repeat-run rule
       spare 1 is a new spare row without a hard cell, not a candidate, and
       the array is transient. The retire paragraph makes spare 0 a retire
       candidate and spare 1 "a fuse candidate too". If only the retire is
       programmed, the next power-on without BIST maps row 100 to its main
       row, which the fuses had taken out because it fails.
     - medium
     - One rule for fused spare rows. One that the kept run retires is
       a candidate, and so is the spare given to its row, when the first run
       also counted it as failing in a column the kept repair includes, in
       any cells (the first run's new column counts in every row). Otherwise
       both are transient, with no candidate. One that only the first run
       retired stays in use, and the array is transient.
     - ``ra_fused_retire`` (this case, the same bit twice, the kept run
       only, the first run only, and a column only the first run excluded)
       and ``ra_repeat`` (random maps whose spare rows, fused ones among
       them, fail in one run or the other), and at the top level
       ``release_fused_spare_retire`` (four variants in one run, then
       FUSE_PROG and a power-on without BIST, rows read back).
   * - R28
     - Row 7 of array 51 is on fused spare 1 and spare 0 holds row 3. A slice
       finds spare row 1 failing and soft-repairs row 7 onto spare 2, so the
       image has spare 1 retired and spare 2 on row 7, both candidates.
       FUSE_PROG writes spare 1's retire record first and spare 2's row map
       second. A reset after the retire is sealed, FUSE_FULL with one slot
       left, or a row map that fails its read-back in both slots leaves only
       the retire. The next power-on applies row map 1 = 7 and then the retire,
       which clears entry 1, and with ``bist_on_reset`` 0 row 7 reads its
       failing main row. The same happens to an offline retire of a fused
       spare whose replacement has a higher index.
     - medium
     - Within an array the fuse controller now programs the row maps and
       the column map before the retire records, and holds back the retires
       of an array whose map failed in both slots. A row map alone already
       moves its row and clears the older entry, so a cut after it is safe,
       and a retire then only blocks a spare that no longer holds a row.
     - ``tb_cnm_fuse_ctrl`` (reset after the row map of this case is
       sealed, power-on load checked against the testbench's model, then the
       retire programmed and loaded again), ``fuse_soft_repair``, and at the
       top level ``release_fuse_map_retire`` (a row map failing in both
       slots, then FUSE_FULL between a map and its retire).
   * - R29
     - ``ONL_RETRY``, ``ONL_TIMEOUT`` and ``ONL_STARVE`` act at once, also in
       the middle of a slice, and the specification did not say what a
       lowered limit does there. With ``ONL_RETRY`` at 4 and two aborts
       counted, a write of 1 made the retry-bound assertion fire although the
       engine went on correctly. A timeout lowered below the time already
       waited and an interval lowered below the wait of the pending
       operation fired the lock-wait and starvation assertions in the same
       way, and the slice bound shrank under a slice already running.
     - low
     - The register section of the specification now states the effect of
       each limit written during a slice, with no change of logic. The
       assertions allow the cycle in which a lowered timeout or interval
       takes effect, and the retry and slice bounds use the largest value of
       each limit since the slice started.
     - ``online_unit_mid_retry``, ``online_unit_mid_timeout`` and
       ``online_unit_mid_starve`` (each limit lowered and raised in
       mid-slice). The slice bound proof holds the settings fixed, so this
       case is checked in simulation only.
   * - R30
     - A RELOAD accepted while the engine waits for the way lock before an
       attempt, with a word pinned by a failed read-back. The engine left the
       wait at once but kept ``req`` high through the slice end and the
       pinned write-back until the release, while the specification says the
       request is withdrawn at once. Under reads in every cycle the write-back
       waits a whole starvation interval, so ``req`` stayed up past
       ``ONL_TIMEOUT`` and the lock-wait assertion fired. A controller could
       also grant the way during the write-back.
     - medium
     - The engine now releases the lock request in the cycle it abandons the
       wait, and assertion ``a_lock_req_waits`` checks that a request
       without the grant is held only while the engine waits for the lock.
     - ``online_unit_offline_lock_pin`` (``req`` must fall in the cycle
       after the stop, the pinned word written back, no log entry) and
       ``online_unit_offline_lock``.
   * - R31
     - A session is shifting when ``i_rst_n`` alone falls. The outputs go
       idle, but the controller's reset was only a pulse after a session,
       which a synchronous reset forgets, so the controller would run the
       whole power-on flow on a pseudo-random scan state facing the host.
     - high
     - ``o_cc_rst`` is high from the first edge of every ``i_rst_n`` reset
       until RST_LEN cycles after it, and at a normal session end it rises on
       the same edge that enables the clock and drops test mode.
     - ``lbist_unit_reset`` (a reset in every phase of both runs, the idle
       outputs from the first reset edge and ``o_cc_rst`` until
       RST_LEN cycles after it), ``lbist_reset`` (the same at the top
       level, then the model's lookups work again), the proof
       ``lbist_idle`` and ``sched_flow``.
   * - R32
     - DEAD of 0 changes scan enable between two running edges on a net the
       controller times as a multicycle path. RST_LEN of 0 lets
       ``o_func_ready`` rise while the controller holds a scan pattern. A
       write to PATTERNS during a session changes it while it runs.
     - medium
     - CMD_ERR also for DEAD 0, CAPTURES other than 1 or 2 and RST_LEN below
       2. The settings are copied when the session is accepted, and
       elaboration fails for power-on parameters outside the same limits.
     - ``lbist_unit_refused`` and ``lbist_refusals``,
       ``field_lbist_refusals`` (every refused value, CMD_ERR and
       nothing else changed), ``lbist_unit_writes`` and
       ``field_lbist_apb`` (writes to every LBIST register during a
       session leave its signature and length unchanged), and the
       elaboration checks of the top modules.
   * - R33
     - The area budget already totalled 23,200 um2, so 350 um2 more on paper
       gave 5.07% for the field build, and the controller's register decode
       had no line.
     - medium
     - The 350 um2 line includes the decode and read-back, taken from the
       measured slack of release 1.0 (22,523 um2, 694 under 5%).
     - ``make synth`` and ``make synth BUILD=field``, with a logic BIST row
       in the area by unit.
   * - R34
     - Grading about 8,000 stuck-at faults one at a time through whole
       sessions, judged only at the final signature, is about 1.8 x 10^9
       gate-level cycles: hours at unit level and days at the top level.
     - medium
     - Grading runs at unit level against the fault-free MISR states, drops a
       fault at the first pattern boundary where its MISR differs (aliasing
       about 2^-32), splits the faults over parallel runs, and runs outside
       CI as ``make lbist-faults``, with a fixed sample in CI.
     - ``make lbist-faults`` with its run time, and the fixed sample
       ``lbist_faults_sample`` in CI.
   * - R35
     - With all-zero read data in a session, the stuck-at-0 faults on the read
       side of the 16 tag compares can never be seen, and nothing captures
       the request outputs, so several hundred faults stay undetected.
     - medium
     - The coverage aim is over the faults not proved untestable, and the
       figure over all faults is reported beside it. The model has a
       test-mode bypass at its tag read inputs and observation points on its
       tag request.
     - ``make lbist-faults`` reports all three figures and the untestable
       faults by cause, with a proof for each.
   * - R36
     - The spares walked as data positions 128 to 131 land on lanes 0, 8, 16
       and 24. A RUN at BUDGET 24 over ids 0 to 179 then forms the session of
       positions 120 to 131, which holds id 108 (bank 6 way 12) and spare 179,
       both on lane 24. Their words are ORed in one compare slot, so a
       stuck-at-0 of id 108 passes under the spare's good 1. BUDGET 12, 20,
       28 and 30, and 16 over ids 4 to 179, fail the same way.
     - high
     - The spares are a type of their own, walked between data and tag
       arrays, so no session mixes them with data arrays. The scheduler
       asserts that a session never holds two arrays of one lane.
     - ``spare_r36_budgets`` (MATS+ RUNs at those budgets and ranges, each
       finding the stuck-at-0 in id 108 and a stuck-at-1 in spare 179, the
       sessions checked at the macros for shared lanes) and the plans of
       ``ref_check`` at every budget.
   * - R37
     - A slice pins the true word 200 of id 54 after its read-back fails, the
       retests call the fault hard and soft repair finds no spare row. The
       migration then copies word 200 as it reads it, with the fault's bit,
       and the switch makes the damage permanent.
     - high
     - A migration that follows a slice keeps the pin. Reads of the word are
       served from it, the pinned value is written to the spare and folded
       into the source signature in place of the read, and the pin is
       released from the second cycle after the switch.
     - ``online_mig_pinned`` (this case and a coupling fault whose aggressor
       the slice writes, reads of the word checked in every step).
   * - R38
     - Id 33 is unrepairable in its retest only and id 57 of the same pair
       has a dead macro. Taken by lower id, the spare goes to 33, 57 is
       neither mapped nor a fuse candidate, and after FUSE_PROG a power-on
       without BIST uses the dead way of 57 without a word.
     - high
     - A need seen in both runs wins over one seen in the kept run only, and
       the lower id decides only between equal needs, from a best-candidate
       register per pair. A replaced array's own allocations are never fuse
       candidates.
     - ``spare_r38`` and ``field_spare_r38`` (this case, FUSE_PROG, then a
       power-on without BIST with the map naming 57 and its traffic reaching
       spare 177 at the macro pins), ``spare_needs`` (equal needs) and the
       allocation cases of ``ref_check``.
   * - R39
     - FUSE_PROG accepted during a migration's copy holds the image until it
       ends, so a switch that needs the image keeps the way lock, and with
       it the controller's writes, for as long as the eFuse takes. Releasing
       the lock first lets a RELOAD after FUSE_DONE load an image without the
       map and send the way back to its stale original.
     - medium
     - The engine takes the spare's image entry before its lock request and
       holds it through the switch. FUSE_PROG and RELOAD wait for it as they
       wait for soft repair, and a migration waits before its lock request
       while programming owns the image.
     - ``online_mig_fuse`` (FUSE_PROG before the lock request, in the copy
       and in the switch cycle with a long eFuse busy, and a RELOAD right
       after FUSE_DONE).
   * - R40
     - The field build measured 23,000 um2 in release 1.1. 600 um2 more is
       5.09% of the 176 arrays' 464,347 um2, so the 5% target holds only if
       the spare arrays' 12,756 um2 join the base.
     - medium
     - The base has always held every array's redundancy macros, and the
       spare arrays are redundancy macros of the same kind. The README gives
       the field figure against both bases (23,855 and 23,217 um2). The
       feature keeps to 600 um2 by merging the spare's read select into the
       bank's read gate, keeping the map in the spare collars and a spare
       image word, and reusing the online engine's sequencer and MISRs.
     - ``make synth BUILD=field`` with a shared-spare row in the area by
       unit and both percentages: 494 um2 against 600, and 4.88% of the
       base with the spare arrays, 5.01% of the 176 cache arrays alone.
   * - R41
     - The engine raises ``o_ret_req`` and the power controller starts to
       lower the supply. A ``rst_n`` pulse 5 us later drops the request while
       the acknowledge is still low, so the subsystem takes the supply as
       nominal and the power-on flow writes the arrays on a falling supply.
       A rise timeout answered late does the same.
     - high
     - The power controller raises the acknowledge within RET_ACK_MAX cycles
       and before it moves the supply, and drops it only at nominal. After
       every ``rst_n`` and after a request that falls unacknowledged the
       subsystem is settling: no array is accessed and no port is ready
       until the synchronized acknowledge has been low for RET_ACK_MAX
       cycles, and no new request is raised meanwhile. RET_PAUSE counts from
       the acknowledge.
     - ``field_ret_resets`` (``rst_n`` with the request high and the
       acknowledge low, with both high, and with the request low and the
       acknowledge high, then an access in the first cycle after ready),
       ``field_ret_late_ack``, ``field_ret_poweron``, ``ret_ctrl`` and the
       ``not_nominal`` proof.
   * - R42
     - A slice of bank 4 way 9 is in its test pass when the chip enters an
       idle state at level 1. Unannounced, the read-invert-write runs at the
       retention level and a good row is soft-repaired and fused. Announced
       by an acknowledge, every idle state is an error and the slice freezes
       with the lock held.
     - high
     - A hold handshake (``i_pm_hold_req``, ``o_pm_hold_ack``). The
       subsystem ends a slice or migration as for a RUN, waits for a
       power-on flow or RUN to end, drops every port's ready, keeps the
       online engine idle and then acknowledges. The supply moves only then.
     - ``online_ret_hold_slice`` (a hold in each phase of a slice),
       ``online_ret_hold_migration``, ``field_ret_hold_run``,
       ``field_ret_hold_screen``, with reads checked against the last write
       and no access at the macros off nominal, and the online unit tests of
       the not-nominal flag.
   * - R43
     - After a pause the request falls and the acknowledge never does. The
       plan waited for it before RET_ERR and RUN_DONE, so BUSY stayed set
       and no interrupt came.
     - medium
     - Every timeout sets RET_ERR and the interrupt at once. The run's
       ending parts that touch no array (allocation, chain load and check)
       run and RUN_DONE is set. Only array access and port ready wait for
       the acknowledge.
     - ``field_ret_rise_first``, ``field_ret_fall_first``,
       ``field_ret_fall_idle``, ``field_ret_withdraw_first``,
       ``field_ret_spurious_first``, ``field_ret_spurious_idle`` (the
       interrupt within RET_TIMEOUT plus a few cycles), and the same four
       errors in a retest (``field_ret_*_retest``, known issues, see the
       README).
   * - R44
     - A screen finds a weak cell in unused spare row 3 of id 40. The
       allocation adds nothing, so there is no retest and no record. The
       next power-on at nominal finds the row clean and gives it row 77,
       which loses data at the next idle state.
     - medium
     - A spare failing in a screen's first run counts as a change (retest).
       Failing in both runs it is retired with a retire record that names
       its column when it failed in one column only, and it is never used
       again after the fuse load.
     - ``field_screen_r44``, ``ra_screen_spare``, ``ra_screen_spio`` and
       ``fuse_retire_column``.
   * - R45
     - A screen is accepted at RET_LEVEL 2. A write of RET_LEVEL 0 during a
       pause changes ``o_ret_level`` under a high request, and the retest
       runs at level 0, where the weak cell holds, so a hard cell is called
       transient. RET_TIMEOUT has the same fault.
     - medium
     - RET_PAUSE, RET_LEVEL and RET_TIMEOUT are copied at RUN accept.
     - ``field_ret_regs_pause`` (writes during a pause and between a first
       run and its retest) and ``sched_screen``.
   * - R46
     - The largest pause is at least 40,000,000 cycles. A top-level test
       with a pause first and last at that length simulates 80 M cycles of
       the field top, more than CI's whole budget.
     - low
     - The largest pause and the prescaler are tested in the March engine's
       unit testbench, and top-level pauses stay short.
     - ``march_lv_longest`` (count 0xFFFFFF), ``march_lv_1ms`` and
       ``march_lv_100ms`` (in ``make regress``), ``march_lv``.
