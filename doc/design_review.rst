Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show. A second review of the plan added R12 to R17. Each row gives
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
     - Not built yet (online test, field build). Planned: online March B slice
       with a snoop and a write hit between every pair of operations.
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
     - ``tb_cnm_fuse_ctrl`` and ``top_row_map_override``. Online soft repair
       is not built yet.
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
     - Not built yet (recorder, field build).
   * - R10
     - Steady writes keep one write to the way pending, so the way lock is
       never granted and online test stops.
     - medium
     - The lock request stops new writes, the grant follows the bounded
       in-flight writes, and a lock timeout ends the slice.
     - Not built yet (online test, field build).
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
     - Not built yet (online test, field build). In the test plan.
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
     - Not built yet (online test, field build). In the test plan.
   * - R16
     - During a restore, a word written by the device at least once per
       starvation interval is re-read forever, and the slice never ends.
     - medium
     - Rule for the online engine: during restore a functional write to the
       current word is stored in true polarity, cancels the engine's pending
       write and counts the word as restored.
     - Not built yet (online test, field build). In the test plan.
   * - R17
     - A synchronous TRST does nothing while TCK is stopped. The crossing's
       request flop can wake at 1 and cause a random register write when
       ``rst_n`` ends.
     - high
     - The TAP controller, the instruction register and the crossing's
       request flop are reset asynchronously by ``trst_n``, as IEEE 1149.1
       requires.
     - ``access_path`` (TCK stopped during ``trst_n``).
